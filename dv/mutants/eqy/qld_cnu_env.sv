// =============================================================================
// qld_cnu_env.sv : qld_cnu as seen from the rest of the top level
// =============================================================================

module qld_cnu_env
  import qld_pkg::*;
#(
    parameter  int unsigned Z        = 16,
    parameter  int unsigned MSG_W    = 5,
    parameter  int unsigned MAX_ROWS = 8,
    localparam int unsigned SAVE_AW  = clog2_min1(save_chunks(Z, MSG_W, MAX_ROWS))
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  code_cfg_t    [CODE_SLOTS-1:0]                         code_cfg_i,
    input  logic                                                  f_load_i,
    input  fsrc_e                                                 f_src_i,
    input  slot_meta_t                                            slot_i,
    input  logic         [     LANES-1:0][      Z-1:0]            sign_rdata_i,
    output slot_meta_t                                            c2v_meta_o,
    output logic         [     LANES-1:0][      Z-1:0][MSG_W-1:0] c2v_o,
    input  slot_meta_t                                            acc_meta_i,
    input  logic         [     LANES-1:0][      Z-1:0][  MSG_W:0] acc_data_i,
    output logic         [     LANES-1:0]                         sign_wr_valid_o,
    output tag_t                                                  sign_wr_tag_o,
    output logic         [     LANES-1:0][SADDR_W-1:0]            sign_wr_addr_o,
    output logic         [     LANES-1:0][      Z-1:0]            sign_wr_data_o,
    input  logic                                                  pass_flips_valid_i,
    input  logic         [   COUNT_W-1:0]                         pass_flips_i,
    output logic                                                  pass_result_valid_o,
    output pass_result_t                                          pass_result_o,
    input  logic                                                  restore_valid_i,
    input  tag_t                                                  restore_tag_i,
    input  logic                                                  s_cancel_drain_i,
    input  logic                                                  s_cancel_restore_i,
    output logic                                                  s_loaded_o,
    output tag_t                                                  s_loaded_tag_o,
    output logic                                                  drain_done_o,
    output logic                                                  restore_done_o,
    output logic                                                  save_wr_valid_o,
    output tag_t                                                  save_wr_tag_o,
    output logic         [   SAVE_AW-1:0]                         save_wr_addr_o,
    output logic         [    SAVE_W-1:0]                         save_wr_data_o,
    output logic                                                  save_rd_valid_o,
    output tag_t                                                  save_rd_tag_o,
    output logic         [   SAVE_AW-1:0]                         save_rd_addr_o,
    input  logic         [    SAVE_W-1:0]                         save_rd_data_i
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
  // Accumulate metadata after reset
  // ---------------------------------------------------------------------------
  // acc_meta_i comes from the forward metadata registers of qld_perm, which
  // reset to zero, so it carries no slot in the first cycle after reset.
  logic       first_q;
  slot_meta_t acc_meta;

  always_ff @(posedge clk_i or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      first_q <= 1'b1;
    end else begin
      first_q <= 1'b0;
    end
  end

  assign acc_meta = first_q ? '0 : acc_meta_i;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  qld_cnu #(
      .Z       (Z),
      .MSG_W   (MSG_W),
      .MAX_ROWS(MAX_ROWS)
  ) u_cnu (
      .clk_i              (clk_i),
      .rst_ni             (unit_rst_n),
      .code_cfg_i         (code_cfg_i),
      .f_load_i           (f_load_i),
      .f_src_i            (f_src_i),
      .slot_i             (slot_i),
      .sign_rdata_i       (sign_rdata_i),
      .c2v_meta_o         (c2v_meta_o),
      .c2v_o              (c2v_o),
      .acc_meta_i         (acc_meta),
      .acc_data_i         (acc_data_i),
      .sign_wr_valid_o    (sign_wr_valid_o),
      .sign_wr_tag_o      (sign_wr_tag_o),
      .sign_wr_addr_o     (sign_wr_addr_o),
      .sign_wr_data_o     (sign_wr_data_o),
      .pass_flips_valid_i (pass_flips_valid_i),
      .pass_flips_i       (pass_flips_i),
      .pass_result_valid_o(pass_result_valid_o),
      .pass_result_o      (pass_result_o),
      .restore_valid_i    (restore_valid_i),
      .restore_tag_i      (restore_tag_i),
      .s_cancel_drain_i   (s_cancel_drain_i),
      .s_cancel_restore_i (s_cancel_restore_i),
      .s_loaded_o         (s_loaded_o),
      .s_loaded_tag_o     (s_loaded_tag_o),
      .drain_done_o       (drain_done_o),
      .restore_done_o     (restore_done_o),
      .save_wr_valid_o    (save_wr_valid_o),
      .save_wr_tag_o      (save_wr_tag_o),
      .save_wr_addr_o     (save_wr_addr_o),
      .save_wr_data_o     (save_wr_data_o),
      .save_rd_valid_o    (save_rd_valid_o),
      .save_rd_tag_o      (save_rd_tag_o),
      .save_rd_addr_o     (save_rd_addr_o),
      .save_rd_data_i     (save_rd_data_i)
  );

endmodule
