// =============================================================================
// tb_cnu.sv : qld_cnu testbench at three builds
// =============================================================================

module tb_cnu;

  localparam int unsigned BUILDS = 3;
  localparam time PERIOD = 10ns;

  import "DPI-C" function void cnu_report(
    input int passed,
    input int failed
  );

  logic              clk;
  logic [BUILDS-1:0] done;
  int                passed[BUILDS];
  int                failed[BUILDS];

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  cnu_bench #(
      .Z       (16),
      .MSG_W   (6),
      .MAX_ROWS(8),
      .SEED    (11),
      .CYCLES  (30000)
  ) u_z16 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  cnu_bench #(
      .Z       (32),
      .MSG_W   (4),
      .MAX_ROWS(20),
      .SEED    (23),
      .CYCLES  (30000)
  ) u_z32_rows20 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  cnu_bench #(
      .Z       (32),
      .MSG_W   (5),
      .MAX_ROWS(13),
      .SEED    (37),
      .CYCLES  (30000)
  ) u_z32_rows13 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  // ---------------------------------------------------------------------------
  // Totals
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int total_passed;
    int total_failed;
    if (&done) begin
      total_passed = 0;
      total_failed = 0;
      for (int b = 0; b < BUILDS; b++) begin
        total_passed += passed[b];
        total_failed += failed[b];
      end
      cnu_report(total_passed, total_failed);
      $finish;
    end
  end

endmodule
