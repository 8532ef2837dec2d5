==================
Known Issues
==================

1. List
=======

Every open item of the block is listed in Table 1 with its reason. Features
that are not built yet are listed too, because the requirements ask for them.

.. table:: Table 1. Known issues

   ===  ================================================  ==================================================================
   #    Item                                              Reason
   ===  ================================================  ==================================================================
   1    Fair share misses 10% where queues outnumber      A job holds its context until it is decided, about nine passes at
        the bulk contexts (the team's run, 4:2:1:1 and    RBER 4e-3, and a context can start at most every other pass while
        8:4:2:1 on the default build, and top-share on    another context is ready. One queue then always waits without a
        two bulk contexts)                                context, and its error over a window is set by whole jobs (design
                                                          review row 7). Table 2 gives every queue that misses. Two
                                                          attempts at the rules were made, and Table 3 lists what was tried
   2    The latency bound depends on no restore running   A bulk restore still running at the boundary where a latency pass
        in bank S at the boundary where a latency pass 0  0 goes first holds it off for a whole bulk pass. Restores are held
        goes first                                        back while a latency pass 0 waits, but one that starts before the
                                                          latency job is admitted can still do that (found by reasoning,
                                                          not seen). make target-latency measures 1,589 cycles at 7
                                                          iterations against 1,680 with hard bulk jobs and 1,721 cycles at
                                                          8 iterations against 1,840 with soft bulk jobs
   3    Most chased passes are abandoned                  A chase issues a slot only once its column is written, so it
                                                          trails the sense stream and reaches 32 bubbles in total on most
                                                          loads that start with few columns written. top-latency-admit
                                                          abandons 45 chased passes over 80 jobs. The latency target is met
                                                          without the gain a chase was meant to give
   4    An abandoned chase counts as occupied             top-chase-pause reads 89.3% issue with one context occupied over
                                                          the pauses, against the 91.1% budget, because the bubbles of a
                                                          chase that is later given up fall in occupied cycles. The figure
                                                          is reported, not asserted
   5    Three scheduling rules were added after the       A latency context with tokens keeps the pipeline for its next
        design review and have had no independent review  passes, a BUCKET_DEPTH write fills the bucket, and bulk jobs never
                                                          chase (interface specification, sections 8.2 and 8.3)
   6    The soft-sensing FER comparison is met with a     make fer measured the model at RBER 1.794e-2 and the sum-product
        margin of 0.6%                                    decoder at 1.937e-2 (ratio 0.926, limit 0.92). The margin is
                                                          within the statistical noise of 2,000 frames a point
   7    The requirements' soft3 RBER range (6e-3 to       Both decoders correct every frame there, so make fer sweeps 1.6e-2
        1.2e-2) holds no FER crossing                     to 2.05e-2
   8    A code with empty block columns can need more     Every column takes at least one issue slot, so such a code is
        than 296 issue slots                              refused by the compiler although it meets the row, column and
                                                          circulant limits
   9    An APB read of the table of an enabled code slot  The sequencer grants table access only between slot fetches
        can wait up to one pass (about 297 cycles)
   10   make synth takes about three hours and 10.8       ABC maps the whole block of 3,087,145 cells as one network on one
        GB                                                core. The run on the present RTL met 450 MHz before placement
                                                          (+455.8 ps at WC, doc/synthesis.rst, section 3.1), but the full
                                                          size has no layout and no timing with wire parasitics
   11   make elab runs at the layout and z64 builds in    Yosys takes about nine minutes on qld_cnu alone at Z = 256, so the
        CI                                                default build is checked by make elab-default outside CI
   12   Coverage and formal targets are not built         Every unit now runs at the top level, so make coverage (90% of
                                                          lines and branches) and make formal (SymbiYosys at small sizes)
                                                          are owed. Neither exists yet
   13   qld_sched.sv holds about 750 lines of logic       The team splits a module past about 600 lines. Bank S and the
                                                          stall state are split out, and the admission and pass picks
                                                          remain in one file
   14   The gate-level test covers decoding only, on the  make gls-top runs seven hard and soft jobs of one code in Icarus,
        synthesis netlist of the layout build             with no cell delays. Queue abort, input errors, reset under
                                                          traffic and the default build have no gate-level run, because
                                                          Icarus runs about ten cycles a second on the 181,453 cells of the
                                                          layout build. The routed unit netlists of make pnr are not
                                                          simulated
   15   make pnr has not run to the end, and three unit   qld_sched, qld_intake, qld_perm, qld_seq, qld_out and qld_llrmap
        layouts are from the tree before any-row lanes    pass on the present RTL. qld_cnu (about 48,000 cells) was not run
                                                          again, because its layout needs most of the shared machine's
                                                          memory, and reached only global route on the earlier tree.
                                                          qld_ctxmem stopped after global route and qld_vnu was not run
                                                          again. qld_seq passes hold at BC by only +6.0 ps on its
                                                          code-table macros, and qld_perm passes WC hold by only +0.5 ps,
                                                          because it was laid out before the 30 ps hold margin was set
                                                          (doc/synthesis.rst, section 3.3)
   16   A paused latency load costs 34 idle cycles,       top-chase-pause-short reads 93.2% issue over twelve pauses of 500
        against at most 32 in the interface               cycles, which is 34 idle cycles a pause, 32 of them the bubbles
        specification (section 8.3)                       of the abandoned chase. The 90% target is met. Nothing is staged
                                                          while the load waits, so the bulk context that is not in B runs
                                                          during the pause only if S still holds it or its restore starts
                                                          before the void result of the abandoned pass returns, 12 cycles
                                                          after the abandonment. Otherwise the bulk context in B runs
                                                          alone at 144 of every 157 cycles until the load resumes, as
                                                          mutant m33 shows (found by reasoning, not seen on the unchanged
                                                          design)
   17   CI can exceed half an hour on a machine with      .ci/run took 1,098 s on 8 cores, 529 s of it in make mutants-ci.
        few cores                                         mutants-ci runs half as many rows at a time as there are cores,
                                                          and its rows and proofs took 2,054 s in all, so two cores run
                                                          them one at a time for about 35 minutes after make lint elab
                                                          test (estimated from that run, not measured)
   18   Each code table of qld_seq is built from 25       qld_ram_sp splits the 296 x 134-bit table into 64-word macros.
        fakeram7_64x28 macros                             Their halos crowd a 40% core, so qld_seq is laid out at 25%
                                                          utilization. Nine fakeram7_128x64 a table would need 16 fewer
                                                          macros for about 2% more macro area (found by make pnr-seq, not
                                                          changed)
   19   One path runs from qld_sched through qld_seq      pass_start_i reaches seq_ready_next_o inside qld_seq without a
        back into qld_sched in one cycle                  flop (about 800 ps, +86.9 ps at WC against the unit's port
                                                          budget), and qld_sched uses it in its pass pick. The unit
                                                          layouts never time the whole path. make synth-layout times it
                                                          only before placement
   ===  ================================================  ==================================================================

The best figures of the two attempts were 29.4% at 4:2:1:1 and 27.6% at
8:4:2:1 (make target-share-four and target-share-binary), measured before
soft loads and abort were merged. The present tree measures the figures of
Table 2.

The share scenarios were measured as section 8.4 of the interface
specification defines it, with the worst error of each queue over every
measured window. Table 2 lists every queue outside 10%. Two queues at 3:1
meet the target on both builds (make target-share-two, worst 7.4%, and
top-share-two, worst 9.5%), and so do two queues at 1:1 (top-share-even, worst
1.6%). Note that top-share-two passes with a margin of only 0.5%.

.. table:: Table 2. Queues outside the fair-share target

   =====================  =======  =================================================
   Scenario               Build    Queue (weight): worst error
   =====================  =======  =================================================
   target-share-team      default  q0 (8): 31.7%, q1 (8): 50.0%, q2 (4): 33.4%,
                                   q3 (4): 63.2%, q4 (1): 167.2%, q5 (1): 140.5%,
                                   q6 (1): 140.5%, q7 (1): 193.9%, q8 (1): 140.4%,
                                   q9 (1): 100.0%, q10 (1): 114.5%,
                                   q11 (1): 168.1%, q12 (1): 141.3%,
                                   q13 (1): 167.2%, q14 (1): 168.1%,
                                   q15 (1): 168.1%
   target-share-four      default  q1 (2): 19.1%, q2 (1): 34.9%, q3 (1): 22.6%
   target-share-binary    default  q1 (4): 20.9%, q2 (2): 29.0%, q3 (1): 37.3%
   top-share              z64c3    q1 (2): 15.1%, q2 (1): 33.7%, q3 (1): 47.7%
   =====================  =======  =================================================

The misses come from the number of contexts, not from the pass picks. A bulk
context that has just run a pass can start again only after the self-loop
turnaround, and the pipeline is never held for it while another context is
ready, so one context takes at most every other pass. At 4:2:1:1 on three bulk
contexts the weight-4 queue therefore needs one context at all times and a
second one while its next job loads. The three lighter queues share what is
left, so one of them always waits. A weight-1 queue is owed about 17 passes a
window and may be off by 1.7 passes, but the queue that waits falls behind by
part of a job of about nine passes before it is admitted again. At 8:4:2:1 the
weight-1 queue is owed about nine passes a window, so a single pass is 11% of
its share. These bounds were found by reasoning. The scenario of make
target-share-four run with --share-trace shows the weight-4 queue holding 1.3
contexts on average and each weight-1 queue 0.35 to 0.6.

Table 3 lists the changes that were tried against the admission and round
rules of sections 8.1 and 8.2 of the interface specification. None of them
brought a scenario within the target, and each made at least one scenario
worse, so the design keeps those rules. Rows 4 to 8 were measured with the
harness on fixed seeds at Z = 64 with four queues and three or four contexts,
which runs the share scenarios about ten times faster than the default build.
Row 8 was also run on the default build.

.. table:: Table 3. Fair-share changes tried and not kept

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
   ===  ==============================================  =============================================
