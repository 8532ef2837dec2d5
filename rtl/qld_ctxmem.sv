// =============================================================================
// qld_ctxmem.sv : per-context channel, sign, save and hd RAMs
// =============================================================================

`include "qld_assert.svh"

module qld_ctxmem
  import qld_pkg::*;
#(
    parameter  int unsigned Z           = 256,
    parameter  int unsigned MSG_W       = 5,
    parameter  int unsigned MAX_ROWS    = 20,
    parameter  int unsigned INDEX       = 0,
    parameter  int unsigned FLOP_BITS   = 4096,
    localparam int unsigned SAVE_CHUNKS = save_chunks(Z, MSG_W, MAX_ROWS),
    localparam int unsigned SAVE_AW     = clog2_min1(SAVE_CHUNKS)
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Owner of this context
    input logic owner_valid_i,
    input tag_t owner_i,

    // Decoder reads at issue (only the tag, pass, column and lane addresses matter)
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_meta_t                        slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [    Z-1:0][LLR_W-1:0] chan_rdata_o,
    output logic       [LANES-1:0][    Z-1:0] sign_rdata_o,

    // Sign writes at accumulate
    input logic [LANES-1:0]              sign_wr_valid_i,
    input tag_t                          sign_wr_tag_i,
    input logic [LANES-1:0][SADDR_W-1:0] sign_wr_addr_i,
    input logic [LANES-1:0][      Z-1:0] sign_wr_data_i,

    // Hard decisions
    input  logic             hd_wr_valid_i,
    input  tag_t             hd_wr_tag_i,
    input  logic [COL_W-1:0] hd_wr_addr_i,
    input  logic [    Z-1:0] hd_wr_data_i,
    input  logic             hd_rd_valid_i,
    input  tag_t             hd_rd_tag_i,
    input  logic [COL_W-1:0] hd_rd_addr_i,
    output logic [    Z-1:0] hd_rdata_o,

    // Channel writes and merges from the loader
    input  logic                              chan_wr_valid_i,
    input  tag_t                              chan_wr_tag_i,
    input  logic [      COL_W-1:0]            chan_wr_addr_i,
    input  logic                              chan_wr_merge_i,
    input  logic                              chan_wr_map_i,
    input  logic [          Z-1:0][LLR_W-1:0] chan_wr_data_i,
    input  logic [          Z-1:0]            chan_wr_soft_i,
    input  logic [LLR_ENTRIES-1:0][LLR_W-1:0] chan_wr_table_i,
    output logic                              chan_wr_ready_o,

    // Save RAM for drain and restore
    input  logic               save_wr_valid_i,
    input  tag_t               save_wr_tag_i,
    input  logic [SAVE_AW-1:0] save_wr_addr_i,
    input  logic [ SAVE_W-1:0] save_wr_data_i,
    input  logic               save_rd_valid_i,
    input  tag_t               save_rd_tag_i,
    input  logic [SAVE_AW-1:0] save_rd_addr_i,
    output logic [ SAVE_W-1:0] save_rd_data_o
);

  localparam logic [CTX_W-1:0] SELF = CTX_W'(INDEX);
  localparam int unsigned CHAN_W = Z * LLR_W;
  localparam int unsigned CHAN_AW = clog2_min1(MAX_COLS);
  localparam int unsigned CHAN_BANKS = 2;
  localparam int unsigned CHAN_BANK_DEPTH = MAX_COLS / CHAN_BANKS;
  localparam int unsigned CHAN_BANK_AW = clog2_min1(CHAN_BANK_DEPTH);
  localparam int unsigned IDX_W = $clog2(LLR_ENTRIES);
  localparam int unsigned SIGN_BANKS = 2;
  localparam int unsigned SIGN_AW = clog2_min1(SIGN_BANK_DEPTH);

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic             slot_hit;
  logic [LANES-1:0] sign_rd_hit;
  logic [LANES-1:0] sign_wr_hit;
  logic             chan_rd_hit;
  logic             chan_wr_hit;
  logic             hd_wr_hit;
  logic             hd_rd_hit;
  logic             save_wr_hit;
  logic             save_rd_hit;

  assign slot_hit    = slot_i.valid && (slot_i.tag.ctx == SELF);
  assign chan_rd_hit = slot_hit;
  assign chan_wr_hit = chan_wr_valid_i && (chan_wr_tag_i.ctx == SELF);
  assign hd_wr_hit   = hd_wr_valid_i && (hd_wr_tag_i.ctx == SELF);
  assign hd_rd_hit   = hd_rd_valid_i && (hd_rd_tag_i.ctx == SELF);
  assign save_wr_hit = save_wr_valid_i && (save_wr_tag_i.ctx == SELF);
  assign save_rd_hit = save_rd_valid_i && (save_rd_tag_i.ctx == SELF);

  // Pass 0 reads no sign word
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sign_hit
    assign sign_rd_hit[lane] = slot_hit && (slot_i.pass != '0) && slot_i.lane[lane].valid;
    assign sign_wr_hit[lane] = sign_wr_valid_i[lane] && (sign_wr_tag_i.ctx == SELF);
  end

  // ---------------------------------------------------------------------------
  // Channel RAM, even and odd columns
  // ---------------------------------------------------------------------------
  // A merge writes back in the cycle after its read, when the read data is
  // still valid, so the write-back owns its bank. The decoder read comes
  // next, and a loader request that meets either waits a cycle.
  logic                                chan_rd_bank;
  logic                                chan_op_bank;
  logic                                chan_op_go;
  logic                                merge_q;
  logic                                merge_map_q;
  tag_t                                merge_tag_q;
  logic                                merge_bank_q;
  logic [CHAN_BANK_AW-1:0]             merge_addr_q;
  logic [           Z-1:0]             merge_soft_q;
  logic [ LLR_ENTRIES-1:0][ LLR_W-1:0] merge_table_q;
  logic [           Z-1:0][ LLR_W-1:0] merge_word;
  logic [           Z-1:0][ LLR_W-1:0] merged;
  logic [  CHAN_BANKS-1:0]             chan_rd_use;
  logic [  CHAN_BANKS-1:0]             chan_wb_use;
  logic [  CHAN_BANKS-1:0]             chan_op_use;
  logic [  CHAN_BANKS-1:0][CHAN_W-1:0] chan_bank_rdata;
  logic                                chan_rd_q;
  logic                                chan_rd_bank_q;

  assign chan_rd_bank = slot_i.col[0];
  assign chan_op_bank = chan_wr_addr_i[0];

  assign chan_wr_ready_o = !(chan_wr_hit && ((chan_rd_hit && chan_rd_bank == chan_op_bank)
                                             || (merge_q && merge_bank_q == chan_op_bank)));
  assign chan_op_go = chan_wr_hit && chan_wr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q        <= 1'b0;
      merge_map_q    <= 1'b0;
      merge_tag_q    <= '0;
      merge_bank_q   <= 1'b0;
      merge_addr_q   <= '0;
      merge_soft_q   <= '0;
      merge_table_q  <= '0;
      chan_rd_q      <= 1'b0;
      chan_rd_bank_q <= 1'b0;
    end else begin
      merge_q        <= chan_op_go && chan_wr_merge_i;
      chan_rd_q      <= chan_rd_hit;
      chan_rd_bank_q <= chan_rd_bank;
      if (chan_op_go && chan_wr_merge_i) begin
        merge_map_q   <= chan_wr_map_i;
        merge_tag_q   <= chan_wr_tag_i;
        merge_bank_q  <= chan_op_bank;
        merge_addr_q  <= CHAN_BANK_AW'(chan_wr_addr_i[COL_W-1:1]);
        merge_soft_q  <= chan_wr_soft_i;
        merge_table_q <= chan_wr_table_i;
      end
    end
  end

  // Merge state holds the table index, hard bit above the soft count
  assign merge_word = chan_bank_rdata[merge_bank_q];

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic [IDX_W-1:0] index;
      index = merge_word[i][IDX_W-1:0] + IDX_W'(merge_soft_q[i]);
      merged[i] = merge_map_q ? merge_table_q[index] : LLR_W'(index);
    end
  end

  for (genvar bank = 0; bank < CHAN_BANKS; bank++) begin : g_chan_bank
    logic                    bank_en;
    logic                    bank_we;
    logic [CHAN_BANK_AW-1:0] bank_addr;
    logic [      CHAN_W-1:0] bank_wdata;

    assign chan_rd_use[bank] = chan_rd_hit && (chan_rd_bank == bank[0]);
    assign chan_wb_use[bank] = merge_q && (merge_bank_q == bank[0]);
    assign chan_op_use[bank] = chan_op_go && (chan_op_bank == bank[0]);

    assign bank_en = chan_rd_use[bank] || chan_wb_use[bank] || chan_op_use[bank];
    assign bank_we = chan_wb_use[bank] || (chan_op_use[bank] && !chan_wr_merge_i);
    assign bank_addr = chan_wb_use[bank] ? merge_addr_q :
        chan_rd_use[bank] ? CHAN_BANK_AW'(slot_i.col[COL_W-1:1]) :
        CHAN_BANK_AW'(chan_wr_addr_i[COL_W-1:1]);
    assign bank_wdata = chan_wb_use[bank] ? merged : chan_wr_data_i;

    qld_ram_sp #(
        .WORDS     (CHAN_BANK_DEPTH),
        .WIDTH     (CHAN_W),
        .HOLD_RDATA(1'b0),
        .FLOP_BITS (FLOP_BITS)
    ) u_chan_ram (
        .clk_i  (clk_i),
        .en_i   (bank_en),
        .we_i   (bank_we),
        .addr_i (bank_addr),
        .wdata_i(bank_wdata),
        .rdata_o(chan_bank_rdata[bank])
    );
  end

  assign chan_rdata_o = chan_rd_q ? chan_bank_rdata[chan_rd_bank_q] : '0;

  // ---------------------------------------------------------------------------
  // Sign RAMs, two banks per lane
  // ---------------------------------------------------------------------------
  logic [LANES-1:0]                 sign_rd_q;
  logic [LANES-1:0]                 sign_bank_q;
  logic [LANES-1:0][SIGN_BANKS-1:0] sign_rd_bank;
  logic [LANES-1:0][SIGN_BANKS-1:0] sign_wr_bank;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sign_lane
    logic [SIGN_BANKS-1:0][Z-1:0] bank_rdata;

    for (genvar bank = 0; bank < SIGN_BANKS; bank++) begin : g_bank
      logic               bank_en;
      logic [SIGN_AW-1:0] bank_addr;

      assign sign_rd_bank[lane][bank] = sign_rd_hit[lane] && (slot_i.lane[lane].saddr[0] == bank[0]);
      assign sign_wr_bank[lane][bank] = sign_wr_hit[lane] && (sign_wr_addr_i[lane][0] == bank[0]);

      // A write wins over a read of the same bank, which the code compiler
      // never allows (a_sign_bank_clash)
      assign bank_en = sign_rd_bank[lane][bank] || sign_wr_bank[lane][bank];
      assign bank_addr = sign_wr_bank[lane][bank] ?
          SIGN_AW'(sign_wr_addr_i[lane][SADDR_W-1:1]) :
          SIGN_AW'(slot_i.lane[lane].saddr[SADDR_W-1:1]);

      qld_ram_sp #(
          .WORDS     (SIGN_BANK_DEPTH),
          .WIDTH     (Z),
          .HOLD_RDATA(1'b0),
          .FLOP_BITS (FLOP_BITS)
      ) u_sign_ram (
          .clk_i  (clk_i),
          .en_i   (bank_en),
          .we_i   (sign_wr_bank[lane][bank]),
          .addr_i (bank_addr),
          .wdata_i(sign_wr_data_i[lane]),
          .rdata_o(bank_rdata[bank])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sign_rd_q[lane]   <= 1'b0;
        sign_bank_q[lane] <= 1'b0;
      end else begin
        sign_rd_q[lane] <= sign_rd_hit[lane];
        if (sign_rd_hit[lane]) begin
          sign_bank_q[lane] <= slot_i.lane[lane].saddr[0];
        end
      end
    end

    assign sign_rdata_o[lane] = !sign_rd_q[lane] ? '0 :
        sign_bank_q[lane] ? bank_rdata[1] : bank_rdata[0];
  end

  // ---------------------------------------------------------------------------
  // Hard-decision RAM
  // ---------------------------------------------------------------------------
  logic               hd_en;
  logic [CHAN_AW-1:0] hd_addr;
  logic [      Z-1:0] hd_ram_rdata;
  logic               hd_rd_q;

  assign hd_en   = hd_wr_hit || hd_rd_hit;
  assign hd_addr = hd_wr_hit ? CHAN_AW'(hd_wr_addr_i) : CHAN_AW'(hd_rd_addr_i);

  qld_ram_sp #(
      .WORDS     (MAX_COLS),
      .WIDTH     (Z),
      .HOLD_RDATA(1'b0),
      .FLOP_BITS (FLOP_BITS)
  ) u_hd_ram (
      .clk_i  (clk_i),
      .en_i   (hd_en),
      .we_i   (hd_wr_hit),
      .addr_i (hd_addr),
      .wdata_i(hd_wr_data_i),
      .rdata_o(hd_ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_rd_q <= 1'b0;
    end else begin
      hd_rd_q <= hd_rd_hit && !hd_wr_hit;
    end
  end

  assign hd_rdata_o = hd_rd_q ? hd_ram_rdata : '0;

  // ---------------------------------------------------------------------------
  // Save RAM
  // ---------------------------------------------------------------------------
  logic               save_en;
  logic [SAVE_AW-1:0] save_addr;
  logic [ SAVE_W-1:0] save_ram_rdata;
  logic               save_rd_q;

  assign save_en   = save_wr_hit || save_rd_hit;
  assign save_addr = save_wr_hit ? save_wr_addr_i : save_rd_addr_i;

  qld_ram_sp #(
      .WORDS     (SAVE_CHUNKS),
      .WIDTH     (SAVE_W),
      .HOLD_RDATA(1'b0),
      .FLOP_BITS (FLOP_BITS)
  ) u_save_ram (
      .clk_i  (clk_i),
      .en_i   (save_en),
      .we_i   (save_wr_hit),
      .addr_i (save_addr),
      .wdata_i(save_wr_data_i),
      .rdata_o(save_ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      save_rd_q <= 1'b0;
    end else begin
      save_rd_q <= save_rd_hit && !save_wr_hit;
    end
  end

  assign save_rd_data_o = save_rd_q ? save_ram_rdata : '0;

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  `QLD_ASSERT(a_slot_owner, slot_hit |-> owner_valid_i && slot_i.tag == owner_i)
  `QLD_ASSERT(a_chan_wr_owner, chan_wr_hit |-> owner_valid_i && chan_wr_tag_i == owner_i)
  `QLD_ASSERT(a_sign_wr_owner, |sign_wr_hit |-> owner_valid_i && sign_wr_tag_i == owner_i)
  `QLD_ASSERT(a_hd_wr_owner, hd_wr_hit |-> owner_valid_i && hd_wr_tag_i == owner_i)
  `QLD_ASSERT(a_hd_rd_owner, hd_rd_hit |-> owner_valid_i && hd_rd_tag_i == owner_i)
  `QLD_ASSERT(a_save_wr_owner, save_wr_hit |-> owner_valid_i && save_wr_tag_i == owner_i)
  `QLD_ASSERT(a_save_rd_owner, save_rd_hit |-> owner_valid_i && save_rd_tag_i == owner_i)

  // ---------------------------------------------------------------------------
  // Port conflicts and address ranges
  // ---------------------------------------------------------------------------
  `QLD_ASSERT(a_sign_bank_clash, (sign_rd_bank & sign_wr_bank) == '0)
  `QLD_ASSERT(a_chan_bank_clash, (chan_rd_use & chan_wb_use) == '0)
  `QLD_ASSERT(a_merge_owner, merge_q |-> owner_valid_i && merge_tag_q == owner_i)
  `QLD_ASSERT(a_hd_clash, !(hd_wr_hit && hd_rd_hit))
  `QLD_ASSERT(a_save_clash, !(save_wr_hit && save_rd_hit))
  `QLD_ASSERT(a_chan_rd_range, chan_rd_hit |-> slot_i.col < COL_W'(MAX_COLS))
  `QLD_ASSERT(a_chan_wr_range, chan_wr_hit |-> chan_wr_addr_i < COL_W'(MAX_COLS))
  `QLD_ASSERT(a_hd_range, hd_en |-> hd_addr < CHAN_AW'(MAX_COLS))
  `QLD_ASSERT(a_save_range, save_en |-> {1'b0, save_addr} < (SAVE_AW + 1)'(SAVE_CHUNKS))

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sign_check
    `QLD_ASSERT(a_sign_rd_range,
                sign_rd_hit[lane] |-> slot_i.lane[lane].saddr < SADDR_W'(MAX_LANE_CIRC))
    `QLD_ASSERT(a_sign_wr_range,
                sign_wr_hit[lane] |-> sign_wr_addr_i[lane] < SADDR_W'(MAX_LANE_CIRC))
  end

  `QLD_ASSERT_KNOWN(a_chan_wr_ready_known, chan_wr_ready_o)
  `QLD_COVER(c_chan_wr_wait, chan_wr_hit && !chan_wr_ready_o)
  `QLD_COVER(c_chan_rd_beside_wr, chan_op_go && chan_rd_hit)
  `QLD_COVER(c_merge_beside_wb, chan_op_go && chan_wr_merge_i && merge_q)

endmodule
