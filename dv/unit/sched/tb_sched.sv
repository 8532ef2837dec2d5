// =============================================================================
// tb_sched.sv : qld_sched testbench at four builds
// =============================================================================

module tb_sched;

  localparam int unsigned BUILDS = 5;
  localparam time PERIOD = 10ns;
  localparam int TIMEOUT = 200000;

  logic              clk;
  logic              rst_ni;
  logic [BUILDS-1:0] done;
  int                passed [BUILDS];
  int                failed [BUILDS];
  int                abort_seen[BUILDS][10];
  int                tier_seen [BUILDS][ 4];

  initial begin
    clk = 1'b0;
    rst_ni = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  // Four contexts, one latency queue, a bucket that runs dry and stops
  // refilling now and then, aborts
  sched_bench #(
      .NUM_CTX     (4),
      .NUM_QUEUES  (6),
      .SEED        (101),
      .CYCLES      (40000),
      .LATENCY_MASK('h20),
      .QUANTUM     (8),
      .RATE        (48),
      .DEPTH       (40),
      .SECOND_RATE (0),
      .RATE_PERIOD (1733),
      .CHUNKS      (6),
      .PAUSE_PCT   (3),
      .ARRIVE_PPM  (4000),
      .STALL       (2),
      .SOFT_PCT    (30),
      .BAD_PPM     (30000),
      .FAIL_PPM    (100000),
      .ABORT_PPM   (300)
  ) u_ctx4 (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .done_o      (done[0]),
      .passed_o    (passed[0]),
      .failed_o    (failed[0]),
      .abort_seen_o(abort_seen[0]),
      .tier_seen_o (tier_seen[0])
  );

  // Two contexts, empty bucket, drains longer than a pass
  sched_bench #(
      .NUM_CTX     (2),
      .NUM_QUEUES  (4),
      .SEED        (202),
      .CYCLES      (40000),
      .LATENCY_MASK('h8),
      .QUANTUM     (4),
      .RATE        (0),
      .DEPTH       (0),
      .CHUNKS      (20),
      .PAUSE_PCT   (2),
      .ARRIVE_PPM  (3000),
      .STALL       (0),
      .SOFT_PCT    (20),
      .BAD_PPM     (20000),
      .FAIL_PPM    (60000),
      .ABORT_PPM   (200)
  ) u_ctx2 (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .done_o      (done[1]),
      .passed_o    (passed[1]),
      .failed_o    (failed[1]),
      .abort_seen_o(abort_seen[1]),
      .tier_seen_o (tier_seen[1])
  );

  // Eight contexts and sixteen queues, two of them latency class, no aborts,
  // a slower bucket rate at times and a deeper bucket halfway
  sched_bench #(
      .NUM_CTX     (8),
      .NUM_QUEUES  (16),
      .SEED        (303),
      .CYCLES      (40000),
      .LATENCY_MASK('hC000),
      .QUANTUM     (16),
      .RATE        (128),
      .DEPTH       (100),
      .SECOND_RATE (20),
      .RATE_PERIOD (2311),
      .SECOND_DEPTH(160),
      .CHUNKS      (10),
      .PAUSE_PCT   (2),
      .ARRIVE_PPM  (2000),
      .STALL       (3),
      .SOFT_PCT    (30),
      .BAD_PPM     (20000),
      .FAIL_PPM    (80000),
      .ABORT_PPM   (0)
  ) u_ctx8 (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .done_o      (done[2]),
      .passed_o    (passed[2]),
      .failed_o    (failed[2]),
      .abort_seen_o(abort_seen[2]),
      .tier_seen_o (tier_seen[2])
  );

  // Three contexts and seven queues, a bucket that is mostly full, and
  // quantum 2
  sched_bench #(
      .NUM_CTX     (3),
      .NUM_QUEUES  (7),
      .SEED        (404),
      .CYCLES      (40000),
      .LATENCY_MASK('h1),
      .QUANTUM     (2),
      .RATE        (300),
      .DEPTH       (20),
      .SECOND_RATE (37),
      .RATE_PERIOD (997),
      .CHUNKS      (4),
      .PAUSE_PCT   (4),
      .ARRIVE_PPM  (3000),
      .STALL       (1),
      .SOFT_PCT    (40),
      .BAD_PPM     (20000),
      .FAIL_PPM    (100000),
      .ABORT_PPM   (300)
  ) u_ctx3 (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .done_o      (done[3]),
      .passed_o    (passed[3]),
      .failed_o    (failed[3]),
      .abort_seen_o(abort_seen[3]),
      .tier_seen_o (tier_seen[3])
  );

  // Long codes with no latency queue, for held passes: code slot 0 may hold
  // (130 >= 9 x 14) and code slot 1 may not (130 < 9 x 15)
  sched_bench #(
      .NUM_CTX     (3),
      .NUM_QUEUES  (4),
      .SEED        (505),
      .CYCLES      (20000),
      .LATENCY_MASK('h0),
      .QUANTUM     (64),
      .CREDIT_LIMIT(640),
      .DEBT_LIMIT  (1280),
      .GRACE       (2048),
      .RATE        (0),
      .DEPTH       (0),
      .CHUNKS      (6),
      .PAUSE_PCT   (1),
      .ARRIVE_PPM  (600),
      .STALL       (0),
      .SOFT_PCT    (0),
      .BAD_PPM     (0),
      .FAIL_PPM    (0),
      .ABORT_PPM   (0),
      .SLOTS0      (130),
      .SLOTS1      (130),
      .HOLD0       (0),
      .HOLD1       (1),
      .EVERY_CASE  (1'b0)
  ) u_long (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .done_o      (done[4]),
      .passed_o    (passed[4]),
      .failed_o    (failed[4]),
      .abort_seen_o(abort_seen[4]),
      .tier_seen_o (tier_seen[4])
  );

  initial begin
    int total_passed;
    int total_failed;

    repeat (4) @(posedge clk);
    #1ns rst_ni = 1'b1;

    fork
      wait (&done);
      begin
        repeat (TIMEOUT) @(posedge clk);
        $display("sched: timeout");
      end
    join_any
    // The counts are read a cycle after the last done bit, because the ports
    // of a bench can settle after that bit in the same time step
    @(posedge clk);

    total_passed = 0;
    total_failed = (&done) ? 0 : 1;
    for (int i = 0; i < int'(BUILDS); i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end

    // Every abort case is reached by some build: queued, admitted, loading,
    // ready, staged, draining, restoring, in flight, done and sending
    for (int k = 0; k < 10; k++) begin
      int seen;
      seen = 0;
      for (int i = 0; i < int'(BUILDS); i++) seen += abort_seen[i][k];
      if (seen == 0) begin
        $display("sched: abort case %0d never reached", k);
        total_failed++;
      end
    end
    // Every admission tier is reached by some build, and so is a held pass
    for (int k = 0; k < 4; k++) begin
      int seen;
      seen = 0;
      for (int i = 0; i < int'(BUILDS); i++) seen += tier_seen[i][k];
      if (seen == 0) begin
        $display("sched: tier case %0d never reached", k);
        total_failed++;
      end
    end
    $display("sched: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "failures found");
    $finish;
  end

endmodule
