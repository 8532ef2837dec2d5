// =============================================================================
// tb_admit_wait.cpp : admission wait bound and bucket refill cases
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "tb_bench.h"

namespace tb {

namespace {

// Bulk heads may be passed over BULK_PASS_EXTRA + NUM_QUEUES - 1 times
constexpr int BULK_PASS_EXTRA = 64;

// An admission seen at the ports up to this many cycles after a head arrives
// may have been picked before the head was visible to the scheduler, so it is
// not counted against it. The same holds after the last latency job leaves.
constexpr uint64_t PASS_SLACK = 8;

// Cycles from the QUEUE_CFG write that disables a queue to its ABORT write
constexpr uint64_t ABORT_AFTER_DISABLE = 5;

// Cycles from the pop of a record-only head to its status beat, at most, with
// the output never held
constexpr uint64_t RECORD_LAG = 64;

}  // namespace

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
bool admit_flag(const std::string& name, Options& options) {
  if (name != "--wait-bound") return false;
  options.wait_bound = true;
  return true;
}

bool admit_option(const std::string& name, const std::string& value, Options& options, bool& ok) {
  long long number = 0;
  if (name == "--hold") {
    const size_t colon = value.find(':');
    long long queue    = 0;
    ok = colon != std::string::npos && to_long(value.substr(0, colon), queue) &&
         to_long(value.substr(colon + 1), number) && queue >= 0 && queue < MAX_QUEUES &&
         number >= 1 && number <= 100000000;
    if (ok) options.hold[queue] = static_cast<uint64_t>(number);
  } else if (name == "--keep-waiting") {
    options.keep_waiting.clear();
    std::stringstream stream(value);
    std::string item;
    while (ok && std::getline(stream, item, ',')) {
      ok = to_long(item, number) && number >= 0 && number <= QUEUE_DEPTH;
      options.keep_waiting.push_back(static_cast<int>(number));
    }
    ok = ok && !options.keep_waiting.empty();
  } else if (name == "--wait-abort") {
    const size_t colon = value.find(':');
    ok = to_long(value.substr(0, colon), number) && number >= 0 && number < MAX_QUEUES &&
         (colon == std::string::npos || value.substr(colon + 1) == "disable");
    options.wait_abort   = static_cast<int>(number);
    options.wait_disable = colon != std::string::npos;
  } else if (name == "--wait-disabled") {
    ok = to_long(value, number) && number >= 0 && number < MAX_QUEUES;
    options.wait_disabled = static_cast<int>(number);
  } else if (name == "--bucket-refills") {
    ok = to_long(value, number) && number >= 1 && number <= 100;
    options.bucket_refills = static_cast<int>(number);
  } else {
    return false;
  }
  return true;
}

bool check_admit_options(const Options& options, std::string& error) {
  const bool scenario = options.wait_bound || options.bucket_refills > 0;
  bool held = false;
  for (int q = 0; q < MAX_QUEUES; ++q) {
    if (options.hold[q] == 0) continue;
    held = true;
    if (q >= options.queues) error = "--hold names a queue that is not in use";
  }
  if (!options.keep_waiting.empty() &&
      static_cast<int>(options.keep_waiting.size()) != options.queues) {
    error = "--keep-waiting lists " + std::to_string(options.keep_waiting.size()) +
            " queues, --queues is " + std::to_string(options.queues);
  }
  if ((held || !options.keep_waiting.empty() || options.wait_abort >= 0 ||
       options.wait_disabled >= 0) && !scenario) {
    error = "--hold, --keep-waiting, --wait-abort and --wait-disabled need --wait-bound or "
            "--bucket-refills";
  }
  if (options.wait_abort >= options.queues || options.wait_disabled >= options.queues) {
    error = "--wait-abort or --wait-disabled names a queue that is not in use";
  }
  if (options.bucket_refills > 0 && (options.latency_queues.size() != 1 ||
                                     options.bucket_depth < 1 || options.bucket_rate != 0)) {
    error = "--bucket-refills needs one latency queue, --bucket-depth and --bucket-rate 0";
  }
  if (scenario && (options.latency_gap_max > 0 || options.closed_loop >= 0 ||
                   options.latency_tokens || options.latency_loop || options.full_queue >= 0 ||
                   options.aborts > 0 || options.disabled_queue >= 0 ||
                   !options.reset_at.empty() || options.reserve_toggle > 0 ||
                   !options.class_changes.empty() || !options.bucket_changes.empty())) {
    error = "--wait-bound and --bucket-refills do not mix with other release rules, aborts, "
            "class or bucket changes, or resets";
  }
  return error.empty();
}

void print_admit_usage() {
  std::printf(
      "admission waits and bucket refills:\n"
      "  --wait-bound            every head must be admitted within the wait bound of the\n"
      "                          specification, counted in admissions of other queues\n"
      "  --hold Q:C              queue Q's descriptors go to the port from cycle C of traffic\n"
      "  --keep-waiting LIST     descriptors each queue keeps waiting, 0 for as many as fit\n"
      "  --wait-abort Q[:disable]\n"
      "                          once queue Q's jobs are accepted, write ABORT with Q (after\n"
      "                          clearing its enable, with disable); each must end ABORTED 4\n"
      "  --wait-disabled Q       queue Q is disabled before its descriptors go, so they end\n"
      "                          ABORTED with reason DESC\n"
      "  --bucket-refills N      N rounds of: a latency job, BUCKET_LEVEL read against the\n"
      "                          charged slots, BUCKET_DEPTH rewritten with the same depth and\n"
      "                          BUCKET_LEVEL read back full\n");
}

// -----------------------------------------------------------------------------
// Descriptor release
// -----------------------------------------------------------------------------
bool Bench::wait_scenario() const { return options_.wait_bound || options_.bucket_refills > 0; }

bool Bench::wait_eligible(int queue) const {
  if (!configured_ || cycle_ < traffic_start_ + options_.hold[queue]) return false;
  const Job& front = jobs_[pending_[queue].front()];
  if (desc_blocked_[queue] || code_blocked_[front.code_slot & 1]) return false;
  if (queue == options_.wait_disabled) return wait_disabled_done_;
  if (!queue_enabled_[queue]) return false;
  if (!options_.keep_waiting.empty() && options_.keep_waiting[queue] > 0 &&
      waiting_[queue] >= options_.keep_waiting[queue]) {
    return false;
  }
  if (options_.bucket_refills > 0 && is_latency(queue)) return refill_release_;
  return true;
}

// -----------------------------------------------------------------------------
// Per-cycle step
// -----------------------------------------------------------------------------
void Bench::wait_step() {
  if (!wait_scenario() || in_reset_ || !configured_) return;

  // disabled queue
  const int disabled = options_.wait_disabled;
  if (disabled >= 0 && !wait_disable_sent_) {
    wait_disable_sent_ = true;
    BackgroundAccess access;
    access.write = true;
    access.addr  = REG_QUEUE_CFG + 4 * static_cast<uint32_t>(disabled);
    access.data  = (is_latency(disabled) ? 2u : 0u) |
                  (static_cast<uint32_t>(options_.weights[disabled]) << 8);
    access.done  = [this, disabled](const ApbResult& result) {
      if (result.error) fail(nullptr, "QUEUE_CFG write that disables a queue got PSLVERR");
      queue_enabled_[disabled] = false;
      enabled_at_[disabled]    = UINT64_MAX;
      wait_disabled_done_      = true;
    };
    background_.push_back(std::move(access));
  }

  wait_abort_step();
  refill_step();
  if (latency_holds_context()) latency_held_at_ = cycle_;
  if (options_.wait_bound) wait_heads();
  if (options_.wait_bound) wait_withdraw();
}

// Once every held queue has finished and its abort has been checked, the
// descriptors not yet sent are withdrawn, so the run ends with the jobs in
// flight
void Bench::wait_withdraw() {
  if (wait_withdrawn_ || stopped()) return;
  if (options_.wait_abort >= 0 && !wait_status_read_) return;
  bool held = false;
  for (int q = 0; q < options_.queues; ++q) {
    if (options_.hold[q] == 0) continue;
    held = true;
    if (!pending_[q].empty() || outstanding_[q] > 0) return;
    if (desc_job_ >= 0 && jobs_[desc_job_].queue == q) return;
  }
  if (!held) return;
  wait_withdrawn_ = true;
  for (int q = 0; q < options_.queues; ++q) {
    while (!pending_[q].empty() && pending_[q].back() != desc_job_) {
      pending_[q].pop_back();
      ++withdrawn_;
      ++completed_;
    }
  }
  std::printf("qld_sim: cycle %llu: held queues finished, %d descriptors not yet sent are "
              "withdrawn\n",
              static_cast<unsigned long long>(cycle_), withdrawn_);
}

// -----------------------------------------------------------------------------
// Queue abort
// -----------------------------------------------------------------------------
// Once every job of the queue has been accepted, its enable is cleared where
// asked, and ABORT is written five cycles after that write completes. The
// ABORT write goes to the front of the background accesses so that nothing
// delays it further.
void Bench::wait_abort_step() {
  const int q = options_.wait_abort;
  if (q < 0) return;
  if (wait_abort_at_ != 0) poll_abort_status();

  switch (wait_abort_state_) {
    case AbortState::WAIT_ACCEPT: {
      if (!pending_[q].empty() || accepted_[q].empty()) return;
      if (desc_job_ >= 0 && jobs_[desc_job_].queue == q) return;
      desc_blocked_[q]  = true;
      wait_abort_state_ = AbortState::DISABLING;
      if (!options_.wait_disable) {
        wait_abort_due_   = cycle_ + ABORT_AFTER_DISABLE;
        wait_abort_state_ = AbortState::DUE;
        return;
      }
      BackgroundAccess access;
      access.write = true;
      access.addr  = REG_QUEUE_CFG + 4 * static_cast<uint32_t>(q);
      access.data  = (is_latency(q) ? 2u : 0u) | (static_cast<uint32_t>(options_.weights[q]) << 8);
      access.done  = [this, q](const ApbResult& result) {
        if (result.error) fail(nullptr, "QUEUE_CFG write that disables a queue got PSLVERR");
        queue_enabled_[q] = false;
        enabled_at_[q]    = UINT64_MAX;
        wait_disabled_at_ = result.cycle;
        wait_abort_due_   = result.cycle + ABORT_AFTER_DISABLE;
        wait_abort_state_ = AbortState::DUE;
      };
      background_.push_back(std::move(access));
      return;
    }

    case AbortState::DUE: {
      if (cycle_ < wait_abort_due_ || background_busy_) return;
      wait_abort_state_ = AbortState::WRITTEN;
      BackgroundAccess access;
      access.write = true;
      access.addr  = REG_ABORT;
      access.data  = static_cast<uint32_t>(q);
      access.done  = [this, q](const ApbResult& result) {
        if (result.error) fail(nullptr, "ABORT write got PSLVERR");
        mark_abort(q, result.cycle);
        wait_abort_at_ = result.cycle;
        int marked     = 0;
        for (int index : accepted_[q]) marked += jobs_[index].abort_cycle == result.cycle;
        std::printf("qld_sim: cycle %llu: queue %d aborted with %d jobs accepted before%s\n",
                    static_cast<unsigned long long>(result.cycle), q, marked,
                    wait_disabled_at_ != 0 ? ", enable cleared before" : "");
      };
      background_.push_front(std::move(access));
      return;
    }

    case AbortState::WRITTEN: {
      if (wait_abort_at_ == 0) return;
      for (int index : accepted_[q]) {
        if (!jobs_[index].done) return;
      }
      wait_abort_state_ = AbortState::CHECKED;
      BackgroundAccess read;
      read.addr = REG_ABORT_STATUS;
      read.done = [this, q](const ApbResult& result) {
        wait_status_read_ = true;
        if (result.error || ((result.rdata >> q) & 1) != 0) {
          char text[120];
          std::snprintf(text, sizeof text,
                        "ABORT_STATUS reads 0x%04x after every record of aborted queue %d left",
                        result.rdata, q);
          fail(nullptr, text);
        }
      };
      background_.push_back(std::move(read));
      return;
    }

    default:
      return;
  }
}

// -----------------------------------------------------------------------------
// Wait bound
// -----------------------------------------------------------------------------
// Admissions are seen at the ports: a sense request for one that loads, the
// ABORTED record of a head popped without a load for one that only records.
// Each is counted against the waiting head of every other queue. By the
// interface specification (section 8.1) a bulk head is admitted before 64 +
// NUM_QUEUES - 1 bulk admissions of other queues, a latency head after at
// most NUM_QUEUES - 1 latency admissions of other queues, and with the reserve
// clear a latency head goes at the first free context once no context holds a
// latency job, so no bulk admission may pass it then.
void Bench::wait_heads() {
  const int bulk_limit    = BULK_PASS_EXTRA + build_.num_queues - 1;
  const int latency_limit = build_.num_queues;

  auto over = [this](int queue, const char* kind, int count, int limit, int by) {
    HeadWait& head = head_wait_[queue];
    if (count < limit || head.failed) return;
    head.failed = true;
    char text[240];
    std::snprintf(text, sizeof text,
                  "head job %d of queue %d (%s) passed over by %d %s since cycle %llu, at most "
                  "%d allowed, last by queue %d",
                  head.job, queue, head.record_only ? "record only" : "loads", count, kind,
                  static_cast<unsigned long long>(head.since), limit - 1, by);
    fail(&jobs_[head.job], text);
    dump_outstanding();
    fatal_ = true;
  };
  const char* open_kind = "bulk admissions while no context held a latency job";

  struct Admission {
    int queue      = 0;
    bool latency   = false;
    uint64_t cycle = 0;
  };
  std::vector<Admission> seen;
  for (int q = 0; q < options_.queues; ++q) {
    while (admit_scan_[q] < request_ptr_[q]) {
      const Job& job = jobs_[accepted_[q][admit_scan_[q]++]];
      if (job.requested) seen.push_back({q, job.latency, job.request_cycle});
    }
    while (record_scan_[q] < output_ptr_[q]) {
      const Job& job = jobs_[accepted_[q][record_scan_[q]++]];
      if (!job.requested) seen.push_back({q, is_latency(q), job.done_cycle});
    }
  }

  // pass-overs
  for (const Admission& admission : seen) {
    for (int q = 0; q < options_.queues; ++q) {
      HeadWait& head = head_wait_[q];
      if (q == admission.queue || !head.active || admission.cycle <= head.since + PASS_SLACK) {
        continue;
      }
      if (!is_latency(q) && !admission.latency) {
        over(q, "bulk admissions", ++head.bulk_passes, bulk_limit, admission.queue);
      } else if (is_latency(q) && admission.latency) {
        over(q, "latency admissions", ++head.latency_passes, latency_limit, admission.queue);
      } else if (is_latency(q) && !reserve_bit_ &&
                 admission.cycle > latency_held_at_ + PASS_SLACK) {
        // A record-only latency admission holds its context until its record
        // has gone, which the ports show only then, so the pass is counted
        // once the head is still waiting RECORD_LAG cycles later
        if (!head.record_only) {
          over(q, open_kind, ++head.open_passes, 1, admission.queue);
        } else if (head.open_pending == 0) {
          head.open_pending = admission.cycle;
          head.open_by      = admission.queue;
        }
      }
    }
  }
  for (int q = 0; q < options_.queues; ++q) {
    HeadWait& head = head_wait_[q];
    if (head.open_pending != 0 && cycle_ > head.open_pending + RECORD_LAG) {
      head.open_pending = 0;
      over(q, open_kind, ++head.open_passes, 1, head.open_by);
    }
  }

  // heads now
  for (int q = 0; q < options_.queues; ++q) {
    size_t pos = std::max(head_pos_[q], request_ptr_[q]);
    while (pos < accepted_[q].size() && jobs_[accepted_[q][pos]].done) ++pos;
    head_pos_[q]   = pos;
    HeadWait& head = head_wait_[q];
    const int now  = pos < accepted_[q].size() ? accepted_[q][pos] : -1;
    if (head.job >= 0 && head.job != now) {
      const Job& left    = jobs_[head.job];
      WaitWorst& worst   = wait_worst_[q];
      const int passes   = std::max({head.bulk_passes, head.latency_passes, head.open_passes});
      const uint64_t end = left.requested ? left.request_cycle : left.done_cycle;
      ++worst.heads;
      worst.passes = std::max(worst.passes, passes);

      // a held job must have met heads of other queues waiting
      if (options_.hold[q] > 0 && head.active) {
        int others = 0;
        for (int other = 0; other < options_.queues; ++other) {
          others += other != q && head_wait_[other].active;
        }
        if (others == 0) {
          fail(&jobs_[head.job], "held job admitted with no head of another queue waiting");
        }
        std::printf("qld_sim: cycle %llu: held job %d of queue %d %s after %llu cycles at the "
                    "head, passed over %d times, %d other heads waiting\n",
                    static_cast<unsigned long long>(end), head.job, q,
                    left.requested ? "admitted" : "recorded",
                    static_cast<unsigned long long>(end - std::min(end, head.since)), passes,
                    others);
      }
      head = HeadWait{};
    }
    if (now < 0) continue;

    // A head that turns record-only starts a new wait, and a loading head of a
    // disabled queue cannot be admitted
    const Job& job      = jobs_[now];
    const bool record   = job.bad;
    const bool can_move = record || queue_enabled_[q];
    if (head.job != now || head.record_only != record || head.active != can_move) {
      head             = HeadWait{};
      head.job         = now;
      head.record_only = record;
      head.active      = can_move;
      head.since       = std::max(cycle_, job.accept_cycle);
    }
  }
}

// -----------------------------------------------------------------------------
// Bucket refills
// -----------------------------------------------------------------------------
// Each round runs one latency job with BUCKET_RATE 0, so the bucket only
// loses slots. After its record the level must be the depth less the slots
// charged to the latency queue since the last fill. BUCKET_DEPTH is then
// written with the depth it already holds, and the next read must find the
// bucket full, which no refill at rate 0 can explain.
void Bench::refill_step() {
  if (options_.bucket_refills == 0 || refill_busy_) return;
  const int q         = options_.latency_queues[0];
  const int32_t depth = options_.bucket_depth;
  const int pass      = *std::max_element(code_slots_.begin(), code_slots_.end());

  auto read_level = [this, depth](const char* when, std::function<int32_t()> want,
                                  bool last) {
    BackgroundAccess read;
    read.addr = REG_BUCKET_LEVEL;
    read.done = [this, depth, when, want, last](const ApbResult& result) {
      const int32_t level = static_cast<int32_t>(result.rdata);
      const int32_t value = want();
      refill_levels_.push_back(level);
      if (result.error || level != value) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "BUCKET_LEVEL reads %d %s, expected %d (BUCKET_DEPTH %d, BUCKET_RATE 0)",
                      level, when, value, depth);
        fail(nullptr, text);
      }
      if (last) refill_busy_ = false;
    };
    background_.push_back(std::move(read));
  };

  switch (refill_state_) {
    case RefillState::START:
      refill_busy_  = true;
      refill_state_ = RefillState::RELEASE;
      read_level("before the first latency job", [depth] { return depth; }, true);
      return;

    case RefillState::RELEASE:
      refill_release_ = true;
      if (outstanding_[q] == 0) return;
      refill_release_ = false;
      refill_state_   = RefillState::RUN;
      return;

    case RefillState::RUN: {
      if (outstanding_[q] > 0) return;
      refill_busy_ = true;
      BackgroundAccess snap;
      snap.write = true;
      snap.addr  = REG_PERF_CTRL;
      snap.data  = PERF_SNAPSHOT;
      background_.push_back(std::move(snap));
      BackgroundAccess charged;
      charged.addr = REG_PERF_CHARGED + 4 * static_cast<uint32_t>(q);
      charged.done = [this, pass](const ApbResult& result) {
        const uint32_t spent = result.rdata - refill_charged_;
        refill_spent_        = static_cast<int32_t>(spent);
        refill_charged_      = result.rdata;
        if (result.error || spent < static_cast<uint32_t>(pass)) {
          fail(nullptr, "latency job of a refill round was charged less than one pass");
        }
      };
      background_.push_back(std::move(charged));
      read_level("after a latency job", [this, depth] { return depth - refill_spent_; }, false);

      // same depth again, read back at once
      BackgroundAccess write;
      write.write = true;
      write.addr  = REG_BUCKET_DEPTH;
      write.data  = static_cast<uint32_t>(depth);
      write.done  = [this](const ApbResult& result) {
        if (result.error) fail(nullptr, "BUCKET_DEPTH write got PSLVERR");
      };
      background_.push_back(std::move(write));
      read_level("in the first read after BUCKET_DEPTH was written with the same depth",
                 [depth] { return depth; }, true);
      ++refill_rounds_;
      refill_state_ = refill_rounds_ < options_.bucket_refills ? RefillState::RELEASE
                                                               : RefillState::DONE;
      return;
    }

    default:
      return;
  }
}

// -----------------------------------------------------------------------------
// Report
// -----------------------------------------------------------------------------
void Bench::report_admit_wait() {
  if (options_.wait_bound) {
    std::string line = "qld_sim: most pass-overs of a head per queue";
    for (int q = 0; q < options_.queues; ++q) {
      char cell[48];
      std::snprintf(cell, sizeof cell, " q%d:%d/%d", q, wait_worst_[q].passes,
                    wait_worst_[q].heads);
      line += cell;
    }
    std::printf("%s (passes/heads), at most %d bulk or %d latency allowed, %d descriptors "
                "withdrawn\n",
                line.c_str(), BULK_PASS_EXTRA + build_.num_queues - 2, build_.num_queues - 1,
                withdrawn_);
    for (int q = 0; q < options_.queues; ++q) {
      if (options_.hold[q] == 0) continue;
      int done = 0;
      int jobs = 0;
      for (const Job& job : jobs_) {
        if (job.queue != q) continue;
        ++jobs;
        done += job.done;
      }
      if (!stopped() && (done < jobs || wait_worst_[q].heads == 0)) {
        fail(nullptr, "held queue " + std::to_string(q) + " did not finish its jobs");
      }
    }
  }
  const int q = options_.wait_abort;
  if (q >= 0) {
    int aborted = 0;
    int records = 0;
    for (int index : accepted_[q]) {
      const Job& job = jobs_[index];
      if (job.abort_cycle == 0) continue;
      ++records;
      aborted += job.done && job.result == qld::RES_ABORTED;
    }
    std::printf("qld_sim: queue %d abort: %d jobs marked, %d ended ABORTED, ABORT_STATUS read "
                "after the last record %s\n",
                q, records, aborted, wait_status_read_ ? "yes" : "no");
    if (!stopped() && (records == 0 || aborted != records || !wait_status_read_)) {
      fail(nullptr, "queue abort of the wait case did not end every marked job ABORTED");
    }
  }
  if (options_.bucket_refills > 0) {
    std::string line = "qld_sim: bucket levels read";
    for (int32_t level : refill_levels_) line += " " + std::to_string(level);
    std::printf("%s, %d rounds of %d\n", line.c_str(), refill_rounds_, options_.bucket_refills);
    if (!stopped() && refill_rounds_ < options_.bucket_refills) {
      fail(nullptr, "bucket refill rounds not all run");
    }
  }
}

}  // namespace tb
