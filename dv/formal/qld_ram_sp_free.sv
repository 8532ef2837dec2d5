// =============================================================================
// qld_ram_sp_free.sv : RAM wrapper with free read data for proofs
// =============================================================================

module qld_ram_sp
  import qld_pkg::*;
#(
    parameter  int unsigned WORDS      = 64,
    parameter  int unsigned WIDTH      = 32,
    parameter  bit          HOLD_RDATA = 1'b1,
    parameter  int unsigned FLOP_BITS  = 4096,
    localparam int unsigned ADDR_W     = clog2_min1(WORDS)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Any value in any cycle, so a proof holds whatever the RAM returns
  (* anyseq *) logic [WIDTH-1:0] any_data;

  assign rdata_o = any_data;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, en_i, we_i, addr_i, wdata_i};

endmodule
