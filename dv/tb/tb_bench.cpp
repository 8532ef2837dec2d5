// =============================================================================
// tb_bench.cpp : clock, reset, APB programming and run control
// =============================================================================

#include "tb_bench.h"

#include <algorithm>
#include <chrono>
#include <cstdio>

namespace tb {

Bench::Bench(const Options& options, VerilatedContext* context)
    : options_(options),
      context_(context),
      top_(std::make_unique<Vqld_top>(context, "TOP")),
      timing_rng_(options.seed * 0x9E3779B97F4A7C15ull + 0x5851F42D4C957F2Dull),
      fault_rng_(options.seed * 0xD1B54A32D192ED03ull + 0x8CB92BA72F3D8DD7ull) {
  build_.z          = QLD_Z;
  build_.num_ctx    = QLD_NUM_CTX;
  build_.msg_w      = QLD_MSG_W;
  build_.num_queues = QLD_NUM_QUEUES;
  build_.max_rows   = QLD_MAX_ROWS;
  limit_            = options.limit < 0 ? (1 << (build_.msg_w - 1)) - 1 : options.limit;
  for (int latency : options.latency_queues) latency_now_[latency] = true;
  for (int q = 0; q < options.queues; ++q) weight_now_[q] = options.weights[q];

  // chance of starting a stall burst, so that stalls fill a fraction bp of cycles
  const double burst = options.bp_burst;
  bp_start_          = options.bp / (burst * (1.0 - options.bp) + options.bp);

#if VM_TRACE_FST
  if (!options.trace.empty()) {
    context_->traceEverOn(true);
    trace_ = std::make_unique<VerilatedFstC>();
    top_->trace(trace_.get(), 99);
    trace_->open(options.trace.c_str());
  }
#endif
}

Bench::~Bench() {
  top_->final();
#if VM_TRACE_FST
  if (trace_) trace_->close();
#endif
}

// -----------------------------------------------------------------------------
// Clock
// -----------------------------------------------------------------------------
// Inputs change while the clock is low. Handshakes are sampled after the
// combinational settle and before the rising edge that transfers them.
void Bench::tick() {
  drive_apb();
  drive_desc();
  drive_sreq();
  drive_sense();
  drive_sink();
  top_->eval();

  if (in_reset_) {
    check_reset_outputs();
  } else {
    check_stability();
    sample_apb();
    sample_desc();
    sample_sreq();
    sample_sense();
    sample_sink();
  }

  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
#if VM_TRACE_FST
  if (trace_) trace_->dump(context_->time());
#endif
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
#if VM_TRACE_FST
  if (trace_) trace_->dump(context_->time());
#endif
  ++cycle_;

  // Backlog is tracked in every cycle, programming included, so the window
  // that starts before the queues are enabled is never taken as backlogged
  if (!in_reset_) track_backlog();

  if (context_->gotFinish() && !fatal_) {
    fail(nullptr, "simulation stopped by an RTL assertion, $error or $finish");
    fatal_ = true;
  }
}

bool Bench::stopped() const { return fatal_; }

uint32_t Bench::random_word() { return static_cast<uint32_t>(timing_rng_.next()); }

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
// Reset is released while the clock is low, so the first rising edge after it
// already carries the first APB setup phase.
void Bench::reset() {
  top_->clk_i           = 0;
  top_->rst_ni          = 1;
  top_->psel_i          = 0;
  top_->penable_i       = 0;
  top_->desc_valid_i    = 0;
  top_->sreq_ready_i    = 0;
  top_->s_axis_tvalid_i = 0;
  top_->s_axis_tlast_i  = 0;
  top_->m_axis_tready_i = 0;
  top_->eval();

  pulse_reset();

  // a stray beat held across the reset is dropped with it
  if (beat_held_ && seg_stray_) strays_.pop_front();
  beat_held_ = false;
  seg_stray_ = false;
}

// Reset pulse and the state it clears
void Bench::pulse_reset() {
  top_->rst_ni = 0;
  in_reset_    = true;
  top_->eval();
  check_reset_outputs();
  for (int i = 0; i < RESET_CYCLES && !stopped(); ++i) tick();
  top_->rst_ni = 1;
  in_reset_    = false;
  stray_sent_  = 0;
  err_expect_  = 0;
  queue_enabled_.fill(false);
  configured_  = false;
}

// Every job not yet complete is lost without a status. Firmware programs the
// block again and submits the lost jobs anew, in their old order. The first
// cycle after reset carries an APB access and, with stale beats asked for, a
// stale beat and a descriptor for a queue at or above NUM_QUEUES, which is
// dropped and so keeps no code slot in use.
void Bench::reset_in_traffic() {
  // beats still to come from the loads cut off, sent again as stale
  strays_.clear();
  for (const Load& load : loads_) {
    for (size_t i = load.next; i < load.plan.size(); ++i) {
      if (static_cast<int>(strays_.size()) >= options_.stale_after_reset) break;
      StrayBeat stray;
      stray.job  = load.job;
      stray.id   = jobs_[load.job].id;
      stray.ctx  = load.ctx;
      stray.gen  = load.gen;
      stray.beat = load.plan[i];
      strays_.push_back(stray);
    }
  }

  int lost = 0;
  for (int q = 0; q < MAX_QUEUES; ++q) {
    std::deque<int> again;
    for (size_t i = output_ptr_[q]; i < accepted_[q].size(); ++i) {
      Job& job            = jobs_[accepted_[q][i]];
      job.accepted        = false;
      job.requested       = false;
      job.seq             = -1;
      job.beats_sent      = 0;
      job.out_beats       = 0;
      job.bad             = job.invalid;
      job.bad_reason      = REASON_DESC;
      job.abort_cycle     = 0;
      job.abort_class     = -1;
      job.presented_cycle = UINT64_MAX;
      job.status_cycle    = UINT64_MAX;
      job.leftover.clear();
      job.out_bits.clear();
      again.push_back(job.index);
      ++lost;
    }
    pending_[q].insert(pending_[q].begin(), again.begin(), again.end());
    accepted_[q].clear();
    request_ptr_[q] = 0;
    output_ptr_[q]  = 0;
    next_seq_[q]    = 0;
    left_queue_[q]  = 0;
    waiting_[q]     = 0;
    outstanding_[q] = 0;
    release_[q]     = 0;
  }
  last_request_.fill(0);
  absent_since_.fill(0);
  desc_job_        = -1;
  phantom_counted_ = false;
  ctx_job_.fill(-1);
  loads_.clear();
  last_gen_.fill(0);
  seg_load_  = -1;
  seg_left_  = 0;
  beat_held_ = false;
  seg_stray_ = false;
  seg_open_  = false;
  sreq_held_ = false;
  m_held_    = false;
  desc_blocked_.fill(false);
  unblock_at_.fill(0);
  table_blocked_.fill(false);
  std::printf("qld_sim: reset at cycle %llu, %d jobs lost and submitted again\n",
              static_cast<unsigned long long>(cycle_), lost);

  pulse_reset();
  if (options_.stale_after_reset > 0) present_phantom();
  traffic_ = !(options_.reg_checks || options_.periphery);
  if (!stopped()) program();
  traffic_         = true;
  last_completion_ = cycle_;
}

void Bench::check_reset_outputs() {
  struct Output {
    const char* name;
    bool high;
  };
  const Output outputs[] = {
      {"desc_ready_o", top_->desc_ready_o != 0},
      {"s_axis_tready_o", top_->s_axis_tready_o != 0},
      {"pready_o", top_->pready_o != 0},
      {"sreq_valid_o", top_->sreq_valid_o != 0},
      {"m_axis_tvalid_o", top_->m_axis_tvalid_o != 0},
  };
  for (const Output& output : outputs) {
    if (output.high) fail(nullptr, std::string(output.name) + " is high during reset");
  }
}

// A source that raises valid must hold it and its payload until the transfer
void Bench::check_stability() {
  const uint64_t sreq = top_->sreq_o;
  if (sreq_held_ && (!top_->sreq_valid_o || sreq != sreq_last_)) {
    fail(nullptr, "sense request dropped or changed before it was accepted");
  }
  if (top_->sreq_valid_o && !sreq_held_) sreq_since_ = cycle_;
  sreq_held_ = top_->sreq_valid_o && !top_->sreq_ready_i;
  sreq_last_ = sreq;

  bool same = top_->m_axis_tuser_o == m_user_last_ && (top_->m_axis_tlast_o != 0) == m_last_last_;
  for (int w = 0; w < AXIS_WORDS; ++w) same = same && top_->m_axis_tdata_o[w] == m_data_last_[w];
  if (m_held_ && (!top_->m_axis_tvalid_o || !same)) {
    fail(nullptr, "output beat dropped or changed before it was accepted");
  }
  m_held_      = top_->m_axis_tvalid_o && !top_->m_axis_tready_i;
  m_user_last_ = top_->m_axis_tuser_o;
  m_last_last_ = top_->m_axis_tlast_o != 0;
  for (int w = 0; w < AXIS_WORDS; ++w) m_data_last_[w] = top_->m_axis_tdata_o[w];
}

// -----------------------------------------------------------------------------
// APB master
// -----------------------------------------------------------------------------
void Bench::drive_apb() {
  if (apb_phase_ == ApbPhase::IDLE && apb_pending_ && !in_reset_) apb_phase_ = ApbPhase::SETUP;
  top_->pprot_i = random_word() & 0x7;
  if (apb_phase_ == ApbPhase::IDLE) {
    top_->psel_i    = 0;
    top_->penable_i = 0;
    top_->pwrite_i  = random_word() & 1;
    top_->paddr_i   = random_word() & 0xFFFF;
    top_->pwdata_i  = random_word();
    top_->pstrb_i   = random_word() & 0xF;
    return;
  }
  top_->psel_i    = 1;
  top_->penable_i = apb_phase_ == ApbPhase::ACCESS;
  top_->pwrite_i  = apb_write_;
  top_->paddr_i   = apb_addr_;
  top_->pwdata_i  = apb_write_ ? apb_data_ : random_word();
  top_->pstrb_i   = apb_write_ ? apb_strb_ : 0;
}

void Bench::sample_apb() {
  if (apb_phase_ == ApbPhase::SETUP) {
    apb_phase_ = ApbPhase::ACCESS;
    return;
  }
  if (apb_phase_ != ApbPhase::ACCESS) return;
  if (top_->pready_o) {
    if (background_busy_ && !apb_write_ && apb_addr_ == REG_CTX_BUSY) {
      poll_expect_ = 0;
      for (const Job& job : jobs_) {
        if (job.requested && !job.done) poll_expect_ |= 1u << job.ctx;
      }
    }
    apb_result_.rdata = top_->prdata_o;
    apb_result_.error = top_->pslverr_o != 0;
    apb_result_.cycle = cycle_;
    apb_phase_        = ApbPhase::IDLE;
    apb_pending_      = false;
    apb_done_         = true;
  } else if (++apb_result_.waits > APB_TIMEOUT) {
    char text[96];
    std::snprintf(text, sizeof text, "APB access to 0x%04x got no pready in %d cycles", apb_addr_,
                  APB_TIMEOUT);
    fail(nullptr, text);
    fatal_    = true;
    apb_done_ = true;
  }
}

// -----------------------------------------------------------------------------
// Background APB accesses
// -----------------------------------------------------------------------------
// Accesses made during traffic run one at a time in order. With nothing else
// queued, CTX_BUSY is read every 64 cycles to see how many contexts work at once.
void Bench::service_background(bool poll) {
  if (background_busy_ && apb_done_) {
    background_busy_        = false;
    BackgroundAccess access = std::move(background_.front());
    background_.pop_front();
    if (access.done) access.done(apb_result_);
  }

  if (poll && background_.empty() && cycle_ % 64 == 0) {
    BackgroundAccess access;
    access.addr = REG_CTX_BUSY;
    access.done = [this](const ApbResult& result) {
      const uint32_t busy = result.rdata;
      if (result.error || result.waits != 0) fail(nullptr, "CTX_BUSY read failed during traffic");
      if (busy >> build_.num_ctx) fail(nullptr, "CTX_BUSY shows a context the build does not have");
      if ((busy & poll_expect_) != poll_expect_) {
        char text[96];
        std::snprintf(text, sizeof text, "CTX_BUSY reads 0x%02x while contexts 0x%02x hold jobs",
                      busy, poll_expect_);
        fail(nullptr, text);
      }
      busy_max_ = std::max(busy_max_, __builtin_popcount(busy));
    };
    background_.push_back(std::move(access));
  }

  if (!background_busy_ && !background_.empty() && !stopped()) {
    const BackgroundAccess& access = background_.front();
    apb_write_                     = access.write;
    apb_addr_                      = access.addr;
    apb_data_                      = access.data;
    apb_strb_                      = 0xF;
    apb_result_                    = ApbResult{};
    apb_pending_                   = true;
    apb_done_                      = false;
    background_busy_               = true;
  }
}

void Bench::run_background() {
  while ((background_busy_ || !background_.empty()) && !stopped()) {
    tick();
    service_background(false);
  }
}

ApbResult Bench::apb(bool write, uint32_t addr, uint32_t data, uint32_t strb) {
  apb_write_   = write;
  apb_addr_    = addr;
  apb_data_    = data;
  apb_strb_    = strb;
  apb_result_  = ApbResult{};
  apb_pending_ = true;
  apb_done_    = false;
  while (!apb_done_ && !stopped()) tick();
  return apb_result_;
}

uint32_t Bench::read_reg(uint32_t addr, bool expect_error) {
  ApbResult result = apb(false, addr, 0);
  if (stopped()) return 0;
  char text[128];
  if (result.error != expect_error) {
    std::snprintf(text, sizeof text, "APB read of 0x%04x: pslverr %d, expected %d", addr,
                  result.error, expect_error);
    fail(nullptr, text);
  }
  bool table_read = addr >= REG_CODE_TABLE;
  if (!table_read && result.waits != 0) {
    std::snprintf(text, sizeof text, "APB read of 0x%04x took %d wait states, expected none", addr,
                  result.waits);
    fail(nullptr, text);
  }
  return result.rdata;
}

void Bench::write_reg(uint32_t addr, uint32_t data, bool expect_error, uint32_t strb) {
  ApbResult result = apb(true, addr, data, strb);
  if (stopped()) return;
  char text[128];
  if (result.error != expect_error) {
    std::snprintf(text, sizeof text, "APB write of 0x%08x to 0x%04x: pslverr %d, expected %d", data,
                  addr, result.error, expect_error);
    fail(nullptr, text);
  }
  if (result.waits != 0) {
    std::snprintf(text, sizeof text, "APB write to 0x%04x took %d wait states, expected none", addr,
                  result.waits);
    fail(nullptr, text);
  }
}

void Bench::expect_reg(uint32_t addr, uint32_t value, const char* what) {
  uint32_t got = read_reg(addr);
  if (!stopped() && got != value) {
    char text[128];
    std::snprintf(text, sizeof text, "%s (0x%04x) reads 0x%08x, expected 0x%08x", what, addr, got,
                  value);
    fail(nullptr, text);
  }
}

// -----------------------------------------------------------------------------
// Programming
// -----------------------------------------------------------------------------
bool Bench::program() {
  expect_reg(REG_ID, ID_VALUE, "ID");

  // build parameters
  uint32_t build = read_reg(REG_BUILD);
  if (stopped()) return false;
  BuildParams seen;
  seen.z          = build & 0x3FF;
  seen.num_ctx    = (build >> 10) & 0xF;
  seen.msg_w      = (build >> 14) & 0x7;
  seen.num_queues = (build >> 17) & 0x1F;
  seen.max_rows   = (build >> 22) & 0x1F;
  if (seen.z != build_.z || seen.num_ctx != build_.num_ctx || seen.msg_w != build_.msg_w ||
      seen.num_queues != build_.num_queues || seen.max_rows != build_.max_rows) {
    char text[200];
    std::snprintf(text, sizeof text,
                  "BUILD reads Z %d NUM_CTX %d MSG_W %d NUM_QUEUES %d MAX_ROWS %d, built with "
                  "%d %d %d %d %d",
                  seen.z, seen.num_ctx, seen.msg_w, seen.num_queues, seen.max_rows, build_.z,
                  build_.num_ctx, build_.msg_w, build_.num_queues, build_.max_rows);
    fail(nullptr, text);
    return false;
  }

  if (options_.reg_checks) check_registers_at_reset();
  if (options_.periphery) check_periphery();

  // LLR tables
  for (int t = 0; t < options_.tables; ++t) {
    write_reg(REG_LLR_TABLE + 4 * t, llr_word(t));
    expect_reg(REG_LLR_TABLE + 4 * t, llr_word(t), "LLR_TABLE");
  }

  for (size_t k = 0; k < codes_.size(); ++k) program_code(static_cast<int>(k));

  // scheduling
  const struct {
    int value;
    uint32_t addr;
    const char* name;
  } scheduling[] = {{options_.quantum, REG_QUANTUM, "QUANTUM"},
                    {options_.bucket_rate, REG_BUCKET_RATE, "BUCKET_RATE"},
                    {options_.bucket_depth, REG_BUCKET_DEPTH, "BUCKET_DEPTH"},
                    {options_.share_grace, REG_SHARE_GRACE, "SHARE_GRACE"}};
  for (const auto& reg : scheduling) {
    if (reg.value < 0) continue;
    write_reg(reg.addr, static_cast<uint32_t>(reg.value));
    expect_reg(reg.addr, static_cast<uint32_t>(reg.value), reg.name);
  }
  bucket_rate_now_  = std::max(options_.bucket_rate, 0);
  bucket_depth_now_ = std::max(options_.bucket_depth, 0);
  fill_pending_     = false;
  if (options_.credit_limit >= 0) {
    const uint32_t limits = static_cast<uint32_t>(options_.credit_limit) |
                            (static_cast<uint32_t>(options_.debt_limit) << 16);
    write_reg(REG_SHARE_LIMIT, limits);
    expect_reg(REG_SHARE_LIMIT, limits, "SHARE_LIMIT");
  }

  // Reserve bit, written while every context is free, so the status bit
  // follows it at once
  reserve_bit_    = true;
  reserve_set_at_ = 0;
  if (options_.reserve >= 0) {
    const uint32_t reserve = static_cast<uint32_t>(options_.reserve);
    write_reg(REG_SCHED_CTRL, reserve);
    expect_reg(REG_SCHED_CTRL, reserve, "SCHED_CTRL");
    expect_reg(REG_SCHED_STATUS, reserve, "SCHED_STATUS with every context free");
    reserve_bit_ = reserve != 0;
  }
  if (options_.reserve_toggle > 0) toggle_ = ToggleState::WAIT_BULK;

  // stall stop, load timeout and interrupts
  if (contract_checks()) {
    const struct {
      int value;
      uint32_t addr;
      const char* name;
    } settings[] = {{options_.stall_passes, REG_STALL_PASSES, "STALL_PASSES"},
                    {options_.load_timeout, REG_LOAD_TIMEOUT, "LOAD_TIMEOUT"}};
    for (const auto& reg : settings) {
      if (reg.value < 0) continue;
      write_reg(reg.addr, static_cast<uint32_t>(reg.value));
      expect_reg(reg.addr, static_cast<uint32_t>(reg.value), reg.name);
    }
    irq_enable_ = options_.irq_enable >= 0 ? static_cast<uint32_t>(options_.irq_enable) : ERR_ALL;
    write_reg(REG_IRQ_ENABLE, irq_enable_);
    expect_reg(REG_IRQ_ENABLE, irq_enable_, "IRQ_ENABLE");
  }

  // Counters are captured before any queue is enabled, so every slot of the
  // run falls between this snapshot and the last one.
  if (options_.perf) {
    request_snapshot();
    run_background();
  }

  // queues, the disabled queue of the bad-descriptor case stays off
  for (int q = 0; q < options_.queues; ++q) {
    uint32_t config =
        1u | (is_latency(q) ? 2u : 0u) | (static_cast<uint32_t>(options_.weights[q]) << 8);
    if (q == options_.disabled_queue) config &= ~1u;
    write_reg(REG_QUEUE_CFG + 4 * q, config);
    enabled_at_[q]    = (config & 1u) ? cycle_ : UINT64_MAX;
    queue_enabled_[q] = (config & 1u) != 0;
    expect_reg(REG_QUEUE_CFG + 4 * q, config, "QUEUE_CFG");
  }

  if (options_.reg_checks) check_registers_after_program();
  configured_ = true;
  return !stopped();
}

void Bench::program_code(int slot) {
  const qld::Code& code = codes_[slot];
  qld::SlotTable table;
  try {
    table = qld::compile_code(code, build_.max_rows);
  } catch (const std::exception& error) {
    fail(nullptr, error.what());
    return;
  }
  const uint32_t base      = REG_CODE_TABLE + CODE_TABLE_STRIDE * slot;
  const uint32_t regs      = CODE_REG_STRIDE * slot;
  const uint32_t slot_word = static_cast<uint32_t>(table.slots()) |
                             (static_cast<uint32_t>(table.hold) << CODE_HOLD_SHIFT);

  for (int s = 0; s < table.slots(); ++s) {
    for (int w = 0; w < 5; ++w) write_reg(base + SLOT_STRIDE * s + 4 * w, table.words[s][w]);
  }

  uint32_t geom = static_cast<uint32_t>(code.rows) | (static_cast<uint32_t>(code.cols) << 8) |
                  (static_cast<uint32_t>(code.cols - code.rows) << 16);
  uint32_t arith = static_cast<uint32_t>(options_.offset) | (static_cast<uint32_t>(limit_) << 8);
  uint32_t ctrl  = 1u | (options_.full_out ? 2u : 0u);
  write_reg(REG_CODE_GEOM + regs, geom);
  write_reg(REG_CODE_SLOTS + regs, slot_word);
  write_reg(REG_CODE_ARITH + regs, arith);
  expect_reg(REG_CODE_GEOM + regs, geom, "CODE_GEOM");
  expect_reg(REG_CODE_SLOTS + regs, slot_word, "CODE_SLOTS");
  expect_reg(REG_CODE_ARITH + regs, arith, "CODE_ARITH");
  write_reg(REG_CODE_CTRL + regs, ctrl);
  expect_reg(REG_CODE_CTRL + regs, ctrl, "CODE_CTRL");
}

// Reset values and error responses, before anything is programmed
void Bench::check_registers_at_reset() {
  expect_reg(REG_CTX_BUSY, 0, "CTX_BUSY after reset");
  for (int q = 0; q < build_.num_queues; ++q) {
    expect_reg(REG_QUEUE_CFG + 4 * q, QUEUE_CFG_RESET, "QUEUE_CFG after reset");
    expect_reg(REG_QUEUE_LEVEL + 4 * q, 0, "QUEUE_LEVEL after reset");
  }
  for (int t = 0; t < LLR_TABLES; ++t) {
    expect_reg(REG_LLR_TABLE + 4 * t, LLR_RESET_VALUE, "LLR_TABLE after reset");
  }

  // share registers at their reset values, PERF_FORGIVEN read-only
  expect_reg(REG_QUANTUM, QUANTUM_RESET, "QUANTUM after reset");
  expect_reg(REG_SHARE_LIMIT, SHARE_LIMIT_RESET, "SHARE_LIMIT after reset");
  expect_reg(REG_SHARE_GRACE, SHARE_GRACE_RESET, "SHARE_GRACE after reset");
  expect_reg(REG_PERF_FORGIVEN, 0, "PERF_FORGIVEN after reset");
  write_reg(REG_PERF_FORGIVEN, 0x1, true);

  // unmapped addresses
  read_reg(0x000C, true);
  read_reg(0x0310, true);
  read_reg(REG_CODE_TABLE + 4 * 5, true);
  write_reg(0x0400, 0x1, true);
  if (build_.num_queues < MAX_QUEUES) {
    read_reg(REG_QUEUE_CFG + 4 * build_.num_queues, true);
    write_reg(REG_QUEUE_CFG + 4 * build_.num_queues, 0x101, true);
  }

  // LLR sign rule, entry 0 negative and then entry 4 zero
  write_reg(REG_LLR_TABLE, LLR_RESET_VALUE | 0xF, true);
  write_reg(REG_LLR_TABLE, LLR_RESET_VALUE & ~0xF0000u, true);
  expect_reg(REG_LLR_TABLE, LLR_RESET_VALUE, "LLR_TABLE after refused writes");

  // partial strobes
  write_reg(REG_QUEUE_CFG, 0x0000FF03, true, 0x3);
  expect_reg(REG_QUEUE_CFG, QUEUE_CFG_RESET, "QUEUE_CFG after a partial-strobe write");

  // offset and limit bits above MSG_W - 2 are dropped
  const uint32_t field_mask = (1u << (build_.msg_w - 1)) - 1;
  write_reg(REG_CODE_ARITH, 0x1F1F);
  expect_reg(REG_CODE_ARITH, field_mask | (field_mask << 8), "CODE_ARITH with wide fields");
}

// Writes to an enabled code slot are refused, and the stored table reads back
void Bench::check_registers_after_program() {
  for (size_t k = 0; k < codes_.size(); ++k) {
    const qld::Code& code      = codes_[k];
    const qld::SlotTable table = qld::compile_code(code, build_.max_rows);
    const uint32_t regs        = CODE_REG_STRIDE * static_cast<uint32_t>(k);
    const uint32_t base        = REG_CODE_TABLE + CODE_TABLE_STRIDE * static_cast<uint32_t>(k);
    uint32_t geom              = read_reg(REG_CODE_GEOM + regs);
    uint32_t slots             = read_reg(REG_CODE_SLOTS + regs);
    uint32_t arith             = read_reg(REG_CODE_ARITH + regs);
    write_reg(REG_CODE_GEOM + regs, geom ^ 0x1, true);
    write_reg(REG_CODE_SLOTS + regs, slots ^ 0x1, true);
    write_reg(REG_CODE_ARITH + regs, arith ^ 0x1, true);
    write_reg(base + 4 * 4, table.words[0][4] ^ 0x1, true);
    expect_reg(REG_CODE_GEOM + regs, geom, "CODE_GEOM after a refused write");
    expect_reg(REG_CODE_SLOTS + regs, slots, "CODE_SLOTS after a refused write");
    expect_reg(REG_CODE_ARITH + regs, arith, "CODE_ARITH after a refused write");

    for (int s = 0; s < table.slots(); ++s) {
      for (int w = 0; w < 5; ++w) {
        uint32_t addr = base + SLOT_STRIDE * s + 4 * w;
        uint32_t got  = read_reg(addr);
        if (got != table.words[s][w]) {
          char text[128];
          std::snprintf(text, sizeof text,
                        "code slot %zu table slot %d word %d reads 0x%08x, written 0x%08x", k, s, w,
                        got, table.words[s][w]);
          fail(nullptr, text);
        }
      }
    }
  }
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
int Bench::run() {
  if (!load_codes()) {
    std::printf("qld_sim: 0 passed, %d failed\n", options_.frames);
    return 1;
  }

  // configuration the build cannot take
  std::string problem;
  const int message_max = (1 << (build_.msg_w - 1)) - 1;
  if (options_.queues > build_.num_queues) problem = "more queues than the build has";
  if (options_.offset > message_max || limit_ > message_max) {
    problem = "offset or limit above 2^(MSG_W-1)-1";
  }
  for (const qld::Code& code : codes_) {
    if (code.z != build_.z) problem = "code " + code.name + " has Z " + std::to_string(code.z);
    if (code.rows > build_.max_rows) problem = "code " + code.name + " has too many rows";
  }
  if (!problem.empty()) {
    std::printf("qld_sim: error: %s (build Z %d, NUM_QUEUES %d, MAX_ROWS %d, MSG_W %d)\n",
                problem.c_str(), build_.z, build_.num_queues, build_.max_rows, build_.msg_w);
    std::printf("qld_sim: 0 passed, %d failed\n", options_.frames);
    return 1;
  }

  make_jobs();
  for (const Job& job : jobs_) pending_[job.queue].push_back(job.index);
  ctx_job_.fill(-1);
  watch_job_.fill(-1);
  if (options_.full_queue >= 0) full_phase_ = FullPhase::FILL;

  // Descriptors may arrive while firmware programs the block, because queues
  // are enabled last. Register checks need the queues empty, so they wait.
  reset();
  traffic_ = !(options_.reg_checks || options_.periphery);
  if (!stopped() && program()) {
    traffic_             = true;
    const uint64_t start = cycle_;
    traffic_start_       = cycle_;
    last_completion_     = cycle_;
    uint64_t max_cycles  = options_.max_cycles;
    if (max_cycles == 0) {
      int cap = options_.iter_cap;
      for (int q = 0; q < options_.queues; ++q) cap = std::max(cap, queue_cap(q));
      max_cycles = cycle_ + 200000 +
                   static_cast<uint64_t>(options_.frames) *
                       ((cap + 1) * 400 + 2000 + options_.latency_gap_max);
    }
    // share windows run back to back from the snapshot taken before the queues
    // were enabled
    next_snapshot_ = (snapshots_ > 0 ? first_snapshot_.cycle : cycle_) + options_.share_window;
    while (completed_ < static_cast<int>(jobs_.size()) && !stopped()) {
      if (next_reset_ < options_.reset_at.size() && !background_busy_ && background_.empty() &&
          cycle_ - start >= options_.reset_at[next_reset_]) {
        ++next_reset_;
        reset_in_traffic();
        continue;
      }
      tick();
      watch_schedule();
      check_admission();
      full_queue_step();
      contract_step();
      reserve_step();
      tokens_step();
      class_change_step();
      bucket_step();
      wait_step();
      if (options_.share_window > 0 && cycle_ >= next_snapshot_) {
        request_snapshot();
        next_snapshot_ += options_.share_window;
      }
      service_background(true);
      if (cycle_ - last_completion_ > options_.watchdog) {
        char text[96];
        std::snprintf(text, sizeof text, "watchdog: no job completed for %llu cycles",
                      static_cast<unsigned long long>(options_.watchdog));
        fail(nullptr, text);
        dump_outstanding();
        fatal_ = true;
      } else if (cycle_ >= max_cycles) {
        fail(nullptr, "maximum cycle count reached");
        dump_outstanding();
        fatal_ = true;
      }
    }
  }

  // quiet afterwards, nothing left busy
  if (!stopped()) {
    for (int i = 0; i < DRAIN_CYCLES && !stopped(); ++i) {
      tick();
      watch_schedule();
      service_background(false);
    }
    run_background();
    if (options_.perf) {
      request_snapshot();
      run_background();
    }
    expect_reg(REG_CTX_BUSY, 0, "CTX_BUSY after the run");
    for (int q = 0; q < build_.num_queues; ++q) {
      expect_reg(REG_QUEUE_LEVEL + 4 * q, 0, "QUEUE_LEVEL after the run");
    }
    if (!strays_.empty()) fail(nullptr, "stray beats left unsent after the run");
    final_error_checks();
  }
  return report();
}

// -----------------------------------------------------------------------------
// Reporting
// -----------------------------------------------------------------------------
void Bench::fail(Job* job, const std::string& message) {
  if (job) {
    job->failed = true;
  } else {
    ++global_errors_;
  }
  constexpr int max_messages = 40;
  if (messages_ < max_messages) {
    if (job) {
      std::printf("qld_sim: error: cycle %llu: job %d (queue %d, id 0x%04x, seq %d): %s\n",
                  static_cast<unsigned long long>(cycle_), job->index, job->queue, job->id,
                  job->seq, message.c_str());
    } else {
      std::printf("qld_sim: error: cycle %llu: %s\n", static_cast<unsigned long long>(cycle_),
                  message.c_str());
    }
  } else if (messages_ == max_messages) {
    std::printf("qld_sim: further errors are counted but not printed\n");
  }
  ++messages_;
}

void Bench::dump_outstanding() {
  int shown = 0;
  for (const Job& job : jobs_) {
    if (job.done) continue;
    if (shown++ == 12) break;
    if (job.bad) {
      std::printf(
          "qld_sim:   open job %d queue %d id 0x%04x: invalid descriptor (sense %d, code slot %d), "
          "accepted %d\n",
          job.index, job.queue, job.id, job.sense, job.code_slot, job.accepted);
      continue;
    }
    int beats = (job.sense + 1) * codes_[job.code_slot].cols;
    std::printf(
        "qld_sim:   open job %d queue %d id 0x%04x: accepted %d, requested %d, sense beats %d of "
        "%d, output beats %d%s%s\n",
        job.index, job.queue, job.id, job.accepted, job.requested, job.beats_sent, beats,
        job.out_beats, job.fault != FAULT_NONE ? ", sense fault" : "",
        job.abort_cycle != 0 ? ", queue aborted" : "");
  }
}

int Bench::report() {
  std::array<int, 4> results{};
  int passed             = 0;
  int mismatches         = 0;
  int latency_jobs       = 0;
  long long worst_margin = 0;
  const Job* worst       = nullptr;
  for (const Job& job : jobs_) {
    if (!job.done) continue;
    if (job.result >= 0 && job.result < 4) ++results[job.result];
    if (job.failed) {
      ++mismatches;
    } else {
      ++passed;
    }
    if (job.latency && !job.bad && job.arrived_idle) {
      ++latency_jobs;
      long long time   = static_cast<long long>(job.done_cycle - job.accept_cycle);
      long long margin = time - (400 + 160LL * (job.iterations + 1));
      if (!worst || margin > worst_margin) {
        worst        = &job;
        worst_margin = margin;
      }
    }
  }

  report_perf();
  report_share();
  report_latency_slots();
  report_waits();
  report_targets();
  report_contract();
  report_schedule();
  report_reserve();
  report_class_changes();
  report_bucket();
  report_loop();
  report_admit_wait();
  if (worst) {
    std::printf(
        "qld_sim: latency class: %d jobs into an idle queue, worst %llu cycles at %d iterations, "
        "bound %d\n",
        latency_jobs, static_cast<unsigned long long>(worst->done_cycle - worst->accept_cycle),
        worst->iterations, 400 + 160 * (worst->iterations + 1));
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start_).count();
  std::printf(
      "qld_sim: contexts busy at once %d of %d, loads streaming at once %zu, interleaved output "
      "segments %d\n",
      busy_max_, build_.num_ctx, loads_max_, interleaved_);
  if (!options_.latency_queues.empty()) {
    std::printf("qld_sim: shared contexts admitted while both classes waited %d, to bulk jobs %d",
                contested_, contested_bulk_);
    if (contested_latency_at_ > 0) {
      std::printf(", first latency job at cycle %llu",
                  static_cast<unsigned long long>(contested_latency_at_));
    }
    std::printf("\n");
  }
  std::printf(
      "qld_sim: frames %d corrected %d uncorrectable %d stalled %d aborted %d mismatches %d "
      "incomplete %d errors %d cycles %llu (%.1f s, %.0f cycles/s)\n",
      static_cast<int>(jobs_.size()), results[0], results[1], results[2], results[3], mismatches,
      static_cast<int>(jobs_.size()) - completed_, global_errors_,
      static_cast<unsigned long long>(cycle_),
      seconds, seconds > 0.0 ? cycle_ / seconds : 0.0);
  // A run that only missed targets exits with 2, so that a known miss can be
  // told from a functional error
  const bool missed = options_.assert_targets && targets_missed_ > 0;
  if (missed) std::printf("qld_sim: FAIL with %d targets missed\n", targets_missed_);
  if (global_errors_ > 0) {
    std::printf("qld_sim: FAIL with %d errors outside job checks\n", global_errors_);
  }
  int failed = static_cast<int>(jobs_.size()) - passed - withdrawn_;
  std::printf("qld_sim: %d passed, %d failed\n", passed, failed);
  if (failed > 0 || global_errors_ > 0) return 1;
  return missed ? 2 : 0;
}

}  // namespace tb
