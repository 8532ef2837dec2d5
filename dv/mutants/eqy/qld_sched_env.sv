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
    input  reason_e    [NUM_QUEUES-1:0]            head_reason_i,
    output logic       [NUM_QUEUES-1:0]            head_pop_o,
    input  queue_cfg_t [NUM_QUEUES-1:0]            queue_cfg_i,
    input  code_cfg_t  [CODE_SLOTS-1:0]            code_cfg_i,
    input  sched_cfg_t                             sched_cfg_i,

    input logic               abort_valid_i,
    input logic [QUEUE_W-1:0] abort_queue_i,

    output ctx_info_t [   NUM_CTX-1:0] ctx_info_o,
    output logic      [CODE_SLOTS-1:0] code_busy_o,

    output logic             admit_valid_o,
    output logic [CTX_W-1:0] admit_ctx_o,
    output logic [TBL_W-1:0] admit_tbl_o,

    output logic       sreq_valid_o,
    input  logic       sreq_ready_i,
    output sense_req_t sreq_o,

    input logic    [NUM_CTX-1:0][COL_W-1:0] load_cols_i,
    input logic                             load_end_valid_i,
    input tag_t                             load_end_tag_i,
    input reason_e                          load_end_reason_i,

    output logic         pass_start_o,
    output pass_cmd_t    pass_cmd_o,
    input  logic         seq_ready_i,
    input  logic         seq_ready_next_i,
    input  slot_meta_t   slot_i,
    input  logic         give_up_i,
    input  logic         abandon_valid_i,
    input  tag_t         abandon_tag_i,
    input  logic         pass_result_valid_i,
    input  pass_result_t pass_result_i,

    output logic restore_valid_o,
    output tag_t restore_tag_o,
    output logic s_cancel_drain_o,
    output logic s_cancel_restore_o,
    input  logic s_loaded_i,
    input  tag_t s_loaded_tag_i,
    input  logic drain_done_i,
    input  logic restore_done_i,

    input logic [NUM_CTX-1:0] out_started_i,
    input logic               release_valid_i,
    input logic [  CTX_W-1:0] release_ctx_i,

    input  logic                                  perf_snapshot_i,
    input  logic                                  perf_clear_i,
    output perf_t                                 perf_o,
    output logic  [NUM_QUEUES-1:0][   PERF_W-1:0] charged_o,
    output logic  [NUM_QUEUES-1:0][DEFICIT_W-1:0] deficit_o,
    output logic  [   TOKEN_W+1:0]                tokens_o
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
      .head_reason_i      (head_reason_i),
      .head_pop_o         (head_pop_o),
      .queue_cfg_i        (queue_cfg_i),
      .code_cfg_i         (code_cfg_i),
      .sched_cfg_i        (sched_cfg_i),
      .abort_valid_i      (abort_valid_i),
      .abort_queue_i      (abort_queue_i),
      .ctx_info_o         (ctx_info),
      .code_busy_o        (code_busy_o),
      .admit_valid_o      (admit_valid_o),
      .admit_ctx_o        (admit_ctx_o),
      .admit_tbl_o        (admit_tbl_o),
      .sreq_valid_o       (sreq_valid_o),
      .sreq_ready_i       (sreq_ready_i),
      .sreq_o             (sreq_o),
      .load_cols_i        (load_cols_i),
      .load_end_valid_i   (load_end_valid_i),
      .load_end_tag_i     (load_end_tag_i),
      .load_end_reason_i  (load_end_reason_i),
      .pass_start_o       (pass_start_o),
      .pass_cmd_o         (pass_cmd_o),
      .seq_ready_i        (seq_ready_i),
      .seq_ready_next_i   (seq_ready_next_i),
      .slot_i             (slot_i),
      .give_up_i          (give_up_i),
      .abandon_valid_i    (abandon_valid_i),
      .abandon_tag_i      (abandon_tag_i),
      .pass_result_valid_i(pass_result_valid_i),
      .pass_result_i      (pass_result_i),
      .restore_valid_o    (restore_valid_o),
      .restore_tag_o      (restore_tag_o),
      .s_cancel_drain_o   (s_cancel_drain_o),
      .s_cancel_restore_o (s_cancel_restore_o),
      .s_loaded_i         (s_loaded_i),
      .s_loaded_tag_i     (s_loaded_tag_i),
      .drain_done_i       (drain_done_i),
      .restore_done_i     (restore_done_i),
      .out_started_i      (out_started_i),
      .release_valid_i    (release_valid_i),
      .release_ctx_i      (release_ctx_i),
      .perf_snapshot_i    (perf_snapshot_i),
      .perf_clear_i       (perf_clear_i),
      .perf_o             (perf_o),
      .charged_o          (charged_o),
      .deficit_o          (deficit_o),
      .tokens_o           (tokens_o)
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
