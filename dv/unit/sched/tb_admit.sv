// =============================================================================
// tb_admit.sv : qld_admit testbench at two builds
// =============================================================================

module tb_admit;

  localparam time PERIOD = 10ns;

  logic       clk;
  logic       rst_ni;
  logic [1:0] done;
  int         passed [2];
  int         failed [2];

  initial begin
    clk = 1'b0;
    rst_ni = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  admit_bench #(
      .NUM_CTX   (4),
      .NUM_QUEUES(8),
      .SEED      (606),
      .TRIALS    (3000),
      .DIRECTED  (1'b1)
  ) u_ctx4 (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  admit_bench #(
      .NUM_CTX   (2),
      .NUM_QUEUES(8),
      .SEED      (707),
      .TRIALS    (2000),
      .DIRECTED  (1'b1)
  ) u_ctx2 (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  initial begin
    repeat (4) @(posedge clk);
    #1ns rst_ni = 1'b1;
    // The counts are read a cycle after the last done bit, because the ports
    // of a bench can settle after that bit in the same time step
    wait (&done);
    @(posedge clk);
    $display("admit: %0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1]);
    if (failed[0] + failed[1] != 0) $fatal(1, "failures found");
    $finish;
  end

endmodule
