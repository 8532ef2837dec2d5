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
   qld_sched         Context table, pass picks, chasing, termination, load ends,
                     queue abort, code slots in use
   qld_admit         Admission picks, record-only admissions, sense requests
   qld_sched_bank    Owner of bank B, bank S states, saved flags, restore starts and
                     transfer cancels
   qld_sched_stall   Stall stop state of every context
   qld_share         Admission keys, pick order, token bucket and performance
                     counters
   qld_share_credit  Rounds, queue deficits, limits, grace and credit totals
   qld_llrmap        Sense beat checks, load timers and load ends, soft-plane
                     merge requests, per-context table copies, load progress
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
in cycles from the cycle in which qld_seq drives it on slot_o (cycle 0). H is
the hold of the slot's code (code_cfg_t.hold, 0 to MAX_HOLD), and every stage
from the output of qld_vnu on is H cycles later than the pipeline constants of
qld_pkg, which are those of H = 0. A cycle with slot_o.valid low is a bubble
and moves down the pipeline like a slot. The slot metadata (slot_meta_t)
travels with the data, and each unit delays it by its own latency. The
metadata carries the code slot, so every unit behind qld_vnu can find H.

.. table:: Table 2. Stage timing

   ========  ==========  ===========================================================
   Cycle     Unit        Event
   ========  ==========  ===========================================================
   -1        qld_seq     f_load_o with f_src_o in the start cycle of a pass.
                         qld_cnu copies bank S or bank B into bank F at the end of
                         this cycle
   0         qld_seq     slot_o valid. qld_ctxmem takes the channel and sign read
                         addresses from slot_o. qld_cnu registers the F rows of
                         the slot
   1         qld_ctxmem  Channel word and sign words valid (chan_rdata, sign_rdata)
   2         qld_cnu     c2v_o and c2v_meta_o valid, in check order
   4         qld_perm    inv_data_o and inv_meta_o valid, in variable order
   5 to 5+H  qld_vnu     Split-column hold
   7 + H     qld_vnu     v2c_o (v2c and hard decision) and v2c_meta_o valid. The
                         hard-decision write of a column is presented with its
                         last slot
   8 + H     qld_vnu     pass_flips_o valid with the last slot of a pass
   9 + H     qld_perm    fwd_data_o and fwd_meta_o valid, in check order. qld_cnu
                         updates bank B at the end of this cycle and presents the
                         sign writes in this cycle
   12 + H    qld_cnu     pass_result_o valid for the last slot of a pass
   ========  ==========  ===========================================================

The sign word of an edge is read in cycle 0 and written in cycle 9 + H of its
slot. The code compiler keeps these two accesses of one lane in different
banks for the distance SIGN_DELAY + H of the code (the interface specification,
section 7.2). Each bank of a lane is its own one-port RAM, selected by bit 0
of the sign address, so qld_ctxmem needs no knowledge of H.

2.2 Pass Boundaries
-------------------

seq_ready_o is high when qld_seq is idle or when slot_o carries the last slot of
a pass. A pass_start_i accepted in that cycle is also the cycle of f_load_o, and
the first slot of the new pass follows in the next cycle, so two passes can run
back to back. A chased pass can stall, so qld_sched does not count slots to find
the end of a pass. qld_seq drives seq_ready_next_o high in the cycle in which it
forms the last slot of a running pass, or when no pass runs, and qld_sched
makes its pick in that cycle and registers pass_start_o for the next.
seq_ready_next_o is formed from the registers of qld_seq, its code-table
flops and load_cols_i alone. It does not see a pass that starts in the same
cycle, so pass_start_i never returns to the pick of qld_sched in one cycle.
qld_sched therefore makes no pick in a cycle in which pass_start_o is high.
Only a pass of one slot ends in its start cycle, and it is followed by one idle
cycle.

The pass result of pass p is valid in cycle 12 + H after its last slot.
qld_sched raises pass_start_o for the same context in cycle 13 + H at the
earliest, so the first slot of the next pass issues in cycle 14 + H and the
self-loop turnaround is 14 + H cycles. The default code has H = 0 and keeps the
turnaround of 14 cycles.

A column of weight w takes ceil(w / 4) slots, which issue in consecutive
cycles. Slots must leave the split-column hold in issue order, or two slots
would meet in one stage. qld_seq therefore keeps min_hold_q, the smallest hold
that a slot may issue with in the current cycle. It takes the hold of every
issued slot and falls by one in every cycle that issues none. A pass whose code
has a smaller hold than the pass before it starts with bubbles until its hold
is allowed, which is H_out - H_in bubbles when it follows at once and fewer
when the pipeline was idle in between. These hold bubbles fit into the ready
handshake like the bubbles of a chase: they belong to the new pass, seq_ready_o
and seq_ready_next_o stay low while they are sent, no queue is charged for
them, and they do not count toward the chase limit. f_load_o is still given in
the start cycle. Bank F changes only on f_load_o, so loading it a few cycles
early is safe. The first slot of the new pass, which carries s_take_b, reaches
its accumulate stage one cycle after the last accumulate of the outgoing pass
when H falls, and H_in - H_out cycles later when H rises.

The timing of each hold was measured by unit-vnu and is given in Table 3. The
v2c and flip cycles come from the qld_vnu testbench, which drives qld_vnu alone
and times its outputs at the ports. The turnaround comes from the second
testbench of unit-vnu, in which qld_seq feeds qld_vnu through a four-cycle
stand-in for the read, c2v and inverse rotation stages. That testbench starts
the next pass of the same context and code five cycles after pass_flips_valid_o,
which stands for the four cycles of qld_cnu to its pass result and the cycle
of qld_sched, and measures from the last slot to the first slot on slot_o. The
qld_cnu and qld_sched parts are therefore taken from Table 2, not measured. No
top-level run with a hold above 0 was made.

.. table:: Table 3. Measured timing by hold (make unit-vnu)

   ====  ===========  ===================  ====================
   H     v2c_o cycle  pass_flips_o cycle   Turnaround (cycles)
   ====  ===========  ===================  ====================
   0     7            8                    14
   1     8            9                    15
   2     9            10                   16
   3     10           11                   17
   4     11           12                   18
   ====  ===========  ===================  ====================

2.3 Slot Metadata
-----------------

Table 4 gives the meaning of the slot_meta_t fields.

.. table:: Table 4. Slot metadata

   ============  ==================================================================
   Field         Meaning
   ============  ==================================================================
   valid         Slot present (low for a bubble)
   tag           Context and generation of the job
   code          Code slot
   pass          Pass index
   pass_first    First slot of the pass
   pass_last     Last slot of the pass
   s_take_b      On the first slot of a pass: bank S takes bank B (section 4.1)
   col_first     First slot of its column
   col_last      Last slot of its column (a one-slot column has both flags)
   col           Block column
   lane          Lane entries of the slot (valid, row, shift, pos, saddr, row_last)
   ============  ==================================================================

3. Arithmetic Paths
===================

3.1 Check Node Unit
-------------------

Check state is kept per check as min1 and min2 (MSG_W - 1 bits each), idx
(POS_W, 8 bits) and the sign product, so CS_W = 2 x (MSG_W - 1) + 9 bits (17 at
the default). idx and the edge position cover rows of up to 160 edges. Bank B
also keeps the running syndrome bit of every check. Banks F and B hold MAX_ROWS
rows of Z check states, and any lane may name any row. MAX_ROWS need not be a
multiple of 4.

In cycle 0 the F row of every lane is selected, and its magnitude is
registered: min2 where pos equals idx and min1 otherwise, less the code's
offset and floored at 0. In cycle 1 the sign product and the sign word give the
c2v sign, and c2v_o is valid in cycle 2. In pass 0 every c2v is 0.

The accumulate stage of a slot is cycle 9 + H, where H is the hold of the
slot's code (code_cfg_i[code].hold). The slot metadata passes through the hold
of qld_vnu, so qld_cnu times every accumulate event from acc_meta_i and keeps
no hold of its own. In that cycle each valid lane updates its row of bank B
from the Z v2c values and hard decisions of fwd_data, following the
check-state rule of the interface specification (pos 0 starts the row), and
the v2c signs are presented as the sign write of the lane at saddr. On an entry
with row_last set, the Z row syndromes (running syndrome XOR incoming hard
decision) are registered in cycle 10 + H, counted in the next two cycles and
summed into the pass syndrome weight. They are never read back from bank B,
because B may already hold the next pass. pass_result_o is valid in cycle
12 + H after the last slot of a pass and carries the weight, the flips of the
pass from qld_vnu and the tag.

The row multiplexers are built for 450 MHz at Z = 256 as follows.

1. On bank F each lane has a one-hot AND-OR of MAX_ROWS inputs, each one row
   of Z x CS_W bits (4,352 at Z = 256). The select is decoded in cycle 0 from
   the row field of slot_i, which is the issue register of qld_seq. The path
   runs from that register through a 5-bit compare, the fan-out of the select,
   the AND-OR, the idx compare and the offset subtraction into the magnitude
   register, about twenty gate levels.
2. On bank B each lane reads its old row through the same kind of AND-OR,
   selected from acc_meta_i, which comes from the forward metadata register of
   qld_perm. The lane forms the new state of its Z checks, and each row then
   takes the new state of the one lane that names it through a 4-input one-hot
   lane select with a write enable. The running syndromes follow the same path.

The F row select is not registered a cycle early. Bank F changes at the end of
cycle -1 of the next pass, which is cycle 0 of the last slot of a pass run back
to back, so reading F in cycle 1 would also need the F copy moved one cycle
later. That change keeps the 14-cycle turnaround and is the fallback should the
cycle-0 path fail timing. Neither path has been timed at Z = 256 since any-row
access was added.

3.2 Variable Node Unit
----------------------

The channel word arrives in cycle 1 and is delayed to meet the c2v in cycle 4.
In cycle 4 the c2v of the valid lanes of a slot are summed into a running
column total. The first slot of a column (col_first) starts the total from the
channel LLR, and every later slot adds its sum to the total of the slot before
it, which is in stage 0 of the hold line because the slots of a column arrive
back to back. The total is exact in MSG_W + 5 bits, enough for the LLR and 20
c2v. Every slot of a column reads the same channel word.

The hold line has MAX_HOLD + 1 stages. Stage 0 is loaded in cycle 5, and a slot
moves one stage a cycle until it reaches stage H of its code, where it is read
in cycle 5 + H. A stage holds the metadata, hold and c2v of its slot, the sign
of the channel LLR and the column total, which is 7,936 data bits at Z = 256
and MSG_W = 5. An open flag marks a slot whose column has not seen its last
slot yet. When the last slot (col_last) enters stage 0, its total is also
written into every open stage, and these hold exactly the earlier slots of the
same column. A column of n slots has its last slot n - 1 cycles behind its
first, so with n at most H + 1 every slot reads the complete posterior
(a_tap_column_complete). With H = 0 the line is one register stage, as it was
before holds were added, and the timing of the default code is unchanged.

Stage H is chosen by a select over the stages, and the bubble rule of section
2.2 lets at most one stage be chosen in a cycle (a_tap_one_slot). The posterior
is the total clamped to MSG_W + 3 bits and is registered with the c2v of the
slot in cycle 6 + H. v2c and hard decisions are formed from it and registered
in cycle 7 + H. The hard decisions of a column are written once, with its last
slot, and the flips of the column are counted there too. pass_flips_o follows
in cycle 8 + H.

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
one chunk per cycle toward its head. It is built in qld_cnu_stage. Table 5
lists every move.

.. table:: Table 5. Bank moves

   ==================  ===========================  ===================================
   Move                Trigger                      Effect
   ==================  ===========================  ===================================
   F takes S           f_load_o, f_src_o = S        Start of a pass of the context in S
   F takes B           f_load_o, f_src_o = B        Start of a self-loop
   S takes B           s_take_b on a first slot     Bank S gets the state of the
                                                    outgoing pass once its last slot
                                                    has accumulated. A drain starts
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
   Drain cancel        s_cancel_drain_i             The drain stops with no save
                                                    write in that cycle
   Restore cancel      s_cancel_restore_i           The restore stops with no save
                                                    read in that cycle
   ==================  ===========================  ===================================

S takes B in the cycle after the last accumulate of every slot issued before
the first slot that carries s_take_b, and never before the cycle after that
slot issues. qld_cnu counts the slots between issue and accumulate to find that
cycle, so the take is timed from the outgoing pass, whatever the hold of the
incoming code. For passes run back to back, S takes B in cycle 10 + H_out after
the last slot of the outgoing pass, where H_out is the hold of its code, and
s_loaded_o pulses in the next cycle with the tag of the slots that last updated
B. For equal holds this is also the accumulate cycle of the first incoming
slot, which still sees B before its own update. Only one take may be pending,
so a pass that sets s_take_b must not issue before s_loaded_o of the previous
take.

F takes B on a self-loop at the earliest in cycle 13 + H after the last slot of
the previous pass, once its pass result is known, and bank B is complete from
cycle 10 + H. qld_cnu therefore places no bound on the turnaround of 14 + H.
When H falls between passes, qld_seq inserts H_out - H_in bubbles, so the first
incoming slot accumulates no earlier than the cycle after the last outgoing
one. qld_cnu asserts that no two slots reach the accumulate stage together.

A restore may start while a drain runs, and then the chain shifts once per cycle
for both. The drain keeps writing head chunks until every chunk of its owner has
been written, and the restore fills the chain from the tail, replacing only
chunks that the drain has written, so after the restore the chain holds the
restored context in order. Drain and restore always name different contexts,
so their save RAMs differ.

A cancel acts on the transfer already under way. A drain cancel leaves a
restore running and a restore cancel leaves a drain running, and after either
S holds no state that may be loaded into F, except a restore that completes
after a drain cancel. A take or a restore request in the cycle of a cancel
still starts, and a cancel never stops a pending take.

4.2 Ownership Rules
-------------------

qld_sched records, for every context, where its newest check state lives: in no
bank yet (before pass 0 ends), in bank B (its pass was the last to accumulate),
in S while draining, in S and its save RAM, or in its save RAM alone. The rules
below keep every move safe.

1. A pass with f_src = S starts only when S holds the newest state of that
   context in order (restore done, or drain done) and no take is pending.
2. A restore starts only when S holds no state that is needed, and only for a
   context whose newest state is in its save RAM alone.
3. A pass of a context other than the one whose newest state is in bank B sets
   s_take_b when that state is still needed, and starts only when S will be
   free at the take. S is free when it holds nothing, holds a state that its
   save RAM also holds, or is taken into F by this pass.
4. The end of a job, at a decision, at a failed or aborted load or at once by
   queue abort, cancels the transfer that names it. s_cancel_drain_o stops a
   drain of its state and s_cancel_restore_o a restore of it, and the other
   transfer runs on. S is cleared if it holds the job's state, and bank B is
   marked empty if its newest pass was the job's. A context is freed only when
   its status beat has left, its last pass has returned its result, and no
   pending take, transfer, held copy or cancel names its job. It shows FREE on
   ctx_info_o in the cycle after the first cycle in which all of these hold,
   and a cancel of any job also holds every free in the cycle before its
   s_cancel_drain_o or s_cancel_restore_o pulse and in the pulse cycle.

The bank state lives in qld_sched_bank. It keeps one more flag beside the
states above. A restore may start while a drain runs, and the restored chunks
then enter the chain behind the drained ones. If that restore is cancelled,
the drain still completes and fills the save RAM, but the chain no longer
holds a clean copy, so S is not marked as holding the drained state. A restore
starts only in a cycle with no pass start, pass result, take, abort or load
end, because each of these can end a job and cancel a transfer.

A restore is also cancelled while a latency-class pass 0 with priority waits
to start (restore_stop_i). That pass must take B at the next boundary, and a
restore running there would hold it off for a whole bulk pass. For the same
cycle, qld_sched counts S as free for a take when the only transfer in it is
the restore being cancelled. The staged context keeps its state in its save
RAM and is restored again later.

5. Fair Share
=============

5.1 Deficits and Rounds
-----------------------

qld_share_credit, inside qld_share, keeps a signed 32-bit deficit per queue.
A slot on slot_o is charged in the next cycle to the queue of its context, and
the deficit falls by one in the cycle after that. The backlog of every queue
(a head waiting, or a job loading, ready or decoding) is formed from the queue
heads and the context table and registered, and qld_admit reads the registered
vector as backlog_o.

Rounds follow the slots issued. A 29-bit count rises with every issued slot.
The backlogged weight W is summed from the registered backlog as a balanced
tree of 16 terms and registered, and QUANTUM x W is registered after it, so
neither the 12-bit sum nor the 16 x 12 multiplier shares a cycle with anything
else. A round is decided one
cycle ahead when W was above 0 and the count has reached QUANTUM x W. In the
next cycle the credit of every backlogged queue lands in its deficit and the
product leaves the count, so the rest carries over. The decision is blocked in
that cycle, so two rounds are at least two cycles apart, and the count is never
lowered below zero (a_span_covered). The count stops at its top, which only a
QUANTUM of 0 can reach. weight x QUANTUM is kept in a table and recomputed for
one queue per cycle by one shared multiplier, so a change of a weight or of
QUANTUM reaches the rounds within NUM_QUEUES + 2 cycles.

The next deficit is chosen from outcomes formed in parallel from the deficit,
the registered gain and the charge: the plain sum, the sum with the charge
forgiven, the credit limit with the excess forfeited, and 0 at the end of a
grace. Each limit test is the sign of one four-operand sum of 32 bits, and
the amounts forfeited and forgiven are registered before they reach the
totals. A deficit never
leaves plus or minus 2^16 - 1 and a gain is below 2^24, so no sum wraps
(a_deficit_range). at_limit_o is registered from the deficit, one cycle
behind it. A deficit settled at the end of a grace takes the charge of that
cycle with it, because the slots of a chased pass still issue after its load
has failed and its job has ended.

Grace is counted with one free-running 6-bit prescaler and a 15-bit count of
idle steps per queue, cleared while the queue is backlogged. SHARE_GRACE is
turned into a number of steps, ceil(SHARE_GRACE / 64), and registered. A queue
is due once its count passes that number, or at once when SHARE_GRACE is 0,
and the due flag is registered, so the queue is settled one cycle later. A
settled flag per queue, set at reset and at every settle and cleared while the
queue is backlogged, marks the queues that are out of their grace. An idle
queue that is neither settled nor due counts in W and gains in rounds like a
backlogged one, and because the due flag is registered, a queue credited in a
round is never settled in the cycle in which its credit lands
(a_expire_apart).

5.2 Credit Totals
-----------------

A round can credit every queue in one cycle, so the granted total takes up to
NUM_QUEUES terms a cycle, and several queues can forfeit or be forgiven in one
cycle. The three totals are kept in carry-save form, a sum word and a carry
word, so each cycle is a tree of 3:2 compressors with no carry chain. The
forfeited and forgiven amounts are ready late in the cycle, so they are
registered before the tree, and those two totals are read as the sum of the
tree's outputs rather than of its registers. Every total therefore covers the
same cycles as the deficits and the charged counts, and every snapshot
satisfies the conservation identity exactly. qld_share_credit also sums the
totals behaviourally in simulation (a_granted_total, a_forfeited_total,
a_forgiven_total), and qld_share asserts the identity in every cycle
(a_credit_conserved).

5.3 Pick Order
--------------

Picks compare every pair of requesters in the cycle before and register the
result as an order matrix. A pick is then an AND over the candidates of the
cycle.
Table 6 gives the age of each input when a pick is made.

.. table:: Table 6. Inputs of a pick

   ===============================  ====================================================
   Input                            Age at the pick
   ===============================  ====================================================
   Candidates (contexts, heads)     Current cycle for passes, one cycle for admission
   Deficit                          Three cycles for passes, saturated to a 16-bit key
   Admission key, deficit term      Four to NUM_QUEUES + 5 cycles
   Admission key, held contexts     Two cycles
   Token bucket level               Two cycles
   Owed comparison (held passes)    Four cycles, from the same 16-bit keys
   Last winner (round robin)        One cycle
   ===============================  ====================================================

A context ranks by its latency class while the bucket holds at least the slot
count of its code or its job keeps priority, then by the key of its queue, then
in round-robin order after the last pass start. Queues rank first by whether
they hold no context, then by admission key, then in round-robin order after
the last admission, and qld_admit uses this order for the entitled, displaced
and key tiers. The stage pick uses the context order.

A latency-class context with priority keeps the pipeline while its pass result
is pending. No other pass starts in that time, and the context starts its next
pass in cycle 13 + H after its last slot, as a self-loop. Without this hold, a
pass of another context would start at the boundary and the latency job would
wait a whole pass for each of its iterations. qld_sched sets keep_q for a
latency context whose pass 0 starts with priority and clears it when the job
ends, and qld_share ranks a kept context as if the bucket held a pass, so the
job holds the pipeline at every boundary to its end. qld_sched forms keep_q
from ctx_urgent_o, one cycle younger than the bucket level that ordered the
pick. Where the level reaches S between the two, a pass 0 picked without
priority keeps it, and the bucket can end a few slots in debt. A chase that
qld_seq gives up in the current cycle (give_up_i) holds nothing, so the next
pass starts right after its closing slot.

A bulk context holds the pipeline the same way, as a held pass, when its queue
is owed more than one pass of its code beyond the queue of every other
candidate. qld_share registers that comparison for every pair of contexts as
ctx_owed_o, from the 16-bit keys of the pick order, one cycle after the order
matrix. qld_sched holds only against candidates without priority, and only
while the pass in flight is below iter_cap and no abort of the queue waits.
The hold is evaluated in every cycle, so a candidate that appears during the
turnaround either waits or starts at once. A held pass is counted in PERF_HELD
when the pipeline was free in at least one cycle while another candidate was
kept waiting (blocked_q).

While a latency-class context with priority waits to start pass 0 (loading or
ready), no other context is staged, so no new restore starts in S, and a
restore already running is cancelled (section 4.2). A latency job whose chase
was given up and whose load is still paused does not stop staging, because its
pass 0 cannot start before the load completes, and the bulk contexts can then
keep alternating through S.

5.4 Admission Keys
------------------

Within each admission tier a queue that holds no context ranks ahead of every
queue that holds one, and within each group the key counts the job to be
admitted and the contexts already held at 1,024 slots each and divides by the
weight, as section 8.1 of the interface specification defines it. The job
term makes a heavy queue whose job has ended outrank a light waiting queue
owed the same.

The quotient uses a constant table of round(65,536 / w) for every weight and
the queue counter of the credit table. In the cycle a queue is selected, its
deficit is saturated to 20 bits and registered with its reciprocal, and in the
next cycle one 20 x 18 multiplier forms the deficit per unit of weight for that
queue. The held term is the held count (at most NUM_CTX) times the stored
reciprocal, shifted right by six bits, which is a few adders wide. The held
count plus one (at most NUM_CTX + 1) is used, for the job to be admitted. The
term is formed every cycle from the live context table, subtracted and
saturated to the 16-bit key, and registered together with a flag for a queue
that holds no context. The flag is the top bit of the queue's priority in the
order matrix. The order matrix is registered once more, so an admission
reaches the pick two cycles after the context table changes, and qld_admit
pauses admission for those cycles.

5.5 Admission Unit
------------------

qld_admit holds the admission pipeline of Table 7. It reads the queue heads,
the queue and code-slot configuration, the context table and the order matrix
of qld_share, and it returns one admission record (admit_t) to the context
table of qld_sched.

.. table:: Table 7. Admission pipeline

   =====  ==================================================================
   Cycle  Action
   =====  ==================================================================
   0      Heads that may be admitted, the class to serve, the bulk tier and
          the lowest free context open to each class are registered
   1      The winner of the order matrix is picked (admit_go) and the queue,
          context and class are registered
   2      The head is popped and the context table takes the admission. The
          pass-over counts and the round-robin pointer of the class change.
          The sense request is registered for the next cycle
   3, 4   No pick, until the admission shows in the keys, the free flags and
          the round-robin order
   =====  ==================================================================

The bulk heads of cycle 0 are masked to the first non-empty tier. Entitlement
takes three registered stages: the summed weight Wb of the backlogged bulk
queues with a 16 x 16 matrix of weight comparisons, then eligibility (B x
weight >= Wb, formed as 4 x B x weight >= F4 x Wb with F4 = 4), then the
count of eligible queues ranked ahead of each queue against B - 1. B is
registered in the first stage with Wb. It is NUM_CTX - 1 (bulk_short) while
reserve_i is set, a latency-class queue has backlog_i set or a context that is
not FREE holds a latency-class job, and NUM_CTX otherwise. One
register per queue holds the displaced flag. It is set at a bulk admission
that loads a job for every other bulk queue with a head waiting, no context
and a positive deficit (owed_i from qld_share), and cleared by the queue's own
admission or by the end of its backlog. A waiting queue with at_limit_i set
joins the displaced tier without the flag.

The tier is registered with the masked heads and chooses the order matrix of
cycle 1. The latency class and the overdue and record-only tiers use a
round-robin matrix, and the entitled, displaced and key tiers use
queue_ahead_i of qld_share. Two pointers hold the queue of the last
latency-class admission and of the last bulk admission, record-only
admissions included, and both reset to NUM_QUEUES - 1. Each round-robin
matrix (NUM_QUEUES x NUM_QUEUES) is registered from its pointer, with one
comparison of the queue indices against the pointer per entry, so the pick
stays an AND over the candidates of one registered matrix, chosen by a
registered select.

The pass-over count of each queue is a 7-bit register that stops at OVERDUE
(64). It is cleared in every cycle in which the queue has no bulk head that
can be admitted and in the cycle of its own admission, and otherwise rises in
the cycle of every bulk admission. A queue at OVERDUE forms the first tier. A
count that reaches OVERDUE in an admission cycle is read by the tiers in the
next cycle, which is still before the next pick, so the pipeline adds nothing
to the bounds of section 8.1 of the interface specification. The latency room
is formed in cycle 0 from the reserve bit, the free contexts, the bulk heads
that can be admitted, and whether a context that is not FREE holds a
latency-class job or a latency-class admission is in flight.

A pick also waits while the sense request of the previous admission is held
by sreq_ready_i. A head with a reason, or one whose queue is aborted in the
cycle of its pick or of its admission, is admitted as a record only: its
context goes straight to DONE with no load and keeps its generation. Bulk
heads with a reason form the record-only tier, ahead of every tier but the
overdue one, so records of a disabled or aborted queue never wait behind the
heads of heavier queues.

The free contexts open to bulk jobs leave out the highest context while
SCHED_CTRL bit 0 is set. Those registers are one cycle old at the pick, so a
bulk pick of the highest context is also stopped by the live bit, and a write
that sets the reserve takes effect for the pick in the next cycle. The status
bit of SCHED_STATUS is formed in qld_admit from the reserve bit, the state and
class of the highest context and an admission to it in flight, and it reaches
the register file of qld_intake without a register. a_admit_class checks that
a bulk admission to the highest context was picked with the reserve clear, and
a_reserve_kept that the status stays set until the reserve is cleared.
a_pass_restart, a_pass_step and a_pass_hold check the pass-over counts,
a_last_moves that a pointer moves only in an admission cycle, and
a_latency_alone that a latency-class admission picked with the reserve clear
while a bulk head waited finds no other context holding a latency-class job.
Cover points record an overdue admission (c_overdue_admit), a record-only
tier admission (c_record_tier) and such a latency-class admission
(c_latency_shared).

5.6 Token Bucket
----------------

The level is a signed 26-bit value in 1/256 slot. Each cycle it gains
BUCKET_RATE, is capped at BUCKET_DEPTH slots, and loses one slot if a
latency-class slot issued in the previous cycle. The debit stops at zero, or at
-(iter_cap + 1) x slots when the slot belongs to a context with keep_q set.
That product is formed in the cycle of the slot and registered with the event.
The outcomes with and without the debit are formed in parallel. BUCKET_RATE
and BUCKET_DEPTH are registered in qld_share, and the refill, cap and debit
use those copies, so the refill path starts at flops. qld_intake sets
bucket_fill of sched_cfg_t for one cycle with every accepted BUCKET_DEPTH write,
in the cycle in which the new depth and pready_o appear. The fill is selected
by that strobe alone, so a write of an unchanged depth also refills a drained
bucket, and the select starts at a flop as well. The level is set to the written
depth at the end of the strobe cycle, and the fill takes the place of any debit
in that cycle. BUCKET_LEVEL reads the whole slots of the live level,
sign-extended. The level resets to zero, the reset depth, and the first
BUCKET_DEPTH write fills it, so the bucket starts full once it is programmed.
Without the fill a 4,096-slot bucket filling at half a slot per cycle would
leave the first latency jobs after programming with no tokens for 8,192 cycles.
The assertion a_depth_with_fill checks that the depth changes only with the
strobe, which keeps a_bucket_cap free of exceptions, and a_bucket_filled checks
the level in the cycle after each strobe.

5.7 Counters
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
given up clears the flag. PERF_HELD takes the held_pass pulse of qld_sched one
cycle late, like the other events.

6. Chasing
==========

6.1 Load Progress
-----------------

qld_llrmap drives on load_cols_o, for every context, the number of block
columns whose final LLRs are written. The final plane is plane 0 of a hard
load and the last plane of a soft load. A clean load writes its columns in
order, so the count is also the first column not yet written. It returns to
zero at admission. A plain write counts from the cycle after it is made, and a
mapping merge one cycle later, once its write-back is done (section 9.3). When
a load fails a check or times out, the count is set to cols of its code at
once, so a pass that chases it runs out, and the scheduler discards its
result when the job ends.

6.2 Issue Check
---------------

qld_seq issues the slots of a chased pass only when the block column of the slot
is below the count of its context, and sends a bubble otherwise. Slots 0 and 1
of each code are held in flops, and later slots pass through a three-entry queue
filled from the code table, so the check reads registers only. A read of the
table is made only while the queue has room for it and for the read still
returning, and the table stays free for APB accesses while a chased pass stalls.
The queue refills at one slot a cycle after a stall. The slots of a split
column share one column and the count never falls during a chase, so the later
slots follow the first in consecutive cycles (a_column_back_to_back).

When the loader write and the decoder read meet on one channel RAM bank of a
context, qld_ctxmem gives the read the bank and the loader holds its beat for a
cycle. The banks hold even and odd columns (section 9.3), so a chase that keeps
up with its load reads one bank while the loader writes the other. A chase
still ends no earlier than a pass started after the load, because it cannot
overtake the sense stream, and its gain is the pipeline slot it claims at the
boundary.

6.3 Giving Up
-------------

A chased pass that has sent CHASE_LIMIT (32) bubbles in total is given up. The
count starts at zero with each pass and is not cleared by an issued slot, so a
load that is slow or interleaved with other loads costs the pipeline at most 32
idle cycles. Hold bubbles at the start of the pass (section 2.2) are not
counted. In place of the next bubble, qld_seq issues a closing slot with no
valid lane, block column 0, col_first, col_last and pass_last set, drops the
table reads still returning and reports abandon_valid_o with the slot. The units behind see an ordinary pass end, and the
state the partial pass wrote does no harm, as Table 8 shows. qld_seq also
drives give_up_o in the cycle of the closing slot's issue check, from
registers alone, so qld_sched can start the next pass in the following cycle.
In that cycle the chase no longer counts as live state, so the next pass sets
no s_take_b for it, and a clean copy held in S stays usable.

.. table:: Table 8. State written by a pass that is given up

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
The closing slot can follow a real slot of the pass directly. It moves behind
them through the same stages, so every unit sees the pass end after the last
of them, and a bubble is never sent inside a column, so the closing slot never
cuts a split column short.

Because a chase that keeps pace with its load sends about one bubble a column
(section 6.2), a chase of the default code that starts with only a few columns
written reaches the limit after about 32 further columns and is given up. The
latency job then runs pass 0 again at a later pass boundary.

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
the stall state of Table 9 for every context.

.. table:: Table 9. Stall state per context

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

Every way a job ends sets its context to DONE with the record of Table 10. The
record fields iterations, flips and syn_weight are those of the final pass for
a decision and 0 for ABORTED.

.. table:: Table 10. Job ends in qld_sched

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

A head whose reason is not REASON_NONE is admitted like any other head of its
class, and ignores the queue and code-slot enables. A bulk head with a reason
goes in the record-only tier, and a latency-class one in the latency order.
The context goes straight to DONE with the head's reason, and qld_out sends
its status beat in sequence order. The admission pick sees heads one or two
cycles late, and qld_intake may mark a head ABORT in that time, so the head
reason is taken at the pick and an abort of the same queue is checked both at
the pick and at the admission. Any of them makes the admission record-only,
and an abort wins over DESC. admit_valid_o is low for a record-only
admission, so the loader expects no load.

Routing these records through a context cannot deadlock or starve. A record
waits only for a free context of its class, and every busy context ends
without help from the waiting head: a decoding job ends at its cap at the
latest, a loading job at its load end or timeout, and a DONE job waits only
for records of its own queue with lower sequence numbers, which already hold
contexts or have left. A bulk record goes at the next bulk admission unless
an overdue queue or another record comes first in round-robin order. A
latency-class record waits for a context as a latency job does, the reserved
one while the reserve is set and bulk work waits, and with the reserve clear
the first free context once no context holds a latency-class job, its own
earlier records included.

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
rule written independently in the testbench. Table 11 lists the cases of this
section that it reaches in each run.

.. table:: Table 11. Termination and abort cases in unit-sched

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

9. Sense Input
==============

9.1 Beat Path
-------------

qld_llrmap takes one sense beat per cycle through the stages of Table 12. The
input buffer holds two beats, so s_axis_tready_o comes from flops alone and a
channel RAM wait never reaches the stream port in the same cycle.

.. table:: Table 12. Beat path

   ============  ==============================================================
   Stage         Work
   ============  ==============================================================
   Buffer        Two entries. Each transfer that names an open load with its
                 current generation clears that load's timer
   Check         Context lookup by tag.ctx, the checks of the interface
                 specification (section 4.4), position and segment update,
                 plane 0 mapping. A stray or stale beat leaves here
   Write         Channel request to qld_ctxmem, held until chan_wr_ready_i.
                 A beat that is not written passes in one cycle
   Write-back    Merges only, in qld_ctxmem one cycle after the request is
                 taken
   ============  ==============================================================

A beat that reaches the check stage is decided from the load state of its
context alone. The state of one context changes only with its own beats and
timer, so beats of other loads that meet an error are never held or moved.

9.2 Channel Word
----------------

While a soft load runs, every 4-bit channel entry holds merge state in place
of an LLR. The merge state is the table index of the bit so far, the hard bit
h above the count of soft planes that are 1 (bit 3 is 0). Table 13 gives the
content of an entry after each plane, where sk is the bit of soft plane k.

.. table:: Table 13. Channel entry during a load

   ==========  =========  ==============  ===================  ========================
   Sense mode  Plane 0    Plane 1         Plane 2              Plane 3
   ==========  =========  ==============  ===================  ========================
   HARD        table[4h]
   SOFT1       4h         table[4h + s1]
   SOFT2       4h         4h + s1         table[4h + s1 + s2]
   SOFT3       4h         4h + s1         4h + s1 + s2         table[4h + s1 + s2 + s3]
   ==========  =========  ==============  ===================  ========================

The table is the copy taken into the context at admission. It travels with
every mapping merge request, so qld_ctxmem needs no table of its own.

9.3 Channel RAM Banks
---------------------

The channel RAM of each context is split by column into an even bank and an
odd bank of MAX_COLS / 2 words each. qld_llrmap sends one of the requests of
Table 14 per beat.

.. table:: Table 14. Channel requests

   ===========  ===============  =============  ===========================================
   Request      chan_wr_merge_i  chan_wr_map_i  Access
   ===========  ===============  =============  ===========================================
   Write        0                0              Writes chan_wr_data_i when taken
   Merge        1                0              Reads the word when taken, writes back
                                                index + soft bit in the next cycle
   Map          1                1              As merge, writes back
                                                table[index + soft bit]
   ===========  ===============  =============  ===========================================

A write-back cannot wait, because the read data of the bank is defined only
in the cycle after the read. It therefore owns its bank, the decoder read
comes next, and a loader request whose bank is busy waits with
chan_wr_ready_o low. The beats of one plane alternate banks, so a soft load
merges at one beat per cycle. A clean load waits only where the first beat of
a plane directly follows the last beat of the previous plane and cols is odd,
or where the decoder read of a chased hard load uses the same bank. Soft loads
never chase, so a write-back never meets a decoder read (a_chan_bank_clash).

At Z = 256 each bank is 80 words of 1,024 bits. The RAM wrapper maps it to
sixteen 128 x 64 macros, 32 a context. That holds the same 262,144 macro bits
as one 160-word RAM on four 256 x 256 macros, in about 30% more macro area
with halos.

9.4 Load State
--------------

qld_llrmap keeps the registers of Table 15 for every context.

.. table:: Table 15. Load state per context

   ==============  =========  ======================================================
   Register        Bits       Meaning
   ==============  =========  ======================================================
   loading_q       1          Load open
   setup_q         1          First cycle after admission, while generation, plane
                              count and cols are taken from the context table
   gen_q           GEN_W      Generation of the open load
   last_plane_q    2          planes_m1 of the load
   last_beat_q     8          cols - 1 of the code
   plane_q         2          Plane expected next
   beat_q          8          Beat expected next
   seg_q           4          Beats of the current segment before this one
   bad_q           1          Load malformed
   idle_q          TIMEOUT_W  Load timer, held once it reaches LOAD_TIMEOUT
   cols_q          8          Load progress (section 6.1)
   end_pend_q      1          Load end waiting to be reported
   end_reason_q    3          Its reason
   ==============  =========  ======================================================

The position advances on every beat of the load, so a malformed load still
ends after (planes_m1 + 1) x cols beats. A beat of a load that times out
while the beat waits in the write stage is not written.

9.5 Load End
------------

Table 16 lists the loader's ports for load ends and dropped beats.

.. table:: Table 16. Load end ports of qld_llrmap

   ==================  =====  =========  =========================================================
   Port                Dir    Type       Function
   ==================  =====  =========  =========================================================
   load_timeout_i      in     20 bits    LOAD_TIMEOUT, from sched_cfg_t.load_timeout
   load_end_valid_o    out    1          One pulse per admitted load
   load_end_tag_o      out    tag_t      Tag of the load that ended
   load_end_reason_o   out    reason_e   REASON_NONE, REASON_INPUT or REASON_TIMEOUT
   stray_o             out    1          One pulse per stray or stale beat dropped
   ==================  =====  =========  =========================================================

The end of a load is recorded when its last beat leaves the write stage, or
one cycle later when that beat is a mapping merge, so the write-back is done
first. A malformed load is recorded the same way without a write, and a
timed-out load in the cycle its timer expires. load_end_valid_o is registered
and follows by one cycle. Ends of several contexts can fall in one cycle, so the lowest
context is reported first and the others wait in end_pend_q, one report a
cycle. A context is admitted again only after its end has been reported.
