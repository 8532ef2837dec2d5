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
   rst_ni              in     1                         Asynchronous reset, active low. rst_ni
                                                        may fall at any time and must rise
                                                        synchronously to clk_i, with the input
                                                        timing of a data input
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
   sense      23:21   0 HARD, 1 SOFT1, 2 SOFT2, 3 SOFT3, values above 3 fail the check
   llr_tbl    26:24   LLR table
   iter_cap   34:27   Last pass index that may run
   =========  ======  ===================================================

A descriptor is accepted on a cycle where desc_valid_i and desc_ready_o are
both high. desc_ready_o is low only while the queue named by the presented
descriptor is full or rst_ni is low, so a full queue never blocks another queue
once the source presents a different descriptor. desc_full_o shows which queues
hold eight descriptors. A source should present only descriptors whose queue
bit is clear.

Each queue holds eight descriptors. On acceptance a descriptor gets the next
sequence number of its queue, counting from zero after reset and wrapping at
256. Status records of one queue leave in sequence order.

Every descriptor is checked when it is accepted, against the register values of
that cycle. A descriptor fails the check when its queue is disabled, its code
slot is disabled or its sense field is above 3. It then keeps its place and
sequence number, sets ERR_STATUS.DESC and completes ABORTED with reason 1 (DESC)
when it reaches the head of its queue, with no sense request and no decode. A
descriptor naming a queue at or above NUM_QUEUES is accepted and dropped with no
status record, and sets ERR_STATUS.QUEUE. Registers, aborts and descriptors that
meet in one cycle are covered in section 7.5.

3.2 Job Life
------------

A job waits in its queue until a free context admits it. Admission takes the
head of a queue, so the jobs of one queue are admitted in order. The context
then sends one sense request, loads the planes, decodes and, once the output
of the job has been sent, becomes free again. Section 8.1 gives which queue a
free context admits and which contexts each class may use. Queues are independent, so jobs
of different queues complete in any order.

HARD and soft jobs (SOFT1 to SOFT3) are admitted alike, and the sense request
asks for sense + 1 planes. Only a latency-class HARD job may start decoding
before its load ends (section 8.3).

A job that cannot be decoded still takes its place in its queue and ends with
one status record, as section 9 gives. Every accepted descriptor of a queue
below NUM_QUEUES gets exactly one status record, and the records of one queue
leave in sequence order whatever their results.

4. Sense Requests and Sense Beats
=================================

4.1 Sense Request
-----------------

For every admitted job the block raises one sense request. The request carries
the load tag that every beat of the job must carry back. The context of the tag
is the context that admitted the job, and while the reserve of section 8.1 is
in effect only a latency-class request names the highest context. The generation of a
context's load is one more (modulo 16) than that of its previous load, so two
loads of one context in a row never share a tag. A job that completes without
a load (section 9.1) leaves the generation unchanged. The layout of the
request is given in Table 4.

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
s_axis_tlast_i marks the last beat of every segment. A segment may be shorter
than 16 beats anywhere in a plane, and the last beat of a plane always ends a
segment. Within one load, planes arrive in order and beats in order within a
plane. Segments of different loads may interleave. s_axis_tready_o can drop
for a cycle while a channel memory write waits, but no input check holds it
low, so a bad beat never stops the stream for another load.

4.3 LLR Mapping
---------------

Each codeword bit gets the table index (h x 4) + n, where h is its hard-read
bit and n is the number of its soft-plane bits that are 1. The channel LLR is
the signed 4-bit entry at that index of the job's LLR table. The table is copied
into the context when the job is admitted, so later table writes do not affect
it. Every entry with index 4 or above must be negative and every other entry
must be zero or positive, so the sign of an LLR always equals the hard read.

4.4 Input Checks
----------------

Every beat is attributed to a load by its own tag alone, never by the segment
that carries it. An error in one load therefore never moves a beat into
another load, and a segment that runs past an error keeps counting against
the load its beats name.

A load is open from the admission of its job (one cycle before sreq_valid_o
rises with its request) until it ends. While it is open it keeps a position,
the plane and beat it expects next, which starts at plane 0, beat 0. Every
beat of the load moves the position on by one, to the next beat of the plane
or to beat 0 of the next plane after beat cols - 1, whether the beat passed
its checks or not. The load also counts the beats of its current segment,
from the beat after its latest s_axis_tlast_i.

The checks are made in the order of Table 5a on every beat, and the first
that applies decides its outcome. A beat that belongs to an open load and
passes every check is written to the channel memory of the load's context.

.. table:: Table 5a. Input checks

   ===  ========================================================  ==========================================
   #    Condition                                                 Outcome
   ===  ========================================================  ==========================================
   1    tag.ctx is NUM_CTX or above, or no load of context        Stray. Dropped, counted in STRAY_COUNT,
        tag.ctx is open                                           ERR_STATUS.STRAY set
   2    tag.gen is not the generation of the open load of         Stale. Same as stray
        context tag.ctx
   3    The load is already malformed                             Absorbed and not written
   4    plane or beat differs from the position of the load       Load malformed, beat not written
   5    The position is the last beat of a plane and              Load malformed, beat not written
        s_axis_tlast_i is low
   6    The beat is the 16th of its segment and s_axis_tlast_i    Load malformed, beat not written
        is low
   7    None of the above                                         Written
   ===  ========================================================  ==========================================

The job field of the tag is not checked. A stray or stale beat never counts
toward any load, and a malformed load writes nothing more.

As an example, take a hard load of 144 columns whose source leaves
s_axis_tlast_i low on beat 15 of the first segment and goes on with beats 16
to 143 in segments of 16. Beat 15 makes the load malformed (check 6), and the
128 later beats are absorbed (check 3). The load then ends with reason INPUT
once beat 143 has arrived. If the source instead skips beat 15, beat 16 takes
position 15 and makes the load malformed (check 4), only 143 beats arrive, and
the load ends by its timer with reason INPUT.

4.5 Load End
------------

A load ends in one of the ways of Table 5b, and its job then goes on as the
table gives. Every later beat with its tag is stray (check 1 of Table 5a).

.. table:: Table 5b. Load end

   ======================================  ==========  ===========================================
   Event                                   Reason      Job
   ======================================  ==========  ===========================================
   Beat number (planes_m1 + 1) x cols of   none        Decodes
   the load arrives, no check failed
   Beat number (planes_m1 + 1) x cols of   INPUT       Ends ABORTED with reason INPUT, no decode
   the load arrives, a check failed
   Timer expires, no check failed          TIMEOUT     Ends ABORTED with reason TIMEOUT, no decode
   Timer expires, a check failed           INPUT       Ends ABORTED with reason INPUT, no decode
   ======================================  ==========  ===========================================

The timer of a load counts the cycles since the latest transfer of a beat
with its tag (tag.ctx and the current tag.gen) on the sense stream, or since
its admission. The load ends in cycle T when no such beat is transferred in
cycles T - LOAD_TIMEOUT to T and all of those cycles come after the one in
which sreq_valid_o rises with its request. The timer therefore also runs
while the request waits for sreq_ready_i. LOAD_TIMEOUT should be 16 or more.
With a smaller value a load can end while one of its beats is still inside
the block, and that beat is then dropped.

A reset ends every open load without a status record. The generation count
restarts with it, and the first load of each context after a reset has
generation 1. The sense source must therefore discard the requests it holds
when the block is reset. A beat sent after the reset with a tag from before it
can otherwise land in a new load of the same context.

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
zeros above. An ABORTED record carries 0 in iterations, flips and syn_weight,
because the job has no final pass.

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
weight of a block row or block column is the number of its circulants.

A code slot holds any code of at most 20 block rows (and at most MAX_ROWS),
at least R and at most 160 block columns, and at most 704 circulants. A block
row holds at most one circulant in each block column, so its weight never
exceeds the limit of 160 edges. The code table of section 7.2 stores every such
code in at most 296 issue slots, with at most 176 circulants in each lane and
88 entries in each sign bank, provided that every block column holds a
circulant. A column without circulants still takes an issue slot, so a code
with empty columns can need more than 296 slots, and it is then refused.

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

Registers are 32 bits wide at word addresses and are listed in Table 9. An
access other than a code-table read is decoded in the cycle before pready_o is
high for it, which is the setup phase of a transfer with no wait states. A read
returns the value held in the decode cycle. A write takes effect at the end of
the decode cycle, so the new value holds from the cycle in which pready_o is
high. Bits not listed in Table 9 are ignored on write and read as 0.

Register accesses complete without wait states. A code-table read waits for the
code-table RAM. A write of word 4 of a code-table slot is stored after the
access completes, and a code-table read, word 4 write or CODE_CTRL write that
follows it waits until it has been stored. No other access waits for it.

.. table:: Table 9. Register map

   ===============================  ==============  ======  ============================================================
   Address                          Name            Access  Fields
   ===============================  ==============  ======  ============================================================
   0x0000                           ID              RO      0x514C_4401
   0x0004                           BUILD           RO      Build parameters (Table 10)
   0x0008                           CTX_BUSY        RO      Bit x set while context x is not free
   0x0010                           ERR_STATUS      RW1C    [4:0] error events (Table 15), reset 0
   0x0014                           IRQ_ENABLE      RW      [4:0] interrupt enable per ERR_STATUS bit, reset 0
   0x0018                           STRAY_COUNT     RO      Sense beats dropped as stray or stale, wraps, reset 0
   0x0020                           QUANTUM         RW      [15:0] slots credited per weight unit and round (reset 8)
   0x0024                           BUCKET_RATE     RW      [15:0] token refill in 1/256 slot per cycle (reset 0)
   0x0028                           BUCKET_DEPTH    RW      [15:0] token bucket depth in slots (reset 0)
   0x002C                           BUCKET_LEVEL    RO      Whole tokens in the bucket, signed, negative while in debt
   0x0030                           STALL_PASSES    RW      [7:0] stall limit in passes, 0 disables (reset 0)
   0x0034                           LOAD_TIMEOUT    RW      [19:0] cycles without a beat while loading (reset 65,536)
   0x0038                           SCHED_CTRL      RW      [0] reserve: highest context kept for the latency class (reset 1)
   0x003C                           SCHED_STATUS    RO      [0] reserve in effect (section 8.1)
   0x0040                           ABORT           WO      [3:0] queue to abort (section 7.4), reads 0
   0x0044                           ABORT_STATUS    RO      Bit q set while an abort of queue q is in progress
   0x0048                           SHARE_LIMIT     RW      [15:0] credit limit (reset 640), [31:16] debt limit (1,280)
   0x004C                           SHARE_GRACE     RW      [19:0] grace time in cycles (reset 2,048)
   0x0100 + 4q                      QUEUE_CFG       RW      Queue q configuration (Table 11)
   0x0140 + 4q                      QUEUE_LEVEL     RO      [3:0] descriptors waiting in queue q
   0x0200 + 4t                      LLR_TABLE       RW      Entry e of table t in bits 4e+3:4e
   0x0300 + 32k                     CODE_CTRL       RW      [0] enable, [1] full output, [8] in use (RO), of code slot k
   0x0304 + 32k                     CODE_GEOM       RW      [4:0] rows, [15:8] cols, [23:16] data_cols
   0x0308 + 32k                     CODE_SLOTS      RW      [8:0] issue slots (1 to 296), [18:16] hold H (0 to 4)
   0x030C + 32k                     CODE_ARITH      RW      [4:0] offset O, [12:8] v2c limit L
   0x0800                           PERF_CTRL       RW      [0] snapshot, [1] clear (Table 14), reads 0
   0x0804                           PERF_CYCLES     RO      Cycles
   0x0808                           PERF_ISSUE      RO      Cycles that issued a slot
   0x080C                           PERF_OCC1       RO      Cycles with exactly one context occupied
   0x0810                           PERF_OCC1_ISS   RO      Of those, cycles that issued a slot
   0x0814                           PERF_OCC2       RO      Cycles with two or more contexts occupied
   0x0818                           PERF_OCC2_ISS   RO      Of those, cycles that issued a slot
   0x081C                           PERF_GRANTED    RO      Credit granted to all queues, in slots
   0x0820                           PERF_FORFEIT    RO      Credit forfeited by all queues, in slots
   0x0824                           PERF_HELD       RO      Held passes (section 8.2)
   0x0828                           PERF_FORGIVEN   RO      Debt forgiven to all queues, in slots
   0x0840 + 4q                      PERF_CHARGED    RO      Slots charged to queue q
   0x0880 + 4q                      QUEUE_DEFICIT   RO      Deficit of queue q in slots, signed
   0x4000 + 0x4000k + 32s + 4w      CODE_TABLE      RW      Word w (0 to 4) of slot s (0 to 295) of code slot k
   ===============================  ==============  ======  ============================================================

Queue registers (QUEUE_CFG, QUEUE_LEVEL, PERF_CHARGED and QUEUE_DEFICIT)
exist for q below NUM_QUEUES. Code slot k is 0 or 1. Bits of the offset and
limit fields above MSG_W - 2 are ignored on write and read as 0.

The BUILD register is laid out as in Table 10.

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

Each queue is configured by the QUEUE_CFG fields of Table 11.

.. table:: Table 11. QUEUE_CFG register

   =======  ===========  ========  ==============================================
   Bits     Field        Reset     Meaning
   =======  ===========  ========  ==============================================
   0        enable       0         Jobs of the queue may be admitted
   1        latency      0         Queue is latency class
   15:8     weight       1         Fair-share weight, 1 to 255
   =======  ===========  ========  ==============================================

Every LLR table resets to entries 0 to 3 equal to 1 and entries 4 to 7 equal to
-1. Code-slot registers reset to 0, so both code slots start disabled.

A code slot is in use from the cycle in which a descriptor naming it is accepted
until the status record of that job has been sent and its context, if it had
one, is free. A dropped descriptor does not count. CODE_CTRL bit 8 shows the
value in the decode cycle of the read.

An access listed in Table 12 completes with pslverr_o high and changes nothing.
A read that gets PSLVERR returns 0. The in-use and enable conditions are
evaluated in the decode cycle, so a descriptor accepted in the decode cycle
already makes its code slot in use.

.. table:: Table 12. Accesses answered with PSLVERR

   ==============================================  ================================================================
   Access                                          Condition
   ==============================================  ================================================================
   Read or write                                   Address not in Table 9, a queue register of a queue at or above
                                                   NUM_QUEUES, a CODE_TABLE slot above 295 or word above 4, or an
                                                   address with bits 1:0 not zero
   Write                                           pstrb_i not all ones
   Write of ID, BUILD, CTX_BUSY, STRAY_COUNT,      Always
   BUCKET_LEVEL, SCHED_STATUS, ABORT_STATUS,
   QUEUE_LEVEL, PERF_CYCLES to PERF_FORGIVEN,
   PERF_CHARGED, QUEUE_DEFICIT
   Write of LLR_TABLE                              An entry with index 4 or above is not negative, or an entry below
                                                   4 is negative (section 4.3)
   Write of QUEUE_CFG                              Weight 0
   Write of ABORT                                  Queue at or above NUM_QUEUES
   Write of CODE_SLOTS                             Slots 0 or above 296, or hold above 4
   Write of CODE_GEOM, CODE_SLOTS, CODE_ARITH or   The code slot is enabled or in use
   CODE_TABLE (any word)
   Write of CODE_CTRL                              The code slot is in use, and the write clears an enable that is
                                                   set or changes full output
   ==============================================  ================================================================

7.2 Code Tables
---------------

A code table is a list of issue slots that firmware compiles from the code and
writes while the code slot is disabled and not in use. Each slot takes five
words in the CODE_TABLE window of its code slot. Words 0 to 3 are the lane
entries of lanes 0 to 3 (lane_entry_t), and word 4 is the slot header. Writes
of words 0 to 3 go to one staging register shared by every slot address of both
code slots, and a write of word 4 stores the staged lanes and the header
together as slot s of code slot k. Reads return the stored slot. The fields are
given in Table 13.

.. table:: Table 13. Code-table slot words

   ======  =========  ======  ==============================================
   Word    Field      Bits    Meaning
   ======  =========  ======  ==============================================
   0 to 3  row        4:0     Block row
   0 to 3  shift      12:5    Circulant shift
   0 to 3  pos        20:13   Position of the edge in its block row
   0 to 3  saddr      28:21   Sign address
   0 to 3  row_last   29      Last edge of the block row
   0 to 3  valid      30      Lane carries a circulant
   0 to 3  (none)     31      Ignored on write, reads 0
   4       col        7:0     Block column
   4       col_first  8       First slot of its column
   4       col_last   9       Last slot of its column
   4       (none)     31:10   Ignored on write, read 0
   ======  =========  ======  ==============================================

Firmware compiles a code as follows. A lane entry with valid clear is written
as 0.

1. Slots follow the block columns in order. A column of weight w takes
   max(1, ceil(w / 4)) consecutive slots. Its circulants, in order of block
   row, are dealt four to a slot, so slot j of the column carries circulants 4j
   to 4j + 3. A slot with four circulants places them in lanes 0 to 3 in row
   order. A slot with fewer places them in the lanes that hold the fewest
   circulants of the code in earlier slots (the lower lane on a tie), the lower
   row in the lower lane. A column without circulants takes one slot with no
   valid lane. col_first is set in the first slot of a column and col_last in
   its last, so a one-slot column has both.
2. The pos field numbers the circulants of each block row in slot order from 0,
   and row_last marks the highest. Slot order follows the block columns, so
   these are the edge positions of section 6.2.
3. The hold H is the largest number of slots that any column takes, minus 1
   (0 to 4).
4. Sign addresses are given per lane. Let D = 9 + H. Two entries of a lane are
   linked when their slots are D apart, and linked entries form chains. Banks
   alternate along a chain. A chain with an even number of entries starts in
   bank 0. Chains with an odd number of entries start in bank 0 and bank 1 in
   turn, in order of their first slot, beginning with bank 0. The address of an
   entry is 2n + bank, where n counts the entries of the lane in that bank in
   earlier slots.
5. CODE_GEOM takes R, C and C - R, and CODE_SLOTS the number of slots and H.

A sign word is read when its slot issues and written D cycles later, and each
bank is a one-port RAM, so the entries of a lane that lie D slots apart must be
in different banks. Step 4 ensures this and leaves ceil(N / 2) of the N entries
of a lane in bank 0 and the rest in bank 1. A lane holds at most 176 entries,
so no bank exceeds 88. A choice made slot by slot from the counts so far does
not have this bound, because an entry that a later link forces into the fuller
bank cannot be moved. Step 1 keeps the lane loads within one of each other, so
no lane exceeds 176 circulants when the code has at most 704.

Every slot of a code is held for H cycles before its posterior stage, so the
posterior of a column is complete before its first v2c leaves. Every later
stage, the sign write included, comes H cycles later than for H = 0, and the
self-loop turnaround of a code is 14 + H cycles. When a pass of a code with
hold H_in follows a pass of a code with a larger hold H_out, its first slot
issues no earlier than H_out - H_in + 1 cycles after the last slot of the
outgoing pass, so no two slots meet in one stage. The cycles in between carry
bubbles, which are charged to no queue and do not count in PERF_ISSUE. A pass
with an equal or larger hold may follow at once. The default code has H = 0.

7.3 Performance Counters
------------------------

The counters are 32 bits wide and wrap. They count from reset, and every read
returns the value captured by the latest snapshot, so counters read one after
another belong to the same cycle. They read 0 until the first snapshot, and so
does QUEUE_DEFICIT. A context is occupied from the cycle in which the first
slot of its first pass issues to the decision of its final pass. A chased pass
0 therefore counts as occupied while its load completes, and a context that is
loading with no pass started, or done and waiting for output, is not occupied.
PERF_HELD counts held passes as section 8.2 defines them. The control bits are
given in Table 14.

.. table:: Table 14. PERF_CTRL register

   =====  ========  ==============================================================
   Bit    Field     Effect of writing 1
   =====  ========  ==============================================================
   0      snapshot  Every counter and deficit is copied to its readable register
   1      clear     PERF_CYCLES, PERF_ISSUE, the occupancy counters and PERF_HELD
                    return to 0
                    after the snapshot of the same write is taken. The credit
                    counters (PERF_GRANTED, PERF_FORFEIT, PERF_FORGIVEN,
                    PERF_CHARGED) and the deficits are kept, so credit stays
                    conserved. A snapshot whose decode cycle is N cycles after
                    that of the clear reads N - 1 in PERF_CYCLES
   =====  ========  ==============================================================

7.4 Errors, Interrupt and Abort
-------------------------------

ERR_STATUS records the error events of Table 15. An event sets its bit in the
cycle after it occurs, and writing 1 to a bit clears it. A load that ends by
its timer in cycle T counts as an event of cycle T + 1. Load ends of several
contexts in one cycle count one a cycle, lowest context first. An event in the
decode cycle of the clearing write, or later, leaves its bit set. irq_o is a
register that is high exactly while ERR_STATUS AND IRQ_ENABLE is not zero, so
it rises in the cycle in which the enabled bit first reads as set. A sense beat
is checked a few cycles after its transfer, behind any earlier beat that waits
for the channel RAM. With no such beat waiting, a dropped beat has set STRAY
and been counted in STRAY_COUNT by the 16th cycle after its transfer.

.. table:: Table 15. ERR_STATUS register

   =====  ========  ==============================================================
   Bit    Name      Set when
   =====  ========  ==============================================================
   0      STRAY     A sense beat is dropped as stray or stale (also counted in
                    STRAY_COUNT)
   1      INPUT     A load ends with reason INPUT
   2      TIMEOUT   A load ends with reason TIMEOUT
   3      DESC      A descriptor that fails a check of section 3.1 is accepted
   4      QUEUE     A descriptor naming a queue at or above NUM_QUEUES is
                    accepted and dropped
   =====  ========  ==============================================================

A write of q to ABORT aborts queue q. It takes effect in the cycle in which
pready_o is high for the write, called the abort cycle below. Every descriptor
of queue q still waiting in the queue in the abort cycle completes ABORTED with
reason 4 when it reaches the head, in sequence order, with no sense request and
no decode. This includes descriptors that failed a check at acceptance. A job
of queue q that holds a context in the abort cycle, including one admitted in
that cycle, ends as follows.

* A pass in progress finishes first, and the job then ends ABORTED with
  reason 4.
* A decoding job that is not in the pipeline ends ABORTED with reason 4 at
  once.
* A loading job first absorbs the remaining beats of its sense request, or
  waits for its load timeout, and then ends ABORTED with reason 4.
* A job whose output has started finishes normally with its own result.
* A finished job whose output has not started sends the status beat alone, as
  ABORTED with reason 4.

Descriptors accepted in the abort cycle or later are not affected. Contexts of
other queues are not affected. ABORT_STATUS bit q is set from the cycle after
the abort cycle until the status beats of every job of queue q accepted before
the abort cycle have been sent, and it reads 0 from the cycle after the last of
those beats is transferred. A bit whose queue had no such job reads 0. A second
abort of the same queue while its bit is set extends the wait to the jobs
accepted before the second abort cycle.

7.5 Concurrent Requests
-----------------------

The APB port handles one access at a time, so two register accesses never meet.
Table 16 gives the outcome where a register access, a descriptor and the work
of the block meet on one queue, code slot, register or counter. Cycles are named
as in section 7.1 (decode cycle) and section 7.4 (abort cycle).

.. table:: Table 16. Concurrent requests

   ====================================================  ===================================================================
   Requests                                              Outcome
   ====================================================  ===================================================================
   Descriptor accepted and the head of the same queue    Both happen and the level is unchanged. A full queue accepts no
   admitted in one cycle                                 descriptor in that cycle, because desc_ready_o follows the level
                                                         before the admission
   Descriptor accepted before the abort cycle of its     It completes ABORTED with reason 4, and ABORT_STATUS waits for it
   queue (the decode cycle included)
   Descriptor accepted in the abort cycle of its queue   It is not aborted, and ABORT_STATUS does not wait for it
   Head admitted in the abort cycle of its queue         The job is admitted and then ended as a job holding a context
                                                         (section 7.4)
   Status beat of queue q sent in the abort cycle of q   The job counts as having sent its record before the abort
   ABORT of a queue while its bit of ABORT_STATUS is     Allowed. Descriptors waiting in the new abort cycle are marked,
   set                                                   and the bit stays set for the jobs accepted before it
   Descriptor accepted in the decode cycle of a          Checked against the old value of enable
   QUEUE_CFG or CODE_CTRL write
   Descriptor accepted in the cycle in which pready_o    Checked against the new value of enable
   is high for a QUEUE_CFG or CODE_CTRL write
   Descriptor naming code slot k accepted in the         The write gets PSLVERR, because k is in use from that cycle. The
   decode cycle of a write that is refused while k is    descriptor itself is accepted (and fails its check if k is
   in use                                                disabled)
   Last waiting descriptor of code slot k admitted in    The write gets PSLVERR, because the admitted job keeps k in use
   the decode cycle of a write that is refused while k   until its record has been sent
   is in use
   QUEUE_CFG write and an admission from that queue      Order is free. An admission decided before the cycle in which
                                                         pready_o is high may use the old value
   LLR_TABLE write and an admission that uses that       Order is free. The job receives either the whole old table or the
   table                                                 whole new one
   QUEUE_CFG weight or QUANTUM write and a round of      Order is free. The credit reaches the deficits within
   credit                                                NUM_QUEUES + 2 cycles of the write. Rounds due in those
                                                         cycles may grant the old weight x QUANTUM, and the
                                                         excess is forfeited at the credit limit
   STALL_PASSES or LOAD_TIMEOUT write and a decision or  Order is free for a decision or timeout in the cycle in which
   timeout of a job in progress                          pready_o is high. Later ones use the new value
   PERF_CTRL snapshot or clear and an issued or charged  Order is free. Every snapshot belongs to one cycle and satisfies
   slot                                                  the credit identity. Clear never changes a charged count
   BUCKET_DEPTH write and a latency-class slot debit     A slot issued in the decode cycle is not debited, because the fill
                                                         replaces its debit. Slots issued from the cycle in which pready_o
                                                         is high are debited from the new level
   ERR_STATUS clear and an event of the same bit         The bit stays set when the event falls in the decode cycle or later
   IRQ_ENABLE write and an event                         irq_o follows ERR_STATUS AND IRQ_ENABLE from the cycle after the
                                                         later of the two
   STRAY_COUNT read and a dropped beat                   The read returns the count in the decode cycle
   ABORT_STATUS read and the last status beat of the     The read returns the value in the decode cycle
   abort
   Code-table read and slot fetches of the sequencer     The read waits for the RAM. Decoding is not delayed
   Code-table write and another code slot decoding       Independent. Writes reach only the disabled code slot they name
   Descriptor for a full queue and any other request     Not accepted. desc_ready_o is low while it is presented, and it
                                                         rises in the cycle after the head of that queue is admitted
   ====================================================  ===================================================================

8. Scheduling
=============

8.1 Admission
-------------

A free context admits the head descriptor of a queue. Latency-class queues
come first. While SCHED_CTRL bit 0 (reserve) is set, the highest
context is reserved for latency-class jobs and no bulk job is admitted to it.
The bit is set at reset. Firmware that runs no latency class clears it, and
bulk jobs may then be admitted to every context. When the bit is set again, a
bulk job that holds the highest context runs to its end, and no further bulk
job is admitted there. A bulk admission picked in the decode cycle of the
write that sets the bit still takes place.

SCHED_STATUS bit 0 reads 1 while the reserve bit is set, the highest context
is free or holds a latency-class job, and no bulk admission to the highest
context is under way. It therefore shows when the reserve is in effect again,
and once it reads 1 it stays 1 until the reserve bit is cleared.

A head is waiting when it can be admitted, that is when it completes as a
record only (below), or when its queue and the code slot it names are
enabled. Latency-class heads are admitted in round-robin order after the
queue of the last latency-class admission, whatever their weights and
deficits. In round-robin order after queue p, queue i goes ahead of queue j
when (i - p - 1) mod NUM_QUEUES is less than (j - p - 1) mod NUM_QUEUES.
After reset the order starts at queue 0.

While the reserve is set, a latency-class head takes the reserved context when
it is free, and any other free context only while no bulk head is waiting.
While the reserve is clear, a latency-class head takes a free context while no
bulk head is waiting, or while no context holds a latency-class job. A context
holds a latency-class job from the admission of the job until the context is
free again, so a job whose status record has not yet been sent counts, and so
does a latency-class record-only admission. While bulk heads wait, latency
work therefore takes no context but the reserved one, or with the reserve
clear no second context, and bulk admissions go on at the others.

A bulk head is admitted to a free shared context from the first of five
tiers that holds a waiting head. In the rules below B is the number of bulk
contexts. It is NUM_CTX - 1 while the reserve bit is set, a latency-class
queue is backlogged or a context holds a latency-class job, and NUM_CTX
otherwise, because with the reserve clear latency work can still hold one
context while bulk heads wait. Wb is the summed weight of the backlogged bulk
queues (section 8.2), and a queue holds a context while a job of the queue is
loading, ready or decoding there. A queue whose job has ended, or whose packet is still being
sent, therefore holds none.

1. Overdue. A bulk queue whose pass-over count (below) has reached 64.
2. Record only. Bulk heads that complete as ABORTED without a load, which
   are the heads with a reason: every head of an aborted queue and every bad
   descriptor, whether its queue is enabled or not. Such heads of a
   latency-class queue are admitted by the latency-class rules above.
3. Entitled. A backlogged bulk queue is eligible when B x W >= Wb, where W
   is its weight, so its weight share of the bulk contexts is at least one
   whole context. The eligible queues are ranked by weight, heaviest
   first and the lower queue index first among equal weights, and the first
   B - 1 of them are entitled. No queue is entitled when B is 1. The tier
   holds the entitled queues that have a head waiting and hold no context.
4. Displaced. At every bulk admission that loads a job, every other bulk
   queue that has a head waiting, holds no context and has a positive
   deficit becomes displaced. It stays displaced until it is admitted with a
   job that loads or is no longer backlogged. A queue that has a head
   waiting, holds no context and whose deficit has reached the upper credit
   limit of section 8.2 counts as displaced as well. The tier holds the
   displaced queues that have a head waiting.
5. Key. Every other bulk queue with a head waiting.

The overdue and record-only tiers go in round-robin order after the queue of
the last bulk admission, record-only admissions included. In the entitled,
displaced and key tiers a queue that holds no context goes ahead of every
queue that holds one. Heads are then admitted in order of the admission key of
Table 17, largest first, and equal keys go in round-robin order after the
last admission of either class. The key is the deficit of the queue less 1,024
slots for the job to be admitted and for every context the queue holds, per
unit of weight. Record-only admissions displace no other queue and leave the
displaced flags as they were.

Each queue has a 7-bit pass-over count, which stops at 64. It rises by one
at every bulk admission of another queue, record-only admissions included, in
a cycle in which the queue is bulk class and has a head waiting. It returns to
0 when the queue is admitted, and in every cycle in which the queue is latency
class or has no head waiting.

.. table:: Table 17. Admission key of a queue

   ======  ==================================================================
   Term    Definition
   ======  ==================================================================
   R       round(65,536 / W), where W is the weight of the queue
   D       Deficit of the queue, saturated to the range -524,288 to 524,287
   N       Contexts that hold a job of the queue that is loading, ready or
           decoding
   Key     floor(D x R / 65,536) - floor((N + 1) x R / 64), saturated to the
           range -32,768 to 32,767
   ======  ==================================================================

As a result, an entitled queue whose job has ended takes the next free
context, normally the one its job freed, and at least one bulk context
always rotates among the other queues. A queue that is owed credit and sees
a context go to another queue joins the displaced tier, ahead of the key
tier, so an absence normally lasts about one turnover of the rotating
contexts, and the overdue tier bounds it in every case.

No head waits without bound. A bulk head is admitted before its queue has
been passed over 64 + NUM_QUEUES - 1 times (79 with 16 queues), and so before
that many bulk admissions of other queues while it waits. Its queue goes
ahead of every other tier once the count reaches 64, and at most
NUM_QUEUES - 2 other overdue queues come before it in round-robin order,
because the queue of the last bulk admission is never overdue. A head that
loses every pick of the displaced and key tiers is therefore admitted through
the overdue tier. A latency-class head is admitted after at most
NUM_QUEUES - 1 latency-class admissions of other queues picked while it
waits, which is exactly that many when every other queue has a latency-class
head waiting and the queue was admitted last. While the reserve
is set these admissions need only the reserved context, and while it is clear
the head goes at the first free context once no context holds a latency-class
job. Bulk admissions go on while latency heads wait, because latency work then
gains no context but the reserved one, or with the reserve clear no second
context, and every context it holds ends its job and frees.

The pick works on registers, so it sees its inputs a few cycles late. Heads,
contexts, the displaced flags, the pass-over counts and the credit-limit
condition are one cycle old, and the positive-deficit condition that marks a queue displaced is read
from the deficit register of the same cycle. Eligibility and entitlement are formed in three registered stages from
the backlog that qld_share registers, so a change of backlog reaches the
tiers five cycles later and a change of weight or of the reserve bit four
cycles later. B is formed in the first stage like the reserve bit, so a change
of B reaches the tiers four cycles after the reserve bit or a context state
changes, and five cycles after the backlog of a latency-class queue changes.
A pick made just after a context frees therefore still counts a latency-class
job that was DONE there. The D term of each queue is refreshed once every NUM_QUEUES cycles, so
an admission can see a deficit up to NUM_QUEUES + 5 cycles old. N is two or
three cycles old, and the admission after another waits until the first one
shows in N. The round-robin orders are registered after the admission that
moves them, and the pass-over counts change at the end of its cycle. Two
cycles without a pick follow every admission, so the next pick sees both, and
no lag adds to the bounds above. An admission picked in the cycle in which a
head appears, or earlier, is not counted against the latency-class bound,
because the pick has not yet seen that head.

8.2 Fair Share
--------------

Every issued slot is charged to the queue of its job, latency class included,
and lowers that queue's deficit by one. A queue is backlogged while it is
enabled and has a descriptor waiting, or has a job admitted and not yet
decided. Credit follows the slots issued. A count of issued slots rises by one
for every slot of any queue, and W is the summed weight of the backlogged
queues. A round is due when W is above 0 and the count has reached QUANTUM x W.
In a round every backlogged queue gains weight x QUANTUM slots, whether it
holds a context or waits, and the count is lowered by QUANTUM x W, so the rest
carries over. Over time every backlogged queue therefore gains weight / W of
every issued slot. W is summed every cycle and QUANTUM x W is registered after
it, so a round follows a change of the backlog two cycles late, and two rounds
are at least two cycles apart. The credit weight x QUANTUM of each queue is
refreshed for one queue a cycle, so a write of QUANTUM or of a weight reaches
the rounds within NUM_QUEUES + 2 cycles. Rounds due in those cycles may grant
the old weight x QUANTUM, and the excess is forfeited at the credit limit.

Every deficit is held between minus the debt limit and plus the credit limit
of SHARE_LIMIT. After the gain and charge of a cycle, a deficit above the credit
limit is set to the credit limit and the excess is forfeited. A charge that
would take a deficit below minus the debt limit is forgiven and leaves the
deficit where it was, and PERF_FORGIVEN rises by one. A new credit limit
applies from the cycle after the write. A lower debt limit can leave a deficit
below it, and every charge to that queue is then forgiven until gains bring
the deficit back within the limit.

A queue that stops being backlogged keeps its deficit for a grace time set by
SHARE_GRACE, and nothing happens if it is backlogged again within that time.
While in its grace time the queue still counts in W and gains weight x
QUANTUM in every round, as if it were backlogged, so a queue whose firmware
submits each job only after the status of the previous one keeps its share.
Once the grace time has passed, a positive deficit is forfeited, a negative
one is forgiven, and the deficit becomes 0. The queue then gains nothing until
it is backlogged again, and a queue that has never been backlogged since reset
gains nothing. The first idle cycle of a queue is the cycle after the one in
which it stopped being backlogged. Grace is counted in steps of a free-running
64-cycle prescaler, so with G = ceil(SHARE_GRACE / 64) the deficit is settled
between 64 x G + 2 and 64 x G + 65 cycles after the first idle cycle, and in
the second idle cycle when SHARE_GRACE is 0.

Forfeited credit and forgiven debt are counted in PERF_FORFEIT and
PERF_FORGIVEN. Credit granted in rounds therefore always equals the slots
charged, plus the credit forfeited, less the debt forgiven, plus the sum of the
deficits. In every snapshot PERF_GRANTED equals the sum of PERF_CHARGED, plus
PERF_FORFEIT, less PERF_FORGIVEN, plus the sum of QUEUE_DEFICIT, modulo 2^32.

At every pass boundary the next pass is chosen among the contexts that can
start at once. In the rules below, S is the slot count of the code of a
context (CODE_SLOTS of its code slot) and H the hold of that code. A context of
a latency-class queue has priority while the token bucket holds at least S
slots, and a latency job that starts pass 0 with priority keeps it until the
job ends, whatever the bucket holds. The order of a pick is given in Table 18.

.. table:: Table 18. Pass pick order

   ===  ============================================================================
   #    Rule
   ===  ============================================================================
   1    A context with priority goes ahead of one without
   2    Then the context whose queue has the larger deficit goes first
   3    Then round-robin order after the context of the latest pass start
   ===  ============================================================================

A context whose pass has ended and whose decision is pending can hold the
pipeline idle, and it then starts its next pass after the self-loop turnaround
of 14 + H cycles. This is a held pass. The context holds while one of the
conditions of Table 19 applies, and any other context that can start goes at
once when none applies. A hold ends without a pass when the decision ends the
job. The deficits compared are saturated to -32,768 to 32,767 slots and can be
up to four cycles old.

.. table:: Table 19. Held passes

   ===================  ===========================================================
   Context              Holds while
   ===================  ===========================================================
   Latency, priority    Always, except for a chased pass from the cycle in which
                        it is given up (section 8.3)
   Any other            Its code has S >= 9 x (14 + H), its queue's deficit
                        exceeds that of the queue of every other context that can
                        start by more than S, at least one such context exists and
                        none has priority, the pass in flight is below iter_cap,
                        and no abort of its queue waits
   ===================  ===========================================================

PERF_HELD counts the held passes that start after at least one cycle in which
the pipeline was free and another context could have started. A held pass of
the default code costs 14 idle cycles, so back-to-back held passes issue 144 of
every 158 cycles (91.1%), and a queue that holds one context can take more than
every other pass and make up the passes it lost while its next job loaded.
Back-to-back held passes issue S / (S + 14 + H), which is 90% or more exactly
when S >= 9 x (14 + H), so a bulk context of a shorter code never holds (for
example a code of 120 slots with H = 0, or 150 slots with H = 4).

The token bucket level is a signed number of slots with eight fraction bits.
Every cycle it gains BUCKET_RATE / 256 slots up to BUCKET_DEPTH, and every
latency-class slot issued takes one slot. The debit of a job that keeps
priority may take the level down to -(iter_cap + 1) x S, which is the job's
capped passes in slots, and the debit of any other latency job stops at zero.
A debit that would pass its limit leaves the level at that limit, or unchanged
when the level is already below it. BUCKET_LEVEL reads the level in whole
slots, rounded down, as a signed value. Every write to BUCKET_DEPTH that
completes without PSLVERR fills the bucket to the written depth, also when the
depth is unchanged. The level equals the new depth in the cycle after pready_o
is high for the write, which is the earliest decode cycle of the next access,
so a BUCKET_LEVEL read straight after the write returns the new depth. A write
to BUCKET_RATE refills at the new rate from the second cycle after the write,
because the rate is registered beside the bucket. No context gains priority
from the bucket until the level is back at S, so the bucket rate still limits
latency work over time.

8.3 Chasing
-----------

A latency-class hard job may start pass 0 while its plane is still loading.
Bulk jobs never chase, because a chased pass shares the one-port channel RAM
with the loader and ends no earlier than a pass started after the load. A slot
issues only once its block column has been written, and a bubble issues
otherwise. A chased pass that has issued 32 bubbles in total is abandoned and
run again from its first slot once the load is complete, so a paused or
interleaved load costs the pipeline at most 32 idle cycles. The abandoned pass
ends with a closing slot that carries no circulant, and the next pass may start
in the cycle after it. While the load stays paused the other contexts run and
are staged as usual. Once the load is complete, the job's pass 0 goes at the
next pass boundary like any latency pass 0 with priority.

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
and job granularity alone. The target is stated for hard jobs of about nine
passes. A soft job capped at 60 iterations runs 61 passes, more than a queue
that takes turns on a shared context is owed in a window, so such a queue
misses on job granularity whatever the scheduler does.

Two cases need a wider reading of rule 2. A queue whose firmware submits each
job only after the status of the previous one (a closed loop) never has a
descriptor waiting for a whole window, so it counts as backlogged while it has
a job outstanding or one still to be submitted. A latency-class queue kept
backlogged beside bulk queues is measured against the token bucket instead
(section 8.2), and the bulk queues are then measured for share among
themselves.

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
at least one pass of the latency job's code when the job arrives, so that the
job starts pass 0 with priority and keeps it to its end (section 8.2). That
holds for any BUCKET_DEPTH of at least one pass. The bound applies to a job
accepted while SCHED_STATUS bit 0 reads 1, and it makes no assumption about
bank S, because a restore that is still running when a latency pass 0 with
priority waits to start is cancelled and made again later.

9. Job Ends, Abort and Reset
============================

9.1 Job Outcomes
----------------

A job ends in one of the ways of Table 20. The job keeps its context until
its packet has been sent. A status beat alone carries no data beats.

.. table:: Table 20. Job outcomes

   ==============================================  ==============  ===========  ==========================
   Event                                           result          reason       Packet
   ==============================================  ==============  ===========  ==========================
   Decision of section 6.3                         CORRECTED,      0            Data and status for
                                                   UNCORRECTABLE                CORRECTED, else status
                                                   or STALLED                   alone
   Bad descriptor reaches its queue head           ABORTED         1 (DESC)     Status alone
   Load ends malformed                             ABORTED         2 (INPUT)    Status alone
   Load times out                                  ABORTED         3 (TIMEOUT)  Status alone
   Queue abort (section 9.2)                       ABORTED         4            Status alone
   ==============================================  ==============  ===========  ==========================

A bad descriptor, or one marked by a queue abort, is popped when it reaches
the head of its queue, even while the queue is disabled, and gets no sense
request and no decode. A failed load ends its job when the loader reports it, once
every requested beat has been absorbed or the timeout has run out. When a
latency-class HARD job has started pass 0 on a load that then fails, that pass
runs to its end and its result is discarded.

9.2 Queue Abort
---------------

A write of q to ABORT ends every job of queue q that was accepted before the
write, and only those. Each job ends once, with the outcome of Table 21 for
the state it is in when the abort reaches the scheduler. Jobs of other queues
are not affected, and no context of another queue is freed early.

.. table:: Table 21. Outcome of a queue abort

   ====================================================  ==================================================
   State of the job                                      Outcome
   ====================================================  ==================================================
   Waiting in the queue, bad descriptor or not           ABORTED 4 when it reaches the head, in order, with
                                                         no sense request and no decode
   Admitted in the abort cycle                           ABORTED 4 with no sense request
   Loading, no pass started                              The rest of its requested beats is absorbed. At the
                                                         load end it is ABORTED 4, whatever the load result
   Loading, chased pass 0 running                        As above. The pass runs to its end and is discarded
   Loaded, no pass started                               ABORTED 4 at once
   Decoding between passes                               ABORTED 4 at once, whether its check state is
                                                         staged, draining, restoring or saved. A drain or
                                                         restore of that state is cancelled
   Pass in progress                                      The pass finishes. At its decision the job ends
                                                         ABORTED 4, whatever the decision, and no further
                                                         pass starts
   Finished, packet not started                          The status beat alone, ABORTED 4
   Packet started                                        The packet is sent whole with the job's own result
   ====================================================  ==================================================

Table 22 gives the outcome where the abort meets another event of the same
job in one cycle.

.. table:: Table 22. Abort meeting another event

   ================================================  ==================================================
   Event in the abort cycle                          Outcome
   ================================================  ==================================================
   Pass decision (any result)                        ABORTED 4. The decision is not reported
   Start of a pass of the job                        The pass is in progress and finishes first, then
                                                     ABORTED 4
   Load end, complete or failed                      ABORTED 4
   Head pop by admission                             ABORTED 4 with no sense request
   Packet chosen for output                          ABORTED 4 with the status beat alone, because the
                                                     record is read in the next cycle
   ================================================  ==================================================

A packet has started from the cycle after the output unit has chosen it,
which can be several cycles before its first beat is presented when the
stream is held. Seen at
the ports, a job of queue q whose first output beat has not been presented
when the ABORT write completes may therefore end either way: ABORTED 4 with
the status beat alone, or with its own result and its whole packet. A packet
is never cut short. A job accepted after the write is not affected, and a
second abort of the same queue does not change a job that is already ending.

9.3 Reset
---------

rst_ni may fall at any time and must rise synchronously to clk_i, with the
input timing of a data input. While rst_ni is low every job, count, queue and
context is lost without a status record, desc_ready_o, s_axis_tready_o and
pready_o are low and no valid output is high. An APB transfer under way when
rst_ni falls gets no response and must be started again. A queue abort, load
end or pass decision still pending is lost with the job it names, so no job of
an abort in progress gets a record. Registers return to the reset values of
section 7, so ERR_STATUS, STRAY_COUNT, ABORT_STATUS and irq_o are 0, every
queue is empty and every sequence number restarts at 0. Code tables keep no
guaranteed contents, so firmware rewrites them after a reset. The first cycle
after rst_ni rises may carry an APB access, a descriptor or a sense beat.
