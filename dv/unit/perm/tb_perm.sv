// =============================================================================
// tb_perm.sv : qld_perm testbench at three lane counts
// =============================================================================

module tb_perm;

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

  perm_bench #(
      .Z    (16),
      .MSG_W(6),
      .SEED (16)
  ) u_z16 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  perm_bench #(
      .Z    (64),
      .MSG_W(4),
      .SEED (64)
  ) u_z64 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  perm_bench #(
      .Z    (256),
      .MSG_W(5),
      .SEED (256)
  ) u_z256 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  // ---------------------------------------------------------------------------
  // Resets: at start and twice in mid-traffic, changed just after a rising edge
  // ---------------------------------------------------------------------------
  task automatic pulse_reset(int unsigned after_cycles, int unsigned length);
    repeat (after_cycles) @(posedge clk);
    #1ns rst_n = 1'b0;
    repeat (length) @(posedge clk);
    #1ns rst_n = 1'b1;
  endtask

  initial begin
    int total_passed;
    int total_failed;

    pulse_reset(0, 3);
    pulse_reset(150, 1);
    pulse_reset(233, 4);

    fork
      wait (&done);
      begin
        repeat (20000) @(posedge clk);
        $display("perm: timeout");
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
    $display("perm: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "failures found");
    $finish;
  end

endmodule
