=========================
Quinebaug-LDPC Synthesis
=========================

1. Flow
=======

The block is synthesized and laid out with the stock OpenROAD flow on ASAP7 at
450 MHz (2,222 ps). syn/config.mk and syn/constraints.sdc hold the only
set-up, and every target in Table 1 uses both. Timing is checked at the slow
(WC) and fast (BC) corners. The SDC gives every port a maximum delay of 30% of
the period and a separate minimum delay (30 ps on inputs, 0 ps on outputs).
qld_ram_sp maps every array over 4,096 bits to fakeram7 macros, and an array
over its FLOP_BITS parameter as well when it has at least 32 words. It takes
the shape of least area including the placement halo, unless the instance
names a shape with MACRO_WORDS and MACRO_BITS.

Table 1 lists the targets.

.. table:: Table 1. Synthesis and layout targets

   ==================  ==================================================================
   Target              Run
   ==================  ==================================================================
   make synth          qld_top at the default build, synthesis and timing before
                       placement
   make synth-UNIT     One unit alone at the default build (for example make
                       synth-vnu), synthesis and timing before placement
   make synth-layout   qld_top at the layout build (Z = 16, two contexts, MAX_ROWS = 8)
                       with FLOP_BITS = 1,024, synthesis and timing before placement
   make pnr            Every unit alone at the layout build (qld_cnu at build
                       layout_rows4), synthesis to detailed route, then make gls and
                       a summary of all units
   make pnr-UNIT       One unit of make pnr (for example make pnr-cnu)
   make gls            The netlist of make synth-layout in Icarus, reset from X, after
                       make gls-top
   make gls-top        Jobs on the netlist of make synth-layout in Icarus, every output
                       beat compared with the vectors of the C++ model
   ==================  ==================================================================

make pnr fails unless every unit has every net routed, no router DRC
violation and no negative setup or hold slack at WC and BC. syn/report.py
reads these figures from the flow's own reports: the cell statistics of
synthesis, the timing files that syn/synth.mk writes after the last stage, the
DRC count in the metrics of detailed route, and the step logs for run time and
memory. A report that is missing, lacks one of the figures or holds a line
that cannot be read fails the target too, and so does a synthesis of qld_top
in which a named scheduler register of section 3.5 is not found. With
SYN_HIER=1 the flow keeps every module through synthesis, so ABC maps one
module at a time instead of the whole block as one network. The report then
takes the cell figures from the totals of the design hierarchy and the macros
of a context from its RAM modules. The reader was tried on a hand-made
hierarchical netlist only, because no hierarchical run has reached its report
(section 3.1). The flow works in $(OBJ)/syn, where
each unit's figures are written to BUILD-UNIT/pnr_report.txt and the summary
to pnr_summary.txt. make pnr runs the units in turn, and make -j2 pnr runs two
at a time. SYN_CORES sets the threads of each run (4 by default).

2. Layout Plan
==============

The layout build synthesizes to 254,698 cells when every RAM of 4,096 bits or
less stays in flops (make synth-layout at commit 44b9f2e). Most of them are
the context RAMs. At Z = 16 the sign and hard-decision RAMs hold 1,408 and
2,560 bits, so they are built from flops, while at full size every context RAM
is a macro. The layout build therefore sets FLOP_BITS to 1,024, which puts the
sign and hard-decision RAMs into fakeram7_64x21 macros as at full size. The
save RAM has only two words of 1,024 bits at this size and stays in flops.
That brings the block to 128,576 cells, so the sign and hard-decision RAMs of
the two contexts made up 126,122 cells, about half of the block.

The block is still past the 40,000 cells beyond which the requirements allow
a reduced size or a unit-by-unit layout (181,453 cells at commit e804d9f,
Table 5), and far beyond what routes in an hour here. make pnr therefore lays
out the units one by one at the layout build, from the same config.mk and
constraints.sdc. qld_top itself adds only the wiring between the units and a
little glue logic, which are not laid out. Table 2 gives the cells of every
unit after synthesis, as the synthesis step of make pnr-UNIT reports them.
Commits 4da5fa0, 040c81e and 07eeaed hold the same RTL, except that 07eeaed
builds the code tables of qld_seq from other macros.

.. table:: Table 2. Cells per unit at the layout build (synthesis step of make pnr-UNIT)

   ==========  ======  ========  =======  =============================================
   Unit        Cells   Macros    Commit   Main contents
   ==========  ======  ========  =======  =============================================
   qld_cnu     72,424  none      040c81e  Banks F, B and S of 8 x 16 check states, row
                                          and lane selects, c2v and accumulation
   qld_cnu     44,874  none      07eeaed  The same at MAX_ROWS = 4 (build
                                          layout_rows4), banks of 4 x 16 check states
   qld_vnu     28,639  none      07eeaed  Posterior, v2c, five hold stages, flip count
   qld_ctxmem  21,043  21        040c81e  Save RAM in flops, port muxes. Chan in 2
                                          fakeram7_128x64, sign and hd in 19
                                          fakeram7_64x21
   qld_sched   16,313  none      4da5fa0  Context table, fair-share arithmetic
                                          (qld_share)
   qld_intake  13,181  none      4da5fa0  Registers, descriptor FIFOs, LLR tables
   qld_seq      7,312  18        07eeaed  Slot issue. Two code tables of 296 x 134 bits
                                          in 18 fakeram7_128x64
   qld_perm     8,041  none      4da5fa0  Four inverse and four forward rotators
   qld_llrmap   2,866  none      4da5fa0  Beat parser, soft-plane merge, LLR mapping
   qld_out      2,575  none      4da5fa0  Completion order, status records
   ==========  ======  ========  =======  =============================================

qld_cnu is itself past 40,000 cells, because its working banks and their
any-row selects grow with MAX_ROWS x Z. At the layout build it has grown from
47,344 cells (commit 44b9f2e) to 72,424 with any-row lanes, holds and abort.
A layout of about 60,000 cells needs about 18 GB on ASAP7, which the shared
machine cannot give beside the other runs, so the run at MAX_ROWS = 8 was
stopped after synthesis. make pnr-cnu therefore lays out qld_cnu at build
layout_rows4 of dv/builds.mk, which is the layout build with MAX_ROWS = 4, and
syn/config.mk gives that build the same FLOP_BITS of 1,024. The banks then
hold 4 x 16 check states and the row selects are 4 to 1, so the layout shows
the structure of the unit but not its size at MAX_ROWS = 8. The build passes
make lint-layout_rows4 and make elab-layout_rows4, and top-layout-rows4 runs
it in CI on code l420_z16 (four block rows of weight-3 columns). No weight-4
code of four block rows without 4-cycles was found at Z = 16, so columns of
four circulants are not simulated at MAX_ROWS = 4.

Timing of a unit alone depends on the SDC's port budget. The port delays are
measured from the clock pin of one of the unit's own flops (-reference_pin),
because in the block the neighbour's flop hangs on the same clock tree. From
the ideal clock edge, a port that feeds a flop directly fails hold by the whole
insertion delay once the tree is built (about 200 ps at WC in qld_vnu), and
the hold repair of the flow ran out of buffers on qld_vnu, qld_cnu and
qld_ctxmem. Before clock tree synthesis the clock is ideal and the reference
makes no difference.

Every unit gets a core of 40% utilization. The code tables of qld_seq name
the fakeram7_128x64 shape, so each table of 296 x 134 bits takes nine macros
in three rows of three. The wrapper's own choice by area would be 25
fakeram7_64x28 a table, only 2% smaller with the 2 um halos counted but 39%
smaller in macro area alone (3,762 against 6,192 um2 for both tables). At
commit 4da5fa0 those 50 macros and their halos filled about two thirds of a
core sized at 40%. The macro placer set them halo to halo, and detailed
placement after clock tree synthesis found no free row within reach of one
clock buffer among them (DPL-0036), so qld_seq was laid out at 25%.

The flow repairs hold to a margin of +30 ps rather than to zero, on the
parasitics of global route. With a margin of zero, qld_seq routed clean but
ended at -15.1 ps hold at BC on 61 inputs of its code-table macros, because
detailed route changed those short paths after the last repair.

3. Results
==========

3.1 Full Size
-------------

The figures of Table 3 were measured by make synth on the tree at commit
4da5fa0, before the fair-share rework of the scheduler. make synth was started
on commit 2f2e486, the present RTL, on cores shared with two unit layouts and
make test. Yosys reached its ABC mapping after 2 h 32 min and was still in it
3 h 22 min after the start, when the run was stopped, so it gave no figure.
Two more runs were made side by side on commit 74e6acf, whose RTL is the
same, each on cores of its own. The flat run of make synth reached ABC after
1 h 22 min, with the whole block written as one gate netlist of 380 MB, and
was stopped 9 min later, because the two runs and a unit layout left too
little memory for both. The run of make synth SYN_HIER=1 reached ABC after
1 h 10 min, mapped qld_admit in a minute and was still mapping qld_cnu, whose
gate netlist of 221 MB is most of the block, 1 h 44 min later, when it was
stopped 2 h 55 min after its start so that the tree could be released. A
fourth run, make synth SYN_HIER=1 SYN_ABC_AREA=1 on commit 015a438 (the same
RTL), mapped with the flow's area script to shorten ABC. It reached ABC after
1 h 3 min and mapped qld_admit, and the kernel stopped the ABC process of
qld_cnu for lack of memory 28 min later, at 16.5 GB, while Yosys held another
7.6 GB of the 23 GB machine. A run at full size therefore needs a machine
with more memory, or qld_cnu mapped in parts. No figure of the present RTL at
full size exists, so Table 3 stays that of 4da5fa0. The nearest figures of the present RTL are make synth-layout (Table
5) and make synth-sched (Table 11). Its timing step now also writes the worst path to and from the owed matrix,
the pass pick, the bucket debt and level and the admission key, as Table 12
gives for qld_sched alone. They are taken before placement, with
ideal clocks and no wire parasitics, so the slack is optimistic. Hold is not
judged before clock tree synthesis. The last column gives the earlier run on
commit e865692, which held every unit before the fair-share scheduler, any-row
lanes, holds, soft loads and queue abort were added.

.. table:: Table 3. Full-size synthesis (make synth)

   ==========================================  ==============================  ==============================
   Item                                        4da5fa0                         e865692
   ==========================================  ==============================  ==============================
   Cells                                       3,087,145                       2,036,893
   Flops                                       376,703                         308,054
   Latches                                     0                               0
   Macros                                      320 fakeram7_128x64,            200 fakeram7_128x64,
                                               4 fakeram7_256x256,             20 fakeram7_256x256
                                               50 fakeram7_64x28
   Standard-cell and macro area                529,000 um2                     393,175 um2
   Worst setup slack at WC                     +455.8 ps (paddr_i to the       +511 ps (desc_i to
                                               queue configuration registers)  desc_ready_o)
   Worst path from a register at WC            +608.5 ps (qld_cnu drain        +662 ps (qld_cnu drain control
                                               control to a save RAM)          to a save RAM)
   Run time and peak memory                    3 h 2 min, 10.8 GB              2 h 8 min, 7.5 GB
   ==========================================  ==============================  ==============================

No path fails, so no RTL was changed for timing. The worst paths start at
input ports, whose SDC budget takes 30% of the period. Of the run time, 2 h 59
min is Yosys, and most of that is ABC mapping the whole block as one network
on one core. The timing step after synthesis is not included.

Table 4 gives the RAM bits of one context, logical and as mapped to macros, as
make synth reports them.

.. table:: Table 4. RAM bits per context at the default build

   =====  ======  ============  ==============  ==============  ===========================
   RAM    Arrays  Words x bits  Logical bits    Macro bits      Macros
   =====  ======  ============  ==============  ==============  ===========================
   chan   2       80 x 1,024    163,840         262,144         32 x fakeram7_128x64
   sign   8       88 x 256      180,224         262,144         32 x fakeram7_128x64
   save   1       85 x 1,024    87,040          131,072         16 x fakeram7_128x64
   hd     1       160 x 256     40,960          65,536          1 x fakeram7_256x256
   Total  12                    472,064         720,896
   =====  ======  ============  ==============  ==============  ===========================

The macro bits are 53% above the logical bits, because the 80-word channel
banks, the 88-word sign banks and the 85-word save RAM fill 128-word macros.
The 472,064 logical bits (461 Kbit) are a little above the requirements'
figure of about 455 Kbit, because the save RAM holds 17-bit check states for
rows of up to 160 edges (design review row 16).

An earlier run on the tree at commit e4da1a7 stopped after 36 minutes at the
flow's memory check, because Yosys took the per-stage data of the qld_vnu
hold line and the constant reciprocal table of qld_share for memories over
the 4,096-bit limit. Each hold stage is now a register of its own, and the
table is looked up in two halves of 2,176 bits.

3.2 Layout Build
----------------

Table 5 gives five runs of make synth-layout. The first was made on the
tree at commit 44b9f2e with this flow set-up and the FLOP_BITS parameter
applied. The second was made on commit e804d9f, which adds any-row lanes,
holds, soft loads, input checks, queue abort and the register periphery. The
difference of 52,877 cells belongs to all of these together, because no run
was made between them. The third was made on commit f5d12f0, as part of make
gls-top, with the code tables of qld_seq in fakeram7_128x64. The fourth was
made on commit 976d18b, which holds the reworked scheduler (qld_admit, the
reserve bit, held passes and the bucket debt), again as part of make gls-top.
The last two ran on a loaded machine beside four layouts, which explains
their run times. The fifth was made on commit 6e5b159, whose RTL is the
present one (credit per issued slot, the bounded admission order and the
bucket fill on every BUCKET_DEPTH write), as part of make gls, on two cores
beside two unit layouts and make coverage.

.. table:: Table 5. Layout-build synthesis (make synth-layout)

   ============================  ==================  ==================  ==================  ==================  ==================
   Item                          44b9f2e             e804d9f             f5d12f0             976d18b             6e5b159
   ============================  ==================  ==================  ==================  ==================  ==================
   Cells                         128,576             181,453             180,001             182,958             190,407
   Flops                         22,712              29,790              29,788              29,909              30,646
   Macros                        12 fakeram7_128x64  4 fakeram7_128x64   22 fakeram7_128x64  22 fakeram7_128x64  22 fakeram7_128x64
                                 38 fakeram7_64x21   38 fakeram7_64x21   38 fakeram7_64x21   38 fakeram7_64x21   38 fakeram7_64x21
   Standard-cell and macro area  24,341 um2          32,824 um2          35,145 um2          35,497 um2          36,478 um2
   Worst setup slack at WC       +587 ps             +469.7 ps           +434.1 ps           +410.7 ps           +461.0 ps
   Run time and peak memory      8 min, 0.6 GB       7 min, 0.9 GB       42 min, 0.9 GB      46 min, 0.7 GB      8 min, 0.9 GB
   ============================  ==================  ==================  ==================  ==================  ==================

Every worst path runs from paddr_i to the register file of qld_intake.

3.3 Unit Layouts
----------------

Table 6 gives the unit layouts, each run alone through make pnr-UNIT. The
Commit column names the tree that each row ran on. Every unit but qld_seq has
the same RTL at commits 4da5fa0, 76325d2, 040c81e and 07eeaed, and qld_seq
changed only its code-table macros at f5d12f0. The scheduler rework that
followed changed qld_sched (with qld_admit and qld_share inside it),
qld_intake and qld_seq. qld_sched was laid out again on commit 976d18b, which
holds the rework, on a machine shared with other builds, and its worst setup
path at WC (+67.1 ps) runs from sched_cfg_i into the token bucket level of
qld_share. qld_sched and qld_ctxmem were run again on commit 2f2e486, before
the bounded admission order. qld_sched was laid out on commit 6e5b159, whose
RTL is the present one, and passed. qld_intake was laid out on commit 015a438,
before the bucket fill strobe, and on commit f271c83, whose qld_intake and
qld_pkg are those of the present tree, and passed both times. The logic of
the qld_seq run and
the rows of 76325d2 are of the tree before the rework. 76325d2
adds the hold margin of section 2 to syn/config.mk, and 07eeaed lays out
qld_seq at 40% and qld_cnu at build layout_rows4. make pnr as a whole has not
been run, and its summary has not been produced. Slack is in picoseconds,
after detailed route with extracted parasitics.

.. table:: Table 6. Unit layouts at the layout build (make pnr-UNIT)

   ==========  =======  ==============  ===========  ===  ========  =======  ========  =======
   Unit        Commit   Reached         Routed nets  DRC  WC setup  WC hold  BC setup  BC hold
   ==========  =======  ==============  ===========  ===  ========  =======  ========  =======
   qld_cnu     afaaa2a  Global route    -            -    -         -        -         -
   qld_vnu     afaaa2a  Passed          30,455       0    +418.2    +38.0    +995.8    +28.4
   qld_sched   976d18b  Passed          22,551       0    +67.1     +28.3    +672.9    +31.1
   qld_sched   2f2e486  Global route    -            -    -         -        -         -
   qld_sched   6e5b159  Passed          29,194       0    +110.2    +28.6    +672.5    +26.2
   qld_intake  4da5fa0  Passed          15,994       0    +291.4    +20.2    +736.6    +25.0
   qld_intake  015a438  Passed          16,752       0    +297.7    +43.6    +738.6    +36.2
   qld_intake  f271c83  Passed          16,633       0    +255.5    +45.0    +715.8    +37.5
   qld_ctxmem  2f2e486  Detailed route  -            -    -         -        -         -
   qld_perm    4da5fa0  Passed          10,888       0    +976.5    +0.5     +1276.6   +12.1
   qld_seq     afaaa2a  Passed          11,257       0    +360.1    +41.2    +633.6    +28.3
   qld_out     76325d2  Passed          3,234        0    +975.9    +43.6    +1287.2   +36.9
   qld_llrmap  76325d2  Passed          3,835        0    +703.7    +42.6    +789.1    +30.3
   ==========  =======  ==============  ===========  ===  ========  =======  ========  =======

Every unit that finished met each criterion of section 1. The runs of
qld_cnu, qld_vnu and qld_seq on commit afaaa2a were made on an otherwise
lighter machine with the flow at normal priority, and the RTL of those three
units is the same in the present tree, where qld_pkg gained only scheduler
fields that they do not use. qld_vnu and qld_seq passed. The qld_cnu run was
stopped after global route, because its detailed route needed more memory
than was free beside the detailed route of qld_vnu, and its row gives the
step it reached. Its global route gave +288.0 ps setup and +30.0 ps hold
slack at WC on global-route parasitics, with 271 hold buffers. The runs of
qld_sched and qld_ctxmem on 2f2e486 shared the machine with the full-size
synthesis of section 3.1 and were stopped for memory, and their rows give the
step they reached. qld_sched went through global route with 30 hold buffers
and +18.3 ps setup and +30.3 ps hold slack at WC on global-route parasitics,
and was stopped at the start of detailed route so that the synthesis kept
its memory. Its run on 6e5b159, on four cores beside make coverage, the
target runs and .ci/run, passed, and its worst setup path at WC runs from
pass_result_i to the context table of qld_sched (+110.2 ps). The run of
qld_intake on f271c83 ran beside it, and its worst setup path at WC runs from
paddr_i to the code-table write data (+255.5 ps). qld_ctxmem went through global route with 618 hold buffers and
the same +548.9 ps setup and +30.3 ps hold slack as on 040c81e, and its
detailed route ran for 1 h 54 min. It left 3,895 violations after the first
pass of detailed route and 430 after the second, and was stopped in the third
at 9.1 GB, when the free memory of the machine fell below 2 GB. Table 7 gives the
cells after synthesis, the run time and the peak memory of every row of Table
6. The run time of a finished layout is summed over the step logs, and the
peak is the largest of any step. For the rows of 4da5fa0 and 76325d2 the run
time was taken from floorplan on, and their synthesis took under a minute. For
an unfinished run the run time is the wall time from the start of make
pnr-UNIT, and the peak is that of the steps so far, taken from the step logs
and from the log of the running step.

.. table:: Table 7. Size and cost of the unit layouts (make pnr-UNIT)

   ==========  ======  ======  ================  ================
   Unit        Cells   Macros  Run time          Peak memory
   ==========  ======  ======  ================  ================
   qld_cnu     45,349  none    Stopped at 1 h 4  1.6 GB so far
                               min
   qld_vnu     28,639  none    2 h 33 min        9.7 GB
   qld_sched   19,280  none    1 h 54 min        6.7 GB
   qld_sched   24,943  none    Stopped at 1 h 2  1.0 GB so far
                               min
   qld_sched   25,093  none    42 min            8.9 GB
   qld_intake  13,181  none    34 min            5.3 GB
   qld_intake  13,747  none    38 min            5.8 GB
   qld_intake  13,569  none    32 min            5.6 GB
   qld_ctxmem  21,043  21      Stopped at 2 h    9.1 GB so far
                               42 min
   qld_perm     8,041  none    42 min            3.8 GB
   qld_seq      7,882  18      2 h 3 min         6.9 GB
   qld_out      2,575  none    9 min             1.8 GB
   qld_llrmap   2,866  none    10 min            3.4 GB
   ==========  ======  ======  ================  ================

The runs of 07eeaed and 040c81e shared the machine with other builds at a
load average of about 20 to 24 on eight cores. The flow runs under nice, so
each of its processes got about a third of a core, and their run times are
several times those of the earlier rows.

At the common 40%, qld_seq passed on commit afaaa2a. Its 18 code-table macros
and their halos take about half of the core (the macros alone 31% of it and
the standard cells 10%), and detailed placement after clock tree synthesis
found a row for every cell, where the 50 macros of 4da5fa0 had failed with
DPL-0036. Detailed route took 96 minutes over its optimization passes and
ended with no violation. The earlier layout of qld_seq at 25% (commit
76325d2, 8,825 cells) passed with 12,662 routed nets, no DRC violation, +86.9
ps setup at WC and +6.0 ps hold at BC, after 720 hold buffers and a restart of
detailed route when the kernel killed it at 5.1 GB.

qld_vnu passed on commit afaaa2a with hold repaired to +30 ps. Its detailed
route took 5,686 seconds and peaked at 9.7 GB, the largest memory
of any unit that has finished.

With the margin, the flow placed 33 hold buffers in qld_sched and one each in
qld_out and qld_llrmap. qld_out and qld_llrmap were first laid out at commit
4da5fa0 and passed, and their rows of Table 6 are the runs from clock tree
synthesis on at commit 76325d2. qld_intake and qld_perm were laid out at
commit 4da5fa0 with hold repaired to zero, and qld_perm passed by +0.5 ps at
WC without a hold buffer. The detailed route of qld_intake was killed by the
kernel when the shared machine ran out of memory (at 4.5 GB) and was
restarted at detailed route from the saved global route.

qld_ctxmem went through global route with 618 hold buffers (548 after clock
tree synthesis and 70 after global route), and the flow's metrics after
global route give +548.9 ps setup and +30.3 ps hold slack on global-route
parasitics. An earlier run at commit 76325d2, with the same RTL, reached the
same setup slack and hold buffers and was stopped at the start of detailed
route for lack of memory. Its run on 2f2e486 is described after Table 6. The
last complete layout of qld_ctxmem is that of commit 44b9f2e,
before any-row lanes, holds, soft loads and abort, with 18,496 routed nets,
no DRC violation, +567.1 ps setup at WC and +5.0 ps hold at BC.

qld_cnu at build layout_rows4 went through clock tree synthesis with 262 hold
buffers and +311.1 ps setup slack on estimated parasitics, and reached global
route. qld_vnu went through clock tree synthesis with 315 hold buffers and
+422.4 ps setup slack before it passed. No layout of qld_cnu at any MAX_ROWS
has finished detailed route.
Its only earlier figures are those of commit 44b9f2e at MAX_ROWS = 8 (47,344
cells), which went through global route with +410.3 ps setup and +10.4 ps
hold slack at WC on global-route parasitics. Before afaaa2a, qld_vnu last
finished at commit 44b9f2e, before its hold stages, with 16,581 routed nets,
no DRC violation, +479.2 ps setup at WC and +10.3 ps hold at WC.

The worst setup path of the 25% layout of qld_seq (+86.9 ps at WC) runs from
pass_start_i through the slot issue logic to seq_ready_next_o without a flop.
In qld_top this is one cycle from the pass_start flop of qld_sched through
qld_seq and back into the pick of qld_sched. The unit layouts do not time it
whole (section 4). make synth-layout does, before placement, and the worst
path of the block has +434.1 ps there (Table 5, commit f5d12f0). From commit
976d18b on, seq_ready_next_o is formed from registers of qld_seq alone, so
the path ends at the flops of qld_seq and no longer returns to qld_sched in
the same cycle.

3.4 Gate Level
--------------

make gls runs the qld_top netlist of make synth-layout in Icarus on the ASAP7
cell models and the macro models of syn/qld_fakeram.v, once for a top-level
test (make gls-top) and once for the reset from X. The cells run without
delays, because Icarus ignores their specify blocks. A macro model returns X
except in the cycle after a read. Both runs start every flop and macro word at
X, hold reset low for eight cycles with every input idle, and from then on
check at every cycle that pready_o, pslverr_o, desc_ready_o, desc_full_o,
sreq_valid_o, s_axis_tready_o, m_axis_tvalid_o and irq_o are known (and
sreq_o, m_axis_tuser_o and m_axis_tlast_o while their valid is high). The
reset run then idles for 2,000 cycles and reads the ID register.

The top-level test idles for 100 cycles and reads the ID register. It then
programs code l824_z16 into code slot 0 over APB, submits the seven jobs of
Table 8, answers their sense requests and collects the output stream. Its
vectors are written at every run by model/qld_ref vectors into
$(OBJ)/syn/gls/vectors: the APB writes (LLR tables 0 and 1, the code table and
code registers, STALL_PASSES of 2 and the queue configuration), the
descriptors, the sense planes of every job and the output beats that the
model gives for it. Queue 1 is latency class, so its jobs take the reserved
context and both contexts decode. Job j, counting from 0, decodes frame j of
seed 1, so qld_ref decode with the same options repeats it pass by pass.

Table 8 gives the jobs and the results that the model expects.

.. table:: Table 8. Jobs of make gls-top

   =====  =====  =====  =======  ========  ====  =============  ==========  =====  ==========
   Job    Queue  Sense  RBER     Errors    Cap   Result         Iterations  Flips  Syn_weight
   =====  =====  =====  =======  ========  ====  =============  ==========  =====  ==========
   0x1A7  0      HARD   0        0         4     CORRECTED      0           0      0
   0x1A8  0      HARD   1.5e-2   4         8     CORRECTED      2           4      0
   0x1A9  1      HARD   8e-2     20        3     UNCORRECTABLE  3           85     56
   0x1AA  1      SOFT2  4e-2     14        8     CORRECTED      4           14     0
   0x1AB  0      HARD   6e-2     20        12    STALLED        2           47     68
   0x1AC  1      SOFT3  6e-2     22        10    STALLED        7           14     30
   0x1AD  0      SOFT1  3e-2     5         8     CORRECTED      2           5      0
   =====  =====  =====  =======  ========  ====  =============  ==========  =====  ==========

The errors are hard-read bits that differ from the codeword. Every output
beat is compared in its tag and in all 256 data bits with the model's beat of
the same job, so a CORRECTED job is checked in its 16 data beats and every job
in every field of its status record, the sequence number included. The
testbench also checks that the packets of one queue leave in submission
order, that no segment mixes two jobs or runs past 16 beats, that the status
beat ends a segment, and that a held beat stays unchanged. m_axis_tready_i is
low one cycle in five. Every sense request must name a submitted job with its
queue, class, plane count and column count. The sense source sends segments
of up to 16 beats and puts a pending latency-class load first at every
segment boundary. After the last packet CTX_BUSY and ERR_STATUS must read 0,
and every APB access must complete without PSLVERR. A job run that does not
complete in 20,000 cycles fails.

make gls passed on the tree at commit 17cae82, on the netlist of make
synth-layout of the same RTL as the second run of Table 5 (181,453 cells).
Table 9 gives its results. Icarus ran about eight to eleven cycles a second on
the shared machine, and a synthesis from scratch adds about 7 minutes to the
run time.

.. table:: Table 9. Results of make gls

   ==============================================  ======================================
   Item                                            Value
   ==============================================  ======================================
   Jobs equal to the model in every beat           7 of 7, 71 output beats
   Cycles from the first descriptor to the last    964
   status beat
   Unknown control outputs after reset             0 in both runs
   ID register                                     0x514C_4401
   Top-level test                                  3 min 16 s for 1,537 cycles
   Reset run                                       About 3 min 45 s for 2,016 cycles
   Compile and the flow's timing step              17 s and 31 s
   Whole of make gls with the synthesis up to      7 min 50 s
   date
   ==============================================  ======================================

make gls-top passed again on commit f5d12f0, on the netlist of the third run
of Table 5, whose code tables of qld_seq are split over three rows of
fakeram7_128x64. All seven jobs matched the model in 964 cycles and 71 output
beats, as before. The reset run of make gls was not repeated on that netlist.
make gls ran again on commit 976d18b, on the netlist of the fourth run of
Table 5, which holds the reworked scheduler. All seven jobs matched the model
in 1,091 cycles and 71 output beats, with every control output known from
reset. The cycle count differs from that of the earlier runs because the
scheduler orders the passes of the two contexts differently. The reset run
that follows kept every control output known for 2,000 cycles. make gls ran
once more on commit 6e5b159, on the netlist of the fifth run of Table 5, whose
RTL is the present one. All seven jobs matched the model in 964 cycles and 71
output beats, with every control output known from reset, and the reset run
kept every control output known for 2,000 cycles. The whole of make gls-top
gls, the synthesis included, took 15 min 26 s.

To show that the comparison can fail, the top-level test of commit acc831b was
run once on the same netlist with a copy of the vectors kept outside the
repository, in which one data bit of beat 3 of job 0x1A8 and the flips field
of the status record of job 0x1AB were changed. The run reported exactly those
two beats and failed. A copy of the testbench that holds reset at X instead of low fails
with 434 unknown values (commit 44b9f2e), so the known-value check can fail
too.

The same testbench and vectors were also run on the RTL in a Verilator build
made for the purpose, with the same 964 cycles. Gate-level runs cover only the
synthesis netlist of the layout build, with no delays, and no queue abort,
input error or reset under traffic (doc/known_issues.rst).

3.5 Units at Full Size
----------------------

Every unit but qld_cnu was also synthesized and timed alone at the default
build by make synth-UNIT, on the tree at commit 3259e93, whose RTL equals that
of 4da5fa0. Table 10 gives the results. Each unit meets 450 MHz at WC before
placement. The worst path of every unit starts at an input port, whose SDC
budget takes 30% of the period. Among the endpoints that the timing reports
list (up to 2,000 a unit), the worst path that starts at a register has
+724.3 ps of slack (in qld_sched). Each run used one thread on the shared
machine.

.. table:: Table 10. Units alone at the default build (make synth-UNIT)

   ==========  =======  ======  ==================  ========  ======================================  ==========
   Unit        Cells    Flops   Macros              WC setup  Worst path                              Run time
   ==========  =======  ======  ==================  ========  ======================================  ==========
   qld_vnu     377,954  56,756  none                +584.2    c2v_meta_i to the hold line             11 min
   qld_perm    175,406  23,184  none                +1222.3   inv_meta_i to an inverse rotator stage  4 min
   qld_sched    50,318   5,647  none                +275.9    sched_cfg_i to a qld_share level        3 min
   qld_intake   39,054   7,388  none                +598.6    desc_i to desc_ready_o                  1 min
   qld_ctxmem   36,673     310  80 fakeram7_128x64  +145.9    save_wr_valid_i to a save RAM address   49 s
                                1 fakeram7_256x256
   qld_llrmap   12,272   2,279  none                +770.9    load_timeout_i to the idle counter      22 s
   qld_seq       8,986   1,180  50 fakeram7_64x28   +276.2    pass_start_i to a code-table address    19 s
   qld_out       6,395   1,166  none                +1092.9   ctx_info_i to the eligible vector       15 s
   ==========  =======  ======  ==================  ========  ======================================  ==========

qld_sched was synthesized alone again by make synth-sched on six trees of
the scheduler rework, given in Table 11. Commit afaaa2a holds the scheduler
before credit per issued slot and the admission tiers, 83cf9b4 holds them
with the summed bulk weight of qld_admit formed as a chain of adders, 4fb0a5e
forms it as a balanced tree, and 2f2e486, whose RTL is that of the present
tree before the bounded admission order, registers BUCKET_RATE and
BUCKET_DEPTH in qld_share. Commit 3faac8d holds the bounded admission order
with the keyed displaced tier, and 6e5b159, whose RTL is the present one, adds
the bulk context count of the entitlement.
The first figure for afaaa2a is the first of that tree at the default build,
because its earlier runs were at the layout build only.

.. table:: Table 11. qld_sched alone at the default build (make synth-sched)

   ========  =======  ======  =========  ==================================================
   Commit    Cells    Flops   WC setup   Worst paths
   ========  =======  ======  =========  ==================================================
   afaaa2a   53,264   5,763   +84.0      sched_cfg_i (BUCKET_RATE) to the bucket level of
                                         qld_share. pass_result_i to at_cap_q +94.0
   83cf9b4   70,463   7,755   -446.3     queue_cfg_i to the summed bulk weight of qld_admit
                                         (174 endpoints failing). pass_result_i to
                                         code_busy_o -182.7, sched_cfg_i to the bucket
                                         level -151.0
   4fb0a5e   70,328   7,755   -56.6      sched_cfg_i (BUCKET_RATE) to the bucket level of
                                         qld_share (17 endpoints failing). pass_result_i to
                                         code_busy_o +6.0
   2f2e486   71,470   7,771   +72.1      pass_result_i to at_cap_q. pass_result_i to
                                         code_busy_o +131.1, sched_cfg_i to the round span
                                         of qld_share_credit +154.3. The bucket level is
                                         not among the ten worst endpoints
   3faac8d   72,164   8,374   -76.9      pass_result_i to code_busy_o (41 endpoints
                                         failing, all from pass_result_i). pass_result_i
                                         to at_cap_q -32.8
   6e5b159   73,063   8,374   +37.2      pass_result_i to at_cap_q. pass_result_i to
                                         code_busy_o +70.5, sched_cfg_i to the round span
                                         of qld_share_credit +231.5
   ========  =======  ======  =========  ==================================================

On 4fb0a5e the design failed setup by 56.6 ps at WC before placement, on 17
endpoints of the token-bucket level. The path started at sched_cfg_i, whose
SDC budget takes 30% of the period, and ran through the refill, the cap, the
debit and the debt floor of the level in one cycle. Commit 2f2e486 registers
BUCKET_RATE and BUCKET_DEPTH beside the bucket, so a rate write takes effect
one cycle later (interface specification, section 8.2), and the refill path
starts at flops. qld_sched then meets 450 MHz at WC before placement with
+72.1 ps, on a path from pass_result_i, whose port budget also takes 30% of the
period. The worst paths from pass_result_i to the pass decision moved from
-182.7 ps on 83cf9b4 to +6.0 ps on 4fb0a5e and +131.1 ps on 2f2e486 with no
change to their logic, which shows how much the mapping of this module varies
with the rest of it. The runs took 9 to 35 minutes on the loaded machine (14
minutes and 694 MB for 2f2e486). The credit per issued slot and the admission
tiers add about 18,000 cells and 2,000 flops to qld_sched, and the bounded
admission order about 1,600 cells and 600 flops. The paths from pass_result_i
to the pass decision are the same logic in the last three rows and moved from
+72.1 ps to -76.9 ps and +37.2 ps with the mapping of the rest of the module
(known issues, item 31). The run of 6e5b159 took 6 minutes and 740 MB.

Table 12 gives the worst setup path at WC into and out of the named registers
of qld_sched in the run of 2f2e486, as make synth-sched reports them. The
timing was run again on the same synthesis result with the present timing
script. Every path into the pass pick starts at pass_result_i, whose port
budget takes 30% of the period.

.. table:: Table 12. Named registers of qld_sched at WC (make synth-sched, 2f2e486)

   =============  ==========================================  ========  ==========================================  ========
   Registers      Worst path in, from                         Slack     Worst path out, to                          Slack
   =============  ==========================================  ========  ==========================================  ========
   Owed matrix    code_cfg_i                                  +844.9    at_cap_q                                    +1179.0
   Pass pick      pass_result_i                               +394.5    pass_cmd_o (port)                           +1452.8
   Bucket debt    slot_i                                      +528.4    the bucket level                            +1104.2
   Bucket level   rate_q (the registered BUCKET_RATE)         +650.8    the bucket level                            +656.4
   Admission key  sched_cfg_i                                 +1266.3   admit_tbl_o (port)                          +833.4
   =============  ==========================================  ========  ==========================================  ========

qld_ctxmem holds the RAMs of one context. make synth-ctxmem maps them into 80
fakeram7_128x64 and one fakeram7_256x256, which is 720,896 macro bits per
context, the same mapping as Table 4.

qld_cnu was not run alone. It holds the working banks of 20 rows x 256
columns with their any-row selects, and at the layout build it is already
72,424 cells (Table 2), so at full size it is the bulk of the block and would take most
of the time of make synth.

4. Limits of the Results
========================

The fakeram models have one timing view, which is used at both corners, and no
layout, so their GDS cells stay empty. OpenSTA warns (STA-1111) that the
fast-corner library of the platform has timing groups on the XOR, XNOR and
half-adder cells that the slow-corner library lacks. This was not analysed
further.

The unit layouts do not time the wires between units. Each unit gets 70% of
the period for its own part of a path that crosses a port. qld_cnu is laid out
at MAX_ROWS = 4 only (section 2), so at MAX_ROWS = 8 its size and timing are
known from synthesis alone.
