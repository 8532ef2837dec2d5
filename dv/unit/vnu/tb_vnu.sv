// =============================================================================
// tb_vnu.sv : qld_vnu testbench at three sizes
// =============================================================================

module tb_vnu;

  localparam int unsigned SIZES = 3;
  localparam time PERIOD = 10ns;

  logic             clk;
  logic             rst_n;
  logic [SIZES-1:0] done;
  int               passed[SIZES];
  int               failed[SIZES];

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  // Limits above the field width check that the unused bits are ignored
  vnu_bench #(
      .Z     (16),
      .MSG_W (6),
      .SEED  (16),
      .LIMIT0(5'd31),
      .LIMIT1(5'd9)
  ) u_z16 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  vnu_bench #(
      .Z     (64),
      .MSG_W (4),
      .SEED  (64),
      .LIMIT0(5'h1d),
      .LIMIT1(5'd0)
  ) u_z64 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  vnu_bench #(
      .Z     (256),
      .MSG_W (5),
      .SEED  (256),
      .LIMIT0(5'd15),
      .LIMIT1(5'h16)
  ) u_z256 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  initial begin
    int total_passed;
    int total_failed;

    repeat (3) @(posedge clk);
    #1ns rst_n = 1'b1;

    fork
      wait (&done);
      begin
        repeat (20000) @(posedge clk);
        $display("vnu: timeout");
      end
    join_any
    // The counts are read a cycle after the last done bit, because the ports
    // of a bench can settle after that bit in the same time step
    @(posedge clk);

    total_passed = 0;
    total_failed = (&done) ? 0 : 1;
    for (int i = 0; i < int'(SIZES); i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("vnu: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "failures found");
    $finish;
  end

endmodule
