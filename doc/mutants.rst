=============
Mutant Table
=============

1. Mutants
==========

A mutant is a deliberate test bug. It changes one line of the RTL, and it is
applied only to a copy of the tree, never to the design itself and never
through a switch in the product. A mutant is killed when the test named for
it fails on that copy, so the table measures whether the tests notice a fault
in the lines they are meant to cover.

The table is kept in dv/mutants/mutants.tsv. Each row holds an identifier, the
file, a line number, the kind (control or datapath), the operator, the old
text, the new text, the test target and the status. An empty new text means
that the line is removed. The header of the table records, for every draw,
the commit the lines were drawn from, the seed and the shuf version, and it
lists the rows that have left the table and the row that came back.

2. Drawing
==========

2.1 Candidate Lines
-------------------

Lines are drawn from the units that qld_top instantiates and from the units
they instantiate in turn: qld_intake, qld_queues, qld_sched, qld_admit,
qld_share, qld_sched_bank, qld_sched_stall, qld_llrmap, qld_seq, qld_ctxmem, qld_cnu,
qld_cnu_stage, qld_perm, qld_rotator, qld_vnu and qld_out. The package, the
RAM wrapper and the top-level wiring are not drawn from. A candidate line
holds logic, which means a continuous or procedural assignment, a return
value, a branch condition or an instance port expression with an operator.
Lines inside a Checks or Unused section, inside a synthesis-off region, or in
port lists, declarations and loop headers are not candidates. A line whose
text occurs twice in its file is not a candidate either, because it could not
be found again by its text. A candidate must also admit at least one operator
of section 2.3.

2.2 Control and Datapath
------------------------

A line is control when it is a branch condition, or when the name of the
signal it assigns contains one of the control words of draw.py as a whole
word between underscores. Index expressions are dropped from the name first,
and for a struct member only the last field counts. The control words name
handshakes, flags, states, pointers, picks and the bank S sequence (for
example valid, ready, state, pend, ptr, pick, drain and restore). A return
value counts under the name of its function. Every other line is datapath.

2.3 Operators
-------------

Each operator acts on the first place in the expression where it applies,
outside index brackets, cast widths and replication counts. Table 1 lists the
operators.

.. table:: Table 1. Mutation operators

   ===================  ======================================================
   Operator             Change
   ===================  ======================================================
   invert-condition     A branch condition c becomes !(c)
   drop-negation        A logical negation is removed
   eq-ne                == becomes != and != becomes ==
   and-or               && and || swap, and so do binary & and |
   add-sub              Binary + and - swap
   swap-ternary         The two results of a ?: swap
   relational-boundary  < and <= swap, and so do > and >=
   off-by-one           A literal compared against grows by one
   flip-constant        1'b0 and 1'b1 swap, and so do '0 and '1
   drop-reset           An assignment in a reset branch is removed
   ===================  ======================================================

2.4 Draws
---------

The pools of control and datapath candidates are sorted by file and line, and
shuf draws the requested number of lines from each. The random source of shuf
is a byte stream of SHA-256 digests of the seed, the pool name and a counter,
so the same commit and seed always give the same rows. Each drawn line then
gets one operator, drawn by shuf in the same way from the operators that
apply to it. A table is committed before any of its new rows is run.

Table 2 lists the draws.

.. table:: Table 2. Draws

   ====  =========  ==============  =======  ========  =======
   Draw  Commit     Seed            Control  Datapath  Rows
   ====  =========  ==============  =======  ========  =======
   1     ce0d9fb    qld-mutants-1   15       15        m01-m30
   2     e4da1a7    qld-mutants-2   4        2         m31-m36
   ====  =========  ==============  =======  ========  =======

A later draw (draw.py with a higher draw number) only adds rows, never on a
line that the table already holds. It draws as many control and datapath
lines as have left the table, so the table kept 15 of each until row m24
came back (section 2.6). It now holds 31 rows, 15 control and 16 datapath.
Identifiers are never reused. The rows of a later draw are numbered on from
every row drawn before, including rows that have left the table. The files
qld_queues, qld_share, qld_sched_bank, qld_sched_stall and qld_cnu_stage were split from
their parents after the first draw and take part from the second.

2.5 Test Targets
----------------

A line of qld_cnu or qld_cnu_stage is run against unit-cnu, a line of qld_perm
or qld_rotator against unit-perm, and a line of qld_vnu against unit-vnu. For
the other units a line in a reset branch is run against top-z64-reset. The
remaining lines go to the test of Table 3, or to top-z64-random where the
table names none.

.. table:: Table 3. Tests of other lines

   ===============  ================================================  ======================
   File             Lines                                             Test
   ===============  ================================================  ======================
   qld_intake       Register file sections (address decode through    top-z64-periphery
                    configuration registers)
   qld_intake       Queue abort                                       top-z64-abort
   qld_intake       Error status and interrupt, counter control       top-z64-periphery
   qld_queues       Abort progress                                    top-z64-abort
   qld_queues       Code-slot use                                     top-z64-periphery
   qld_share        Event register, performance counters              top-z64c3-latency-soft
   qld_llrmap       Every line                                        top-z64-sense-faults
   qld_sched_stall  Every line                                        top-z64-stall
   ===============  ================================================  ======================

The rows of the first draw keep the tests they were drawn with, under which
every qld_llrmap line went to top-z64-random. The qld_share row of Table 3 was
added after the second draw had been run (section 4.1). The register-file
sections of qld_intake went to top-regs at the first two draws, and they go to
top-z64-periphery since the run at commit 976d18b, because that test also
kills every such row and needs no build at Z = 256.

2.6 Keeping the Table Current
-----------------------------

A row is found again by its old text, not by its line number. apply.py looks
for a line of the row's file whose text equals the old text once runs of
blank space are squeezed to one, because Verible realigns the columns of an
assignment when a neighbouring line changes. Where the text occurs more than
once, the occurrence nearest to the recorded line number is taken. The line
number is therefore kept up to date when the RTL moves, and it is the line at
the commit of the last run (section 4), not the line of the draw.

A row leaves the table only when its copy does not build or its old text is no
longer in its file. Table 4 lists the rows that have left, with the reason and
the commit at which their text was gone.

.. table:: Table 4. Rows that left the table

   ===  =================  ========  =======  =======  ==================================================
   ID   Line at the draw   Kind      Gone at  Back at  Reason
   ===  =================  ========  =======  =======  ==================================================
   m01  qld_intake.sv:279  control   e4da1a7           The start term waits on posted writes instead of
                                                       the code-table request
   m03  qld_cnu.sv:490     control   e4da1a7           The restore chain moved to qld_cnu_stage and
                                                       takes s_cancel_restore_i
   m06  qld_sched.sv:183   control   e4da1a7           load_done_i was replaced by load_end_valid_i
   m09  qld_seq.sv:99      control   e4da1a7           The fetch counter of a pass was rewritten
   m19  qld_sched.sv:269   datapath  e4da1a7           The cast on the shared pick index was dropped
   m24  qld_sched.sv:666   datapath  e4da1a7  015a438  The bank S hold moved to qld_sched_bank, where
                                                       the compare takes ctx_tag_i
   ===  =================  ========  =======  =======  ==================================================

Row m24 came back at commit 015a438 with its original fault. At the draw its
line was the bank S hold term of the compare in qld_sched that keeps a DONE
context from becoming FREE while bank S names its job. That term now lies on
line 325 of qld_sched_bank.sv, where it compares the hold tag with
ctx_tag_i[c] and is ORed with the cancel terms into s_busy_o, which qld_sched
reads for the same release. The row applies the same eq-ne change to that
compare and came back with its test, top-z64-random. At the first run the row
had been waived, because its fault only delayed the return of a context to
FREE and no fixed-seed test saw another effect. It came back listed as
survived, and unit-sched now kills it (section 5.2).

Six further rows (m04, m13, m16, m17, m26 and m30) differ from the RTL of
e4da1a7 only in blank space, so they stay in the table. Rows m11 and m25 were
drawn on qld_sched.sv and moved with their unchanged lines when admission was
split out into qld_admit.sv.

Every row was found again by its old text in the RTL of commit 976d18b, which
holds the reworked scheduler, and every copy built. No row left the table, so
no third draw was made, and only line numbers changed. Row m28 matches three
lines of qld_sched.sv (the admission default, the abort and the stopped load).
Its line number names the admission default it was drawn on, which is also the
nearest of the three to it.

2.6.1 Changes after the Draw
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every version of dv/mutants/mutants.tsv from the first table (commit 9668e31)
to commit 015a438 was compared row by row, and the reasons were taken from the
commit messages and from the history of this document. Table 5 lists, in
order, every change of a row's file, operator, old text, new text or test
after its draw, and the rows that left or came back. Line numbers and
statuses changed at every run and are not listed. No operator changed, no row
was drawn again and no fault was rewritten. The old and new text changed only
for m24, whose compare moved to another file, reads ctx_tag_i and is followed
by the cancel term.

.. table:: Table 5. Changes of rows after their draw

   ===================  ========  =======  ==============================================================
   Rows                 Column    Commit   Change and reason
   ===================  ========  =======  ==============================================================
   m01, m03, m06, m09,  row       defd1c0  Left the table, because the old text was gone from the RTL of
   m19, m24                                e4da1a7 (Table 4)
   m32                  test      9f8c23a  top-z64-random to top-z64c3-latency-soft, because
                                           top-z64-random reads no performance counter and the row
                                           survived it
   m36                  test      1390e0c  top-z64-random to top-z64c3-latency-soft, for the reason of m32
   m28                  test      717e146  top-z64-random to top-z64-bad-desc, which kills the row once the
                                           harness compares ABORTED records with zeros (section 5.2)
   m33                  test      aa7b4b2  top-z64-random to top-chase-pause-short, a test written because
                                           the row survived every other test (section 5.2)
   m11, m25             file      33c5a06  qld_sched.sv to qld_admit.sv, because admission was split out
                                           of qld_sched with these lines unchanged
   m02, m05, m07, m10,  test      d2d4414  top-regs to top-z64-periphery, which also kills every
   m12, m15                                register-file row and needs no build at Z = 256
   m33                  test      2b7c710  top-chase-pause-short to unit-sched, because the row survived
                                           the pause test on the reworked scheduler and unit-sched kills it
   m24                  row,      015a438  Came back on qld_sched_bank.sv with the old text
                        file,              ``|| (hold_q && hold_tag_q == ctx_tag_i[c]) || cancel_any;``
                        old, new           and the new text that has != in place of ==
   m24                  test      cb6cb49  top-z64-random to unit-sched, whose bench now checks the cycle
                                           in which a finished context is freed (section 5.2)
   ===================  ========  =======  ==============================================================

3. Runs
=======

3.1 Tests
---------

make mutant-ID applies one row to a copy of the tree in OBJ/mutants/ID,
builds the test's executable there with OBJ inside the copy, and then runs the
test target. make mutants runs every row whose unit is listed in MUTANT_UNITS
of dv/mutants/mutants.mk. MUTANT_RECORD=1 writes each result into the status
column.

Where ccache is installed (apt package ccache), every copy compiles through
it. CCACHE_DIR defaults to OBJ/ccache and CCACHE_BASEDIR to the top of the
tree, so a copy under OBJ/mutants hits the objects of the main build when OBJ
is a folder of the tree at the same depth (obj, as in CI). Verilator splits
the design into a few large objects that include one header of declarations.
A mutant that changes only logic recompiles the objects that hold it (one or
two of the 19 generated files of the default harness for m05 and m07). A
mutant that changes the declarations, as m04 and m15 do, recompiles every
design object, and only the harness and Verilator runtime objects come from
the cache.

Table 6 gives the results that a run records.

.. table:: Table 6. Run results

   ==========  ============================================================
   Result      Meaning
   ==========  ============================================================
   killed      The test's own command failed, including a stop by its
               cycle watchdog or by an assertion
   survived    The test passed with the mutant applied
   equivalent  The test passed, and eqy proved the mutant equivalent to the
               design (section 5)
   waived      The test passed, and the row is waived with a written reason
               (section 5)
   no-build    The copy did not build. The row leaves the table
   gone        The old text is no longer in the file. The row leaves the
               table
   timeout     No result within MUTANT_TIMEOUT seconds of wall-clock time
               (600 by default). This is not a kill
   error       The test failed before its own command ran, or its command
               could not be started. This is not a kill
   ==========  ============================================================

A survivor must get a new test that kills it, or be proved equivalent with
eqy or mcy. At most two survivors may be waived, each with its reason. make
mutants accepts an equivalent or waived row surviving.

3.2 Proofs
----------

make mutant-prove-ID applies one row to a gate copy of rtl/, keeps an
unchanged gold copy beside it in OBJ/mutants/ID-eqy-BUILD, and runs eqy with
dv/mutants/eqy/ID.eqy, or with dv/mutants/eqy/UNIT.eqy where the row has no
script of its own. The proof uses the parameters of one build of
dv/builds.mk (z64 by default, layout for qld_cnu and qld_vnu, set by
MUTANT_PROOF_BUILD).
MUTANT_RECORD=1 writes equivalent into the status column when the proof
passes.

Every partition that differs between the design and the mutant must be
proved by property-directed reachability (abc pdr) from the reset, which is a
proof without a depth bound. prove.sh compares the gold and gate netlists of
every partition and fails the row when a partition that differs was proved
any other way. The environments of qld_out, qld_ctxmem, qld_sched and
qld_admit form one partition and use pdr alone. The qld_cnu and qld_vnu
environments have many partitions, and eqy stops at the first strategy that
decides one. pdr fails on an unchanged
partition whose unreset registers start from different values in the two
copies, so SAT induction of depth 5, in which unknown initial values are
don't-care, goes first there. A qld_cnu or qld_vnu row whose mutant changes
a partition therefore needs a script of its own that pins pdr to that
partition (m29.eqy and m35.eqy). SAT
induction alone is not trusted on a changed partition, because it passed a
deliberately broken copy of qld_sched.

A proof takes minutes, so its result is kept in dv/mutants/proofs.tsv. The
record is generated by make mutants-record and never edited by hand. For every
equivalent row that the record does not hold as current, the target runs the
proof, and only a passing proof writes the row. A row of the record holds the
identifier and file of the mutant, the SHA-256 of the unmutated file, the eqy
script and its SHA-256, the build, one SHA-256 over the build's parameters and
every other file that the proof reads (qld_pkg, the unit's other files, the
environment, the RAM box, qld_assert.svh, prove.sh and apply.py), and the old
and new text of the mutant.

make mutants-ci takes a row from the record only while every field matches the
tree, and proves the row again otherwise. A failed or undecided proof fails
the row, as before. A proof run by make mutants-ci is not written to the
record. After any change that stales a row (an edit of the unit, of qld_pkg or
of a proof script), make mutants-record is run and its record is committed
with the change.

3.3 Continuous Integration
--------------------------

make mutants-ci covers every row of the table. Each equivalent row is taken
from the proof record or proved again (section 3.2), and every other row is
applied to a copy and run against its test (section 3.1). A killed row must be
killed. A waived row passes whether its test kills it or not, and a waived row
that is killed is reported, because its waiver can then be dropped. A row
listed with any other status, such as survived or not-run, fails after its
run whatever its test did. A weakened test, an RTL change that breaks an
equivalence, or a survivor left in the table therefore fails the target. The
targets are independent and can run in parallel with make -j.

make mutants-counts reads the result that each row left in
OBJ/mutants/ID/status and prints one line of counts, followed by one line for
every row that was not killed or proved. run.sh writes the results of Table 6.
For a proof, the recipe of make mutant-prove-ID writes recorded when the row
was taken from the record, proved when eqy proved it, and not-proved
otherwise. Table 7 gives the results that the target accepts. A row without a
result file, or with a result that Table 7 does not give for its status, is
counted as failed.

.. table:: Table 7. Results accepted by make mutants-counts

   =============  ========  =========================================
   Listed status  Result    Counted as
   =============  ========  =========================================
   killed         killed    killed
   equivalent     recorded  equivalent, from the record
   equivalent     proved    equivalent, proved
   waived         survived  waived, with a line
   waived         killed    killed, with a line
   any other      any       failed, with a line
   =============  ========  =========================================

A row of a unit that MUTANT_UNITS does not list is not run by make
mutants-ci. make mutants-counts counts it as left out, gives it a line, and
adds the number left out to the counts line. The target fails when any row
failed or was left out. The default list holds every unit, and CI uses it.
MUTANT_UNITS can still be given on the command line to run the share of some
units alone, and the counts of such a run fail. Every row removes its own
result file when it starts, so after a complete make mutants-ci every result
that make mutants-counts reads comes from that run.

One check has left CI. The proof of an equivalent row whose record matches is
not run again there, because it would read the same files at the same
parameters. make mutants-record and make mutant-prove-ID still run it.

.ci/run calls make -k mutants-ci after make lint elab test, and then make
mutants-counts, also when make mutants-ci has failed, so the log of a failed
run names every row that failed. CI fails when either target fails, and with
-k every other row still runs. make test runs first, so every test that a row
names has passed on the unchanged tree before its mutant is run. Two rows run
at a time on up to four cores, and one row per two cores above that. Every
copy builds with the job counts of make test (TB_JOBS of 2 and JOBS equal to
the number of cores). The harness is generated with --output-groups 0, so
each generated C++ file is compiled alone and a copy recompiles only the files
that its fault changes. The unit testbenches are still grouped by Verilator
5.052 into as many files as there are build jobs, and a copy built with
another job count misses every object that make test left in the cache
(section 3.4). The longest start first: any proof that the record does not
hold, then the rows of the unit testbenches, then the other rows. A waived
row, or a row of any other status, takes its place in that order by its test.
.ci/run installs ccache when it is missing and keeps the cache in obj/ccache,
where make test fills it for the copies (section 3.1).

On commit 08e580c, make -k -j4 mutants-ci JOBS=2, with OBJ set to a folder
under build/ and pinned to four cores of the shared 8-core machine
(taskset -c 4-7) at a load average of 4 to 7, ran all 31 rows in 459 seconds
of wall-clock time (1,546 CPU seconds). Its compiler cache held the z64 and
z64c3 harnesses, the qld_vnu and qld_sched testbenches and the copies of the
three rows of Table 8. The 24 rows run against their tests took 16 to 179
seconds each (1,660 seconds summed), and the seven proofs were taken from the
record. Every row listed as killed was killed, and the waived rows m25 and m35
survived. The target failed, because row m24 is listed as survived and
survived top-z64-random. make mutants-counts then printed the lines below and
failed as well.

.. code-block:: text

   mutants: 31 rows, 21 killed, 7 equivalent (7 from the record, 0 proved), 2 waived, 1 failed
     m24 (rtl/qld_sched_bank.sv, top-z64-random): survived row, result survived, not accepted
     m25 (rtl/qld_admit.sv, top-z64-random): waived row, survived
     m35 (rtl/qld_vnu.sv, unit-vnu): waived row, survived

The runs below were made before CI ran the waived rows and failed on rows of
other statuses, so each of them ran only the killed rows and the proofs.

One run of .ci/run on a fresh clone of commit 380b7d3, with an empty HOME,
took 1,098 seconds of wall-clock time, of which make lint elab test took
569 seconds and make mutants-ci 529 seconds. It ran on a shared 8-core
machine whose load average stood between 6 and 13, with the command below.
FLOW_HOME is passed because make elab reads the ASAP7 macro libraries from
the flow.

.. code-block:: sh

   env -i HOME=/tmp/ci-home PATH="$PATH" FLOW_HOME="$FLOW_HOME" CI=true bash .ci/run

The proof of m29 took 451 seconds and the top-regs rows 26 to 352 seconds
each. Rows m05, m12 and m15 recompiled part or all of the design objects of
the Z = 256 harness with two jobs each. The z64, z64c3 and unit rows took 15
to 85 seconds and the other proofs 32 to 90 seconds.

At commit e4da1a7, make mutants-ci -j3 took 11.4 minutes (684 seconds) with
the compiler cache that make mutants had filled.

At commit 976d18b, make -k -j4 mutants-ci MUTANT_RECORD=1 ran with a compiler
cache filled only by a build of the z64 and z64c3 harnesses, on the shared
8-core machine at a load average between 12 and 22. The run took 1,572 seconds
of wall-clock time and ended with errors, because the proof of m29 was stopped
and row m33 survived (section 4.1). The proofs of the qld_out rows took 467 to
699 seconds each under that load, against 106 to 239 seconds at e4da1a7. The
z64, z64c3 and unit rows took 54 to 436 seconds, and the register-file rows,
now at the z64 build, 56 to 325 seconds.

On commit 2b7c710, with the same RTL and m33 against unit-sched, bash .ci/run
on a fresh clone pinned to two otherwise idle cores (taskset -c 0,1) passed in
4,604 seconds, of which make mutants-ci took 2,503 seconds with one row at a
time. On the same commit, make -k -j4 mutants-ci on six cores of the shared
machine passed in 926 seconds, with every killed row killed and every
equivalent row proved.

3.4 Run Time on Two Cores
-------------------------

A CI run is cut off after 120 minutes, and .ci/run must finish within
an hour on two cores. In the run on commit 2b7c710 above, the seven proofs
took about half of make mutants-ci (m29 alone 703 seconds), and the killed
rows ran one at a time.

The changed phases were timed on the RTL of commit afaaa2a, in a fresh clone
with OBJ=obj and the cache in obj/ccache as in CI, each pinned with taskset to
two cores of the shared 8-core machine. The load average stood between 14 and
17, and every process got about 40% of a core, so the wall-clock times below
are longer than on idle cores. The CPU seconds do not depend on the load.

- make -k -j2 mutants-record proved the seven rows in 2,230 seconds
  (1,928 CPU seconds, largest process 1.3 GB). m29 took 1,830 seconds of that
  under the load.
- The seven proofs of make mutants-ci, taken from the record, took 0.6 seconds.
- The 21 killed rows, run with make -k -j2 TB_JOBS=2 JOBS=2 (the job counts
  that .ci/run gives on two cores), m33 and m27 first, took 1,510 seconds
  (1,937 CPU seconds, largest process 0.9 GB). Every row was killed by the
  check that Table 9 names. Row m33 took 959 seconds and m04 599 seconds, and
  the other rows took 27 to 242 seconds.

make lint elab test was started first to fill the cache, on two other cores.
The rows were started once its z64 and z64c3 harnesses were built, and it was
stopped after 55 minutes, before its tests began, because the load had slowed
its default and z64c4 builds. The unit testbenches had not been built by then,
so rows m27 and m33 compiled theirs without the cache, which make test fills
in CI. Run again once every object of both copies was in the cache, m33 took
25 seconds and m27 16 seconds, so their times in the run are almost all
compilation.

In the timed run, a row whose fault changes only logic missed the cache for
the generated file that holds the mutated line (Vqld_top___024root__2.cpp for
m02) and hit it for every other design, harness and Verilator runtime object.
A fault that changes the declarations (m04 and m15) missed every design object
and the harness files that include the declarations. Paths cause no misses
while OBJ is obj (section 3.1), and the Verilator -D flags of a copy equal
those of make test. The model library is compiled again in every copy without
the cache, because its -D flag holds the path of the copy, which costs about
6 CPU seconds a row.

A first attempt built each copy with one compiler job (TB_JOBS=1 JOBS=1).
Verilator then put the eight fast design files of the z64 harness into one
generated file (Vqld_top_vm_classes_0.cpp), which missed the cache that the
two-job build of make test had filled, so every row recompiled the whole design
in one compiler process. .ci/run therefore keeps the job counts of make test
for the copies.

Summed with the earlier figures of make lint elab test (2,043 seconds) and
make formal-ci (57 seconds), these gave 3,611 seconds. Since then the harness
is generated with --output-groups 0, and rows m32 and m36, whose faults sit in
qld_share of the z64c3 harness, each took 37 seconds in place of about 1,040.
In the run of .ci/run on two cores given in the verification plan (section
6.4, Table 14), make -k -j2 mutants-ci took 718 seconds (1,398 CPU seconds),
with all 21 rows killed and the seven proofs taken from the record.

Rows m24, m25 and m35 were first run in CI as waived or survived rows
against their tests. Each was run once on the RTL of commit 015a438 with make -j2 JOBS=2 mutant-ID, one row
at a time, on the shared 8-core machine at a load average of 5 to 8. The z64
harness and the qld_vnu testbench had first been built in the same build
folder with ccache, as make test does in CI. That build folder lay one level
deeper than obj, so the include paths of a copy differed from those of the
main build, and most design objects missed the cache (3 of 34 compiles hit
for m25, 13 of 34 for m24 and 20 of 30 for m35). The build times of Table 8
are therefore longer than those of a CI run, in which a fault that changes
only logic misses only the generated file that holds it. The split between
build and test is taken from the times of the logs that run.sh writes.

.. table:: Table 8. Run time of rows m24, m25 and m35 against their first tests

   ===  ================  ========  ========  =========  ========  =======
   ID   Test              Result    Wall (s)  Build (s)  Test (s)  CPU (s)
   ===  ================  ========  ========  =========  ========  =======
   m25  top-z64-random    survived       145        142         3      250
   m35  unit-vnu          survived        40         24        16       53
   m24  top-z64-random    survived        94         92         2      176
   ===  ================  ========  ========  =========  ========  =======

The tests themselves took 21 of the 279 seconds, and the rest was
compilation. In the run of make mutants-ci in section 3.3, whose copies also
hit the objects of earlier copies, the same rows took 21, 16 and 34 seconds.

Since then m24 runs against unit-sched, whose copy took 71 seconds in a
build folder of its own, and m25 and m35 are taken from the proof record, so
CI runs one row more than before.

4. Results
==========

4.1 Runs
--------

The latest run of the whole table is that of .ci/run on two cores on commit
d9e22df (Quinebaug-LDPC Verification, section 6.4). make -k -j2 mutants-ci
took 603 seconds. Every one of the 22 killed rows was killed, m24 by
unit-sched in 125 seconds, and the nine proofs were taken from the record.
make mutants-counts printed the line below and passed.

.. code-block:: text

   mutants: 31 rows, 22 killed, 9 equivalent (9 from the record, 0 proved), 0 waived, 0 failed

Before that, the make -k -j4 mutants-ci on commit 08e580c of section 3.3 was
the first run in which the waived rows and row m24 ran. Every row listed as
killed was killed, the seven proofs were taken from the record, the waived
rows m25 and m35 survived their tests, and row m24 survived top-z64-random,
so the run failed on m24.

Before that, the latest run of every CI row was that of .ci/run on two cores
on commit 363fae3 (Quinebaug-LDPC Verification, section 6.4, Table 14), where
all 21 killed rows were killed and the seven proofs were taken from the
record. The run before it that covered every killed and equivalent row was
made on the RTL of commit 976d18b with make -k -j4 mutants-ci MUTANT_RECORD=1
(section 3.3). Every other row that was listed as killed was killed again, by
the check that Table 9 names. Row m33 survived top-chase-pause-short, and
unit-sched kills it (section 5.2). Rows m14, m16, m20, m21, m22 and m26 were
proved equivalent again in 204 to 699 seconds. The proof of m29 was stopped in
that run after 11 minutes, so that the rows could finish in the time
available, and make mutant-prove-m29 was then run alone on the same RTL, where
it proved the row equivalent in 978 seconds.

The six register-file rows of qld_intake (m02, m05, m07, m10, m12 and m15) had
run against top-regs, which builds the default Z = 256 harness. They were run
against top-z64-periphery instead, which writes and reads every register field
and every PSLVERR case at the z64 build, and it killed each of them (Table 9).
top-z64-periphery passed on the unchanged tree (64 frames, make
top-z64-periphery). Their test column now names top-z64-periphery, and so does
draw.py for the register-file sections.

Before that, every row was run against the RTL of commit e4da1a7, the commit
of the second draw, with make mutants -j3 (MUTANT_RECORD=1) on a shared 8-core
machine whose load average stood near 20. The run took 54 minutes for 30 rows.
The first copies of each executable filled the compiler cache, so a row of the
default build (top-regs) took 9 to 27 minutes and a z64 or unit row about 2
minutes once the cache was warm. Seventeen rows were killed and thirteen
survived. The baseline of every test named in the table passed on the
unchanged tree. After the survivors were resolved as sections 5.1 to 5.3
describe, 21 rows were killed, 7 proved equivalent and 2 waived, and none
survived. Row m24 has since come back listed as survived (section 2.6). Row
m28 was killed by a rerun of top-z64-bad-desc alone on the later
harness (section 5.2).

The CI run of section 3.3 ran every killed row and every proof again at
commit 380b7d3. Every killed row was killed by the check that Table 9 names,
and every proof passed once the black box of the RAM wrapper in the proof
environments took the FLOP_BITS parameter that the wrapper had gained after
e4da1a7. The qld_out and qld_ctxmem environments were then checked at the
same commit against faults that change behaviour. make mutant-prove-m18 and a
save_rd_q that ignores the write conflict, applied through a row added to a
scratch copy of the table, both failed, because pdr found their changed
partitions not equivalent.

Table 9 lists the rows, the result and the check that failed for each killed
row. Row m24 was not in the table at commit 976d18b, and its line and result
are those of section 5.2, as are the results of m25 and m35. Rows m32 and m36 were drawn with top-z64-random, which does not read the
performance counters, and they survived it. They were then run against
top-z64c3-latency-soft, which reads the counters, and were killed there. Their
test column names that test, and draw.py now maps the counter sections of
qld_share to it.

.. table:: Table 9. Mutant results, lines at commit 976d18b

   ===  =======================  ========  ===================  ======================  ==========  ==========================================
   ID   Line                     Kind      Operator             Test                    Result      Seen as
   ===  =======================  ========  ===================  ======================  ==========  ==========================================
   m02  qld_intake.sv:523        control   and-or               top-z64-periphery       killed      APB access without pready
   m04  qld_sched.sv:333         control   eq-ne                top-z64-random          killed      Cycle watchdog
   m05  qld_intake.sv:237        control   invert-condition     top-z64-periphery       killed      PSLVERR on a mapped register
   m07  qld_intake.sv:515        control   invert-condition     top-z64-periphery       killed      APB access without pready
   m08  qld_sched.sv:750         control   drop-reset           top-z64-reset           killed      Assertion a_cap_flag
   m10  qld_intake.sv:524        control   flip-constant        top-z64-periphery       killed      APB access without pready
   m11  qld_admit.sv:181         control   and-or               top-z64-random          killed      Assertion a_pop_valid
   m12  qld_intake.sv:233        control   eq-ne                top-z64-periphery       killed      PSLVERR on a mapped register
   m13  qld_sched.sv:164         control   flip-constant        top-z64-random          killed      Status record against the model
   m14  qld_out.sv:129           control   flip-constant        top-z64-reset           equivalent
   m15  qld_intake.sv:459        control   and-or               top-z64-periphery       killed      Assertion a_no_write_enabled
   m16  qld_out.sv:253           datapath  drop-reset           top-z64-reset           equivalent
   m17  qld_intake.sv:558        datapath  drop-reset           top-z64-reset           killed      Assertion m_slots_range
   m18  qld_out.sv:97            datapath  and-or               top-z64-random          killed      Assertion a_begun_sending
   m20  qld_out.sv:358           datapath  drop-reset           top-z64-reset           equivalent
   m21  qld_ctxmem.sv:331        datapath  flip-constant        top-z64-reset           equivalent
   m22  qld_out.sv:320           datapath  flip-constant        top-z64-reset           equivalent
   m23  qld_llrmap.sv:105        datapath  drop-reset           top-z64-reset           killed      Assertion a_buf_pointers
   m24  qld_sched_bank.sv:325    datapath  eq-ne                unit-sched              killed      Context freed after the cycle of rule 4
   m25  qld_admit.sv:246         datapath  flip-constant        top-z64-random          equivalent
   m26  qld_out.sv:252           datapath  drop-reset           top-z64-reset           equivalent
   m27  qld_vnu.sv:314           datapath  flip-constant        unit-vnu                killed      Flip count against the unit model
   m28  qld_sched.sv:635         datapath  flip-constant        top-z64-bad-desc        killed      ABORTED record with syndrome weight 65535
   m29  qld_cnu.sv:424           datapath  drop-reset           unit-cnu                equivalent
   m30  qld_seq.sv:385           datapath  flip-constant        top-z64-random          killed      Assertion a_take_b_written
   m31  qld_queues.sv:173        control   flip-constant        top-z64-random          killed      Assertion a_head_entry_valid
   m32  qld_share.sv:729         control   invert-condition     top-z64c3-latency-soft  killed      PERF_CYCLES against the cycle count
   m33  qld_sched_bank.sv:123    control   invert-condition     unit-sched              killed      Take of a given-up chase state
   m34  qld_llrmap.sv:252        control   invert-condition     top-z64-sense-faults    killed      Status record against the model
   m35  qld_vnu.sv:282           datapath  drop-reset           unit-vnu                equivalent
   m36  qld_share.sv:232         datapath  and-or               top-z64c3-latency-soft  killed      Issue counters disagree
   ===  =======================  ========  ===================  ======================  ==========  ==========================================

On the present tree the rows of the units changed by the bounded admission
order and the bucket fill were run again, each by make mutant-ID. Row m11,
now at qld_admit.sv:501, was killed by top-z64-random (assertion a_pop_valid).
The rows of qld_intake (m02, m05, m07, m10, m12, m15 and m17) and of
qld_share (m32, now at qld_share.sv:607, and m36) were killed by their tests
on a tree that held the present qld_intake, qld_share and qld_pkg beside the
earlier qld_admit. Row m25, now at qld_admit.sv:574, was proved equivalent
again by make mutant-prove-m25 with MUTANT_PROOFS=record (pdr, 289 s), which
rewrote its row of dv/mutants/proofs.tsv. The line column of
dv/mutants/mutants.tsv follows the moved lines. make mutants-ci in .ci/run
runs every row in every CI run.

4.2 Units
---------

Table 10 sums the rows by unit. Every unit's own tests pass, so every unit is
in MUTANT_UNITS. The mutants-ci time is what its share took in the two-core
run of section 3.4 on the RTL of commit afaaa2a, summed over its rows as
run.sh prints them, with a proof taken from the record counted as 0. The rows
ran two at a time, so the sum exceeds the wall-clock time of the run. The
proof time is that of make mutants-record in the same section, which make
mutants-ci spends again only on a row whose record no longer matches. Rows
m24, m25 and m35 did not run in CI then, so the mutants-ci column holds no
time for them (section 3.4 gives their run times), and the proof times of m25
and m35 are those of Table 12.

.. table:: Table 10. Results and mutants-ci time by unit

   ===============  ====  ======  ==========  ======  ========  ==============  ==============
   Unit             Rows  Killed  Equivalent  Waived  Survived  mutants-ci (s)  Proof time (s)
   ===============  ====  ======  ==========  ======  ========  ==============  ==============
   qld_intake          7       7           0       0         0             661
   qld_sched           4       4           0       0         0             743
   qld_admit           2       1           1       0         0              42               9
   qld_out             6       1           5       0         0              52           2,401
   qld_ctxmem          1       0           1       0         0               0             178
   qld_llrmap          2       2           0       0         0              79
   qld_vnu             2       1           1       0         0             196             106
   qld_cnu             1       0           1       0         0               0           1,830
   qld_seq             1       1           0       0         0              42
   qld_queues          1       1           0       0         0             111
   qld_share           2       2           0       0         0              59
   qld_sched_bank      2       2           0       0         0             959
   Total              31      22           9       0         0           2,944           4,524
   ===============  ====  ======  ==========  ======  ========  ==============  ==============

5. Survivors
============

5.1 Proofs
----------

Every proved row changes only a reset value or a default that the rest of the
top level never observes, so no test at the ports can kill it. The proof
compares the unit and its mutant inside a small environment
(dv/mutants/eqy/UNIT_env.sv) that holds the unit in reset in the first step,
leaves every input free afterwards (a later reset included), and states only
what the neighbouring units guarantee. Asynchronous resets are modelled by
async2sync. For qld_out, qld_ctxmem, qld_sched and qld_admit only the ports of the
environment are matched, so the unit is compared as one machine from reset.
For qld_cnu the banks are matched register by register, and the flip delay
line, the pass totals and their metadata are compared as one machine. For
qld_vnu the output stages, their slot metadata and the limit registers are
compared as one machine, and the other registers are matched by name.

eqy cuts the design into partitions at matched signals, and a matched signal
is a free input of every partition that reads it. A signal that the
environment constrains, such as the reset of the first step, is therefore left
unmatched under every name it carries in the unit and its submodules, or the
constraint is lost at the cut.

Table 11 lists what each environment states.

.. table:: Table 11. Proof environments

   ==========  ===============================================================================
   Unit        Environment
   ==========  ===============================================================================
   qld_out     The context table is FREE in the first cycle after reset, because qld_sched
               resets it and drives it from registers. hd_rd_tag and hd_rd_addr are compared
               only with hd_rd_valid, release_ctx only with release_valid, and the stream
               payload only with m_axis_tvalid_o, because that is all their readers sample.
               started_o is compared in every cycle, because qld_sched reads it in every cycle
   qld_ctxmem  The save read data is compared only in the cycle after a save read request,
               because qld_cnu samples the ORed data of every context only then. The RAMs are
               black boxes whose inputs are proved equal
   qld_sched   The syndrome weight of a context is compared only while it is DONE, because
               qld_out reads it only to build the status record of a DONE context
   qld_cnu     acc_meta_i carries no slot in the first cycle after any reset, because it
               comes from the forward metadata registers of qld_perm, which reset to zero on
               the same rst_ni
   qld_admit   Nothing beyond the reset of the first step. Every input, ctx_info_i and later
               resets included, is free, and every output is compared in every cycle
   qld_vnu     v2c_o is compared only while v2c_meta_o carries a slot, and hd_wr_data_o only
               with hd_wr_valid_o, because the forward rotators of qld_perm load v2c only for
               a valid slot and qld_ctxmem writes hard decisions only with their valid. Every
               lane of a valid slot is compared, and every other input is free
   ==========  ===============================================================================

Table 12 gives each proved row, what its fault does, the build and the time of
its proof at commit e4da1a7 in the run of section 3.3. Row m29 was proved
later (section 5.2), and rows m25 and m35 by make mutant-prove-m25 and make
mutant-prove-m35 on the RTL of commit 015a438 (section 5.3), one core each at
a load average of 1 to 8.

.. table:: Table 12. Rows proved equivalent

   ===  ==========================================================================  ======  ========
   ID   Effect of the fault                                                         Build   Time (s)
   ===  ==========================================================================  ======  ========
   m14  eligible_q is all ones for one cycle after reset, but the pick also         z64          191
        needs a DONE context, and none exists then
   m16  col_q keeps its value through reset, but it is loaded before the first      z64          191
        hard-decision read
   m20  out_user_q keeps its value through reset, but it is seen only with a        z64          239
        valid beat, and every beat loads it first
   m21  save_rd_q is 1 for one cycle after reset, so one cycle of save read data    z64           69
        is not zeroed, but no restore reads it then
   m22  iss_status_q is 1 for one cycle after reset, but iss_valid_q is 0 then      z64          126
   m26  beats_q keeps its value through reset, but it is loaded before any data     z64          106
        beat is counted
   m25  adm_tag defaults to all ones, but the default is overwritten whenever       z64            9
        adm_ctx_q names a context, and adm_ctx_q holds only RESERVED or a
        first-free index below NUM_CTX from reset
   m29  flips_q keeps its value through reset, but a pass total reads it only       layout       471
        three cycles after it was written, and never before the fourth cycle
        after reset
   m35  limit_high_q keeps its value through reset, but it is loaded in every       layout       106
        cycle after reset and read only for the slot in post_meta_q, which is
        loaded on the same edge and resets to no slot
   ===  ==========================================================================  ======  ========

Each environment was checked against a fault that changes behaviour at an
earlier commit: m06 and m18, which their tests kill, failed the qld_sched and
qld_out proofs, and a save_rd_q that ignores the write conflict failed the
qld_ctxmem proof. These checks were not repeated at commit e4da1a7. The
qld_cnu environment was checked again with dv/mutants/eqy/m29.eqy on the RTL
of commit 4da5fa0. With its first-cycle rule removed, so that a slot may reach
the accumulate stage in the first cycle after reset, pdr found the pass totals
of m29 not equivalent. The qld_admit environment fails make mutant-prove-m11,
whose fault its test kills, with a pdr counterexample at step 7, and a copy
whose tag loop skips the reserved context fails at step 3. The qld_vnu
script fails for m27 (SAT finds its partition not equivalent), for a
limit compare inverted on line 330 (pdr, step 3) and for a post_meta_q whose
reset is removed (pdr, step 2). These faults were applied to scratch copies
and are not in the table.

5.2 Resolved Survivors
----------------------

Row m24 inverts the tag compare of the copy that bank S holds. While S holds
a clean copy of one context's state, every other finished context stays busy
until that copy is used or cleared, so frees and admissions come late and
results stay bit-exact. It survived top-z64-random at the first run and again
when it came back, and on the RTL of commit 015a438 make mutant-m24 found it
surviving unit-sched (200 seconds), top-latency-admit (139 seconds),
top-z64-two-ctx (21 seconds) and top-chase-pause-short (26 seconds).
top-z64c3-latency-soft killed it in 174 seconds by its latency target, at
1,698 cycles for 7 iterations against a bound of 1,680 (1,540 without the
fault), with the longest wait of the latency queue for a context up from 4 to
169 cycles. That margin is small and rests on a performance figure, so the
qld_sched bench was given a check of the rule itself. It follows bank S from
the handshakes at the ports of qld_sched (pass starts, s_loaded, drain_done,
the restore handshake and the two cancel pulses, results and releases) and
requires a finished context to show FREE in the cycle after its release, its
last result and every transfer that names its job have cleared, and never
earlier. Rule 4 of section 4.2 of the microarchitecture document states that
cycle. The design was not changed, and unit-sched passes on it with every
free of its five builds checked. make mutant-m24 MUTANT_RECORD=1 kills the row
with unit-sched in 71 seconds ("context 7 not freed in the cycle after its
job was clear"), so its test column names unit-sched. The top-level test
top-z64c3-latency-loop, written later from the interface specification, also
kills it (make mutant-m24 with that test in a scratch copy of the table). Its
latency jobs are accepted at the status beat of the job before, and with the
fault the sense request of such a job came 134 to 777 cycles after
acceptance, against at most 9 without it, so 42 of 480 jobs missed the bound,
the worst by 641 cycles.

Row m33 is killed by unit-sched on the RTL of commit 976d18b (see the end of
this section). Row m28 is killed by a test written after the first run, and
row m29 is proved equivalent. The rows of m29 and m33 in Tables 9 and 10 give
the results of this section. m29 was proved on the RTL of commit 4da5fa0 and
m33 killed on that of 976d18b, on the shared machine of section 4.1, at a
load average between 14 and 33. Both rows then ran again in the CI run of
section 3.3, and Table 10 gives their times in the two-core run of section
3.4.

Row m28 sets the syndrome weight of an admitted job to all ones instead of
zero. A head completed without decode (a bad descriptor, or a queue abort
before the load) goes straight to DONE and keeps it. It survived
top-z64-random and the harness of commit e4da1a7, whose status check returned
before comparing an ABORTED record with zeros. The harness now makes that
check, and top-z64-bad-desc on the tree after it kills the row (13 ABORTED
records with syndrome weight 65,535), so its test column names
top-z64-bad-desc.

Row m33 makes bank B count as holding a live job whenever B is valid. The end
of a job clears B, so B names a job that is not alive only in short windows,
such as the one between the abandonment of a chased latency pass and the
return of its void result. In the z64c3 tests a pass started in such a window
only after an abandoned chase. That pass then takes the void state into S.
The take drops any copy that S held and keeps S busy for about ten cycles,
past the return of the void result, and from then on nothing is staged while
the latency load waits with tokens. The other bulk context, whose newest state
is now only in its save RAM, is not restored until the load resumes, and the
bulk context in B runs alone at 144 of every 157 cycles. Results are
unchanged.

The row survived top-z64-random, unit-sched, top-z64-abort and
top-z64c3-latency-soft at the first run. On the RTL of commit 4da5fa0 it
survived every top-level test of the z64 and z64c3 builds, including those
that assert the issue and latency targets, and top-share, a known failure,
failed with and without it. At the default build, make target-util and
target-latency passed with the fault and met every target. Their worst
latencies (1,589 cycles against 1,680 and 1,721 against 1,840) equal those of
the restore item then on the known-issues list. top-chase-pause, whose latency loads pause for 2,000 cycles,
read 90.4% issue over the pauses with the fault and 96.6% without it, and met
its 90% target both ways. A new test, top-chase-pause-short, was therefore
written from the interface specification. It pauses twelve latency loads for
500 cycles each, releases each latency job after a bulk pass start so that
bulk contexts decode through the pauses, and asserts the 90% issue target over
the pauses. The unchanged design reads 93.2% and the mutant 88.0%, so make
mutant-m33 kills the row in 118 seconds. Note that section 8.3 of the
interface specification allows a pause at most 32 idle cycles, which would
give 93.6%, and the unchanged design then spent 34.

On the RTL of commit 976d18b, whose scheduler holds passes and admits through
qld_admit, row m33 survives top-chase-pause-short. With the fault the test
read 93.6% issue over the 12 paused latency loads (all 12 abandoned), against
its 90% target, and every other target of the test was met. unit-sched checks
that no pass takes the state of a chased pass that was given up, and with the
fault that check fails, so make mutant-m33 kills the row with unit-sched in
432 seconds, and its test column names unit-sched.

Row m29 removes the reset of the flip delay line of qld_cnu. A pass total
reads the last of its three stages, which holds the flip count of three
cycles earlier, and only for a slot marked last at the accumulate stage.
After any reset the first slot reaches that stage no earlier than the second
cycle (Table 11), so every value read was written after the reset, and the
fault cannot be seen. The proof of the first run no longer holds at commit
e4da1a7, because qld_cnu.eqy matches the reset and the accumulate valid under
their names in qld_cnu_stage (u_stage.rst_ni and u_stage.acc_valid_i). The
pass-total partition is cut there and sees both as free inputs, so pdr
found a slot in the first step. SAT induction now proves that partition first, which
prove.sh rejects for a changed partition.

dv/mutants/eqy/m29.eqy leaves both signals unmatched under every name, so the
reset of the first step and the rule of Table 11 reach the pass totals. It
names that partition pass_totals and pins pdr to it, and SAT induction takes
the unchanged partitions. The proof adds no assumption to Table 11. make
mutant-prove-m29 passed at the layout build in 471 seconds. pdr proved
pass_totals in 2 seconds, SAT induction proved the other 143 partitions, and
prove.sh found pass_totals the only changed partition.

5.3 Former Waivers
------------------

No row is waived. Rows m25 and m35 were waived from the first run until
make mutant-prove-m25 and make mutant-prove-m35 proved them equivalent on the
RTL of commit 015a438 (Table 12). Their reasons are kept below, because each
proof rests on the same argument.

Row m25 makes the admission tag of qld_admit default to all ones instead of
zero. The default is overwritten whenever adm_ctx_q names a context. adm_ctx_q
is loaded only through latency_ctx_q and bulk_ctx_q from RESERVED or from the
first-free pick over the NUM_CTX contexts, which returns a context index or 0,
and all three reset to 0. Because CTX_W is 3 at every build, a
register-by-register proof cannot see that and fails on values of adm_ctx_q at
or above NUM_CTX. The proof of qld_sched as one machine from reset, which
settled the row at the first run, did not finish in 56 minutes at the z64
build once qld_sched held qld_share, qld_sched_bank and qld_sched_stall.
No test at the ports can see the default. The proof now compares qld_admit
alone as one machine from reset (dv/mutants/eqy/qld_admit_env.sv), at the z64
build, whose two contexts leave the most values of adm_ctx_q unreachable.
The same proof also passed at the z64c3 and default builds (22 and 252
seconds, not recorded).

Row m35 removes the reset of limit_high_q in qld_vnu. The register is loaded
in every cycle out of reset, and it is read only for the slot in post_meta_q,
which is loaded on the same clock edge and resets to no slot, so the value it
holds through a reset is never used. A first environment that compared the
unit as one machine from reset at the layout build ended in a counterexample
that yosys-witness could not convert into a trace, so it was not kept. The
proof now uses dv/mutants/eqy/m35.eqy, which leaves the output stages, their
slot metadata and the limit registers unmatched and pins pdr to that
partition (output_stages, 24 seconds of pdr), while SAT induction takes the
72 unchanged partitions. The widths involved do not depend on Z, and the
layout build has the default MSG_W of 5. The same proof passed at the z64
build in 576 seconds (not recorded).
