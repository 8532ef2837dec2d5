// =============================================================================
// qld_vnu_env.sv : qld_vnu as seen from the rest of the top level
// =============================================================================

module qld_vnu_env
  import qld_pkg::*;
#(
    parameter int unsigned Z     = 16,
    parameter int unsigned MSG_W = 5
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  code_cfg_t  [CODE_SLOTS-1:0]                       code_cfg_i,
    input  logic       [         Z-1:0][LLR_W-1:0]            chan_rdata_i,
    input  slot_meta_t                                        c2v_meta_i,
    input  logic       [     LANES-1:0][    Z-1:0][MSG_W-1:0] c2v_i,
    output slot_meta_t                                        v2c_meta_o,
    output logic       [     LANES-1:0][    Z-1:0][  MSG_W:0] v2c_o,
    output logic                                              hd_wr_valid_o,
    output tag_t                                              hd_wr_tag_o,
    output logic       [     COL_W-1:0]                       hd_wr_addr_o,
    output logic       [         Z-1:0]                       hd_wr_data_o,
    output logic                                              pass_flips_valid_o,
    output logic       [   COUNT_W-1:0]                       pass_flips_o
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
  slot_meta_t                             v2c_meta;
  logic       [LANES-1:0][Z-1:0][MSG_W:0] v2c;
  logic                                   hd_wr_valid;
  logic       [    Z-1:0]                 hd_wr_data;

  qld_vnu #(
      .Z    (Z),
      .MSG_W(MSG_W)
  ) u_vnu (
      .clk_i             (clk_i),
      .rst_ni            (unit_rst_n),
      .code_cfg_i        (code_cfg_i),
      .chan_rdata_i      (chan_rdata_i),
      .c2v_meta_i        (c2v_meta_i),
      .c2v_i             (c2v_i),
      .v2c_meta_o        (v2c_meta),
      .v2c_o             (v2c),
      .hd_wr_valid_o     (hd_wr_valid),
      .hd_wr_tag_o       (hd_wr_tag_o),
      .hd_wr_addr_o      (hd_wr_addr_o),
      .hd_wr_data_o      (hd_wr_data),
      .pass_flips_valid_o(pass_flips_valid_o),
      .pass_flips_o      (pass_flips_o)
  );

  // ---------------------------------------------------------------------------
  // Payloads seen only with their valid
  // ---------------------------------------------------------------------------
  // The forward rotators of qld_perm load v2c only for a valid slot, and
  // qld_ctxmem writes the hard decisions only with hd_wr_valid. Every lane is
  // compared for a valid slot, the unused ones included.
  assign v2c_meta_o    = v2c_meta;
  assign v2c_o         = v2c_meta.valid ? v2c : '0;
  assign hd_wr_valid_o = hd_wr_valid;
  assign hd_wr_data_o  = hd_wr_valid ? hd_wr_data : '0;

endmodule
