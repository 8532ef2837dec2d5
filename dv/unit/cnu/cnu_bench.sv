// =============================================================================
// cnu_bench.sv : qld_cnu stimulus, reference model and checks
// =============================================================================

module cnu_bench
  import qld_pkg::*;
#(
    parameter int unsigned     Z        = 16,
    parameter int unsigned     MSG_W    = 5,
    parameter int unsigned     MAX_ROWS = 8,
    parameter longint unsigned SEED     = 1,
    parameter int              CYCLES   = 30000
) (
    input  logic clk_i,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  // Bench integers are wider than the fields they fill, and junk slots are
  // only partly read
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int MAG_W = MSG_W - 1;
  localparam int MAG_MAX = (1 << MAG_W) - 1;
  localparam int CS_W = check_state_width(MSG_W);
  localparam int CHUNKS = save_chunks(Z, MSG_W, MAX_ROWS);
  localparam int SAVE_AW = clog2_min1(CHUNKS);
  localparam int CHAIN_W = CHUNKS * SAVE_W;
  localparam int BANK_W = MAX_ROWS * Z * CS_W;
  localparam int CONTEXTS = 3;
  localparam int SIGN_WORDS = 1 << SADDR_W;
  localparam int RING = 32;
  localparam int PASS_CAP = 6;
  localparam int RESET_EVERY = 2500;
  localparam int RESET_LEN = 3;
  localparam int TAIL = 2 * MAX_SLOTS + 60;
  localparam int MAX_REPORTS = 20;
  localparam int MAX_CIRCULANTS = 600;
  localparam int STRIPE_ROWS = 13;

  // Save layout: check i of row r at bit (r * Z + i) * CS_W, fields as below
  typedef struct packed {
    logic             sign;
    logic [POS_W-1:0] idx;
    logic [MAG_W-1:0] min2;
    logic [MAG_W-1:0] min1;
  } state_t;

  typedef enum int {
    LOC_NONE,
    LOC_RUN,
    LOC_B,
    LOC_TAKING,
    LOC_S,
    LOC_XFER,
    LOC_SAVE,
    LOC_RESTORE
  } loc_e;

  typedef enum int {
    S_EMPTY,
    S_HOLD,
    S_DRAIN,
    S_RESTORE
  } stage_mode_e;

  typedef enum int {
    KIND_STRIPE,
    KIND_LONG,
    KIND_RANDOM,
    KIND_SHORT
  } code_kind_e;

  typedef struct packed {
    int                 due;
    tag_t               tag;
    logic [COUNT_W-1:0] weight;
    logic [COUNT_W-1:0] flips;
  } result_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                  rst_ni;
  code_cfg_t    [CODE_SLOTS-1:0]                         code_cfg;
  logic                                                  f_load;
  fsrc_e                                                 f_src;
  slot_meta_t                                            slot;
  logic         [     LANES-1:0][      Z-1:0]            sign_rdata;
  slot_meta_t                                            c2v_meta;
  logic         [     LANES-1:0][      Z-1:0][MSG_W-1:0] c2v;
  slot_meta_t                                            acc_meta;
  logic         [     LANES-1:0][      Z-1:0][  MSG_W:0] acc_data;
  logic         [     LANES-1:0]                         sign_wr_valid;
  tag_t                                                  sign_wr_tag;
  logic         [     LANES-1:0][SADDR_W-1:0]            sign_wr_addr;
  logic         [     LANES-1:0][      Z-1:0]            sign_wr_data;
  logic                                                  pass_flips_valid;
  logic         [   COUNT_W-1:0]                         pass_flips;
  logic                                                  pass_result_valid;
  pass_result_t                                          pass_result;
  logic                                                  restore_valid;
  tag_t                                                  restore_tag;
  logic                                                  s_cancel_drain;
  logic                                                  s_cancel_restore;
  logic                                                  s_loaded;
  tag_t                                                  s_loaded_tag;
  logic                                                  drain_done;
  logic                                                  restore_done;
  logic                                                  save_wr_valid;
  tag_t                                                  save_wr_tag;
  logic         [   SAVE_AW-1:0]                         save_wr_addr;
  logic         [    SAVE_W-1:0]                         save_wr_data;
  logic                                                  save_rd_valid;
  tag_t                                                  save_rd_tag;
  logic         [   SAVE_AW-1:0]                         save_rd_addr;
  logic         [    SAVE_W-1:0]                         save_rd_data;

  qld_cnu #(
      .Z       (Z),
      .MSG_W   (MSG_W),
      .MAX_ROWS(MAX_ROWS)
  ) u_cnu (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .code_cfg_i         (code_cfg),
      .f_load_i           (f_load),
      .f_src_i            (f_src),
      .slot_i             (slot),
      .sign_rdata_i       (sign_rdata),
      .c2v_meta_o         (c2v_meta),
      .c2v_o              (c2v),
      .acc_meta_i         (acc_meta),
      .acc_data_i         (acc_data),
      .sign_wr_valid_o    (sign_wr_valid),
      .sign_wr_tag_o      (sign_wr_tag),
      .sign_wr_addr_o     (sign_wr_addr),
      .sign_wr_data_o     (sign_wr_data),
      .pass_flips_valid_i (pass_flips_valid),
      .pass_flips_i       (pass_flips),
      .pass_result_valid_o(pass_result_valid),
      .pass_result_o      (pass_result),
      .restore_valid_i    (restore_valid),
      .restore_tag_i      (restore_tag),
      .s_cancel_drain_i   (s_cancel_drain),
      .s_cancel_restore_i (s_cancel_restore),
      .s_loaded_o         (s_loaded),
      .s_loaded_tag_o     (s_loaded_tag),
      .drain_done_o       (drain_done),
      .restore_done_o     (restore_done),
      .save_wr_valid_o    (save_wr_valid),
      .save_wr_tag_o      (save_wr_tag),
      .save_wr_addr_o     (save_wr_addr),
      .save_wr_data_o     (save_wr_data),
      .save_rd_valid_o    (save_rd_valid),
      .save_rd_tag_o      (save_rd_tag),
      .save_rd_addr_o     (save_rd_addr),
      .save_rd_data_i     (save_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  longint unsigned rng;

  function automatic longint unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int below(int n);
    longint unsigned value;
    value = next_random() >> 16;
    return int'(value % longint'(n));
  endfunction

  function automatic bit chance(int num, int den);
    return below(den) < num;
  endfunction

  function automatic slot_meta_t junk_slot();
    slot_meta_t      junk;
    longint unsigned bits;
    bits = next_random();
    for (int b = 0; b < $bits(slot_meta_t); b++) begin
      if (b % 64 == 0) bits = next_random();
      junk[b] = bits[b%64];
    end
    junk.valid = 1'b0;
    return junk;
  endfunction

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int passed;
  int failed;
  int cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("cnu Z=%0d MSG_W=%0d MAX_ROWS=%0d cycle %0d: %s", Z, MSG_W, MAX_ROWS, cycle, what);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  lane_entry_t [LANES-1:0] code_slot     [2] [MAX_SLOTS];
  logic                    code_col_first[2] [MAX_SLOTS];
  logic                    code_col_last [2] [MAX_SLOTS];
  logic        [COL_W-1:0] code_col      [2] [MAX_SLOTS];
  code_kind_e              code_kind     [2];
  int                      code_slots    [2];
  int                      code_rows     [2];
  int                      code_hold     [2];
  int                      code_offset   [2];
  int                      code_limit    [2];

  function automatic logic [31:0] random_rows(int rows, int weight);
    logic [31:0] mask;
    int          count;
    mask  = '0;
    count = 0;
    while (count < weight && count < rows) begin
      int row;
      row = below(rows);
      if (!mask[row]) begin
        mask[row] = 1'b1;
        count++;
      end
    end
    return mask;
  endfunction

  // One row other than the two long ones
  function automatic logic [31:0] other_row(int rows, int row_a, int row_b);
    logic [31:0] mask;
    int          row;
    mask = '0;
    row  = below(rows);
    if (row != row_a && row != row_b) mask[row] = 1'b1;
    return mask;
  endfunction

  // Block rows of every column, by kind. A stripe column keeps its rows in
  // one residue mod 4, which the old row-to-lane mapping could not hold.
  task automatic pick_columns(int c, code_kind_e kind, int hold, output int rows, output int cols,
                              output logic [31:0] column[MAX_COLS]);
    int row_a;
    int row_b;
    int heavy;
    heavy = (hold + 1) * LANES;
    for (int k = 0; k < MAX_COLS; k++) column[k] = '0;
    case (kind)
      KIND_STRIPE: begin
        rows = MAX_ROWS;
        cols = 24 + below(16);
        for (int k = 0; k < cols; k++) begin
          int residue;
          residue = below(LANES);
          if (MAX_ROWS >= STRIPE_ROWS && chance(1, 3)) begin
            column[k] = 32'h1111;
          end else if (chance(1, 2)) begin
            // Rows of one residue from a random start, up to the hold's weight
            int first;
            first = below((rows - residue + LANES - 1) / LANES);
            for (int step = 0; step < (rows + LANES - 1) / LANES; step++) begin
              int r;
              r = residue + LANES * ((first + step) % ((rows - residue + LANES - 1) / LANES));
              if (r < rows && $countones(column[k]) < heavy) column[k][r] = 1'b1;
            end
          end else begin
            column[k] = random_rows(rows, below(LANES + 1));
          end
        end
      end
      KIND_LONG: begin
        // One row in every column (160 edges), one in every other (80)
        rows  = 2 + below(((MAX_ROWS < 6) ? MAX_ROWS : 6) - 1);
        cols  = MAX_COLS;
        row_a = below(rows);
        row_b = (row_a + 1 + below(rows - 1)) % rows;
        for (int k = 0; k < cols; k++) begin
          column[k][row_a] = 1'b1;
          if (k % 2 == 0) column[k][row_b] = 1'b1;
          if (rows > 2 && chance(1, 4)) column[k] = column[k] | other_row(rows, row_a, row_b);
          if (rows > 2 && chance(1, 20)) begin
            for (int e = 0; e < heavy; e++) column[k] = column[k] | other_row(rows, row_a, row_b);
          end
        end
      end
      KIND_RANDOM: begin
        rows = chance(1, 2) ? MAX_ROWS : 1 + below(MAX_ROWS);
        cols = 10 + below(30);
        for (int k = 0; k < cols; k++) begin
          if (chance(1, 10)) begin
            column[k] = '0;
          end else if (chance(1, 5)) begin
            column[k] = random_rows(rows, 1 + below(heavy));
          end else begin
            column[k] = random_rows(rows, 1 + below(LANES));
          end
        end
      end
      default: begin
        // A few slots, so a pass ends while S is still busy
        rows = 1 + below(MAX_ROWS);
        cols = 1 + below(3);
        for (int k = 0; k < cols; k++) column[k] = random_rows(rows, below(LANES + 1));
      end
    endcase
  endtask

  task automatic build_code(int c, code_kind_e kind, int hold);
    logic [31:0] column     [MAX_COLS];
    int          rows;
    int          cols;
    int          slots;
    int          circulants;
    int          natural;
    int          pos_count  [MAX_ROWS];
    int          last_slot  [MAX_ROWS];
    int          last_lane  [MAX_ROWS];
    int          lane_count [   LANES];

    pick_columns(c, kind, hold, rows, cols, column);
    for (int r = 0; r < MAX_ROWS; r++) begin
      pos_count[r] = 0;
      last_slot[r] = -1;
      last_lane[r] = 0;
    end
    for (int l = 0; l < LANES; l++) lane_count[l] = 0;
    slots      = 0;
    circulants = 0;
    natural    = 0;

    for (int k = 0; k < cols; k++) begin
      int order  [32];
      int weight;
      int parts;
      weight = 0;
      for (int r = 0; r < rows; r++) begin
        if (column[k][r]) order[weight++] = r;
      end
      parts = (weight == 0) ? 1 : (weight + LANES - 1) / LANES;
      if (slots + parts > MAX_SLOTS || circulants + weight > MAX_CIRCULANTS) break;
      if (parts - 1 > natural) natural = parts - 1;
      for (int i = weight - 1; i > 0; i--) begin
        int j;
        int t;
        j        = below(i + 1);
        t        = order[i];
        order[i] = order[j];
        order[j] = t;
      end

      for (int p = 0; p < parts; p++) begin
        int count;
        bit used  [LANES];
        code_slot[c][slots]      = '0;
        code_col[c][slots]       = COL_W'(k);
        code_col_first[c][slots] = p == 0;
        code_col_last[c][slots]  = p == parts - 1;
        count                    = weight - p * LANES;
        if (count > LANES) count = LANES;
        for (int l = 0; l < LANES; l++) used[l] = 1'b0;

        // A partly used slot goes to the least loaded lanes
        for (int e = 0; e < count; e++) begin
          int lane;
          int row;
          int ties;
          lane = -1;
          ties = 0;
          for (int l = 0; l < LANES; l++) begin
            if (used[l]) continue;
            if (lane < 0 || lane_count[l] < lane_count[lane]) begin
              lane = l;
              ties = 1;
            end else if (lane_count[l] == lane_count[lane]) begin
              ties++;
              if (below(ties) == 0) lane = l;
            end
          end
          used[lane] = 1'b1;
          row = order[p*LANES+e];
          code_slot[c][slots][lane].valid = 1'b1;
          code_slot[c][slots][lane].row = ROW_W'(row);
          code_slot[c][slots][lane].shift = SHIFT_W'(below(256));
          code_slot[c][slots][lane].pos = POS_W'(pos_count[row]);
          code_slot[c][slots][lane].saddr = SADDR_W'(lane_count[lane]);
          pos_count[row]++;
          lane_count[lane]++;
          last_slot[row] = slots;
          last_lane[row] = lane;
        end
        slots++;
      end
      circulants += weight;
    end

    for (int r = 0; r < rows; r++) begin
      if (last_slot[r] >= 0) code_slot[c][last_slot[r]][last_lane[r]].row_last = 1'b1;
      check(pos_count[r] <= MAX_ROW_WEIGHT, "bench built a row above the edge limit");
    end
    for (int l = 0; l < LANES; l++) begin
      check(lane_count[l] <= MAX_LANE_CIRC, "bench built a lane above the circulant limit");
    end
    code_kind[c]  = kind;
    code_slots[c] = slots;
    code_rows[c]  = rows;
    code_hold[c]  = (hold > natural) ? hold : natural;
  endtask

  // Each epoch pairs two codes, so every hold from 0 to 4 runs and passes of
  // different holds meet in both directions
  task automatic make_codes(int epoch);
    code_kind_e kinds[2];
    int         holds[2];
    case (epoch % 6)
      0: begin
        kinds = '{KIND_STRIPE, KIND_SHORT};
        holds = '{0, 4};
      end
      1: begin
        kinds = '{KIND_LONG, KIND_RANDOM};
        holds = '{1, 3};
      end
      2: begin
        kinds = '{KIND_RANDOM, KIND_SHORT};
        holds = '{2, 0};
      end
      3: begin
        kinds = '{KIND_LONG, KIND_STRIPE};
        holds = '{4, 2};
      end
      4: begin
        kinds = '{KIND_STRIPE, KIND_SHORT};
        holds = '{3, 1};
      end
      default: begin
        kinds = '{KIND_RANDOM, KIND_LONG};
        holds = '{below(MAX_HOLD + 1), below(MAX_HOLD + 1)};
      end
    endcase
    for (int c = 0; c < 2; c++) build_code(c, kinds[c], holds[c]);

    // Offsets at the floor extremes in the first epoch, random later
    code_offset[0] = (epoch == 0) ? 0 : below(MAG_MAX + 1);
    code_offset[1] = (epoch == 0) ? MAG_MAX : below(MAG_MAX + 1);
    code_limit[0]  = MAG_MAX;
    code_limit[1]  = 1 + below(MAG_MAX);
    for (int c = 0; c < 2; c++) begin
      code_cfg[c] <= '{
          hold: HOLD_W'(code_hold[c]),
          limit: ARITH_W'(code_limit[c]),
          offset: ARITH_W'(code_offset[c]),
          slots: NSLOT_W'(code_slots[c]),
          data_cols: COL_W'(below(256)),
          cols: COL_W'(below(256)),
          rows: ROW_W'(code_rows[c]),
          full_out: 1'(below(2)),
          enable: 1'b1
      };
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  state_t ref_b[MAX_ROWS][Z];
  bit ref_b_syn[MAX_ROWS][Z];
  bit ref_b_known[MAX_ROWS];
  tag_t ref_b_tag;
  state_t ref_f[MAX_ROWS][Z];
  bit ref_f_known[MAX_ROWS];
  tag_t ref_f_tag;
  bit ref_f_valid;
  state_t ref_s[MAX_ROWS][Z];
  bit ref_s_known[MAX_ROWS];
  tag_t ref_s_tag;
  bit ref_s_holds;
  state_t ref_save[CONTEXTS][MAX_ROWS][Z];
  bit ref_save_known[CONTEXTS][MAX_ROWS];
  logic [Z-1:0] sign_ram[CONTEXTS][LANES][SIGN_WORDS];
  logic [COUNT_W-1:0] ref_weight;
  result_t results[$];

  // c2v stages
  bit front_active[LANES];
  int front_mag[LANES][Z];
  bit front_sign[LANES][Z];
  slot_meta_t front_meta;
  logic [LANES-1:0][Z-1:0][MSG_W-1:0] exp_c2v;
  slot_meta_t exp_c2v_meta;

  // Drain and restore
  bit exp_drain_active;
  int exp_drain_index;
  tag_t exp_drain_tag;
  state_t exp_drain_state[MAX_ROWS][Z];
  bit exp_drain_known[MAX_ROWS];
  logic [CHAIN_W-1:0] exp_drain_data;
  logic [CHAIN_W-1:0] exp_drain_mask;
  bit exp_restore_active;
  int exp_restore_index;
  tag_t exp_restore_tag;
  bit exp_restore_fill;
  bit exp_restore_fill_last;
  int exp_drain_done;
  int exp_restore_done;
  int exp_loaded;
  tag_t exp_loaded_tag;

  // Save RAM and pipeline stand-ins. A slot issued in cycle n is filed under
  // its accumulate cycle, n + ST_ACC + H.
  logic [SAVE_W-1:0] save_ram[CONTEXTS][CHUNKS];
  bit save_written[CONTEXTS][CHUNKS];
  slot_meta_t acc_at[RING];
  bit acc_filed[RING];
  bit quiet_at[RING];
  logic [COUNT_W-1:0] flips_at[RING];
  bit flips_filed[RING];
  logic [COUNT_W-1:0] flips_value_at[RING];

  // Coverage
  int seen_take;
  int seen_take_last_chunk;
  int seen_take_waits;
  int seen_take_before_first;
  int seen_restore;
  int seen_restore_in_drain;
  int seen_cancel_drain;
  int seen_cancel_restore;
  int seen_cancel_take;
  int seen_cancel_drain_in_restore;
  int seen_cancel_restore_in_drain;
  int seen_f_load_s;
  int seen_f_load_b;
  int seen_results;
  int seen_zero_weight;
  int seen_pass0_lanes;
  int seen_floor;
  int seen_idx_hit;
  int seen_saturated;
  int seen_far_row;
  int seen_lane_row[LANES][MAX_ROWS];
  int seen_lane_write[LANES][MAX_ROWS];
  int seen_stripe;
  int seen_row_80;
  int seen_row_160;
  int seen_split;
  int seen_hold[MAX_HOLD+1];
  int seen_hold_fall;
  int seen_tight_loop;
  int seen_hold_rise;

  function automatic int v2c_value(logic [MSG_W-1:0] raw);
    return int'($signed(raw));
  endfunction

  task automatic pack_drain();
    for (int c = 0; c < CHUNKS; c++) begin
      exp_drain_data[c*SAVE_W+:SAVE_W] = '0;
      exp_drain_mask[c*SAVE_W+:SAVE_W] = '0;
    end
    for (int r = 0; r < MAX_ROWS; r++) begin
      for (int i = 0; i < Z; i++) begin
        int base;
        base = (r * Z + i) * CS_W;
        for (int b = 0; b < CS_W; b++) begin
          exp_drain_data[base+b] = exp_drain_state[r][i][b];
          exp_drain_mask[base+b] = exp_drain_known[r];
        end
      end
    end
    for (int b = BANK_W; b < CHAIN_W; b++) exp_drain_mask[b] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler stand-in
  // ---------------------------------------------------------------------------
  bit                      alive        [CONTEXTS];
  logic        [GEN_W-1:0] gen          [CONTEXTS];
  int                      next_pass    [CONTEXTS];
  loc_e                    location     [CONTEXTS];
  int                      job_code     [CONTEXTS];
  int                      ready_cycle  [CONTEXTS];
  int                      busy_until   [CONTEXTS];
  stage_mode_e             stage_mode;
  int                      stage_ctx;
  logic        [GEN_W-1:0] stage_gen;
  bit                      drain_busy;
  int                      drain_ctx;
  logic        [GEN_W-1:0] drain_gen;
  int                      drain_end;
  int                      take_at      [       $];
  int                      take_src     [       $];
  int                      b_owner;
  bit                      issuing;
  int                      issue_ctx;
  int                      issue_code;
  int                      issue_pass;
  int                      issue_slot;
  int                      issue_start;
  bit                      issue_take;
  bit                      issue_quiet;
  int                      issue_hold;
  int                      last_hold;
  int                      last_acc;
  bit                      load_pending;
  int                      load_at;
  fsrc_e                   load_source;
  int                      epoch;

  function automatic bit is_alive(int ctx, logic [GEN_W-1:0] g);
    return ctx >= 0 && ctx < CONTEXTS && alive[ctx] && gen[ctx] == g;
  endfunction

  function automatic tag_t tag_of(int ctx);
    return '{ctx: CTX_W'(ctx), gen: gen[ctx]};
  endfunction

  task automatic on_result(tag_t tag);
    int x;
    x = int'(tag.ctx);
    if (!is_alive(x, tag.gen)) return;
    if (location[x] == LOC_RUN) location[x] = LOC_B;
    if (next_pass[x] > PASS_CAP || chance(1, 4)) begin
      alive[x] = 1'b0;
      if (location[x] == LOC_B) location[x] = LOC_NONE;
    end
  endtask


  task automatic on_take(tag_t tag);
    if (take_at.size() != 0) begin
      void'(take_at.pop_front());
      void'(take_src.pop_front());
    end
    check(!drain_busy && (stage_mode == S_EMPTY || stage_mode == S_HOLD),
          "bench took into a busy S");
    if (stage_mode == S_HOLD && is_alive(stage_ctx, stage_gen) && location[stage_ctx] == LOC_S)
      location[stage_ctx] = LOC_SAVE;
    stage_mode = S_DRAIN;
    stage_ctx  = int'(tag.ctx);
    stage_gen  = tag.gen;
    drain_busy = 1'b1;
    drain_ctx  = int'(tag.ctx);
    drain_gen  = tag.gen;
    drain_end  = cycle + CHUNKS;
    if (is_alive(stage_ctx, stage_gen) && location[stage_ctx] == LOC_TAKING)
      location[stage_ctx] = LOC_S;
  endtask

  task automatic on_drain_done();
    drain_busy = 1'b0;
    if (stage_mode == S_DRAIN && stage_ctx == drain_ctx && stage_gen == drain_gen) begin
      stage_mode = S_HOLD;
    end else if (is_alive(drain_ctx, drain_gen) && location[drain_ctx] == LOC_XFER) begin
      location[drain_ctx] = LOC_SAVE;
    end
  endtask

  task automatic on_restore_done();
    check(stage_mode == S_RESTORE, "restore finished outside a restore");
    stage_mode = S_HOLD;
    if (is_alive(stage_ctx, stage_gen)) location[stage_ctx] = LOC_S;
  endtask

  // A job's end stops the transfer that names it and leaves the other one
  // running. S then holds nothing the bench may load into F.
  task automatic decide_cancel(int n, output logic drain, output logic restore);
    bit stage_dead;
    drain      = drain_busy && !is_alive(drain_ctx, drain_gen);
    restore    = stage_mode == S_RESTORE && !is_alive(stage_ctx, stage_gen);
    stage_dead = stage_mode == S_HOLD && !is_alive(stage_ctx, stage_gen);

    // A cancel in the cycle of a take leaves the take alone
    if (take_at.size() != 0 && take_at[0] == n && !drain_busy && stage_mode != S_RESTORE && chance(
            1, 2
        )) begin
      stage_dead = 1'b1;
    end
    if (stage_dead) begin
      if (chance(1, 2)) drain = 1'b1;
      else restore = 1'b1;
    end
    if (!drain && !restore) return;

    if (drain) drain_busy = 1'b0;
    if (stage_mode == S_RESTORE && !restore) return;
    if (stage_mode == S_RESTORE && is_alive(stage_ctx, stage_gen)) location[stage_ctx] = LOC_SAVE;
    if (stage_mode == S_HOLD && is_alive(stage_ctx, stage_gen) && location[stage_ctx] == LOC_S)
      location[stage_ctx] = LOC_SAVE;
    if (stage_mode == S_DRAIN && is_alive(stage_ctx, stage_gen) && location[stage_ctx] == LOC_S)
      location[stage_ctx] = drain_busy ? LOC_XFER : LOC_SAVE;
    stage_mode = S_EMPTY;
  endtask

  function automatic bit decide_restore(output tag_t tag);
    int pick;
    int count;
    tag   = '0;
    count = 0;
    pick  = -1;
    if (take_at.size() != 0 || stage_mode == S_RESTORE || load_pending || !chance(1, 3))
      return 1'b0;
    for (int x = 0; x < CONTEXTS; x++) begin
      if (!alive[x] || location[x] != LOC_SAVE) continue;
      if (drain_busy && drain_ctx == x) continue;
      count++;
      if (below(count) == 0) pick = x;
    end
    if (pick < 0) return 1'b0;
    if (stage_mode == S_HOLD && is_alive(stage_ctx, stage_gen) && location[stage_ctx] == LOC_S)
      location[stage_ctx] = LOC_SAVE;
    if (stage_mode == S_DRAIN && is_alive(stage_ctx, stage_gen)) location[stage_ctx] = LOC_XFER;
    stage_mode     = S_RESTORE;
    stage_ctx      = pick;
    stage_gen      = gen[pick];
    location[pick] = LOC_RESTORE;
    tag            = tag_of(pick);
    return 1'b1;
  endfunction

  // Aborts land on a restoring or draining context more often than on others,
  // so each cancel meets the other transfer still running
  task automatic random_abort();
    int x;
    if (stage_mode == S_RESTORE && chance(1, drain_busy ? 8 : 40)) begin
      x = stage_ctx;
    end else if (drain_busy && stage_mode == S_RESTORE && chance(1, 8)) begin
      x = drain_ctx;
    end else if (chance(1, 150)) begin
      x = below(CONTEXTS);
    end else begin
      return;
    end
    if (!alive[x] || location[x] == LOC_RUN || location[x] == LOC_TAKING) return;
    if (issuing && issue_ctx == x) return;
    alive[x] = 1'b0;
  endtask

  task automatic readmit(int n);
    for (int x = 0; x < CONTEXTS; x++) begin
      if (alive[x] || !chance(1, 20)) continue;
      if (n <= busy_until[x]) continue;
      if (stage_mode != S_EMPTY && stage_ctx == x) continue;
      if (drain_busy && drain_ctx == x) continue;
      if (issuing && issue_ctx == x) continue;
      if (x inside {take_src}) continue;
      gen[x]       = gen[x] + 1'b1;
      alive[x]     = 1'b1;
      next_pass[x] = 0;
      location[x]  = LOC_NONE;
      job_code[x]  = below(2);
    end
  endtask

  // Picks a pass in cycle n. Its first slot follows in n + 1, or later when
  // the hold falls, so that no two slots meet at the accumulate stage. S takes
  // B in the cycle after the last accumulate of every earlier slot, and no
  // earlier than the cycle after the first slot.
  function automatic bit choose_pass(int n);
    int    pick;
    int    count;
    fsrc_e pick_source;
    bit    pick_take;
    int    pick_start;
    int    pick_take_cycle;
    pick            = -1;
    count           = 0;
    pick_source     = FSRC_NONE;
    pick_take       = 1'b0;
    pick_start      = 0;
    pick_take_cycle = 0;
    if (chance(1, 6)) return 1'b0;
    for (int x = 0; x < CONTEXTS; x++) begin
      fsrc_e candidate;
      bit    need_take;
      bit    free;
      int    hold;
      int    start;
      int    take_cycle;
      int    weight;
      if (!alive[x]) continue;
      if (location[x] == LOC_NONE) begin
        candidate = FSRC_NONE;
      end else if (location[x] == LOC_B && b_owner == x && n >= ready_cycle[x]) begin
        candidate = FSRC_B;
      end else if (location[x] == LOC_S && stage_mode == S_HOLD && stage_ctx == x
                   && stage_gen == gen[x] && !drain_busy && take_at.size() == 0) begin
        candidate = FSRC_S;
      end else begin
        continue;
      end
      hold  = code_hold[job_code[x]];
      start = n + 1;
      if (last_acc - ST_ACC - hold + 1 > start) start = last_acc - ST_ACC - hold + 1;
      need_take = b_owner >= 0 && b_owner != x && alive[b_owner]
                  && (location[b_owner] == LOC_RUN || location[b_owner] == LOC_B);
      take_cycle = (last_acc + 1 > start + 1) ? last_acc + 1 : start + 1;
      free = 1'b1;
      if (need_take) begin
        if (take_at.size() == 0) begin
          free = (stage_mode == S_EMPTY || stage_mode == S_HOLD || stage_mode == S_DRAIN)
                 && (!drain_busy || drain_end <= take_cycle);
        end else begin
          // qld_cnu keeps one take pending, so the earlier one fires first
          free = take_at.size() == 1 && take_at[0] <= start && take_cycle >= take_at[0] + CHUNKS;
        end
      end
      if (!free) continue;
      // Self-loops are favoured, as other picks are nearly always open
      weight = (candidate == FSRC_B) ? 4 : 1;
      count += weight;
      if (below(count) < weight) begin
        pick            = x;
        pick_source     = candidate;
        pick_take       = need_take;
        pick_start      = start;
        pick_take_cycle = take_cycle;
      end
    end
    if (pick < 0) return 1'b0;

    issuing     = 1'b1;
    issue_ctx   = pick;
    issue_code  = job_code[pick];
    issue_hold  = code_hold[issue_code];
    issue_pass  = next_pass[pick];
    issue_slot  = 0;
    issue_start = pick_start;
    issue_take  = pick_take;
    issue_quiet = chance(1, 3);
    if (pick_source == FSRC_B && n == ready_cycle[pick]) seen_tight_loop++;
    if (last_acc == n + ST_ACC + last_hold) begin
      if (issue_hold < last_hold) seen_hold_fall++;
      if (issue_hold > last_hold) seen_hold_rise++;
    end
    next_pass[pick]++;
    if (pick_source == FSRC_S) stage_mode = S_EMPTY;
    if (pick_take) begin
      location[b_owner] = LOC_TAKING;
      take_at.push_back(pick_take_cycle);
      take_src.push_back(b_owner);
      if (pick_take_cycle > pick_start + 1) seen_take_waits++;
      if (pick_take_cycle < pick_start + ST_ACC + issue_hold) seen_take_before_first++;
    end
    location[pick] = LOC_RUN;
    b_owner        = pick;

    // F loads in the cycle of the pick or just before the first slot
    load_pending   = pick_source != FSRC_NONE;
    load_source    = pick_source;
    load_at        = chance(1, 2) ? n : pick_start - 1;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of bench state
  // ---------------------------------------------------------------------------
  task automatic clear_state();
    for (int r = 0; r < MAX_ROWS; r++) begin
      ref_b_known[r] = 1'b0;
      ref_f_known[r] = 1'b0;
      ref_s_known[r] = 1'b0;
      exp_drain_known[r] = 1'b0;
    end
    ref_b_tag   = '0;
    ref_f_tag   = '0;
    ref_f_valid = 1'b0;
    ref_s_tag   = '0;
    ref_s_holds = 1'b0;
    ref_weight  = '0;
    results.delete();
    for (int l = 0; l < LANES; l++) front_active[l] = 1'b0;
    front_meta            = '0;
    exp_c2v               = '0;
    exp_c2v_meta          = '0;
    exp_drain_active      = 1'b0;
    exp_restore_active    = 1'b0;
    exp_restore_fill      = 1'b0;
    exp_restore_fill_last = 1'b0;
    exp_drain_done        = -1;
    exp_restore_done      = -1;
    exp_loaded            = -1;
    for (int k = 0; k < RING; k++) begin
      acc_at[k]         = '0;
      acc_filed[k]      = 1'b0;
      quiet_at[k]       = 1'b0;
      flips_filed[k]    = 1'b0;
      flips_at[k]       = '0;
      flips_value_at[k] = '0;
    end
    for (int x = 0; x < CONTEXTS; x++) begin
      alive[x]       = 1'b0;
      location[x]    = LOC_NONE;
      next_pass[x]   = 0;
      ready_cycle[x] = 0;
      busy_until[x]  = 0;
      for (int c = 0; c < CHUNKS; c++) save_written[x][c] = 1'b0;
      for (int r = 0; r < MAX_ROWS; r++) ref_save_known[x][r] = 1'b0;
    end
    stage_mode = S_EMPTY;
    stage_ctx  = 0;
    stage_gen  = '0;
    drain_busy = 1'b0;
    take_at.delete();
    take_src.delete();
    b_owner      = -1;
    issuing      = 1'b0;
    issue_hold   = 0;
    last_hold    = 0;
    last_acc     = -1;
    load_pending = 1'b0;
    load_at      = -1;
    load_source  = FSRC_NONE;
  endtask

  task automatic drive_idle();
    slot             <= '0;
    f_load           <= 1'b0;
    f_src            <= FSRC_NONE;
    sign_rdata       <= '0;
    acc_meta         <= '0;
    acc_data         <= '0;
    pass_flips_valid <= 1'b0;
    pass_flips       <= '0;
    restore_valid    <= 1'b0;
    restore_tag      <= '0;
    s_cancel_drain   <= 1'b0;
    s_cancel_restore <= 1'b0;
    save_rd_data     <= '0;
  endtask

  // ---------------------------------------------------------------------------
  // Output checks for the cycle that just ended
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    logic [SAVE_W-1:0] chunk;
    logic [SAVE_W-1:0] mask;

    check(c2v_meta == exp_c2v_meta, "c2v_meta_o differs from the slot two cycles earlier");
    for (int l = 0; l < LANES; l++) begin
      check(c2v[l] == exp_c2v[l], $sformatf(
            "c2v of lane %0d (slot col %0d pass %0d)", l, exp_c2v_meta.col, exp_c2v_meta.pass));
    end

    for (int l = 0; l < LANES; l++) begin
      bit valid;
      valid = acc_meta.valid && acc_meta.lane[l].valid;
      check(sign_wr_valid[l] == valid, $sformatf("sign write valid of lane %0d", l));
      if (valid) begin
        logic [Z-1:0] signs;
        for (int i = 0; i < Z; i++) signs[i] = acc_data[l][i][MSG_W-1];
        check(
            sign_wr_addr[l] == acc_meta.lane[l].saddr && sign_wr_tag == acc_meta.tag
              && sign_wr_data[l] == signs,
            $sformatf("sign write of lane %0d", l));
      end
    end

    if (results.size() != 0 && results[0].due == cycle) begin
      check(
          pass_result_valid && pass_result.tag == results[0].tag
            && pass_result.syn_weight == results[0].weight
            && pass_result.flips == results[0].flips,
          $sformatf(
          "pass result: got valid %0d weight %0d flips %0d, want weight %0d flips %0d",
          pass_result_valid,
          pass_result.syn_weight,
          pass_result.flips,
          results[0].weight,
          results[0].flips
          ));
      void'(results.pop_front());
    end else begin
      check(!pass_result_valid, "unexpected pass result");
    end

    check(s_loaded == (exp_loaded == cycle), "s_loaded_o timing");
    if (exp_loaded == cycle) check(s_loaded_tag == exp_loaded_tag, "s_loaded_tag_o");

    check(save_wr_valid == (exp_drain_active && !s_cancel_drain), "save write valid");
    if (exp_drain_active && !s_cancel_drain && save_wr_valid) begin
      chunk = exp_drain_data[exp_drain_index*SAVE_W+:SAVE_W];
      mask  = exp_drain_mask[exp_drain_index*SAVE_W+:SAVE_W];
      check(save_wr_addr == SAVE_AW'(exp_drain_index) && save_wr_tag == exp_drain_tag, $sformatf(
            "save write to chunk %0d, want %0d", save_wr_addr, exp_drain_index));
      check(((save_wr_data ^ chunk) & mask) == '0, "save write data");
    end
    check(drain_done == (exp_drain_done == cycle), "drain_done_o timing");

    check(save_rd_valid == (exp_restore_active && !s_cancel_restore), "save read valid");
    if (exp_restore_active && !s_cancel_restore && save_rd_valid) begin
      check(save_rd_addr == SAVE_AW'(exp_restore_index) && save_rd_tag == exp_restore_tag,
            $sformatf("save read of chunk %0d, want %0d", save_rd_addr, exp_restore_index));
    end
    check(restore_done == (exp_restore_done == cycle), "restore_done_o timing");
  endtask

  // ---------------------------------------------------------------------------
  // Model update with the inputs of the cycle that just ended
  // ---------------------------------------------------------------------------
  task automatic update_model();
    bit take;
    int offset;
    take = take_at.size() != 0 && take_at[0] == cycle;

    // Save RAM stand-in
    if (save_wr_valid) begin
      if (int'(save_wr_tag.ctx) < CONTEXTS && int'(save_wr_addr) < CHUNKS) begin
        save_ram[int'(save_wr_tag.ctx)][int'(save_wr_addr)] = save_wr_data;
        save_written[int'(save_wr_tag.ctx)][int'(save_wr_addr)] = 1'b1;
      end else begin
        check(1'b0, "save write outside the bench contexts");
      end
    end

    // c2v stages
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < Z; i++) begin
        int value;
        if (front_active[l]) begin
          value = (front_sign[l][i] ^ sign_rdata[l][i]) ? -front_mag[l][i] : front_mag[l][i];
          exp_c2v[l][i] = MSG_W'(value);
        end else begin
          exp_c2v[l][i] = '0;
        end
      end
    end
    exp_c2v_meta = front_meta;

    offset = code_offset[slot.code];
    for (int l = 0; l < LANES; l++) begin
      int row;
      front_active[l] = slot.valid && slot.lane[l].valid && slot.pass != '0;
      if (slot.valid && slot.lane[l].valid && slot.pass == '0) seen_pass0_lanes++;
      if (!front_active[l]) continue;
      row = int'(slot.lane[l].row);
      check(ref_f_valid && ref_f_tag == slot.tag, "bench issued a pass whose state is not in F");
      check(row < MAX_ROWS && ref_f_known[row], "bench read an F row never written");
      if (row >= MAX_ROWS) continue;
      if (row % LANES != l) seen_far_row++;
      seen_lane_row[l][row]++;
      for (int i = 0; i < Z; i++) begin
        state_t st;
        int     m;
        st = ref_f[row][i];
        if (slot.lane[l].pos == st.idx) begin
          m = int'(st.min2);
          seen_idx_hit++;
        end else begin
          m = int'(st.min1);
        end
        if (m > 0 && m <= offset) seen_floor++;
        front_mag[l][i]  = (m > offset) ? m - offset : 0;
        front_sign[l][i] = st.sign;
      end
    end
    front_meta = slot;

    // Cancels act first, each on its own transfer
    if (s_cancel_drain) begin
      if (exp_drain_active) seen_cancel_drain++;
      if (exp_drain_active && (exp_restore_active || exp_restore_fill))
        seen_cancel_drain_in_restore++;
      if (take) seen_cancel_take++;
      exp_drain_active = 1'b0;
      ref_s_holds = 1'b0;
    end
    if (s_cancel_restore) begin
      if (exp_restore_active || exp_restore_fill) seen_cancel_restore++;
      if (exp_drain_active && (exp_restore_active || exp_restore_fill))
        seen_cancel_restore_in_drain++;
      if (take) seen_cancel_take++;
      exp_restore_active = 1'b0;
      exp_restore_fill = 1'b0;
      ref_s_holds = 1'b0;
    end

    // F load reads S and B as they were during the cycle
    if (f_load) begin
      if (f_src == FSRC_S) begin
        seen_f_load_s++;
        check(ref_s_holds, "bench loaded F from an S that holds nothing");
        ref_f       = ref_s;
        ref_f_known = ref_s_known;
        ref_f_tag   = ref_s_tag;
        ref_f_valid = ref_s_holds;
      end else begin
        seen_f_load_b++;
        ref_f       = ref_b;
        ref_f_known = ref_b_known;
        ref_f_tag   = ref_b_tag;
        ref_f_valid = 1'b1;
      end
    end

    // Drain progress, then a take, which may land on the last chunk
    if (exp_drain_active) begin
      exp_drain_index++;
      if (exp_drain_index == CHUNKS) begin
        exp_drain_active                        = 1'b0;
        exp_drain_done                          = cycle + 1;
        ref_save[int'(exp_drain_tag.ctx)]       = exp_drain_state;
        ref_save_known[int'(exp_drain_tag.ctx)] = exp_drain_known;
        on_drain_done();
      end
    end
    if (take) begin
      seen_take++;
      if (exp_drain_active || exp_drain_done == cycle + 1) seen_take_last_chunk++;
      ref_s            = ref_b;
      ref_s_known      = ref_b_known;
      ref_s_tag        = ref_b_tag;
      ref_s_holds      = 1'b1;
      exp_drain_state  = ref_b;
      exp_drain_known  = ref_b_known;
      exp_drain_tag    = ref_b_tag;
      exp_drain_active = 1'b1;
      exp_drain_index  = 0;
      exp_loaded       = cycle + 1;
      exp_loaded_tag   = ref_b_tag;
      pack_drain();
      on_take(ref_b_tag);
    end

    // Restore: fill of the read one cycle back, then this cycle's read
    if (exp_restore_fill && exp_restore_fill_last) begin
      ref_s            = ref_save[int'(exp_restore_tag.ctx)];
      ref_s_known      = ref_save_known[int'(exp_restore_tag.ctx)];
      ref_s_tag        = exp_restore_tag;
      ref_s_holds      = 1'b1;
      exp_restore_done = cycle + 1;
      on_restore_done();
    end
    exp_restore_fill = 1'b0;
    if (exp_restore_active) begin
      exp_restore_fill      = 1'b1;
      exp_restore_fill_last = exp_restore_index == CHUNKS - 1;
      exp_restore_index++;
      if (exp_restore_index == CHUNKS) exp_restore_active = 1'b0;
    end
    if (restore_valid) begin
      seen_restore++;
      if (exp_drain_active) seen_restore_in_drain++;
      exp_restore_active = 1'b1;
      exp_restore_index  = 0;
      exp_restore_tag    = restore_tag;
      ref_s_holds        = 1'b0;
    end

    // Accumulation into B
    if (acc_meta.valid) begin
      int weight;
      logic [31:0] rows_seen;
      weight    = acc_meta.pass_first ? 0 : int'(ref_weight);
      rows_seen = '0;
      seen_hold[code_hold[acc_meta.code]]++;
      if (acc_meta.col_first != acc_meta.col_last) seen_split++;
      for (int l = 0; l < LANES; l++) begin
        int row;
        if (!acc_meta.lane[l].valid) continue;
        row = int'(acc_meta.lane[l].row);
        check(row < code_rows[acc_meta.code] && !rows_seen[row],
              "bench issued a slot with a row twice or outside its code");
        rows_seen[row] = 1'b1;
        if (row < MAX_ROWS) seen_lane_write[l][row]++;
        if (acc_meta.lane[l].row_last && int'(acc_meta.lane[l].pos) == 79) seen_row_80++;
        if (acc_meta.lane[l].row_last && int'(acc_meta.lane[l].pos) == 159) seen_row_160++;
        if (acc_meta.lane[l].pos == '0) begin
          ref_b_known[row] = 1'b1;
        end else begin
          check(ref_b_known[row], "bench continued a row never started");
        end
        for (int i = 0; i < Z; i++) begin
          int     v2c;
          int     mag;
          bit     neg;
          bit     hd;
          state_t st;
          v2c = v2c_value(acc_data[l][i][MSG_W-1:0]);
          neg = v2c < 0;
          mag = neg ? -v2c : v2c;
          hd  = acc_data[l][i][MSG_W];
          if (mag == MAG_MAX) seen_saturated++;
          st = ref_b[row][i];
          if (acc_meta.lane[l].pos == '0) begin
            st.sign = neg;
            st.idx = '0;
            st.min2 = MAG_W'(MAG_MAX);
            st.min1 = MAG_W'(mag);
            ref_b_syn[row][i] = hd;
          end else begin
            if (mag < int'(st.min1)) begin
              st.min2 = st.min1;
              st.min1 = MAG_W'(mag);
              st.idx  = acc_meta.lane[l].pos;
            end else if (mag < int'(st.min2)) begin
              st.min2 = MAG_W'(mag);
            end
            st.sign = st.sign ^ neg;
            ref_b_syn[row][i] = ref_b_syn[row][i] ^ hd;
          end
          ref_b[row][i] = st;
          if (acc_meta.lane[l].row_last && ref_b_syn[row][i]) weight++;
          sign_ram[int'(acc_meta.tag.ctx)][l][int'(acc_meta.lane[l].saddr)][i] = neg;
        end
      end
      if (rows_seen[0] && rows_seen[4] && rows_seen[8] && rows_seen[12]) seen_stripe++;
      ref_weight = COUNT_W'(weight);
      ref_b_tag  = acc_meta.tag;
      if (acc_meta.pass_last) begin
        results.push_back('{due: cycle + 3, tag: acc_meta.tag, weight: COUNT_W'(weight),
                          flips: flips_value_at[cycle%RING]});
        seen_results++;
        if (weight == 0) seen_zero_weight++;
        on_result(acc_meta.tag);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Inputs for the next cycle
  // ---------------------------------------------------------------------------
  task automatic schedule(bit stop);
    int                                            n;
    slot_meta_t                                    next_slot;
    logic                                          load;
    fsrc_e                                         source;
    logic                                          restore;
    tag_t                                          tag;
    logic                                          cancel_drain;
    logic                                          cancel_restore;
    slot_meta_t                                    acc;
    bit                                            quiet;
    logic       [       LANES-1:0][Z-1:0][MSG_W:0] data;
    logic       [       LANES-1:0][Z-1:0]          signs;
    bit                                            pass_done;
    logic       [$bits(tag_t)-1:0]                 junk_tag;

    n              = cycle + 1;
    next_slot      = junk_slot();
    load           = 1'b0;
    source         = FSRC_NONE;
    restore        = 1'b0;
    cancel_drain   = 1'b0;
    cancel_restore = 1'b0;
    tag            = '0;
    pass_done      = !issuing;

    if (!stop) begin
      decide_cancel(n, cancel_drain, cancel_restore);
      random_abort();
      readmit(n);
      restore = decide_restore(tag);
    end

    // Slot issue, with bubbles inside passes
    if (issuing && n >= issue_start && !(issue_slot > 0 && chance(1, 10))) begin
      int acc_cycle;
      next_slot.valid      = 1'b1;
      next_slot.tag        = tag_of(issue_ctx);
      next_slot.code       = 1'(issue_code);
      next_slot.pass       = ITER_W'(issue_pass);
      next_slot.pass_first = issue_slot == 0;
      next_slot.pass_last  = issue_slot == code_slots[issue_code] - 1;
      next_slot.s_take_b   = issue_take && issue_slot == 0;
      next_slot.col_first  = code_col_first[issue_code][issue_slot];
      next_slot.col_last   = code_col_last[issue_code][issue_slot];
      next_slot.col        = code_col[issue_code][issue_slot];
      next_slot.lane       = code_slot[issue_code][issue_slot];
      issue_slot++;

      // File the slot under its accumulate cycle
      acc_cycle = n + ST_ACC + issue_hold;
      check(!acc_filed[acc_cycle%RING] && acc_cycle > last_acc,
            "bench issued two slots into one accumulate cycle");
      acc_at[acc_cycle%RING]    = next_slot;
      acc_filed[acc_cycle%RING] = 1'b1;
      quiet_at[acc_cycle%RING]  = issue_quiet;
      last_acc                  = acc_cycle;

      if (next_slot.pass_last) begin
        flips_filed[(acc_cycle-1)%RING] = 1'b1;
        flips_at[(acc_cycle-1)%RING]    = COUNT_W'(below(65536));
        flips_value_at[acc_cycle%RING]  = flips_at[(acc_cycle-1)%RING];
        issuing                         = 1'b0;
        pass_done                       = 1'b1;
        last_hold                       = issue_hold;
        busy_until[issue_ctx]           = n + ST_RESULT + issue_hold;
        ready_cycle[issue_ctx]          = n + ST_RESULT + issue_hold + 1;
      end
    end
    if (pass_done && !stop) void'(choose_pass(n));
    if (load_pending && load_at == n) begin
      load         = 1'b1;
      source       = load_source;
      load_pending = 1'b0;
    end

    // Accumulate-stage inputs filed for this cycle
    acc = acc_filed[n%RING] ? acc_at[n%RING] : junk_slot();
    quiet = acc_filed[n%RING] && quiet_at[n%RING];
    acc_filed[n%RING] = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < Z; i++) begin
        int value;
        bit hd;
        if (acc.valid && acc.lane[l].valid) begin
          int limit;
          limit = code_limit[acc.code];
          case (below(
              8
          ))
            0: value = 0;
            1: value = limit;
            2: value = -limit;
            3: value = below(5) - 2;
            default: value = below(2 * limit + 1) - limit;
          endcase
          if (value > limit) value = limit;
          if (value < -limit) value = -limit;
          hd = quiet ? 1'b0 : 1'(below(2));
        end else begin
          value = below(1 << MSG_W);
          hd    = 1'(below(2));
        end
        data[l][i] = {hd, MSG_W'(value)};
      end
    end

    // Own signs for the slot of this cycle
    for (int l = 0; l < LANES; l++) begin
      if (slot.valid && slot.lane[l].valid && slot.pass != '0
          && int'(slot.tag.ctx) < CONTEXTS) begin
        signs[l] = sign_ram[int'(slot.tag.ctx)][l][int'(slot.lane[l].saddr)];
      end else begin
        for (int i = 0; i < Z; i++) signs[l][i] = 1'(below(2));
      end
    end

    pass_flips_valid <= flips_filed[n%RING];
    pass_flips       <= flips_filed[n%RING] ? flips_at[n%RING] : COUNT_W'(below(65536));
    flips_filed[n%RING] = 1'b0;

    slot          <= next_slot;
    f_load        <= load;
    f_src         <= load ? source : fsrc_e'(2'(below(4)));
    sign_rdata    <= signs;
    acc_meta      <= acc;
    acc_data      <= data;
    restore_valid <= restore;
    junk_tag = $bits(tag_t)'(below(1 << $bits(tag_t)));
    restore_tag      <= restore ? tag : junk_tag;
    s_cancel_drain   <= cancel_drain;
    s_cancel_restore <= cancel_restore;

    if (save_rd_valid) begin
      check(
          int'(save_rd_tag.ctx) < CONTEXTS && int'(save_rd_addr) < CHUNKS
            && save_written[int'(save_rd_tag.ctx)][int'(save_rd_addr)],
          "restore read an unwritten save word");
      save_rd_data <= save_ram[int'(save_rd_tag.ctx)][int'(save_rd_addr)];
    end else begin
      save_rd_data <= '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  function automatic bit in_reset(int c);
    return c < 4 || (c >= RESET_EVERY && c % RESET_EVERY < RESET_LEN);
  endfunction

  task automatic report_coverage();
    int read_pairs;
    int write_pairs;
    read_pairs  = 0;
    write_pairs = 0;
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < MAX_ROWS; r++) begin
        if (seen_lane_row[l][r] != 0) read_pairs++;
        if (seen_lane_write[l][r] != 0) write_pairs++;
      end
    end
    $display("cnu Z=%0d MSG_W=%0d MAX_ROWS=%0d: %0d takes (%0d on a last chunk, %0d waiting,", Z,
             MSG_W, MAX_ROWS, seen_take, seen_take_last_chunk, seen_take_waits,
             " %0d before the first accumulate), %0d restores (%0d in a drain),",
             seen_take_before_first, seen_restore, seen_restore_in_drain,
             " cancels %0d/%0d/%0d/%0d/%0d, F loads %0d from S and %0d from B,", seen_cancel_drain,
             seen_cancel_restore, seen_cancel_take, seen_cancel_drain_in_restore,
             seen_cancel_restore_in_drain, seen_f_load_s, seen_f_load_b,
             " %0d pass results (%0d with weight 0)", seen_results, seen_zero_weight);
    $display("cnu Z=%0d MSG_W=%0d MAX_ROWS=%0d: lane-row pairs %0d read and %0d written of %0d,",
             Z, MSG_W, MAX_ROWS, read_pairs, write_pairs, LANES * MAX_ROWS, " far rows %0d,",
             seen_far_row, " stripes %0d, rows of 80 %0d and 160 %0d, split slots %0d,",
             seen_stripe, seen_row_80, seen_row_160, seen_split, " holds %0d/%0d/%0d/%0d/%0d,",
             seen_hold[0], seen_hold[1], seen_hold[2], seen_hold[3], seen_hold[4],
             " hold falls %0d and rises %0d, self-loops at 14 + H %0d", seen_hold_fall,
             seen_hold_rise, seen_tight_loop);
    check(seen_take >= 5, $sformatf("coverage: %0d takes", seen_take));
    check(seen_take_last_chunk >= 1, "coverage: no take on the last drain chunk");
    check(seen_take_waits >= 5, $sformatf("coverage: %0d takes waiting", seen_take_waits));
    check(seen_take_before_first >= 5, $sformatf(
          "coverage: %0d takes before the first accumulate", seen_take_before_first));
    check(seen_restore >= 5, $sformatf("coverage: %0d restores", seen_restore));
    check(seen_restore_in_drain >= 2, $sformatf(
          "coverage: %0d restores in a drain", seen_restore_in_drain));
    check(seen_cancel_drain >= 1, "coverage: no cancel during a drain");
    check(seen_cancel_restore >= 1, "coverage: no cancel during a restore");
    check(seen_cancel_take >= 1, "coverage: no cancel in a take cycle");
    check(seen_cancel_drain_in_restore >= 1, "coverage: no drain cancel during a restore");
    check(seen_cancel_restore_in_drain >= 1, "coverage: no restore cancel during a drain");
    check(seen_f_load_s >= 5, $sformatf("coverage: %0d F loads from S", seen_f_load_s));
    check(seen_f_load_b >= 5, $sformatf("coverage: %0d F loads from B", seen_f_load_b));
    check(seen_results >= 50, $sformatf("coverage: %0d pass results", seen_results));
    check(seen_zero_weight >= 3, $sformatf("coverage: %0d zero-weight results", seen_zero_weight));
    check(seen_pass0_lanes >= 50, "coverage: too few pass-0 lanes");
    check(seen_floor >= 50, "coverage: too few c2v at the offset floor");
    check(seen_idx_hit >= 50, "coverage: too few edges at idx");
    check(seen_saturated >= 50, "coverage: too few saturated v2c");
    check(read_pairs == LANES * MAX_ROWS && write_pairs == LANES * MAX_ROWS, $sformatf(
          "coverage: lanes read %0d and wrote %0d of %0d lane-row pairs",
          read_pairs,
          write_pairs,
          LANES * MAX_ROWS
          ));
    check(MAX_ROWS < STRIPE_ROWS || seen_stripe >= 5, $sformatf(
          "coverage: %0d slots on rows 0, 4, 8 and 12", seen_stripe));
    check(seen_row_80 >= 5 && seen_row_160 >= 5, $sformatf(
          "coverage: %0d rows of 80 edges and %0d of 160", seen_row_80, seen_row_160));
    check(seen_split >= 20, $sformatf("coverage: %0d slots of split columns", seen_split));
    for (int h = 0; h <= MAX_HOLD; h++) begin
      check(seen_hold[h] >= 100, $sformatf("coverage: %0d slots with hold %0d", seen_hold[h], h));
    end
    check(seen_tight_loop >= 20, $sformatf(
          "coverage: %0d self-loops at the shortest turnaround", seen_tight_loop));
    check(seen_hold_fall >= 5 && seen_hold_rise >= 5, $sformatf(
          "coverage: %0d hold falls and %0d rises between passes", seen_hold_fall, seen_hold_rise));
  endtask

  // Checks and drives at each rising edge. DUT inputs change by nonblocking
  // assignment, so the edge samples the values of the cycle that ends there.
  initial begin
    bit stop;
    rng    = SEED * 64'h9e37_79b9_7f4a_7c15 + 1;
    passed = 0;
    failed = 0;
    cycle  = 0;
    rst_ni = 1'b0;
    done_o = 1'b0;
    epoch  = 0;
    for (int x = 0; x < CONTEXTS; x++) gen[x] = GEN_W'(x);
    clear_state();
    make_codes(0);
    drive_idle();
    forever begin
      @(posedge clk_i);
      stop = cycle >= CYCLES;
      if (!rst_ni) begin
        clear_state();
        // Each reset in mid-traffic brings new codes
        if (cycle >= RESET_EVERY && cycle % RESET_EVERY == 0) begin
          epoch++;
          make_codes(epoch);
        end
      end else begin
        check_outputs();
        update_model();
      end
      rst_ni <= !in_reset(cycle + 1);
      if (in_reset(cycle + 1)) begin
        drive_idle();
      end else begin
        schedule(stop);
      end
      if (cycle == CYCLES + TAIL) begin
        check(results.size() == 0 && !exp_drain_active && !exp_restore_active && !issuing,
              "work left at the end");
        report_coverage();
        done_o <= 1'b1;
      end
      cycle++;
    end
  end

  assign passed_o = passed;
  assign failed_o = failed;

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
