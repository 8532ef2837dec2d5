// =============================================================================
// qld_sched_env.sv : qld_sched as seen from the rest of the top level
// =============================================================================

module qld_sched_env
  import qld_pkg::*;
#(
    parameter int unsigned NUM_CTX    = 2,
    parameter int unsigned NUM_QUEUES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       [NUM_QUEUES-1:0]            head_valid_i,
    input  desc_t      [NUM_QUEUES-1:0]            head_desc_i,
    input  logic       [NUM_QUEUES-1:0][SEQ_W-1:0] head_seq_i,
    output logic       [NUM_QUEUES-1:0]            head_pop_o,
    input  queue_cfg_t [NUM_QUEUES-1:0]            queue_cfg_i,
    input  code_cfg_t  [CODE_SLOTS-1:0]            code_cfg_i,

    output ctx_info_t [NUM_CTX-1:0] ctx_info_o,

    output logic             admit_valid_o,
    output logic [CTX_W-1:0] admit_ctx_o,
    output logic [TBL_W-1:0] admit_tbl_o,

    output logic       sreq_valid_o,
    input  logic       sreq_ready_i,
    output sense_req_t sreq_o,

    input logic load_done_i,
    input tag_t load_done_tag_i,

    output logic         pass_start_o,
    output pass_cmd_t    pass_cmd_o,
    input  logic         seq_ready_i,
    input  logic         pass_result_valid_i,
    input  pass_result_t pass_result_i,

    output logic restore_valid_o,
    output tag_t restore_tag_o,
    output logic s_cancel_o,
    input  logic s_loaded_i,
    input  tag_t s_loaded_tag_i,
    input  logic drain_done_i,
    input  logic restore_done_i,

    input logic             release_valid_i,
    input logic [CTX_W-1:0] release_ctx_i
);

  // ---------------------------------------------------------------------------
  // Reset in the first step
  // ---------------------------------------------------------------------------
  // The initial value is deliberate. A proof starts from it, so every trace
  // begins with the unit in reset.
  logic started_q = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign unit_rst_n = rst_ni && started_q;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  ctx_info_t [NUM_CTX-1:0] ctx_info;

  qld_sched #(
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (unit_rst_n),
      .head_valid_i       (head_valid_i),
      .head_desc_i        (head_desc_i),
      .head_seq_i         (head_seq_i),
      .head_pop_o         (head_pop_o),
      .queue_cfg_i        (queue_cfg_i),
      .code_cfg_i         (code_cfg_i),
      .ctx_info_o         (ctx_info),
      .admit_valid_o      (admit_valid_o),
      .admit_ctx_o        (admit_ctx_o),
      .admit_tbl_o        (admit_tbl_o),
      .sreq_valid_o       (sreq_valid_o),
      .sreq_ready_i       (sreq_ready_i),
      .sreq_o             (sreq_o),
      .load_done_i        (load_done_i),
      .load_done_tag_i    (load_done_tag_i),
      .pass_start_o       (pass_start_o),
      .pass_cmd_o         (pass_cmd_o),
      .seq_ready_i        (seq_ready_i),
      .pass_result_valid_i(pass_result_valid_i),
      .pass_result_i      (pass_result_i),
      .restore_valid_o    (restore_valid_o),
      .restore_tag_o      (restore_tag_o),
      .s_cancel_o         (s_cancel_o),
      .s_loaded_i         (s_loaded_i),
      .s_loaded_tag_i     (s_loaded_tag_i),
      .drain_done_i       (drain_done_i),
      .restore_done_i     (restore_done_i),
      .release_valid_i    (release_valid_i),
      .release_ctx_i      (release_ctx_i)
  );

  // ---------------------------------------------------------------------------
  // Context table as its readers see it
  // ---------------------------------------------------------------------------
  // Only qld_out reads the syndrome weight, and only of a DONE context whose
  // status record it builds.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_info_o[c] = ctx_info[c];
      if (ctx_info[c].state != CTX_DONE) begin
        ctx_info_o[c].syn_weight = '0;
      end
    end
  end

endmodule
