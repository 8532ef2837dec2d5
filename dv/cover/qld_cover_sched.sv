// =============================================================================
// qld_cover_sched.sv : cover points on the scheduler ports
// =============================================================================

`include "qld_assert.svh"

module qld_cover_sched
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned NUM_QUEUES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_QUEUES-1:0] head_valid_i,

    input logic               abort_valid_i,
    input logic [QUEUE_W-1:0] abort_queue_i,

    input ctx_info_t [NUM_CTX-1:0] ctx_info_o,

    input logic         pass_start_o,
    input pass_cmd_t    pass_cmd_o,
    input logic         abandon_valid_i,
    input tag_t         abandon_tag_i,
    input logic         pass_result_valid_i,
    input pass_result_t pass_result_i
);

  // ---------------------------------------------------------------------------
  // Queue abort by context state
  // ---------------------------------------------------------------------------
  // A context is in a pass from its pass start to its decision or abandon
  logic [NUM_CTX-1:0] in_pass_q;
  logic [NUM_CTX-1:0] abort_loading;
  logic [NUM_CTX-1:0] abort_ready;
  logic [NUM_CTX-1:0] abort_in_pass;
  logic [NUM_CTX-1:0] abort_between;
  logic [NUM_CTX-1:0] abort_done;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    logic hit;
    logic decoding;

    assign hit              = abort_valid_i && (ctx_info_o[c].queue == abort_queue_i);
    assign decoding         = ctx_info_o[c].state == CTX_DECODING;
    assign abort_loading[c] = hit && ctx_info_o[c].state == CTX_LOADING;
    assign abort_ready[c]   = hit && ctx_info_o[c].state == CTX_READY;
    assign abort_in_pass[c] = hit && decoding && in_pass_q[c];
    assign abort_between[c] = hit && decoding && !in_pass_q[c];
    assign abort_done[c]    = hit && ctx_info_o[c].state == CTX_DONE;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_pass_q[c] <= 1'b0;
      end else if (pass_start_o && 32'(pass_cmd_o.tag.ctx) == c) begin
        in_pass_q[c] <= 1'b1;
      end else if ((pass_result_valid_i && 32'(pass_result_i.tag.ctx) == c)
                   || (abandon_valid_i && 32'(abandon_tag_i.ctx) == c)) begin
        in_pass_q[c] <= 1'b0;
      end
    end
  end

  logic abort_queued;

  assign abort_queued = abort_valid_i && (32'(abort_queue_i) < NUM_QUEUES)
                        && head_valid_i[abort_queue_i];

  `QLD_COVER(cp_abort_queued, abort_queued)
  `QLD_COVER(cp_abort_loading, abort_loading != '0)
  `QLD_COVER(cp_abort_ready, abort_ready != '0)
  `QLD_COVER(cp_abort_in_pass, abort_in_pass != '0)
  `QLD_COVER(cp_abort_between_passes, abort_between != '0)
  `QLD_COVER(cp_abort_done, abort_done != '0)

  // ---------------------------------------------------------------------------
  // Chased passes
  // ---------------------------------------------------------------------------
  // A chase has run to its end when its decision returns before any abandon.
  logic chase_live_q;
  tag_t chase_tag_q;
  logic chase_end;
  logic chase_abandon;

  assign chase_end     = chase_live_q && pass_result_valid_i && pass_result_i.tag == chase_tag_q;
  assign chase_abandon = chase_live_q && abandon_valid_i && abandon_tag_i == chase_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chase_live_q <= 1'b0;
      chase_tag_q  <= '0;
    end else if (pass_start_o && pass_cmd_o.chase) begin
      chase_live_q <= 1'b1;
      chase_tag_q  <= pass_cmd_o.tag;
    end else if (chase_end || chase_abandon) begin
      chase_live_q <= 1'b0;
    end
  end

  `QLD_COVER(cp_chase_to_end, chase_end)
  `QLD_COVER(cp_chase_abandoned, chase_abandon)

  // ---------------------------------------------------------------------------
  // Completion order within one queue
  // ---------------------------------------------------------------------------
  // A finished job waits while an earlier job of its own queue is undecided.
  logic in_order_wait;

  always_comb begin
    logic [SEQ_W-1:0] gap;

    in_order_wait = 1'b0;
    for (int a = 0; a < NUM_CTX; a++) begin
      for (int b = 0; b < NUM_CTX; b++) begin
        gap = ctx_info_o[a].seq - ctx_info_o[b].seq;
        if (ctx_info_o[a].state == CTX_DONE
            && ctx_info_o[b].state inside {CTX_LOADING, CTX_READY, CTX_DECODING}
            && ctx_info_o[a].queue == ctx_info_o[b].queue && gap != '0 && !gap[SEQ_W-1]) begin
          in_order_wait = 1'b1;
        end
      end
    end
  end

  `QLD_COVER(cp_order_within_queue, in_order_wait)

endmodule

bind qld_sched qld_cover_sched #(
    .NUM_CTX   (NUM_CTX),
    .NUM_QUEUES(NUM_QUEUES)
) u_cover_sched (.*);
