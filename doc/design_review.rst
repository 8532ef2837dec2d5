======================
Design Review Results
======================

1. Findings
===========

The plan was reviewed before design work by working concrete cases through it.
Every fault that was shown with a failing case is listed in Table 1 with its
fix and the test or run that covers it. Rows 11 to 15 come from a second
reading of the plan. A row whose cover is not yet built says so.

.. table:: Table 1. Review findings

   ===  ==========================================================  ========  ==========================================================  ==========================================
   #    Failing case                                                Severity  Fix                                                         Cover
   ===  ==========================================================  ========  ==========================================================  ==========================================
   1    Two contexts alternate and the staged pick is the one       High      Bank moves and the four ownership rules of the              top-alternate2, top-rotate3, top-rotate4,
        bank S already holds, so drain and restore meet in one                microarchitecture, section 4.2. The scheduler tracks        top-mixcode, unit-cnu
        save RAM. A short pass ends while S still drains. A                   where each context's newest state lives
        context that only ran against itself is restored from a
        stale save RAM
   2    A job ends at a context switch and its context is           High      A job's end cancels its drain or restore and clears S.      top-rotate4 (re-admission after terminal
        re-admitted while the drain still writes. An abort hits               A context is freed only when nothing in flight carries      results at switches). Aborts are not
        the staged context, which never completes                             its tag                                                     built yet
   3    A chased plane ends early and the pass stalls, a missing    High      Load tags with generations, self-describing beats,          Not built yet (chasing and input
        TLAST drops the next job's packet, or stale beats land in             absorb by count, load timeout, failed loads release the     checks)
        a retried job                                                         chasing pass, pass 0 reads no sign word
   4    A ninth descriptor for a full queue blocks every other      High      Per-queue full vector, desc_ready_o low only for a full     top-team (source uses the vector),
        queue on the descriptor port                                          queue                                                       top-fullqueue
   5    A code or LLR table is rewritten while a job uses it        High      Code-slot writes get PSLVERR while enabled. The LLR         Not built yet (in-use counts and
                                                                              table is copied into the context at admission               table-rewrite test)
   6    A bulk packet or a long soft load delays a latency job      High      Tagged segments of up to 16 beats on both streams,          Not built yet (latency scenario)
        past its limit                                                        latency work first at segment boundaries
   7    Weight-1 queues of the team's run are owed under four       High      None. Slots are charged exactly and picks follow the        Not built yet (fair-share run)
        passes per window, so pass and admission granularity                 deficits, and the run reports the real figures
        alone exceed 10%
   8    "Occupied" is undefined, and a 16-cycle turnaround gives    High      Occupied runs from the first pass to the final decision.    Not built yet (utilization counters)
        exactly 90% with one context                                          Turnaround at most 14 cycles
   9    Slot-addressed sign RAM exceeds the 455 Kbit budget         High      Sign RAM per lane addressed by circulant, two banks         Not built yet (make synth report)
                                                                              chosen by the code compiler
   10   Layout at Z = 64 cannot route in an hour                    High      Layout runs at Z = 16, MAX_ROWS = 8, NUM_CTX = 2            lint-layout, elab-layout, top-layout
   11   A queue whose last job is decoding gets no credit, so its   High      Not built yet. A queue counts as backlogged for credit      Not built yet (fair-share tests)
        job waits behind backlogged queues while holding a                    while it has a waiting descriptor or a job still to
        context                                                               decode, and an idle queue forfeits only positive credit
   12   Latency queues take every shared context and bulk work      High      While a bulk queue has a waiting descriptor, latency        top-latency-admit
        is never admitted                                                     jobs are admitted only to the reserved context
   13   A chased load pauses and the pipeline issues bubbles for    High      Not built yet. A chased pass that starves is abandoned      Not built yet (chasing tests)
        every queue                                                           and rerun once the load completes
   14   A latency pass 0 overrides the staged context while S       High      S is always drained after it takes B, so its contents are   Not built yet (latency scenario)
        holds that context's only state                                       saved before S is reused, and every candidate obeys
                                                                              rule 3
   15   Row-to-lane mapping by row mod 4 cannot store every code    Medium    None yet. Listed in the known issues                        unit-model (compiler refusal)
        of the specified limits (a weight-4 column in rows 0, 4,
        8 and 12)
   ===  ==========================================================  ========  ==========================================================  ==========================================
