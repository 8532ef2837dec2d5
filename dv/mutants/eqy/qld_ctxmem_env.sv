// =============================================================================
// qld_ctxmem_env.sv : qld_ctxmem as seen from the rest of the top level
// =============================================================================

module qld_ctxmem_env
  import qld_pkg::*;
#(
    parameter  int unsigned Z        = 64,
    parameter  int unsigned MSG_W    = 4,
    parameter  int unsigned MAX_ROWS = 20,
    localparam int unsigned SAVE_AW  = clog2_min1(save_chunks(Z, MSG_W, MAX_ROWS))
) (
    input logic clk_i,
    input logic rst_ni,

    input logic owner_valid_i,
    input tag_t owner_i,

    input  slot_meta_t                        slot_i,
    output logic       [    Z-1:0][LLR_W-1:0] chan_rdata_o,
    output logic       [LANES-1:0][    Z-1:0] sign_rdata_o,

    input logic [LANES-1:0]              sign_wr_valid_i,
    input tag_t                          sign_wr_tag_i,
    input logic [LANES-1:0][SADDR_W-1:0] sign_wr_addr_i,
    input logic [LANES-1:0][      Z-1:0] sign_wr_data_i,

    input  logic             hd_wr_valid_i,
    input  tag_t             hd_wr_tag_i,
    input  logic [COL_W-1:0] hd_wr_addr_i,
    input  logic [    Z-1:0] hd_wr_data_i,
    input  logic             hd_rd_valid_i,
    input  tag_t             hd_rd_tag_i,
    input  logic [COL_W-1:0] hd_rd_addr_i,
    output logic [    Z-1:0] hd_rdata_o,

    input  logic                              chan_wr_valid_i,
    input  tag_t                              chan_wr_tag_i,
    input  logic [      COL_W-1:0]            chan_wr_addr_i,
    input  logic                              chan_wr_merge_i,
    input  logic                              chan_wr_map_i,
    input  logic [          Z-1:0][LLR_W-1:0] chan_wr_data_i,
    input  logic [          Z-1:0]            chan_wr_soft_i,
    input  logic [LLR_ENTRIES-1:0][LLR_W-1:0] chan_wr_table_i,
    output logic                              chan_wr_ready_o,

    input  logic               save_wr_valid_i,
    input  tag_t               save_wr_tag_i,
    input  logic [SAVE_AW-1:0] save_wr_addr_i,
    input  logic [ SAVE_W-1:0] save_wr_data_i,
    input  logic               save_rd_valid_i,
    input  tag_t               save_rd_tag_i,
    input  logic [SAVE_AW-1:0] save_rd_addr_i,
    output logic [ SAVE_W-1:0] save_rd_data_o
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
  logic [SAVE_W-1:0] save_rd_data;

  qld_ctxmem #(
      .Z       (Z),
      .MSG_W   (MSG_W),
      .MAX_ROWS(MAX_ROWS),
      .INDEX   (0)
  ) u_mem (
      .clk_i          (clk_i),
      .rst_ni         (unit_rst_n),
      .owner_valid_i  (owner_valid_i),
      .owner_i        (owner_i),
      .slot_i         (slot_i),
      .chan_rdata_o   (chan_rdata_o),
      .sign_rdata_o   (sign_rdata_o),
      .sign_wr_valid_i(sign_wr_valid_i),
      .sign_wr_tag_i  (sign_wr_tag_i),
      .sign_wr_addr_i (sign_wr_addr_i),
      .sign_wr_data_i (sign_wr_data_i),
      .hd_wr_valid_i  (hd_wr_valid_i),
      .hd_wr_tag_i    (hd_wr_tag_i),
      .hd_wr_addr_i   (hd_wr_addr_i),
      .hd_wr_data_i   (hd_wr_data_i),
      .hd_rd_valid_i  (hd_rd_valid_i),
      .hd_rd_tag_i    (hd_rd_tag_i),
      .hd_rd_addr_i   (hd_rd_addr_i),
      .hd_rdata_o     (hd_rdata_o),
      .chan_wr_valid_i(chan_wr_valid_i),
      .chan_wr_tag_i  (chan_wr_tag_i),
      .chan_wr_addr_i (chan_wr_addr_i),
      .chan_wr_merge_i(chan_wr_merge_i),
      .chan_wr_map_i  (chan_wr_map_i),
      .chan_wr_data_i (chan_wr_data_i),
      .chan_wr_soft_i (chan_wr_soft_i),
      .chan_wr_table_i(chan_wr_table_i),
      .chan_wr_ready_o(chan_wr_ready_o),
      .save_wr_valid_i(save_wr_valid_i),
      .save_wr_tag_i  (save_wr_tag_i),
      .save_wr_addr_i (save_wr_addr_i),
      .save_wr_data_i (save_wr_data_i),
      .save_rd_valid_i(save_rd_valid_i),
      .save_rd_tag_i  (save_rd_tag_i),
      .save_rd_addr_i (save_rd_addr_i),
      .save_rd_data_o (save_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Save read data as qld_cnu samples it
  // ---------------------------------------------------------------------------
  // qld_cnu takes the ORed save read data of every context only in the cycle
  // after its own read request (restore_fill_q, reset to 0).
  logic fill_q;

  always_ff @(posedge clk_i or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      fill_q <= 1'b0;
    end else begin
      fill_q <= save_rd_valid_i;
    end
  end

  assign save_rd_data_o = fill_q ? save_rd_data : '0;

endmodule
