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
   1    Fair share misses 10% in thirteen scenarios       Where backlogged bulk queues outnumber the bulk contexts, the
                                                          lighter queues take turns on a rotating context by whole jobs of 7
                                                          to 12 passes, so a queue can run several passes ahead of or behind
                                                          its share in a window. One pass is 6% of a weight-1 queue's window
                                                          share at 4:2:1:1 and 11% at 8:4:2:1, so both also miss on four
                                                          contexts on some seeds (fair-share model, section 6.1). The closed
                                                          loop at 3:1 misses on one seed in four (item 21). Table 2 gives
                                                          each miss over four frame seeds. Each scenario that misses at the
                                                          seeds its check runs is an entry of dv/tests/known_misses.txt
                                                          (make target-share-*) or dv/tests/known_failures.txt (top-share-*)
   2    Weight-1 queues of the team's run miss 10%        A weight-1 queue of the sixteen is owed 3.9 passes a window, and
                                                          one pass is 26% of its share. make target-share-team reports these
                                                          queues (worst 197.7%, queue 6, over its four seeds) and asserts
                                                          only the weight-4 and weight-8 queues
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
                                                          bucket's refill and depth, so a lasting excess passes it. In
                                                          top-share-latency-stream the latency queue takes about 1.7 times
                                                          the bucket rate in every window and meets the allowance, and in
                                                          make target-share-latency-stream its up to 5,108 slots a window
                                                          (four seeds) follow its fair share of 2/9 rather than the bucket
                                                          (verification plan, section 3). With the reserve cleared a latency
                                                          job without priority is still picked by deficit, so the bucket
                                                          does not cap latency slots either. make share-model gave 9,752
                                                          slots in a window against an allowance of 9,620 for a
                                                          backlogged latency queue beside 4:4:4:1 on four contexts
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
                                                          on one seed of four each (10.4% and 10.5%, section 2)
   22   make coverage runs outside CI                     It took about 10,000 CPU seconds (5,319 s on three cores) when
                                                          its objects were not in the compiler cache, nearly all of it
                                                          compiling instrumented C++, and 1,447 s on a warm cache
                                                          (verification plan, section 6.4)
   23   Model and RTL differ in four share scenarios      binary-open (make share-model 12.8%, make target-share-binary-open
                                                          31.8% over four seeds), latency-stream, short and binary-c3
                                                          (fair-share model, section 7). Two of the gaps come from scenarios that differ
                                                          between the model and the harness, and the binary-c3 gap at Z = 64
                                                          and the binary-open gap are not explained beyond one or two passes
                                                          of the weight-1 queue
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
   ===  ================================================  ==================================================================

2. Fair Share
=============

The share scenarios are measured as section 8.4 of the interface
specification defines it, with the worst error of each queue over every
measured window. Credit follows the slots issued, admission works in entitled,
displaced and key tiers, and queues within their grace time are credited as if
backlogged (interface specification, sections 8.1 and 8.2). Every make
target-share-NAME runs four frame seeds, and every one was run on commit
bd89de8, whose RTL is the present one, with the figures below, the same as
on commit a90bda6 before the bulk context count of the entitlement changed. The CI tests top-share-NAME were run
by make test at their own seed and at three further seeds (the CI seed plus
1,000, 2,000 and 3,000) by their harness command line with the seed changed.
Each figure below is the worst over the four seeds. The reserve is cleared
(four bulk contexts) or set (three bulk contexts, with the latency queue idle
or, in latency-stream, backlogged) as the scenario says.

These meet the target on every seed: 3:1 (make target-share-two 4.3%,
top-share-two 3.5%), 1:1 (make target-share-even 2.8%, top-share-even 0.8%),
4:2:1:1 with the reserve cleared at Z = 64 (top-share-four-open 4.9%), 8:4:2:1
with the reserve cleared at Z = 64 (top-share-binary-open 10.0%) and the bulk
queues beside a backlogged latency queue at Z = 64 (top-share-latency-stream
7.7%). The issue rate with two or more contexts occupied is at least 93.5% in
every window of every share scenario except the closed loop, where it is at
least 91.9% (make target-share-closed) and 91.7% (top-share-closed). It is at
least 94.2% on the 120-slot code of make target-share-short, which never holds
a pass.

Table 2 lists every asserted scenario with a queue outside 10% on any seed.

.. table:: Table 2. Queues outside the fair-share target, worst of four seeds

   ===========================  =======  ========  ==============================================
   Scenario                     Build    Reserve   Queue (weight): worst error
   ===========================  =======  ========  ==============================================
   target-share-four            default  set       q1 (2): 13.9%, q2 (1): 27.5%, q3 (1): 33.0%
   target-share-binary          default  set       q1 (4): 28.0%, q2 (2): 36.0%, q3 (1): 77.2%
   target-share-binary-open     default  cleared   q2 (2): 14.6%, q3 (1): 31.8%
   target-share-four-open       default  cleared   q2 (1): 14.4% (seed 2149, 9.5% on the others)
   target-share-team            default  cleared   q0 (8): 33.2%, q1 (8): 20.6%, q2 (4): 39.1%,
                                                   q3 (4): 44.8%, weight-1 queues 146.9% to
                                                   197.7%
   target-share-latency-stream  default  set       q2 (1): 10.8% (bulk queues, seed 233, 9.3% on
                                                   the others)
   target-share-closed          default  cleared   q1 (1): 10.4% (seed 3113, 8.6% on the others)
   top-share                    z64c3    set       q1 (2): 16.7%, q2 (1): 30.4%, q3 (1): 39.5%
                                                   (two bulk contexts)
   top-share-four-reserve       z64c4    set       q2 (1): 35.8%, q3 (1): 29.8%
   top-share-binary-reserve     z64c4    set       q1 (4): 33.7%, q2 (2): 38.2%, q3 (1): 66.9%
   top-share-team               z64c4    cleared   q0 (8): 20.5%, q1 (8): 24.4%, q2 (4): 34.1%,
                                                   q3 (4): 32.3%
   top-share-closed             z64c4    cleared   q1 (1): 10.5% (seed 2173, 8.5% on the others)
   top-share-latency-open       z64      cleared   q1 (1): 43.4% (bulk queues beside a backlogged
                                                   latency queue, one bulk context)
   ===========================  =======  ========  ==============================================

At the seed of make test, whose figures dv/tests/known_failures.txt holds,
top-share gives 26.5%, top-share-four-reserve 17.8%, top-share-binary-reserve
55.0%, top-share-team 32.3% and top-share-latency-open 10.6%, and
top-share-closed meets the target (8.5%). top-share-latency-open was run at
its own seed and at seeds 1241, 2241 and 3241 (10.6%, 28.0%, 43.4% and
36.7%). The latency job holds one of its two contexts, so the bulk queues of
3:1 take whole jobs in turn on the other, and make share-model predicts 23.9%
to 29.4% for the same case (scenario latency-open).

Five scenarios are reported and not asserted, because they miss by arithmetic
or measure something else: binary-c3 (8:4:2:1 on two bulk contexts, make
target-share-binary-c3 100.0%, top-share-binary-c3 95.4%), team-flat (weights
4,4,4,4 and twelve of 1, make target-share-team-flat 172.3%, weight-4 queues
up to 42.2%), short (make target-share-short 59.0%), soft (make
target-share-soft 126.6%) and class-change (make target-share-class-change
118.6%). Every job completes in all of them on every seed.

In the team's run every job completes on all four seeds. The longest wait for
a context is 10,650 to 20,984 cycles for the weight-8 and weight-4 queues and
46,249 to 77,161 cycles for the weight-1 queues, and the longest absence from
a context after a job end 4,547 to 14,642 cycles and 34,043 to 53,449 cycles
(make target-share-team).

Table 3 lists the rules that were tried. Rows 1 to 8 changed the admission
key alone and were measured before held passes existed. Row 9 is the design
with held passes, and row 10 a second attempt on it, measured at Z = 64 before
held passes were merged. Row 11 is the design as built, chosen on the
pass-level model among the rule sets of Table 3 of the fair-share model document.

.. table:: Table 3. Fair-share rules tried

   ===  ==============================================  =============================================
   #    Change                                          Outcome
   ===  ==============================================  =============================================
   1    A held context counted as 512 or 2,048 slots    Worst queue of 3:1, 4:2:1:1 or 8:4:2:1 worse
        in the admission key in place of 1,024
   2    The job being admitted counted as held          Worst queue worse
   3    Passes ranked by deficit per unit of weight     Worst queue worse
   4    A queue holding fewer contexts than its weight  No change in how long the weight-1 queues
        share of the bulk contexts admitted first       hold a context. The weight-1 queue of
                                                        4:2:1:1 worse, and two queues at 1:1 on two
                                                        bulk contexts worse
   5    A queue holding no context admitted first       The weight-4 queue loses its second context
                                                        and the weight-2 queue of 4:2:1:1 is off by
                                                        more than 60%
   6    A held context counted as 1,024 slots per unit  The weight-1 queues of 4:2:1:1 and 3:1
        of weight for every weight                      worse
   7    No round held back by a positive deficit of a   Better at 8:4:2:1 and worse at 4:2:1:1
        queue that holds no context
   8    A held context counted by the passes it is      make target-share-four 34.4%,
        still expected to need (nine less those run,    target-share-binary 44.2% and
        at least one, 128 slots each)                   target-share-two 4.0% on the default build
   9    Kept: held passes, queues without a context     Table 2. make target-share-four 27.1% (was
        admitted first, a 1,024-slot job term in the    34.9%), target-share-two 6.0% (was 7.4%),
        key, rounds held back only by queues that hold  target-share-binary 77.2% (was 37.3%),
        a context, and a 1,024-slot waiting cap         top-share 34.3% (was 47.7%)
   10   Row 9 with a waiting cap of 1,024 slots per     At Z = 64 without held passes, worst 18.5%
        unit of weight                                  (4:2:1:1 reserve cleared), 29.6% (8:4:2:1
                                                        reserve cleared), 31.4% (4:2:1:1 reserve set)
                                                        and 74.1% (team), against 18.5%, 29.6%, 26.8%
                                                        and 74.1% for row 9 in the same conditions
   11   Credit per issued slot over every backlogged    Table 2. make target-share-four 27.5% (was
        queue and over queues within their grace time,  27.1%), target-share-binary 43.0% (was
        credit limit 640 and debt limit 1,280,          77.2%), target-share-team 39.1% (was 69.7%),
        entitled, displaced and key tiers of            target-share-binary-open 20.4% (was 14.4%),
        admission, held passes only on codes of S >= 9  top-share 26.5% (was 34.3%)
        x (14 + H)
   ===  ==============================================  =============================================
