// =============================================================================
// qld_out_env.sv : qld_out as seen from the rest of the top level
// =============================================================================

module qld_out_env
  import qld_pkg::*;
#(
    parameter int unsigned Z          = 64,
    parameter int unsigned NUM_CTX    = 2,
    parameter int unsigned NUM_QUEUES = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input ctx_info_t [   NUM_CTX-1:0] ctx_info_i,
    input code_cfg_t [CODE_SLOTS-1:0] code_cfg_i,

    output logic             hd_rd_valid_o,
    output tag_t             hd_rd_tag_o,
    output logic [COL_W-1:0] hd_rd_addr_o,
    input  logic [    Z-1:0] hd_rdata_i,

    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic      [AXIS_W-1:0] m_axis_tdata_o,
    output out_user_t              m_axis_tuser_o,
    output logic                   m_axis_tlast_o,

    output logic [NUM_CTX-1:0] out_started_o,
    output logic               release_valid_o,
    output logic [  CTX_W-1:0] release_ctx_o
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
  // Context table after reset
  // ---------------------------------------------------------------------------
  // qld_sched resets its context table to FREE entries with generation 0, and
  // the table reaches qld_out straight from those registers.
  logic                    first_q;
  ctx_info_t [NUM_CTX-1:0] ctx_info;

  always_ff @(posedge clk_i or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      first_q <= 1'b1;
    end else begin
      first_q <= 1'b0;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_info[c] = ctx_info_i[c];
      if (first_q) begin
        ctx_info[c]     = '0;
        ctx_info[c].tag = '{ctx: CTX_W'(c), gen: '0};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic                   hd_rd_valid;
  tag_t                   hd_rd_tag;
  logic      [ COL_W-1:0] hd_rd_addr;
  logic                   tvalid;
  logic      [AXIS_W-1:0] tdata;
  out_user_t              tuser;
  logic                   tlast;
  logic                   release_valid;
  logic      [ CTX_W-1:0] release_ctx;

  qld_out #(
      .Z         (Z),
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (unit_rst_n),
      .ctx_info_i     (ctx_info),
      .code_cfg_i     (code_cfg_i),
      .hd_rd_valid_o  (hd_rd_valid),
      .hd_rd_tag_o    (hd_rd_tag),
      .hd_rd_addr_o   (hd_rd_addr),
      .hd_rdata_i     (hd_rdata_i),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .started_o      (out_started_o),
      .release_valid_o(release_valid),
      .release_ctx_o  (release_ctx)
  );

  // ---------------------------------------------------------------------------
  // Payloads seen only with their valid
  // ---------------------------------------------------------------------------
  // qld_ctxmem reads hd_rd_tag and hd_rd_addr only with hd_rd_valid, qld_sched
  // reads release_ctx only with release_valid, and a stream payload has no
  // meaning while its valid is low. qld_sched reads started_o in every cycle.
  assign hd_rd_valid_o   = hd_rd_valid;
  assign hd_rd_tag_o     = hd_rd_valid ? hd_rd_tag : '0;
  assign hd_rd_addr_o    = hd_rd_valid ? hd_rd_addr : '0;
  assign m_axis_tvalid_o = tvalid;
  assign m_axis_tdata_o  = tvalid ? tdata : '0;
  assign m_axis_tuser_o  = tvalid ? tuser : '0;
  assign m_axis_tlast_o  = tvalid && tlast;
  assign release_valid_o = release_valid;
  assign release_ctx_o   = release_valid ? release_ctx : '0;

endmodule
