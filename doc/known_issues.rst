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
   1    SOFT1, SOFT2 and SOFT3 jobs are not decoded       Soft-plane merging in qld_llrmap is not built. The scheduler
        (top-soft fails)                                  admits soft jobs and asks for their planes
   2    Bad descriptors do not complete ABORTED with      qld_intake does not mark bad descriptors yet, so one with a
        reason DESC (top-bad-desc fails)                  disabled code slot or an invalid sense mode waits at its queue head
                                                          and blocks that queue. qld_sched completes a marked head in order
   3    Load timeout, sense input checks and stray-beat   Not built yet in qld_llrmap. The scheduler ends a job ABORTED
        counters                                          with the reason of a failed load end
   4    Queue abort, code-slot in-use counts and          The ABORT register, in-use counts and interrupts are not built in
        interrupts                                        qld_intake, which qld_sched's abort and code_busy_o wait on.
                                                          Disabling a code slot that a job still uses trips an assertion in
                                                          qld_seq
   5    A descriptor naming a queue at or above           The specified outcome (ABORTED with reason DESC) belongs to the
        NUM_QUEUES is dropped without a status record     DESC path of item 2
   6    QUEUE_CFG accepts weight 0 and CODE_SLOTS         Register value checks belong to the register periphery, which is
        accepts 0 or more than 256                        not complete
   7    A code with a column beyond the two-slot rule     Rows map to lanes by row mod 4. Storing every code of the
        cannot be stored (a weight-4 column in rows 0,    specified limits needs any-row access from every lane in banks F
        4, 8 and 12)                                      and B
   8    A failed chased load does not release its pass    Marking every column written on a failed load belongs to the sense
                                                          input checks of item 3
   10   Fair share misses 10% where queues outnumber      A job holds its context until it is decided, about nine passes at
        the bulk contexts (the team's run, 4:2:1:1 and    RBER 4e-3, and a context can start at most every other pass while
        8:4:2:1 on the default build, and top-share on    another context is ready. One queue then always waits without a
        two bulk contexts)                                context, and its error over a window is set by whole jobs (design
                                                          review row 7). Table 2 gives every queue that misses
   11   The latency bound depends on no restore running   make target-latency swept the arrival phase over a bulk pass in
        in bank S at the boundary where a latency pass 0  steps of 7 cycles and measured 1,704 cycles at 8 iterations
        goes first                                        against 1,840. Before restores were held back for a waiting
                                                          latency pass 0 it measured 1,848, because a bulk restore still
                                                          running at the boundary held the latency pass off for a whole bulk
                                                          pass. A restore that starts before the latency job is admitted can
                                                          still do that (found by reasoning, not seen in the sweep)
   12   Three scheduling rules were added after the       A latency context with tokens keeps the pipeline for its next
        design review and have had no independent review  passes, a BUCKET_DEPTH write fills the bucket, and bulk jobs never
                                                          chase (interface specification, sections 8.2 and 8.3)
   12   The soft-sensing FER comparison is met with a     make fer measured the model at RBER 1.794e-2 and the sum-product
        margin of 0.6%                                    decoder at 1.937e-2 (ratio 0.926, limit 0.92). The margin is
                                                          within the statistical noise of 2,000 frames a point
   13   The requirements' soft3 RBER range (6e-3 to       Both decoders correct every frame there, so make fer sweeps 1.6e-2
        1.2e-2) holds no FER crossing                     to 2.05e-2
   14   make elab runs at the layout and z64 builds in    Yosys takes about nine minutes on qld_cnu alone at Z = 256, so the
        CI                                                default build is checked by make elab-default outside CI
   15   make synth predates the fair-share logic, and     The full-size run took two hours on the tree before qld_share was
        make pnr has not run on the design                added. The layout build synthesizes to 244,343 cells, far above
                                                          the 40,000 cells that route here, so a smaller layout
                                                          configuration or a unit-by-unit layout is needed
   17   An APB read of the table of an enabled code slot  The sequencer grants table access only between slot fetches
        can wait up to one pass (about 297 cycles)
   18   No top-level test pauses a chased load, and none  The chase abandon rule and the bank-S rule behind these cases are
        sends a latency job while two bulk contexts       covered by unit-sched and unit-cnu only
        alternate
   19   A chase of the default code that starts with few  The loader waits whenever the chase reads the same channel RAM,
        columns written is always given up                so a chase that keeps pace with its load sends about one bubble a
                                                          column and reaches the limit of 32 bubbles in total after about
                                                          32 further columns. The latency job then waits for a later pass
                                                          boundary. Found by reasoning, not measured at the top level
   20   Codes with a hold above 0 have not run at the     qld_cnu, qld_sched and the model take the hold in other changes.
        top level                                         The hold timing is measured by unit-vnu only
   21   The top-level tests of codes at the full          The RTL does not yet carry any-row lanes, the hold H, the bubbles
        limits fail (top-lanes, top-weights, top-r95,     on a fall of H or code tables of 296 slots (interface
        top-limits, top-hold-mix and their z64 forms)     specification, section 7.2). The codes and their tables were run
                                                          against the model alone (qld_ref)
   22   A code with empty block columns can need more     Every column takes at least one issue slot, so such a code is
        than 296 issue slots                              refused by the compiler although it meets the row, column and
                                                          circulant limits
   ===  ================================================  ==================================================================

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
