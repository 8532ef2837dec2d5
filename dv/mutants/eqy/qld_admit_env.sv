// =============================================================================
// qld_admit_env.sv : qld_admit as seen from the rest of qld_sched
// =============================================================================

module qld_admit_env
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

    input logic               abort_valid_i,
    input logic [QUEUE_W-1:0] abort_queue_i,

    input  logic reserve_i,
    output logic reserve_effect_o,

    input ctx_info_t [NUM_CTX-1:0] ctx_info_i,

    input logic [NUM_QUEUES-1:0] backlog_i,
    input logic [NUM_QUEUES-1:0] owed_i,
    input logic [NUM_QUEUES-1:0] at_limit_i,

    input  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] queue_ahead_i,
    output logic [   QUEUE_W-1:0]                 adm_last_o,

    output admit_t             admission_o,
    output logic               admit_valid_o,
    output logic   [CTX_W-1:0] admit_ctx_o,
    output logic   [TBL_W-1:0] admit_tbl_o,

    output logic       sreq_valid_o,
    input  logic       sreq_ready_i,
    output sense_req_t sreq_o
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
  qld_admit #(
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_admit (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n),
      .head_valid_i    (head_valid_i),
      .head_desc_i     (head_desc_i),
      .head_seq_i      (head_seq_i),
      .head_reason_i   (head_reason_i),
      .head_pop_o      (head_pop_o),
      .queue_cfg_i     (queue_cfg_i),
      .code_cfg_i      (code_cfg_i),
      .abort_valid_i   (abort_valid_i),
      .abort_queue_i   (abort_queue_i),
      .reserve_i       (reserve_i),
      .reserve_effect_o(reserve_effect_o),
      .ctx_info_i      (ctx_info_i),
      .backlog_i       (backlog_i),
      .owed_i          (owed_i),
      .at_limit_i      (at_limit_i),
      .queue_ahead_i   (queue_ahead_i),
      .adm_last_o      (adm_last_o),
      .admission_o     (admission_o),
      .admit_valid_o   (admit_valid_o),
      .admit_ctx_o     (admit_ctx_o),
      .admit_tbl_o     (admit_tbl_o),
      .sreq_valid_o    (sreq_valid_o),
      .sreq_ready_i    (sreq_ready_i),
      .sreq_o          (sreq_o)
  );

endmodule
