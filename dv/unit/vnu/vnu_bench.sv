// =============================================================================
// vnu_bench.sv : random column checks for one qld_vnu size
// =============================================================================

module vnu_bench
  import qld_pkg::*;
#(
    parameter int unsigned       Z      = 256,
    parameter int unsigned       MSG_W  = 5,
    parameter longint            SEED   = 1,
    parameter int unsigned       PASSES = 40,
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
  localparam int MAX_SHOW = 10;

  typedef logic [LANES-1:0][Z-1:0][MSG_W-1:0] c2v_word_t;
  typedef logic [LANES-1:0][Z-1:0][MSG_W:0] v2c_word_t;
  typedef logic [Z-1:0][LLR_W-1:0] chan_word_t;

  typedef struct {
    slot_meta_t   meta;
    c2v_word_t    c2v;
    chan_word_t   chan;
    v2c_word_t    v2c;
    logic         hd_valid;
    logic [Z-1:0] hd;
    logic         flips_valid;
    int           flips;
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
  element_t stream[$];

  function automatic element_t bubble();
    element_t element;
    element.meta = random_meta();
    element.meta.valid = 1'b0;
    for (int j = 0; j < int'(Z); j++) begin
      element.chan[j] = LLR_W'(next_random());
      for (int l = 0; l < int'(LANES); l++) element.c2v[l][j] = MSG_W'(next_random());
    end
    element.hd_valid    = 1'b0;
    element.flips_valid = 1'b0;
    return element;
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

  function automatic void add_column(slot_meta_t pass_meta, logic [COL_W-1:0] col, bit split,
                                     int limit, inout int pass_flips);
    element_t slot         [2];
    int       slots;
    int       style;
    int       llr          [Z];
    int       column_flips;

    slots = split ? 2 : 1;
    style = below(4);
    for (int s = 0; s < slots; s++) begin
      slot[s].meta              = pass_meta;
      slot[s].meta.valid        = 1'b1;
      slot[s].meta.pass_first   = 1'b0;
      slot[s].meta.pass_last    = 1'b0;
      slot[s].meta.split_first  = split && s == 0;
      slot[s].meta.split_second = split && s == 1;
      slot[s].meta.col          = col;
      for (int l = 0; l < int'(LANES); l++) begin
        slot[s].meta.lane[l] = lane_entry_t'($bits(lane_entry_t)'(next_random()));
        slot[s].meta.lane[l].valid = below(20) < ((style == 1 || style == 2) ? 19 : 16);
      end
    end

    // Posterior of every bit from the valid lanes of both slots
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
    for (int s = 0; s < slots; s++) begin
      slot[s].hd_valid    = s == slots - 1;
      slot[s].flips_valid = 1'b0;
      slot[s].flips       = 0;
      stream.push_back(slot[s]);
    end
  endfunction

  function automatic void build_stream();
    for (int pass = 0; pass < int'(PASSES); pass++) begin
      slot_meta_t pass_meta;
      int         columns;
      int         first;
      int         limit;
      int         pass_flips;

      pass_meta = random_meta();
      pass_meta.pass = ITER_W'(pass);
      limit = (pass_meta.code ? int'(LIMIT1) : int'(LIMIT0)) % (2 ** (MSG_W - 1));
      columns = below(4) == 0 ? 1 : between(2, 12);
      first = stream.size();
      pass_flips = 0;
      for (int col = 0; col < columns; col++) begin
        add_column(pass_meta, COL_W'(col), below(3) == 0, limit, pass_flips);
        if (col != columns - 1 && below(6) == 0) begin
          for (int n = between(1, 3); n > 0; n--) stream.push_back(bubble());
        end
      end
      stream[first].meta.pass_first = 1'b1;
      stream[$].meta.pass_last      = 1'b1;
      stream[$].flips_valid         = 1'b1;
      stream[$].flips               = pass_flips;
      for (int n = below(3) == 0 ? between(1, 4) : 0; n > 0; n--) stream.push_back(bubble());
    end
    for (int n = 0; n < 8; n++) stream.push_back(bubble());
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int passed;
  int failed;

  function automatic void report(bit ok, int index, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_SHOW) $display("vnu Z=%0d element %0d: %s mismatch", Z, index, what);
    end
  endfunction

  function automatic void check_outputs(int index);
    element_t expected;
    element_t flips_expected;
    if (index < 0) return;
    expected = stream[index];
    report(v2c_meta_out === expected.meta, index, "meta");
    report(hd_wr_valid === expected.hd_valid, index, "hard-decision write valid");
    if (expected.meta.valid) begin
      for (int l = 0; l < int'(LANES); l++) begin
        if (expected.meta.lane[l].valid) begin
          report(v2c_out[l] === expected.v2c[l], index, $sformatf("v2c lane %0d", l));
        end
      end
    end
    if (expected.hd_valid) begin
      report(
          hd_wr_data === expected.hd && hd_wr_addr === expected.meta.col
             && hd_wr_tag === expected.meta.tag,
          index, "hard-decision write");
    end

    if (index >= 1) begin
      flips_expected = stream[index-1];
      report(flips_valid === flips_expected.flips_valid, index - 1, "flips valid");
      if (flips_expected.flips_valid) begin
        report(int'(flips) == flips_expected.flips, index - 1, $sformatf(
               "flips %0d against %0d", flips, flips_expected.flips));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop: element t enters at cycle 4, its channel word three cycles
  // earlier, and the stream ends in bubbles that carry the last checks out
  // ---------------------------------------------------------------------------
  initial begin
    passed = 0;
    failed = 0;
    done_o = 1'b0;
    code_cfg = '0;
    code_cfg[0].limit = LIMIT0;
    code_cfg[1].limit = LIMIT1;
    build_stream();
    c2v_meta_in = '0;
    c2v_in      = '0;
    chan_in     = '0;

    wait (rst_ni);
    for (int t = -3; t < stream.size(); t++) begin
      @(negedge clk_i);
      check_outputs(t - 3);
      if (t >= 0) begin
        c2v_meta_in = stream[t].meta;
        c2v_in      = stream[t].c2v;
      end
      if (t + 3 < stream.size()) chan_in = stream[t+3].chan;
    end
    done_o = 1'b1;
  end

  assign passed_o = passed;
  assign failed_o = failed;

endmodule
