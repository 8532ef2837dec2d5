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
   10   Fair share misses 10% for queues that are owed    A job holds its context until it is decided, about nine passes at
        few jobs a window (every queue of the team's      RBER 4e-3. Where queues outnumber the bulk contexts, a queue
        run, the lighter queues of 4:2:1:1 and 8:4:2:1,   without a context is served nothing, so its error over a window is
        and both share tests on two bulk contexts)        set by whole jobs (design review row 7). Table 2 gives every queue
                                                          that misses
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
   23   The harness does not check that an ABORTED        Mutant m28 (an admitted job starts with syndrome weight all
        record carries 0 in iterations, flips and         ones) survives top-z64-random and top-z64-bad-desc. A head
        syn_weight (interface specification, section      completed without decode keeps the admission value, so its record
        5.2)                                              should then carry the wrong weight (found by reasoning, the
                                                          record was not dumped)
   24   No CI test bounds the cycles of a fixed           Mutant m33 (bank B counts as live whenever it is valid) only
        workload, so a fault that only delays passes      delays passes, and it survives top-z64-random, unit-sched,
        passes every test                                 top-z64-abort and top-z64c3-latency-soft
   ===  ================================================  ==================================================================

The share scenarios were measured as section 8.4 of the interface
specification defines it, with the worst error of each queue over every
measured window. Table 2 lists every queue outside 10%. Two queues at 3:1
(make target-share-two, worst 3.4%) and two at 1:1 (top-share-even, worst
1.2%) meet the target. Further attempts counted a held context as 512 or
2,048 slots, counted the job being admitted as held too, or ranked passes by
deficit per unit of weight. Each made the worst queue of 3:1, 4:2:1:1 or
8:4:2:1 worse, so the design keeps the rule of section 8.1 and the figures
below are its best.

.. table:: Table 2. Queues outside the fair-share target

   =====================  =======  =================================================
   Scenario               Build    Queue (weight): worst error
   =====================  =======  =================================================
   target-share-team      default  q0 (8): 69.6%, q1 (8): 76.4%, q2 (4): 33.4%,
                                   q3 (4): 66.5%, q4 (1): 168.1%, q5 (1): 143.0%,
                                   q6 (1): 143.0%, q7 (1): 193.2%, q8 (1): 143.0%,
                                   q9 (1): 143.0%, q10 (1): 170.0%,
                                   q11 (1): 170.0%, q12 (1): 170.0%,
                                   q13 (1): 166.5%, q14 (1): 167.5%,
                                   q15 (1): 190.8%
   target-share-four      default  q1 (2): 14.1%, q2 (1): 29.1%, q3 (1): 29.4%
   target-share-binary    default  q1 (4): 13.5%, q2 (2): 27.6%, q3 (1): 22.2%
   top-share              z64c3    q2 (1): 30.5%, q3 (1): 46.6%
   top-share-two          z64c3    q1 (1): 13.0%
   =====================  =======  =================================================
