==================================
Quinebaug-LDPC Microarchitecture
==================================

1. Units
========

One decode pipeline is shared by NUM_CTX contexts. The scheduler gives the
pipeline to one context for one whole pass at a time. A pass issues the slots
of its code in order, one slot per cycle, and every slot carries up to four
circulants, one per lane. Table 1 lists the units.

.. table:: Table 1. Units

   ===========  ==============================================================
   Unit         Contents
   ===========  ==============================================================
   qld_intake   APB4 registers, descriptor queues, LLR tables, code-slot
                configuration, code-table access
   qld_sched    Context table, admission, sense requests, pass picks, bank S
                ownership, chasing, termination
   qld_share    Queue deficits, rounds, pick order, token bucket, credit
                totals and performance counters
   qld_llrmap   Sense beats to channel LLR words, per-context table copies,
                load progress
   qld_seq      Code-table RAMs, slot fetch and issue, chase check, bank F
                load strobe
   qld_cnu      Banks F, B and S, c2v generation, accumulation, sign writes,
                row syndromes, pass totals, drain and restore
   qld_perm     Four lanes of inverse and forward rotators
   qld_vnu      Posterior, v2c, hard decisions, split-column hold, flips
   qld_ctxmem   Channel, sign, save and hard-decision RAMs of one context
   qld_out      Output order, segments, latency preemption and status records
   qld_ram_sp   One-port RAM wrapper
   ===========  ==============================================================

2. Pipeline Timing
==================

2.1 Stages
----------

Every slot moves through the pipeline with the fixed delays of Table 2, counted
in cycles from the cycle in which qld_seq drives it on slot_o (cycle 0). A cycle
with slot_o.valid low is a bubble and moves down the pipeline like a slot. The
slot metadata (slot_meta_t) travels with the data, and each unit delays it by
its own latency.

.. table:: Table 2. Stage timing

   =====  ==========  ===========================================================
   Cycle  Unit        Event
   =====  ==========  ===========================================================
   -1     qld_seq     f_load_o with f_src_o before the first slot of a pass.
                      qld_cnu copies bank S or bank B into bank F at the end of
                      this cycle
   0      qld_seq     slot_o valid. qld_ctxmem takes the channel and sign read
                      addresses from slot_o. qld_cnu registers the F rows of
                      the slot
   1      qld_ctxmem  Channel word and sign words valid (chan_rdata, sign_rdata)
   2      qld_cnu     c2v_o and c2v_meta_o valid, in check order
   4      qld_perm    inv_data_o and inv_meta_o valid, in variable order
   7      qld_vnu     v2c_o (v2c and hard decision) and v2c_meta_o valid. A hard
                      decision write for the column is presented
   8      qld_vnu     pass_flips_o valid with the last slot of a pass
   9      qld_perm    fwd_data_o and fwd_meta_o valid, in check order. qld_cnu
                      updates bank B at the end of this cycle and presents the
                      sign writes in this cycle
   12     qld_cnu     pass_result_o valid for the last slot of a pass
   =====  ==========  ===========================================================

The sign word of an edge is read in cycle 0 and written in cycle 9 of its slot,
so SIGN_DELAY is 9 and the code compiler keeps these two accesses of one lane in
different banks (doc/interface.rst, section 7.2).

2.2 Pass Boundaries
-------------------

seq_ready_o is high when qld_seq is idle or when slot_o carries the last slot of
a pass. A pass_start_i accepted in that cycle is also the cycle of f_load_o, and
the first slot of the new pass follows in the next cycle, so two passes can run
back to back. A chased pass can stall, so qld_sched does not count slots to find
the end of a pass. qld_seq drives seq_ready_next_o high in the cycle in which it
forms the last slot of a pass, or when it is idle, and qld_sched makes its pick
in that cycle and registers pass_start_o for the next.

The pass result of pass p is valid in cycle 12 after its last slot. qld_sched
raises pass_start_o for the same context in cycle 13 at the earliest, so the
first slot of the next pass issues in cycle 14 and the self-loop turnaround is
14 cycles.

A two-slot column issues its slots in consecutive cycles.

2.3 Slot Metadata
-----------------

Table 3 gives the meaning of the slot_meta_t fields.

.. table:: Table 3. Slot metadata

   ============  ==================================================================
   Field         Meaning
   ============  ==================================================================
   valid         Slot present (low for a bubble)
   tag           Context and generation of the job
   code          Code slot
   pass          Pass index
   pass_first    First slot of the pass
   pass_last     Last slot of the pass
   s_take_b      On the first slot of a pass: bank S takes bank B in cycle 9
   split_first   First slot of a two-slot column
   split_second  Second slot of a two-slot column
   col           Block column
   lane          Lane entries of the slot (valid, row, shift, pos, saddr, row_last)
   ============  ==================================================================

3. Arithmetic Paths
===================

3.1 Check Node Unit
-------------------

Check state is kept per check as min1 and min2 (MSG_W - 1 bits each), idx (6
bits) and the sign product, so CS_W = 2 x (MSG_W - 1) + 7 bits (15 at the
default). Bank B also keeps the running syndrome bit. Block row r lives in lane
r mod 4 at row index r / 4 of that lane, so each lane reads and writes one of
MAX_ROWS / 4 rows.

In cycle 0 the F row of every valid lane entry is registered. In cycle 1 the
c2v of the Z checks of each lane is formed from the F row, the code's offset,
the pos field and the sign word, and registered. In pass 0 every c2v is 0.

In cycle 9 each valid lane updates row r of bank B from the Z v2c values and
hard decisions of fwd_data, following the check-state rule of the interface
document (pos 0 starts the row). The v2c signs are presented as the sign write
of the lane at address saddr. On an entry with row_last set, the Z row syndromes
(running syndrome XOR incoming hard decision) are registered, counted in cycle
10 and 11, and summed into the pass syndrome weight. pass_result_o carries the
weight, the flips of the pass from qld_vnu and the tag.

3.2 Variable Node Unit
----------------------

The channel word arrives in cycle 1 and is delayed to meet the c2v in cycle 4.
The split-column hold registers every slot for one cycle, so the first slot of a
two-slot column can add the c2v sum of the second slot, which is then one cycle
behind it, and the second slot adds the held sum of the first. Posterior, hard
decisions and v2c are formed in cycles 5 and 6. The hard decisions of a column
are written once, on its one slot or its second slot, and the flips of the
column are counted there too.

3.3 Rotators
------------

Lane l rotates by lane[l].shift. The inverse rotation gives out[j] = in[(j - s)
mod Z], and the forward rotation gives out[i] = in[(i + s) mod Z]. Each is a
barrel shifter of log2(Z) stages in two pipeline cycles.

4. Working Banks
================

4.1 Bank Moves
--------------

Banks F, B and S each hold MAX_ROWS x Z check states as a flat vector, row by
row. Bank S is a chain of SAVE_CHUNKS chunks of SAVE_W (1,024) bits that shifts
one chunk per cycle toward its head. Table 4 lists every move.

.. table:: Table 4. Bank moves

   ==================  ===========================  ===================================
   Move                Trigger                      Effect
   ==================  ===========================  ===================================
   F takes S           f_load_o, f_src_o = S        Start of a pass of the context in S
   F takes B           f_load_o, f_src_o = B        Start of a self-loop
   S takes B           s_take_b on a first slot     Bank S gets the state of the
                       reaching cycle 9             previous pass before the new
                                                    slot updates B. A drain starts
   Drain               After S takes B              The head chunk is written to the
                                                    save RAM of the owner at its
                                                    chunk address and fed back to
                                                    the tail. drain_done_o after
                                                    SAVE_CHUNKS chunks
   Restore             restore_valid_i              Chunks 0 to SAVE_CHUNKS - 1 are
                                                    read from the save RAM of the
                                                    named context and enter at the
                                                    tail. restore_done_o after the
                                                    last one
   Cancel              s_cancel_i                   Drain and restore stop, and S
                                                    holds nothing
   ==================  ===========================  ===================================

A restore may start while a drain runs, and then the chain shifts once per cycle
for both. The drain keeps writing head chunks until every chunk of its owner has
been written, and the restore fills the chain from the tail, so after the
restore the chain holds the restored context in order. Drain and restore always
name different contexts, so their save RAMs differ.

s_loaded_o pulses when S takes B, with the tag of the slots that last updated B.

4.2 Ownership Rules
-------------------

qld_sched records, for every context, where its newest check state lives: in no
bank yet (before pass 0 ends), in bank B (its pass was the last to accumulate),
in S while draining, in S and its save RAM, or in its save RAM alone. The rules
below keep every move safe.

1. A pass with f_src = S starts only when S holds the newest state of that
   context in order (restore done, or drain done).
2. A restore starts only when S holds no state that is needed, and only for a
   context whose newest state is in its save RAM alone.
3. A pass of a context other than the one whose newest state is in bank B sets
   s_take_b when that state is still needed, and starts only when S will be
   free at cycle 9 of its first slot. S is free when it holds nothing, holds a
   state that its save RAM also holds, or is taken into F by this pass.
4. The end of a job cancels the drain or restore that names it and clears S if
   S names it. A context is freed only when no slot in flight carries its tag.

5. Fair Share
=============

5.1 Deficits and Rounds
-----------------------

qld_share keeps a signed 32-bit deficit per queue. A slot on slot_o is charged
in the next cycle to the queue of its context, and the deficit falls by one in
the cycle after that. The backlog of every queue is formed from the queue heads
and the context table and registered. A round is decided from the registered
backlog and the registered deficits: when some queue is backlogged and no
backlogged queue has a positive deficit, the credit weight x QUANTUM of every
backlogged queue is registered, and all deficits take it together in the next
cycle. The decision sees the deficits before that credit lands, so a round is
never decided in the cycle that applies the previous one. A queue that leaves
the backlog forfeits a positive deficit in the cycle after it leaves.

The credit of each queue is kept in a table and recomputed for one queue per
cycle by one shared multiplier. A change of a weight or of QUANTUM reaches the
table within NUM_QUEUES + 2 cycles. A positive deficit never exceeds one
credit, which fits in 24 bits.

5.2 Credit Totals
-----------------

A round can credit every queue in one cycle, so the granted total takes up to
NUM_QUEUES terms a cycle, and several queues can forfeit in one cycle. Both
totals are kept in carry-save form, a sum word and a carry word that are added
only when a snapshot is taken. Each cycle is then a tree of 3:2 compressors with
no carry chain. The totals, the charged counts and the deficits all change in
the same cycle as the event, and every snapshot satisfies the conservation
identity exactly. qld_share also sums the totals behaviourally in simulation and
asserts the identity in every cycle (a_credit_conserved).

5.3 Pick Order
--------------

Picks compare every pair of requesters in the cycle before and register the
result as an order matrix. A pick is then an AND over the candidates of the
cycle.
Table 5 gives the age of each input when a pick is made.

.. table:: Table 5. Inputs of a pick

   ===============================  ====================================================
   Input                            Age at the pick
   ===============================  ====================================================
   Candidates (contexts, heads)     Current cycle for passes, one cycle for admission
   Deficit                          Three cycles for passes, saturated to a 16-bit key
   Admission key, deficit term      Four to NUM_QUEUES + 5 cycles
   Admission key, held contexts     Two cycles
   Token bucket level               Two cycles
   Last winner (round robin)        One cycle
   ===============================  ====================================================

A context ranks by its latency class while the bucket holds at least the slot
count of its code, then by the key of its queue, then in round-robin order after
the last pass start. Queues rank by admission key, then in round-robin order
after the last admission. The stage pick uses the context order.

A latency-class context that ranks first by the bucket keeps the pipeline while
its pass result is pending. No other pass starts in that time, and the context
starts its next pass in cycle 13 after its last slot, as a self-loop. Without
this hold, a pass of another context would start at the boundary and the
latency job would wait a whole pass for each of its iterations. The pipeline
idles for the 14-cycle turnaround of each such pass, and the bucket bounds how
many there are.

While a latency-class context with tokens waits to start pass 0 (loading or
ready), no other context is staged, so no new restore starts in S. The
latency pass needs S free to take B at the next boundary, and a restore begun
late in a bulk pass runs past that boundary. The outgoing bulk context would
then run again and hold the latency job off for a whole pass.

5.4 Admission Keys
------------------

Admission by deficit alone gave whole contexts to whichever queue was owed
most at the moment a context freed. Pass picks keep the deficits of the
backlogged queues close together, so that choice was close to random. A queue
of weight 1 could then hold both bulk contexts of a small build for two whole
jobs, and a queue of weight 3 could hold one context of three and be held to
half of the pipeline by the self-loop turnaround. The admission key therefore
counts the contexts a queue already holds and divides by the weight, as
section 8.1 of the interface specification defines it.

The quotient uses a constant table of round(65,536 / w) for every weight and
the queue counter of the credit table. In the cycle a queue is selected, its
deficit is saturated to 20 bits and registered with its reciprocal, and in the
next cycle one 20 x 18 multiplier forms the deficit per unit of weight for that
queue. The held term is the held count (at most NUM_CTX) times the stored
reciprocal, shifted right by six bits, which is a few adders wide. It is
formed every cycle from the live context table, subtracted and saturated to
the 16-bit key, and registered. The order matrix is registered once more, so an admission reaches
the pick two cycles after the context table changes, and qld_sched pauses
admission for those cycles.

5.5 Token Bucket
----------------

The level is kept in 1/256 slot. Each cycle it gains BUCKET_RATE, is capped at
BUCKET_DEPTH slots, and loses one slot if a latency-class slot issued in the
previous cycle, down to zero. The outcomes with and without the debit are formed
in parallel. BUCKET_LEVEL reads the whole slots of the live level. The level
resets to zero, and in the cycle after BUCKET_DEPTH changes it is set to the new
depth, and the bucket starts full once it is programmed. Without this a 4,096-slot
bucket filling at half a slot per cycle would leave the first latency jobs after
programming with no tokens for 8,192 cycles.

5.6 Counters
------------

The counters and their snapshot registers are in qld_share. A PERF_CTRL write
reaches qld_share one cycle after its APB decode, and the snapshot is taken at
the end of that cycle, before any later APB access is decoded. A write with both
bits set snapshots the values before the clear. Clear leaves PERF_GRANTED,
PERF_FORFEIT, PERF_CHARGED and the deficits alone, because they form the
conservation identity. The occupancy of section 7.3 of the interface
specification is kept per context in qld_sched: it is set by the first slot of
pass 0 on slot_o and cleared by the final decision, and every issued slot falls
in an occupied cycle. A chase counts from its first slot, and a chase that is
given up clears the flag.

6. Chasing
==========

6.1 Load Progress
-----------------

qld_llrmap counts the plane 0 beats of each context that are written in column
order and drives the count on load_cols_o. The count returns to zero when the
context is admitted. A beat out of order does not advance it.

6.2 Issue Check
---------------

qld_seq issues the slots of a chased pass only when the block column of the slot
is below the count of its context, and sends a bubble otherwise. Slots 0 and 1
of each code are held in flops, and later slots pass through a three-entry queue
filled from the code table, so the check reads registers only. A read of the
table is made only while the queue has room for it and for the read still
returning, and the table stays free for APB accesses while a chased pass stalls.
The two slots of a split column share one column, and the second always follows
the first in the next cycle.

When the loader write and the decoder read meet on the channel RAM of one
context, qld_ctxmem gives the read the port and the loader holds its beat for a
cycle. Every column of a chased load takes one write cycle and one read cycle of
that port, so a chase that keeps up with its load issues at most one slot every
two cycles. A chase therefore ends no earlier than a pass started after the
load, and its gain is the pipeline slot it claims at the boundary.

6.3 Giving Up
-------------

A chased pass that has sent CHASE_LIMIT (32) bubbles in a row is given up. In
place of the next bubble, qld_seq issues a closing slot with no valid lane, block
column 0 and pass_last set, drops the table reads still returning and reports
abandon_valid_o with the slot. The units behind see an ordinary pass end, and the
state the partial pass wrote does no harm, as Table 6 shows.

.. table:: Table 6. State written by a pass that is given up

   ======================  =================================================================
   State                   Why no later pass uses it
   ======================  =================================================================
   Bank B                  Rows of pass 0 start at position 0, so the rerun rebuilds every
                           row. qld_sched marks bank B empty when the void result arrives
   Sign RAM                Pass 0 reads no sign word, and the rerun writes every sign word
                           before pass 1 reads it
   Hard-decision RAM       The rerun writes every column before qld_out reads it
   Pass result             qld_sched marks the pass void at abandon_valid_i and discards
                           its result, whatever the syndrome weight
   Channel RAM             Only read. The closing slot reads column 0, which the chase
                           required to be written before the pass started
   ======================  =================================================================

The slots the pass issued, the closing slot included, are charged to its queue.
More than 12 cycles have passed since the last real slot when the closing slot
issues, so no other slot of the pass is still in the pipeline.

6.4 Context State
-----------------

A chased pass starts only for a latency-class hard job of a LOADING context
whose column 0 is written and which has not given up a chase before. The
interface specification allows a bulk job to chase when nothing else can start,
but qld_sched does not use that. A bulk chase runs at half rate, as section 6.2
shows, and a context that becomes ready meanwhile waits for it. In the
scheduling scenarios of the z64c3 build, bulk chasing lowered the issue rate
with one context occupied from above 91% to 86% to 89%, and made the runs about
2% longer. The context stays
LOADING while the chase runs, because the loader writes only to LOADING
contexts. When the load completes during the chase, the
context moves to DECODING and its pass result is an ordinary decision. When the
chase is given up, the context moves to READY at the end of its load and runs
pass 0 again from its first slot, after the void result has arrived. A running
chase counts as live state for the bank moves of section 4.2, so a pass that
starts after it sets s_take_b. If the chase is then given up, the take is
cancelled when it arrives.

7. Output Order
===============

qld_out sends one packet at a time and picks again at the end of every packet.
The pick takes a latency-class packet first, then a packet that was put aside,
then any other, in round-robin order within each group. At the end of each
16-beat data segment of a bulk packet, qld_out puts the packet aside if a
latency-class packet is ready. It keeps the column at which the packet resumes
for each context. A context stays DONE until its status beat has left, and
output back-pressure therefore holds only the contexts whose packets wait.

