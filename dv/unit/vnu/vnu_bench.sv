// =============================================================================
// vnu_bench.sv : random column checks for one qld_vnu size
// =============================================================================

module vnu_bench
  import qld_pkg::*;
#(
    parameter int unsigned       Z      = 256,
    parameter int unsigned       MSG_W  = 5,
    parameter longint            SEED   = 1,
    parameter int unsigned       PASSES = 8,
    parameter logic        [4:0] LIMIT0 = 5'd15,
    parameter logic        [4:0] LIMIT1 = 5'd7
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int MSG_MIN = -(2 ** (MSG_W - 1));
  localparam int MSG_MAX = 2 ** (MSG_W - 1) - 1;
  localparam int POST_MIN = -(2 ** (MSG_W + 2));
  localparam int POST_MAX = 2 ** (MSG_W + 2) - 1;
  localparam int META_W = $bits(slot_meta_t);
  localparam int HOLDS = MAX_HOLD + 1;
  localparam int MAX_SHOW = 10;

  // Input to output, in cycles, for a hold of 0
  localparam int LATENCY = 3;

  // A phase runs both code slots at fixed holds and ends empty
  localparam int PHASES = HOLDS * HOLDS;
  localparam int DRAIN = 12;

  typedef logic [LANES-1:0][Z-1:0][MSG_W-1:0] c2v_word_t;
  typedef logic [LANES-1:0][Z-1:0][MSG_W:0] v2c_word_t;
  typedef logic [Z-1:0][LLR_W-1:0] chan_word_t;

  typedef struct {
    slot_meta_t   meta;
    c2v_word_t    c2v;
    chan_word_t   chan;
    v2c_word_t    v2c;
    logic [Z-1:0] hd;
    int           flips;
    int           phase;
    int           hold;
  } element_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  code_cfg_t  [CODE_SLOTS-1:0] code_cfg;
  chan_word_t                  chan_in;
  slot_meta_t                  c2v_meta_in;
  c2v_word_t                   c2v_in;
  slot_meta_t                  v2c_meta_out;
  v2c_word_t                   v2c_out;
  logic                        hd_wr_valid;
  tag_t                        hd_wr_tag;
  logic       [     COL_W-1:0] hd_wr_addr;
  logic       [         Z-1:0] hd_wr_data;
  logic                        flips_valid;
  logic       [   COUNT_W-1:0] flips;

  qld_vnu #(
      .Z    (Z),
      .MSG_W(MSG_W)
  ) u_vnu (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .code_cfg_i        (code_cfg),
      .chan_rdata_i      (chan_in),
      .c2v_meta_i        (c2v_meta_in),
      .c2v_i             (c2v_in),
      .v2c_meta_o        (v2c_meta_out),
      .v2c_o             (v2c_out),
      .hd_wr_valid_o     (hd_wr_valid),
      .hd_wr_tag_o       (hd_wr_tag),
      .hd_wr_addr_o      (hd_wr_addr),
      .hd_wr_data_o      (hd_wr_data),
      .pass_flips_valid_o(flips_valid),
      .pass_flips_o      (flips)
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

  function automatic int below(int limit);
    return int'(next_random() % longint'(limit));
  endfunction

  function automatic int between(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic slot_meta_t random_meta();
    logic [META_W-1:0] bits;
    for (int i = 0; i < META_W; i += 64) begin
      longint unsigned word = next_random();
      for (int b = 0; b < 64 && i + b < META_W; b++) bits[i+b] = word[b];
    end
    return slot_meta_t'(bits);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and expected results
  // ---------------------------------------------------------------------------
  // Element t enters in bench cycle t. expected_at[c] names the element whose
  // v2c leaves in bench cycle c, and flips_at[c] the pass total due then.
  element_t stream        [     $];
  int       expected_at   [int];
  int       flips_at      [int];
  int       last_exit;
  int       phase_hold    [PHASES] [CODE_SLOTS];
  int       column_count  [ HOLDS] [     HOLDS];
  int       mixed_count   [ HOLDS] [     HOLDS];
  int       min_gap_count;

  function automatic void push_bubble(int phase);
    element_t element;
    element.meta = random_meta();
    element.meta.valid = 1'b0;
    for (int j = 0; j < int'(Z); j++) begin
      element.chan[j] = LLR_W'(next_random());
      for (int l = 0; l < int'(LANES); l++) element.c2v[l][j] = MSG_W'(next_random());
    end
    element.phase = phase;
    element.hold  = 0;
    stream.push_back(element);
  endfunction

  // A slot may enter only if it leaves after every slot already in flight.
  // Returns the bubbles that were needed.
  function automatic int push_slot(element_t element);
    int bubbles = 0;
    while (stream.size() + LATENCY + element.hold <= last_exit) begin
      push_bubble(element.phase);
      bubbles++;
    end
    last_exit = stream.size() + LATENCY + element.hold;
    expected_at[last_exit] = stream.size();
    stream.push_back(element);
    return bubbles;
  endfunction

  // Column styles: 0 legal random, 1 most negative, 2 most positive, 3 any value
  function automatic int draw_c2v(int style);
    case (style)
      1:       return below(10) < 8 ? MSG_MIN : between(MSG_MIN, MSG_MAX);
      2:       return below(10) < 8 ? MSG_MAX : between(-MSG_MAX, MSG_MAX);
      3:       return between(MSG_MIN, MSG_MAX);
      default: return between(-MSG_MAX, MSG_MAX);
    endcase
  endfunction

  function automatic int draw_llr(int style);
    case (style)
      1:       return below(10) < 8 ? -8 : between(-8, 7);
      2:       return below(10) < 8 ? 7 : between(-8, 7);
      default: return between(-8, 7);
    endcase
  endfunction

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Every slot of a column carries the same channel word, as the channel RAM
  // returns the same column for each of them
  function automatic int add_column(slot_meta_t pass_meta, logic [COL_W-1:0] col, int slots,
                                    int hold, int phase, int limit, inout int pass_flips);
    element_t slot         [MAX_HOLD + 1];
    int       style;
    int       llr          [           Z];
    int       column_flips;
    int       bubbles;

    style = below(4);
    for (int s = 0; s < slots; s++) begin
      slot[s].meta            = pass_meta;
      slot[s].meta.valid      = 1'b1;
      slot[s].meta.pass_first = 1'b0;
      slot[s].meta.pass_last  = 1'b0;
      slot[s].meta.col_first  = s == 0;
      slot[s].meta.col_last   = s == slots - 1;
      slot[s].meta.col        = col;
      slot[s].phase           = phase;
      slot[s].hold            = hold;
      slot[s].flips           = -1;
      for (int l = 0; l < int'(LANES); l++) begin
        slot[s].meta.lane[l] = lane_entry_t'($bits(lane_entry_t)'(next_random()));
        slot[s].meta.lane[l].valid = below(20) < ((style == 1 || style == 2) ? 19 : 16);
      end
    end

    // Posterior of every bit from the valid lanes of every slot
    column_flips = 0;
    for (int j = 0; j < int'(Z); j++) begin
      int sum;
      int post;
      llr[j] = draw_llr(style);
      sum = llr[j];
      for (int s = 0; s < slots; s++) begin
        slot[s].chan[j] = LLR_W'(llr[j]);
        for (int l = 0; l < int'(LANES); l++) begin
          if (slot[s].meta.lane[l].valid) begin
            int value = draw_c2v(style);
            slot[s].c2v[l][j] = MSG_W'(value);
            sum += value;
          end else begin
            slot[s].c2v[l][j] = MSG_W'(next_random());
          end
        end
      end
      post = clamp(sum, POST_MIN, POST_MAX);
      for (int s = 0; s < slots; s++) begin
        slot[s].hd[j] = post < 0;
        for (int l = 0; l < int'(LANES); l++) begin
          int own = slot[s].meta.lane[l].valid ? int'($signed(slot[s].c2v[l][j])) : 0;
          slot[s].v2c[l][j] = {post < 0, MSG_W'(clamp(post - own, -limit, limit))};
        end
      end
      if ((post < 0) != (llr[j] < 0)) column_flips++;
    end

    pass_flips += column_flips;
    bubbles = 0;
    for (int s = 0; s < slots; s++) bubbles += push_slot(slot[s]);
    column_count[hold][slots-1]++;
    return bubbles;
  endfunction

  // Passes alternate between the two code slots at random, back to back
  // where the holds allow it, sometimes with extra bubbles between them and
  // between columns as a chased pass would send
  function automatic void build_phase(int phase);
    int previous_hold = -1;
    for (int pass = 0; pass < int'(PASSES); pass++) begin
      slot_meta_t pass_meta;
      int         hold;
      int         columns;
      int         first;
      int         limit;
      int         pass_flips;
      int         bubbles;

      pass_meta = random_meta();
      pass_meta.pass = ITER_W'(pass);
      pass_meta.code = below(2) == 1;
      hold = phase_hold[phase][pass_meta.code];
      limit = (pass_meta.code ? int'(LIMIT1) : int'(LIMIT0)) % (2 ** (MSG_W - 1));
      columns = below(5) == 0 ? 1 : between(2, 8);
      pass_flips = 0;
      first = -1;

      for (int col = 0; col < columns; col++) begin
        int slots = below(3) == 0 ? hold + 1 : between(1, hold + 1);
        bubbles = add_column(pass_meta, COL_W'(col), slots, hold, phase, limit, pass_flips);
        if (col == 0) begin
          first = stream.size() - slots;
          if (previous_hold >= 0) begin
            mixed_count[previous_hold][hold]++;
            if (bubbles == previous_hold - hold && bubbles > 0) min_gap_count++;
          end
        end
        if (col != columns - 1 && below(6) == 0) begin
          for (int n = between(1, 3); n > 0; n--) push_bubble(phase);
        end
      end
      stream[first].meta.pass_first = 1'b1;
      stream[$].meta.pass_last      = 1'b1;
      stream[$].flips               = pass_flips;
      flips_at[last_exit+1]         = pass_flips;
      previous_hold                 = hold;
      for (int n = below(4) == 0 ? between(1, 4) : 0; n > 0; n--) push_bubble(phase);
    end
  endfunction

  // Every pair of holds gets a phase, so every hold meets every other
  function automatic void build_stream();
    last_exit = -1;
    for (int phase = 0; phase < PHASES; phase++) begin
      phase_hold[phase][0] = phase / HOLDS;
      phase_hold[phase][1] = phase % HOLDS;
      build_phase(phase);
      for (int n = 0; n < DRAIN; n++) push_bubble(phase);
      last_exit = -1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int passed;
  int failed;
  int v2c_latency [HOLDS];
  int flip_latency[HOLDS];
  int entered     [    $];

  function automatic void report(bit ok, int cycle, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_SHOW) $display("vnu Z=%0d cycle %0d: %s mismatch", Z, cycle, what);
    end
  endfunction

  function automatic void check_outputs(int cycle);
    element_t expected;
    bit       due;

    due = expected_at.exists(cycle);
    report(v2c_meta_out.valid === due, cycle, "v2c valid");
    if (due) begin
      expected = stream[expected_at[cycle]];
      report(v2c_meta_out === expected.meta, cycle, "meta");
      report(hd_wr_valid === expected.meta.col_last, cycle, "hard-decision write valid");
      for (int l = 0; l < int'(LANES); l++) begin
        if (expected.meta.lane[l].valid) begin
          report(v2c_out[l] === expected.v2c[l], cycle, $sformatf("v2c lane %0d", l));
        end
      end
      if (expected.meta.col_last) begin
        report(
            hd_wr_data === expected.hd && hd_wr_addr === expected.meta.col
               && hd_wr_tag === expected.meta.tag,
            cycle, "hard-decision write");
      end
    end else begin
      report(hd_wr_valid === 1'b0, cycle, "hard-decision write valid");
    end

    report(flips_valid === flips_at.exists(cycle), cycle, "flips valid");
    if (flips_at.exists(cycle)) begin
      report(int'(flips) == flips_at[cycle], cycle, $sformatf(
             "flips %0d against %0d", flips, flips_at[cycle]));
    end
  endfunction

  // Latency is measured from the ports alone: slots leave in the order they
  // entered, and the flip total follows the last slot of a pass
  int last_out_hold;
  int last_out_cycle;
  int last_out_entry;

  function automatic void measure(int cycle);
    int entry;
    int hold;
    if (flips_valid === 1'b1 && last_out_cycle >= 0) begin
      hold = last_out_hold;
      if (flip_latency[hold] < 0) flip_latency[hold] = cycle - last_out_entry;
      last_out_cycle = -1;
    end
    if (v2c_meta_out.valid === 1'b1 && entered.size() != 0) begin
      entry = entered.pop_front();
      hold  = stream[entry].hold;
      if (v2c_latency[hold] < 0) v2c_latency[hold] = cycle - entry;
      if (v2c_meta_out.pass_last) begin
        last_out_hold  = hold;
        last_out_cycle = cycle;
        last_out_entry = entry;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop: element t enters in cycle t, its channel word three cycles
  // earlier. Latencies are reported in cycles after issue, which is four
  // cycles before the c2v arrive.
  // ---------------------------------------------------------------------------
  initial begin
    int phase;

    passed         = 0;
    failed         = 0;
    done_o         = 1'b0;
    min_gap_count  = 0;
    last_out_cycle = -1;
    last_out_hold  = 0;
    last_out_entry = 0;
    for (int h = 0; h < HOLDS; h++) begin
      v2c_latency[h]  = -1;
      flip_latency[h] = -1;
      for (int k = 0; k < HOLDS; k++) begin
        column_count[h][k] = 0;
        mixed_count[h][k]  = 0;
      end
    end
    build_stream();

    code_cfg          = '0;
    code_cfg[0].limit = LIMIT0;
    code_cfg[1].limit = LIMIT1;
    c2v_meta_in       = '0;
    c2v_in            = '0;
    chan_in           = '0;
    phase             = -1;

    wait (rst_ni);
    for (int t = -3; t < stream.size(); t++) begin
      @(negedge clk_i);
      check_outputs(t);
      measure(t);
      if (t >= 0) begin
        if (stream[t].phase != phase) begin
          phase = stream[t].phase;
          code_cfg[0].hold = HOLD_W'(phase_hold[phase][0]);
          code_cfg[1].hold = HOLD_W'(phase_hold[phase][1]);
        end
        c2v_meta_in = stream[t].meta;
        c2v_in      = stream[t].c2v;
        if (stream[t].meta.valid) entered.push_back(t);
      end
      if (t + 3 < stream.size()) chan_in = stream[t+3].chan;
    end

    // Coverage of the stream itself
    for (int h = 0; h < HOLDS; h++) begin
      report(v2c_latency[h] == LATENCY + h, h, $sformatf(
             "hold %0d v2c latency %0d", h, v2c_latency[h]));
      report(flip_latency[h] == LATENCY + h + 1, h, $sformatf(
             "hold %0d flips latency %0d", h, flip_latency[h]));
      for (int k = 0; k <= h; k++) begin
        report(column_count[h][k] != 0, h, $sformatf("no column of %0d slots at hold %0d", k + 1, h
               ));
      end
      for (int k = 0; k < HOLDS; k++) begin
        report(mixed_count[h][k] != 0, h, $sformatf("no pass of hold %0d after hold %0d", k, h));
      end
    end
    report(min_gap_count != 0, 0, "no pass followed another with the fewest bubbles");
    for (int h = 0; h < HOLDS; h++) begin
      $display("vnu Z=%0d hold %0d: v2c in cycle %0d, flips in cycle %0d", Z, h,
               v2c_latency[h] + 4, flip_latency[h] + 4);
    end
    done_o = 1'b1;
  end

  assign passed_o = passed;
  assign failed_o = failed;

endmodule
