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
                ownership, termination
   qld_llrmap   Sense beats to channel LLR words, per-context table copies
   qld_seq      Code-table RAMs, slot fetch and issue, bank F load strobe
   qld_cnu      Banks F, B and S, c2v generation, accumulation, sign writes,
                row syndromes, pass totals, drain and restore
   qld_perm     Four lanes of inverse and forward rotators
   qld_vnu      Posterior, v2c, hard decisions, split-column hold, flips
   qld_ctxmem   Channel, sign, save and hard-decision RAMs of one context
   qld_out      Output order, segments and status records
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
back to back. The pass result of pass p is valid in cycle 12 after its last
slot. qld_sched raises pass_start_o for the same context in cycle 13 at the
earliest, so the first slot of the next pass issues in cycle 14 and the
self-loop turnaround is 14 cycles.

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

   ==================  ===========================  =================================
   Move                Trigger                      Effect
   ==================  ===========================  =================================
   F takes S           f_load_o, f_src_o = S         Start of a pass of the context in S
   F takes B           f_load_o, f_src_o = B         Start of a self-loop
   S takes B           s_take_b on a first slot      Bank S gets the state of the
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
   ==================  ===========================  =================================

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
