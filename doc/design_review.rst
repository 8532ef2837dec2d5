======================
Design Review Results
======================

1. Findings
===========

The architecture was reviewed before design work by working concrete cases
through it. Every fault that was shown with a failing case is listed in Table
1 with its fix and the test or run that covers it. Rows 11 to 15 come from a
second reading of the architecture, rows 16 to 19 from the review of any-row
lanes, rows 20 to 24 from the review of held passes and context turns, rows 25 to 29 from
the review of credit per issued slot and entitled residence, and rows 30 to 34
from the review of the bounded admission order (pass-over counts, the overdue
and record-only tiers, round-robin latency heads and the latency room with the
reserve cleared), which one reviewer worked through from the requirements, the
plan, sections 3.2, 8.1, 8.2, 8.5, 9.1 and 9.2 of the interface
specification and the pass-level model.

.. table:: Table 1. Review findings

   ===  ==============================================  ========  ==============================================  ========================================
   #    Failing case                                    Severity  Fix                                             Cover
   ===  ==============================================  ========  ==============================================  ========================================
   1    Two contexts alternate and the staged pick is   High      Bank moves and the four ownership rules of the  top-z64-two-ctx, top-rotate3,
        the one bank S already holds, so drain and                microarchitecture, section 4.2. The scheduler   top-rotate4, top-short-mix, unit-cnu,
        restore meet in one save RAM. A short pass                tracks where each context's newest state lives  unit-sched
        ends while S still drains. A context that only
        ran against itself is restored from a stale
        save RAM
   2    A job ends at a context switch and its context  High      A job's end cancels its drain or restore and    top-rotate4 (terminal results at
        is re-admitted while the drain still writes.              clears S. A context is freed only when nothing  switches, re-admission). unit-sched
        An abort hits the staged context, which never             in flight carries its tag                       (aborts of staged, draining, restoring
        completes                                                                                                 and in-flight contexts). top-z64-abort
                                                                                                                  and top-z64c3-abort (aborts of jobs
                                                                                                                  queued, loading, decoding, staged or
                                                                                                                  draining, held by back-pressure and
                                                                                                                  sending output)
   3    A chased plane ends early and the pass stalls,  High      Load tags with generations, self-describing     top-z64-sense-faults (every malformed
        a missing TLAST drops the next job's packet,              beats, absorb by count, load timeout, failed    case under traffic, LOAD_TIMEOUT, stale
        or stale beats land in a retried job                      loads release the chasing pass, pass 0 reads    beats after records, retries with the
                                                                  no sign word                                    job ID reused), top-z64-sense-chase (a
                                                                                                                  chased latency load that fails on a
                                                                                                                  wrong plane field), top-z64-reset-stale
                                                                                                                  (stale beats after reset, job IDs
                                                                                                                  reused), unit-llrmap (sense checks,
                                                                                                                  stale beats, timeouts)
   4    A ninth descriptor for a full queue blocks      High      Per-queue full vector, desc_ready_o low only    top-team (the source uses the vector),
        every other queue on the descriptor port                  for a full queue                                top-fullqueue
   5    A code or LLR table is rewritten while a job    High      Code-slot writes get PSLVERR while the slot is  top-z64-periphery (PSLVERR on a slot in
        uses it                                                   enabled. The LLR table is copied into the       use, in-use bit, rewrite while idle,
                                                                  context at admission                            every job bit-exact),
                                                                                                                  top-z64-llr-rewrite (table rewritten
                                                                                                                  during a soft load)
   6    A bulk packet or a long soft load delays a      High      Tagged segments of up to 16 beats on both       top-latency, top-z64c3-latency-soft
        latency job past its limit                                streams, latency work first at segment          (soft bulk jobs loading and correcting
                                                                  boundaries                                      beside latency jobs), make
                                                                                                                  target-latency-hard and
                                                                                                                  target-latency-soft (every bulk context
                                                                                                                  on capped 60-iteration hard or soft
                                                                                                                  jobs, one bulk queue correcting and
                                                                                                                  reloading)
   7    Weight-1 queues of the team's run are owed      High      None for those queues. The target stands,       top-share-team, make target-share-team
        under four passes per window, so pass and                 slots are charged exactly and picks follow the  (every backlogged queue over
        admission granularity alone exceed 10%                    deficits. The interface specification states    20,000-cycle windows, the weight-1
                                                                  the limit of pass and job granularity (section  queues reported). The misses are listed
                                                                  8.4)                                            in the known issues
   8    "Occupied" is undefined, and a 16-cycle         High      Occupied runs from the first slot of the first  top-util, make target-util (several
        turnaround gives exactly 90% with one context             pass to the final decision. Turnaround at most  contexts occupied, one alone, one beside
                                                                  14 cycles                                       a loading context and one beside a
                                                                                                                  context held by back-pressure),
                                                                                                                  top-latency-interleave-soft (SOFT3 bulk
                                                                                                                  loads beside decoding contexts)
   9    Slot-addressed sign RAM exceeds the 455 Kbit    High      Sign RAM per lane addressed by circulant, in    unit-model (bank rule). make synth
        budget                                                    two banks chosen by the code compiler           reports 472,064 logical and 720,896
                                                                                                                  macro bits per context
                                                                                                                  (synthesis results, section 3.1)
   10   Layout at Z = 64 cannot route in an hour        High      Layout runs at Z = 16, MAX_ROWS = 8, NUM_CTX =  lint-layout, elab-layout, top-layout,
                                                                  2, unit by unit (qld_cnu at MAX_ROWS = 4),      lint-layout_rows4, top-layout-rows4,
                                                                  with every RAM of that build over 1,024 bits    make synth-layout, make pnr-UNIT, make
                                                                  and of at least 32 words in macros              gls-top, make gls. make synth and timing
                                                                                                                  at full size
   11   A queue whose last job is decoding gets no      High      A queue counts as backlogged while it has a     unit-sched (backlog and forfeit rules
        credit, so its job waits behind backlogged                waiting descriptor or a job not yet decided,    against its reference)
        queues while holding a context                            and an idle queue forfeits only positive
                                                                  credit
   12   Latency queues take every shared context and    High      While a bulk queue has a waiting descriptor,    top-latency-admit, unit-sched
        bulk work is never admitted                               latency jobs are admitted only to the reserved
                                                                  context
   13   A chased load pauses and the pipeline issues    High      A chased pass that has issued 32 bubbles in     unit-sched (chase rules),
        bubbles for every queue                                   total is abandoned and rerun once the load      top-chase-pause (a 2,000-cycle pause in
                                                                  completes. Bulk jobs never chase                mid-pass, issue rate over the pause)
   14   A latency pass 0 overrides the staged context   High      S is always drained after it takes B, so its    unit-cnu (drain after every take),
        while S holds that context's only state                   contents are saved before S is reused, and      unit-sched (bank-S ownership),
                                                                  every candidate obeys rule 3                    top-latency-boundary (pass 0 at the next
                                                                                                                  boundary with S holding a bulk context,
                                                                                                                  latency bound)
   15   Row-to-lane mapping by row mod 4 cannot store   High      Any lane carries any block row, a column takes  unit-model (compiler rules and limits),
        a weight-4 column in rows 0, 4, 8 and 12, a               up to five slots, and each code has a hold H    top-lanes, top-weights, top-limits and
        weight-9 column, or five rows that pairwise               (interface specification, section 7.2). The     their z64 forms, all bit-exact
        share weight-4 columns                                    sign banks are chosen by chains, because a
                                                                  bank chosen slot by slot can overflow 88
   16   A rate-0.95 code of 8 block rows by 160         High      pos and idx are 8 bits, so rows of 160 edges    unit-model, unit-cnu (rows of 80 and 160
        columns of weight 4 has 80 edges a row, beyond            fit. The save RAM holds 17 bits a check         edges), top-r95, top-z64-r95
        a 6-bit edge position
   17   Code slot 1 has H = 2 and slot 0 has H = 0. A   High      H_out - H_in uncharged bubbles when H falls at  top-hold-mix, top-z64-hold-mix (codes of
        pass of slot 0 issued right after a pass of               a pass boundary. Bank moves are timed from the  H 0 and 4 in flight at once), unit-vnu
        slot 1 reaches the posterior stage with it and            outgoing pass's own last accumulate, and the    and unit-cnu (every H, falls of H)
        accumulates into bank B before the outgoing               turnaround is 14 + H
        state leaves
   18   Bulk contexts run a code of 296 slots a pass,   Medium    None without preemption. The latency bound      make target-latency on the default code.
        so a latency job waits up to about 310 cycles             assumes bulk passes of 144 slots, and a longer  The rule for longer passes is stated,
        for a boundary, against 158 in the budget                 bulk pass adds its excess (interface            not run
                                                                  specification, section 8.5)
   19   A latency load's segments alternate with a      Medium    A chased pass is abandoned after 32 bubbles in  top-latency-interleave with hard bulk
        SOFT3 load's, so its chased pass 0 issues at              total. The sense source sends latency segments  loads, issue rate measured.
        half rate and never sees 32 bubbles in a row              first, and the latency bound assumes it         top-latency-interleave-soft (SOFT3 bulk
                                                                  (interface specification, sections 8.3 and      loads), issue rate measured
                                                                  8.5)
   20   The reserve follows queue class. With no        High      SCHED_CTRL bit 0 asks for the reserve and is    top-latency-toggle, make
        latency queue, four bulk SOFT3 jobs at cap 60             set at reset. Clearing it lets bulk jobs use    target-latency-toggle (reserve cleared
        hold every context. Firmware then makes a                 every context. Setting it again stops bulk      and set again under four bulk SOFT3
        queue latency class and submits a hard job,               admissions to the highest context, and          jobs, status bit rise, no bulk admission
        which waits about 35,000 cycles for the                   SCHED_STATUS bit 0 shows when the reserve is    to the highest context after the set,
        reserved context against a bound of 1,680                 in effect. The bound holds for jobs accepted    latency bound asserted)
                                                                  while that bit reads 1
   21   Heavier queues keeping their contexts leaves    High      A queue keeps its context for its next job      top-share-team, make target-share-team
        the twelve weight-1 queues of the team's run              only while it is owed more per unit of weight   (every job completes, the longest wait
        with none on four contexts, so their jobs                 than every queue waiting without one.           for a context reported per queue),
        never complete. Admitting first a queue whose             Otherwise the waiting queue owed the most       top-share-four-reserve, make
        job just ended keeps the weight-2 queue of                takes it                                        target-share-four (every queue within
        4:2:1:1 on three contexts ahead of a waiting                                                              10%)
        weight-1 queue for ever
   22   Rounds begin only when no backlogged queue has  High      A round begins when no queue that holds a       top-share-four-reserve, make
        a positive deficit, but a queue waiting                   context has a positive deficit. A waiting       target-share-four (every queue within
        without a context cannot be charged. Rounds               queue keeps gaining credit up to about one job  10% in every window, --share-trace
        stop, and the three queues with contexts share                                                            prints the admissions, passes and
        passes by raw deficit, one each in turn (q0                                                               forfeits)
        gets 33% against 50%)
   23   Turns that strictly alternate between two       Medium    The next turn goes to the larger deficit, so    top-share-four-reserve, make
        weight-1 queues give +15% and -14% when one               uneven jobs even out at the next turn           target-share-four at RBER 4e-3, where
        queue's jobs take 10 passes and the other's 7                                                             the iteration counts of the jobs spread
        or 8
   24   With BUCKET_DEPTH of one pass, a latency job    High      A latency job that starts pass 0 with priority  top-latency-shallow, make
        loses priority after pass 0 and runs one pass             keeps it to its end. The bucket may go into     target-latency-hard-shallow and
        in two, so 7 iterations take about 2,511                  debt down to minus the job's capped passes      target-latency-soft-shallow
        cycles against 1,680                                      (BUCKET_LEVEL is signed) and gives priority     (BUCKET_DEPTH 144, bound asserted). A
                                                                  again only once it holds a pass                 stream of latency jobs beside bulk work:
                                                                                                                  top-share-latency-stream, make
                                                                                                                  target-share-latency-stream
   25   Team's run, four bulk contexts: the weight-4    High      Admission in three tiers (interface             top-share-team, make target-share-team
        queues are not entitled. A weight-4 queue that            specification, section 8.1). A waiting queue    (weight-4 and weight-8 queues asserted,
        ends a job at deficit 0 is owed a whole job               that is owed credit and sees a context go to    longest absence per queue reported)
        only 81 passes later, and about three weight-1            another queue is displaced and goes first at a
        queues always lead it, so it is out for about             later free context
        7,100 cycles a job, some 36% of its window
        share
   26   NUM_CTX = 3 with the reserve in effect at       High      At most B - 1 queues are entitled, the          top-share-binary-c3,
        8:4:2:1: weights 8 and 4 both pass the                    heaviest first, so at least one context always  top-share-team-flat, make
        entitlement test and retake their contexts at             rotates. A waiting queue at the credit limit    target-share-binary-c3 and
        every job end, so the weight-2 and weight-1               counts as displaced                             target-share-team-flat (every job
        queues are never admitted. The same at 3:1 on                                                             completes, shares reported), unit-sched
        two contexts and at weights 4,4,4,4 and twelve
        of 1
   27   3:1 on one context each with firmware that      Medium    A queue that empties keeps its deficit for      top-share-closed, make
        submits each job after the last one's status:             SHARE_GRACE cycles and is credited in rounds    target-share-closed (--closed-loop 100,
        the weight-3 queue empties at every job end               through that time as if backlogged              asserted)
        and forfeits its credit while the weight-1
        queue runs alone, 64% against 75%
   28   Back-to-back held passes issue S / (S + 14 +    Medium    A bulk pass is held only when its code has S    top-share-short, make target-share-short
        H), so a 120-slot code gives 89.6% while two              >= 9 x (14 + H)                                 (code r867 of 120 slots, issue rate
        contexts are occupied                                                                                     asserted in every window), unit-sched
                                                                                                                  (130-slot codes with H = 0 and 1)
   29   4:2:1:1 on three contexts with soft jobs at     Medium    None. The interface specification states the    top-share-soft, make target-share-soft
        cap 60: a queue that takes turns waits about              share figures for hard jobs of about nine       (reported)
        1.75 windows for one 61-pass job, so no rule              passes
        meets 10%
   30   Reserve cleared, NUM_CTX 2, bulk 3:1 beside a   High      B counts NUM_CTX - 1 contexts whenever the      top-share-latency-open, make share-model
        backlogged latency queue: the latency job                 reserve is set, a latency-class queue is        (two latency-open scenarios),
        holds one context, the weight-3 queue is                  backlogged or a context holds a latency-class   unit-sched (admit bench case)
        entitled (B = 2) and retakes the other at                 job, so one context rotates
        every job end, and the weight-1 queue is
        admitted only through the overdue tier
        (model: -100%, 149,609 cycles)
   31   Reserve set, a latency SOFT3 job holds the      Medium    None. The latency bound is stated for the       Known issues, item 26
        reserved context while bulk heads wait. A                 reserve in effect, and the round-robin bound
        hard latency job of another queue accepted                of section 8.1 holds
        100 cycles later waits about 10,000 cycles,
        and records of aborted latency queues also
        take the reserved context in turn
   32   64 record-only admissions pass over a running   Low       None. The bound of section 8.1 still holds      Known issues, item 27
        queue and a waiting one alike. Both become
        overdue, and round-robin can give the running
        queue a second context first
   33   Firmware clears the latency bit of a queue      Low       None. The specification does not say whether    Known issues, item 28
        whose job holds the reserved context:                     a job keeps the class of its admission
        SCHED_STATUS and priority read the class two
        ways
   34   Reserve cleared, a backlogged latency queue     Low       None. Only latency work with priority is        Known issues, item 7
        beside 4:4:4:1: a latency job without                     limited by the bucket
        priority is picked by deficit and takes 9,752
        slots in a window against an allowance of
        9,620 (model)
   ===  ==============================================  ========  ==============================================  ========================================

Table 2 gives the result of each row. A result marked make test is that of
the CI test list of the README, and a row that gives a figure of an earlier RTL
says so. The fair-share figures are given in section 2 of the known issues,
and the other measured figures in the README.

.. table:: Table 2. Results of the tests and runs

   ===  ================================================================================================
   #    Result
   ===  ================================================================================================
   1    Passed, every job bit-exact (make test)
   2    Passed, every job bit-exact and the ownership assertions on (make test)
   3    Passed, nothing hung and every undisturbed job bit-exact (make test)
   4    Passed (make test)
   5    Passed, every job bit-exact (make test)
   6    Met. make target-latency-hard and target-latency-soft 1,698 cycles at 8 iterations against
        1,840, top-z64c3-latency-soft 1,540 at 7 against 1,680 (asserted). top-latency passed (make
        test)
   7    Missed by arithmetic. The weight-1 queues of make target-share-team and
        target-share-team-backlog are reported only (known issues, item 2). The weight-4 and weight-8
        queues miss too (row 25)
   8    Met in every run. make target-util, target-util-one, every make target-share scenario, top-util
        and top-latency-interleave-soft (make test). The README gives the figures
   9    make synth on the tree before the scheduler rework: 472,064 logical and 720,896 macro bits per
        context
   10   make pnr-UNIT at the layout build (Z = 16, MAX_ROWS = 8): qld_vnu and qld_seq pass on RTL equal
        to the present tree's, and qld_perm, qld_out and qld_llrmap on RTL unchanged since their runs.
        On the present RTL qld_sched passed (+110.2 ps setup at WC, +26.2 ps hold at BC), qld_intake
        passed (+255.5 ps, +37.5 ps), qld_ctxmem reached detailed route and qld_cnu (at
        MAX_ROWS 4) global route, and neither of the two finished, so make pnr has not passed (known
        issues, item 19). make synth-layout on the present RTL: 190,407 cells and +461.0 ps setup at WC before
        placement, and make gls-top and make gls passed on its netlist.
        lint-layout, elab-layout, top-layout, lint-layout_rows4 and top-layout-rows4 passed (make lint
        elab test). make synth at full size finished only on the tree before the scheduler rework
        (+455.8 ps setup at WC before placement) and has not finished on the present RTL (known issues,
        item 13)
   11   Passed (make test)
   12   Passed (make test)
   13   Passed (make test). top-chase-pause issued 97.0% over the pause when its figure was last
        recorded, before credit per issued slot. One context occupied alone over a pause issues below
        the 91.1% budget (known issues, item 4)
   14   Passed (make test). top-latency-boundary took 1,970 cycles at 10 iterations against 2,160 when
        its figure was last recorded, before credit per issued slot
   15   Passed, every job bit-exact (make test)
   16   Passed, every job bit-exact (make test)
   17   Passed, every job bit-exact (make test)
   18   Stated in the interface specification (section 8.5). make target-latency meets the bound on the
        default code
   19   Passed, every job bit-exact (make test). Issue rate with two or more contexts occupied 92.1%
        (top-latency-interleave) and 91.8% (top-latency-interleave-soft) when last recorded, before
        credit per issued slot
   20   Met. make target-latency-toggle 1,687 cycles at 8 iterations against 1,840, top-latency-toggle
        1,532 at 7 against 1,680, with the status bit seen to rise and no bulk admission to the highest
        context after the set
   21   The rule was replaced by the admission tiers of rows 25 and 26. Every job of the team's run
        completes (make target-share-team). 4:2:1:1 on three bulk contexts misses (make
        target-share-four and top-share-four-reserve, known issues, item 1)
   22   Superseded by credit per issued slot (row 25). Missed (make target-share-four and
        top-share-four-reserve, known issues, item 1)
   23   Missed. The weight-1 queues of make target-share-four take turns on one context by whole jobs
        (known issues, item 1)
   24   Met. make target-latency-hard-shallow and target-latency-soft-shallow 1,698 cycles at 8
        iterations against 1,840, top-latency-shallow 1,214 at 5 against 1,360. A latency queue kept
        backlogged beside bulk queues stays within the bucket's allowance in every window at
        BUCKET_DEPTH 288 and 144 (make target-share-latency-stream and target-share-latency-shallow).
        The bulk queues beside it miss 10% on some seeds (known issues, items 1 and 7)
   25   Missed. The weight-8 and weight-4 queues miss 10% in make target-share-team,
        target-share-team-backlog and top-share-team. Section 2 of the known issues gives their errors
        and the longest waits and absences of the two target runs (known issues, item 1)
   26   Every job completes in make target-share-binary-c3, target-share-team-flat,
        top-share-binary-c3 and top-share-team-flat, whose shares are reported (known issues, section
        2). unit-sched passed
   27   Missed on some seeds. make target-share-closed and top-share-closed, with a firmware turnaround
        of 100 cycles (known issues, items 1 and 21)
   28   Met. make target-share-short and top-share-short issue at least 90% in every window and hold
        no pass. unit-sched holds passes on a 130-slot code of H = 0 and never on one of H = 1
   29   Reported (make target-share-soft and top-share-soft, known issues, section 2, and interface
        specification, section 8.4)
   30   The weight-1 queue is admitted without the overdue tier. In top-share-latency-open at its own
        seed it is passed over at most 4 times and every job matches the model. Its share misses 10%,
        because one bulk context is left (known issues, item 1 and section 2). make share-model gives
        23.9% to 29.4% for the case. unit-sched passed with the directed case, which fails on
        qld_admit without the fix
   31   Not fixed (known issues, item 26)
   32   Not fixed (known issues, item 27)
   33   Not fixed (known issues, item 28)
   34   Not fixed (known issues, item 7)
   ===  ================================================================================================
