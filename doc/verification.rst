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
stopped by the harness's cycle watchdog and fails.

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
   Sense request order and load tags      Interface specification, section 4
   Register reads, PSLVERR, no wait       Interface specification, section 7
   states on registers
   =====================================  ==================================================

3. Tests
========

``make test`` runs every unit and top-level test and ends with a line of
passed and failed counts. A test that fails and is listed in
dv/tests/known_failures.txt is reported as known and does not fail the run.
Every such test also appears in doc/known_issues.rst. The top-level scenarios
are defined in dv/tb/tb.mk, and the builds they run on are given in
dv/builds.mk. Table 2 lists them.

.. table:: Table 2. Tests

   ===================  =========  ==========================================================
   Target               Build      Purpose
   ===================  =========  ==========================================================
   unit-model           none       Model self-test, hand-worked cases, compiler rules
   unit-cnu             several    Banks, moves, drain and restore, c2v, check state
   unit-perm            several    Every shift both ways, back to back, resets
   unit-vnu             several    Posterior, v2c, clamps, split columns, flips
   unit-llrmap          two        Sense checks, stray and stale beats, timeouts, soft-plane
                                   merge, chase reads, resets (qld_llrmap with qld_ctxmem)
   top-team             default    The team's run (60 frames in CI)
   top-random           default    Random hard jobs, back-pressure, input gaps
   top-error-free       default    Error-free frames stop after pass 0
   top-edge             default    Shifts 0 and Z - 1, two-slot columns
   top-saturated        default    Saturated, confidently wrong LLRs
   top-short-mix        default    Short code mixed with the default code
   top-rotate3          default    Three contexts rotating through bank S
   top-rotate4          default    Four contexts rotating, terminal results at switches
   top-regs             default    Register read-back and error responses
   top-bad-desc         default    Bad descriptors (feature not built, known failure)
   top-soft             default    SOFT1 to SOFT3 jobs with interleaved loads
   top-z64-two-ctx      z64        Two contexts alternating for more than 60 passes each
   top-z64-random       z64        Random jobs, two codes, back-pressure
   top-z64-reset        z64        Resets in mid-traffic, access in the first cycle after
   top-z64-error-free   z64        Error-free frames at Z = 64
   top-latency-admit    z64        Latency jobs never hold every context while bulk waits
   top-fullqueue        z64        A full queue blocks only itself, then resumes
   top-z64c3-random     z64c3      Three contexts, seven queues
   top-layout           layout     Layout size, Z = 16, MAX_ROWS = 8
   top-z128-edge        z128       Shifts 0 and Z - 1, two-slot columns at Z = 128
   top-z128-random      z128       Eight contexts, 6-bit messages, 16 queues
   top-util             z64c3      Issue-rate counters and occupancy
   top-share            z64c3      Fair share over 20,000-cycle windows, credit conservation
   top-latency          z64c3      Latency bound with bulk jobs at capped 60 iterations
   unit-sched           several    Admission, deficits, bucket, bank S, chasing, stall stops,
                                   failed loads, bad heads, queue aborts
   ===================  =========  ==========================================================

The full target scenarios run outside CI as make target-util, target-share
and target-latency, and make fer compares the model's soft-read FER with the
sum-product reference (doc/fer.rst).

4. Planned Cases
================

The cases of Table 3 are part of the plan for features that are not built yet.

.. table:: Table 3. Planned cases

   ============================================================  ==============================
   Case                                                          Feature
   ============================================================  ==============================
   A chased load pauses for 2,000 cycles while bulk work runs    Chasing
   Latency job arrives while two bulk contexts alternate         Latency class
   Malformed sense input under traffic                           Input checks
   Aborts mid-iteration, of a staged or draining context         Queue abort
   Code and LLR tables rewritten while in use                    Register periphery
   ============================================================  ==============================
