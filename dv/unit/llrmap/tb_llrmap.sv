// =============================================================================
// tb_llrmap.sv : qld_llrmap and channel RAM testbench at two sizes
// =============================================================================

module tb_llrmap;

  localparam int unsigned SIZES = 2;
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

  // Odd and even column counts, a code longer than one segment, and a
  // one-column code whose planes meet on one channel RAM word
  llrmap_bench #(
      .Z      (16),
      .NUM_CTX(3),
      .COLS_A (7),
      .COLS_B (20),
      .SEED   (16),
      .LOADS  (240)
  ) u_z16 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  llrmap_bench #(
      .Z      (64),
      .NUM_CTX(2),
      .COLS_A (1),
      .COLS_B (34),
      .SEED   (64),
      .LOADS  (160)
  ) u_z64 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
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

    fork
      begin
        pulse_reset(0, 3);
        pulse_reset(5000, 1);
        pulse_reset(9001, 4);
      end
    join_none

    // The benches clear done_o at time zero
    #1ns;
    fork
      wait (&done);
      begin
        repeat (200000) @(posedge clk);
        $display("llrmap: timeout");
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
    $display("llrmap: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "failures found");
    $finish;
  end

endmodule
