// =============================================================================
// qld_top.sv : LDPC decode engine top level
// =============================================================================

`include "qld_assert.svh"

module qld_top
  import qld_pkg::*;
#(
    parameter int unsigned Z          = 256,
    parameter int unsigned NUM_CTX    = 4,
    parameter int unsigned MSG_W      = 5,
    parameter int unsigned NUM_QUEUES = 16,
    parameter int unsigned MAX_ROWS   = 20,
    parameter int unsigned FLOP_BITS  = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [APB_AW-1:0] paddr_i,
    input  logic [APB_DW-1:0] pwdata_i,
    input  logic [       3:0] pstrb_i,
    input  logic [       2:0] pprot_i,
    output logic              pready_o,
    output logic [APB_DW-1:0] prdata_o,
    output logic              pslverr_o,

    // Descriptor port
    input  logic                   desc_valid_i,
    output logic                   desc_ready_o,
    input  desc_t                  desc_i,
    output logic  [NUM_QUEUES-1:0] desc_full_o,

    // Sense requests
    output logic       sreq_valid_o,
    input  logic       sreq_ready_i,
    output sense_req_t sreq_o,

    // Sense stream in
    input  logic                     s_axis_tvalid_i,
    output logic                     s_axis_tready_o,
    input  logic        [AXIS_W-1:0] s_axis_tdata_i,
    input  sense_user_t              s_axis_tuser_i,
    input  logic                     s_axis_tlast_i,

    // Decoded stream out
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic      [AXIS_W-1:0] m_axis_tdata_o,
    output out_user_t              m_axis_tuser_o,
    output logic                   m_axis_tlast_o,

    output logic irq_o
);

  localparam int unsigned SAVE_CHUNKS = save_chunks(Z, MSG_W, MAX_ROWS);
  localparam int unsigned SAVE_AW = clog2_min1(SAVE_CHUNKS);

  typedef logic [LLR_ENTRIES-1:0][LLR_W-1:0] llr_table_t;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic         [NUM_QUEUES-1:0]                             head_valid;
  desc_t        [NUM_QUEUES-1:0]                             head_desc;
  logic         [NUM_QUEUES-1:0][      SEQ_W-1:0]            head_seq;
  logic         [NUM_QUEUES-1:0]                             head_pop;
  logic                                                      stray;
  logic                                                      record_valid;
  queue_cfg_t   [NUM_QUEUES-1:0]                             queue_cfg;
  code_cfg_t    [CODE_SLOTS-1:0]                             code_cfg;
  logic         [LLR_TABLES-1:0][LLR_ENTRIES-1:0][LLR_W-1:0] llr_tables;

  logic                                                      ctab_req;
  logic                                                      ctab_write;
  logic                                                      ctab_code;
  logic         [    SLOT_W-1:0]                             ctab_slot;
  slot_entry_t                                               ctab_wdata;
  logic                                                      ctab_gnt;
  logic                                                      ctab_rvalid;
  slot_entry_t                                               ctab_rdata;

  ctx_info_t    [   NUM_CTX-1:0]                             ctx_info;
  logic                                                      admit_valid;
  logic         [     CTX_W-1:0]                             admit_ctx;
  logic         [     TBL_W-1:0]                             admit_tbl;
  logic                                                      load_end_valid;
  tag_t                                                      load_end_tag;
  reason_e                                                   load_end_reason;
  reason_e      [NUM_QUEUES-1:0]                             head_reason;
  logic                                                      abort_valid;
  logic         [   QUEUE_W-1:0]                             abort_queue;
  logic         [CODE_SLOTS-1:0]                             code_busy;
  logic         [   NUM_CTX-1:0][      COL_W-1:0]            load_cols;

  logic                                                      pass_start;
  pass_cmd_t                                                 pass_cmd;
  logic                                                      seq_ready;
  logic                                                      seq_ready_next;
  logic                                                      give_up;
  logic                                                      abandon_valid;
  tag_t                                                      abandon_tag;
  logic                                                      f_load;
  fsrc_e                                                     f_src;
  slot_meta_t                                                slot;

  logic                                                      pass_result_valid;
  pass_result_t                                              pass_result;
  logic                                                      restore_valid;
  tag_t                                                      restore_tag;
  logic                                                      s_cancel_drain;
  logic                                                      s_cancel_restore;
  logic                                                      s_loaded;
  tag_t                                                      s_loaded_tag;
  logic                                                      drain_done;
  logic                                                      restore_done;

  logic                                                      chan_wr_valid;
  tag_t                                                      chan_wr_tag;
  logic         [     COL_W-1:0]                             chan_wr_addr;
  logic                                                      chan_wr_merge;
  logic                                                      chan_wr_map;
  logic         [         Z-1:0][      LLR_W-1:0]            chan_wr_data;
  logic         [         Z-1:0]                             chan_wr_soft;
  llr_table_t                                                chan_wr_table;
  logic                                                      chan_wr_ready;

  logic         [         Z-1:0][      LLR_W-1:0]            chan_rdata;
  logic         [     LANES-1:0][          Z-1:0]            sign_rdata;
  slot_meta_t                                                c2v_meta;
  logic         [     LANES-1:0][          Z-1:0][MSG_W-1:0] c2v_check;
  slot_meta_t                                                c2v_var_meta;
  logic         [     LANES-1:0][          Z-1:0][MSG_W-1:0] c2v_var;
  slot_meta_t                                                v2c_meta;
  logic         [     LANES-1:0][          Z-1:0][  MSG_W:0] v2c_var;
  slot_meta_t                                                acc_meta;
  logic         [     LANES-1:0][          Z-1:0][  MSG_W:0] acc_data;

  logic         [     LANES-1:0]                             sign_wr_valid;
  tag_t                                                      sign_wr_tag;
  logic         [     LANES-1:0][    SADDR_W-1:0]            sign_wr_addr;
  logic         [     LANES-1:0][          Z-1:0]            sign_wr_data;
  logic                                                      hd_wr_valid;
  tag_t                                                      hd_wr_tag;
  logic         [     COL_W-1:0]                             hd_wr_addr;
  logic         [         Z-1:0]                             hd_wr_data;
  logic                                                      pass_flips_valid;
  logic         [   COUNT_W-1:0]                             pass_flips;

  logic                                                      save_wr_valid;
  tag_t                                                      save_wr_tag;
  logic         [   SAVE_AW-1:0]                             save_wr_addr;
  logic         [    SAVE_W-1:0]                             save_wr_data;
  logic                                                      save_rd_valid;
  tag_t                                                      save_rd_tag;
  logic         [   SAVE_AW-1:0]                             save_rd_addr;
  logic         [    SAVE_W-1:0]                             save_rd_data;

  logic                                                      hd_rd_valid;
  tag_t                                                      hd_rd_tag;
  logic         [     COL_W-1:0]                             hd_rd_addr;
  logic         [         Z-1:0]                             hd_rdata;
  logic         [   NUM_CTX-1:0]                             out_started;
  logic                                                      release_valid;
  logic         [     CTX_W-1:0]                             release_ctx;

  sched_cfg_t                                                sched_cfg;
  logic                                                      perf_snapshot;
  logic                                                      perf_clear;
  perf_t                                                     perf;
  logic         [NUM_QUEUES-1:0][     PERF_W-1:0]            perf_charged;
  logic         [NUM_QUEUES-1:0][  DEFICIT_W-1:0]            queue_deficit;
  logic         [   TOKEN_W+1:0]                             tokens;
  logic                                                      reserve_effect;

  // ---------------------------------------------------------------------------
  // Intake and scheduling
  // ---------------------------------------------------------------------------
  qld_intake #(
      .Z         (Z),
      .NUM_CTX   (NUM_CTX),
      .MSG_W     (MSG_W),
      .NUM_QUEUES(NUM_QUEUES),
      .MAX_ROWS  (MAX_ROWS)
  ) u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .desc_valid_i     (desc_valid_i),
      .desc_ready_o     (desc_ready_o),
      .desc_i           (desc_i),
      .desc_full_o      (desc_full_o),
      .head_valid_o     (head_valid),
      .head_desc_o      (head_desc),
      .head_seq_o       (head_seq),
      .head_reason_o    (head_reason),
      .head_pop_i       (head_pop),
      .abort_valid_o    (abort_valid),
      .abort_queue_o    (abort_queue),
      .queue_cfg_o      (queue_cfg),
      .code_cfg_o       (code_cfg),
      .llr_tables_o     (llr_tables),
      .code_busy_i      (code_busy),
      .ctx_info_i       (ctx_info),
      .ctab_req_o       (ctab_req),
      .ctab_write_o     (ctab_write),
      .ctab_code_o      (ctab_code),
      .ctab_slot_o      (ctab_slot),
      .ctab_wdata_o     (ctab_wdata),
      .ctab_gnt_i       (ctab_gnt),
      .ctab_rvalid_i    (ctab_rvalid),
      .ctab_rdata_i     (ctab_rdata),
      .sched_cfg_o      (sched_cfg),
      .perf_snapshot_o  (perf_snapshot),
      .perf_clear_o     (perf_clear),
      .perf_i           (perf),
      .charged_i        (perf_charged),
      .deficit_i        (queue_deficit),
      .tokens_i         (tokens),
      .reserve_effect_i (reserve_effect),
      .stray_i          (stray),
      .load_end_valid_i (load_end_valid),
      .load_end_reason_i(load_end_reason),
      .record_valid_i   (record_valid),
      .record_queue_i   (m_axis_tuser_o.queue),
      .irq_o            (irq_o)
  );

  // A status beat leaving ends one job of its queue
  assign record_valid = m_axis_tvalid_o && m_axis_tready_i && m_axis_tuser_o.status;

  qld_sched #(
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .head_valid_i       (head_valid),
      .head_desc_i        (head_desc),
      .head_seq_i         (head_seq),
      .head_reason_i      (head_reason),
      .head_pop_o         (head_pop),
      .queue_cfg_i        (queue_cfg),
      .code_cfg_i         (code_cfg),
      .sched_cfg_i        (sched_cfg),
      .abort_valid_i      (abort_valid),
      .abort_queue_i      (abort_queue),
      .ctx_info_o         (ctx_info),
      .code_busy_o        (code_busy),
      .admit_valid_o      (admit_valid),
      .admit_ctx_o        (admit_ctx),
      .admit_tbl_o        (admit_tbl),
      .sreq_valid_o       (sreq_valid_o),
      .sreq_ready_i       (sreq_ready_i),
      .sreq_o             (sreq_o),
      .load_cols_i        (load_cols),
      .load_end_valid_i   (load_end_valid),
      .load_end_tag_i     (load_end_tag),
      .load_end_reason_i  (load_end_reason),
      .pass_start_o       (pass_start),
      .pass_cmd_o         (pass_cmd),
      .seq_ready_i        (seq_ready),
      .seq_ready_next_i   (seq_ready_next),
      .slot_i             (slot),
      .give_up_i          (give_up),
      .abandon_valid_i    (abandon_valid),
      .abandon_tag_i      (abandon_tag),
      .pass_result_valid_i(pass_result_valid),
      .pass_result_i      (pass_result),
      .restore_valid_o    (restore_valid),
      .restore_tag_o      (restore_tag),
      .s_cancel_drain_o   (s_cancel_drain),
      .s_cancel_restore_o (s_cancel_restore),
      .s_loaded_i         (s_loaded),
      .s_loaded_tag_i     (s_loaded_tag),
      .drain_done_i       (drain_done),
      .restore_done_i     (restore_done),
      .out_started_i      (out_started),
      .release_valid_i    (release_valid),
      .release_ctx_i      (release_ctx),
      .perf_snapshot_i    (perf_snapshot),
      .perf_clear_i       (perf_clear),
      .perf_o             (perf),
      .charged_o          (perf_charged),
      .deficit_o          (queue_deficit),
      .tokens_o           (tokens),
      .reserve_effect_o   (reserve_effect)
  );

  // ---------------------------------------------------------------------------
  // Loader and sequencer
  // ---------------------------------------------------------------------------
  qld_llrmap #(
      .Z      (Z),
      .NUM_CTX(NUM_CTX)
  ) u_llrmap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_o),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .s_axis_tuser_i   (s_axis_tuser_i),
      .s_axis_tlast_i   (s_axis_tlast_i),
      .ctx_info_i       (ctx_info),
      .code_cfg_i       (code_cfg),
      .llr_tables_i     (llr_tables),
      .admit_valid_i    (admit_valid),
      .admit_ctx_i      (admit_ctx),
      .admit_tbl_i      (admit_tbl),
      .load_timeout_i   (sched_cfg.load_timeout),
      .chan_wr_valid_o  (chan_wr_valid),
      .chan_wr_tag_o    (chan_wr_tag),
      .chan_wr_addr_o   (chan_wr_addr),
      .chan_wr_merge_o  (chan_wr_merge),
      .chan_wr_map_o    (chan_wr_map),
      .chan_wr_data_o   (chan_wr_data),
      .chan_wr_soft_o   (chan_wr_soft),
      .chan_wr_table_o  (chan_wr_table),
      .chan_wr_ready_i  (chan_wr_ready),
      .load_cols_o      (load_cols),
      .load_end_valid_o (load_end_valid),
      .load_end_tag_o   (load_end_tag),
      .load_end_reason_o(load_end_reason),
      .stray_o          (stray)
  );


  qld_seq #(
      .NUM_CTX(NUM_CTX)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctab_req_i      (ctab_req),
      .ctab_write_i    (ctab_write),
      .ctab_code_i     (ctab_code),
      .ctab_slot_i     (ctab_slot),
      .ctab_wdata_i    (ctab_wdata),
      .ctab_gnt_o      (ctab_gnt),
      .ctab_rvalid_o   (ctab_rvalid),
      .ctab_rdata_o    (ctab_rdata),
      .code_cfg_i      (code_cfg),
      .pass_start_i    (pass_start),
      .pass_cmd_i      (pass_cmd),
      .seq_ready_o     (seq_ready),
      .seq_ready_next_o(seq_ready_next),
      .load_cols_i     (load_cols),
      .f_load_o        (f_load),
      .f_src_o         (f_src),
      .slot_o          (slot),
      .give_up_o       (give_up),
      .abandon_valid_o (abandon_valid),
      .abandon_tag_o   (abandon_tag)
  );

  // ---------------------------------------------------------------------------
  // Decode pipeline
  // ---------------------------------------------------------------------------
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
      .c2v_o              (c2v_check),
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

  qld_perm #(
      .Z    (Z),
      .INV_W(MSG_W),
      .FWD_W(MSG_W + 1)
  ) u_perm (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .inv_meta_i(c2v_meta),
      .inv_data_i(c2v_check),
      .inv_meta_o(c2v_var_meta),
      .inv_data_o(c2v_var),
      .fwd_meta_i(v2c_meta),
      .fwd_data_i(v2c_var),
      .fwd_meta_o(acc_meta),
      .fwd_data_o(acc_data)
  );

  qld_vnu #(
      .Z    (Z),
      .MSG_W(MSG_W)
  ) u_vnu (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .code_cfg_i        (code_cfg),
      .chan_rdata_i      (chan_rdata),
      .c2v_meta_i        (c2v_var_meta),
      .c2v_i             (c2v_var),
      .v2c_meta_o        (v2c_meta),
      .v2c_o             (v2c_var),
      .hd_wr_valid_o     (hd_wr_valid),
      .hd_wr_tag_o       (hd_wr_tag),
      .hd_wr_addr_o      (hd_wr_addr),
      .hd_wr_data_o      (hd_wr_data),
      .pass_flips_valid_o(pass_flips_valid),
      .pass_flips_o      (pass_flips)
  );

  // ---------------------------------------------------------------------------
  // Context memories
  // ---------------------------------------------------------------------------
  // Each instance answers only accesses tagged with its own index and drives
  // zero read data otherwise, so the read buses are OR-combined here.
  logic [NUM_CTX-1:0][     Z-1:0][LLR_W-1:0] ctx_chan_rdata;
  logic [NUM_CTX-1:0][ LANES-1:0][    Z-1:0] ctx_sign_rdata;
  logic [NUM_CTX-1:0][     Z-1:0]            ctx_hd_rdata;
  logic [NUM_CTX-1:0][SAVE_W-1:0]            ctx_save_rdata;
  logic [NUM_CTX-1:0]                        ctx_chan_wr_ready;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    qld_ctxmem #(
        .Z        (Z),
        .MSG_W    (MSG_W),
        .MAX_ROWS (MAX_ROWS),
        .INDEX    (ctx),
        .FLOP_BITS(FLOP_BITS)
    ) u_ctxmem (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .owner_valid_i  (ctx_info[ctx].state != CTX_FREE),
        .owner_i        (ctx_info[ctx].tag),
        .slot_i         (slot),
        .chan_rdata_o   (ctx_chan_rdata[ctx]),
        .sign_rdata_o   (ctx_sign_rdata[ctx]),
        .sign_wr_valid_i(sign_wr_valid),
        .sign_wr_tag_i  (sign_wr_tag),
        .sign_wr_addr_i (sign_wr_addr),
        .sign_wr_data_i (sign_wr_data),
        .hd_wr_valid_i  (hd_wr_valid),
        .hd_wr_tag_i    (hd_wr_tag),
        .hd_wr_addr_i   (hd_wr_addr),
        .hd_wr_data_i   (hd_wr_data),
        .hd_rd_valid_i  (hd_rd_valid),
        .hd_rd_tag_i    (hd_rd_tag),
        .hd_rd_addr_i   (hd_rd_addr),
        .hd_rdata_o     (ctx_hd_rdata[ctx]),
        .chan_wr_valid_i(chan_wr_valid),
        .chan_wr_tag_i  (chan_wr_tag),
        .chan_wr_addr_i (chan_wr_addr),
        .chan_wr_merge_i(chan_wr_merge),
        .chan_wr_map_i  (chan_wr_map),
        .chan_wr_data_i (chan_wr_data),
        .chan_wr_soft_i (chan_wr_soft),
        .chan_wr_table_i(chan_wr_table),
        .chan_wr_ready_o(ctx_chan_wr_ready[ctx]),
        .save_wr_valid_i(save_wr_valid),
        .save_wr_tag_i  (save_wr_tag),
        .save_wr_addr_i (save_wr_addr),
        .save_wr_data_i (save_wr_data),
        .save_rd_valid_i(save_rd_valid),
        .save_rd_tag_i  (save_rd_tag),
        .save_rd_addr_i (save_rd_addr),
        .save_rd_data_o (ctx_save_rdata[ctx])
    );
  end

  always_comb begin
    chan_rdata = '0;
    sign_rdata = '0;
    hd_rdata = '0;
    save_rd_data = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      chan_rdata = chan_rdata | ctx_chan_rdata[ctx];
      sign_rdata = sign_rdata | ctx_sign_rdata[ctx];
      hd_rdata = hd_rdata | ctx_hd_rdata[ctx];
      save_rd_data = save_rd_data | ctx_save_rdata[ctx];
    end
  end

  assign chan_wr_ready = &ctx_chan_wr_ready;

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  qld_out #(
      .Z         (Z),
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_info_i     (ctx_info),
      .code_cfg_i     (code_cfg),
      .hd_rd_valid_o  (hd_rd_valid),
      .hd_rd_tag_o    (hd_rd_tag),
      .hd_rd_addr_o   (hd_rd_addr),
      .hd_rdata_i     (hd_rdata),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .started_o      (out_started),
      .release_valid_o(release_valid),
      .release_ctx_o  (release_ctx)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `QLD_ASSERT(a_desc_ready_known, !$isunknown(desc_ready_o))
  `QLD_ASSERT(a_sreq_stable, sreq_valid_o && !sreq_ready_i |=> sreq_valid_o && $stable(sreq_o))
  `QLD_ASSERT(a_mout_stable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                             (m_axis_tdata_o) && $stable(m_axis_tuser_o) && $stable(m_axis_tlast_o))

endmodule
