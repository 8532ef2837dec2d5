// =============================================================================
// tb_intake.sv : qld_intake testbench at two builds
// =============================================================================

module tb_intake;

  localparam int unsigned BUILDS = 2;
  localparam time PERIOD = 10ns;

  logic              clk;
  logic [BUILDS-1:0] done;
  int                passed[BUILDS];
  int                failed[BUILDS];

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  // Sixteen queues, so every queue number is built
  intake_bench #(
      .NUM_QUEUES(16),
      .NUM_CTX   (4),
      .MSG_W     (5),
      .SEED      (17),
      .CYCLES    (30000)
  ) u_q16 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  // Four queues, so descriptors for queues 4 to 15 are dropped
  intake_bench #(
      .NUM_QUEUES(4),
      .NUM_CTX   (2),
      .MSG_W     (4),
      .SEED      (29),
      .CYCLES    (30000)
  ) u_q4 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  initial begin
    int total_passed;
    int total_failed;

    // The counts are read a cycle after the last done bit, because the ports
    // of a bench can settle after that bit in the same time step
    wait (&done);
    @(posedge clk);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < int'(BUILDS); i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("intake: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "failures found");
    $finish;
  end

endmodule
