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
   1    SOFT1, SOFT2 and SOFT3 jobs are not decoded       Soft-plane merging in qld_llrmap is not built, so the scheduler
        (top-soft fails)                                  leaves soft descriptors at the head of their queue
   2    Bad descriptors do not complete ABORTED with      The DESC path is not built. A descriptor with a disabled code slot
        reason DESC (top-bad-desc fails)                  or an invalid sense mode waits at its queue head and blocks that
                                                          queue
   3    Stall stop, load timeout, sense input checks and  Not built yet in RTL. The model implements the stall rule
        stray-beat counters
   4    Queue abort, code-slot in-use counts and          Not built yet. Disabling a code slot that a job still uses trips
        interrupts                                        an assertion in qld_seq
   5    A descriptor naming a queue at or above           The specified outcome (ABORTED with reason DESC) belongs to the
        NUM_QUEUES is dropped without a status record     DESC path of item 2
   6    QUEUE_CFG accepts weight 0 and CODE_SLOTS         Register value checks belong to the register periphery, which is
        accepts 0 or more than 256                        not complete
   7    A code with a column beyond the two-slot rule     Rows map to lanes by row mod 4. Storing every code of the
        cannot be stored (a weight-4 column in rows 0,    specified limits needs any-row access from every lane in banks F
        4, 8 and 12)                                      and B
   8    s_cancel_i stops a drain and a restore together   The scheduler never starts a restore beside a drain whose job can
                                                          still end, which holds while no abort exists. Queue abort will
                                                          need a cancel that names one transfer
   9    A failed chased load does not release its pass    Marking every column written on a failed load belongs to the sense
                                                          input checks of item 3
   10   Fair share is outside 10% of the weight share in  Worst errors measured: 459% for weight-1 queue 15 in the team's
        every share scenario                              run and 60.9% for two queues at weights 3:1 (make target-share),
                                                          46.5% in top-share. Passes are picked whole and jobs admitted
                                                          whole, so an owed queue often has no context that can start
                                                          (design review row 7)
   11   The latency bound is met with 15 cycles to spare  make target-latency measured 1,665 cycles at 7 iterations against
                                                          1,680
   12   Three scheduling rules were added after the       A latency context with tokens keeps the pipeline for its next
        design review and have had no independent review  passes, a BUCKET_DEPTH write fills the bucket, and bulk jobs never
                                                          chase (interface specification, sections 8.2 and 8.3)
   13   The soft-sensing FER comparison is met with a     make fer measured the model at RBER 1.794e-2 and the sum-product
        margin of 0.6%                                    decoder at 1.937e-2 (ratio 0.926, limit 0.92). The margin is
                                                          within the statistical noise of 2,000 frames a point
   14   The requirements' soft3 RBER range (6e-3 to       Both decoders correct every frame there, so make fer sweeps 1.6e-2
        1.2e-2) holds no FER crossing                     to 2.05e-2
   15   make elab runs at the layout and z64 builds in    Yosys takes about nine minutes on qld_cnu alone at Z = 256, so the
        CI                                                default build is checked by make elab-default outside CI
   16   make synth predates the fair-share logic          The full-size run took two hours on the tree before qld_share was
                                                          added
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
   21   The synthesized netlist has not run a top-level   The top-level tests run in the Verilator harness, which cannot
        test                                              simulate the UDP flop models of the ASAP7 cells. make gls checks
                                                          only the reset from X, in Icarus
   22   make pnr has not run to the end, and its unit     qld_cnu (about 48,000 cells) was stopped in detailed route, and
        layouts ran on the tree before the code-table     qld_intake, qld_perm and qld_seq had not finished. The
        change                                            code-table change on main did not yet build in every unit
                                                          (doc/synthesis.rst, section 3.3)
   ===  ================================================  ==================================================================
