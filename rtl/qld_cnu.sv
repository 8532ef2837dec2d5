// =============================================================================
// qld_cnu.sv : check-node banks, c2v generation and accumulation
// =============================================================================

`include "qld_assert.svh"

module qld_cnu
  import qld_pkg::*;
#(
    parameter  int unsigned Z           = 256,
    parameter  int unsigned MSG_W       = 5,
    parameter  int unsigned MAX_ROWS    = 20,
    localparam int unsigned SAVE_CHUNKS = save_chunks(Z, MSG_W, MAX_ROWS),
    localparam int unsigned SAVE_AW     = clog2_min1(SAVE_CHUNKS)
) (
    input logic                       clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The offset is used here, and the row count and hold only in checks
    /* verilator lint_off UNUSEDSIGNAL */
    input code_cfg_t [CODE_SLOTS-1:0] code_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Front: bank F load, issue and c2v
    input  logic                                     f_load_i,
    input  fsrc_e                                    f_src_i,
    input  slot_meta_t                               slot_i,
    input  logic       [LANES-1:0][Z-1:0]            sign_rdata_i,
    output slot_meta_t                               c2v_meta_o,
    output logic       [LANES-1:0][Z-1:0][MSG_W-1:0] c2v_o,

    // Back: accumulation into bank B
    // Column, shift and code fields are only checked, not used, at accumulation
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_meta_t                                   acc_meta_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [LANES-1:0][      Z-1:0][MSG_W:0] acc_data_i,
    output logic       [LANES-1:0]                       sign_wr_valid_o,
    output tag_t                                         sign_wr_tag_o,
    output logic       [LANES-1:0][SADDR_W-1:0]          sign_wr_addr_o,
    output logic       [LANES-1:0][      Z-1:0]          sign_wr_data_o,

    // Pass totals
    input  logic                       pass_flips_valid_i,
    input  logic         [COUNT_W-1:0] pass_flips_i,
    output logic                       pass_result_valid_o,
    output pass_result_t               pass_result_o,

    // Bank S control
    input  logic restore_valid_i,
    input  tag_t restore_tag_i,
    input  logic s_cancel_drain_i,
    input  logic s_cancel_restore_i,
    output logic s_loaded_o,
    output tag_t s_loaded_tag_o,
    output logic drain_done_o,
    output logic restore_done_o,

    // Save RAM port
    output logic               save_wr_valid_o,
    output tag_t               save_wr_tag_o,
    output logic [SAVE_AW-1:0] save_wr_addr_o,
    output logic [ SAVE_W-1:0] save_wr_data_o,
    output logic               save_rd_valid_o,
    output tag_t               save_rd_tag_o,
    output logic [SAVE_AW-1:0] save_rd_addr_o,
    input  logic [ SAVE_W-1:0] save_rd_data_i
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned MAG_W = MSG_W - 1;
  localparam int unsigned CS_W = check_state_width(MSG_W);
  localparam int unsigned ROW_BITS = Z * CS_W;
  localparam int unsigned BANK_W = MAX_ROWS * ROW_BITS;
  localparam int unsigned SYN_W = LANES * Z;
  localparam int unsigned GROUP_W = 64;
  localparam int unsigned GROUPS = (SYN_W + GROUP_W - 1) / GROUP_W;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP_W + 1);
  localparam int unsigned TREE_LEAVES = 1 << $clog2(GROUPS);
  localparam int unsigned FLIP_STAGES = ST_RESULT - ST_FLIPS - 1;

  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  typedef struct packed {
    logic             sign;
    logic [POS_W-1:0] idx;
    logic [MAG_W-1:0] min2;
    logic [MAG_W-1:0] min1;
  } check_t;

  typedef check_t [Z-1:0] row_t;

  // Banks are kept as plain vectors, which elaborate into far fewer cells
  typedef logic [MAX_ROWS-1:0][ROW_BITS-1:0] bank_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    tag_t tag;
  } count_meta_t;

  if (MAX_ROWS < 1 || MAX_ROWS > 2 ** ROW_W) begin : g_rows_check
    $error("MAX_ROWS must fit the row field");
  end
  if (ST_C2V != ST_READ + 1 || ST_FLIPS + 1 != ST_ACC || ST_RESULT != ST_ACC + 3)
  begin : g_stage_check
    $error("qld_cnu stage registers no longer match the stage table");
  end
  if (CS_W != 2 * MAG_W + POS_W + 1 || $bits(check_t) != CS_W) begin : g_width_check
    $error("check state width does not match the check_t layout");
  end

  // ---------------------------------------------------------------------------
  // Adder trees
  // ---------------------------------------------------------------------------
  function automatic logic [GROUP_CNT_W-1:0] count_ones(logic [GROUP_W-1:0] bits);
    logic [GROUP_W-1:0][GROUP_CNT_W-1:0] level;
    for (int i = 0; i < GROUP_W; i++) begin
      level[i] = GROUP_CNT_W'(bits[i]);
    end
    for (int width = GROUP_W >> 1; width > 0; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [COUNT_W-1:0] sum_groups(logic [GROUPS-1:0][GROUP_CNT_W-1:0] counts);
    logic [TREE_LEAVES-1:0][COUNT_W-1:0] level;
    level = '0;
    for (int g = 0; g < GROUPS; g++) begin
      level[g] = COUNT_W'(counts[g]);
    end
    for (int width = TREE_LEAVES >> 1; width > 0; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // ---------------------------------------------------------------------------
  // Banks F and B
  // ---------------------------------------------------------------------------
  bank_t                       bank_f_q;
  bank_t                       bank_b_q;
  bank_t                       bank_s;
  logic  [MAX_ROWS-1:0][Z-1:0] syn_b_q;
  logic                        b_valid_q;
  tag_t                        b_tag_q;

  always_ff @(posedge clk_i) begin
    if (f_load_i) begin
      if (f_src_i == FSRC_S) begin
        bank_f_q <= bank_s;
      end else begin
        bank_f_q <= bank_b_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_tag_q   <= '0;
    end else if (acc_meta_i.valid) begin
      b_valid_q <= 1'b1;
      b_tag_q   <= acc_meta_i.tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Front: F rows, offset and magnitude (cycle 0)
  // ---------------------------------------------------------------------------
  // Every lane reads any row through a one-hot AND-OR of MAX_ROWS inputs,
  // decoded from the row field of the issue register in qld_seq
  logic       [LANES-1:0][MAX_ROWS-1:0]            front_hot;
  row_t       [LANES-1:0]                          front_row;
  logic       [MAG_W-1:0]                          front_offset;
  logic       [LANES-1:0]                          front_active_d;
  logic       [LANES-1:0]                          front_active_q;
  logic       [LANES-1:0][       Z-1:0][MAG_W-1:0] front_mag_d;
  logic       [LANES-1:0][       Z-1:0][MAG_W-1:0] front_mag_q;
  logic       [LANES-1:0][       Z-1:0]            front_sign_d;
  logic       [LANES-1:0][       Z-1:0]            front_sign_q;
  slot_meta_t                                      front_meta_q;

  assign front_offset = code_cfg_i[slot_i.code].offset[MAG_W-1:0];

  always_comb begin
    logic [ROW_BITS-1:0] row;
    for (int l = 0; l < LANES; l++) begin
      row = '0;
      for (int r = 0; r < MAX_ROWS; r++) begin
        front_hot[l][r] = slot_i.lane[l].row == ROW_W'(r);
        row = row | (bank_f_q[r] & {ROW_BITS{front_hot[l][r]}});
      end
      front_row[l]      = row;
      front_active_d[l] = slot_i.valid && slot_i.lane[l].valid && (slot_i.pass != '0);
    end
  end

  always_comb begin
    logic [MAG_W-1:0] magnitude;
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < Z; i++) begin
        magnitude = (slot_i.lane[l].pos == front_row[l][i].idx) ? front_row[l][i].min2
                                                                : front_row[l][i].min1;
        front_mag_d[l][i] = (magnitude > front_offset) ? magnitude - front_offset : '0;
        front_sign_d[l][i] = front_row[l][i].sign;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_active_q <= '0;
      front_meta_q   <= '0;
    end else begin
      front_active_q <= front_active_d;
      front_meta_q   <= slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    front_mag_q  <= front_mag_d;
    front_sign_q <= front_sign_d;
  end

  // ---------------------------------------------------------------------------
  // c2v sign and output (cycle 1)
  // ---------------------------------------------------------------------------
  logic       [LANES-1:0][Z-1:0][MSG_W-1:0] c2v_d;
  logic       [LANES-1:0][Z-1:0][MSG_W-1:0] c2v_q;
  slot_meta_t                               c2v_meta_q;

  always_comb begin
    logic [MSG_W-1:0] value;
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < Z; i++) begin
        value = {1'b0, front_mag_q[l][i]};
        if (!front_active_q[l]) begin
          c2v_d[l][i] = '0;
        end else if (front_sign_q[l][i] ^ sign_rdata_i[l][i]) begin
          c2v_d[l][i] = -value;
        end else begin
          c2v_d[l][i] = value;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2v_meta_q <= '0;
    end else begin
      c2v_meta_q <= front_meta_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c2v_q <= c2v_d;
  end

  assign c2v_o      = c2v_q;
  assign c2v_meta_o = c2v_meta_q;

  // ---------------------------------------------------------------------------
  // Back: bank B update and sign write (accumulate stage)
  // ---------------------------------------------------------------------------
  // Each lane reads its row through a MAX_ROWS-input AND-OR, and each row
  // takes its new state from the one lane that names it in the slot
  logic [   LANES-1:0]               back_valid;
  logic [   LANES-1:0][MAX_ROWS-1:0] back_hot;
  logic [MAX_ROWS-1:0]               back_write;
  row_t [   LANES-1:0]               back_row;
  row_t [   LANES-1:0]               back_new;
  logic [   LANES-1:0][       Z-1:0] back_syn;
  logic [   LANES-1:0][       Z-1:0] back_syn_new;
  row_t [MAX_ROWS-1:0]               write_row;
  logic [MAX_ROWS-1:0][       Z-1:0] write_syn;
  logic [   LANES-1:0][       Z-1:0] row_syn_q;

  always_comb begin
    logic [ROW_BITS-1:0] row;
    logic [       Z-1:0] syn;
    for (int l = 0; l < LANES; l++) begin
      back_valid[l] = acc_meta_i.valid && acc_meta_i.lane[l].valid;
      row           = '0;
      syn           = '0;
      for (int r = 0; r < MAX_ROWS; r++) begin
        back_hot[l][r] = back_valid[l] && acc_meta_i.lane[l].row == ROW_W'(r);
        row = row | (bank_b_q[r] & {ROW_BITS{back_hot[l][r]}});
        syn = syn | (syn_b_q[r] & {Z{back_hot[l][r]}});
      end
      back_row[l] = row;
      back_syn[l] = syn;
    end
  end

  always_comb begin
    logic   [MSG_W-1:0] v2c;
    logic               v2c_sign;
    logic   [MAG_W-1:0] magnitude;
    check_t             old_state;
    check_t             new_state;
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < Z; i++) begin
        v2c       = acc_data_i[l][i][MSG_W-1:0];
        v2c_sign  = v2c[MSG_W-1];
        magnitude = v2c_sign ? MAG_W'(-v2c) : v2c[MAG_W-1:0];
        old_state = back_row[l][i];

        if (acc_meta_i.lane[l].pos == '0) begin
          new_state.sign     = v2c_sign;
          new_state.idx      = '0;
          new_state.min2     = MAG_MAX;
          new_state.min1     = magnitude;
          back_syn_new[l][i] = acc_data_i[l][i][MSG_W];
        end else begin
          new_state.sign = old_state.sign ^ v2c_sign;
          if (magnitude < old_state.min1) begin
            new_state.idx  = acc_meta_i.lane[l].pos;
            new_state.min2 = old_state.min1;
            new_state.min1 = magnitude;
          end else begin
            new_state.idx  = old_state.idx;
            new_state.min2 = (magnitude < old_state.min2) ? magnitude : old_state.min2;
            new_state.min1 = old_state.min1;
          end
          back_syn_new[l][i] = back_syn[l][i] ^ acc_data_i[l][i][MSG_W];
        end
        back_new[l][i] = new_state;
      end
    end
  end

  // Lane select per row
  always_comb begin
    logic [ROW_BITS-1:0] row;
    logic [       Z-1:0] syn;
    for (int r = 0; r < MAX_ROWS; r++) begin
      row           = '0;
      syn           = '0;
      back_write[r] = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        row           = row | (back_new[l] & {ROW_BITS{back_hot[l][r]}});
        syn           = syn | (back_syn_new[l] & {Z{back_hot[l][r]}});
        back_write[r] = back_write[r] | back_hot[l][r];
      end
      write_row[r] = row;
      write_syn[r] = syn;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      if (back_write[r]) begin
        bank_b_q[r] <= write_row[r];
        syn_b_q[r]  <= write_syn[r];
      end
    end
  end

  // Row syndromes leave here, so the count never reads bank B back
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LANES; l++) begin
      row_syn_q[l] <= (back_valid[l] && acc_meta_i.lane[l].row_last) ? back_syn_new[l] : '0;
    end
  end

  always_comb begin
    sign_wr_tag_o = acc_meta_i.tag;
    for (int l = 0; l < LANES; l++) begin
      sign_wr_valid_o[l] = back_valid[l];
      sign_wr_addr_o[l]  = acc_meta_i.lane[l].saddr;
      for (int i = 0; i < Z; i++) begin
        sign_wr_data_o[l][i] = acc_data_i[l][i][MSG_W-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Syndrome count and pass result (three cycles after accumulation)
  // ---------------------------------------------------------------------------
  count_meta_t                                        count_meta_q;
  count_meta_t                                        sum_meta_q;
  logic         [GROUPS*GROUP_W-1:0]                  row_syn_padded;
  logic         [        GROUPS-1:0][GROUP_CNT_W-1:0] group_count_d;
  logic         [        GROUPS-1:0][GROUP_CNT_W-1:0] group_count_q;
  logic         [       COUNT_W-1:0]                  weight_q;
  logic         [       COUNT_W-1:0]                  weight_sum;
  logic         [   FLIP_STAGES-1:0]                  flips_valid_q;
  logic         [   FLIP_STAGES-1:0][    COUNT_W-1:0] flips_q;
  logic                                               pass_result_valid_q;
  pass_result_t                                       pass_result_q;

  assign row_syn_padded = (GROUPS * GROUP_W)'(row_syn_q);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_count_d[g] = count_ones(row_syn_padded[g*GROUP_W+:GROUP_W]);
    end
  end

  assign weight_sum = (sum_meta_q.first ? '0 : weight_q) + sum_groups(group_count_q);

  always_ff @(posedge clk_i) begin
    group_count_q <= group_count_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_meta_q        <= '0;
      sum_meta_q          <= '0;
      weight_q            <= '0;
      flips_valid_q       <= '0;
      flips_q             <= '0;
      pass_result_valid_q <= 1'b0;
      pass_result_q       <= '0;
    end else begin
      count_meta_q.valid <= acc_meta_i.valid;
      count_meta_q.first <= acc_meta_i.pass_first;
      count_meta_q.last  <= acc_meta_i.pass_last;
      count_meta_q.tag   <= acc_meta_i.tag;
      sum_meta_q         <= count_meta_q;
      flips_valid_q[0]   <= pass_flips_valid_i;
      flips_q[0]         <= pass_flips_i;
      for (int s = 1; s < FLIP_STAGES; s++) begin
        flips_valid_q[s] <= flips_valid_q[s-1];
        flips_q[s]       <= flips_q[s-1];
      end
      if (sum_meta_q.valid) begin
        weight_q <= weight_sum;
      end
      pass_result_valid_q <= sum_meta_q.valid && sum_meta_q.last;
      if (sum_meta_q.valid && sum_meta_q.last) begin
        pass_result_q.tag        <= sum_meta_q.tag;
        pass_result_q.syn_weight <= weight_sum;
        pass_result_q.flips      <= flips_q[FLIP_STAGES-1];
      end
    end
  end

  assign pass_result_valid_o = pass_result_valid_q;
  assign pass_result_o       = pass_result_q;

  // ---------------------------------------------------------------------------
  // Bank S
  // ---------------------------------------------------------------------------
  logic take_request;
  logic s_holds;
  tag_t s_owner;

  assign take_request = slot_i.valid && slot_i.pass_first && slot_i.s_take_b;

  qld_cnu_stage #(
      .Z       (Z),
      .MSG_W   (MSG_W),
      .MAX_ROWS(MAX_ROWS)
  ) u_stage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_valid_i     (slot_i.valid),
      .take_request_i    (take_request),
      .acc_valid_i       (acc_meta_i.valid),
      .b_tag_i           (b_tag_q),
      .bank_b_i          (BANK_W'(bank_b_q)),
      .bank_s_o          (bank_s),
      .s_holds_o         (s_holds),
      .s_owner_o         (s_owner),
      .restore_valid_i   (restore_valid_i),
      .restore_tag_i     (restore_tag_i),
      .s_cancel_drain_i  (s_cancel_drain_i),
      .s_cancel_restore_i(s_cancel_restore_i),
      .s_loaded_o        (s_loaded_o),
      .s_loaded_tag_o    (s_loaded_tag_o),
      .drain_done_o      (drain_done_o),
      .restore_done_o    (restore_done_o),
      .save_wr_valid_o   (save_wr_valid_o),
      .save_wr_tag_o     (save_wr_tag_o),
      .save_wr_addr_o    (save_wr_addr_o),
      .save_wr_data_o    (save_wr_data_o),
      .save_rd_valid_o   (save_rd_valid_o),
      .save_rd_tag_o     (save_rd_tag_o),
      .save_rd_addr_o    (save_rd_addr_o),
      .save_rd_data_i    (save_rd_data_i)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned ACC_PIPE = ST_ACC + MAX_HOLD;
  localparam int unsigned ROW_IDX_W = clog2_min1(MAX_ROWS);

  slot_meta_t [ACC_PIPE-1:0]            issue_pipe_q;
  logic                                 acc_due_valid;
  logic                                 acc_due_clash;
  slot_meta_t                           acc_due;
  logic                                 b_pending;
  logic                                 f_owner_valid_q;
  tag_t                                 f_owner_q;
  logic                                 pass_open_q;
  tag_t                                 pass_tag_q;
  logic       [MAX_ROWS-1:0]            row_started_base;
  logic       [MAX_ROWS-1:0]            row_started_d;
  logic       [MAX_ROWS-1:0]            row_started_q;
  logic       [MAX_ROWS-1:0][POS_W-1:0] row_next_pos_d;
  logic       [MAX_ROWS-1:0][POS_W-1:0] row_next_pos_q;
  logic       [   LANES-1:0]            row_order_ok;
  logic       [   LANES-1:0]            v2c_in_range;
  logic                                 slot_rows_apart;
  logic                                 acc_rows_apart;
  logic                                 acc_first;
  logic                                 f_load_s;
  logic                                 f_load_b;

  assign acc_first = acc_meta_i.valid && acc_meta_i.pass_first;
  assign f_load_s  = f_load_i && f_src_i == FSRC_S;
  assign f_load_b  = f_load_i && f_src_i == FSRC_B;

  function automatic int unsigned hold_of(logic code);
    return int'(code_cfg_i[code].hold);
  endfunction

  function automatic logic rows_apart(logic [LANES-1:0] valid, logic [LANES-1:0][ROW_W-1:0] rows);
    for (int l = 0; l < LANES; l++) begin
      for (int m = l + 1; m < LANES; m++) begin
        if (valid[l] && valid[m] && rows[l] == rows[m]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // A slot issued d + 1 cycles ago accumulates now when d + 1 is ST_ACC
  // plus the hold of its code. Two such slots would meet in one stage.
  always_comb begin
    acc_due_valid = 1'b0;
    acc_due_clash = 1'b0;
    acc_due       = '0;
    b_pending     = 1'b0;
    for (int d = 0; d < ACC_PIPE; d++) begin
      if (issue_pipe_q[d].valid && d + 1 <= ST_ACC + hold_of(issue_pipe_q[d].code)) begin
        b_pending = 1'b1;
      end
      if (issue_pipe_q[d].valid && d + 1 == ST_ACC + hold_of(issue_pipe_q[d].code)) begin
        acc_due_clash = acc_due_valid;
        acc_due_valid = 1'b1;
        acc_due       = issue_pipe_q[d];
      end
    end
  end

  always_comb begin
    logic [LANES-1:0]            slot_valid;
    logic [LANES-1:0][ROW_W-1:0] slot_rows;
    logic [LANES-1:0][ROW_W-1:0] acc_rows;
    for (int l = 0; l < LANES; l++) begin
      slot_valid[l] = slot_i.lane[l].valid;
      slot_rows[l]  = slot_i.lane[l].row;
      acc_rows[l]   = acc_meta_i.lane[l].row;
    end
    slot_rows_apart = rows_apart(slot_valid, slot_rows);
    acc_rows_apart  = rows_apart(back_valid, acc_rows);
  end

  // Edges of a row arrive in position order within one pass
  always_comb begin
    logic [ROW_IDX_W-1:0] row;
    row_started_base = acc_first ? '0 : row_started_q;
    row_started_d    = row_started_base;
    row_next_pos_d   = row_next_pos_q;
    for (int l = 0; l < LANES; l++) begin
      row             = ROW_IDX_W'(acc_meta_i.lane[l].row);
      row_order_ok[l] = 1'b1;
      if (back_valid[l] && acc_meta_i.lane[l].row < ROW_W'(MAX_ROWS)) begin
        if (acc_meta_i.lane[l].pos != '0) begin
          row_order_ok[l] = row_started_base[row] && row_next_pos_q[row] == acc_meta_i.lane[l].pos;
        end
        row_started_d[row]  = 1'b1;
        row_next_pos_d[row] = acc_meta_i.lane[l].pos + 1'b1;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      v2c_in_range[l] = 1'b1;
      for (int i = 0; i < Z; i++) begin
        if (acc_data_i[l][i][MSG_W-1:0] == {1'b1, {MAG_W{1'b0}}}) begin
          v2c_in_range[l] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_pipe_q    <= '0;
      f_owner_valid_q <= 1'b0;
      f_owner_q       <= '0;
      pass_open_q     <= 1'b0;
      pass_tag_q      <= '0;
      row_started_q   <= '0;
      row_next_pos_q  <= '0;
    end else begin
      issue_pipe_q[0] <= slot_i;
      for (int d = 1; d < ACC_PIPE; d++) begin
        issue_pipe_q[d] <= issue_pipe_q[d-1];
      end
      if (f_load_i) begin
        f_owner_valid_q <= (f_src_i == FSRC_S) ? s_holds : b_valid_q;
        f_owner_q       <= (f_src_i == FSRC_S) ? s_owner : b_tag_q;
      end
      if (acc_meta_i.valid) begin
        pass_open_q <= !acc_meta_i.pass_last;
        pass_tag_q  <= acc_meta_i.tag;
      end
      row_started_q  <= row_started_d;
      row_next_pos_q <= row_next_pos_d;
    end
  end

  // Control inputs and outputs
  `QLD_ASSERT_KNOWN(a_slot_valid_known, slot_i.valid)
  `QLD_ASSERT_KNOWN(a_acc_valid_known, acc_meta_i.valid)
  `QLD_ASSERT_KNOWN(a_f_load_known, f_load_i)
  `QLD_ASSERT_KNOWN(a_flips_known, pass_flips_valid_i)
  `QLD_ASSERT_KNOWN(a_c2v_valid_known, c2v_meta_o.valid)
  `QLD_ASSERT_KNOWN(a_result_known, pass_result_valid_o)

  // Accumulate stage ST_ACC + H cycles after issue
  `QLD_ASSERT(a_slot_hold, !slot_i.valid || hold_of(slot_i.code) <= MAX_HOLD)
  `QLD_ASSERT(a_acc_clash, !acc_due_clash)
  `QLD_ASSERT(a_acc_delay, acc_meta_i.valid == acc_due_valid)
  `QLD_ASSERT(a_acc_meta, !acc_meta_i.valid || acc_meta_i == acc_due)
  `QLD_ASSERT(a_flips_align, flips_valid_q[0] == (acc_meta_i.valid && acc_meta_i.pass_last))

  // Pass framing
  `QLD_ASSERT(a_pass_first_closed, !acc_first || !pass_open_q)
  `QLD_ASSERT(a_pass_last_open,
              !acc_meta_i.valid || !acc_meta_i.pass_last || acc_first || pass_open_q)
  `QLD_ASSERT(a_pass_tag, !acc_meta_i.valid || acc_first || acc_meta_i.tag == pass_tag_q)
  `QLD_ASSERT(a_take_first, !acc_meta_i.valid || !acc_meta_i.s_take_b || acc_first)

  // Bank moves
  `QLD_ASSERT(a_take_b_written, !take_request || b_valid_q || b_pending || acc_meta_i.valid)
  `QLD_ASSERT(a_f_load_source, !f_load_i || f_src_i == FSRC_S || f_src_i == FSRC_B)
  `QLD_ASSERT(a_f_load_s_ready, !f_load_s || s_holds)
  `QLD_ASSERT(a_f_load_b_settled, !f_load_b || (b_valid_q && !slot_i.valid && !b_pending))
  `QLD_ASSERT(a_f_owner,
              !slot_i.valid || slot_i.pass == '0 || (f_owner_valid_q && slot_i.tag == f_owner_q))

  // Lane entries: rows apart within a slot, inside the code and the banks
  `QLD_ASSERT(a_slot_rows_apart, !slot_i.valid || slot_rows_apart)
  `QLD_ASSERT(a_acc_rows_apart, !acc_meta_i.valid || acc_rows_apart)
  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    `QLD_ASSERT(a_slot_lane_row,
                !slot_i.valid || !slot_i.lane[l].valid
                || (slot_i.lane[l].row < ROW_W'(MAX_ROWS)
                && slot_i.lane[l].row < code_cfg_i[slot_i.code].rows))
    `QLD_ASSERT(a_acc_lane_row,
                !back_valid[l] || (acc_meta_i.lane[l].row < ROW_W'(MAX_ROWS)
                && acc_meta_i.lane[l].row < code_cfg_i[acc_meta_i.code].rows))
    `QLD_ASSERT(a_lane_pos,
                !slot_i.valid || !slot_i.lane[l].valid || int'(slot_i.lane[l].pos) < MAX_ROW_WEIGHT)
    `QLD_ASSERT(a_row_order, row_order_ok[l])
    `QLD_ASSERT(a_v2c_range, !back_valid[l] || v2c_in_range[l])
  end

  `QLD_COVER(c_f_load_s, f_load_s)
  `QLD_COVER(c_f_load_b, f_load_b)
  `QLD_COVER(c_result_zero, pass_result_valid_o && pass_result_o.syn_weight == '0)
  `QLD_COVER(c_hold_max, acc_meta_i.valid && hold_of(acc_meta_i.code) == MAX_HOLD)
  `QLD_COVER(c_row_far_lane, back_valid[0] && acc_meta_i.lane[0].row[1:0] != 2'd0)
`endif

endmodule
