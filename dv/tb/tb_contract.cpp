// =============================================================================
// tb_contract.cpp : sense faults, queue aborts, table rewrites, error checks
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "tb_bench.h"

namespace tb {

namespace {

const char* const fault_names[FAULT_KINDS] = {"none",        "early-tlast", "missing-tlast",
                                              "wrong-plane", "order",       "silence"};
const char* const class_names[ABORT_CLASSES] = {"queued", "loading", "decoding", "held",
                                                "started"};

}  // namespace

bool Bench::contract_checks() const {
  return options_.faults != 0 || options_.stale > 0.0 || options_.stale_after_reset > 0 ||
         options_.aborts > 0 || options_.disabled_queue >= 0 || options_.bad_queue > 0 ||
         options_.llr_rewrites > 0 || options_.code_churn > 0 || options_.periphery ||
         options_.stall_passes >= 0 || options_.load_timeout >= 0 || options_.irq_enable >= 0 ||
         options_.bad_desc > 0.0 || options_.wait_abort >= 0 || options_.wait_disabled >= 0;
}

// -----------------------------------------------------------------------------
// Expected results
// -----------------------------------------------------------------------------
void Bench::expect_job(Job& job) {
  const qld::Code& code = codes_[job.code_slot];
  qld::DecodeConfig config;
  config.msg_w         = build_.msg_w;
  config.offset        = options_.offset;
  config.limit         = limit_;
  config.iter_cap      = job.iter_cap;
  config.llr_table     = tables_[job.llr_tbl];
  config.stall_passes  = std::max(0, options_.stall_passes);
  std::vector<int> llr = qld::map_llr(config, job.frame);
  job.expect           = qld::decode(code, config, llr);
  check_model(job);
}

// The outcomes allowed for a job follow from what the harness did to it: a
// bad descriptor, a sense fault, an abort of its queue, or nothing.
void Bench::check_outcome(Job& job, int result, int reason, int iterations, int flips,
                          int syn_weight) {
  static const char* const names[] = {"CORRECTED", "UNCORRECTABLE", "STALLED", "ABORTED"};
  const char* seen = result >= 0 && result < 4 ? names[result] : "?";
  char text[240];

  bool normal      = true;
  uint32_t reasons = 0;
  if (job.bad) {
    normal  = false;
    reasons = 1u << job.bad_reason;
    if (job.abort_cycle != 0) reasons |= 1u << REASON_ABORT;
  } else {
    if (job.fault != FAULT_NONE) {
      normal = false;
      reasons |= 1u << job.fault_reason;
    }
    // A packet may have started inside the block long before its first beat
    // shows, so a job past its load either ends ABORTED or keeps its result.
    if (job.abort_cycle != 0 && job.presented_cycle > job.abort_cycle) {
      reasons |= 1u << REASON_ABORT;
      if (job.abort_class < ABORT_DECODING) normal = false;
    }
  }

  if (result == qld::RES_ABORTED) {
    if (iterations != 0 || flips != 0 || syn_weight != 0) {
      std::snprintf(text, sizeof text, "ABORTED record carries iterations %d flips %d syn_weight %d",
                    iterations, flips, syn_weight);
      fail(&job, text);
    }
    if (reason == REASON_INPUT) err_expect_ |= ERR_INPUT;
    if (reason == REASON_TIMEOUT) err_expect_ |= ERR_TIMEOUT;
    if (reason < 0 || reason > 7 || !((reasons >> reason) & 1)) {
      std::snprintf(text, sizeof text,
                    "ABORTED with reason %d, allowed reasons 0x%02x%s (fault %s, abort %s)", reason,
                    reasons, normal ? " or the model's result" : "", fault_names[job.fault],
                    job.abort_class >= 0 ? class_names[job.abort_class] : "none");
      fail(&job, text);
    }
    if (job.out_beats != 0) fail(&job, "ABORTED job sent data beats");
    return;
  }

  if (!normal) {
    std::snprintf(text, sizeof text,
                  "ended %s, expected ABORTED with reasons 0x%02x (fault %s, abort %s)", seen,
                  reasons, fault_names[job.fault],
                  job.abort_class >= 0 ? class_names[job.abort_class] : "none");
    fail(&job, text);
    return;
  }
  const qld::DecodeResult& expect = job.expect;
  if (result != expect.result || reason != REASON_NONE || iterations != expect.iterations ||
      flips != expect.flips || syn_weight != expect.syn_weight) {
    std::snprintf(text, sizeof text,
                  "status %s reason %d iterations %d flips %d syn_weight %d, model %s iterations "
                  "%d flips %d syn_weight %d",
                  seen, reason, iterations, flips, syn_weight, names[expect.result],
                  expect.iterations, expect.flips, expect.syn_weight);
    fail(&job, text);
  }
  const int want_beats = expect.result == qld::RES_CORRECTED ? out_cols(job) : 0;
  if (job.out_beats != want_beats) {
    std::snprintf(text, sizeof text, "%d data beats before the status, expected %d",
                  job.out_beats, want_beats);
    fail(&job, text);
  }
}

// Firmware resubmits a job that ended ABORTED, with the same job ID
void Bench::retry_job(const Job& job) {
  if (jobs_.size() == jobs_.capacity()) return;
  Job again;
  again.index     = static_cast<int>(jobs_.size());
  again.queue     = job.queue;
  again.latency   = job.latency;
  again.id        = job.id;
  again.code_slot = job.code_slot;
  again.sense     = job.sense;
  again.llr_tbl   = job.llr_tbl;
  again.iter_cap  = job.iter_cap;
  again.rber      = job.rber;
  again.frame     = job.frame;
  again.codeword  = job.codeword;
  again.expect    = job.expect;
  again.retry_of  = job.index;
  jobs_.push_back(std::move(again));
  Job& added = jobs_.back();
  if (options_.llr_rewrites > 0) expect_job(added);
  pending_[added.queue].push_back(added.index);
  ++retries_;
}

// -----------------------------------------------------------------------------
// Sense faults
// -----------------------------------------------------------------------------
// The plan lists the beats of a load in order. A fault edits one place: a
// plane cut short by an early TLAST, a plane end or a 16th beat without TLAST,
// a wrong plane field, two beats swapped, or the source falling silent. The
// beats a silent source never sent are replayed as stale after the record.
// A load whose last plane is cut short fails no check before its timer runs
// out, so it ends TIMEOUT. Every other fault fails a check and ends INPUT.
void Bench::plan_load(Load& load, Job& job) {
  load.plan.clear();
  for (int plane = 0; plane < load.planes; ++plane) {
    for (int beat = 0; beat < load.cols; ++beat) {
      BeatPlan entry;
      entry.plane       = plane;
      entry.beat        = beat;
      entry.plane_field = plane;
      load.plan.push_back(entry);
    }
  }
  if (job.fault == FAULT_NONE) return;

  const int cols   = load.cols;
  const int plane  = static_cast<int>(fault_rng_.below(load.planes));
  const size_t at  = static_cast<size_t>(plane) * cols;
  job.fault_reason = REASON_INPUT;
  switch (job.fault) {
    case FAULT_EARLY_TLAST: {
      const int beat              = static_cast<int>(fault_rng_.below(cols - 1));
      load.plan[at + beat].tlast  = 1;
      load.plan.erase(load.plan.begin() + at + beat + 1, load.plan.begin() + at + cols);
      if (plane == load.planes - 1) job.fault_reason = REASON_TIMEOUT;
      break;
    }
    case FAULT_MISSING_TLAST:
      if (cols > 3 * SEG_BEATS && fault_rng_.below(2)) {
        load.long_from = at + fault_rng_.below(cols - 3 * SEG_BEATS);
      } else {
        load.plan[at + cols - 1].tlast = 0;
      }
      break;
    case FAULT_WRONG_PLANE: {
      BeatPlan& entry   = load.plan[at + fault_rng_.below(cols)];
      entry.plane_field = (plane + 1 + static_cast<int>(fault_rng_.below(3))) & 3;
      break;
    }
    case FAULT_ORDER: {
      const size_t first = at + fault_rng_.below(cols - 1);
      std::swap(load.plan[first], load.plan[first + 1]);
      break;
    }
    case FAULT_SILENCE: {
      const size_t cut = fault_rng_.below(static_cast<uint32_t>(load.plan.size()));
      job.leftover.assign(load.plan.begin() + cut, load.plan.end());
      load.plan.resize(cut);
      job.fault_reason = REASON_TIMEOUT;
      break;
    }
    default:
      break;
  }
  err_possible_ |= ERR_INPUT | ERR_TIMEOUT;
  ++fault_counts_[job.fault];
}

// A replayed beat is stray only while no unfinished job holds its tag
bool Bench::stray_still_stale(const StrayBeat& stray) const {
  if (stray.job < 0) return true;
  for (const Load& load : loads_) {
    if (load.ctx == stray.ctx && load.gen == stray.gen) return false;
  }
  const int holder = stray.ctx < 8 ? ctx_job_[stray.ctx] : -1;
  return holder < 0 || jobs_[holder].gen != stray.gen;
}

// -----------------------------------------------------------------------------
// Per-cycle steps
// -----------------------------------------------------------------------------
void Bench::contract_step() {
  for (int q = 0; q < MAX_QUEUES; ++q) {
    if (unblock_at_[q] != 0 && cycle_ >= unblock_at_[q]) {
      desc_blocked_[q] = false;
      unblock_at_[q]   = 0;
    }
  }
  check_irq();
  abort_step();
  rewrite_step();
  churn_step();

  // the disabled queue is enabled once half the jobs are done
  const int queue = options_.disabled_queue;
  if (queue >= 0 && !disabled_enabled_ && completed_ * 2 >= static_cast<int>(jobs_.size()) &&
      !(desc_job_ >= 0 && jobs_[desc_job_].queue == queue)) {
    disabled_enabled_    = true;
    desc_blocked_[queue] = true;
    BackgroundAccess access;
    access.write = true;
    access.addr  = REG_QUEUE_CFG + 4 * queue;
    access.data  = 1u | (is_latency(queue) ? 2u : 0u) |
                  (static_cast<uint32_t>(options_.weights[queue]) << 8);
    access.done = [this, queue](const ApbResult& result) {
      if (result.error) fail(nullptr, "QUEUE_CFG write to enable the disabled queue failed");
      queue_enabled_[queue] = true;
      enabled_at_[queue]    = result.cycle;
      unblock_at_[queue]    = result.cycle + HOLD_SLACK;
      std::printf("qld_sim: cycle %llu: queue %d enabled\n",
                  static_cast<unsigned long long>(result.cycle), queue);
    };
    background_.push_back(std::move(access));
  }
}

// irq_o may rise only once an enabled error could have been recorded
void Bench::check_irq() {
  if (!contract_checks() || irq_failed_) return;
  if (top_->irq_o && (err_possible_ & irq_enable_) == 0) {
    char text[96];
    std::snprintf(text, sizeof text, "irq_o high with IRQ_ENABLE 0x%02x and no such error made",
                  irq_enable_);
    fail(nullptr, text);
    irq_failed_ = true;
  }
}

// -----------------------------------------------------------------------------
// Queue abort
// -----------------------------------------------------------------------------
int Bench::abort_class(const Job& job) const {
  if (!job.requested) return ABORT_FIFO;
  for (const Load& load : loads_) {
    if (load.job == job.index) return ABORT_LOADING;
  }
  if (job.presented_cycle == UINT64_MAX) return ABORT_DECODING;
  return job.out_beats == 0 ? ABORT_HELD : ABORT_STARTED;
}

// Jobs accepted before the write are marked with its cycle. Descriptors of the
// queue are held back around the write, so no acceptance is in doubt.
void Bench::mark_abort(int queue, uint64_t cycle) {
  for (size_t i = output_ptr_[queue]; i < accepted_[queue].size(); ++i) {
    Job& job = jobs_[accepted_[queue][i]];
    if (job.done || job.abort_cycle != 0) continue;
    job.abort_cycle = cycle;
    job.abort_class = abort_class(job);
    ++abort_classes_[job.abort_class];
    if (job.abort_class == ABORT_FIFO && !job.bad) {
      job.bad        = true;
      job.bad_reason = REASON_ABORT;
      --waiting_[queue];
    }
  }
}

void Bench::abort_step() {
  if (options_.aborts == 0) return;
  poll_abort_status();
  if (abort_busy_ || aborts_done_ >= options_.aborts || cycle_ < next_abort_) return;

  // Aim at each place a job can stand in turn, waiting a while for the aimed
  // one before taking the next place that has a job.
  if (abort_aim_since_ == 0) abort_aim_since_ = cycle_;
  const int tries = cycle_ - abort_aim_since_ < ABORT_AIM_WAIT ? 1 : ABORT_CLASSES;
  int queue       = -1;
  int aimed       = -1;
  for (int step = 0; step < tries && queue < 0; ++step) {
    const int wanted = (abort_pick_ + step) % ABORT_CLASSES;
    std::vector<int> candidates;
    for (const Job& job : jobs_) {
      if (job.accepted && !job.done && job.abort_cycle == 0 && !job.bad &&
          abort_class(job) == wanted) {
        candidates.push_back(job.queue);
      }
    }
    if (!candidates.empty()) {
      queue = candidates[fault_rng_.below(static_cast<uint32_t>(candidates.size()))];
      aimed = wanted;
    }
  }
  if (queue < 0 && tries == 1) return;
  if (queue < 0) queue = static_cast<int>(fault_rng_.below(options_.queues));
  if (desc_job_ >= 0 && jobs_[desc_job_].queue == queue) return;

  abort_aim_since_     = 0;
  abort_pick_          = (aimed < 0 ? abort_pick_ : aimed) + 1;
  abort_busy_          = true;
  desc_blocked_[queue] = true;
  ++aborts_done_;
  BackgroundAccess access;
  access.write = true;
  access.addr  = REG_ABORT;
  access.data  = static_cast<uint32_t>(queue);
  access.done  = [this, queue](const ApbResult& result) {
    if (result.error) fail(nullptr, "ABORT write got PSLVERR for queue " + std::to_string(queue));
    mark_abort(queue, result.cycle);
    unblock_at_[queue] = result.cycle + HOLD_SLACK;
    abort_busy_        = false;
    next_abort_        = result.cycle + options_.abort_gap_min +
                  fault_rng_.below(options_.abort_gap_max - options_.abort_gap_min + 1);
    if (options_.verbose) {
      std::printf("qld_sim: cycle %llu: queue %d aborted\n",
                  static_cast<unsigned long long>(result.cycle), queue);
    }
  };
  background_.push_back(std::move(access));
}

// A read returns the value of its decode cycle, the one before pready_o. A
// queue's bit is set there while a job accepted before one of its aborts, in
// an earlier cycle, has a status beat still to transfer before that cycle.
void Bench::poll_abort_status() {
  if (cycle_ < next_abort_poll_) return;
  next_abort_poll_ = cycle_ + 50 + fault_rng_.below(100);
  BackgroundAccess access;
  access.addr = REG_ABORT_STATUS;
  access.done = [this](const ApbResult& result) {
    if (result.error) {
      fail(nullptr, "ABORT_STATUS read got PSLVERR");
      return;
    }
    const uint64_t decode = result.cycle - 1;
    for (int q = 0; q < build_.num_queues; ++q) {
      bool open = false;
      for (int index : accepted_[q]) {
        const Job& job = jobs_[index];
        if (job.abort_cycle != 0 && job.abort_cycle < decode &&
            (!job.done || job.done_cycle >= decode)) {
          open = true;
        }
      }
      const bool bit = (result.rdata >> q) & 1;
      if (bit != open) {
        char text[120];
        std::snprintf(text, sizeof text, "ABORT_STATUS bit %d reads %d in cycle %llu, expected %d",
                      q, bit, static_cast<unsigned long long>(decode), open);
        fail(nullptr, text);
      }
    }
  };
  background_.push_back(std::move(access));
}

// -----------------------------------------------------------------------------
// LLR table rewritten during a soft load
// -----------------------------------------------------------------------------
// The table of a loading soft job is rewritten while no other job that uses
// it waits for admission, and descriptors naming it are held until the write
// is done, so every job's copy of the table is known.
void Bench::rewrite_step() {
  if (rewrite_busy_ || rewrites_done_ >= options_.llr_rewrites || cycle_ < next_rewrite_) return;
  int target = -1;
  for (const Load& load : loads_) {
    const Job& job = jobs_[load.job];
    if (job.sense > 0 && load.next >= 1 && load.next + 8 < load.plan.size()) {
      target = load.job;
      break;
    }
  }
  if (target < 0) return;
  const int table = jobs_[target].llr_tbl;
  if (desc_job_ >= 0 && jobs_[desc_job_].llr_tbl == table) return;
  for (const Job& job : jobs_) {
    if (job.accepted && !job.requested && !job.done && !job.bad && job.llr_tbl == table) return;
  }

  // a new table that keeps the sign rule
  std::array<int, 8> entries{};
  entries[0] = static_cast<int>(fault_rng_.below(8));
  entries[4] = -1 - static_cast<int>(fault_rng_.below(8));
  for (int e = 1; e < 4; ++e) {
    entries[e]     = static_cast<int>(fault_rng_.below(8));
    entries[4 + e] = -1 - static_cast<int>(fault_rng_.below(8));
  }
  if (entries == tables_[table]) entries[0] ^= 1;
  uint32_t word = 0;
  for (int e = 0; e < 8; ++e) word |= (static_cast<uint32_t>(entries[e]) & 0xF) << (4 * e);

  rewrite_busy_          = true;
  table_blocked_[table]  = true;
  BackgroundAccess access;
  access.write = true;
  access.addr  = REG_LLR_TABLE + 4 * table;
  access.data  = word;
  access.done  = [this, table, target, entries](const ApbResult& result) {
    if (result.error) fail(nullptr, "LLR_TABLE write during a load got PSLVERR");
    const Job& loading = jobs_[target];
    const int total    = (loading.sense + 1) * codes_[loading.code_slot].cols;
    if (loading.beats_sent < total) ++rewrites_mid_load_;
    tables_[table] = entries;
    for (Job& job : jobs_) {
      if (!job.accepted && !job.bad && job.llr_tbl == table) expect_job(job);
    }
    table_blocked_[table] = false;
    rewrite_busy_         = false;
    ++rewrites_done_;
    next_rewrite_ = result.cycle + 500 + fault_rng_.below(1500);
  };
  background_.push_back(std::move(access));

  BackgroundAccess check;
  check.addr = REG_LLR_TABLE + 4 * table;
  check.done = [this, word](const ApbResult& result) {
    if (result.error || result.rdata != word) {
      char text[96];
      std::snprintf(text, sizeof text, "LLR_TABLE reads 0x%08x after writing 0x%08x", result.rdata,
                    word);
      fail(nullptr, text);
    }
  };
  background_.push_back(std::move(check));
}

// -----------------------------------------------------------------------------
// Code slots in use
// -----------------------------------------------------------------------------
// A code slot is surely in use while a job naming it still loads, because
// that job cannot finish for a whole pass. It is surely idle when no job
// names it and its last record left a while ago.
bool Bench::code_surely_busy(int slot, uint64_t since) const {
  for (const Load& load : loads_) {
    const Job& job = jobs_[load.job];
    if (job.code_slot == slot && job.request_cycle < since && load.next + 8 < load.plan.size()) {
      return true;
    }
  }
  return false;
}

bool Bench::code_surely_idle(int slot) const {
  if (desc_job_ >= 0 && jobs_[desc_job_].code_slot == slot) return false;
  for (const Job& job : jobs_) {
    if (job.accepted && !job.done && job.code_slot == slot) return false;
  }
  return code_last_record_[slot] + RELEASE_SLACK < cycle_;
}

// Turns alternate between writes refused while a job of the slot loads and a
// rewrite of the slot once its jobs have drained, with its descriptors held
// back meanwhile so that it does drain.
void Bench::churn_step() {
  if (options_.code_churn == 0 || churn_busy_) return;
  const uint32_t ctrl = 1u | (options_.full_out ? 2u : 0u);

  if (churn_drain_ >= 0) {
    const int slot      = churn_drain_;
    const uint32_t regs = CODE_REG_STRIDE * static_cast<uint32_t>(slot);
    if (!code_surely_idle(slot) || background_busy_ || !background_.empty()) return;
    expect_reg(REG_CODE_CTRL + regs, ctrl, "CODE_CTRL of an idle code slot");
    write_reg(REG_CODE_CTRL + regs, 0);
    expect_reg(REG_CODE_CTRL + regs, 0, "CODE_CTRL after disabling");
    program_code(slot);
    code_blocked_[slot] = false;
    churn_drain_        = -1;
    ++churn_rewritten_;
    next_churn_ = cycle_ + 200 + fault_rng_.below(800);
    return;
  }
  if (churn_done_ >= options_.code_churn || cycle_ < next_churn_) return;
  const int slot = static_cast<int>(fault_rng_.below(static_cast<uint32_t>(codes_.size())));
  if (churn_done_ % 2 == 1) {
    ++churn_done_;
    churn_drain_        = slot;
    code_blocked_[slot] = true;
    return;
  }
  if (!code_surely_busy(slot, cycle_)) return;

  // refused while in use, nothing changes
  const uint32_t regs = CODE_REG_STRIDE * static_cast<uint32_t>(slot);
  const uint32_t base = REG_CODE_TABLE + CODE_TABLE_STRIDE * static_cast<uint32_t>(slot);
  churn_busy_ = true;
  ++churn_done_;
  const uint32_t writes[][2] = {{REG_CODE_CTRL + regs, 0},
                                {REG_CODE_CTRL + regs, ctrl & ~1u},
                                {REG_CODE_ARITH + regs, 0},
                                {REG_CODE_SLOTS + regs, 1},
                                {REG_CODE_GEOM + regs, 0x00010204},
                                {base + 4 * 4, 0}};
  for (const auto& write : writes) {
    const uint32_t addr = write[0];
    const uint32_t data = write[1];
    BackgroundAccess access;
    access.write = true;
    access.addr  = addr;
    access.data  = data;
    access.done  = [this, addr, data](const ApbResult& result) {
      if (!result.error) {
        char text[96];
        std::snprintf(text, sizeof text,
                      "write of 0x%08x to 0x%04x of a code slot in use got no PSLVERR", data, addr);
        fail(nullptr, text);
      }
    };
    background_.push_back(std::move(access));
  }
  BackgroundAccess read;
  read.addr = REG_CODE_CTRL + regs;
  read.done = [this, ctrl, slot](const ApbResult& result) {
    const uint32_t want = ctrl | CODE_IN_USE;
    if (result.error || result.rdata != want) {
      char text[96];
      std::snprintf(text, sizeof text,
                    "CODE_CTRL of code slot %d in use reads 0x%08x, expected 0x%08x", slot,
                    result.rdata, want);
      fail(nullptr, text);
    }
    ++churn_refused_;
    churn_busy_ = false;
    next_churn_ = cycle_ + 200 + fault_rng_.below(800);
  };
  background_.push_back(std::move(read));
}

// -----------------------------------------------------------------------------
// End of run
// -----------------------------------------------------------------------------
void Bench::final_error_checks() {
  if (!contract_checks()) return;
  expect_reg(REG_ERR_STATUS, err_expect_, "ERR_STATUS after the run");
  expect_reg(REG_STRAY_COUNT, static_cast<uint32_t>(stray_sent_), "STRAY_COUNT after the run");
  expect_reg(REG_ABORT_STATUS, 0, "ABORT_STATUS after the run");
  for (size_t k = 0; k < codes_.size(); ++k) {
    const uint32_t ctrl = read_reg(REG_CODE_CTRL + CODE_REG_STRIDE * static_cast<uint32_t>(k));
    if (ctrl & CODE_IN_USE) {
      fail(nullptr, "code slot " + std::to_string(k) + " in use after the run");
    }
  }
  const bool irq = (err_expect_ & irq_enable_) != 0;
  if ((top_->irq_o != 0) != irq) {
    fail(nullptr, std::string("irq_o is ") + (top_->irq_o ? "high" : "low") +
                      " after the run with ERR_STATUS & IRQ_ENABLE " + (irq ? "nonzero" : "zero"));
  }

  // write one to clear
  write_reg(REG_ERR_STATUS, ERR_ALL);
  expect_reg(REG_ERR_STATUS, 0, "ERR_STATUS after clearing");
  for (int i = 0; i < 2; ++i) tick();
  if (top_->irq_o) fail(nullptr, "irq_o high after ERR_STATUS was cleared");
  err_expect_ = 0;

  std::printf("qld_sim: errors made: stray beats %llu, bad-queue descriptors %d, retries %d, "
              "error kinds possible 0x%02x\n",
              static_cast<unsigned long long>(stray_sent_), phantoms_sent_, retries_,
              err_possible_ & ERR_ALL);
}

// Each case asked for must have happened, or the run proves nothing
void Bench::report_contract() {
  if (!contract_checks()) return;
  if (options_.faults != 0) {
    std::printf("qld_sim: sense faults:");
    for (int kind = 1; kind < FAULT_KINDS; ++kind) {
      std::printf(" %s %d", fault_names[kind], fault_counts_[kind]);
    }
    std::printf("\n");
    for (int kind = 1; kind < FAULT_KINDS; ++kind) {
      if (((options_.faults >> kind) & 1) && fault_counts_[kind] == 0) {
        fail(nullptr, std::string("sense fault ") + fault_names[kind] + " was never injected");
      }
    }
  }
  if (options_.aborts > 0) {
    std::printf("qld_sim: aborts %d, jobs caught:", aborts_done_);
    for (int kind = 0; kind < ABORT_CLASSES; ++kind) {
      std::printf(" %s %d", class_names[kind], abort_classes_[kind]);
    }
    std::printf("\n");
    for (int kind = 0; kind < ABORT_CLASSES; ++kind) {
      if (abort_classes_[kind] == 0) {
        fail(nullptr, std::string("no abort caught a job ") + class_names[kind]);
      }
    }
  }
  if (options_.llr_rewrites > 0) {
    std::printf("qld_sim: LLR tables rewritten %d times, %d during the load of a job using them\n",
                rewrites_done_, rewrites_mid_load_);
    if (rewrites_mid_load_ == 0) fail(nullptr, "no LLR table write landed during a soft load");
  }
  if (options_.code_churn > 0) {
    std::printf("qld_sim: code slot writes refused while in use %d times, rewritten idle %d times\n",
                churn_refused_, churn_rewritten_);
    if (churn_refused_ == 0 || churn_rewritten_ == 0) {
      fail(nullptr, "code-slot writes were not tried both in use and idle");
    }
  }
  if (options_.bad_queue > 0 && phantoms_sent_ != options_.bad_queue) {
    fail(nullptr, "only " + std::to_string(phantoms_sent_) + " of " +
                      std::to_string(options_.bad_queue) + " bad-queue descriptors were sent");
  }
  if (options_.stall_passes > 0) {
    int stalled = 0;
    for (const Job& job : jobs_) stalled += !job.bad && job.expect.result == qld::RES_STALLED;
    std::printf("qld_sim: model stalls %d jobs with STALL_PASSES %d\n", stalled,
                options_.stall_passes);
    if (stalled == 0) fail(nullptr, "no job of the run stalls in the model");
  }
}

void Bench::present_phantom() {
  const uint32_t span = static_cast<uint32_t>(MAX_QUEUES - build_.num_queues);
  if (span == 0) return;
  const uint64_t queue = build_.num_queues + fault_rng_.below(span);
  phantom_desc_        = queue | (static_cast<uint64_t>(fault_rng_.below(65536)) << 4) |
                  (static_cast<uint64_t>(fault_rng_.below(8)) << 27);
  desc_job_ = PHANTOM_JOB;
}

}  // namespace tb
