// =============================================================================
// perm_bench.sv : random rotation checks for one qld_perm size
// =============================================================================

module perm_bench
  import qld_pkg::*;
#(
    parameter int unsigned Z      = 256,
    parameter int unsigned MSG_W  = 5,
    parameter longint      SEED   = 1,
    parameter int unsigned ROUNDS = 3
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned INV_W = MSG_W;
  localparam int unsigned FWD_W = MSG_W + 1;
  localparam int unsigned META_W = $bits(slot_meta_t);
  localparam int unsigned MAX_SHOW = 10;

  typedef logic [LANES-1:0][Z-1:0][INV_W-1:0] inv_word_t;
  typedef logic [LANES-1:0][Z-1:0][FWD_W-1:0] fwd_word_t;

  typedef struct {
    slot_meta_t inv_meta;
    inv_word_t  inv_data;
    slot_meta_t fwd_meta;
    fwd_word_t  fwd_data;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  slot_meta_t inv_meta_in;
  inv_word_t  inv_data_in;
  slot_meta_t inv_meta_out;
  inv_word_t  inv_data_out;
  slot_meta_t fwd_meta_in;
  fwd_word_t  fwd_data_in;
  slot_meta_t fwd_meta_out;
  fwd_word_t  fwd_data_out;

  qld_perm #(
      .Z    (Z),
      .INV_W(INV_W),
      .FWD_W(FWD_W)
  ) u_perm (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .inv_meta_i(inv_meta_in),
      .inv_data_i(inv_data_in),
      .inv_meta_o(inv_meta_out),
      .inv_data_o(inv_data_out),
      .fwd_meta_i(fwd_meta_in),
      .fwd_data_i(fwd_data_in),
      .fwd_meta_o(fwd_meta_out),
      .fwd_data_o(fwd_data_out)
  );

  // ---------------------------------------------------------------------------
  // Random source (splitmix64)
  // ---------------------------------------------------------------------------
  longint unsigned rng_state = SEED;

  function automatic longint unsigned next_random();
    longint unsigned value;
    rng_state = rng_state + 64'h9e37_79b9_7f4a_7c15;
    value = rng_state;
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return int'(next_random() % longint'(limit));
  endfunction

  // ---------------------------------------------------------------------------
  // Shift schedules: every shift ROUNDS times per lane and direction, shuffled
  // ---------------------------------------------------------------------------
  int unsigned schedule[2][LANES][$];
  bit          seen    [2][LANES][Z];

  function automatic void build_schedules();
    int unsigned list[$];
    for (int direction = 0; direction < 2; direction++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        list.delete();
        for (int round = 0; round < int'(ROUNDS); round++) begin
          for (int unsigned s = 0; s < Z; s++) list.push_back(s);
        end
        for (int i = list.size() - 1; i > 0; i--) begin
          int unsigned j;
          int unsigned swap;
          j = below(i + 1);
          swap = list[i];
          list[i] = list[j];
          list[j] = swap;
        end
        schedule[direction][lane] = list;
      end
    end
  endfunction

  function automatic bit schedules_empty();
    for (int direction = 0; direction < 2; direction++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        if (schedule[direction][lane].size() != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic slot_meta_t random_meta(bit direction, bit force_valid);
    logic [META_W-1:0] bits;
    slot_meta_t meta;
    for (int i = 0; i < int'(META_W); i += 64) begin
      longint unsigned word = next_random();
      for (int b = 0; b < 64 && i + b < int'(META_W); b++) bits[i+b] = word[b];
    end
    meta = slot_meta_t'(bits);
    meta.valid = force_valid || below(100) >= 20;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      // Entries that are not valid keep a random shift, which may exceed Z
      meta.lane[lane].valid = below(100) >= 10;
      if (meta.valid && meta.lane[lane].valid) begin
        if (schedule[direction][lane].size() != 0) begin
          meta.lane[lane].shift = SHIFT_W'(schedule[direction][lane].pop_front());
        end else begin
          meta.lane[lane].shift = SHIFT_W'(below(Z));
        end
      end
    end
    return meta;
  endfunction

  function automatic beat_t random_beat(bit force_valid);
    beat_t beat;
    beat.inv_meta = random_meta(1'b0, force_valid);
    beat.fwd_meta = random_meta(1'b1, force_valid);
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int j = 0; j < int'(Z); j++) begin
        {beat.inv_data[lane][j], beat.fwd_data[lane][j]} = (INV_W + FWD_W)'(next_random());
      end
    end
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference rotations
  // ---------------------------------------------------------------------------
  function automatic logic [Z-1:0][INV_W-1:0] expect_inverse(logic [Z-1:0][INV_W-1:0] data,
                                                             int unsigned shift);
    logic [Z-1:0][INV_W-1:0] rotated;
    for (int unsigned j = 0; j < Z; j++) rotated[j] = data[(j+Z-shift)%Z];
    return rotated;
  endfunction

  function automatic logic [Z-1:0][FWD_W-1:0] expect_forward(logic [Z-1:0][FWD_W-1:0] data,
                                                             int unsigned shift);
    logic [Z-1:0][FWD_W-1:0] rotated;
    for (int unsigned i = 0; i < Z; i++) rotated[i] = data[(i+shift)%Z];
    return rotated;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int    passed;
  int    failed;
  int    cycle;
  beat_t history[2];

  function automatic void report(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= int'(MAX_SHOW)) $display("perm Z=%0d cycle %0d: %s mismatch", Z, cycle, what);
    end
  endfunction

  function automatic void check_outputs(beat_t expected);
    report(inv_meta_out === expected.inv_meta, "inverse meta");
    report(fwd_meta_out === expected.fwd_meta, "forward meta");
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (expected.inv_meta.valid && expected.inv_meta.lane[lane].valid) begin
        int unsigned shift = int'(expected.inv_meta.lane[lane].shift);
        report(inv_data_out[lane] === expect_inverse(expected.inv_data[lane], shift), $sformatf(
               "inverse lane %0d shift %0d", lane, shift));
        seen[0][lane][shift] = 1'b1;
      end
      if (expected.fwd_meta.valid && expected.fwd_meta.lane[lane].valid) begin
        int unsigned shift = int'(expected.fwd_meta.lane[lane].shift);
        report(fwd_data_out[lane] === expect_forward(expected.fwd_data[lane], shift), $sformatf(
               "forward lane %0d shift %0d", lane, shift));
        seen[1][lane][shift] = 1'b1;
      end
    end
  endfunction

  function automatic void clear_history();
    for (int i = 0; i < 2; i++) begin
      history[i].inv_meta = '0;
      history[i].fwd_meta = '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop: check and drive at the falling edge
  // ---------------------------------------------------------------------------
  // The reset changes only after a rising edge, so the value seen here is the
  // one the next rising edge samples.
  initial begin
    beat_t beat;
    bit    was_reset;
    bit    force_valid;
    done_o   = 1'b0;
    passed   = 0;
    failed   = 0;
    cycle    = 0;
    was_reset = 1'b1;
    build_schedules();
    clear_history();
    beat = random_beat(1'b0);
    {inv_meta_in, inv_data_in, fwd_meta_in, fwd_data_in} = {
      beat.inv_meta, beat.inv_data, beat.fwd_meta, beat.fwd_data
    };

    while (!schedules_empty() || cycle < 200) begin
      @(negedge clk_i);
      cycle++;
      if (!rst_ni) clear_history();
      check_outputs(history[1]);

      // The first cycle after a reset always carries a slot
      force_valid = was_reset && rst_ni;
      beat = random_beat(force_valid);
      was_reset = !rst_ni;
      if (!force_valid && below(100) < 3) begin
        for (int n = below(6); n > 0; n--) begin
          {inv_meta_in, fwd_meta_in} = '0;
          history[1] = history[0];
          history[0].inv_meta = '0;
          history[0].fwd_meta = '0;
          @(negedge clk_i);
          cycle++;
          if (!rst_ni) clear_history();
          check_outputs(history[1]);
        end
      end
      {inv_meta_in, inv_data_in, fwd_meta_in, fwd_data_in} = {
        beat.inv_meta, beat.inv_data, beat.fwd_meta, beat.fwd_data
      };
      history[1] = history[0];
      history[0] = beat;
      if (!rst_ni) begin
        history[0].inv_meta = '0;
        history[0].fwd_meta = '0;
      end
    end

    // Drain the pipeline
    for (int n = 0; n < 3; n++) begin
      @(negedge clk_i);
      cycle++;
      if (!rst_ni) clear_history();
      check_outputs(history[1]);
      {inv_meta_in, fwd_meta_in} = '0;
      history[1] = history[0];
      history[0].inv_meta = '0;
      history[0].fwd_meta = '0;
    end

    for (int direction = 0; direction < 2; direction++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int unsigned s = 0; s < Z; s++) begin
          report(
              seen[direction][lane][s], $sformatf(
              "%s lane %0d shift %0d never checked", direction == 0 ? "inverse" : "forward", lane, s
              ));
        end
      end
    end
    done_o = 1'b1;
  end

  assign passed_o = passed;
  assign failed_o = failed;

endmodule
