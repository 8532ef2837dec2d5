===========================
Quinebaug-LDPC Verification
===========================

1. Approach
===========

The C++ reference model (model/) is written from the interface specification
alone, and so are the top-level harness and its scenarios (dv/tb/). The
harness links the model, drives the block at its ports like firmware, a sense
source and a DMA sink would, and checks every job against the model's decode of
the same channel LLRs. The units with the hardest datapaths (qld_cnu, qld_perm
and qld_vnu) also have testbenches of their own, each with a reference written
in the testbench.

Every run is self-checking, uses fixed seeds, starts from random initial state
(Verilator --x-assign unique --x-initial unique with +verilator+rand+reset+2) and
runs with the concurrent assertions of every module enabled. A run that hangs is
stopped by the harness's cycle watchdog and fails. The descriptor source presents
a descriptor only once its queue is enabled, because a descriptor accepted into a
disabled queue completes ABORTED, and only where desc_full_o shows room.

2. Checks
=========

The harness applies the checks of Table 1 to every job.

.. table:: Table 1. Per-job checks

   =====================================  ==================================================
   Check                                  Source of the expected value
   =====================================  ==================================================
   Result, iterations, flips, syndrome    Model decode of the same LLRs
   weight
   Data beats of a CORRECTED job          Model hard decisions
   Full syndrome of a CORRECTED job       Harness syndrome of the full output (full output
                                          bit set)
   Exactly one status record per job      Harness job table
   Per-queue order and sequence numbers   Harness job table
   Segment framing, TLAST and TUSER       Interface specification, section 5
   Sense request order, load tags and a   Interface specification, section 4
   new generation for every load of a
   context
   Register reads, PSLVERR, no wait       Interface specification, section 7
   states on registers
   =====================================  ==================================================

A job that the harness disturbs on purpose has a set of allowed outcomes
instead of one. Table 2 gives them. An ABORTED record must carry one of the
allowed reasons, no data beats and 0 in iterations, flips and syndrome weight,
and any other result must match the model exactly.

.. table:: Table 2. Allowed outcomes of disturbed jobs

   ==================================================  ==================================================
   Job                                                 Allowed outcome
   ==================================================  ==================================================
   Disabled code slot, sense above 3, or queue         ABORTED, DESC, in order and with no sense request
   disabled at acceptance
   Load with a wrong plane field, two beats swapped,   ABORTED, INPUT
   a plane end or a 16th beat without TLAST, or a
   plane other than the last cut short by an early
   TLAST
   Last plane cut short by an early TLAST, or source   ABORTED, TIMEOUT
   silent before the end of the load
   Queue aborted, no sense request seen                ABORTED, queue abort (a request is allowed only
                                                       if sreq_valid_o rose by the abort cycle, and its
                                                       beats are then sent in full)
   Queue aborted while its load streams                ABORTED, queue abort
   Queue aborted after its load, no output beat shown  ABORTED with queue abort, or the model's result
   by the abort cycle
   Queue aborted, first output beat shown by the       The model's result
   abort cycle
   ==================================================  ==================================================

A packet can start inside the block well before its first beat shows, so a
job past its load may end either way. A faulted job whose queue is aborted may
also end with its fault's reason. Descriptors of the queue being aborted,
of a queue being enabled, and naming an LLR table or code slot being rewritten
are held back around the write, so no acceptance or admission is in doubt.

Runs of the contract cases also check the error registers. Table 3 lists the
checks.

.. table:: Table 3. Error register checks

   ==================  ==========================================================================
   Register or port    Check
   ==================  ==========================================================================
   ERR_STATUS          After the run it holds exactly the bits of the events made: stray beats
                       sent, INPUT and TIMEOUT reasons seen, bad descriptors and descriptors for
                       a queue at or above NUM_QUEUES accepted. A write of ones clears it
   STRAY_COUNT         Equals the stray beats sent since the last reset. A beat is sent as stray
                       only while no unfinished job holds its load tag
   irq_o               Never high while no enabled error could have been made. After the run it
                       equals ERR_STATUS & IRQ_ENABLE being nonzero, and it falls within two
                       cycles of the clear
   ABORT_STATUS        Polled during abort runs. In the decode cycle of each read a bit must be
                       set exactly while a job accepted before an earlier abort of its queue
                       has a status beat still to transfer. It reads 0 after the run
   CODE_CTRL in use    Set while a job of the slot is still loading, clear after the run
   ==================  ==========================================================================

3. Measurements
===============

The targets are measured at the ports and through the performance counters
of the interface specification (section 7.3). The counters are captured by a
snapshot before any queue is enabled, at every share window when one is
asked for, and after the run. Table 4 gives each measure.

.. table:: Table 4. Measures

   ====================  ==========================================================  ==============
   Measure               Definition                                                  Target
   ====================  ==========================================================  ==============
   issue-two             Change of PERF_OCC2_ISS over change of PERF_OCC2, whole     At least 90%
                         run
   issue-two-window      The same in every share window of full length               At least 90%
   held passes           Change of PERF_HELD in each share window                    Reported
   share                 Error of every backlogged queue in every measured window,   Within 10%
                         as the interface specification defines it (section 8.4)
   latency               Acceptance to status beat of each latency job accepted      400 + 160 x
                         while every bulk context holds a bulk job                   (iterations
                                                                                     + 1) cycles
   wait for a context    Per queue, longest and mean time at the head of the queue   Reported
   ====================  ==========================================================  ==============

The wait for a context of a descriptor runs from the latest of three cycles
(its acceptance, the enable of its queue, and the rise of sreq_valid_o for
the previous request of its queue) to the rise of sreq_valid_o with its own
request. Descriptors of one queue are admitted in order, so this is the time
the descriptor spends at the head of its queue. A descriptor that fails its
check has no request and is not counted.

Backlog is followed in every cycle from the first snapshot on. The first
window starts before any queue is enabled, so no queue is backlogged in all
of its cycles and it is never measured.

With --share-min-weight W the share target is asserted for the queues of
weight W and above, and the lighter queues are reported only. The team's run
uses W = 4, because a weight-1 queue of its sixteen is owed 3.9 passes a
window and one pass is 26% of its share.

The latency bound applies only while the token bucket holds a pass of the
latency job's code (interface specification, section 8.5). With
--latency-tokens each latency job is released only after a BUCKET_LEVEL read
shows that much. With --reserve the harness writes SCHED_CTRL before any queue
is enabled and expects SCHED_STATUS to read the same value while every
context is free. The sense requests show the context of every admission, so
a bulk job admitted to the highest context from the cycle in which a write
that sets the reserve completes is an error.

A run with --assert-targets exits with status 2 when targets were missed and
every other check passed, and with status 1 on any functional error. Each
make target-* rule runs its scenario that way through dv/run_target.sh. A
miss fails the rule unless dv/tests/known_misses.txt lists the scenario and
the measure (the name before the parenthesis of the target line), and every
entry there is also in doc/known_issues.rst. A listed miss prints its figures
and a line marked KNOWN.

4. Tests
========

``make test`` runs every unit and top-level test and ends with a line of
passed and failed counts. A test that fails and is listed in
dv/tests/known_failures.txt is reported as known and does not fail the run.
Every such test also appears in doc/known_issues.rst. The top-level scenarios
are defined in dv/tb/tb.mk, and the builds they run on are given in
dv/builds.mk. Table 5 lists them.

.. table:: Table 5. Tests

   ====================  =========  ==========================================================
   Target                Build      Purpose
   ====================  =========  ==========================================================
   unit-model            none       Model self-test, hand-worked cases, compiler rules
   unit-cnu              several    Banks, moves, drain and restore, c2v, check state
   unit-perm             several    Every shift both ways, back to back, resets
   unit-vnu              several    Posterior, v2c, clamps, split columns, holds, flips,
                                    and qld_seq into qld_vnu (hold bubbles, chase limit)
   unit-llrmap           two        Sense checks, stray and stale beats, timeouts, soft-plane
                                    merge, chase reads, resets (qld_llrmap with qld_ctxmem)
   unit-intake           two        Registers, PSLVERR cases, queues, acceptance checks,
                                    abort marks, code slots in use, resets
   top-team              default    The team's run (60 frames in CI)
   top-random            default    Random hard jobs, back-pressure, input gaps
   top-error-free        default    Error-free frames stop after pass 0
   top-edge              default    Shifts 0 and Z - 1, two-slot columns
   top-saturated         default    Saturated, confidently wrong LLRs
   top-short-mix         default    Short code mixed with the default code
   top-rotate3           default    Three contexts rotating through bank S
   top-rotate4           default    Four contexts rotating, terminal results at switches
   top-regs              default    Register read-back and error responses
   top-bad-desc          default    Invalid sense mode, disabled code slot and a queue disabled
                                    for the first half of the run, all ABORTED DESC in order
   top-soft              default    SOFT1 to SOFT3 jobs mixed with hard ones, three LLR tables
   top-z64-two-ctx       z64        Two contexts alternating for more than 60 passes each
   top-z64-random        z64        Random jobs, two codes, back-pressure
   top-z64-reset         z64        Resets in mid-traffic, APB access in the first cycle after
   top-z64-error-free    z64        Error-free frames at Z = 64
   top-latency-admit     z64        Latency jobs never hold every context while bulk waits
   top-fullqueue         z64        A full queue blocks only itself, then resumes
   top-z64-soft          z64        Soft and hard jobs over four queues, four LLR tables and
                                    two codes, with back-pressure and input gaps
   top-z64-soft-sat      z64        Soft jobs at RBER 1.2e-2 whose reliable reads map to
                                    saturated LLRs, so wrong bits read as reliable are
                                    confidently wrong
   top-z64-stall         z64        STALL_PASSES 3, jobs end STALLED as the model says
   top-z64-llr-rewrite   z64        LLR table of a loading soft job rewritten, the job keeps its
                                    copy and later jobs take the new table
   top-z64-sense-faults  z64        Every sense fault of Table 2 on 30% of the loads under
                                    traffic, LOAD_TIMEOUT 2000, stale beats after records,
                                    aborted jobs retried with the same job ID
   top-z64-sense-chase   z64        The same at another seed, where a chased latency load fails
                                    on a wrong plane field
   top-z64-reset-stale   z64        Resets in mid-traffic with stale beats, a descriptor for a
                                    missing queue and an APB access in the first cycle after,
                                    lost jobs resubmitted with their job IDs
   top-z64-abort         z64        40 queue aborts aimed in turn at hard jobs queued, loading,
                                    decoding, held by back-pressure and sending output, aborted
                                    jobs retried with the same job ID
   top-z64-abort-gen     z64        The same at another seed and abort rate, where a context's
                                    load after an abort must still take a new generation
   top-z64c3-abort       z64c3      The same with soft jobs, two codes and two bulk contexts, so
                                    aborts also meet long loads and staged and draining contexts
   top-z64-bad-desc      z64        Bad descriptors, a queue disabled for the first half of the
                                    run and descriptors for queues at or above NUM_QUEUES under
                                    traffic
   top-z64-periphery     z64        Every register field, every PSLVERR case, interrupts, reset
                                    alone with an access on every port in its first cycle, code
                                    slots refused while in use and rewritten while idle
   top-z64c3-latency-    z64c3      Latency bound while bulk SOFT3 and SOFT2 jobs load, decode
   soft                             to the cap and correct, asserted
   top-z64c3-random      z64c3      Three contexts, seven queues
   top-layout            layout     Layout size, Z = 16, MAX_ROWS = 8
   top-z128-edge         z128       Shifts 0 and Z - 1, two-slot columns at Z = 128
   top-z128-random       z128       Eight contexts, 6-bit messages, 16 queues
   top-util              z64c3      Issue-rate counters and occupancy
   top-share             z64c3      Fair share over 20,000-cycle windows at 4:2:1:1, credit
                                    conservation (known failure, see the known issues)
   top-share-two         z64c3      Fair share at 3:1, the bound asserted
   top-share-even        z64c3      Fair share at 1:1, the bound asserted
   top-share-four-open   z64c4      Fair share at 4:2:1:1 with the reserve cleared, four bulk
                                    contexts, the bound asserted
   top-share-binary-     z64c4      The same at 8:4:2:1, the bound asserted
   open
   top-share-four-       z64c4      Fair share at 4:2:1:1 with the reserve set and an idle
   reserve                          latency queue, three bulk contexts, the bound asserted
                                    (known failure)
   top-share-binary-     z64c4      8:4:2:1 with the reserve set and an idle latency queue,
   reserve                          three bulk contexts, the bound asserted (known failure)
   top-share-team        z64c4      The team's weights with the reserve cleared, every job
                                    completes, the weight-4 and weight-8 queues asserted and
                                    the weight-1 queues, every wait for a context and the
                                    longest absence from one reported (known failure)
   top-share-binary-c3   z64c3      8:4:2:1 on two bulk contexts, every job completes, shares
                                    reported
   top-share-team-flat   z64c4      Weights 4,4,4,4 and twelve of 1, every job completes,
                                    shares reported
   top-share-closed      z64c4      3:1 with each job submitted 100 cycles after the previous
                                    status (--closed-loop), the bound asserted
   top-share-short       z64c4      Code r867_z64 of 120 slots a pass, issue rate asserted in
                                    every window, held passes counted
   top-share-soft        z64c4      4:2:1:1 with soft jobs at cap 60, shares reported
   top-share-latency-    z64c4      A backlogged latency queue beside 4:2:1 bulk queues, its
   stream                           slots asserted within the bucket's allowance in every
                                    window and the bulk shares asserted among themselves
   top-share-class-      z64c4      Weight and class of busy queues rewritten in mid-traffic
   change                           (--class-change), SHARE_LIMIT and SHARE_GRACE programmed,
                                    every job bit-exact, shares reported
   top-layout-rows4      layout\_   Build of the qld_cnu layout (MAX_ROWS 4), code l420_z16,
                         rows4      hard and soft jobs bit-exact
   top-latency           z64c3      Latency bound with bulk jobs at capped 60 iterations,
                                    asserted
   top-latency-shallow   z64c3      The same with BUCKET_DEPTH of one pass (144 slots)
   top-latency-restore   z64c3      Two bulk contexts alternating and latency releases swept
                                    over the phases of a bulk pass in steps of 8 cycles, so a
                                    bank-S restore starts just before some latency admissions,
                                    latency bound asserted
   top-latency-toggle    z64c4      Reserve cleared under four bulk SOFT3 jobs at cap 60 and
                                    set again, SCHED_STATUS rise, no bulk admission to the
                                    highest context after the set, latency bound asserted
   top-chase-pause       z64c3      Latency loads paused 2,000 cycles in mid-pass, the chased
                                    pass abandoned, issue rate over the pauses at least 90%
   top-chase-pause-      z64c3      Latency loads paused 500 cycles beside decoding bulk
   short                            contexts, issue rate over the pauses at least 90%
   top-latency-boundary  z64c3      Latency pass 0 is the first pass started after its first
                                    beat while bank S holds a bulk context, latency bound
   top-latency-          z64c3      Latency loads interleaved with hard bulk loads beside
   interleave                       decoding contexts, issue rate asserted
   top-latency-          z64c3      The same with SOFT3 bulk loads
   interleave-soft
   top-lanes             default    Weight-4 columns on rows 0, 4, 8 and 12 and five rows that
                                    pairwise share columns (any row from every lane)
   top-weights           default    Columns of weight 1, 5, 9 and 20, hold 4
   top-r95               default    8 x 160 rate-0.95 code with rows of 80 edges
   top-limits            default    20 rows, 160 columns, 704 circulants, 296 slots, shifts 0
                                    and Z - 1
   top-hold-mix          default    Codes of hold 0 and 4 in the two code slots, jobs of both
                                    in flight at once
   top-z64-lanes,        z64        The same five codes at Z = 64, both code tables read back
   top-z64-weights,                 in top-z64-hold-mix
   top-z64-r95,
   top-z64-limits,
   top-z64-hold-mix
   top-z64-hold23        z64        Codes of hold 2 and 3 in the two code slots, columns of
                                    three and four slots (test list of dv/cover/cover.mk)
   top-z64-quantum-max   z64        QUANTUM 65,535 with weight-1 queues, so the pick and
                                    admission keys saturate (test list of dv/cover/cover.mk)
   unit-sched            several    Admission, deficits, bucket through rate and depth changes,
                                    bank S, chasing, stall stops, failed loads, bad heads,
                                    queue aborts, and record-only admissions against the
                                    displaced flags in the qld_admit bench
   ====================  =========  ==========================================================

Each contract case fails when what it asks for did not happen: a sense fault
kind never injected, an abort target never caught, no LLR rewrite landing
during a load, no code-slot write tried both in use and idle, or no job that
the model stalls.

The full target scenarios run outside CI as make target-util, target-share
and target-latency at the default build, each of them failing on a miss that
dv/tests/known_misses.txt does not list. make fer compares the model's
soft-read FER with the sum-product reference (doc/fer.rst). Table 6 lists the
scenarios added with the reserve control, held passes and the fair-share
rework. The CI tests of Table 5 assert the same scenarios at Z = 64. make
share-model runs the pass-level model of the fair-share rules over the same
scenarios, and the fair-share model document sets its predictions beside the
figures of these targets.

.. table:: Table 6. Target scenarios of the reserve, held passes and fair-share rework

   ===========================  ==================================================================
   make target                  Scenario
   ===========================  ==================================================================
   target-share-four            4:2:1:1 with the reserve set and an idle latency queue (three bulk
                                contexts)
   target-share-four-open       4:2:1:1 with the reserve cleared (four bulk contexts)
   target-share-binary-open     8:4:2:1 with the reserve cleared
   target-share-even            1:1, beside target-share-two at 3:1
   target-share-team            The team's run with the reserve cleared. The weight-4 and weight-8
                                queues are asserted. A weight-1 queue is owed 3.9 passes a window
                                and one pass is 26% of its share, so it misses by arithmetic, and
                                its figures are reported only
   target-share-binary-c3       8:4:2:1 on NUM_CTX 3 with the reserve set (two bulk contexts,
                                z64c3 build), every job completes, shares reported
   target-share-team-flat       Weights 4,4,4,4 and twelve of 1, every job completes, shares
                                reported
   target-share-closed          3:1 with each job submitted 100 cycles after the previous status
   target-share-short           4:2:1:1 on three bulk contexts with code r867 (120 slots), issue
                                rate asserted in every window, shares reported
   target-share-soft            4:2:1:1 on three bulk contexts with SOFT3 and SOFT2 jobs at cap
                                60, shares reported
   target-share-latency-stream  A latency queue kept backlogged beside 4:2:1 bulk queues on three
                                bulk contexts, latency slots within the bucket's allowance and
                                bulk shares asserted
   target-share-class-change    Weight and class of busy queues rewritten in mid-traffic, shares
                                reported
   target-latency-hard-shallow  target-latency-hard with BUCKET_DEPTH 144
   target-latency-soft-shallow  target-latency-soft with BUCKET_DEPTH 144
   target-latency-restore       Three bulk contexts in turn, latency releases swept over the
                                phases of a bulk pass, latency bound
   target-latency-toggle        Reserve cleared and set again under four bulk SOFT3 jobs at cap
                                60, status bit, admissions and latency bound
   ===========================  ==================================================================

5. Formal Proofs
================

5.1 Properties
--------------

Five units are proved with SymbiYosys at small sizes. The properties of a unit
are written once, in a property module under dv/formal/ that is bound into the
unit. With FORMAL defined, the macros of dv/formal/qld_prop.svh make each
property an immediate assertion in a clocked block, which is the form Yosys
reads. Without it they make a concurrent assertion, so the same properties
also run in every Verilator build that contains the unit: the top-level
harness, unit-intake (qld_queues), unit-llrmap (qld_ctxmem) and unit-sched
(qld_sched and qld_share).

The inputs of a unit are constrained by assumptions taken from the interface
specification and from the port contracts of its neighbours. In simulation
the assumptions are checked like assertions, so the tests also show that the
neighbours keep each contract. A proof starts in reset, and reset may be
asserted again in any later cycle. Where a property needs state that the ports
do not show, such as the place of one watched descriptor, the property module
keeps that state itself, and invariants over the unit's own registers carry
the induction.

Table 7 lists the properties of each unit.

.. table:: Table 7. Proved properties

   ==========  ===============================================================================
   Unit        Properties
   ==========  ===============================================================================
   qld_queues  Any one accepted descriptor reaches the head of its queue after exactly the
               descriptors ahead of it have been popped, with its own fields, sequence number
               and reason (DESC, or queue abort when an abort of its queue came after its
               acceptance). Full, empty, desc_ready_o, the bad flag and the drop flag are exact
               against a count of pushes and pops
   qld_out     Every status beat belongs to exactly one job whose context is DONE and has sent
               no record, and carries that job's result, reason, iterations, flips and
               syndrome weight. The records of a queue carry sequence numbers 0, 1, 2 and so
               on. A context is released once and only after its record. Data beats belong to
               a job whose record is still to come, and hard-decision reads name the job being
               sent
   qld_ctxmem  Every RAM enable of the context comes from an access that names the context,
               every write (the merge write-back included) carries the tag of the job that owns
               it, and read data leaves the context only for its own read of the cycle before
   qld_share   The deficit of every queue equals the credit granted to it less the slots
               charged to it and the credit it forfeited, plus the debt forgiven to it, and
               a queue is never forfeited and forgiven in one cycle. Every deficit stays within
               plus or minus 2^16 - 1, at or below the credit limit once that limit has held
               for a cycle, and at or above minus the debt limit while that limit has never
               fallen. Every issued slot is charged once. The token bucket stays at or below
               its depth and above the largest debt, a debit of a job without kept priority
               stops at zero, and a debit of a job that keeps it stops at minus its capped
               passes, (iter_cap + 1) x slots. In a bounded run of its own, the carry-save
               granted, forfeited and forgiven totals equal the sums of their terms, and
               granted equals charged plus forfeited less forgiven plus the deficits, live and
               in every snapshot
   qld_sched   A job is admitted only to a FREE context. A pass starts only for a live context
               that is not DONE, and never while a pass of that context is in flight. Bank S
               holds the check state of one job: a held copy is alone in S, a drain and a
               restore never name the same job, and every job that S names is live. A pass
               takes F from S only for the job held there. S takes B only with no drain or
               take pending, and a restore still running then is cancelled in the same cycle
   ==========  ===============================================================================

Table 8 gives the assumptions. Each one is also an assertion in the Verilator
builds.

.. table:: Table 8. Input assumptions

   ==========  ===============================================================================
   Unit        Assumptions
   ==========  ===============================================================================
   qld_queues  Only a valid head is popped, and an abort names a built queue
   qld_out     Every context is FREE in the first cycle after reset, its tag names its own
               index and its queue is built. A DONE context keeps its job, queue, sequence
               number, code and class, keeps its record from the cycle after its packet has
               started, and leaves DONE only to FREE and only after its release. Two live
               contexts never hold the same queue and sequence number. The sizes and output
               mode of a code slot held by a DONE context do not change
   qld_ctxmem  Every access that names the context carries the tag of its owner, and the
               owner does not change in the cycle after a loader access
   qld_share   Every context holds a built queue, and a code slot holds at most 296 slots. The
               totals run also fixes the weights at 1 to 4 and the quantum at its reset value
   qld_sched   One pass result per started pass, issued slots only for passes in flight, a
               pass start only when qld_seq is ready, bank moves reported only when asked for,
               a restore never ending before the drain it overlaps, abandons only of chased
               passes, load ends only of running loads, aborts of built queues, and releases
               only of DONE jobs, one release each
   ==========  ===============================================================================

The proofs cut logic that no property depends on, which only widens what is
proved. The RAMs of qld_ctxmem return a free value in every cycle
(dv/formal/qld_ram_sp_free.sv). qld_share has the outputs of its multipliers (the
round span of qld_share_credit included), admission keys and pick order cut to
free values, and the qld_sched proof cuts
the whole of qld_share, so every pick order and bucket level is covered.

5.2 Runs
--------

``make formal`` runs every task of Table 10 and every broken copy of Table 9,
with work folders under obj/formal/, and ``make formal-UNIT-TASK`` runs one
task. A proof by k-induction
passes its base case and its induction step at the depth given, and a bounded
proof checks every trace of that many cycles from reset. sby ends with 0 only
on a pass, so a failed property, an undecided induction, a timeout or an error
fails the target. ``make formal-ci`` runs the tasks that finish within five
minutes on one core.

Every unit also has a cover task, which must reach each of its cover
statements, so that no proof passes because the assumptions leave no trace.
The covers reach, among others, a full queue, a watched descriptor with seven
ahead of it, one popped after an abort of its queue, two records of one queue
in order, a release beside another finished job, a merge write-back beside a
decoder read, an owner change, a bucket in debt at the floor of its job, a
second pass of a job, a pass started from S, a restore overlapping a drain and
a take that stops a restore.

Each proof is also run against a copy of the RTL with one line broken, and
``make formal-broken`` fails unless every copy fails its proof. Table 9 names
the faults.

.. table:: Table 9. Broken copies

   ==========  =================================================  ==========================
   Unit        Fault in the copy                                  First property to fail
   ==========  =================================================  ==========================
   qld_queues  Full one entry early                               p_full_exact
   qld_out     A context in order when its sequence number is     p_eligible_order
               not the next one of its queue
   qld_ctxmem  Loader writes taken whatever context they name     p_chan_load_self
   qld_share   A slot charged to every queue but its own          p_every_slot_charged
   qld_sched   The same context picked again while its pass is    p_one_pass
               in flight
   ==========  =================================================  ==========================

Table 10 gives the runs. Sizes are those of the sby files. The times are
wall-clock times of single runs on the shared machine with other jobs running,
so they vary by a factor of about two.

.. table:: Table 10. Proof runs

   ================  ===================================  ==================  ========  ==========  =======
   Task              Size                                 Mode                Time      Covers      CI
   ================  ===================================  ==================  ========  ==========  =======
   qld_queues        NUM_QUEUES = 4                       k-induction, 3      55 s      4 of 4      yes
   qld_out           Z = 16, NUM_CTX = 3, NUM_QUEUES = 4  k-induction, 3      53 s      4 of 4      yes
   qld_ctxmem        Z = 16, MSG_W = 5, MAX_ROWS = 8,     k-induction, 3      10 s      5 of 5      yes
                     context 1
   qld_share         NUM_CTX = 3, NUM_QUEUES = 4          k-induction, 2      83 s      9 of 9      yes
   qld_share totals  NUM_CTX = 3, NUM_QUEUES = 4,         bounded, 7          37 s      (as above)  yes
                     weights 1 to 4, QUANTUM 8
   qld_sched         NUM_CTX = 3, NUM_QUEUES = 4          bounded, 24         600 s     6 of 6      no
   ================  ===================================  ==================  ========  ==========  =======

The cover tasks take 8 s to 89 s and the broken copies 6 s to 192 s.

5.3 Limits
----------

The proofs are made at small sizes only, and each unit is proved alone
against its assumptions. The isolation of the context memories is proved for
qld_ctxmem under the tag contract of its producers. Of the producers, only the
hard-decision reads of qld_out (p_read_owner) and the pass commands of
qld_sched (p_start_live) are proved to carry the owner's tag. The loader, the
sequencer and the write-back paths of qld_cnu and qld_vnu are checked in
simulation only.

qld_sched is proved only to a depth of 24 cycles. The bound covers admission,
a load end, several passes and a complete take, drain and restore, because
the assumptions let results and bank moves arrive after a single cycle, but
not the real pass length. k-induction was not tried, because the context
table, bank S and the chase state would need many more invariants.

The carry-save granted, forfeited and forgiven totals of qld_share are checked
only to a depth of 7 cycles, at fixed weights and the reset quantum, with the
round span cut to a free value so that rounds come within the depth. Before
the credit rework no solver (yices, boolector, bitwuzla and abc) got past the
first round at cycle 5 with free credits in runs of up to ten minutes, and
k-induction did not finish either. An equality between a carry-save tree and
the sum of its terms is hard for them. The same identity is asserted in every
simulation (a_credit_conserved and p_credit_conserved), and the credit of each
queue is proved without bound through p_queue_accounted.

6. Coverage
===========

6.1 Measurement
---------------

``make coverage`` builds every harness build and unit testbench again under
obj/cover with Verilator's --coverage-line and --coverage-user, runs the CI
test list on them (every top-level test of dv/tb/tb.mk and dv/cover/cover.mk
and every unit test of dv/unit/\*/unit.mk, without the model self-test) and
merges the data files with verilator_coverage. Verilator 5.052 records two kinds
of code point under --coverage-line: line points on every statement block and
case item, and branch points on both arms of every if (an if without else
included) and every conditional operator. The hierarchy is dropped from every
point before the merge, so a unit counts once, with every instance in every
build and unit testbench merged. verilator_coverage --write-info writes the
line points and the branch points to two lcov files, and lcov gives the lines
hit per source file and the branch arms taken. make coverage needs lcov (the
Debian package, version 2) and stops with an error when it is missing.

The property modules of dv/formal/ are bound into the harness builds and carry
code points of their own. They are testbench code, so they are left out of the
per-unit table, which lists the RTL files of rtl/qld.f without qld_pkg. No
exclusion range is used for them.

The target is 90% of lines and 90% of branches in every unit. A unit below it
fails the target unless it is listed in dv/cover/known_misses.txt, which holds
the same items as the known-issues list. The target also fails when a test
fails (other than a listed known failure), when a test writes no data file,
or when a cover point is not hit and not listed. The table and the list of
cover points are printed at the end of the run, and ``make cover-report``
prints them again from the data of the last run.

Continuous assignments carry no line point in Verilator, so the line figure
counts the lines of procedural blocks and functions. Their conditional
operators do carry branch points. An excluded point is
listed in dv/cover/exclude.txt with its file, its line range, the text that
the first line of the range must still hold and the reason. The report fails
when that text is no longer there or the range holds no point, so an exclusion
never moves onto other code when a file changes.

6.2 Units
---------

The figures of Table 11 were measured by ``make coverage`` on commit 7512ad6,
whose RTL is that of commit 040c81e, before qld_admit was split out of
qld_sched. They have not yet been measured on the present RTL of commit
976d18b, whose coverage run had built three of its six harness builds when this
section was written. The units marked with an asterisk have changed since
commit 040c81e, so their figures are not final, and qld_admit has no figure
yet.

.. table:: Table 11. Line and branch coverage per unit

   ==================  ===============  ==============  ==========
   Unit                Lines            Branches        Excluded
   ==================  ===============  ==============  ==========
   qld_intake \*       109/109, 100%    75/75, 100%     none
   qld_queues          47/47, 100%      45/45, 100%     none
   qld_share \*        143/143, 100%    74/76, 97.4%    3 ranges
   qld_sched \*        185/185, 100%    109/110, 99.1%  none
   qld_sched_bank \*   96/96, 100%      50/50, 100%     none
   qld_sched_stall     10/10, 100%      6/6, 100%       1 line
   qld_admit \*        not measured     not measured    none
   qld_llrmap          103/103, 100%    69/69, 100%     none
   qld_seq \*          110/110, 100%    77/77, 100%     none
   qld_ctxmem          52/52, 100%      41/41, 100%     none
   qld_ram_sp \*       4/4, 100%        4/4, 100%       none
   qld_cnu             100/100, 100%    57/57, 100%     1 range
   qld_cnu_stage       63/63, 100%      27/27, 100%     none
   qld_perm            6/6, 100%        2/2, 100%       none
   qld_rotator         16/16, 100%      12/12, 100%     none
   qld_vnu             75/75, 100%      38/38, 100%     none
   qld_out             105/105, 100%    70/70, 100%     none
   qld_top \*          10/10, 100%      2/2, 100%       none
   ==================  ===============  ==============  ==========

In the run on commit 7512ad6, three branch arms were not taken. The negative
saturation of the pick key and of the admission key in qld_share needs a queue
whose deficit lies more than 32,768 slots per unit of weight below zero, which
no test reaches. In qld_sched, a bad descriptor popped by admission in the
cycle of an abort of its own queue was not reached.

The exclusions are given in Table 12. The three ranges of qld_share.sv hold
the same functions as before, which now stand further down the file.

.. table:: Table 12. Excluded code points

   =======================  ==========  ======================================================
   File                     Lines       Reason
   =======================  ==========  ======================================================
   qld_share.sv             86 to 93    Constant function, called only at elaboration to set
                                        a localparam
   qld_share.sv             115 to 120  Verilator 5.052 never counts an if arm that ends in a
                                        return from a function (checked on a small
                                        testbench). The else arms of both ifs are counted
   qld_share.sv             580 to 600  Constant functions, called only at elaboration to size
                                        the adder tree
   qld_sched_stall.sv       50          Saturation guard of the count of passes without gain.
                                        A job decides at most 255 passes after pass 0, so the
                                        count never passes 255
   qld_cnu.sv               536 to 538  Failure arm of an assertion helper, which also returns
                                        from a function
   =======================  ==========  ======================================================

6.3 Cover Points
----------------

The functional cover points are cover property statements in modules of
dv/cover/ that are bound into the harness builds, so no RTL file holds them.
qld_cover_ports watches the ports of qld_top, qld_cover_sched the ports of
qld_sched and qld_cover_seq the ports of qld_seq. Verilator counts each with
--coverage-user, and the report reads the counts from the annotated sources of
the merged data. qld_sched keeps the abort, context-table, pass and decision
ports that qld_cover_sched watches after qld_admit was split out of it, and a
held pass starts only after the decision of the pass before it, so the
scheduler points keep their meaning. Table 13 gives every point and its result
in the run on commit 7512ad6.

.. table:: Table 13. Functional cover points

   ===========================  =========  ==================================================  ===========
   Cover point                  Module     Hit when                                            Result
   ===========================  =========  ==================================================  ===========
   cp_corrected,                ports      A status beat carries the result                    all hit
   cp_uncorrectable,
   cp_stalled
   cp_aborted_desc,             ports      A status beat carries ABORTED with the reason       all hit
   cp_aborted_input,
   cp_aborted_timeout,
   cp_aborted_abort
   cp_sense_hard,               ports      A descriptor of the sense mode is accepted          all hit
   cp_sense_soft1 to 3
   cp_hold_0 to cp_hold_4       seq        The first slot of a pass of a code with hold H      all hit
                                           issues
   cp_column_1 to cp_column_5   seq        The last slot of a column that issued in one to     all hit
                                           five slots
   cp_chase_to_end              sched      A chased pass 0 reaches its decision                hit
   cp_chase_abandoned           sched      A chased pass 0 is abandoned                        hit
   cp_abort_queued              sched      An abort while its queue has a waiting head         hit
   cp_abort_loading,            sched      An abort while a context of the queue is loading,   all hit
   cp_abort_ready,                         ready, decoding in a pass, decoding between
   cp_abort_in_pass,                       passes or done
   cp_abort_between_passes,
   cp_abort_done
   cp_err_unmapped              ports      PSLVERR, address not in the register map            hit
   cp_err_missing_queue         ports      PSLVERR, queue register of a missing queue          hit
   cp_err_table_outside         ports      PSLVERR, code-table slot above 295 or word above 4  hit
   cp_err_misaligned            ports      PSLVERR, address bits 1:0 not zero                  hit
   cp_err_strobe                ports      PSLVERR, write with pstrb_i not all ones            hit
   cp_err_read_only             ports      PSLVERR, write of a read-only register              hit
   cp_err_llr_sign              ports      PSLVERR, LLR entry of the wrong sign                hit
   cp_err_weight_zero           ports      PSLVERR, QUEUE_CFG weight 0                         hit
   cp_err_abort_queue           ports      PSLVERR, ABORT of a missing queue                   hit
   cp_err_slots_value           ports      PSLVERR, CODE_SLOTS count or hold out of range      hit
   cp_err_code_locked           ports      PSLVERR, code-slot write while enabled or in use    hit
   cp_err_ctrl_in_use           ports      PSLVERR, CODE_CTRL write refused while in use       hit
   cp_class_to_latency,         ports      A QUEUE_CFG write changes the class of a queue      both hit
   cp_class_to_bulk
   cp_class_change_busy         ports      The same while the queue holds jobs                 not hit
   cp_held_pass                 ports      A PERF_HELD read returns a nonzero count            hit at
                                                                                               976d18b
   cp_order_across_queues       ports      A status beat leaves while another queue owes a     hit
                                           record of a descriptor accepted earlier
   cp_order_within_queue        sched      A done context waits while an earlier job of its    hit
                                           queue is undecided
   cp_queue_full                ports      A bit of desc_full_o is set                         hit
   cp_full_queue_blocks         ports      A descriptor waits with desc_ready_o low            hit
   ===========================  =========  ==================================================  ===========

Two points were not hit in that run. No harness option changes the class of
a queue that holds jobs, because the harness programs each class once before
traffic, so cp_class_change_busy stays listed in dv/cover/known_misses.txt and
in the known issues. Held passes were not built then. On commit 976d18b the
harness reads PERF_HELD at the end of every share window, and cp_held_pass was
hit 9 times in top-share alone, run on the z64c3 coverage build with the
options of Table 5. The other points have not been run on that commit.

6.4 Run Time
------------

``make coverage`` runs outside CI, because it needs about 7,000 CPU seconds,
which is about an hour on two cores. Nearly all of it is spent compiling the
instrumented C++. Table 14 gives the times measured on the shared 8-core
machine. The first five rows are from the run on commit 7512ad6, made with at
most three compiler or simulator jobs at once and a load average near 20. The
run was not measured end to end in one go, because the builds were made in two
batches before the last run of the tests.

.. table:: Table 14. Run time of make coverage

   ==================================================  ===========  ==========
   Step                                                Wall (s)     CPU (s)
   ==================================================  ===========  ==========
   Default harness build, two compiler jobs            1,298        1,430
   z64c3, layout and z128 harness builds, one job      2,132        2,048
   each, one after another
   z64 harness build, two compiler jobs                about 900    663
   Seven unit testbench builds with their six unit     2,684        not taken
   tests, one job each
   Tests and report (make coverage JOBS=3, every       394          459
   build up to date)
   Layout harness build on commit 976d18b, one         1,252        625
   compiler job, four jobs at once
   ==================================================  ===========  ==========

The measured CPU time on commit 7512ad6 is 4,600 seconds without the unit
builds, and the unit builds add up to 2,684 seconds more. The run on commit
976d18b (make coverage JOBS=4 TB_JOBS=1) builds six harness builds, the z64c4
build being new, four at a time with one compiler job each, at a load average
near 18. Its layout build took 625 CPU seconds, in line with the 2,048 seconds
of the three smaller builds before. That run has not been timed end to end, so
7,000 CPU seconds is still the figure, and the z64c4 build adds to it.
