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
   top-share-binary-     z64c4      The same at 8:4:2:1 (known failure)
   open
   top-share-four-       z64c4      Fair share at 4:2:1:1 with the reserve set and an idle
   reserve                          latency queue, three bulk contexts, the bound asserted
                                    (known failure)
   top-share-team        z64c4      The team's weights with the reserve cleared, every job
                                    completes, the weight-4 and weight-8 queues asserted and
                                    the weight-1 queues and every wait for a context reported
                                    (known failure)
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
   unit-sched            several    Admission, deficits, bucket, bank S, chasing, stall stops,
                                    failed loads, bad heads, queue aborts
   ====================  =========  ==========================================================

Each contract case fails when what it asks for did not happen: a sense fault
kind never injected, an abort target never caught, no LLR rewrite landing
during a load, no code-slot write tried both in use and idle, or no job that
the model stalls.

The full target scenarios run outside CI as make target-util, target-share
and target-latency at the default build, each of them failing on a miss that
dv/tests/known_misses.txt does not list. make fer compares the model's
soft-read FER with the sum-product reference (doc/fer.rst). Table 6 lists the
scenarios added with the reserve control and held passes. The CI tests of
Table 5 assert the same scenarios at Z = 64.

.. table:: Table 6. Target scenarios of the reserve and held passes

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
   target-latency-hard-shallow  target-latency-hard with BUCKET_DEPTH 144
   target-latency-soft-shallow  target-latency-soft with BUCKET_DEPTH 144
   target-latency-restore       Three bulk contexts in turn, latency releases swept over the
                                phases of a bulk pass, latency bound
   target-latency-toggle        Reserve cleared and set again under four bulk SOFT3 jobs at cap
                                60, status bit, admissions and latency bound
   ===========================  ==================================================================

5. Planned Cases
================

The cases of Table 7 are part of the plan but have no test yet.

.. table:: Table 7. Planned cases

   ============================================================  ==============================
   Case                                                          Feature
   ============================================================  ==============================
   A chased load pauses for 2,000 cycles while bulk work runs    Chasing
   Latency job arrives while two bulk contexts alternate         Latency class
   ============================================================  ==============================
