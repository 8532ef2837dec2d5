// =============================================================================
// tb_reserve.cpp : reserve toggle and latency release by tokens
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "tb_bench.h"

namespace tb {

// -----------------------------------------------------------------------------
// Reserve toggle
// -----------------------------------------------------------------------------
// The reserve starts cleared, so bulk jobs reach the highest context. Once one
// has held it for reserve_toggle cycles the bit is set again, and SCHED_STATUS
// is polled. The harness frees a context at its status beat, a little before
// the block does, so a 1 is wrong only while the harness still sees a bulk
// job there, and a 0 only once the context has been free for RELEASE_SLACK
// or after a 1 has been read.
void Bench::reserve_step() {
  if (toggle_ == ToggleState::OFF || toggle_ == ToggleState::SETTING || in_reset_) return;
  const int top       = build_.num_ctx - 1;
  const int index     = ctx_job_[top];
  const bool bulk_top = index >= 0 && !jobs_[index].latency;

  if (toggle_ == ToggleState::WAIT_BULK) {
    if (!bulk_top) {
      toggle_since_ = 0;
      return;
    }
    if (toggle_since_ == 0) toggle_since_ = cycle_;
    if (cycle_ - toggle_since_ < options_.reserve_toggle) return;
    toggle_ = ToggleState::SETTING;

    BackgroundAccess access;
    access.write = true;
    access.addr  = REG_SCHED_CTRL;
    access.data  = 1;
    access.done  = [this](const ApbResult& result) {
      if (result.error || result.waits != 0) fail(nullptr, "SCHED_CTRL write failed during traffic");
      reserve_bit_      = true;
      reserve_set_at_   = result.cycle;
      toggle_           = ToggleState::POLL;
      next_status_poll_ = cycle_;
      std::printf("qld_sim: cycle %llu: reserve set again, context %d holds bulk job %d\n",
                  static_cast<unsigned long long>(result.cycle), build_.num_ctx - 1,
                  ctx_job_[build_.num_ctx - 1]);
    };
    background_.push_back(std::move(access));
    return;
  }

  if (status_busy_ || cycle_ < next_status_poll_) return;
  status_busy_ = true;
  BackgroundAccess access;
  access.addr = REG_SCHED_STATUS;
  access.done = [this](const ApbResult& result) {
    status_busy_      = false;
    const int top     = build_.num_ctx - 1;
    const int index   = ctx_job_[top];
    const bool bulk   = index >= 0 && !jobs_[index].latency;
    const bool shown  = toggle_ == ToggleState::SHOWN;
    next_status_poll_ = cycle_ + (shown ? 8 * STATUS_POLL : STATUS_POLL);
    char text[200];
    if (result.error || result.waits != 0) {
      fail(nullptr, "SCHED_STATUS read failed during traffic");
      toggle_ = ToggleState::SHOWN;
      return;
    }
    if (result.rdata & 1) {
      ++status_one_reads_;
      if (bulk) {
        std::snprintf(text, sizeof text,
                      "SCHED_STATUS reads 1 while context %d holds bulk job %d, status not sent",
                      top, index);
        fail(&jobs_[index], text);
      }
      if (!shown) {
        toggle_          = ToggleState::SHOWN;
        status_shown_at_ = result.cycle;
        std::printf("qld_sim: cycle %llu: SCHED_STATUS bit 0 reads 1, latency jobs released\n",
                    static_cast<unsigned long long>(result.cycle));
      }
      return;
    }
    ++status_zero_reads_;
    const uint64_t free_since = std::max(top_free_since_, reserve_set_at_);
    if (index < 0 && result.cycle > free_since + RELEASE_SLACK) {
      std::snprintf(text, sizeof text,
                    "SCHED_STATUS reads 0 with the reserve set and context %d free since cycle "
                    "%llu",
                    top, static_cast<unsigned long long>(free_since));
      fail(nullptr, text);
      toggle_ = ToggleState::SHOWN;
    } else if (shown) {
      fail(nullptr, "SCHED_STATUS reads 0 after it has read 1 with the reserve still set");
    }
  };
  background_.push_back(std::move(access));
}

// -----------------------------------------------------------------------------
// Latency release by tokens
// -----------------------------------------------------------------------------
// The latency bound holds for a job that arrives while the bucket holds a pass
// of its code, so each latency job waits for a BUCKET_LEVEL read that shows
// one. Only latency work lowers the level, and one latency job runs at a time.
void Bench::tokens_step() {
  if (!options_.latency_tokens || tokens_busy_ || in_reset_ || !configured_) return;
  if (toggle_ != ToggleState::OFF && toggle_ != ToggleState::SHOWN) return;
  for (int q = 0; q < options_.queues; ++q) {
    if (!is_latency(q) || tokens_ok_[q] || pending_[q].empty() || outstanding_[q] > 0 ||
        cycle_ < release_[q]) {
      continue;
    }
    tokens_busy_ = true;
    BackgroundAccess access;
    access.addr = REG_BUCKET_LEVEL;
    access.done = [this, q](const ApbResult& result) {
      tokens_busy_ = false;
      if (result.error || result.waits != 0) {
        fail(nullptr, "BUCKET_LEVEL read failed during traffic");
        tokens_ok_[q] = true;
        return;
      }
      check_bucket_level(result);
      const int32_t level = static_cast<int32_t>(result.rdata);
      const int need      = code_slots_[jobs_[pending_[q].front()].code_slot];
      if (level >= need) {
        tokens_ok_[q] = true;
      } else {
        release_[q] = cycle_ + TOKENS_RETRY;
      }
    };
    background_.push_back(std::move(access));
    return;
  }
}

// -----------------------------------------------------------------------------
// Outcome of the reserve toggle
// -----------------------------------------------------------------------------
void Bench::report_reserve() {
  if (options_.reserve_toggle == 0) return;
  std::printf("qld_sim: reserve toggle: %d bulk jobs took context %d while the reserve was clear, "
              "set again at cycle %llu, SCHED_STATUS read 0 %d times and 1 %d times (first 1 at "
              "cycle %llu), %d bulk admissions after the set\n",
              top_bulk_jobs_, build_.num_ctx - 1, static_cast<unsigned long long>(reserve_set_at_),
              status_zero_reads_, status_one_reads_,
              static_cast<unsigned long long>(status_shown_at_), bulk_after_set_);
  if (top_bulk_jobs_ == 0 || reserve_set_at_ == 0) {
    fail(nullptr, "reserve toggle: no bulk job held the highest context, the case did not arise");
  } else if (status_zero_reads_ == 0) {
    fail(nullptr, "reserve toggle: SCHED_STATUS never read 0 after the set, no rise observed");
  } else if (status_shown_at_ == 0) {
    fail(nullptr, "reserve toggle: SCHED_STATUS bit 0 never read 1 after the set");
  } else if (bulk_after_set_ == 0) {
    fail(nullptr, "reserve toggle: no bulk job was admitted after the set");
  }
}

}  // namespace tb
