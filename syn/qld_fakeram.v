// =============================================================================
// qld_fakeram.v : fakeram7 models for gate-level simulation
// =============================================================================

// Output data is X except in the cycle after a read. An unknown enable, write
// enable or address corrupts what it could have written, so X on these pins
// cannot pass unseen.
module qld_fakeram_model #(
    parameter WORDS  = 64,
    parameter BITS   = 32,
    parameter ADDR_W = 6
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [  BITS-1:0] wd_in,
    output reg [  BITS-1:0] rd_out
);

  reg     [BITS-1:0] mem  [0:WORDS-1];
  integer            word;

  always @(posedge clk) begin
    rd_out <= {BITS{1'bx}};

    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          mem[word] <= {BITS{1'bx}};
        end
      end else if (ce_in === 1'b1 && we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end else begin
        mem[addr_in] <= {BITS{1'bx}};
      end
    end

    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  qld_fakeram_model #(
      .WORDS (64),
      .BITS  (256),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  qld_fakeram_model #(
      .WORDS (256),
      .BITS  (256),
      .ADDR_W(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);

  qld_fakeram_model #(
      .WORDS (2048),
      .BITS  (39),
      .ADDR_W(11)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [31:0] wd_in,
    output [31:0] rd_out
);

  qld_fakeram_model #(
      .WORDS (256),
      .BITS  (32),
      .ADDR_W(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x34 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [33:0] wd_in,
    output [33:0] rd_out
);

  qld_fakeram_model #(
      .WORDS (256),
      .BITS  (34),
      .ADDR_W(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 6:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  qld_fakeram_model #(
      .WORDS (128),
      .BITS  (64),
      .ADDR_W(7)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x21 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 5:0] addr_in,
    input  [20:0] wd_in,
    output [20:0] rd_out
);

  qld_fakeram_model #(
      .WORDS (64),
      .BITS  (21),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x25 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 5:0] addr_in,
    input  [24:0] wd_in,
    output [24:0] rd_out
);

  qld_fakeram_model #(
      .WORDS (64),
      .BITS  (25),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x28 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 5:0] addr_in,
    input  [27:0] wd_in,
    output [27:0] rd_out
);

  qld_fakeram_model #(
      .WORDS (64),
      .BITS  (28),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
