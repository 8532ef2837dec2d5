=========================
Quinebaug-LDPC Synthesis
=========================

1. Flow
=======

make synth runs the synthesis of the stock OpenROAD flow on ASAP7 for the
default build (Z = 256, four contexts, 5-bit messages, 16 queues, MAX_ROWS =
20) at 450 MHz (2,222 ps), followed by an OpenSTA run at the slow (WC) and
fast (BC) corners. syn/config.mk and syn/constraints.sdc hold the set-up. The
SDC sets maximum input and output delays of 30% of the period and separate
minimum delays on every port. qld_ram_sp maps every array over 4,096 bits to
fakeram7 macros. make synth-layout runs the same at the layout build (Z = 16,
two contexts, MAX_ROWS = 8).

2. Results
==========

The figures of Table 1 were measured by make synth on the tree at commit
e865692, which holds every unit before the fair-share scheduler was added.
They are taken before placement, with ideal clocks and no wire parasitics, so
the slack is optimistic.

.. table:: Table 1. Full-size synthesis (make synth)

   ==========================================  ==========================================
   Item                                        Value
   ==========================================  ==========================================
   Cells                                       2,036,893
   Flops                                       308,054
   Latches                                     0
   Macros                                      200 fakeram7_128x64, 20 fakeram7_256x256
   Standard-cell and macro area                393,175 um2
   Worst setup slack at WC                     +511 ps (desc_i to desc_ready_o)
   Worst register-to-macro path at WC          +662 ps (qld_cnu drain control to a save RAM)
   Run time and peak memory                    2 h 8 min, 7.5 GB
   ==========================================  ==========================================

Table 2 gives the RAM bits of one context, logical and as mapped to macros.

.. table:: Table 2. RAM bits per context at the default build

   =====  ==============  ==============  ===========================
   RAM    Logical bits    Macro bits      Macros
   =====  ==============  ==============  ===========================
   chan   163,840         262,144         4 x fakeram7_256x256
   sign   180,224         262,144         32 x fakeram7_128x64
   save   76,800          131,072         16 x fakeram7_128x64
   hd     40,960          65,536          1 x fakeram7_256x256
   Total  461,824         720,896
   =====  ==============  ==============  ===========================

The macro bits are 56% above the logical bits, because the 88-word sign banks
and the 75-word save RAM fill 128-word macros. make synth-layout gives 244,343
cells, 48,532 flops and 12 fakeram7_128x64 macros with +715 ps of setup slack
at WC.

These figures predate the split of the channel RAM into an even and an odd
bank of 80 words (microarchitecture, section 8.3). By the shape rule of the
RAM wrapper each bank now maps to 16 fakeram7_128x64 macros, so the channel
RAM of a context takes 32 macros with the same 262,144 macro bits. make synth
has not been run since the split.

3. Layout
=========

make pnr has not been run on the design. The layout build is still about six
times the 40,000 cells above which the requirements ask for reduced sizes or a
unit-by-unit layout, mostly because the context RAMs of that build stay in
flops. Both the choice of a smaller layout configuration and the timing of the
fair-share logic added after this run are open (doc/known_issues.rst).
