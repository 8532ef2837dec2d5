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
   1    Fair share misses 10% where the backlogged bulk   Table 2 gives every queue that misses. The rules were chosen on
        queues outnumber the bulk contexts, and at        the pass-level model over 26 rule sets (doc/share_model.rst, Table
        8:4:2:1 on four bulk contexts                     3) and built once in RTL, and Table 3 below lists the earlier
                                                          attempts. Where queues outnumber the bulk contexts they take turns
                                                          on a rotating context by whole jobs of about nine passes, so a
                                                          turn lasts one job of 7 to 12 passes and the lightest queues swing
                                                          by one or two passes a window, 11% to 26% of their share. At
                                                          8:4:2:1 on four contexts the weight-1 queue is owed about nine
                                                          passes a window, and one pass is 11% of its share
   2    Weight-1 queues of the team's run miss 10% by     A weight-1 queue of the sixteen (weights summing to 36) is owed
        arithmetic                                        3.9 passes a window, and one pass is 26% of its share. make
                                                          target-share-team reports them (worst 170.5%, queue 14) and
                                                          asserts only the weight-4 and weight-8 queues (design review row
                                                          7)
   3    Most chased passes are abandoned                  A chase issues a slot only once its column is written, so it
                                                          trails the sense stream and reaches 32 bubbles in total on most
                                                          loads that start with few columns written. The latency target is
                                                          met without the gain a chase was meant to give. top-latency-admit
                                                          abandoned 45 chased passes over 80 jobs before the scheduler
                                                          rework, and the count was not taken again
   4    An abandoned chase counts as occupied             The bubbles of a chase that is later given up fall in occupied
                                                          cycles, so one context occupied over a pause issues below the
                                                          91.1% budget (89.3% in top-chase-pause before the scheduler
                                                          rework, not measured again). The figure is reported, not asserted.
                                                          top-chase-pause-short reads 93.6% over twelve pauses, 31.9 idle
                                                          cycles a pause, within the 32 of the interface specification
                                                          (section 8.3)
   5    Several scheduling rules have had no independent  The design reviews covered the mechanisms, not the exact rules
        review                                            built. The values chosen on the pass-level model (QUANTUM 8,
                                                          credit limit 640, debt limit 1,280, grace 2,048 cycles,
                                                          eligibility at a whole bulk context), grace credit, the displaced
                                                          flag set on queues owed credit rather than on queues whose job
                                                          ended, the 1,024-slot job term of the admission key, the held-pass
                                                          comparison, the restore cancelled for a latency pass 0, the bucket
                                                          fill on a BUCKET_DEPTH write and bulk jobs never chasing
                                                          (interface specification, sections 8.1 to 8.3) were chosen without
                                                          such a review
   6    The held-pass comparison uses deficits up to      The pick compares saturated deficits that were registered for the
        four cycles old                                   pass order, so a pass can be held, or not held, on a difference
                                                          that has just changed (found by reasoning, not seen)
   7    The per-window latency allowance is loose         The latency-stream scenario checks that a backlogged latency queue
                                                          takes no more slots in a window than BUCKET_RATE / 256 x 20,000
                                                          plus BUCKET_DEPTH plus one capped job. The job term covers a
                                                          lasting excess, so in top-share-latency-stream the latency queue
                                                          takes about 1.7 times the bucket rate in every window and still
                                                          meets the allowance. Over the whole run it took 29,664 slots
                                                          against 24,609 of refill and depth, which the harness reports but
                                                          does not assert. Its latency jobs run without priority once the
                                                          bucket is empty and are then served by deficit like bulk jobs
                                                          (interface specification, section 8.2), so its 4,464 slots a
                                                          window in make target-share-latency-stream follow its fair share
                                                          of 2/9 rather than the bucket (found by reasoning).
                                                          top-latency-bucket-change runs every latency job with priority and
                                                          checks the allowance over each span between bucket writes
   8    A pass of one slot is followed by one idle cycle  seq_ready_next_o is formed from registers alone, so the pick
                                                          cannot start a pass in the cycle that follows a one-slot pass.
                                                          Only a code of one block column has such a pass
   9    The soft-sensing FER comparison is met with a     make fer measured the model at RBER 1.794e-2 and the sum-product
        margin of 0.6%                                    decoder at 1.937e-2 (ratio 0.926, limit 0.92). The margin is
                                                          within the statistical noise of 2,000 frames a point
   10   The requirements' soft3 RBER range (6e-3 to       Both decoders correct every frame there, so make fer sweeps 1.6e-2
        1.2e-2) holds no FER crossing                     to 2.05e-2
   11   A code with empty block columns can need more     Every column takes at least one issue slot, so such a code is
        than 296 issue slots                              refused by the compiler although it meets the row, column and
                                                          circulant limits
   12   An APB read of the table of an enabled code slot  The sequencer grants table access only between slot fetches
        can wait up to one pass (about 297 cycles)
   13   make synth at full size has not finished on the   make synth at full size ran to the end only on the tree before the
        present RTL                                       scheduler rework (commit 4da5fa0, 3,087,145 cells, +455.8 ps at WC
                                                          before placement). It takes three hours or more and about 11 GB,
                                                          with ABC mapping the whole block as one network on one core. A run
                                                          on the present RTL (commit 2f2e486) was still in ABC after three
                                                          hours on the shared machine and was stopped, so no figure of it is
                                                          recorded. make synth-sched on the present RTL meets 450 MHz at WC
                                                          before placement with +72.1 ps, after BUCKET_RATE and BUCKET_DEPTH
                                                          were registered beside the token bucket (synthesis results,
                                                          section 3.5), and make synth now also reports the worst paths to
                                                          and from the owed matrix, the pass pick, the bucket debt and level
                                                          and the admission key
   14   make elab runs at the layout and z64 builds in    make elab-default spends about nine minutes in Yosys on qld_cnu at
        CI                                                Z = 256, so the default build is checked by make elab-default
                                                          outside CI
   15   qld_sched is proved only to 24 cycles, and the    k-induction of qld_sched needs invariants over the context table,
        credit totals of qld_share only to 7              bank S and the chase state, and its bounded run takes 10 to 31
                                                          minutes (make formal-qld_sched-prove), so it is left out of make
                                                          formal-ci. The carry-save totals are proved at fixed weights 1 to
                                                          4, QUANTUM 8 and a free round span. Per-queue credit accounting
                                                          and the deficit limits are proved without bound, and the identity
                                                          is asserted in every simulation (make formal)
   16   Context-memory isolation is proved in qld_ctxmem  Only the reads of qld_out and the pass commands of qld_sched are
        under the tag contract of the units that feed it  proved to carry the owner's tag. qld_llrmap, qld_seq, qld_cnu and
                                                          qld_vnu are checked in simulation only (found by reasoning)
   17   qld_sched.sv holds about 690 lines of logic       Modules past about 600 lines are split in this design. Admission,
                                                          bank S, the stall state and the credit of qld_share are split out.
                                                          The pass candidates, pick and staging could leave qld_sched next
   18   The gate-level test covers decoding only, on the  make gls-top runs seven hard and soft jobs of one code in Icarus,
        synthesis netlist of the layout build             with no cell delays. Queue abort, input errors, reset under
                                                          traffic and the default build have no gate-level run, because
                                                          Icarus runs about ten cycles a second on the layout-build netlist
                                                          of about 180,000 cells. The routed unit netlists of make pnr are
                                                          not simulated
   19   qld_cnu and qld_ctxmem have not finished layout   qld_vnu and qld_seq passed on the present RTL (make pnr-vnu and
        on the present RTL, so make pnr has not run to    pnr-seq, doc/synthesis.rst, section 3.3). qld_ctxmem went through
        the end                                           global route on the present RTL with +548.9 ps setup and +30.3 ps
                                                          hold slack at WC on global-route parasitics, and its detailed
                                                          route was stopped for memory in its third pass, with 430
                                                          violations left after the second (make pnr-ctxmem). qld_cnu at
                                                          build layout_rows4 reached global route with +288.0 ps setup and
                                                          +30.0 ps hold slack and was stopped before detailed route for
                                                          memory (make pnr-cnu). Each has had three attempts on RTL that
                                                          holds any-row lanes, and both stay misses at these figures. Their
                                                          detailed routes need about 9 GB (qld_ctxmem) and more than 10 GB
                                                          (qld_cnu) beside other runs on the 23 GB machine. qld_sched on the
                                                          present RTL went through global route with +18.3 ps setup and was
                                                          stopped at the start of detailed route for memory, and it passed
                                                          on the tree before credit per issued slot (+67.1 ps). qld_intake
                                                          passed on the tree before the scheduler rework and has not been
                                                          laid out since. qld_perm, qld_out and qld_llrmap passed on RTL
                                                          that has not changed since
   20   qld_cnu is laid out at MAX_ROWS 4                 qld_cnu is 72,424 cells at the layout build (MAX_ROWS 8, synthesis
                                                          step of make pnr-cnu), too large to route in the memory of the
                                                          layout machine, so make pnr-cnu uses build layout_rows4.
                                                          top-layout-rows4 runs that build in CI on code l420_z16 (4 x 20,
                                                          weight-3 columns), because no weight-4 code of four block rows
                                                          without 4-cycles was found at Z = 16, so columns of four
                                                          circulants are not simulated at MAX_ROWS 4
   21   The closed-loop share target holds only for a     A queue whose firmware submits each job after the status of the
        short firmware turnaround                         previous one holds one job at a time. With one job in flight the
                                                          weight-3 queue of 3:1 can take at most 1,330 / (1,330 + 0.91 x
                                                          (305 + T)) of the slots for a turnaround of T cycles, below its
                                                          72.5% once T passes about 250 cycles, whatever the rules. make
                                                          share-model gives 13% to 21% at T = 200. make target-share-closed
                                                          and top-share-closed run T = 100 (5.2% and 8.5%)
   22   make coverage runs outside CI                     It needs about 10,000 CPU seconds, nearly all of it compiling
                                                          instrumented C++. Its last run took 5,319 s on three cores of the
                                                          shared machine (verification plan, section 6.4, Table 15), before
                                                          the faster build settings that it shares with make test
   23   The model and the RTL differ by more than a few   binary-open (model 12.8%, default build 20.4%), latency-stream,
        points in four share scenarios                    short and binary-c3 (doc/share_model.rst, section 7). Two of the
                                                          gaps come from scenarios that are not the same case in the model
                                                          and the harness. The binary-c3 gap at Z = 64 and the binary-open
                                                          gap have not been explained beyond one and two passes of the
                                                          weight-1 queue
   24   The token age of the keep decision of a latency   The pick orders contexts on a bucket level two cycles old, and
        pass 0 is not specified                           qld_sched sets the keep of a pass 0 from ctx_urgent_o, one cycle
                                                          younger. Where the level reaches S between the two, a job picked
                                                          without priority keeps it and can leave the bucket a few slots in
                                                          debt (unit-sched, u_ctx3, once in its run, BUCKET_LEVEL -1 to -4
                                                          against a floor of 0). The unit-sched reference accepts either
                                                          decision there and follows the keep_q of the design, and counts
                                                          such passes. Forming both from the same age would change
                                                          qld_sched, and was not done, so the synthesis and layout figures
                                                          stay those of this RTL (found by the unit-sched bench)
   25   syn/report.py is about 290 lines                  It reads the flow's own reports and fails on a missing report,
                                                          figure or line, and it also sums the RAM bits of a context from
                                                          the slang syntax tree, writes the make pnr summary and the table
                                                          of paths to and from the named scheduler registers. Cut from about
                                                          450 lines, it is still longer than the thin scripts of the rest of
                                                          the project
   ===  ================================================  ==================================================================

2. Fair Share
=============

The share scenarios are measured as section 8.4 of the interface
specification defines it, with the worst error of each queue over every
measured window. Credit follows the slots issued, admission works in entitled,
displaced and key tiers, and queues within their grace time are credited as if
backlogged (interface specification, sections 8.1 and 8.2). Table 2 lists every
asserted scenario with a queue outside 10%. The reserve is cleared (four bulk
contexts) or set (three bulk contexts, with the latency queue idle or, in
latency-stream, backlogged) as the scenario says.

These meet the target: 3:1 (make target-share-two 3.5%, top-share-two 1.9%),
1:1 (make target-share-even 2.8%, top-share-even 0.7%), 4:2:1:1 with the
reserve cleared (make target-share-four-open 9.2%, top-share-four-open 4.8%),
8:4:2:1 with the reserve cleared at Z = 64 (top-share-binary-open 9.8%), the
closed loop at 3:1 (make target-share-closed 5.2%, top-share-closed 8.5%) and
the bulk queues beside a backlogged latency queue at Z = 64
(top-share-latency-stream 7.7%). The issue rate with two or more contexts
occupied is at least 92.0% in every window of every share scenario, and at
least 95.2% on the 120-slot code of make target-share-short, which never holds
a pass.

.. table:: Table 2. Queues outside the fair-share target

   ===========================  =======  ========  =============================================
   Scenario                     Build    Reserve   Queue (weight): worst error
   ===========================  =======  ========  =============================================
   target-share-four            default  set       q2 (1): 27.5%, q3 (1): 27.2%
   target-share-binary          default  set       q2 (2): 20.5%, q3 (1): 43.0%
   target-share-binary-open     default  cleared   q2 (2): 14.6%, q3 (1): 20.4%
   target-share-team            default  cleared   q0 (8): 15.6%, q1 (8): 13.8%, q2 (4): 34.1%,
                                                   q3 (4): 39.1%, weight-1 queues 115.8% to
                                                   170.5%
   target-share-latency-stream  default  set       q2 (1): 10.8% (bulk queues)
   top-share-four-reserve       z64c4    set       q2 (1): 12.0%, q3 (1): 17.8%
   top-share-binary-reserve     z64c4    set       q1 (4): 18.3%, q2 (2): 10.7%, q3 (1): 55.0%
   top-share-team               z64c4    cleared   q0 (8): 15.9%, q2 (4): 18.4%, q3 (4): 32.3%
   top-share                    z64c3    set       q1 (2): 14.5%, q2 (1): 26.5%, q3 (1): 20.6%
                                                   (two bulk contexts)
   ===========================  =======  ========  =============================================

Five scenarios are reported and not asserted, because they miss by arithmetic
or measure something else: binary-c3 (8:4:2:1 on two bulk contexts, make
target-share-binary-c3 92.4%, top-share-binary-c3 32.7%), team-flat (weights
4,4,4,4 and twelve of 1, make target-share-team-flat 131.2%, weight-4 queues
up to 42.2%), short (make target-share-short 59.0%), soft (make
target-share-soft 126.6%) and class-change (make target-share-class-change
42.8%). Every job completes in all of them.

In the team's run every job completes. The longest wait for a context is
10,650 to 17,328 cycles for the weight-8 and weight-4 queues and 49,283 to
65,629 cycles for the weight-1 queues, and the longest absence from a context
after a job end 4,547 to 11,221 cycles and 38,199 to 47,253 cycles (make
target-share-team).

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
