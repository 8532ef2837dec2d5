// =============================================================================
// qld_ram_sp.sv : one-port RAM wrapper
// =============================================================================

module qld_ram_sp
  import qld_pkg::*;
#(
    parameter  int unsigned WORDS       = 64,
    parameter  int unsigned WIDTH       = 32,
    // With HOLD_RDATA clear, rdata_o is defined only in the cycle after a read.
    // The behavioural array always holds, so only the macro branch reads it.
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          HOLD_RDATA  = 1'b1,
    /* verilator lint_on UNUSEDPARAM */
    // Largest array kept in flops, at most the flow's limit of 4,096 bits
    parameter  int unsigned FLOP_BITS   = 4096,
    // A macro shape (words x bits) given here is used in place of the one
    // chosen by area. 0 leaves the choice to the wrapper.
    /* verilator lint_off UNUSEDPARAM */
    parameter  int unsigned MACRO_WORDS = 0,
    parameter  int unsigned MACRO_BITS  = 0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W      = clog2_min1(WORDS)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  if (FLOP_BITS > 4096) begin : g_flop_bits_check
    $error("qld_ram_sp: FLOP_BITS above the flow's 4,096-bit array limit");
  end

`ifdef SYNTHESIS
  // A FLOP_BITS below 4,096 moves only arrays of at least MACRO_MIN_WORDS
  // words into macros. A shallower array would fill a few words of every
  // tile, so it stays in flops.
  localparam int unsigned MACRO_MIN_WORDS = 32;
  localparam bit USE_MACRO = ((WORDS * WIDTH) > 4096) ||
      ((WORDS * WIDTH) > FLOP_BITS && WORDS >= MACRO_MIN_WORDS);

  // ---------------------------------------------------------------------------
  // Macro shape choice
  // ---------------------------------------------------------------------------
  // Shapes are compared by layout area including the 2 um placement halo on
  // each side (LEF sizes in units of 10 nm). Bit count alone would pick dozens
  // of small macros, whose halos cost more than the bits they save.
  // Shape order: 64x256, 256x256, 2048x39, 256x32, 256x34, 128x64, 64x21,
  // 64x25, 64x28.
  localparam longint unsigned HALO = 400;
  localparam int unsigned SHAPES = 9;

  function automatic int unsigned shape_words(int unsigned shape);
    case (shape)
      0:       return 64;
      1:       return 256;
      2:       return 2048;
      3:       return 256;
      4:       return 256;
      5:       return 128;
      6:       return 64;
      7:       return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_bits(int unsigned shape);
    case (shape)
      0:       return 256;
      1:       return 256;
      2:       return 39;
      3:       return 32;
      4:       return 34;
      5:       return 64;
      6:       return 21;
      7:       return 25;
      default: return 28;
    endcase
  endfunction

  function automatic longint unsigned shape_area(int unsigned shape);
    case (shape)
      0:       return (64'd3325 + HALO) * (64'd4680 + HALO);
      1:       return (64'd3325 + HALO) * (64'd8400 + HALO);
      2:       return (64'd2033 + HALO) * (64'd16660 + HALO);
      3:       return (64'd836 + HALO) * (64'd4200 + HALO);
      4:       return (64'd893 + HALO) * (64'd4200 + HALO);
      5:       return (64'd1672 + HALO) * (64'd2160 + HALO);
      6:       return (64'd551 + HALO) * (64'd1120 + HALO);
      7:       return (64'd1311 + HALO) * (64'd600 + HALO);
      default: return (64'd1463 + HALO) * (64'd600 + HALO);
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned shape);
    return ((WORDS + shape_words(shape) - 1) / shape_words(shape)) *
        ((WIDTH + shape_bits(shape) - 1) / shape_bits(shape));
  endfunction

  function automatic int unsigned pick_shape();
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned area;
    best      = 0;
    best_area = shape_area(0) * tile_count(0);
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      area = shape_area(shape) * tile_count(shape);
      if (area < best_area || (area == best_area && tile_count(shape) < tile_count(best))) begin
        best      = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int unsigned named_shape();
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      if (shape_words(shape) == MACRO_WORDS && shape_bits(shape) == MACRO_BITS) begin
        return shape;
      end
    end
    return SHAPES;
  endfunction

  localparam int unsigned SHAPE = (MACRO_WORDS == 0) ? pick_shape() : named_shape();
  localparam int unsigned TILE_WORDS = shape_words(SHAPE);
  localparam int unsigned TILE_BITS = shape_bits(SHAPE);
  localparam int unsigned TILE_AW = $clog2(TILE_WORDS);
  localparam int unsigned ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
  localparam int unsigned COLS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam int unsigned ROW_SEL_W = (ROWS <= 2) ? 1 : $clog2(ROWS);
  localparam int unsigned EXT_AW = TILE_AW + ROW_SEL_W;
  localparam int unsigned PAD_W = COLS * TILE_BITS;

  if (USE_MACRO && SHAPE == SHAPES) begin : g_shape_check
    $error("qld_ram_sp: MACRO_WORDS x MACRO_BITS is not a fakeram7 shape");
  end
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flop

    // -------------------------------------------------------------------------
    // Register array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_q[WORDS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

`ifdef SYNTHESIS
  if (USE_MACRO) begin : g_macro

    // -------------------------------------------------------------------------
    // Address split
    // -------------------------------------------------------------------------
    logic [   EXT_AW-1:0]            addr_ext;
    logic [  TILE_AW-1:0]            tile_addr;
    logic [ROW_SEL_W-1:0]            row_sel;
    logic [ROW_SEL_W-1:0]            row_q;
    logic                            read_q;
    logic [    PAD_W-1:0]            wdata_pad;
    logic [     ROWS-1:0][PAD_W-1:0] tile_rdata;
    logic [    PAD_W-1:0]            macro_rdata;

    assign addr_ext  = EXT_AW'(addr_i);
    assign tile_addr = addr_ext[TILE_AW-1:0];
    assign row_sel   = (ROWS > 1) ? addr_ext[EXT_AW-1:TILE_AW] : '0;
    assign wdata_pad = PAD_W'(wdata_i);

    // No reset reaches the wrapper, so read_q steers data only
    always_ff @(posedge clk_i) begin
      read_q <= en_i && !we_i;
      if (en_i && !we_i) begin
        row_q <= row_sel;
      end
    end

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_en;
      assign tile_en = en_i && (row_sel == ROW_SEL_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_BITS-1:0] tile_wdata;
        logic [TILE_BITS-1:0] tile_out;
        assign tile_wdata = wdata_pad[col*TILE_BITS+:TILE_BITS];
        assign tile_rdata[row][col*TILE_BITS+:TILE_BITS] = tile_out;

        case (SHAPE)
          0: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
          8: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_out)
            );
          end
        endcase
      end
    end

    // -------------------------------------------------------------------------
    // Read data
    // -------------------------------------------------------------------------
    assign macro_rdata = tile_rdata[row_q];

    if (HOLD_RDATA) begin : g_hold
      // A macro output changes on a write and is undefined while deselected,
      // so the last read word is kept in flops.
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk_i) begin
        if (read_q) begin
          hold_q <= macro_rdata[WIDTH-1:0];
        end
      end

      assign rdata_o = read_q ? macro_rdata[WIDTH-1:0] : hold_q;
    end else begin : g_direct
      assign rdata_o = macro_rdata[WIDTH-1:0];
    end

  end
`endif

endmodule
