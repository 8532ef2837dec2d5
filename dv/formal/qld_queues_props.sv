// =============================================================================
// qld_queues_props.sv : queue order, loss and level properties
// =============================================================================

`include "qld_prop.svh"

module qld_queues_props
  import qld_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   desc_valid_i,
    input logic                   desc_ready_o,
    input desc_t                  desc_i,
    input logic  [NUM_QUEUES-1:0] desc_full_o,

    input logic [NUM_QUEUES-1:0] queue_enable_i,
    input logic [CODE_SLOTS-1:0] code_enable_i,
    input logic                  desc_bad_o,
    input logic                  desc_dropped_o,

    input logic    [NUM_QUEUES-1:0]            head_valid_o,
    input desc_t   [NUM_QUEUES-1:0]            head_desc_o,
    input logic    [NUM_QUEUES-1:0][SEQ_W-1:0] head_seq_o,
    input reason_e [NUM_QUEUES-1:0]            head_reason_o,
    input logic    [NUM_QUEUES-1:0]            head_pop_i,

    input logic               abort_valid_i,
    input logic [QUEUE_W-1:0] abort_queue_i,

    // Queue storage, for the inductive step
    input desc_t [NUM_QUEUES-1:0][        QUEUE_DEPTH-1:0]            entry_desc_q,
    input logic  [NUM_QUEUES-1:0][        QUEUE_DEPTH-1:0][SEQ_W-1:0] entry_seq_q,
    input logic  [NUM_QUEUES-1:0][        QUEUE_DEPTH-1:0]            entry_valid_q,
    input logic  [NUM_QUEUES-1:0][        QUEUE_DEPTH-1:0]            entry_bad_q,
    input logic  [NUM_QUEUES-1:0][        QUEUE_DEPTH-1:0]            entry_abort_q,
    input logic  [NUM_QUEUES-1:0][$clog2(QUEUE_DEPTH)-1:0]            wr_ptr_q,
    input logic  [NUM_QUEUES-1:0][$clog2(QUEUE_DEPTH)-1:0]            rd_ptr_q,
    input logic  [NUM_QUEUES-1:0][  $clog2(QUEUE_DEPTH):0]            level_q,
    input logic  [NUM_QUEUES-1:0][              SEQ_W-1:0]            next_seq_q
);

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  localparam logic [QUEUE_W:0] QUEUE_LIMIT = (QUEUE_W + 1)'(NUM_QUEUES);

  `QLD_START_IN_RESET

  // ---------------------------------------------------------------------------
  // Input contract
  // ---------------------------------------------------------------------------
  // qld_sched pops only a valid head, and qld_intake decodes aborts of built
  // queues only
  `QLD_REQUIRE(m_pop_valid, (head_pop_i & ~head_valid_o) == '0)
  `QLD_REQUIRE(m_abort_range, !abort_valid_i || {1'b0, abort_queue_i} < QUEUE_LIMIT)

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  logic                               accept;
  logic                               in_range;
  logic                               bad;
  logic [NUM_QUEUES-1:0]              push;
  logic [NUM_QUEUES-1:0][LEVEL_W-1:0] count_q;
  logic [NUM_QUEUES-1:0][  SEQ_W-1:0] seq_q;
  logic                               target_full;
  logic                               target_enabled;
  logic                               target_pop;
  logic [   LEVEL_W-1:0]              target_count;
  logic [     SEQ_W-1:0]              target_seq;

  assign accept   = desc_valid_i && desc_ready_o;
  assign in_range = {1'b0, desc_i.queue} < QUEUE_LIMIT;
  assign bad      = !target_enabled || !code_enable_i[desc_i.code] || (desc_i.sense > SENSE_SOFT3);

  always_comb begin
    target_full    = 1'b0;
    target_enabled = 1'b0;
    target_pop     = 1'b0;
    target_count   = '0;
    target_seq     = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      push[q] = accept && in_range && (desc_i.queue == QUEUE_W'(q));
      if (desc_i.queue == QUEUE_W'(q)) begin
        target_full    = (count_q[q] == LEVEL_W'(QUEUE_DEPTH));
        target_enabled = queue_enable_i[q];
        target_pop     = head_pop_i[q];
        target_count   = count_q[q];
        target_seq     = seq_q[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      seq_q   <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        count_q[q] <= count_q[q] + LEVEL_W'(push[q]) - LEVEL_W'(head_pop_i[q]);
        seq_q[q]   <= seq_q[q] + SEQ_W'(push[q]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched descriptor
  // ---------------------------------------------------------------------------
  // A proof watches any one accepted descriptor, chosen by the solver. A
  // simulation watches the next one accepted after the last watched one left.
  logic watch_pick;

`ifdef FORMAL
  (* anyseq *) logic watch_choice;
  assign watch_pick = watch_choice;
`else
  assign watch_pick = 1'b1;
`endif

  logic                  watching_q;
  logic    [QUEUE_W-1:0] w_queue_q;
  desc_t                 w_desc_q;
  logic    [  SEQ_W-1:0] w_seq_q;
  logic    [LEVEL_W-1:0] w_ahead_q;
  logic                  w_bad_q;
  logic                  w_abort_q;
  logic                  w_pop;
  reason_e               w_reason;
  logic    [LEVEL_W-1:0] w_count;
  logic                  w_head_valid;
  desc_t                 w_head_desc;
  logic    [  SEQ_W-1:0] w_head_seq;
  reason_e               w_head_reason;

  always_comb begin
    w_pop         = 1'b0;
    w_count       = '0;
    w_head_valid  = 1'b0;
    w_head_desc   = '0;
    w_head_seq    = '0;
    w_head_reason = REASON_NONE;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (w_queue_q == QUEUE_W'(q)) begin
        w_pop         = watching_q && head_pop_i[q];
        w_count       = count_q[q];
        w_head_valid  = head_valid_o[q];
        w_head_desc   = head_desc_o[q];
        w_head_seq    = head_seq_o[q];
        w_head_reason = head_reason_o[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      w_queue_q  <= '0;
      w_desc_q   <= '0;
      w_seq_q    <= '0;
      w_ahead_q  <= '0;
      w_bad_q    <= 1'b0;
      w_abort_q  <= 1'b0;
    end else if (!watching_q) begin
      if (watch_pick && accept && in_range) begin
        watching_q <= 1'b1;
        w_queue_q  <= desc_i.queue;
        w_desc_q   <= desc_i;
        w_seq_q    <= target_seq;
        w_ahead_q  <= target_count - LEVEL_W'(target_pop);
        w_bad_q    <= bad;
        w_abort_q  <= 1'b0;
      end
    end else begin
      if (w_pop) begin
        if (w_ahead_q == '0) begin
          watching_q <= 1'b0;
        end else begin
          w_ahead_q <= w_ahead_q - 1'b1;
        end
      end
      if (abort_valid_i && abort_queue_i == w_queue_q) begin
        w_abort_q <= 1'b1;
      end
    end
  end

  always_comb begin
    w_reason = REASON_NONE;
    if (w_abort_q) begin
      w_reason = REASON_ABORT;
    end else if (w_bad_q) begin
      w_reason = REASON_DESC;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    `QLD_PROVE(p_full_exact, desc_full_o[q] == (count_q[q] == LEVEL_W'(QUEUE_DEPTH)))
    `QLD_PROVE(p_empty_exact, head_valid_o[q] == (count_q[q] != '0))
  end

  `QLD_PROVE(p_ready_exact, desc_ready_o == !(in_range && target_full))
  `QLD_PROVE(p_bad_flag, desc_bad_o == (accept && in_range && bad))
  `QLD_PROVE(p_drop_flag, desc_dropped_o == (accept && !in_range))
  `QLD_PROVE(p_watch_held, !watching_q || w_ahead_q < w_count)
  `QLD_PROVE(
      p_watch_head,
      !watching_q || w_ahead_q != '0 || (w_head_valid && w_head_desc == w_desc_q && w_head_seq == w_seq_q && w_head_reason == w_reason))

  // ---------------------------------------------------------------------------
  // Storage invariants
  // ---------------------------------------------------------------------------
  // These carry the induction and tie the reference counts to the pointers
  logic  [PTR_W-1:0] w_slot;
  desc_t             w_entry_desc;
  logic  [SEQ_W-1:0] w_entry_seq;
  logic              w_entry_bad;
  logic              w_entry_abort;

  always_comb begin
    w_slot        = '0;
    w_entry_desc  = '0;
    w_entry_seq   = '0;
    w_entry_bad   = 1'b0;
    w_entry_abort = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (w_queue_q == QUEUE_W'(q)) begin
        w_slot = rd_ptr_q[q] + w_ahead_q[PTR_W-1:0];
        for (int e = 0; e < QUEUE_DEPTH; e++) begin
          if (w_slot == PTR_W'(e)) begin
            w_entry_desc  = entry_desc_q[q][e];
            w_entry_seq   = entry_seq_q[q][e];
            w_entry_bad   = entry_bad_q[q][e];
            w_entry_abort = entry_abort_q[q][e];
          end
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_store
    `QLD_PROVE(p_bound, count_q[q] <= LEVEL_W'(QUEUE_DEPTH))
    `QLD_PROVE(p_level, level_q[q] == count_q[q])
    `QLD_PROVE(p_seq, next_seq_q[q] == seq_q[q])
    `QLD_PROVE(p_pointers, wr_ptr_q[q] == rd_ptr_q[q] + count_q[q][PTR_W-1:0])

    for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry
      logic [PTR_W-1:0] offset;
      assign offset = PTR_W'(e) - rd_ptr_q[q];
      `QLD_PROVE(p_valid, entry_valid_q[q][e] == ({1'b0, offset} < count_q[q]))
    end
  end

  `QLD_PROVE(p_watch_queue, !watching_q || {1'b0, w_queue_q} < QUEUE_LIMIT)
  `QLD_PROVE(
      p_watch_entry,
      !watching_q || (w_entry_desc == w_desc_q && w_entry_seq == w_seq_q && w_entry_bad == w_bad_q && w_entry_abort == w_abort_q))

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  `QLD_REACH(r_full, |desc_full_o)
  `QLD_REACH(r_push_pop, |(head_pop_i & push))
  `QLD_REACH(r_watch_popped, w_pop && w_ahead_q == '0 && w_seq_q != '0 && w_abort_q)
  `QLD_REACH(r_watch_deep, watching_q && w_ahead_q == LEVEL_W'(QUEUE_DEPTH - 1))

endmodule

bind qld_queues qld_queues_props #(
    .NUM_QUEUES(NUM_QUEUES)
) u_queues_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .desc_valid_i  (desc_valid_i),
    .desc_ready_o  (desc_ready_o),
    .desc_i        (desc_i),
    .desc_full_o   (desc_full_o),
    .queue_enable_i(queue_enable_i),
    .code_enable_i (code_enable_i),
    .desc_bad_o    (desc_bad_o),
    .desc_dropped_o(desc_dropped_o),
    .head_valid_o  (head_valid_o),
    .head_desc_o   (head_desc_o),
    .head_seq_o    (head_seq_o),
    .head_reason_o (head_reason_o),
    .head_pop_i    (head_pop_i),
    .abort_valid_i (abort_valid_i),
    .abort_queue_i (abort_queue_i),
    .entry_desc_q  (entry_desc_q),
    .entry_seq_q   (entry_seq_q),
    .entry_valid_q (entry_valid_q),
    .entry_bad_q   (entry_bad_q),
    .entry_abort_q (entry_abort_q),
    .wr_ptr_q      (wr_ptr_q),
    .rd_ptr_q      (rd_ptr_q),
    .level_q       (level_q),
    .next_seq_q    (next_seq_q)
);
