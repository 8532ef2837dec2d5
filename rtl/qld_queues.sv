// =============================================================================
// qld_queues.sv : descriptor queues, acceptance checks and abort marks
// =============================================================================

`include "qld_assert.svh"

module qld_queues
  import qld_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Descriptor port
    input  logic                   desc_valid_i,
    output logic                   desc_ready_o,
    input  desc_t                  desc_i,
    output logic  [NUM_QUEUES-1:0] desc_full_o,

    // Acceptance checks
    input  logic [NUM_QUEUES-1:0] queue_enable_i,
    input  logic [CODE_SLOTS-1:0] code_enable_i,
    output logic                  desc_bad_o,
    output logic                  desc_dropped_o,

    // Queue heads
    output logic    [NUM_QUEUES-1:0]            head_valid_o,
    output desc_t   [NUM_QUEUES-1:0]            head_desc_o,
    output logic    [NUM_QUEUES-1:0][SEQ_W-1:0] head_seq_o,
    output reason_e [NUM_QUEUES-1:0]            head_reason_o,
    input  logic    [NUM_QUEUES-1:0]            head_pop_i,

    // Queue abort and records sent
    input  logic                  abort_valid_i,
    input  logic [   QUEUE_W-1:0] abort_queue_i,
    input  logic                  record_valid_i,
    input  logic [   QUEUE_W-1:0] record_queue_i,
    output logic [NUM_QUEUES-1:0] abort_busy_o,

    // Occupancy
    output logic [NUM_QUEUES-1:0][$clog2(QUEUE_DEPTH):0] level_o,
    output logic [CODE_SLOTS-1:0]                        code_waiting_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;

  localparam logic [QUEUE_W:0] QUEUE_LIMIT = (QUEUE_W + 1)'(NUM_QUEUES);
  localparam logic [SENSE_W-1:0] SENSE_LAST = SENSE_SOFT3;

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  logic [NUM_QUEUES-1:0] full;
  logic [NUM_QUEUES-1:0] push;
  logic                  accept;
  logic                  in_range;
  logic                  target_full;
  logic                  target_enabled;
  logic                  desc_bad;

  assign in_range = ({1'b0, desc_i.queue} < QUEUE_LIMIT);

  always_comb begin
    target_full    = 1'b0;
    target_enabled = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (desc_i.queue == QUEUE_W'(q)) begin
        target_full    = full[q];
        target_enabled = queue_enable_i[q];
      end
    end
  end

  // A descriptor for a queue that is not built is taken and dropped, so it
  // cannot hold the port. Only reset closes the port otherwise.
  assign desc_ready_o = rst_ni && !target_full;
  assign desc_full_o = full;
  assign accept = desc_valid_i && desc_ready_o;

  assign desc_bad = !target_enabled || !code_enable_i[desc_i.code] || (desc_i.sense > SENSE_LAST);
  assign desc_bad_o = accept && in_range && desc_bad;
  assign desc_dropped_o = accept && !in_range;

  // ---------------------------------------------------------------------------
  // Queue storage
  // ---------------------------------------------------------------------------
  desc_t [NUM_QUEUES-1:0][QUEUE_DEPTH-1:0]            entry_desc_q;
  logic  [NUM_QUEUES-1:0][QUEUE_DEPTH-1:0][SEQ_W-1:0] entry_seq_q;
  logic  [NUM_QUEUES-1:0][QUEUE_DEPTH-1:0]            entry_valid_q;
  logic  [NUM_QUEUES-1:0][QUEUE_DEPTH-1:0]            entry_bad_q;
  logic  [NUM_QUEUES-1:0][QUEUE_DEPTH-1:0]            entry_abort_q;
  logic  [NUM_QUEUES-1:0][      PTR_W-1:0]            wr_ptr_q;
  logic  [NUM_QUEUES-1:0][      PTR_W-1:0]            rd_ptr_q;
  logic  [NUM_QUEUES-1:0][    LEVEL_W-1:0]            level_q;
  logic  [NUM_QUEUES-1:0][      SEQ_W-1:0]            next_seq_q;
  logic  [NUM_QUEUES-1:0]                             abort_hit;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign full[q]      = (level_q[q] == LEVEL_W'(QUEUE_DEPTH));
    assign push[q]      = accept && in_range && (desc_i.queue == QUEUE_W'(q));
    assign abort_hit[q] = abort_valid_i && (abort_queue_i == QUEUE_W'(q));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[q]   <= '0;
        rd_ptr_q[q]   <= '0;
        level_q[q]    <= '0;
        next_seq_q[q] <= '0;
      end else begin
        if (push[q]) begin
          wr_ptr_q[q]   <= wr_ptr_q[q] + 1'b1;
          next_seq_q[q] <= next_seq_q[q] + 1'b1;
        end

        if (head_pop_i[q]) begin
          rd_ptr_q[q] <= rd_ptr_q[q] + 1'b1;
        end

        if (push[q] && !head_pop_i[q]) begin
          level_q[q] <= level_q[q] + 1'b1;
        end else if (!push[q] && head_pop_i[q]) begin
          level_q[q] <= level_q[q] - 1'b1;
        end
      end
    end

    // Entry flags
    // The abort mark goes on every entry of the queue, free ones included,
    // because a push always rewrites the mark of the entry it fills.
    for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry
      logic fill;
      logic drain;

      assign fill  = push[q] && (wr_ptr_q[q] == PTR_W'(e));
      assign drain = head_pop_i[q] && (rd_ptr_q[q] == PTR_W'(e));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          entry_valid_q[q][e] <= 1'b0;
          entry_bad_q[q][e]   <= 1'b0;
          entry_abort_q[q][e] <= 1'b0;
        end else begin
          if (fill) begin
            entry_valid_q[q][e] <= 1'b1;
            entry_bad_q[q][e]   <= desc_bad;
            entry_abort_q[q][e] <= 1'b0;
          end else begin
            if (drain) begin
              entry_valid_q[q][e] <= 1'b0;
            end
            if (abort_hit[q]) begin
              entry_abort_q[q][e] <= 1'b1;
            end
          end
        end
      end
    end

    // Descriptors and sequence numbers are data only, read below the level
    always_ff @(posedge clk_i) begin
      if (push[q]) begin
        entry_desc_q[q][wr_ptr_q[q]] <= desc_i;
        entry_seq_q[q][wr_ptr_q[q]]  <= next_seq_q[q];
      end
    end

    // Head
    assign head_valid_o[q] = (level_q[q] != '0);
    assign head_desc_o[q]  = entry_desc_q[q][rd_ptr_q[q]];
    assign head_seq_o[q]   = entry_seq_q[q][rd_ptr_q[q]];

    always_comb begin
      head_reason_o[q] = REASON_NONE;
      if (entry_abort_q[q][rd_ptr_q[q]]) begin
        head_reason_o[q] = REASON_ABORT;
      end else if (entry_bad_q[q][rd_ptr_q[q]]) begin
        head_reason_o[q] = REASON_DESC;
      end
    end

    assign level_o[q] = level_q[q];
  end

  // ---------------------------------------------------------------------------
  // Code-slot use
  // ---------------------------------------------------------------------------
  // A descriptor accepted in this cycle counts at once, so a register write
  // decoded in the same cycle already sees the slot in use.
  for (genvar k = 0; k < CODE_SLOTS; k++) begin : g_code_use
    logic [NUM_QUEUES-1:0] queue_names;

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_names
      logic [QUEUE_DEPTH-1:0] names;

      for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry_names
        assign names[e] = entry_valid_q[q][e] && (entry_desc_q[q][e].code == 1'(k));
      end

      assign queue_names[q] = |names;
    end

    assign code_waiting_o[k] = (|queue_names) || (|push && (desc_i.code == 1'(k)));
  end

  // ---------------------------------------------------------------------------
  // Abort progress
  // ---------------------------------------------------------------------------
  // Records of one queue leave in sequence order, so an abort is over once
  // the record count reaches the sequence number current at the abort.
  logic [NUM_QUEUES-1:0][SEQ_W-1:0] sent_q;
  logic [NUM_QUEUES-1:0][SEQ_W-1:0] abort_seq_q;
  logic [NUM_QUEUES-1:0]            abort_pending_q;
  logic [NUM_QUEUES-1:0]            record_hit;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_abort
    assign record_hit[q]   = record_valid_i && (record_queue_i == QUEUE_W'(q));
    assign abort_busy_o[q] = abort_pending_q[q] && (sent_q[q] != abort_seq_q[q]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_q[q]          <= '0;
        abort_seq_q[q]     <= '0;
        abort_pending_q[q] <= 1'b0;
      end else begin
        if (record_hit[q]) begin
          sent_q[q] <= sent_q[q] + 1'b1;
        end

        if (abort_hit[q]) begin
          abort_pending_q[q] <= 1'b1;
          abort_seq_q[q]     <= next_seq_q[q];
        end else if (!abort_busy_o[q]) begin
          abort_pending_q[q] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    `QLD_ASSERT(a_level_matches, $countones(entry_valid_q[q]) == 32'(level_q[q]))
    `QLD_ASSERT(a_record_accepted, record_hit[q] |-> sent_q[q] != next_seq_q[q])
    `QLD_ASSERT(a_head_entry_valid, head_valid_o[q] |-> entry_valid_q[q][rd_ptr_q[q]])
  end

  `QLD_ASSERT(a_push_not_full, (push & full) == '0)
  `QLD_ASSERT(a_pop_not_empty, (head_pop_i & ~head_valid_o) == '0)
  `QLD_ASSERT(a_abort_in_range, abort_valid_i |-> {1'b0, abort_queue_i} < QUEUE_LIMIT)
  `QLD_ASSERT(a_record_in_range, record_valid_i |-> {1'b0, record_queue_i} < QUEUE_LIMIT)
  `QLD_ASSERT(a_push_one_hot, $onehot0(push))
  `QLD_ASSERT_KNOWN(a_desc_ready_known, desc_ready_o)
  `QLD_ASSERT_KNOWN(a_head_valid_known, head_valid_o)
  `QLD_ASSERT_KNOWN(a_head_reason_known, head_reason_o)
  `QLD_COVER(c_queue_full, |full)
  `QLD_COVER(c_bad_accepted, desc_bad_o)
  `QLD_COVER(c_dropped, desc_dropped_o)
  `QLD_COVER(c_abort_with_push, |(abort_hit & push))
  `QLD_COVER(c_abort_with_pop, |(abort_hit & head_pop_i))

endmodule
