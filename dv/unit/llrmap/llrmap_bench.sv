// =============================================================================
// llrmap_bench.sv : random sense loads against qld_llrmap and qld_ctxmem
// =============================================================================

module llrmap_bench
  import qld_pkg::*;
#(
    parameter int unsigned Z       = 16,
    parameter int unsigned NUM_CTX = 3,
    parameter int unsigned COLS_A  = 7,
    parameter int unsigned COLS_B  = 12,
    parameter longint      SEED    = 1,
    parameter int unsigned LOADS   = 150
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned MSG_W = 5;
  localparam int unsigned MAX_ROWS = 4;
  localparam int unsigned SAVE_CHUNKS = save_chunks(Z, MSG_W, MAX_ROWS);
  localparam int unsigned SAVE_AW = clog2_min1(SAVE_CHUNKS);
  localparam int unsigned TIMEOUT = 300;
  localparam int unsigned MAX_SHOW = 10;

  typedef logic [LLR_ENTRIES-1:0][LLR_W-1:0] llr_table_t;

  typedef enum int {
    KIND_CLEAN,
    KIND_SKIP,
    KIND_DUPLICATE,
    KIND_SWAP,
    KIND_PLANE,
    KIND_NO_LAST_PLANE,
    KIND_LONG_SEGMENT,
    KIND_TRUNCATE,
    KIND_EXTRA,
    KINDS
  } kind_e;

  typedef struct {
    int unsigned plane;
    int unsigned beat;
    bit          last;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                                                     s_valid;
  logic                                                     s_ready;
  logic        [    AXIS_W-1:0]                             s_data;
  sense_user_t                                              s_user;
  logic                                                     s_last;
  ctx_info_t   [   NUM_CTX-1:0]                             ctx_info;
  code_cfg_t   [CODE_SLOTS-1:0]                             code_cfg;
  logic        [LLR_TABLES-1:0][LLR_ENTRIES-1:0][LLR_W-1:0] llr_tables;
  logic                                                     admit_valid;
  logic        [     CTX_W-1:0]                             admit_ctx;
  logic        [     TBL_W-1:0]                             admit_tbl;
  logic                                                     wr_valid;
  tag_t                                                     wr_tag;
  logic        [     COL_W-1:0]                             wr_addr;
  logic                                                     wr_merge;
  logic                                                     wr_map;
  logic        [         Z-1:0][      LLR_W-1:0]            wr_data;
  logic        [         Z-1:0]                             wr_soft;
  llr_table_t                                               wr_table;
  logic                                                     wr_ready;
  logic        [   NUM_CTX-1:0][      COL_W-1:0]            load_cols;
  logic                                                     end_valid;
  tag_t                                                     end_tag;
  reason_e                                                  end_reason;
  logic                                                     stray;
  slot_meta_t                                               slot;
  logic        [   NUM_CTX-1:0][          Z-1:0][LLR_W-1:0] ctx_rdata;
  logic        [   NUM_CTX-1:0]                             ctx_ready;
  logic        [         Z-1:0][      LLR_W-1:0]            chan_rdata;

  qld_llrmap #(
      .Z      (Z),
      .NUM_CTX(NUM_CTX)
  ) u_llrmap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axis_tvalid_i  (s_valid),
      .s_axis_tready_o  (s_ready),
      .s_axis_tdata_i   (s_data),
      .s_axis_tuser_i   (s_user),
      .s_axis_tlast_i   (s_last),
      .ctx_info_i       (ctx_info),
      .code_cfg_i       (code_cfg),
      .llr_tables_i     (llr_tables),
      .admit_valid_i    (admit_valid),
      .admit_ctx_i      (admit_ctx),
      .admit_tbl_i      (admit_tbl),
      .load_timeout_i   (TIMEOUT_W'(TIMEOUT)),
      .chan_wr_valid_o  (wr_valid),
      .chan_wr_tag_o    (wr_tag),
      .chan_wr_addr_o   (wr_addr),
      .chan_wr_merge_o  (wr_merge),
      .chan_wr_map_o    (wr_map),
      .chan_wr_data_o   (wr_data),
      .chan_wr_soft_o   (wr_soft),
      .chan_wr_table_o  (wr_table),
      .chan_wr_ready_i  (wr_ready),
      .load_cols_o      (load_cols),
      .load_end_valid_o (end_valid),
      .load_end_tag_o   (end_tag),
      .load_end_reason_o(end_reason),
      .stray_o          (stray)
  );

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ LANES-1:0][Z-1:0] sign_rdata;
    logic [     Z-1:0]        hd_rdata;
    logic [SAVE_W-1:0]        save_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    qld_ctxmem #(
        .Z       (Z),
        .MSG_W   (MSG_W),
        .MAX_ROWS(MAX_ROWS),
        .INDEX   (ctx)
    ) u_ctxmem (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .owner_valid_i  (ctx_info[ctx].state != CTX_FREE),
        .owner_i        (ctx_info[ctx].tag),
        .slot_i         (slot),
        .chan_rdata_o   (ctx_rdata[ctx]),
        .sign_rdata_o   (sign_rdata),
        .sign_wr_valid_i('0),
        .sign_wr_tag_i  ('0),
        .sign_wr_addr_i ('0),
        .sign_wr_data_i ('0),
        .hd_wr_valid_i  (1'b0),
        .hd_wr_tag_i    ('0),
        .hd_wr_addr_i   ('0),
        .hd_wr_data_i   ('0),
        .hd_rd_valid_i  (1'b0),
        .hd_rd_tag_i    ('0),
        .hd_rd_addr_i   ('0),
        .hd_rdata_o     (hd_rdata),
        .chan_wr_valid_i(wr_valid),
        .chan_wr_tag_i  (wr_tag),
        .chan_wr_addr_i (wr_addr),
        .chan_wr_merge_i(wr_merge),
        .chan_wr_map_i  (wr_map),
        .chan_wr_data_i (wr_data),
        .chan_wr_soft_i (wr_soft),
        .chan_wr_table_i(wr_table),
        .chan_wr_ready_o(ctx_ready[ctx]),
        .save_wr_valid_i(1'b0),
        .save_wr_tag_i  ('0),
        .save_wr_addr_i (SAVE_AW'(0)),
        .save_wr_data_i ('0),
        .save_rd_valid_i(1'b0),
        .save_rd_tag_i  ('0),
        .save_rd_addr_i (SAVE_AW'(0)),
        .save_rd_data_o (save_rdata)
    );
  end

  always_comb begin
    chan_rdata = '0;
    for (int ctx = 0; ctx < int'(NUM_CTX); ctx++) chan_rdata = chan_rdata | ctx_rdata[ctx];
  end

  assign wr_ready = &ctx_ready;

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

  function automatic logic [Z-1:0] random_bits();
    logic [Z-1:0] bits;
    for (int i = 0; i < int'(Z); i += 64) begin
      longint unsigned word = next_random();
      for (int b = 0; b < 64 && i + b < int'(Z); b++) bits[i+b] = word[b];
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------
  // The linter takes class members for unused signals and wants the class in a file of its own
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class load_c;
    int unsigned         ctx;
    int unsigned         gen;
    int unsigned         planes;
    int unsigned         code;
    int unsigned         cols;
    int unsigned         tbl;
    kind_e               kind;
    llr_table_t          entries;
    logic        [Z-1:0] bits          [];
    beat_t               script        [$ ];
    int unsigned         sent;
    reason_e             reason;
    int unsigned         extra;
    bit                  ended;
    int                  first_cycle;
    int                  last_transfer;
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [Z-1:0][LLR_W-1:0] expected_word(load_c load, int unsigned col);
    logic [Z-1:0][LLR_W-1:0] word;
    for (int i = 0; i < int'(Z); i++) begin
      int unsigned index;
      index = 4 * int'(load.bits[col][i]);
      for (int unsigned plane = 1; plane < load.planes; plane++) begin
        index += int'(load.bits[plane*load.cols+col][i]);
      end
      word[i] = load.entries[index];
    end
    return word;
  endfunction

  // Clean beats in segments of 1 to 16 that always end at a plane end
  function automatic void clean_script(load_c load);
    int unsigned left;
    load.script.delete();
    for (int unsigned plane = 0; plane < load.planes; plane++) begin
      left = 0;
      for (int unsigned beat = 0; beat < load.cols; beat++) begin
        beat_t entry;
        if (left == 0) left = below(2) != 0 ? SEG_BEATS : 1 + below(SEG_BEATS);
        left--;
        entry.plane = plane;
        entry.beat  = beat;
        entry.last  = (left == 0) || (beat == load.cols - 1);
        if (entry.last) left = 0;
        load.script.push_back(entry);
      end
    end
  endfunction

  function automatic void damage_script(load_c load);
    int unsigned size;
    int unsigned at;
    beat_t       entry;
    size = load.script.size();
    at   = below(size);
    case (load.kind)
      KIND_SKIP: load.script.delete(at);
      KIND_SWAP: begin
        if (size < 2) begin
          load.kind = KIND_EXTRA;
          load.script.push_back(load.script[0]);
        end else begin
          if (at + 1 == size) at--;
          entry = load.script[at];
          load.script[at] = load.script[at+1];
          load.script[at+1] = entry;
        end
      end
      KIND_DUPLICATE: load.script.insert(at, load.script[at]);
      KIND_PLANE: load.script[at].plane = (load.script[at].plane + 1 + below(3)) % MAX_PLANES;
      KIND_NO_LAST_PLANE: begin
        at = (below(load.planes) + 1) * load.cols - 1;
        load.script[at].last = 1'b0;
      end
      KIND_LONG_SEGMENT: begin
        if (load.cols > SEG_BEATS) begin
          for (int unsigned beat = 0; beat <= SEG_BEATS; beat++) load.script[beat].last = 1'b0;
        end else begin
          load.kind = KIND_NO_LAST_PLANE;
          load.script[load.cols-1].last = 1'b0;
        end
      end
      KIND_TRUNCATE: while (load.script.size() > at) void'(load.script.pop_back());
      KIND_EXTRA: begin
        entry = load.script[size-1];
        load.script.push_back(entry);
      end
      default: ;
    endcase
  endfunction

  // Outcome by the rules of the interface specification, section 4.4
  function automatic void expect_outcome(load_c load);
    int unsigned needed;
    int unsigned seg;
    bit          bad;
    needed = load.planes * load.cols;
    seg    = 0;
    bad    = 1'b0;
    for (int unsigned n = 0; n < needed && n < load.script.size(); n++) begin
      beat_t entry = load.script[n];
      int unsigned plane = n / load.cols;
      int unsigned beat = n % load.cols;
      if (!bad) begin
        if (entry.plane != plane || entry.beat != beat) bad = 1'b1;
        else if (beat == load.cols - 1 && !entry.last) bad = 1'b1;
        else if (seg == SEG_BEATS - 1 && !entry.last) bad = 1'b1;
      end
      seg = entry.last ? 0 : seg + 1;
    end
    if (load.script.size() >= needed) begin
      load.reason = bad ? REASON_INPUT : REASON_NONE;
      load.extra  = load.script.size() - needed;
    end else begin
      load.reason = bad ? REASON_INPUT : REASON_TIMEOUT;
      load.extra  = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int passed;
  int failed;
  int cycle;

  function automatic void report(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= int'(MAX_SHOW)) begin
        $display("llrmap Z=%0d cycle %0d: %s", Z, cycle, what);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  load_c       slot_load       [NUM_CTX];
  int unsigned gen_count       [NUM_CTX];
  int unsigned readout_col     [NUM_CTX];
  bit          reading         [NUM_CTX];
  int unsigned started;
  int unsigned finished;
  int unsigned strays_expected;
  int unsigned strays_seen;
  int unsigned kind_seen       [  KINDS];
  int          seg_owner;
  int unsigned rotate;
  bit          beat_is_load;
  bit          beat_fires;
  bit          read_pending;
  int unsigned read_ctx;
  int unsigned read_col;
  int          admit_pending;

  function automatic void clear_state();
    for (int ctx = 0; ctx < int'(NUM_CTX); ctx++) begin
      if (slot_load[ctx] != null && !slot_load[ctx].ended) started--;
      slot_load[ctx]        = null;
      gen_count[ctx]        = 0;
      reading[ctx]          = 1'b0;
      readout_col[ctx]      = 0;
      ctx_info[ctx]         = '0;
      ctx_info[ctx].tag.ctx = CTX_W'(ctx);
    end
    strays_expected = 0;
    strays_seen     = 0;
    seg_owner       = -1;
    beat_is_load    = 1'b0;
    beat_fires      = 1'b0;
    read_pending    = 1'b0;
    admit_pending   = -1;
    s_valid         = 1'b0;
    admit_valid     = 1'b0;
    slot            = '0;
  endfunction

  function automatic load_c new_load(int unsigned ctx);
    load_c load = new();
    load.ctx    = ctx;
    load.gen    = (gen_count[ctx] + 1) % (1 << GEN_W);
    load.planes = 1 + below(MAX_PLANES);
    load.code   = below(CODE_SLOTS);
    load.cols   = int'(code_cfg[load.code].cols);
    load.tbl    = below(LLR_TABLES);
    load.entries = llr_tables[load.tbl];
    load.kind   = below(2) != 0 ? KIND_CLEAN : kind_e'(1 + below(KINDS - 1));
    load.bits   = new[load.planes * load.cols];
    foreach (load.bits[n]) load.bits[n] = random_bits();
    clean_script(load);
    if (load.kind != KIND_CLEAN) damage_script(load);
    expect_outcome(load);
    // The request rises one cycle after admission and the source answers a
    // cycle later
    load.sent          = 0;
    load.ended         = 1'b0;
    load.first_cycle   = cycle + 2;
    load.last_transfer = cycle + 1;
    return load;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream source
  // ---------------------------------------------------------------------------
  // Segments are taken from the open loads in turn, so no load waits longer
  // than the segments of the others. A stray or stale beat may fall anywhere.
  function automatic void drive_stray();
    int unsigned             ctx;
    logic        [GEN_W-1:0] gen;
    ctx = below(MAX_CTX);
    if (ctx < NUM_CTX && slot_load[ctx] != null && !slot_load[ctx].ended) begin
      gen = GEN_W'(slot_load[ctx].gen - 1 - below(3));
    end else if (ctx < NUM_CTX) begin
      gen = GEN_W'(gen_count[ctx] - below(3));
    end else begin
      gen = GEN_W'(below(1 << GEN_W));
    end
    s_user.tag.ctx = CTX_W'(ctx);
    s_user.tag.gen = gen;
    s_user.plane   = PLANE_W'(below(MAX_PLANES));
    s_user.beat    = COL_W'(below(COLS_A > COLS_B ? COLS_A : COLS_B));
    s_user.job     = JOB_W'(next_random());
    s_last         = below(2) != 0;
    s_data         = {AXIS_W / 64{next_random()}};
    s_valid        = 1'b1;
    beat_is_load   = 1'b0;
  endfunction

  function automatic void drive_beat(load_c load);
    beat_t entry = load.script[load.sent];
    logic [Z-1:0] bits;
    if (entry.plane < load.planes && entry.beat < load.cols) begin
      bits = load.bits[entry.plane*load.cols+entry.beat];
    end else begin
      bits = random_bits();
    end
    s_user.tag.ctx = CTX_W'(load.ctx);
    s_user.tag.gen = GEN_W'(load.gen);
    s_user.plane   = PLANE_W'(entry.plane);
    s_user.beat    = COL_W'(entry.beat);
    s_user.job     = JOB_W'(next_random());
    s_last         = entry.last;
    s_data         = {AXIS_W / 64{next_random()}};
    s_data[Z-1:0]  = bits;
    s_valid        = 1'b1;
    beat_is_load   = 1'b1;
  endfunction

  function automatic bit sending(int ctx);
    return ctx >= 0 && slot_load[ctx] != null && slot_load[ctx].sent < slot_load[ctx].script.size()
        && cycle >= slot_load[ctx].first_cycle;
  endfunction

  function automatic void pick_segment();
    seg_owner = -1;
    for (int n = 0; n < int'(NUM_CTX) && seg_owner < 0; n++) begin
      int ctx = int'((rotate + n) % NUM_CTX);
      if (sending(ctx)) seg_owner = ctx;
    end
    rotate++;
  endfunction

  // Called after the transfer of the beat on the bus
  function automatic void beat_sent();
    if (beat_is_load) begin
      load_c load = slot_load[seg_owner];
      bit    last = load.script[load.sent].last;
      load.sent++;
      load.last_transfer = cycle - 1;
      if (load.sent > load.planes * load.cols) strays_expected++;
      if (last || load.sent == load.script.size()) seg_owner = -1;
    end else begin
      strays_expected++;
    end
  endfunction

  function automatic void choose_beat();
    s_valid = 1'b0;
    if (below(100) < 15) return;
    if (below(100) < 4) begin
      drive_stray();
      return;
    end
    if (!sending(seg_owner)) pick_segment();
    if (seg_owner >= 0) drive_beat(slot_load[seg_owner]);
  endfunction

  // ---------------------------------------------------------------------------
  // Reads: chase reads of clean hard loads, then read-out of finished loads
  // ---------------------------------------------------------------------------
  function automatic void check_read();
    load_c load = slot_load[read_ctx];
    report(chan_rdata === expected_word(load, read_col), $sformatf(
           "ctx %0d column %0d of a %0d-plane load read wrong", read_ctx, read_col, load.planes));
  endfunction

  function automatic void choose_read();
    slot         = '0;
    read_pending = 1'b0;
    for (int ctx = 0; ctx < int'(NUM_CTX); ctx++) begin
      if (!read_pending && reading[ctx] && readout_col[ctx] < slot_load[ctx].cols) begin
        read_ctx = ctx;
        read_col = readout_col[ctx];
        read_pending = 1'b1;
        readout_col[ctx]++;
      end
    end
    if (!read_pending && below(100) < 40) begin
      int ctx = int'(below(NUM_CTX));
      load_c load = slot_load[ctx];
      if (load != null && !load.ended && load.planes == 1 && load.kind == KIND_CLEAN
          && admit_pending != ctx && load_cols[ctx] != '0) begin
        read_ctx     = ctx;
        read_col     = below(int'(load_cols[ctx]));
        read_pending = 1'b1;
      end
    end
    if (read_pending) begin
      slot.valid = 1'b1;
      slot.tag   = ctx_info[read_ctx].tag;
      slot.col   = COL_W'(read_col);
      slot.pass  = '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Load ends
  // ---------------------------------------------------------------------------
  function automatic void check_end();
    int unsigned ctx = int'(end_tag.ctx);
    load_c       load;
    if (ctx >= NUM_CTX || slot_load[ctx] == null || slot_load[ctx].ended) begin
      report(1'b0, $sformatf("load end for context %0d, which has no open load", ctx));
      return;
    end
    load = slot_load[ctx];
    report(int'(end_tag.gen) == int'(load.gen), $sformatf(
           "ctx %0d load end generation %0d, expected %0d", ctx, end_tag.gen, load.gen));
    report(end_reason == load.reason, $sformatf(
           "ctx %0d kind %0d load end reason %0d, expected %0d",
           ctx,
           load.kind,
           end_reason,
           load.reason
           ));
    report(load.sent >= load.script.size() || load.sent >= load.planes * load.cols, $sformatf(
           "ctx %0d load ended after %0d of %0d beats", ctx, load.sent, load.script.size()));
    if (load.script.size() < load.planes * load.cols) begin
      // The timer ends the load in cycle TIMEOUT + 1 after the last transfer
      // or the rise of the request, and the end is reported in the next cycle
      // unless ends of other contexts come first
      int silent = cycle - load.last_transfer;
      report(silent >= int'(TIMEOUT) + 2 && silent <= int'(TIMEOUT + 1 + NUM_CTX), $sformatf(
             "ctx %0d timed out %0d cycles after its last beat", ctx, silent));
    end
    load.ended = 1'b1;
    kind_seen[load.kind]++;
    finished++;
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop: check and drive at the falling edge
  // ---------------------------------------------------------------------------
  initial begin
    for (int t = 0; t < int'(LLR_TABLES); t++) begin
      for (int e = 0; e < int'(LLR_ENTRIES); e++) llr_tables[t][e] = LLR_W'(next_random());
    end
    code_cfg         = '0;
    code_cfg[0].cols = COL_W'(COLS_A);
    code_cfg[1].cols = COL_W'(COLS_B);
    admit_ctx        = '0;
    admit_tbl        = '0;
    s_user           = '0;
    s_last           = 1'b0;
    s_data           = '0;
    done_o           = 1'b0;
    passed           = 0;
    failed           = 0;
    cycle            = 0;
    started          = 0;
    finished         = 0;
    rotate           = 0;
    foreach (kind_seen[k]) kind_seen[k] = 0;
    clear_state();

    while (finished < LOADS) begin
      @(negedge clk_i);
      cycle++;
      if (cycle > 400 * int'(LOADS)) break;
      if (!rst_ni) begin
        clear_state();
        continue;
      end

      // Outputs of the cycle that ends at the next rising edge
      if (read_pending) check_read();
      if (end_valid) check_end();
      if (stray) strays_seen++;
      if (beat_fires) beat_sent();

      // A table write never reaches a load admitted earlier
      if (below(100) < 5) llr_tables[below(LLR_TABLES)] = llr_table_t'(below(32'hffff_ffff));

      // Admission: the context table follows one cycle later
      admit_valid = 1'b0;
      if (admit_pending >= 0) begin
        automatic load_c load = slot_load[admit_pending];
        ctx_info[admit_pending].state   = CTX_LOADING;
        ctx_info[admit_pending].tag.gen = GEN_W'(load.gen);
        ctx_info[admit_pending].code    = load.code != 0;
        ctx_info[admit_pending].sense   = SENSE_W'(load.planes - 1);
        gen_count[admit_pending]        = load.gen;
        admit_pending                   = -1;
      end else if (started < LOADS && below(100) < 30) begin
        automatic int ctx = int'(below(NUM_CTX));
        if (slot_load[ctx] == null) begin
          slot_load[ctx] = new_load(ctx);
          admit_valid    = 1'b1;
          admit_ctx      = CTX_W'(ctx);
          admit_tbl      = TBL_W'(slot_load[ctx].tbl);
          admit_pending  = ctx;
          started++;
        end
      end

      // Read-out after a clean end, then the context is freed
      for (int ctx = 0; ctx < int'(NUM_CTX); ctx++) begin
        automatic load_c load = slot_load[ctx];
        if (load != null && load.ended && !reading[ctx] && load.sent >= load.script.size()) begin
          report(int'(load_cols[ctx]) == int'(load.cols), $sformatf(
                 "ctx %0d shows %0d columns written after its end, expected %0d",
                 ctx,
                 load_cols[ctx],
                 load.cols
                 ));
          reading[ctx]     = load.reason == REASON_NONE;
          readout_col[ctx] = 0;
          if (!reading[ctx]) begin
            ctx_info[ctx].state = CTX_FREE;
            slot_load[ctx]      = null;
          end
        end else if (load != null && reading[ctx] && readout_col[ctx] == load.cols
                     && !(read_pending && read_ctx == ctx)) begin
          reading[ctx]        = 1'b0;
          ctx_info[ctx].state = CTX_FREE;
          slot_load[ctx]      = null;
        end
      end

      choose_read();
      if (!s_valid || beat_fires) choose_beat();
      beat_fires = s_valid && s_ready;
    end

    // Quiet tail for the last stray pulses
    s_valid = 1'b0;
    slot    = '0;
    repeat (8) begin
      @(negedge clk_i);
      if (stray) strays_seen++;
    end

    report(finished == LOADS, $sformatf("%0d of %0d loads ended", finished, LOADS));
    report(strays_seen == strays_expected, $sformatf(
           "%0d stray beats dropped, expected %0d", strays_seen, strays_expected));
    for (int k = 0; k < int'(KINDS); k++) begin
      report(kind_seen[k] != 0, $sformatf("no load of kind %0d ended", k));
    end
    done_o = 1'b1;
  end

  assign passed_o = passed;
  assign failed_o = failed;

endmodule
