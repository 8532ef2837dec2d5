// =============================================================================
// qld_ctxmem_props.sv : context memory isolation properties
// =============================================================================

`include "qld_prop.svh"

module qld_ctxmem_props
  import qld_pkg::*;
#(
    parameter int unsigned Z     = 256,
    parameter int unsigned INDEX = 0
) (
    // Only some fields of the structured ports are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic owner_valid_i,
    input tag_t owner_i,

    input slot_meta_t                        slot_i,
    input logic       [    Z-1:0][LLR_W-1:0] chan_rdata_o,
    input logic       [LANES-1:0][    Z-1:0] sign_rdata_o,

    input logic [LANES-1:0] sign_wr_valid_i,
    input tag_t             sign_wr_tag_i,

    input logic         hd_wr_valid_i,
    input tag_t         hd_wr_tag_i,
    input logic         hd_rd_valid_i,
    input tag_t         hd_rd_tag_i,
    input logic [Z-1:0] hd_rdata_o,

    input logic chan_wr_valid_i,
    input tag_t chan_wr_tag_i,
    input logic chan_wr_merge_i,
    input logic chan_wr_ready_o,

    input logic              save_wr_valid_i,
    input tag_t              save_wr_tag_i,
    input logic              save_rd_valid_i,
    input tag_t              save_rd_tag_i,
    input logic [SAVE_W-1:0] save_rd_data_o,

    // RAM enables and the merge write-back
    input logic [      1:0]      chan_rd_use,
    input logic [      1:0]      chan_wb_use,
    input logic [      1:0]      chan_op_use,
    input logic [LANES-1:0][1:0] sign_rd_bank,
    input logic [LANES-1:0][1:0] sign_wr_bank,
    input logic                  hd_en,
    input logic                  hd_wr_hit,
    input logic                  save_en,
    input logic                  save_wr_hit,
    input logic                  merge_q,
    input tag_t                  merge_tag_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [CTX_W-1:0] SELF = CTX_W'(INDEX);

  `QLD_START_IN_RESET

  // ---------------------------------------------------------------------------
  // Accesses naming this context
  // ---------------------------------------------------------------------------
  logic             slot_self;
  logic             chan_self;
  logic             sign_self;
  logic             hd_wr_self;
  logic             hd_rd_self;
  logic             save_wr_self;
  logic             save_rd_self;
  logic [LANES-1:0] sign_rd_self;

  assign slot_self    = slot_i.valid && slot_i.tag.ctx == SELF;
  assign chan_self    = chan_wr_valid_i && chan_wr_tag_i.ctx == SELF;
  assign sign_self    = (sign_wr_valid_i != '0) && sign_wr_tag_i.ctx == SELF;
  assign hd_wr_self   = hd_wr_valid_i && hd_wr_tag_i.ctx == SELF;
  assign hd_rd_self   = hd_rd_valid_i && hd_rd_tag_i.ctx == SELF;
  assign save_wr_self = save_wr_valid_i && save_wr_tag_i.ctx == SELF;
  assign save_rd_self = save_rd_valid_i && save_rd_tag_i.ctx == SELF;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_self
    assign sign_rd_self[lane] = slot_self && slot_i.pass != '0 && slot_i.lane[lane].valid;
  end

  // ---------------------------------------------------------------------------
  // Input contract
  // ---------------------------------------------------------------------------
  // The producers name only the job that owns a context (their own checks
  // run in every simulation), and a context keeps its owner in the cycle
  // after a loader access, because a load ends only after its last beat.
  logic owner_valid_q;
  tag_t owner_q;
  logic chan_self_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
      chan_self_q   <= 1'b0;
    end else begin
      owner_valid_q <= owner_valid_i;
      owner_q       <= owner_i;
      chan_self_q   <= chan_self;
    end
  end

  `QLD_REQUIRE(m_slot_owner, !slot_self || (owner_valid_i && slot_i.tag == owner_i))
  `QLD_REQUIRE(m_chan_owner, !chan_self || (owner_valid_i && chan_wr_tag_i == owner_i))
  `QLD_REQUIRE(m_sign_owner, !sign_self || (owner_valid_i && sign_wr_tag_i == owner_i))
  `QLD_REQUIRE(m_hd_wr_owner, !hd_wr_self || (owner_valid_i && hd_wr_tag_i == owner_i))
  `QLD_REQUIRE(m_hd_rd_owner, !hd_rd_self || (owner_valid_i && hd_rd_tag_i == owner_i))
  `QLD_REQUIRE(m_save_wr_owner, !save_wr_self || (owner_valid_i && save_wr_tag_i == owner_i))
  `QLD_REQUIRE(m_save_rd_owner, !save_rd_self || (owner_valid_i && save_rd_tag_i == owner_i))
  `QLD_REQUIRE(m_owner_after_load, !chan_self_q || (owner_valid_i && owner_i == owner_q))

  // ---------------------------------------------------------------------------
  // Reads answered last cycle
  // ---------------------------------------------------------------------------
  logic             chan_read_q;
  logic [LANES-1:0] sign_read_q;
  logic             hd_read_q;
  logic             save_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_read_q <= 1'b0;
      sign_read_q <= '0;
      hd_read_q   <= 1'b0;
      save_read_q <= 1'b0;
    end else begin
      chan_read_q <= slot_self;
      sign_read_q <= sign_rd_self;
      hd_read_q   <= hd_rd_self;
      save_read_q <= save_rd_self;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Every RAM of the context is enabled only for an access that names it
  `QLD_PROVE(p_chan_read_self, chan_rd_use == '0 || slot_self)
  `QLD_PROVE(p_chan_load_self, chan_op_use == '0 || chan_self)
  `QLD_PROVE(p_chan_merge_self, chan_wb_use == '0 || (merge_q && merge_tag_q.ctx == SELF))
  `QLD_PROVE(p_hd_self, !hd_en || hd_wr_self || hd_rd_self)
  `QLD_PROVE(p_hd_write_self, !hd_wr_hit || hd_wr_self)
  `QLD_PROVE(p_save_self, !save_en || save_wr_self || save_rd_self)
  `QLD_PROVE(p_save_write_self, !save_wr_hit || save_wr_self)

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sign
    `QLD_PROVE(p_sign_read_self, sign_rd_bank[lane] == '0 || sign_rd_self[lane])
    `QLD_PROVE(p_sign_write_self,
               sign_wr_bank[lane] == '0 || (sign_wr_valid_i[lane] && sign_wr_tag_i.ctx == SELF))
    `QLD_PROVE(p_sign_data_own, sign_read_q[lane] || sign_rdata_o[lane] == '0)
  end

  // Every write lands in the memory of the job that owns the context
  `QLD_PROVE(p_merge_owner, !merge_q || (owner_valid_i && merge_tag_q == owner_i))
  `QLD_PROVE(p_load_write_owner,
             chan_op_use == '0 || chan_wr_merge_i || (owner_valid_i && chan_wr_tag_i == owner_i))

  // Read data leaves the context only for its own read of the cycle before
  `QLD_PROVE(p_chan_data_own, chan_read_q || chan_rdata_o == '0)
  `QLD_PROVE(p_hd_data_own, hd_read_q || hd_rdata_o == '0)
  `QLD_PROVE(p_save_data_own, save_read_q || save_rd_data_o == '0)

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  `QLD_REACH(r_merge_beside_read, merge_q && slot_self)
  `QLD_REACH(r_load_waits, chan_self && !chan_wr_ready_o)
  `QLD_REACH(r_other_context, slot_i.valid && !slot_self && chan_self && chan_wr_ready_o)
  `QLD_REACH(r_owner_change, owner_valid_q && owner_valid_i && owner_i != owner_q && chan_read_q)
  `QLD_REACH(r_sign_read, sign_read_q != '0 && sign_rdata_o != '0)

endmodule

bind qld_ctxmem qld_ctxmem_props #(
    .Z    (Z),
    .INDEX(INDEX)
) u_ctxmem_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .owner_valid_i  (owner_valid_i),
    .owner_i        (owner_i),
    .slot_i         (slot_i),
    .chan_rdata_o   (chan_rdata_o),
    .sign_rdata_o   (sign_rdata_o),
    .sign_wr_valid_i(sign_wr_valid_i),
    .sign_wr_tag_i  (sign_wr_tag_i),
    .hd_wr_valid_i  (hd_wr_valid_i),
    .hd_wr_tag_i    (hd_wr_tag_i),
    .hd_rd_valid_i  (hd_rd_valid_i),
    .hd_rd_tag_i    (hd_rd_tag_i),
    .hd_rdata_o     (hd_rdata_o),
    .chan_wr_valid_i(chan_wr_valid_i),
    .chan_wr_tag_i  (chan_wr_tag_i),
    .chan_wr_merge_i(chan_wr_merge_i),
    .chan_wr_ready_o(chan_wr_ready_o),
    .save_wr_valid_i(save_wr_valid_i),
    .save_wr_tag_i  (save_wr_tag_i),
    .save_rd_valid_i(save_rd_valid_i),
    .save_rd_tag_i  (save_rd_tag_i),
    .save_rd_data_o (save_rd_data_o),
    .chan_rd_use    (chan_rd_use),
    .chan_wb_use    (chan_wb_use),
    .chan_op_use    (chan_op_use),
    .sign_rd_bank   (sign_rd_bank),
    .sign_wr_bank   (sign_wr_bank),
    .hd_en          (hd_en),
    .hd_wr_hit      (hd_wr_hit),
    .save_en        (save_en),
    .save_wr_hit    (save_wr_hit),
    .merge_q        (merge_q),
    .merge_tag_q    (merge_tag_q)
);
