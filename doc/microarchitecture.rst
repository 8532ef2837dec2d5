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

   ================  ==============================================================
   Unit              Contents
   ================  ==============================================================
   qld_intake        APB4 registers, descriptor queues, LLR tables, code-slot
                     configuration, code-table access
   qld_sched         Context table, admission, sense requests, pass picks, chasing,
                     termination, load ends, queue abort, code slots in use
   qld_sched_bank    Owner of bank B, bank S states, saved flags, restore starts and
                     transfer cancels
   qld_sched_stall   Stall stop state of every context
   qld_share         Queue deficits, rounds, pick order, token bucket, credit
                     totals and performance counters
   qld_llrmap        Sense beats to channel LLR words, per-context table copies,
                     load progress
   qld_seq           Code-table RAMs, slot fetch and issue, chase check, bank F
                     load strobe
   qld_cnu           Banks F, B and S, c2v generation, accumulation, sign writes,
                     row syndromes, pass totals, drain and restore
   qld_perm          Four lanes of inverse and forward rotators
   qld_vnu           Posterior, v2c, hard decisions, split-column hold, flips
   qld_ctxmem        Channel, sign, save and hard-decision RAMs of one context
   qld_out           Output order, segments, latency preemption and status records
   qld_ram_sp        One-port RAM wrapper
   ================  ==============================================================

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
4. The end of a job, at a decision, at a failed or aborted load or at once by
   queue abort, cancels the transfer that names it. s_cancel_drain_o stops a
   drain of its state and s_cancel_restore_o a restore of it, and the other
   transfer runs on. S is cleared if it holds the job's state, and bank B is
   marked empty if its newest pass was the job's. A context is freed only when
   its status beat has left, its last pass has returned its result, and no
   pending take, transfer, held copy or cancel names its job.

The bank state lives in qld_sched_bank. It keeps one more flag beside the
states above. A restore may start while a drain runs, and the restored chunks
then enter the chain behind the drained ones. If that restore is cancelled,
the drain still completes and fills the save RAM, but the chain no longer
holds a clean copy, so S is not marked as holding the drained state. A restore
starts only in a cycle with no pass start, pass result, take, abort or load
end, because each of these can end a job and cancel a transfer.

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
   Deficit                          Three cycles for passes, two for admission,
                                    saturated to a 16-bit key
   Token bucket level               Two cycles
   Last winner (round robin)        One cycle
   ===============================  ====================================================

A context ranks by its latency class while the bucket holds at least the slot
count of its code, then by the key of its queue, then in round-robin order after
the last pass start. Queues rank by key, then in round-robin order after the
last admission. The stage pick uses the context order.

A latency-class context that ranks first by the bucket keeps the pipeline while
its pass result is pending. No other pass starts in that time, and the context
starts its next pass in cycle 13 after its last slot, as a self-loop. Without
this hold, a pass of another context would start at the boundary and the
latency job would wait a whole pass for each of its iterations. The pipeline
idles for the 14-cycle turnaround of each such pass, and the bucket bounds how
many there are.

5.4 Token Bucket
----------------

The level is kept in 1/256 slot. Each cycle it gains BUCKET_RATE, is capped at
BUCKET_DEPTH slots, and loses one slot if a latency-class slot issued in the
previous cycle, down to zero. The outcomes with and without the debit are formed
in parallel. BUCKET_LEVEL reads the whole slots of the live level. The level
resets to zero, and in the cycle after BUCKET_DEPTH changes it is set to the new
depth, and the bucket starts full once it is programmed. Without this a 4,096-slot
bucket filling at half a slot per cycle would leave the first latency jobs after
programming with no tokens for 8,192 cycles.

5.5 Counters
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
whose column 0 is written, which has not given up a chase before and whose
queue has not been aborted. The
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

When the load of a running chase fails or its queue is aborted, the context
goes DONE at the load end and the chase is marked void, like one that is
given up. The loader marks every column written, so the pass runs to its last
slot, and the context is freed only after its void result has arrived.

7. Output Order
===============

qld_out sends one packet at a time and picks again at the end of every packet.
The pick takes a latency-class packet first, then a packet that was put aside,
then any other, in round-robin order within each group. At the end of each
16-beat data segment of a bulk packet, qld_out puts the packet aside if a
latency-class packet is ready. It keeps the column at which the packet resumes
for each context. A context stays DONE until its status beat has left, and
output back-pressure therefore holds only the contexts whose packets wait.


qld_out keeps a started flag per context, set in the cycle after it picks the
context's packet and cleared when the context leaves DONE. The record of a
DONE context is read in the cycle after the pick, so qld_sched may still
rewrite it while the flag is low and never after.

8. Termination and Abort
========================

8.1 Decisions
-------------

A pass result ends its job when the syndrome weight is 0, when the pass index
equals iter_cap, when the stall rule holds, or when the job's queue has been
aborted. The first three give CORRECTED, UNCORRECTABLE and STALLED in that
order, and an abort overrides all three with ABORTED. qld_sched_stall keeps
the stall state of Table 7 for every context.

.. table:: Table 7. Stall state per context

   ==============  ========  =========================================================
   Register        Width     Meaning
   ==============  ========  =========================================================
   min_weight_q    COUNT_W   Lowest syndrome weight so far, set by pass 0
   no_gain_q       STALL_W   Passes since the minimum last fell, saturating
   stall_due_q     1         One more pass without a new minimum reaches STALL_PASSES
   ==============  ========  =========================================================

stall_due_q is formed a cycle ahead from the next value of no_gain_q, so the
decision cycle adds only one 16-bit compare of the weight against the minimum
to the self-loop pick. A change of STALL_PASSES applies to decisions from the
cycle after it reaches qld_sched. Firmware should change it only while
no job decodes, because a decision close to the write may use either value.

8.2 Job Ends
------------

Every way a job ends sets its context to DONE with the record of Table 8. The
record fields iterations, flips and syn_weight are those of the final pass for
a decision and 0 for ABORTED.

.. table:: Table 8. Job ends in qld_sched

   ===================================  =====================  ====================================
   Event                                Record                 Context action
   ===================================  =====================  ====================================
   Final decision                       Result of the pass     Cancel transfers of the job, drop B
   Load end, INPUT or TIMEOUT           ABORTED, load reason   A running chase is marked void
   Load end of an aborted job           ABORTED 4              A running chase is marked void
   Abort, no pass in the pipeline       ABORTED 4              Cancel transfers of the job, drop B
   Abort, pass in flight or starting    None yet               abort_q set, ends at the decision
   Abort of a loading context           None yet               abort_q set, ends at the load end
   Abort, DONE and packet not started   Rewritten ABORTED 4    None
   Record-only admission                ABORTED, head reason   No sense request, no admit_valid_o
   ===================================  =====================  ====================================

A context is freed after its release from qld_out, once no pass of it is in
flight and bank S no longer names it. A void chase therefore holds its context
until the void result arrives, which also keeps the ownership checks of
qld_ctxmem valid for the closing slots.

8.3 Record-Only Admissions
--------------------------

A head whose reason is not REASON_NONE is admitted like any other head, by
class and deficit, and ignores the queue and code-slot enables. The context
goes straight to DONE with the head's reason, and qld_out sends its status
beat in sequence order. The admission pick sees heads one or two cycles late,
and qld_intake may mark a head ABORT in that time, so the head reason is taken
at the pick and an abort of the same queue is checked both at the pick and at
the admission. Any of them makes the admission record-only, and an abort wins
over DESC. admit_valid_o is low for a record-only admission, so the loader
expects no load.

Routing these records through a context cannot deadlock. A record waits only
for a free context of its class, and every busy context ends without help from
the waiting head: a decoding job ends at its cap at the latest, a loading job
at its load end or timeout, and a DONE job waits only for records of its own
queue with lower sequence numbers, which already hold contexts or have left.
A latency-class record waits for the reserved context while bulk work waits,
as a latency job does.

8.4 Queue Abort
---------------

abort_valid_i and abort_queue_i are compared with the queue of every context
that is not FREE, and with the queue being admitted. Contexts of other queues
see no change. A context that is READY or DECODING with no pass in flight and
none starting in the abort cycle ends at once. One with a pass in flight, or
one that starts a pass in the abort cycle, sets abort_q and ends at that pass's
decision. A LOADING context sets abort_q and ends at its load end. abort_q also
stops a chase from starting. A DONE context whose started flag from qld_out is
low has its record rewritten, and one whose packet has started is left alone.

code_busy_o is registered from the next context table: bit k is high while a
context that is not FREE holds a job of code slot k. A record-only job holds
its context too, so its bit stays high until its record has left.

8.5 Tests
---------

unit-sched drives qld_sched with its own models of the sequencer, the loader,
bank S control and qld_out, and checks every record against a termination
rule written independently in the testbench. Table 9 lists the cases of this
section that it reaches in each run.

.. table:: Table 9. Termination and abort cases in unit-sched

   ================================================  ==============================================
   Case                                              Check
   ================================================  ==============================================
   Stall stop at STALL_PASSES 0, 1, 2 and 3          Result, iterations, flips and weight
   SOFT1 to SOFT3 jobs                               planes_m1 of the sense request, no chase
   Bad descriptor heads                              No admit_valid_o, no sense request, record
   Failed loads, with and without a chase            Job ends the cycle after the load end, record
   Abort of a queued head or a head being popped     Record-only admission, record
   Abort of a loading or ready context               Ends at its load end or at once, record
   Abort of a staged, draining or restoring context  Ends at once, no needed state lost, record
   Abort of a context with a pass in flight          Ends at the decision, no later pass, record
   Abort of a DONE context, started or not           Record rewritten only when not started
   Code slots in use                                 code_busy_o against the testbench's contexts
   ================================================  ==============================================

Every one of these cases must be reached by some build of the run, or the test
fails.
