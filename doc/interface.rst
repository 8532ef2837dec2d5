================================
Quinebaug-LDPC Interface
================================

1. Overview
===========

The decoder accepts job descriptors, asks a sense source for the planes of
each job, decodes every frame with offset min-sum flooding and returns the
corrected data and one status record per job. Firmware programs queues, LLR
tables and code tables over APB4. Everything runs on one clock (clk_i) with
one active-low asynchronous reset (rst_ni).

The build parameters are given in Table 1. Software reads them from the BUILD
register.

.. table:: Table 1. Build parameters

   ============  =======  ==========================================
   Parameter     Default  Range
   ============  =======  ==========================================
   Z             256      16, 64, 128, 256 (circulant size)
   NUM_CTX       4        2 to 8 contexts
   MSG_W         5        4 to 6 bits per message
   NUM_QUEUES    16       4 to 16 queues
   MAX_ROWS      20       multiple of 4, at most 20 block rows
   ============  =======  ==========================================

2. Ports
========

The top level is qld_top. Its ports are listed in Table 2. Structured ports use
the packed types of qld_pkg, and their bit layouts are given in sections 3 to 5.

.. table:: Table 2. Ports of qld_top

   ==================  =====  ========================  =========================================
   Port                Dir    Width or type             Function
   ==================  =====  ========================  =========================================
   clk_i               in     1                         Clock
   rst_ni              in     1                         Asynchronous reset, active low
   psel_i              in     1                         APB4 select
   penable_i           in     1                         APB4 enable
   pwrite_i            in     1                         APB4 write
   paddr_i             in     16                        APB4 byte address
   pwdata_i            in     32                        APB4 write data
   pstrb_i             in     4                         APB4 byte strobes (must be all ones)
   pprot_i             in     3                         APB4 protection (ignored)
   pready_o            out    1                         APB4 ready
   prdata_o            out    32                        APB4 read data
   pslverr_o           out    1                         APB4 error
   desc_valid_i        in     1                         Descriptor valid
   desc_ready_o        out    1                         Descriptor accepted when high with valid
   desc_i              in     desc_t (35)               Descriptor
   desc_full_o         out    NUM_QUEUES                Queue full vector
   sreq_valid_o        out    1                         Sense request valid
   sreq_ready_i        in     1                         Sense request accepted
   sreq_o              out    sense_req_t (38)          Sense request
   s_axis_tvalid_i     in     1                         Sense stream valid
   s_axis_tready_o     out    1                         Sense stream ready
   s_axis_tdata_i      in     256                       Sense bits
   s_axis_tuser_i      in     sense_user_t (33)         Beat tag
   s_axis_tlast_i      in     1                         Last beat of a segment
   m_axis_tvalid_o     out    1                         Output stream valid
   m_axis_tready_i     in     1                         Output stream ready
   m_axis_tdata_o      out    256                       Decoded bits or status record
   m_axis_tuser_o      out    out_user_t (29)           Beat tag
   m_axis_tlast_o      out    1                         Last beat of a segment
   irq_o               out    1                         Interrupt, active high
   ==================  =====  ========================  =========================================

Every valid and ready pair follows the AXI4-Stream rule: a transfer happens on
a rising edge of clk_i where both are high, and a source that raises valid
keeps valid and its payload stable until the transfer.

3. Jobs and Descriptors
=======================

3.1 Descriptor
--------------

A descriptor names a queue, a job identifier chosen by firmware, a code slot,
a sense mode, an LLR table and an iteration cap. Its layout is given in Table 3.

.. table:: Table 3. Descriptor (desc_t)

   =========  ======  ===================================================
   Field      Bits    Meaning
   =========  ======  ===================================================
   queue      3:0     Queue, below NUM_QUEUES
   job        19:4    Job identifier, returned in every output beat
   code       20      Code slot
   sense      23:21   0 HARD, 1 SOFT1, 2 SOFT2, 3 SOFT3, other values invalid
   llr_tbl    26:24   LLR table
   iter_cap   34:27   Last pass index that may run
   =========  ======  ===================================================

A descriptor is accepted on a cycle where desc_valid_i and desc_ready_o are
both high. desc_ready_o is low only while the queue named by the presented
descriptor is full or the block is in reset, so a full queue never blocks
another queue once the source presents a different descriptor. desc_full_o
shows which queues hold eight descriptors. A source should present only
descriptors whose queue bit is clear.

Each queue holds eight descriptors. On acceptance a descriptor gets the next
sequence number of its queue, counting from zero after reset and wrapping at
256. Status records of one queue leave in sequence order.

3.2 Job Life
------------

A job waits in its queue until a free context admits it. Admission takes the
head of a queue, so the jobs of one queue are admitted in order. The context
then sends one sense request, loads the planes, decodes and, once the output
of the job has been sent, becomes free again. Queues are independent, so jobs
of different queues complete in any order.

4. Sense Requests and Sense Beats
=================================

4.1 Sense Request
-----------------

For every admitted job the block raises one sense request. The request carries
the load tag that every beat of the job must carry back. Its layout is given in
Table 4.

.. table:: Table 4. Sense request (sense_req_t)

   ==========  ======  ===================================================
   Field       Bits    Meaning
   ==========  ======  ===================================================
   cols        7:0     Beats per plane (block columns of the code)
   latency     8       Queue is latency class
   planes_m1   10:9    Number of planes minus one (0 for HARD)
   tag.gen     14:11   Load tag, generation
   tag.ctx     17:15   Load tag, context
   queue       21:18   Queue of the job
   job         37:22   Job identifier
   ==========  ======  ===================================================

4.2 Sense Beats
---------------

The sense source answers with planes 0 to planes_m1, each of cols beats. Plane
0 is the hard read, and planes 1 to 3 are the soft reads. Beat b of a plane
holds the sense bits of block column b in s_axis_tdata_i[Z-1:0], where bit i
belongs to codeword bit b x Z + i. Bits Z and above are ignored. A hard-read bit
of 1 means the cell was read as 1. The beat tag is given in Table 5.

.. table:: Table 5. Sense beat tag (sense_user_t)

   ==========  ======  ===================================================
   Field       Bits    Meaning
   ==========  ======  ===================================================
   beat        7:0     Block column
   plane       9:8     Plane
   tag.gen     13:10   Load tag, generation
   tag.ctx     16:14   Load tag, context
   job         32:17   Job identifier
   ==========  ======  ===================================================

Beats move in segments of up to 16 beats of one plane of one load, and
s_axis_tlast_i marks the last beat of every segment. The last beat of a plane
always ends a segment. Within one load, planes arrive in order and beats in
order within a plane. Segments of different loads may interleave. A beat whose
load tag does not name a context that is loading, or whose generation is not
the current one of that context, is dropped.

4.3 LLR Mapping
---------------

Each codeword bit gets the table index (h x 4) + n, where h is its hard-read
bit and n is the number of its soft-plane bits that are 1. The channel LLR is
the signed 4-bit entry at that index of the job's LLR table. The table is copied
into the context when the job is admitted, so later table writes do not affect
it. Every entry with index 4 or above must be negative and every other entry
must be zero or positive, so the sign of an LLR always equals the hard read.

5. Output
=========

5.1 Segments
------------

Every job produces one output packet: the data beats of a CORRECTED job
followed by one status beat, or the status beat alone for every other result.
The data beats carry block columns 0 to data_cols - 1 of the decoded codeword
in order, or every block column 0 to C - 1 when the full output bit of the code
slot is set, each in m_axis_tdata_o[Z-1:0] with bit i for codeword bit c x Z + i
and zeros above. A packet moves in segments of up to 16 beats, and
m_axis_tlast_o marks the last beat of every segment. The status beat always
ends a segment. Segments of different jobs may interleave, but the packets of
one queue leave in sequence order with no overlap. At every segment boundary a
latency-class job that is ready to send goes first. The beat tag is given in
Table 6.

.. table:: Table 6. Output beat tag (out_user_t)

   ==========  ======  ===================================================
   Field       Bits    Meaning
   ==========  ======  ===================================================
   beat        7:0     Block column of a data beat, 0 for the status beat
   status      8       Status beat
   queue       12:9    Queue
   job         28:13   Job identifier
   ==========  ======  ===================================================

5.2 Status Record
-----------------

The status beat carries the record of Table 7 in m_axis_tdata_o[72:0], with
zeros above.

.. table:: Table 7. Status record (status_t)

   ===========  ======  ===================================================
   Field        Bits    Meaning
   ===========  ======  ===================================================
   job          15:0    Job identifier
   queue        19:16   Queue
   result       21:20   0 CORRECTED, 1 UNCORRECTABLE, 2 STALLED, 3 ABORTED
   reason       24:22   0 none, 1 DESC, 2 INPUT, 3 TIMEOUT, 4 queue abort
   iterations   32:25   Index of the final pass
   flips        48:33   Hard decisions of the final pass that differ from the hard read
   syn_weight   64:49   Syndrome weight of the final pass
   seq          72:65   Sequence number of the descriptor in its queue
   ===========  ======  ===================================================

6. Decoding
===========

6.1 Codes
---------

A code has R block rows, C block columns and circulants of size Z. Circulant
(r, c) with shift s connects check i of block row r to codeword bit
c x Z + ((i + s) mod Z). The first C - R block columns hold the data. The
limits of a code slot are 20 block rows (and at most MAX_ROWS), 160 block
columns, 704 circulants and a row weight of 64.

6.2 Arithmetic
--------------

The decoder is defined by the rules below, and the reference model follows
them exactly. M is 2^(MSG_W-1) - 1. The code slot sets the offset O and the
v2c limit L (both 0 to M). The positions of the edges of a check row are
numbered 0, 1, 2 and on in order of block column.

.. table:: Table 8. Decoder arithmetic

   ==================  ==============================================================
   Quantity            Rule
   ==================  ==============================================================
   Channel LLR         Signed 4-bit table entry (section 4.3)
   c2v, pass 0         0
   c2v, pass p > 0     Magnitude max(m - O, 0), where m is min2 of the check if the
                       edge position equals idx and min1 otherwise. The sign is 1
                       (negative) when the sign product of the check XOR the sign
                       of the edge's own v2c in pass p - 1 is 1
   Posterior           LLR plus every c2v of the bit, computed exactly and then
                       clamped to -2^(MSG_W+2) .. 2^(MSG_W+2) - 1
   Hard decision       1 when the posterior is negative
   v2c                 Posterior minus the edge's c2v, clamped to -L .. L
   v2c sign            1 when the v2c is negative
   Check state         Built from the v2c of every edge of the check in position
                       order. Edge 0 sets min1 to its magnitude, min2 to M, idx to
                       0 and the sign product to its sign. Each later edge k with
                       magnitude m does: if m < min1, then min2 = min1, min1 = m,
                       idx = k, else if m < min2, then min2 = m. Its sign is XORed
                       into the sign product
   Syndrome            XOR of the hard decisions of the check's bits
   Syndrome weight     Number of checks of the code whose syndrome is 1
   Flips               Number of bits whose hard decision differs from the hard read
   ==================  ==============================================================

Pass p computes every posterior and v2c from the channel LLRs and the check
state and signs of pass p - 1, then builds the check state of pass p. Its hard
decisions, syndrome weight and flips belong to pass p.

6.3 Termination
---------------

After pass p the job ends CORRECTED when the syndrome weight is 0, so an
error-free frame stops after pass 0. Otherwise it ends UNCORRECTABLE when p
equals iter_cap. Otherwise it ends STALLED when STALL_PASSES is not 0 and the
last STALL_PASSES passes have each failed to set a new minimum of the syndrome
weight. The minimum starts at the weight of pass 0, and a pass sets a new
minimum only when its weight is strictly lower. The status record reports p as
iterations and the flips and syndrome weight of pass p. A CORRECTED job outputs
the hard decisions of its final pass.

7. Registers
============

7.1 Access
----------

Registers are 32 bits wide at word addresses. pstrb_i must be all ones for a
write. An access to an address not listed in Table 9, or a write that breaks a
rule of this section, completes with pslverr_o high and changes nothing.
Register accesses complete without wait states, and code-table reads take one
or more wait states.

.. table:: Table 9. Register map

   ===============================  ==============  ======  ============================================================
   Address                          Name            Access  Fields
   ===============================  ==============  ======  ============================================================
   0x0000                           ID              RO      0x514C_4401
   0x0004                           BUILD           RO      Build parameters (Table 10)
   0x0008                           CTX_BUSY        RO      Bit x set while context x is not free
   0x0020                           QUANTUM         RW      [15:0] slots credited per weight unit and round (reset 64)
   0x0024                           BUCKET_RATE     RW      [15:0] token refill in 1/256 slot per cycle (reset 0)
   0x0028                           BUCKET_DEPTH    RW      [15:0] token bucket depth in slots (reset 0)
   0x002C                           BUCKET_LEVEL    RO      [15:0] whole tokens in the bucket
   0x0030                           STALL_PASSES    RW      [7:0] stall limit in passes, 0 disables (reset 0)
   0x0034                           LOAD_TIMEOUT    RW      [19:0] cycles without a beat while loading (reset 65,536)
   0x0100 + 4q                      QUEUE_CFG       RW      Queue q configuration (Table 11)
   0x0140 + 4q                      QUEUE_LEVEL     RO      [3:0] descriptors waiting in queue q
   0x0200 + 4t                      LLR_TABLE       RW      Entry e of table t in bits 4e+3:4e
   0x0300 + 32k                     CODE_CTRL       RW      [0] enable, [1] full output, of code slot k
   0x0304 + 32k                     CODE_GEOM       RW      [4:0] rows, [15:8] cols, [23:16] data_cols
   0x0308 + 32k                     CODE_SLOTS      RW      [8:0] number of issue slots (1 to 256)
   0x030C + 32k                     CODE_ARITH      RW      [4:0] offset O, [12:8] v2c limit L
   0x0800                           PERF_CTRL       RW      [0] snapshot, [1] clear (Table 13), reads 0
   0x0804                           PERF_CYCLES     RO      Cycles
   0x0808                           PERF_ISSUE      RO      Cycles that issued a slot
   0x080C                           PERF_OCC1       RO      Cycles with exactly one context occupied
   0x0810                           PERF_OCC1_ISS   RO      Of those, cycles that issued a slot
   0x0814                           PERF_OCC2       RO      Cycles with two or more contexts occupied
   0x0818                           PERF_OCC2_ISS   RO      Of those, cycles that issued a slot
   0x081C                           PERF_GRANTED    RO      Credit granted to all queues, in slots
   0x0820                           PERF_FORFEIT    RO      Credit forfeited by all queues, in slots
   0x0840 + 4q                      PERF_CHARGED    RO      Slots charged to queue q
   0x0880 + 4q                      QUEUE_DEFICIT   RO      Deficit of queue q in slots, signed
   0x4000 + 0x2000k + 32s + 4w      CODE_TABLE      RW      Word w (0 to 4) of slot s of code slot k
   ===============================  ==============  ======  ============================================================

Queue registers (QUEUE_CFG, QUEUE_LEVEL, PERF_CHARGED and QUEUE_DEFICIT)
exist for q below NUM_QUEUES. Bits of the offset and limit
fields above MSG_W - 2 are ignored on write and read as 0.

.. table:: Table 10. BUILD register

   =======  ==========
   Bits     Field
   =======  ==========
   9:0      Z
   13:10    NUM_CTX
   16:14    MSG_W
   21:17    NUM_QUEUES
   26:22    MAX_ROWS
   =======  ==========

.. table:: Table 11. QUEUE_CFG register

   =======  ===========  ========  ==============================================
   Bits     Field        Reset     Meaning
   =======  ===========  ========  ==============================================
   0        enable       0         Jobs of the queue may be admitted
   1        latency      0         Queue is latency class
   15:8     weight       1         Fair-share weight, 1 to 255
   =======  ===========  ========  ==============================================

Every LLR table resets to entries 0 to 3 equal to 1 and entries 4 to 7 equal to
-1. A write whose entries break the sign rule of section 4.3 gets PSLVERR. A
write to CODE_GEOM, CODE_SLOTS, CODE_ARITH or CODE_TABLE of an enabled code slot
gets PSLVERR, so a code is changed only while its slot is disabled.

7.2 Code Tables
---------------

A code table is a list of issue slots that firmware compiles from the code and
writes with the block disabled for that code slot. Words 0 to 3 of a slot are
the lane entries of lanes 0 to 3 in the layout of Table 12, and word 4 holds the
block column in bits 7:0 and the split flag in bit 8. Writes of words 0 to 3 go
to a staging register, and a write of word 4 stores the staged lanes and the
header together as slot s. Reads return the stored slot.

.. table:: Table 12. Lane entry (lane_entry_t)

   =========  ======  ===================================================
   Field      Bits    Meaning
   =========  ======  ===================================================
   row        4:0     Block row
   shift      12:5    Circulant shift
   pos        18:13   Position of the edge in its row
   saddr      26:19   Sign address
   row_last   27      Last edge of the row
   valid      28      Lane carries a circulant
   =========  ======  ===================================================

Firmware compiles a code as follows.

1. Slots follow the block columns in order. The lane of a circulant in block
   row r is r mod 4. A column with at most one circulant in every lane takes
   one slot. A column with two circulants in some lane takes two consecutive
   slots, the first with the split flag set, and the first circulant of each
   lane (by row) goes to the first slot. A column with three circulants in one
   lane cannot be stored, and a column with none takes one slot with no valid
   lane.
2. The pos field numbers the circulants of each block row in slot order from 0,
   and row_last marks the highest.
3. Sign addresses are given per lane, walking the slots in order. The entry in
   slot s goes to bank 1 - b when the same lane has an entry of bank b in slot
   s - 9, and otherwise to the bank that holds fewer entries of the lane so far
   (bank 0 on a tie). Its address is 2n + bank, where n counts the earlier
   entries of the lane in that bank. A bank holds at most 88 entries.
4. CODE_GEOM takes R, C and C - R, and CODE_SLOTS the number of slots.

The distance of 9 slots in step 3 is the distance between the read and the
write of a sign word, and keeping the two in different banks lets each bank be
a one-port RAM.

7.3 Performance Counters
------------------------

The counters are 32 bits wide and wrap. They count from reset, and every read
returns the value captured by the latest snapshot, so counters read one after
another belong to the same cycle. A context is occupied from the cycle in which
the first slot of its first pass issues to the decision of its final pass. A
chased pass 0 therefore counts as occupied while its load completes, and a
context that is loading with no pass started, or done and waiting for output,
is not occupied. The control bits are given in
Table 13.

.. table:: Table 13. PERF_CTRL register

   =====  ========  ==============================================================
   Bit    Field     Effect of writing 1
   =====  ========  ==============================================================
   0      snapshot  Every counter and deficit is copied to its readable register
   1      clear     PERF_CYCLES, PERF_ISSUE and the occupancy counters return to 0
                    after the snapshot of the same write is taken. The credit
                    counters (PERF_GRANTED, PERF_FORFEIT, PERF_CHARGED) and the
                    deficits are kept, so credit stays conserved
   =====  ========  ==============================================================

8. Scheduling
=============

8.1 Admission
-------------

A free context admits the head descriptor of an enabled queue. Latency-class
queues come first. The highest context is reserved for latency-class jobs.
Latency-class jobs may also take a shared context, but only while no bulk
queue has a descriptor waiting, so latency work can never hold every context
while bulk work waits.

Within a class, heads are admitted in order of an admission key, largest
first, and equal keys go in round-robin order after the last admission. The
key is the deficit of the queue per unit of weight, less 1,024 slots per unit
of weight for every context that holds a job of the queue that is loading,
ready or decoding. A queue is therefore given contexts in proportion to its
weight as well as to the credit it is owed, and a heavy queue holds enough
contexts to take its share. The key is defined in Table 14.

.. table:: Table 14. Admission key of a queue

   ======  ==================================================================
   Term    Definition
   ======  ==================================================================
   R       round(65,536 / W), where W is the weight of the queue
   D       Deficit of the queue, saturated to the range -524,288 to 524,287
   N       Contexts holding a job of the queue that is loading, ready or
           decoding
   Key     floor(D x R / 65,536) - floor(N x R / 64), saturated to the range
           -32,768 to 32,767
   ======  ==================================================================

The D term of each queue is refreshed once every NUM_QUEUES cycles, so an
admission can see a deficit up to NUM_QUEUES + 5 cycles old. N is two or
three cycles old, and the admission after another waits until the first one
shows in N.

8.2 Fair Share
--------------

Every issued slot is charged to the queue of its job, latency class included,
and lowers that queue's deficit by one. A queue is backlogged while it has a
descriptor waiting or a job admitted and not yet decided. When no backlogged
queue has a positive deficit, a round begins and every backlogged queue gains
weight x QUANTUM slots. A queue that stops being backlogged forfeits a positive
deficit and keeps a negative one. The credit granted therefore always equals
the slots charged, plus the credit forfeited, plus the sum of the deficits.

At every pass boundary the next pass is chosen among the contexts that can
start at once. A latency-class context goes first while the token bucket holds
at least one pass of slots of its code, and it then keeps the pipeline for its
following passes while the bucket still holds a pass of slots at each
decision. Otherwise the context whose queue has the largest deficit goes first.
The token bucket gains BUCKET_RATE / 256 slots every cycle up to BUCKET_DEPTH
and loses one slot for every latency-class slot issued, down to zero. A write
to BUCKET_DEPTH also fills the bucket to the new depth.

8.3 Chasing
-----------

A latency-class hard job may start pass 0 while its plane is still loading.
Bulk jobs never chase, because a chased pass shares the one-port channel RAM
with the loader and ends no earlier than a pass started after the load. A slot
issues only once its block column has been written, and a bubble issues
otherwise. A chased pass that has issued 32 bubbles in total is abandoned and
run again from its first slot once the load is complete, so a paused or
interleaved load costs the pipeline at most 32 idle cycles.

The sense source must send the segments of a pending latency-class load ahead
of those of other loads at every segment boundary. A source that interleaves
them still gets every job decoded correctly, but the latency job is then not
covered by the bound of section 8.5.

8.4 Share Measurement
---------------------

The fair-share target applies to every backlogged queue in every window of
20,000 cycles. A window is measured as follows.

1. Windows are placed back to back, with counter snapshots requested every
   20,000 cycles. The first window starts at a snapshot taken after the block
   is programmed and before any queue is enabled. The APB write that takes a
   snapshot can wait behind another access, so a window may be up to 16
   cycles longer or shorter. A final window more than 16 cycles short is not
   measured.
2. A queue counts as backlogged in a window when, in every cycle of the
   window, it has a descriptor that has been accepted and not yet admitted
   (its sense request has not been sent). It counts as idle when it has no
   job outstanding in any cycle of the window. A window in which a queue in
   use is neither, or in which fewer than two queues are backlogged, is not
   measured.
3. The slots of a queue are the change of its PERF_CHARGED register between
   the snapshots at the two ends of the window. The share of a backlogged
   queue is its slots divided by the slots of all backlogged queues, and its
   weight share is its weight divided by the sum of the weights of the
   backlogged queues.
4. The error of a backlogged queue is its share divided by its weight share,
   minus one. The target is met when the error of every backlogged queue in
   every measured window lies within -10% and +10%.

Note that a queue of small weight is owed few passes in a window, and passes
are charged whole over their 144 cycles, so its error can exceed 10% on pass
and job granularity alone.

8.5 Latency Bound
-----------------

A latency-class hard job that arrives while every bulk context runs must
complete within 400 + 160 x (iterations + 1) cycles, counted from the
acceptance of its descriptor to the status beat. The bound assumes two things
of the surroundings. The sense source sends the segments of the latency load
first at segment boundaries (section 8.3), and bulk passes are of the default
code's 144 slots. A bulk code whose pass is longer than 144 slots adds the
excess of its pass over 144 slots to the bound, because the latency job can
wait for a whole bulk pass at its first boundary. The token bucket must hold
at least one pass of the latency job's code when the job arrives.

9. Reset
========

While rst_ni is low every job, count, queue and context is lost without a
status record, desc_ready_o, s_axis_tready_o and pready_o are low and no
valid output is high. Registers return to their reset values, and code tables
keep no guaranteed contents, so firmware rewrites them after a reset. The first
cycle after rst_ni rises may carry an APB access, a descriptor or a sense beat.
