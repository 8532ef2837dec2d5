===========================
Quinebaug-LDPC Verification
===========================

1. Approach
===========

The C++ reference model (model/) is written from the interface specification
alone, and so are the top-level harness and its scenarios (dv/tb/). The
harness links the model, drives the block at its ports like firmware, a sense
source and a DMA sink would, and checks every job against the model's decode of
the same channel LLRs. qld_cnu, qld_perm, qld_vnu, qld_seq, qld_llrmap,
qld_intake, qld_sched and qld_admit also have testbenches of their own, each
with a reference written in the testbench (Table 5).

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
   latency-slots         Latency-class slots of every measured window, against the   At most the
                         allowance of the token bucket (below)                       allowance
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
uses W = 4, because its weight-1 queues miss by arithmetic (known issues,
item 2).

A share run with latency-class queues also checks their slots in every
measured window against an allowance of BUCKET_RATE / 256 x 20,000 slots, plus
BUCKET_DEPTH, plus (iter_cap + 1) x S, because the bucket starts full and one
capped job may run it into debt. The job term lets a lasting excess through,
and the allowance over the whole run is reported but not asserted. Once the
bucket is empty the latency jobs run without priority and are served by
deficit like bulk jobs (interface specification, section 8.2), so a latency
queue kept backlogged takes its fair share rather than the bucket's rate
(known issues, item 7).
top-latency-bucket-change runs every latency job with priority and checks the
allowance over each span between bucket writes, as given below.

The latency bound applies only while the token bucket holds a pass of the
latency job's code (interface specification, section 8.5). With
--latency-tokens each latency job is released only after a BUCKET_LEVEL read
shows that much. With --reserve the harness writes SCHED_CTRL before any queue
is enabled and expects SCHED_STATUS to read the same value while every
context is free. The sense requests show the context of every admission, so
a bulk job admitted to the highest context from the cycle in which a write
that sets the reserve completes is an error.

With --bucket-change C:R:D the harness writes BUCKET_RATE R and BUCKET_DEPTH
D (either can be left as it is) C cycles after traffic starts, reads
BUCKET_LEVEL after a depth write and takes a counter snapshot, which starts a
new span. With C:R:D:latency the writes also wait for a latency job to hold a
context. The option needs one latency queue and --latency-tokens, so every
latency job starts with a pass of tokens and keeps priority to its end. The
checks follow from section 8.2 of the interface specification:

* Every BUCKET_LEVEL read lies between the depth in force and minus the debt
  of one capped latency job, which is (iter_cap + 1) x S slots. The first
  read after a depth write shows the bucket filled, less at most one slot for
  each cycle since the write.
* Between two reads of one span with no latency job in flight, the level
  rises by floor(R x N / 256) slots or one more over N cycles at rate R, and
  stops at the depth. A rate write counts from the second cycle after it.
* The latency-class slots of a span stay within its allowance. This is the
  refill at the span's rate up to the next write, plus the depth, plus one
  capped latency job, plus one slot for each cycle between the next write and
  the snapshot that ends the span. The old rate may refill for two cycles
  after a rate write, and that is added as well.
* After a rate of 0 is raised to R by a write at cycle W, refilling starts at
  cycle E, the later of W + 2 and the status beat of the latency job in
  flight at W. The bucket must hold a pass S from cycle E + ceil((S + F) x
  256 / R), where F is the debt of one capped latency job, or from cycle T +
  ceil((S - L) x 256 / R) where a read in the refill shows level L at cycle
  T. Every later read shows at least S until the next latency job is
  accepted. That job must be accepted within its release gap and 256 cycles
  of polling, and it must meet the latency bound from its acceptance.

With --latency-loop L:H the jobs of every latency queue form one stream in
job order. The first waits until every bulk context holds a bulk job, and
each later job goes on the descriptor port at an offset from the first cycle
in which the status beat of the job before shows, stepping from L to H by one
cycle a job. A negative offset -K sends the job once K data beats of the
packet before are left, or at the status beat of a packet that has none. The
offset seen at acceptance must equal the planned one, a BUCKET_LEVEL read at
every acceptance must show a pass of slots less the refill since, and every
job must meet the latency bound from its acceptance.

A run with --assert-targets exits with status 2 when targets were missed and
every other check passed, and with status 1 on any functional error. Each
make target-* rule runs its scenario that way through dv/run_target.sh. A
fair-share scenario runs on TARGET_SEEDS frame seeds (four unless set), the
first one of its list in dv/tb/tb.mk and then steps of 1,000, TARGET_JOBS at
a time, and the other scenarios run once on the seed of their options. A
miss is known only when the harness exited with status 2 and
dv/tests/known_misses.txt lists the scenario and the measure
(the name before the parenthesis of the target line) with a worst figure in
percent that the measured figure stays within. A share error or a latency
must not exceed its figure, and an issue rate must not fall below it. A
latency in cycles is compared as a percentage of its target. Any other
failure of a seed fails the rule, and so does a target line that cannot be
read. Every entry of the list is also in doc/known_issues.rst. The rule ends
with the target lines of every seed and one PASS, KNOWN, MISSED or FAIL line
per seed, which are also kept in obj/target_logs/<target>.log.

4. Tests
========

``make test`` runs every unit and top-level test and ends with a line of
passed and failed counts. A test that fails is reported as known, and does
not fail the run, only when dv/tests/known_failures.txt lists it, its harness
exited with status 2, and every missed target stays within the figure listed
for its measure, by the rule of the target runs. Each top-level rule writes
the harness exit status beside the test log (obj/test_logs/top-<name>.exit),
because make returns 2 for any failed recipe. Any other failure of a listed
test fails the run, and a listed test that passes is reported so that the
list can be updated. Every listed test also appears in
doc/known_issues.rst. The top-level scenarios are defined in dv/tb/tb.mk, and
the builds they run on are given in dv/builds.mk. Table 5 lists them.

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
   top-share-latency-    z64        3:1 on two contexts with the reserve cleared beside a
   open                             backlogged latency queue, bulk shares asserted among
                                    themselves, every head within the wait bound (known
                                    failure)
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
   top-latency-bucket-   z64c3      BUCKET_RATE and BUCKET_DEPTH rewritten six times under
   change                           latency and bulk traffic (--bucket-change), the level
                                    within the depth in force and refilling at the rate in
                                    force, latency slots of every span within the bucket's
                                    allowance, priority regained after a rate of 0 is raised,
                                    latency bound asserted
   top-z64c3-latency-    z64c3      Two hard latency queues in one stream, each job accepted
   loop                             from 4 cycles before to 12 cycles after the status beat of
                                    the one before (--latency-loop), bulk SOFT3 and SOFT1 jobs
                                    at cap 60, latency bound asserted for all 480 jobs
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
   top-z64-quantum-max   z64        QUANTUM 65,535 with weight-1 queues, no round within
                                    the run (test list of dv/cover/cover.mk)
   top-z64-deficit-high  z64        A debt limit of 0 and one queue, whose deficit reaches
                                    40,000 slots, so the pick and admission keys saturate
                                    high (test list of dv/cover/cover.mk)
   top-z64-deficit-low   z64        A debt limit of 65,535 and one queue charged past
                                    -32,768 slots, so both keys saturate low (test list of
                                    dv/cover/cover.mk)
   top-wait-light        z64c4      A weight-1 queue joins four weight-8 queues and a latency
                                    queue, every head within the wait bound
   top-wait-credit       z64c4      SHARE_LIMIT credit limit 0, a weight-1 queue beside three
                                    weight-4 queues, every head within the wait bound
   top-wait-abort        z64c4      Three jobs of a weight-1 queue wait behind weight-4 queues,
                                    the queue is disabled and aborted, three ABORTED 4 records
                                    in order within the bound and ABORT_STATUS back to 0
   top-wait-desc         z64c4      A bad descriptor on a disabled weight-1 queue beside
                                    weight-4 queues, its ABORTED DESC record within the bound
   top-wait-latency      z64c4      Latency queues of weights 8 and 1 share the reserved
                                    context in turn, latency wait bound
   top-wait-open         z64c4      Reserve cleared, a latency job beside three bulk queues
                                    takes the first free context
   top-wait-open-abort   z64c4      The same with the latency queue aborted, its records
                                    within the bound
   top-bucket-refill     z64c4      BUCKET_DEPTH written again with the depth it holds at
                                    BUCKET_RATE 0, BUCKET_LEVEL full in the next read
   unit-sched            several    Admission, deficits, bucket through rate and depth changes,
                                    bank S, chasing, stall stops, failed loads, bad heads,
                                    queue aborts, and record-only admissions against the
                                    displaced flags in the qld_admit bench
   ====================  =========  ==========================================================

Each contract case fails when what it asks for did not happen: a sense fault
kind never injected, an abort target never caught, no LLR rewrite landing
during a load, no code-slot write tried both in use and idle, or no job that
the model stalls.

The wait tests count admissions at the ports, a sense request for one that
loads and the ABORTED record of a head popped without a load for one that only
records, and hold each waiting head to the bound of its class in section 8.1 of
the interface specification. A queue held back joins the traffic late, and
once it has finished the descriptors not yet sent are withdrawn, so a head that
is never admitted fails the count while the others still run.

The full target scenarios run outside CI as make target-util, target-share
and target-latency at the default build, each of them failing on a miss that
dv/tests/known_misses.txt does not list. make fer compares the model's
soft-read FER with the sum-product reference (doc/fer.rst). Table 6 lists the
share scenarios and the latency scenarios beyond the bound itself. The CI
tests of Table 5 assert the same scenarios at Z = 64, except
target-share-team-backlog and target-share-latency-shallow. make share-model
runs the pass-level model of the fair-share rules over most of them, and the
fair-share model document sets its verdicts beside those of the RTL.

.. table:: Table 6. Share and latency target scenarios

   ============================  ==================================================================
   make target                   Scenario
   ============================  ==================================================================
   target-share-two              3:1 with the reserve set (three bulk contexts)
   target-share-even             1:1 with the reserve set
   target-share-four             4:2:1:1 with the reserve set and an idle latency queue (three bulk
                                 contexts)
   target-share-binary           8:4:2:1 with the reserve set (three bulk contexts)
   target-share-four-open        4:2:1:1 with the reserve cleared (four bulk contexts)
   target-share-binary-open      8:4:2:1 with the reserve cleared
   target-share-team             The team's run of 400 frames, 25 a queue, with the reserve
                                 cleared. The weight-4 and weight-8 queues are asserted, and the
                                 weight-1 queues, which miss by arithmetic (section 3), are reported
                                 only. The heavier queues empty first, so later windows measure
                                 the lighter queues among themselves
   target-share-team-backlog     The team's weights with job counts that follow the weights, so all
                                 sixteen queues stay backlogged for most of the run, asserted as
                                 target-share-team
   target-share-binary-c3        8:4:2:1 on NUM_CTX 3 with the reserve set (two bulk contexts,
                                 z64c3 build), every job completes, shares reported
   target-share-team-flat        Weights 4,4,4,4 and twelve of 1, every job completes, shares
                                 reported
   target-share-closed           3:1 with each job submitted 100 cycles after the previous status
   target-share-short            4:2:1:1 on three bulk contexts with code r867 (120 slots), issue
                                 rate asserted in every window, shares reported
   target-share-soft             4:2:1:1 on three bulk contexts with SOFT3 and SOFT2 jobs at cap
                                 60, shares reported
   target-share-latency-stream   A latency queue kept backlogged beside 4:2:1 bulk queues on three
                                 bulk contexts, BUCKET_RATE 32 and BUCKET_DEPTH 288, latency slots
                                 within the bucket's allowance and bulk shares asserted
   target-share-latency-shallow  target-share-latency-stream with BUCKET_DEPTH 144
   target-share-class-change     Weight and class of busy queues rewritten in mid-traffic, shares
                                 reported
   target-latency-hard-shallow   target-latency-hard with BUCKET_DEPTH 144
   target-latency-soft-shallow   target-latency-soft with BUCKET_DEPTH 144
   target-latency-restore        Three bulk contexts in turn, latency releases swept over the
                                 phases of a bulk pass, latency bound
   target-latency-toggle         Reserve cleared and set again under four bulk SOFT3 jobs at cap
                                 60, status bit, admissions and latency bound
   target-latency-loop           Latency jobs in one stream, each accepted from 16 cycles before
                                 to 160 cycles after the previous status beat, latency bound
   ============================  ==================================================================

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
   qld_sched         NUM_CTX = 3, NUM_QUEUES = 4          bounded, 24         123 s     6 of 6      cover
   ================  ===================================  ==================  ========  ==========  =======

The cover tasks take 8 s to 89 s and the broken copies 6 s to 192 s. Of
qld_sched, make formal-ci runs the cover task and not the bounded proof. The
bounded qld_sched proof (make formal-qld_sched-prove) passed on commit
6e5b159, whose RTL is the present one, in 123 s at a load of about 8 on eight
cores, and on commit 3faac8d in 132 s. On commit 2f2e486, before the bounded
admission order, it took 1,870 s at a load of about 14.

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
the cover folder of the build folder (obj/cover by default) with Verilator's
--coverage-line and --coverage-user, runs the CI test list on them (every
top-level test of dv/tb/tb.mk and dv/cover/cover.mk and every unit test of
dv/unit/\*/unit.mk, without the model self-test) and merges the data files
with verilator_coverage. Verilator 5.052 records two kinds of code point under
--coverage-line: line points on every statement block and case item, and
branch points on both arms of every if (an if without else included) and
every conditional operator. The hierarchy is dropped from every point before
the merge, so a unit counts once, with every instance in every build and unit
testbench merged. verilator_coverage --write-info writes the line points and
the branch points to two lcov files, and lcov gives the lines hit per source
file and the branch arms taken. make coverage needs lcov (the Debian package,
version 2) and stops with an error when it is missing.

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

The figures of Table 11 were measured by ``make coverage JOBS=4`` with
OBJCACHE=ccache on a clean copy of commit 9f3081f, whose RTL is the present
one, in 702 s on six cores of the shared 8-core machine beside a unit layout
and .ci/run. The run holds the 91 tests of the CI list without the model
self-test, of which 86 passed and the 5 known failures failed as listed. Its unit tests
ran all eight unit testbenches, the qld_admit testbench with its own data
file included. Every unit meets the target and no unit is listed as a miss,
and every functional cover point was hit.

.. table:: Table 11. Line and branch coverage per unit

   ==================  ===============  ==============  ==========
   Unit                Lines            Branches        Excluded
   ==================  ===============  ==============  ==========
   qld_intake          171/171, 100%    73/73, 100%     none
   qld_queues          19/19, 100%      45/45, 100%     none
   qld_share_credit    48/48, 100%      34/34, 100%     1 range
   qld_share           103/103, 100%    70/70, 100%     2 ranges
   qld_sched           57/57, 100%      84/84, 100%     none
   qld_sched_bank      25/25, 100%      52/52, 100%     none
   qld_sched_stall     9/9, 100%        6/6, 100%       1 line
   qld_admit           129/129, 100%    67/67, 100%     none
   qld_llrmap          79/79, 100%      69/69, 100%     none
   qld_seq             34/34, 100%      87/87, 100%     none
   qld_ctxmem          9/9, 100%        41/41, 100%     none
   qld_ram_sp          2/2, 100%        4/4, 100%       none
   qld_cnu             153/153, 100%    57/57, 100%     1 range
   qld_cnu_stage       36/36, 100%      27/27, 100%     none
   qld_perm            1/1, 100%        2/2, 100%       none
   qld_rotator         15/15, 100%      12/12, 100%     none
   qld_vnu             83/83, 100%      38/38, 100%     none
   qld_out             97/97, 100%      70/70, 100%     1 line
   qld_top             10/10, 100%      0/0             none
   ==================  ===============  ==============  ==========

The line figures are the line points of each unit. Earlier runs printed, in
this column, the lines that hold branch points, because the report read the
line count from the line data file and then again from the branch data file
and kept the second. The report now reads each figure from its own file.
Before the exclusion, qld_out had 97 of 98 line points, and the one missed is
the default arm of its output state machine, which Table 12 gives. qld_top
has no branch point.

The qld_admit branch arm that earlier runs missed, a head that carries a
reason (a bad descriptor) picked in the cycle of an abort of its own queue,
where the record takes ABORT in place of the reason of the head, is now
taken by a directed case of the qld_admit testbench, which aborts a queue
with a bad head 0 to 6 cycles after a context is freed and checks that the
record carries ABORT. The random trials of that testbench also drive
backpressure on sreq_ready_i, whose hold arm was otherwise missed by it.
``make cover-admit`` builds and runs the qld_admit testbench alone under
coverage and reports qld_admit from its data file only. It gave 129 of 129
lines and 67 of 67 branch arms on a clean copy of commit 9f3081f, whose RTL
is the present one.

Since the deficits of qld_share_credit are held within the credit and debt
limits, the pick and admission keys of qld_share saturate only when a limit
is set above 32,767 slots. top-z64-quantum-max does not reach them,
because a round waits until QUANTUM times the sum of the weights has issued,
131,070 slots for its two queues, which is more than the run issues.
top-z64-deficit-high sets a debt limit of 0, so a lone queue keeps a
deficit of 0 until its first round lifts it to 40,000 slots.
top-z64-deficit-low sets a debt limit of 65,535 and a quantum of 65,535,
so a lone queue is charged more than 32,768 slots before its first round.
Both tests also run in ``make test``, where they took 4 s and 2 s on the z64
harness build, against 11 s and 9 s on its coverage build.

The exclusions are given in Table 12.

.. table:: Table 12. Excluded code points

   =======================  ==========  ======================================================
   File                     Lines       Reason
   =======================  ==========  ======================================================
   qld_share.sv             88 to 95    Constant function, called only at elaboration to set
                                        a localparam
   qld_share.sv             117 to 122  Verilator 5.052 never counts an if arm that ends in a
                                        return from a function (checked on a small
                                        testbench). The else arms of both ifs are counted
   qld_share_credit.sv      318 to 338  Constant functions, called only at elaboration to size
                                        the adder tree
   qld_sched_stall.sv       50          Saturation guard of the count of passes without gain.
                                        A job decides at most 255 passes after pass 0, so the
                                        count never passes 255
   qld_cnu.sv               536 to 538  Failure arm of an assertion helper, which also returns
                                        from a function
   qld_out.sv               300         Default arm of a five-state machine held in three
                                        bits, which takes only its five values from reset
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
scheduler points keep their meaning. Table 13 gives every point and its hit
count in the run of section 6.2, in the order of the names in the first
column.

.. table:: Table 13. Functional cover points

   ===========================  =========  ==================================================  ===============
   Cover point                  Module     Hit when                                            Hits
   ===========================  =========  ==================================================  ===============
   cp_corrected,                ports      A status beat carries the result                    3,779, 237, 14
   cp_uncorrectable,
   cp_stalled
   cp_aborted_desc,             ports      A status beat carries ABORTED with the reason       23, 22, 10, 516
   cp_aborted_input,
   cp_aborted_timeout,
   cp_aborted_abort
   cp_sense_hard,               ports      A descriptor of the sense mode is accepted          4,252, 149,
   cp_sense_soft1 to 3                                                                         139, 197
   cp_hold_0 to cp_hold_4       seq        The first slot of a pass of a code with hold H      37,154, 621,
                                           issues                                              34, 55, 299
   cp_column_1 to cp_column_5   seq        The last slot of a column that issued in one to     5,154,623,
                                           five slots                                          22,545, 476,
                                                                                               110, 435
   cp_chase_to_end              sched      A chased pass 0 reaches its decision                259
   cp_chase_abandoned           sched      A chased pass 0 is abandoned                        94
   cp_abort_queued              sched      An abort while its queue has a waiting head         63
   cp_abort_loading,            sched      An abort while a context of the queue is loading,   20, 2, 11, 4,
   cp_abort_ready,                         ready, decoding in a pass, decoding between         25
   cp_abort_in_pass,                       passes or done
   cp_abort_between_passes,
   cp_abort_done
   cp_err_unmapped              ports      PSLVERR, address not in the register map            12
   cp_err_missing_queue         ports      PSLVERR, queue register of a missing queue          2
   cp_err_table_outside         ports      PSLVERR, code-table slot above 295 or word above 4  4
   cp_err_misaligned            ports      PSLVERR, address bits 1:0 not zero                  3
   cp_err_strobe                ports      PSLVERR, write with pstrb_i not all ones            48
   cp_err_read_only             ports      PSLVERR, write of a read-only register              15
   cp_err_llr_sign              ports      PSLVERR, LLR entry of the wrong sign                4
   cp_err_weight_zero           ports      PSLVERR, QUEUE_CFG weight 0                         1
   cp_err_abort_queue           ports      PSLVERR, ABORT of a missing queue                   2
   cp_err_slots_value           ports      PSLVERR, CODE_SLOTS count or hold out of range      4
   cp_err_code_locked           ports      PSLVERR, code-slot write while enabled or in use    27
   cp_err_ctrl_in_use           ports      PSLVERR, CODE_CTRL write refused while in use       4
   cp_class_to_latency,         ports      A QUEUE_CFG write changes the class of a queue      48, 5
   cp_class_to_bulk
   cp_class_change_busy         ports      The same while the queue holds jobs                 3
   cp_held_pass                 ports      A PERF_HELD read returns a nonzero count            160
   cp_order_across_queues       ports      A status beat leaves while another queue owes a     3,403
                                           record of a descriptor accepted earlier
   cp_order_within_queue        sched      A done context waits while an earlier job of its    26,695
                                           queue is undecided
   cp_queue_full                ports      A bit of desc_full_o is set                         2,895,645
   cp_full_queue_blocks         ports      A descriptor waits with desc_ready_o low            7,130
   ===========================  =========  ==================================================  ===============

Every point was hit, and dv/cover/known_misses.txt lists none.
cp_class_change_busy is hit by top-share-class-change, which changes the
class of queues that hold jobs. A bulk pass is held only for a code of at
least 9 x (14 + H) slots, which r889 and its smaller sizes reach with 144
slots at hold 0, and a latency-class context with priority holds the
pipeline whatever its code, so cp_held_pass is still hit.

6.4 Run Time
------------

CI runs .ci/run on a fresh clone and cuts it off after 120 minutes, and the
run must finish within an hour on a machine of two cores. Table 14 gives the
phases of one such run, made on a fresh clone of commit 363fae3 with an empty
HOME and CI=true and pinned to two cores of the shared 8-core machine
(taskset -c 0,1), while the other six cores ran a synthesis, a layout and make
coverage. The compiler cache started empty. The wall-clock times are those
that .ci/run prints, and make test was split at the start of its tests in its
log. The CPU seconds are the user and system time of each phase's processes,
read from the process accounting of .ci/run at the end of each phase.

.. table:: Table 14. Run time of .ci/run on two cores

   ==============================================  ==============================  ========  ========
   Phase                                           Make target                     Wall (s)  CPU (s)
   ==============================================  ==============================  ========  ========
   Lint of seven builds, elaboration of two        make -j2 lint elab              72        102
   Model library and seven harness builds          make test JOBS=2, builds        1,047     2,067
   Eight unit testbench builds and 79 tests        make test JOBS=2, tests         685       1,348
   21 killed rows run, 7 proofs from the record    make -k -j2 mutants-ci JOBS=2   718       1,398
   Ten proof and cover runs, five broken copies    make -k -j2 formal-ci           112       199
   Whole run                                       bash .ci/run                    2,634     5,114
   ==============================================  ==============================  ========  ========

The run passed. The 79 tests ended with 75 passed and the 4 known failures of
dv/tests/known_failures.txt, every one of the 21 rows was killed, and the 15
formal runs ended as expected. The split of make test is good to about 5 s.
The harness builds kept both cores busy (2,067 CPU seconds in 1,047 s) and
take the largest share of the run. On commit 2b7c710, before the proof record and
the build settings below, .ci/run took 4,604 s the same way.

The run was made again the same way on commit 8a15861, which adds
top-latency-bucket-change, the two key-saturation tests and the record-only
admissions of the qld_admit bench. It passed in 2,535 s using 4,960 CPU
seconds: make -j2 lint elab 69 s, make test 1,682 s (78 passed and the same 4
known failures), make -k -j2 mutants-ci 679 s (21 rows killed, 7 proofs from
the record) and make -k -j2 formal-ci 104 s.

The latest run was made the same way on a fresh clone of commit 8b1d4b7,
whose RTL is the present one and which holds the admission wait tests,
top-share-latency-open and the proof record of the present tree, with an
empty HOME and an empty compiler cache, with the other six cores of the
machine nearly idle. It passed in 1,248 s: make -j2 lint elab 32 s,
make test 819 s (87 passed and the 5 known failures of
dv/tests/known_failures.txt, each within its listed figure), make -k -j2
mutants-ci 352 s (22 rows killed, 9 proofs from the record, printed by make
mutants-counts) and make -k -j2 formal-ci 45 s. A run on commit 0cf0c73,
whose proof record was stale after the change of qld_pkg, took 1,810 s,
because make mutants-ci proved eight rows again (903 s), while make coverage
and a unit layout ran on the other cores. Their CPU time was not measured.

A run was made the same way on commit d9e22df, in which make
mutants-ci covers all 31 rows of the mutant table and make test holds
top-z64c3-latency-loop, while a full-size synthesis and a unit layout ran on
other cores. It passed in 2,346 s: make -j2 lint elab 68 s, make test 1,585 s
(79 passed and the same 4 known failures), make -k -j2 mutants-ci 603 s (22
rows killed, 9 proofs from the record, printed by make mutants-counts) and
make -k -j2 formal-ci 90 s. Its CPU time was not measured.

Four settings keep the run short.

- The __Slow files of the harness hold only code that runs once per run, such
  as construction, reset values and the first settling, and are compiled at
  -O0. The largest, at the default build, takes
  28 s at -O0 and 132 s at -O2 on one core (make -f Vqld_top.mk in its build
  folder). The optimization level is given only in OPT_FAST, OPT_SLOW and
  OPT_GLOBAL, because one given in -CFLAGS comes last on every compile line
  and overrides them.
- The harness is built without output groups (--output-groups 0), so a mutant
  copy compiles only the generated files that its fault changes. With two
  groups, rows m32 and m36 each compiled the z64c3 group that holds most of
  the design again, about 1,040 s each in make mutants-ci on the shared
  machine. In the run of Table 14 they took 37 s each.
- The stimulus of the qld_sched testbench becomes one coroutine of 16 MB of
  C++, which takes 354 s at -Os and 44 s at -O0 on one core (make -f
  Vtb_sched.mk), so that testbench is compiled at -O0. Its run took 70 s in
  the run of Table 14, against 14 s at -Os in an earlier make test on the
  shared machine, and passed the same 4,857,749 checks.
- make test starts the tests that took longest in earlier runs first, so both
  cores stay busy to its end.

``make coverage`` runs outside CI, because its instrumented builds took
about 10,000 CPU seconds in the first run of Table 15, nearly all of it
compiling C++. Table 15 gives two runs. The first was made on commit a6d266a
with ``taskset -c 2-4 make coverage OBJ=build/cov JOBS=3`` on three cores of
the shared 8-core machine at a load average of 12 to 19, before the build
settings above, which make coverage shares. Its CPU time was measured with
/usr/bin/time, and the split of the wall time between the two steps is taken
from the times of the files written. The second is the run of section 6.2,
made with ``taskset -c 0,3,5 make coverage OBJ=build/cov JOBS=3`` beside two
syntheses. Both used OBJCACHE=ccache with a compiler cache that held objects
of earlier builds, and the second followed the first on a cache that held its
instrumented objects, so most of its compiles may have been cache hits. Its
CPU time was not measured, and the run time that make coverage prints is the
only figure of it.

.. table:: Table 15. Run time of make coverage

   ==================================================  ===========  ==========
   Step                                                Wall (s)     CPU (s)
   ==================================================  ===========  ==========
   First run: seven harness builds, three at a time    about 3,660  not split
   with two compiler jobs each
   First run: eight unit testbench builds, the six     about 1,660  not split
   unit tests and 72 top-level tests, three at a
   time, and the report
   First run, whole (make coverage)                    5,319        10,023
   Second run, whole (make coverage)                   1,447        not measured
   ==================================================  ===========  ==========

In the first run the qld_sched unit testbench alone took 1,632 s to build and
run, and it set the length of the test step.
