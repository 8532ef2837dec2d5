==================
Known Issues
==================

1. List
=======

Every open item of the block is listed in Table 1 with its reason. Each figure
names the make target that measured it.

.. table:: Table 1. Known issues

   ===  ================================================  ==================================================================
   #    Item                                              Reason
   ===  ================================================  ==================================================================
   1    Fair share misses 10% in 17 asserted scenarios    Where backlogged bulk queues outnumber the bulk contexts, the
                                                          lighter queues take turns on a rotating context by whole jobs of 7
                                                          to 12 passes, so a queue can run several passes ahead of or behind
                                                          its share in a window. One pass is 6% of a weight-1 queue's window
                                                          share at 4:2:1:1 and 11% at 8:4:2:1, so both also miss on four
                                                          contexts on some seeds (fair-share model, section 6.1). The closed
                                                          loop at 3:1 misses on some seeds (item 21). Table 2 gives the
                                                          worst error of every queue and how many seeds missed. These are
                                                          the worst figures seen, not bounds, and other seeds can exceed
                                                          them. Each scenario that misses at the seeds its check runs is an
                                                          entry of dv/tests/known_misses.txt (make target-share-*) or
                                                          dv/tests/known_failures.txt (top-share-*)
   2    Weight-1 queues of the team's run miss 10%        A weight-1 queue of the sixteen is owed 3.9 passes a window, and
                                                          one pass is 26% of its share. make target-share-team and
                                                          target-share-team-backlog report these queues (Table 2) and
                                                          assert only the weight-4 and weight-8 queues
   3    Most chased passes are abandoned                  A chase trails the sense stream and reaches the limit of 32
                                                          bubbles on most loads that start with few columns written
                                                          (microarchitecture, section 6.3), so the latency target is met
                                                          without the gain a chase was meant to give. top-latency-admit
                                                          abandoned 45 chased passes in 80 jobs before the scheduler rework,
                                                          and the count was not taken again
   4    An abandoned chase counts as occupied             The bubbles of a chase that is later given up fall in occupied
                                                          cycles, so one context occupied alone over a pause issues below
                                                          the 91.1% budget (89.3% in top-chase-pause before the scheduler
                                                          rework, reported and not asserted). top-chase-pause-short reads
                                                          93.6% over twelve pauses, 31.9 idle cycles a pause against the 32
                                                          of the interface specification (section 8.3)
   5    Some chosen scheduling rules were not reviewed    The design reviews covered the mechanisms, not the exact rules
                                                          built. The values and rules chosen on the pass-level model
                                                          (fair-share model, section 5), the held-pass comparison, the
                                                          restore cancelled for a latency pass 0, the bucket fill on a
                                                          BUCKET_DEPTH write and bulk jobs never chasing (interface
                                                          specification, sections 8.1 to 8.3) had no such review
   6    Held passes use deficits up to four cycles old    The pick compares saturated deficits that were registered for the
                                                          pass order (microarchitecture, section 5.3), so a pass can be
                                                          held, or not held, on a difference that has just changed. This was
                                                          found by reasoning and has not been seen in a run
   7    The per-window latency allowance is loose         The allowance of a window adds one capped latency job to the
                                                          bucket's refill and depth, so a lasting excess passes it. Once the
                                                          bucket is empty a backlogged latency queue takes its fair share
                                                          rather than the bucket's rate. In make target-share-latency-stream
                                                          the latency queue of weight 2 takes about 4,250 slots a window on
                                                          average, its share of 2/9, against a refill of 2,500, and stays
                                                          within the allowance (README). With the reserve cleared a latency
                                                          job without priority is still picked by deficit, so the bucket
                                                          does not cap latency slots either. make share-model gave 9,752
                                                          slots in a window against an allowance of 9,620 for a backlogged
                                                          latency queue beside 4:4:4:1 on four contexts
   8    A pass of one slot is followed by one idle cycle  seq_ready_next_o is formed from registers alone, so the pick
                                                          cannot start a pass in the cycle after a one-slot pass
                                                          (microarchitecture, section 2.2). Only a code of one block column
                                                          has such a pass
   9    The soft FER target is met by only 0.6%           make fer measured the model at RBER 1.794e-2 and the sum-product
                                                          decoder at 1.937e-2 (ratio 0.926, limit 0.92). The margin is
                                                          within the statistical noise of 2,000 frames a point
   10   The required soft3 RBER range has no crossing     The model corrects every frame from RBER 6e-3 to 1.2e-2 (FER
                                                          document, section 6), so make fer sweeps 1.6e-2 to 2.05e-2
   11   A code with empty columns can exceed 296 slots    Every column takes at least one issue slot, so the compiler
                                                          refuses such a code although it meets the row, column and
                                                          circulant limits (interface specification, section 6.1)
   12   A code-table read can wait about one pass         The sequencer grants table access only between its slot fetches,
                                                          so a read of the table of an enabled code slot can wait up to
                                                          about 297 cycles
   13   make synth at full size has not finished on the   Four runs on the present RTL ended in ABC. Three were stopped, the
        present RTL                                       longest after 3 h 22 min, and in the fourth (SYN_HIER=1
                                                          SYN_ABC_AREA=1) the kernel killed the ABC process of qld_cnu at
                                                          16.5 GB beside 7.6 GB of Yosys on the 23 GB machine, so the
                                                          full-size figures are of the tree before the
                                                          scheduler rework (3,087,145 cells, +455.8 ps at WC). On the present
                                                          RTL make synth-layout gives +461.0 ps and make synth-sched +37.2 ps
                                                          before placement (synthesis results, section 3.1)
   14   The default build is elaborated outside CI        make elab-default spends about nine minutes in Yosys on qld_cnu at
                                                          Z = 256, so make elab in CI checks only the layout and z64 builds
   15   Two proofs are bounded, at 24 and 7 cycles        k-induction of qld_sched would need invariants over the context
                                                          table, bank S and the chase state, and its bounded run takes 2 to
                                                          31 minutes (make formal-qld_sched-prove), so make formal-ci leaves
                                                          it out. The carry-save credit totals of qld_share are proved at
                                                          fixed weights and the reset quantum, and their identity is
                                                          asserted in every simulation (verification plan, section 5.3)
   16   Context isolation is proved in qld_ctxmem only    Only the reads of qld_out and the pass commands of qld_sched are
                                                          proved to carry the owner's tag. qld_llrmap, qld_seq, qld_cnu and
                                                          qld_vnu are checked in simulation only (verification plan, section
                                                          5.3)
   17   qld_sched.sv holds about 690 lines of logic       Modules past about 600 lines are split in this design, and
                                                          admission, bank S, the stall state and the credit of qld_share
                                                          have left qld_sched. The pass candidates, pick and staging could
                                                          leave it next
   18   The gate-level test covers decoding only          make gls-top runs seven hard and soft jobs of one code on the
                                                          layout-build netlist in Icarus, with no cell delays. Queue abort,
                                                          input errors, reset under traffic, the default build and the
                                                          routed unit netlists have no gate-level run, because Icarus runs
                                                          about ten cycles a second at this size (make gls, synthesis
                                                          results, section 3.4)
   19   qld_cnu and qld_ctxmem have not finished layout   Each has had three attempts and stays a miss at its best figures
        on the present RTL, so make pnr has not run to    (synthesis results, section 3.3). qld_ctxmem went through global
        the end                                           route with +548.9 ps setup and +30.3 ps hold slack at WC, and its
                                                          detailed route was stopped for memory in its third pass with 430
                                                          violations left (make pnr-ctxmem). qld_cnu at build layout_rows4
                                                          reached global route with +288.0 ps setup and +30.0 ps hold slack
                                                          and was stopped for memory (make pnr-cnu). Their detailed routes
                                                          need about 9 GB and more than 10 GB beside other runs on the 23 GB
                                                          machine
   20   qld_cnu is laid out at MAX_ROWS 4                 qld_cnu is 72,424 cells at MAX_ROWS 8 (synthesis step of make
                                                          pnr-cnu), too large to route in the memory of the layout machine.
                                                          top-layout-rows4 runs its build on code l420_z16 of weight-3
                                                          columns, so columns of four circulants are not simulated at
                                                          MAX_ROWS 4 (synthesis results, section 2)
   21   Closed-loop share needs a short turnaround        With one job in flight the weight-3 queue of 3:1 falls below its
                                                          72.5% once the firmware turnaround passes about 250 cycles,
                                                          whatever the rules (fair-share model, section 6.1). make
                                                          share-model gives 13% to 21% at 200 cycles. make
                                                          target-share-closed and top-share-closed run 100 cycles and miss
                                                          on some seeds (Table 2)
   22   make coverage runs outside CI                     It took about 10,000 CPU seconds (5,319 s on three cores) when
                                                          its objects were not in the compiler cache, nearly all of it
                                                          compiling instrumented C++, and 1,447 s on a warm cache
                                                          (verification plan, section 6.4)
   23   Model and RTL differ in several share scenarios   The model meets 10% in four-open and closed, where the RTL misses
                                                          on some seeds, and its worst figure in binary and binary-open is
                                                          less than half that of the default build (fair-share model,
                                                          section 7). The latency-stream and short scenarios differ between
                                                          the model and the harness. The other gaps are not explained beyond
                                                          one or two passes of the weight-1 queue
   24   A latency pass 0 can keep priority it lacked      The pick orders contexts on a bucket level two cycles old, and the
                                                          keep of a pass 0 is set from ctx_urgent_o, one cycle younger, so a
                                                          job picked without priority can keep it and leave the bucket a few
                                                          slots in debt (microarchitecture, section 5.3). unit-sched saw
                                                          this once (u_ctx3, BUCKET_LEVEL -1 to -4 against a floor of 0),
                                                          and its reference accepts either decision there, follows the
                                                          keep_q of the design and counts such passes. Forming both from one
                                                          age would change qld_sched and its synthesis and layout figures,
                                                          and was not done
   25   syn/report.py is about 280 lines                  It reads the flow's own reports and fails on a missing report,
                                                          figure or line. Besides the figures of a run it sums the RAM bits
                                                          of a context from the slang syntax tree and the netlist, writes
                                                          the make pnr summary and prints the paths to and from the named
                                                          scheduler registers, each with its own checks
   26   The latency bound does not say when a job         The interface specification (section 8.5) counts the bound from
        queued behind another latency job starts          acceptance for any job accepted while SCHED_STATUS bit 0 reads 1,
                                                          which includes a job accepted while another latency job holds
                                                          the reserved context and cannot start. top-z64c3-latency-loop
                                                          accepts jobs at most 4 cycles before the status beat of the job
                                                          ahead (make target-latency-loop 16) and meets the bound, and a
                                                          loop whose BUCKET_RATE lets the bucket run dry is not tested. The
                                                          latency-class heads of other queues go ahead in round-robin order
                                                          (section 8.1), so a job accepted while up to NUM_QUEUES - 1 such
                                                          heads wait, or while records of aborted latency queues take the
                                                          reserved context, is not held to the bound by any test
   27   An overdue queue may take a second context        Pass-overs are counted while a queue has a head waiting, also
                                                          while it holds a context, and the overdue tier is round-robin
                                                          with no preference for queues that hold none. After a run of 64
                                                          record-only admissions a queue that is running can be admitted
                                                          ahead of one that has waited with no context. The bound of
                                                          section 8.1 still holds. Found by reasoning in the design review
                                                          of the admission order and not run
   28   The class of a job whose queue changes class is   Section 8.1 and SCHED_STATUS speak of a context that holds a
        not stated                                        latency-class job, and section 8.2 gives priority to a context of
                                                          a latency-class queue. The specification does not say whether a
                                                          class change of the queue applies to a job already admitted.
                                                          Found by reasoning in the design review of the admission order
   29   The wait bounds are counted in admissions         Section 8.1 bounds a wait by the admissions of other queues. A
                                                          bound in cycles follows from the iteration caps, the code sizes
                                                          and the output stream, which can hold a DONE context for ever,
                                                          and is not stated
   30   The credit-limit case of the admission bound is   A weight-1 queue beside three weight-4 queues with a credit limit
        not a regression test at the top level            of 0 was admitted at Z = 64 on the tree before the bounded
                                                          admission order too, so top-wait-credit passes there. The qld_admit
                                                          testbench holds the case (every waiting queue at the limit) and
                                                          fails on the earlier qld_admit
   31   qld_sched has little setup margin at full size    The paths from pass_result_i to at_cap_q and code_busy_o, whose
                                                          port budget takes 30% of the period, have +37.2 ps at WC before
                                                          placement (make synth-sched). Their logic did not change, but the
                                                          mapping of the rest of the module moves them by about 100 ps, and
                                                          a run on an earlier tree of the bounded admission order missed by
                                                          76.9 ps on 41 endpoints (synthesis results, section 3.5)
   32   Latency-class slots can pass the window           make target-share-class-change passes on its four default seeds
        allowance while two queues are latency class      and misses on seed 23239 of 32 (TARGET_SEEDS=32). In window 2,
                                                          while queues 1 and 4 are both latency class, they take 9,509 slots
                                                          against the allowance of 9,048. Latency jobs without priority are
                                                          served by deficit (item 7), so the allowance does not bound their
                                                          slots. This follows by reasoning, and the run was not traced.
                                                          dv/check_misses.awk reads figures in percent and in cycles only,
                                                          so the miss cannot be listed in dv/tests/known_misses.txt, and
                                                          that run of the target fails
   33   BUCKET_LEVEL below the floor that the harness     top-share-class-change passes at its own seed and fails on seeds
        allows after a class change                       33239 and 58239 of 64 (make top-share-class-change SEED=n). At
                                                          cycle 61,584, about 10,000 cycles after queue 1, the last
                                                          latency-class queue, is made bulk, BUCKET_LEVEL reads -266 and
                                                          -70. The harness allows the debt of one capped latency job only
                                                          while some queue is latency class, so it allows none there. Which
                                                          slots ran the bucket into that debt was not traced, so it is not
                                                          known whether the RTL or the harness is at fault, and the
                                                          specification does not state the class of a job whose queue
                                                          changes class (item 28). Every job completed bit-exact in both
                                                          runs
   ===  ================================================  ==================================================================

2. Fair Share
=============

The share scenarios are measured as section 8.4 of the interface
specification defines it, with the worst error of each queue over every
measured window. Credit follows the slots issued, admission works in entitled,
displaced and key tiers, and queues within their grace time are credited as if
backlogged (interface specification, sections 8.1 and 8.2). Each scenario of
the default build ran on 32 frame seeds (make target-share-NAME
TARGET_SEEDS=32), and each CI test at Z = 64 on 64 seeds, its own and then
steps of 1,000 (make top-share-NAME SEED=n). Every job completed bit-exact on
every seed. Each figure is the worst seen over those seeds, not a bound, and
other seeds can go past it. The bulk contexts of a scenario are the contexts
left to its bulk jobs. The reserve is set in the scenarios with one bulk
context fewer than the build has contexts, and their latency queue is idle
unless the scenario keeps it backlogged. In top-share-latency-open the reserve
is cleared, and the backlogged latency job holds one of the two contexts.

Table 2 lists every asserted share scenario. A seed counts as missed when any
asserted queue is outside 10% in any measured window, judged on the unrounded
figure.

.. table:: Table 2. Worst share error of every asserted scenario

   ============================  =======  =====  ======  =================================================
   Scenario                      Build    Bulk   Seeds   Queue (weight): worst error
                                          ctx    missed
   ============================  =======  =====  ======  =================================================
   target-share-two              default  3      0/32    q0 (3): 3.1%, q1 (1): 9.3%
   target-share-even             default  3      0/32    q0 (1): 3.9%, q1 (1): 3.9%
   target-share-four             default  3      32/32   q0 (4): 4.9%, q1 (2): 17.0%, q2 (1): 41.7%,
                                                         q3 (1): 39.7%
   target-share-binary           default  3      32/32   q0 (8): 5.3%, q1 (4): 33.3%, q2 (2): 42.2%,
                                                         q3 (1): 94.1%
   target-share-four-open        default  4      7/32    q0 (4): 4.4%, q1 (2): 6.1%, q2 (1): 15.1%,
                                                         q3 (1): 15.0%
   target-share-binary-open      default  4      31/32   q0 (8): 3.4%, q1 (4): 6.3%, q2 (2): 14.6%,
                                                         q3 (1): 31.8%
   target-share-team             default  4      32/32   400 frames, 25 a queue, so the queues drain:
                                                         q0 (8): 33.2%, q1 (8): 33.9%, q2 (4): 51.6%,
                                                         q3 (4): 52.3%, weight-1 queues 174.1% to
                                                         201.4% (reported)
   target-share-team-backlog     default  4      32/32   every queue backlogged: q0 (8): 29.2%, q1 (8):
                                                         35.6%, q2 (4): 44.9%, q3 (4): 56.6%, weight-1
                                                         queues 175.3% to 229.4% (reported)
   target-share-closed           default  4      3/32    q0 (3): 3.8%, q1 (1): 11.5%
   target-share-latency-stream   default  3      20/32   BUCKET_DEPTH 288, bulk queues: q0 (4): 4.3%,
                                                         q1 (2): 8.0%, q2 (1): 16.4%
   target-share-latency-shallow  default  3      18/32   BUCKET_DEPTH 144, bulk queues: q0 (4): 4.4%,
                                                         q1 (2): 8.1%, q2 (1): 16.1%
   top-share                     z64c3    2      64/64   q0 (4): 7.3%, q1 (2): 31.0%, q2 (1): 57.0%,
                                                         q3 (1): 53.1%
   top-share-two                 z64c3    2      0/64    q0 (3): 1.8%, q1 (1): 5.5%
   top-share-even                z64c3    2      0/64    q0 (1): 2.1%, q1 (1): 2.1%
   top-share-four-open           z64c4    4      0/64    q0 (4): 2.0%, q1 (2): 2.4%, q2 (1): 6.9%,
                                                         q3 (1): 6.9%
   top-share-binary-open         z64c4    4      24/64   q0 (8): 2.2%, q1 (4): 4.4%, q2 (2): 6.7%,
                                                         q3 (1): 12.1%
   top-share-four-reserve        z64c4    3      63/64   q0 (4): 3.3%, q1 (2): 22.6%, q2 (1): 41.4%,
                                                         q3 (1): 35.6%
   top-share-binary-reserve      z64c4    3      64/64   q0 (8): 4.2%, q1 (4): 33.7%, q2 (2): 49.5%,
                                                         q3 (1): 77.9%
   top-share-team                z64c4    4      64/64   240 frames, 15 a queue, so the queues drain:
                                                         q0 (8): 36.6%, q1 (8): 24.4%, q2 (4): 47.6%,
                                                         q3 (4): 45.5%, weight-1 queues 164.6% to
                                                         217.0% (reported)
   top-share-closed              z64c4    4      13/64   q0 (3): 4.5%, q1 (1): 13.5%
   top-share-latency-stream      z64c4    3      1/64    BUCKET_DEPTH 288, bulk queues: q0 (4): 3.5%,
                                                         q1 (2): 3.8%, q2 (1): 10.9%
   top-share-latency-open        z64      1      64/64   bulk queues beside a backlogged latency queue
                                                         that holds one of the two contexts: q0 (3):
                                                         14.5%, q1 (1): 43.4%
   ============================  =======  =====  ======  =================================================

make test runs each top-share-NAME at its own seed only, and
dv/tests/known_failures.txt holds the figure at that seed: top-share 26.5%,
top-share-four-reserve 17.8%, top-share-binary-reserve 55.0%, top-share-team
32.3% and top-share-latency-open 10.6%. top-share-binary-open (9.8%),
top-share-closed (8.5%) and top-share-latency-stream (7.7%) meet the target at
that seed and miss on others. dv/tests/known_misses.txt holds the worst
figure of Table 2 for each default-build scenario that misses.

make target-share-team runs 400 frames, 25 a queue, so the heavier queues
empty first. On seed 7 all sixteen queues are backlogged in windows 1 to 6,
the weight-8 queues empty at about 141,000 cycles and the weight-4 queues at
about 221,000, and the later windows measure the queues still backlogged among
themselves. make target-share-team-backlog gives the queues 56, 56, 28, 28 and
six jobs each, so on seed 7 all sixteen queues are backlogged in windows 1 to
11, and its row of Table 2 is the backlogged case.

The longest wait of a queue for a context and its longest absence from a
context after a job end are reported, not asserted. Table 3 gives the range of
their worst figures over the 32 seeds among the queues of each class.

.. table:: Table 3. Longest wait and absence in the team's runs, cycles

   ==========================  ==============  ==============  ==============  ==============
   make target                 Wait, weight 8  Wait, weight 1  Absence,        Absence,
                               and 4                           weight 8 and 4  weight 1
   ==========================  ==============  ==============  ==============  ==============
   target-share-team           14,115-22,285   55,029-77,161   8,223-14,804    48,292-63,522
   target-share-team-backlog   14,115-24,061   67,911-91,344   8,343-16,465    55,587-88,037
   ==========================  ==============  ==============  ==============  ==============

Table 4 lists the scenarios whose shares are reported and not asserted,
because they miss by arithmetic or measure something else. Each still
asserts that every job completes bit-exact, the credit identity and the issue
rate in every window, and every job completed bit-exact on every seed.
target-share-short and top-share-short held no pass on any seed.

.. table:: Table 4. Share scenarios reported only

   ============================  =======  =====  =====  ==================================================
   Scenario                      Build    Bulk   Seeds  Queue (weight): worst error
                                          ctx
   ============================  =======  =====  =====  ==================================================
   target-share-binary-c3        z64c3    2      32     q0 (8): 7.8%, q1 (4): 34.8%, q2 (2): 58.8%, q3 (1):
                                                        112.2%
   target-share-team-flat        default  4      32     weight-4 queues 37.9% to 48.0%, weight-1 queues
                                                        113.2% to 172.3%
   target-share-short            default  3      32     q0 (4): 28.2%, q1 (2): 26.0%, q2 (1): 60.0%, q3
                                                        (1): 59.0%, issue rate at least 93.8%
   target-share-soft             default  3      32     q0 (4): 6.4%, q1 (2): 100.0%, q2 (1): 138.6%, q3
                                                        (1): 125.5%
   target-share-class-change     default  3      32     q0 (4): 27.9%, q1 (2): 29.5%, q2 (1): 54.5%, q3
                                                        (1): 43.3%, q4 (1): 158.6%, weights before the
                                                        changes. Latency slots missed on one seed (item
                                                        32)
   top-share-binary-c3           z64c3    2      64     q0 (8): 7.0%, q1 (4): 31.1%, q2 (2): 54.8%, q3 (1):
                                                        137.2%
   top-share-team-flat           z64c4    4      64     weight-4 queues 35.3% to 43.6%, weight-1 queues
                                                        125.7% to 165.9%
   top-share-short               z64c4    3      64     q0 (4): 16.0%, q1 (2): 14.4%, q2 (1): 39.7%, q3
                                                        (1): 49.3%, issue rate at least 99.7%
   top-share-soft                z64c4    3      64     q0 (4): 6.1%, q1 (2): 85.3%, q2 (1): 189.0%, q3
                                                        (1): 100.0%
   top-share-class-change        z64c4    3      64     q0 (4): 11.3%, q1 (2): 37.6%, q2 (1): 56.9%, q3
                                                        (1): 63.4%, q4 (1): 63.2%, weights before the
                                                        changes. BUCKET_LEVEL check failed on two seeds
                                                        (item 33)
   ============================  =======  =====  =====  ==================================================
