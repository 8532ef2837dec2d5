// =============================================================================
// tb_perf.cpp : performance counters, fair share and admission checks
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>

#include "tb_bench.h"

#include "Vqld_top___024root.h"

namespace tb {

namespace {

const char* verdict(bool met) { return met ? "met" : "missed"; }

double ratio(uint32_t part, uint32_t whole) {
  return whole == 0 ? 0.0 : static_cast<double>(part) / static_cast<double>(whole);
}

}  // namespace

// -----------------------------------------------------------------------------
// Snapshots
// -----------------------------------------------------------------------------
// One write captures every counter. The reads that follow return the captured
// values, so they may spread over many cycles of traffic.
void Bench::request_snapshot() {
  if (snapshot_busy_) {
    fail(nullptr, "counter snapshot requested while the previous one is still being read");
    return;
  }
  snapshot_busy_    = true;
  snapshot_error_   = false;
  pending_snapshot_ = Snapshot{};

  BackgroundAccess capture;
  capture.write = true;
  capture.addr  = REG_PERF_CTRL;
  capture.data  = PERF_SNAPSHOT;
  capture.done  = [this](const ApbResult& result) {
    snapshot_error_               = snapshot_error_ || result.error || result.waits != 0;
    pending_snapshot_.cycle        = result.cycle;
    pending_snapshot_.sure_all       = sure_all_;
    pending_snapshot_.possible_any   = possible_any_;
    pending_snapshot_.config_changed = config_changed_;
    sure_all_.fill(true);
    possible_any_.fill(false);
    config_changed_ = change_busy_;
    if (snapshots_ > 0) trace_window(watch_window_, result.cycle);
    trace_queue_.fill(QueueTrace{});
    watch_rounds_ = 0;
    watch_window_ = result.cycle;
  };
  background_.push_back(std::move(capture));

  for (int i = 0; i < PERF_WORDS; ++i) {
    BackgroundAccess read;
    read.addr = REG_PERF_CYCLES + 4 * static_cast<uint32_t>(i);
    read.done = [this, i](const ApbResult& result) {
      snapshot_error_          = snapshot_error_ || result.error || result.waits != 0;
      pending_snapshot_.perf[i] = result.rdata;
    };
    background_.push_back(std::move(read));
  }
  {
    BackgroundAccess held;
    held.addr = REG_PERF_HELD;
    // A design without PERF_HELD answers PSLVERR. The other counters are still
    // measured, and the run fails at its end only if it programs the reserve,
    // which comes with the counter.
    held.done = [this](const ApbResult& result) {
      snapshot_error_        = snapshot_error_ || result.waits != 0;
      pending_snapshot_.held = result.error ? 0 : result.rdata;
      if (result.error && !held_missing_) {
        std::printf("qld_sim: PERF_HELD answers PSLVERR, held passes read as 0\n");
      }
      held_missing_ = held_missing_ || result.error;
    };
    background_.push_back(std::move(held));
  }
  {
    // The credit identity needs PERF_FORGIVEN. Without it the identity check
    // fails, and the other counters are still measured with 0 forgiven.
    BackgroundAccess forgiven;
    forgiven.addr = REG_PERF_FORGIVEN;
    forgiven.done = [this](const ApbResult& result) {
      snapshot_error_            = snapshot_error_ || result.waits != 0;
      pending_snapshot_.forgiven = result.error ? 0 : result.rdata;
      if (result.error && !forgiven_missing_) {
        fail(nullptr, "PERF_FORGIVEN (0x0828) answers PSLVERR, credit identity checked with 0");
      }
      forgiven_missing_ = forgiven_missing_ || result.error;
    };
    background_.push_back(std::move(forgiven));
  }
  for (int q = 0; q < build_.num_queues; ++q) {
    BackgroundAccess charged;
    charged.addr = REG_PERF_CHARGED + 4 * static_cast<uint32_t>(q);
    charged.done = [this, q](const ApbResult& result) {
      snapshot_error_             = snapshot_error_ || result.error || result.waits != 0;
      pending_snapshot_.charged[q] = result.rdata;
    };
    background_.push_back(std::move(charged));

    BackgroundAccess deficit;
    deficit.addr = REG_QUEUE_DEFICIT + 4 * static_cast<uint32_t>(q);
    deficit.done = [this, q](const ApbResult& result) {
      snapshot_error_             = snapshot_error_ || result.error || result.waits != 0;
      pending_snapshot_.deficit[q] = static_cast<int32_t>(result.rdata);
    };
    background_.push_back(std::move(deficit));
  }
  // The live bucket level never passes the depth in force. It may be in debt
  // by at most the capped passes of one latency job.
  if (options_.bucket_depth >= 0) {
    BackgroundAccess level;
    level.addr = REG_BUCKET_LEVEL;
    level.done = [this](const ApbResult& result) {
      snapshot_error_ = snapshot_error_ || result.error || result.waits != 0;
      if (!result.error) check_bucket_level(result);
    };
    background_.push_back(std::move(level));
  }
  background_.back().done = [this, last = background_.back().done](const ApbResult& result) {
    last(result);
    snapshot_done(pending_snapshot_);
  };
}

void Bench::snapshot_done(const Snapshot& taken) {
  snapshot_busy_ = false;
  Snapshot snapshot = taken;
  snapshot.valid    = !snapshot_error_;
  if (!options_.bucket_changes.empty()) {
    BucketSnapshot entry;
    entry.cycle = snapshot.cycle;
    entry.valid = snapshot.valid;
    for (int q = 0; q < options_.queues; ++q) {
      if (is_latency(q)) entry.charged += snapshot.charged[q];
    }
    bucket_snapshots_.push_back(entry);
  }

  if (!snapshot.valid) {
    if (snapshots_ == 0 || last_snapshot_.valid) {
      fail(nullptr,
           "counter, deficit or bucket registers answer with PSLVERR or wait states, so the "
           "counter checks cannot run");
    }
    last_snapshot_ = snapshot;
    ++snapshots_;
    return;
  }

  // Credit conservation holds within one snapshot: granted equals charged plus
  // forfeited less forgiven plus the deficits. Sums wrap like the registers.
  uint32_t charged_sum = 0;
  uint32_t deficit_sum = 0;
  for (int q = 0; q < build_.num_queues; ++q) {
    charged_sum += snapshot.charged[q];
    deficit_sum += static_cast<uint32_t>(snapshot.deficit[q]);
  }
  const uint32_t granted  = snapshot.perf[GRANTED];
  const uint32_t forfeit  = snapshot.perf[FORFEIT];
  const uint32_t forgiven = snapshot.forgiven;
  const uint32_t balance  = charged_sum + forfeit - forgiven + deficit_sum;
  if (granted != balance) {
    char text[240];
    std::snprintf(text, sizeof text,
                  "credit not conserved: granted %u, charged %u + forfeited %u - forgiven %u + "
                  "deficits %d = %u",
                  granted, charged_sum, forfeit, forgiven, static_cast<int32_t>(deficit_sum),
                  balance);
    fail(nullptr, text);
  }
  if (snapshots_ > 0 && last_snapshot_.valid && forgiven < last_snapshot_.forgiven) {
    fail(nullptr, "PERF_FORGIVEN fell between snapshots");
  }

  // Counters against each other and against the cycles seen here
  if (snapshots_ > 0 && last_snapshot_.valid) {
    const Snapshot& from = last_snapshot_;
    std::array<uint32_t, PERF_WORDS> delta{};
    for (int i = 0; i < PERF_WORDS; ++i) delta[i] = snapshot.perf[i] - from.perf[i];
    uint32_t charged_delta = 0;
    for (int q = 0; q < build_.num_queues; ++q) charged_delta += snapshot.charged[q] - from.charged[q];
    const uint64_t cycles = snapshot.cycle - from.cycle;
    char text[240];
    if (delta[CYCLES] != cycles) {
      std::snprintf(text, sizeof text, "PERF_CYCLES advanced %u between snapshots %llu cycles apart",
                    delta[CYCLES], static_cast<unsigned long long>(cycles));
      fail(nullptr, text);
    }
    if (delta[ISSUE] != delta[OCC1_ISS] + delta[OCC2_ISS] || delta[OCC1_ISS] > delta[OCC1] ||
        delta[OCC2_ISS] > delta[OCC2] || delta[OCC1] + delta[OCC2] > delta[CYCLES]) {
      std::snprintf(text, sizeof text,
                    "issue counters disagree: cycles %u issue %u occ1 %u occ1_iss %u occ2 %u "
                    "occ2_iss %u",
                    delta[CYCLES], delta[ISSUE], delta[OCC1], delta[OCC1_ISS], delta[OCC2],
                    delta[OCC2_ISS]);
      fail(nullptr, text);
    }
    if (charged_delta != delta[ISSUE]) {
      std::snprintf(text, sizeof text, "%u slots charged to queues, %u cycles issued a slot",
                    charged_delta, delta[ISSUE]);
      fail(nullptr, text);
    }
    if (options_.share_window > 0) close_window(from, snapshot);
  } else if (snapshots_ == 0) {
    first_snapshot_ = snapshot;
  }
  last_snapshot_ = snapshot;
  ++snapshots_;
}

// -----------------------------------------------------------------------------
// Fair share
// -----------------------------------------------------------------------------
// A queue is surely backlogged while it has a descriptor waiting, and surely
// not while it has no job outstanding. A window is measured only when every
// queue is one or the other throughout. In a closed loop a queue empties at
// every job end, so there it counts as backlogged while it has a job
// outstanding or one still to submit.
void Bench::track_backlog() {
  const bool closed = options_.closed_loop >= 0;
  for (int q = 0; q < MAX_QUEUES; ++q) {
    const bool used   = q < options_.queues;
    const bool demand = waiting_[q] > 0 || (closed && (outstanding_[q] > 0 || !pending_[q].empty()));
    sure_all_[q]     = sure_all_[q] && used && demand;
    possible_any_[q] = possible_any_[q] || (used && outstanding_[q] > 0);
  }
}

void Bench::close_window(const Snapshot& from, const Snapshot& to) {
  ShareWindow window;
  window.start    = from.cycle;
  window.cycles   = to.cycle - from.cycle;
  window.occ2     = to.perf[OCC2] - from.perf[OCC2];
  window.occ2_iss = to.perf[OCC2_ISS] - from.perf[OCC2_ISS];
  window.held     = to.held - from.held;
  window.changed  = to.config_changed;
  double weight_sum = 0.0;
  for (int q = 0; q < build_.num_queues; ++q) {
    const uint32_t charged = to.charged[q] - from.charged[q];
    if (!to.possible_any[q] && charged != 0) {
      char text[120];
      std::snprintf(text, sizeof text, "%u slots charged to queue %d, which had no job in the window",
                    charged, q);
      fail(nullptr, text);
    }
    if (q < options_.queues && is_latency(q)) window.latency_slots += charged;
    window.cells[q].charged = charged;

    // with the share taken among bulk queues, latency queues stay out of it
    if (options_.share_bulk_only && q < options_.queues && is_latency(q)) continue;
    if (to.possible_any[q] && !to.sure_all[q]) window.mixed = true;
    window.backlogged[q] = to.sure_all[q];
    if (window.backlogged[q]) {
      window.slots += charged;
      weight_sum += weight_now_[q];
    }
  }
  for (int q = 0; q < build_.num_queues; ++q) {
    if (!window.backlogged[q] || window.slots == 0) continue;
    window.cells[q].share = static_cast<double>(window.cells[q].charged) / window.slots;
    window.cells[q].owed  = weight_now_[q] / weight_sum;
  }
  windows_.push_back(window);
}

void Bench::report_share() {
  if (held_missing_ && options_.reserve >= 0) {
    fail(nullptr, "PERF_HELD answers PSLVERR although SCHED_CTRL is mapped");
  }
  if (options_.share_window == 0) return;
  std::printf("qld_sim: fair share per %llu-cycle window, each backlogged queue's share of the\n"
              "qld_sim: charged slots against its weight share, as the error in percent, with\n"
              "qld_sim: the issue rate while two or more contexts are occupied and the held passes\n",
              static_cast<unsigned long long>(options_.share_window));
  if (options_.share_bulk_only) {
    std::printf("qld_sim: shares are taken among the bulk queues only, latency queues are left "
                "out of the backlog and the weight sum\n");
  }
  if (options_.closed_loop >= 0) {
    std::printf("qld_sim: closed loop, a queue counts as backlogged while it has a job "
                "outstanding or one still to submit\n");
  }
  std::string line = "qld_sim: window      start  cycles   slots   iss2  held";
  for (int q = 0; q < options_.queues; ++q) {
    char cell[16];
    std::snprintf(cell, sizeof cell, "  q%-4d", q);
    line += cell;
  }
  std::printf("%s\n", line.c_str());
  line = "qld_sim:                                          weight";
  for (int q = 0; q < options_.queues; ++q) {
    char cell[16];
    std::snprintf(cell, sizeof cell, " %6d", options_.weights[q]);
    line += cell;
  }
  std::printf("%s\n", line.c_str());

  int measured       = 0;
  int rated          = 0;
  double worst       = -1.0;
  int worst_q        = -1;
  int worst_w        = -1;
  double worst_rate  = 2.0;
  int worst_rate_w   = -1;
  double light_worst = -1.0;
  int light_q        = -1;
  std::array<double, MAX_QUEUES> queue_worst;
  queue_worst.fill(-1.0);
  for (size_t w = 0; w < windows_.size(); ++w) {
    const ShareWindow& window = windows_[w];
    int backlogged            = 0;
    for (int q = 0; q < options_.queues; ++q) backlogged += window.backlogged[q];
    const bool short_window = window.cycles + SNAPSHOT_SLACK < options_.share_window;
    char head[120];
    std::snprintf(head, sizeof head, "qld_sim: %6zu %10llu %7llu %7u", w,
                  static_cast<unsigned long long>(window.start),
                  static_cast<unsigned long long>(window.cycles), window.slots);
    line = head;
    if (window.occ2 > 0) {
      const double rate = ratio(window.occ2_iss, window.occ2);
      std::snprintf(head, sizeof head, " %5.1f%% %5u", 100.0 * rate, window.held);
      if (!short_window) {
        ++rated;
        if (rate < worst_rate) {
          worst_rate   = rate;
          worst_rate_w = static_cast<int>(w);
        }
      }
    } else {
      std::snprintf(head, sizeof head, "      - %5u", window.held);
    }
    line += head;
    if (short_window || window.changed || window.mixed || backlogged < 2 || window.slots == 0) {
      line += short_window     ? "  short, not measured"
              : window.changed ? "  queue class or weight changed, not measured"
              : window.mixed   ? "  backlog changed, not measured"
                               : "  under two queues backlogged";
      std::printf("%s\n", line.c_str());
      continue;
    }
    ++measured;
    for (int q = 0; q < options_.queues; ++q) {
      char cell[16];
      if (!window.backlogged[q]) {
        std::snprintf(cell, sizeof cell, "      -");
      } else {
        const double error = 100.0 * (window.cells[q].share / window.cells[q].owed - 1.0);
        std::snprintf(cell, sizeof cell, " %+6.1f", error);
        queue_worst[q] = std::max(queue_worst[q], std::fabs(error));
        if (options_.weights[q] < options_.share_min_weight) {
          if (std::fabs(error) > light_worst) {
            light_worst = std::fabs(error);
            light_q     = q;
          }
        } else if (std::fabs(error) > worst) {
          worst   = std::fabs(error);
          worst_q = q;
          worst_w = static_cast<int>(w);
        }
      }
      line += cell;
    }
    std::printf("%s\n", line.c_str());
  }

  // issue rate with two or more contexts occupied, in every full window
  char text[240];
  if (rated > 0) {
    const bool met = worst_rate >= TARGET_ISSUE_TWO;
    std::snprintf(text, sizeof text,
                  "target issue-two-window(%s): measured worst %.1f%% (window %d, %d windows), "
                  "target %.1f%%, %s",
                  options_.name.c_str(), 100.0 * worst_rate, worst_rate_w, rated,
                  100.0 * TARGET_ISSUE_TWO, verdict(met));
    target_line(text, met);
  }

  if (measured == 0 || worst_q < 0) {
    fail(nullptr, "fair share: no window had a steady backlog of two or more queues");
    std::snprintf(text, sizeof text, "target share(%s): not measured, target %.0f%%, missed",
                  options_.name.c_str(), 100.0 * TARGET_SHARE);
    target_line(text, false);
    return;
  }
  line = "qld_sim: worst error per queue                  ";
  for (int q = 0; q < options_.queues; ++q) {
    char cell[16];
    if (queue_worst[q] < 0.0) {
      std::snprintf(cell, sizeof cell, "      -");
    } else {
      std::snprintf(cell, sizeof cell, " %6.1f", queue_worst[q]);
    }
    line += cell;
  }
  std::printf("%s\n", line.c_str());
  if (light_q >= 0) {
    std::printf("qld_sim: queues of weight below %d reported, not asserted: worst %.1f%% (queue "
                "%d, weight %d)\n",
                options_.share_min_weight, light_worst, light_q, options_.weights[light_q]);
  }
  const bool met = worst <= 100.0 * TARGET_SHARE;
  std::snprintf(text, sizeof text,
                "target share(%s): measured worst %.1f%% (queue %d, weight %d, window %d, %d "
                "windows%s%s), target %.0f%%, %s",
                options_.name.c_str(), worst, worst_q, options_.weights[worst_q], worst_w, measured,
                options_.share_min_weight > 1 ? ", heavier queues" : "",
                options_.share_bulk_only ? ", bulk queues" : "", 100.0 * TARGET_SHARE,
                options_.share_report ? (met ? "met, reported only" : "outside, reported only")
                                      : verdict(met));
  if (options_.share_report) {
    std::printf("%s\n", text);
  } else {
    target_line(text, met);
  }
}

// Latency-class slots of each full window against what the bucket allows:
// its refill over the window, its depth, and the debt of one latency job of
// capped passes
void Bench::report_latency_slots() {
  if (options_.share_window == 0 || options_.latency_queues.empty()) return;
  const double rate  = std::max(options_.bucket_rate, 0) / 256.0;
  const double depth = std::max(options_.bucket_depth, 0);
  // every queue that is latency class at some time of the run
  std::array<bool, MAX_QUEUES> latency{};
  for (int q : options_.latency_queues) latency[q] = true;
  for (const Options::ClassChange& change : options_.class_changes) {
    latency[change.queue] = latency[change.queue] || change.latency;
  }
  int job_slots = 0;
  for (int q = 0; q < options_.queues; ++q) {
    if (!latency[q]) continue;
    for (int slots : code_slots_) job_slots = std::max(job_slots, (queue_cap(q) + 1) * slots);
  }
  int rated       = 0;
  int worst_w     = -1;
  double worst    = -1.0;
  double worst_at = 0.0;
  uint32_t worst_slots = 0;
  std::string line = "qld_sim: latency-class slots per window against the bucket allowance:";
  for (size_t w = 0; w < windows_.size(); ++w) {
    const ShareWindow& window = windows_[w];
    if (window.cycles + SNAPSHOT_SLACK < options_.share_window || window.changed) continue;
    const double allowance = rate * static_cast<double>(window.cycles) + depth + job_slots;
    const double used      = window.latency_slots / allowance;
    char cell[48];
    std::snprintf(cell, sizeof cell, " w%zu %u/%.0f", w, window.latency_slots, allowance);
    line += cell;
    ++rated;
    if (used > worst) {
      worst       = used;
      worst_w     = static_cast<int>(w);
      worst_at    = allowance;
      worst_slots = window.latency_slots;
    }
  }
  if (rated == 0) return;
  uint32_t total = 0;
  uint64_t span  = 0;
  for (const ShareWindow& window : windows_) {
    total += window.latency_slots;
    span += window.cycles;
  }
  if (total == 0) return;
  std::printf("%s\n", line.c_str());

  // The same over the whole run, reported only: the bucket's rate limits
  // latency work over time only if this holds as well
  std::printf("qld_sim: latency-class slots over the run %u against an allowance of %.0f (%llu "
              "cycles), reported only\n",
              total, rate * static_cast<double>(span) + depth + job_slots,
              static_cast<unsigned long long>(span));
  char text[240];
  const bool met = worst <= 1.0;
  std::snprintf(text, sizeof text,
                "target latency-slots(%s): measured worst %u slots against an allowance of %.0f "
                "(window %d, %d windows, rate %d/256, depth %.0f, one job %d), target at most the "
                "allowance, %s",
                options_.name.c_str(), worst_slots, worst_at, worst_w, rated,
                std::max(options_.bucket_rate, 0), depth, job_slots, verdict(met));
  target_line(text, met);
}

// Wait of a queue's head for a context: from the later of the descriptor's
// acceptance, its queue's enable and the previous sense request of its queue,
// to its own sense request
void Bench::report_waits() {
  if (!options_.perf) return;
  std::string line = "qld_sim: longest wait for a context per queue, cycles";
  for (int q = 0; q < options_.queues; ++q) {
    char cell[24];
    std::snprintf(cell, sizeof cell, " q%d:%llu", q,
                  static_cast<unsigned long long>(longest_wait_[q]));
    line += cell;
  }
  std::printf("%s\n", line.c_str());
  line = "qld_sim: longest absence from a context per queue, cycles";
  for (int q = 0; q < options_.queues; ++q) {
    char cell[32];
    std::snprintf(cell, sizeof cell, " q%d:%llu", q,
                  static_cast<unsigned long long>(longest_absence_[q]));
    line += cell;
  }
  std::printf("%s\n", line.c_str());
  line = "qld_sim: mean wait for a context per queue, cycles   ";
  for (int q = 0; q < options_.queues; ++q) {
    char cell[24];
    const double mean = wait_count_[q] > 0 ? static_cast<double>(wait_sum_[q]) / wait_count_[q]
                                           : 0.0;
    std::snprintf(cell, sizeof cell, " q%d:%.0f", q, mean);
    line += cell;
  }
  std::printf("%s\n", line.c_str());
}

// -----------------------------------------------------------------------------
// Targets
// -----------------------------------------------------------------------------
// Every target line goes through here, so --assert-targets can fail the run
void Bench::target_line(const char* text, bool met) {
  std::printf("%s\n", text);
  if (!met) ++targets_missed_;
}

// -----------------------------------------------------------------------------
// Whole-run counters
// -----------------------------------------------------------------------------
void Bench::report_perf() {
  if (!options_.perf) return;
  if (snapshots_ < 2 || !first_snapshot_.valid || !last_snapshot_.valid) {
    if (snapshots_ < 2) fail(nullptr, "counters were not read at the start and the end of the run");
    return;
  }
  const Snapshot& from = first_snapshot_;
  const Snapshot& to   = last_snapshot_;
  std::array<uint32_t, PERF_WORDS> delta{};
  for (int i = 0; i < PERF_WORDS; ++i) delta[i] = to.perf[i] - from.perf[i];

  // every pass issues every slot of its code once
  std::array<uint64_t, MAX_QUEUES> expected{};
  for (const Job& job : jobs_) {
    if (job.done && !job.bad && job.iterations >= 0) {
      expected[job.queue] += static_cast<uint64_t>(job.iterations + 1) * code_slots_[job.code_slot];
    }
  }
  uint64_t extra = 0;
  for (int q = 0; q < build_.num_queues; ++q) {
    const uint32_t charged = to.charged[q] - from.charged[q];
    char text[160];
    if (charged < expected[q] || (options_.exact_charge && charged != expected[q])) {
      std::snprintf(text, sizeof text,
                    "queue %d charged %u slots, its jobs' passes issue %llu", q, charged,
                    static_cast<unsigned long long>(expected[q]));
      fail(nullptr, text);
    } else {
      extra += charged - expected[q];
    }
  }

  std::printf("qld_sim: counters over %u cycles: issue %u (%.1f%%), one context occupied %u "
              "issuing %u, two or more occupied %u issuing %u\n",
              delta[CYCLES], delta[ISSUE], 100.0 * ratio(delta[ISSUE], delta[CYCLES]), delta[OCC1],
              delta[OCC1_ISS], delta[OCC2], delta[OCC2_ISS]);
  std::printf("qld_sim: %u held passes, %u slots forgiven\n", to.held - from.held,
              to.forgiven - from.forgiven);
  if (extra > 0) {
    std::printf("qld_sim: %llu slots charged beyond whole passes (abandoned chased passes)\n",
                static_cast<unsigned long long>(extra));
  }
  if (delta[OCC2] > 0) {
    const double measured = ratio(delta[OCC2_ISS], delta[OCC2]);
    char text[200];
    std::snprintf(text, sizeof text,
                  "target issue-two(%s): measured %.1f%% of %u cycles, target %.1f%%, %s",
                  options_.name.c_str(), 100.0 * measured, delta[OCC2], 100.0 * TARGET_ISSUE_TWO,
                  verdict(measured >= TARGET_ISSUE_TWO));
    target_line(text, measured >= TARGET_ISSUE_TWO);
  } else {
    std::printf("target issue-two(%s): no cycle had two or more contexts occupied\n",
                options_.name.c_str());
  }
  if (delta[OCC1] > 0) {
    const double measured = ratio(delta[OCC1_ISS], delta[OCC1]);
    std::printf("target issue-one(%s): measured %.1f%% of %u cycles, target %.1f%% (144 of 158), "
                "%s\n",
                options_.name.c_str(), 100.0 * measured, delta[OCC1], 100.0 * TARGET_ISSUE_ONE,
                verdict(measured >= TARGET_ISSUE_ONE));
  } else {
    std::printf("target issue-one(%s): no cycle had exactly one context occupied\n",
                options_.name.c_str());
  }
}

// Latency jobs that arrived while every bulk context held a bulk job, from
// acceptance to the status beat
void Bench::report_targets() {
  if (!options_.latency_target) return;
  int count        = 0;
  long long margin = 0;
  const Job* worst = nullptr;
  for (const Job& job : jobs_) {
    if (!job.done || job.bad || !job.latency || !job.contended) continue;
    ++count;
    const long long time  = static_cast<long long>(job.done_cycle - job.accept_cycle);
    const long long slack = time - (400 + 160LL * (job.iterations + 1));
    if (!worst || slack > margin) {
      worst  = &job;
      margin = slack;
    }
  }
  if (!worst) {
    fail(nullptr, "latency target: no latency job arrived while every bulk context was busy");
    std::printf("target latency(%s): not measured, missed\n", options_.name.c_str());
    ++targets_missed_;
    return;
  }
  const long long time  = static_cast<long long>(worst->done_cycle - worst->accept_cycle);
  const long long bound = 400 + 160LL * (worst->iterations + 1);
  char text[200];
  std::snprintf(text, sizeof text,
                "target latency(%s): measured %lld cycles at %d iterations (worst of %d jobs, "
                "%lld cycles to spare), target %lld, %s",
                options_.name.c_str(), time, worst->iterations, count, -margin, bound,
                verdict(time <= bound));
  target_line(text, time <= bound);
}

// -----------------------------------------------------------------------------
// Latency admission
// -----------------------------------------------------------------------------
// Latency jobs may take a shared context only while no bulk descriptor waits,
// or with the reserve cleared while no context holds a latency job. A bulk
// descriptor accepted well before the newest of them was requested must not
// go on waiting while they hold every shared context. The highest context is
// shared while the reserve is cleared.
void Bench::check_admission() {
  if (admission_failed_ || build_.num_ctx < 2) return;
  const int shared = options_.reserve == 0 ? build_.num_ctx : build_.num_ctx - 1;
  uint64_t newest = 0;
  for (int c = 0; c < shared; ++c) {
    const int index = ctx_job_[c];
    if (index < 0 || !jobs_[index].latency) return;
    newest = std::max(newest, jobs_[index].request_cycle);
  }
  for (int q = 0; q < options_.queues; ++q) {
    if (is_latency(q) || waiting_[q] == 0 || enabled_at_[q] == UINT64_MAX) continue;
    for (size_t i = request_ptr_[q]; i < accepted_[q].size(); ++i) {
      const Job& job = jobs_[accepted_[q][i]];
      if (job.bad) continue;
      const uint64_t since = std::max(job.accept_cycle, enabled_at_[q]);
      if (since + ADMIT_SLACK < newest && cycle_ - since > ADMIT_WAIT_LIMIT) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "latency jobs hold every shared context while bulk job %d (queue %d) has "
                      "waited since cycle %llu",
                      job.index, q, static_cast<unsigned long long>(since));
        fail(nullptr, text);
        admission_failed_ = true;
        return;
      }
      break;
    }
  }
}

}  // namespace tb

namespace tb {

// -----------------------------------------------------------------------------
// Scheduling trace
// -----------------------------------------------------------------------------
// Admissions, loads and completions are seen at the ports. Pass starts,
// charges, rounds and forfeits are read from public scheduler registers.
#define QLD_SCHED(name) top_->rootp->qld_top__DOT__u_sched__DOT__##name
#define QLD_SHARE(name) top_->rootp->qld_top__DOT__u_sched__DOT__u_share__DOT__##name

void Bench::watch_schedule() {
  const bool trace = options_.share_trace;

  // admissions, finished loads and completions per context
  for (int c = 0; c < build_.num_ctx; ++c) {
    const int index = ctx_job_[c];
    if (index != watch_job_[c]) {
      if (watch_job_[c] >= 0 && trace) {
        const Job& job = jobs_[watch_job_[c]];
        std::printf("qld_sim: trace %llu done q%d ctx%d job %d after %d passes\n",
                    static_cast<unsigned long long>(cycle_), job.queue, c, job.index,
                    watch_passes_[c]);
      }
      if (index >= 0) {
        const Job& job = jobs_[index];
        ++trace_queue_[job.queue].admits;
        if (trace) {
          std::printf("qld_sim: trace %llu admit q%d ctx%d job %d\n",
                      static_cast<unsigned long long>(cycle_), job.queue, c, job.index);
        }
      }
      watch_job_[c]    = index;
      watch_passes_[c] = 0;
      watch_since_[c]  = cycle_;
    }
    if (index < 0) continue;
    const Job& job    = jobs_[index];
    const bool loaded = job.beats_sent == (job.sense + 1) * codes_[job.code_slot].cols;
    ++trace_queue_[job.queue].held;
    if (loaded) {
      if (watch_since_[c] != 0 && trace) {
        std::printf("qld_sim: trace %llu loaded q%d ctx%d in %llu cycles\n",
                    static_cast<unsigned long long>(cycle_), job.queue, c,
                    static_cast<unsigned long long>(cycle_ - watch_since_[c]));
      }
      watch_since_[c] = 0;
      ++trace_queue_[job.queue].loaded;
    }
  }

  for (int c = 0; c < build_.num_ctx; ++c) {
    const int index = ctx_job_[c];
    if (index < 0) {
      watch_first_beat_[c] = 0;
    } else if (watch_first_beat_[c] == 0 && jobs_[index].beats_sent > 0) {
      watch_first_beat_[c] = cycle_;
    }
  }
  // latency loads that shared the input with another load
  int moved = -1;
  for (int c = 0; c < build_.num_ctx; ++c) {
    const int index = ctx_job_[c];
    const int beats = index >= 0 ? jobs_[index].beats_sent : 0;
    if (beats > watch_beats_[c]) moved = c;
    if (index < 0 || beats < watch_beats_[c]) watch_mixed_[c] = false;
    watch_beats_[c] = beats;
  }
  for (int c = 0; c < build_.num_ctx && moved >= 0; ++c) {
    const int index = ctx_job_[c];
    if (c == moved || index < 0 || !jobs_[index].latency || watch_mixed_[c]) continue;
    const int total = (jobs_[index].sense + 1) * codes_[jobs_[index].code_slot].cols;
    if (watch_beats_[c] > 0 && watch_beats_[c] < total) {
      watch_mixed_[c] = true;
      ++mixed_loads_;
    }
  }
  for (int q = 0; q < options_.queues && options_.latency_phase_step > 0; ++q) {
    if (outstanding_[q] > 0) phase_release_[q] = 0;
  }

  // charges, rounds and forfeits
  if (QLD_SHARE(ev_issue_q)) ++trace_queue_[QLD_SHARE(ev_queue_q)].slots;
  if (paused_job_ >= 0 && cycle_ < pause_end_) {
    ++pause_cycles_;
    pause_issue_ += QLD_SHARE(ev_issue_q) ? 1 : 0;
    pause_abandons_ += QLD_SCHED(abandon_valid_i) ? 1 : 0;
  }
  if (QLD_SHARE(round_q)) ++watch_rounds_;
  const uint32_t forfeit = QLD_SHARE(forfeit);
  for (int q = 0; forfeit != 0 && q < build_.num_queues; ++q) {
    if (!((forfeit >> q) & 1)) continue;
    const int32_t amount = static_cast<int32_t>(QLD_SHARE(deficit_q)[q]);
    trace_queue_[q].forfeit += static_cast<uint64_t>(amount);
    if (trace) {
      std::printf("qld_sim: trace %llu forfeit q%d %d slots\n",
                  static_cast<unsigned long long>(cycle_), q, amount);
    }
  }

  // pass starts, the command is {chase, ctx, gen, code, pass, f_src, s_take_b}
  if (QLD_SCHED(abandon_valid_i)) {
    ++abandons_;
    if (trace) std::printf("qld_sim: trace %llu abandon\n", static_cast<unsigned long long>(cycle_));
  }
  if (!QLD_SCHED(pass_start_q)) return;
  const uint32_t command = QLD_SCHED(pass_cmd_q);
  const int ctx          = static_cast<int>((command >> 16) & 0x7);
  const int pass         = static_cast<int>((command >> 3) & 0xFF);
  const bool chase       = (command >> 19) & 1;
  const int index        = ctx < build_.num_ctx ? ctx_job_[ctx] : -1;
  const int queue        = index >= 0 ? jobs_[index].queue : -1;
  if (queue >= 0) ++trace_queue_[queue].passes;
  if (ctx < build_.num_ctx) ++watch_passes_[ctx];
  if (trace) {
    std::printf("qld_sim: trace %llu pass q%d ctx%d pass %d after %llu%s\n",
                static_cast<unsigned long long>(cycle_), queue, ctx, pass,
                static_cast<unsigned long long>(cycle_ - last_pass_start_), chase ? " chase" : "");
  }
  last_pass_start_ = cycle_;

  // arrival phases: the next latency job is released a set time after a
  // bulk pass start, one step later for every job
  if (options_.latency_phase_step > 0 && index >= 0 && !jobs_[index].latency) {
    const uint64_t pass_slots = static_cast<uint64_t>(code_slots_[jobs_[index].code_slot]);
    for (int q = 0; q < options_.queues; ++q) {
      if (!is_latency(q) || outstanding_[q] > 0 || cycle_ < release_[q] || phase_release_[q] != 0)
        continue;
      const uint64_t phase = static_cast<uint64_t>(phase_index_++) *
                             static_cast<uint64_t>(options_.latency_phase_step) % pass_slots;
      phase_release_[q] = cycle_ + phase;
    }
  }

  // a latency job whose first beat is in starts at the next boundary
  if (!options_.latency_boundary) return;
  for (int c = 0; c < build_.num_ctx; ++c) {
    const int waiting = ctx_job_[c];
    if (waiting < 0 || !jobs_[waiting].latency || watch_first_beat_[c] == 0 ||
        watch_passes_[c] != (c == ctx ? 1 : 0) || cycle_ < watch_first_beat_[c] + BOUNDARY_SLACK) {
      continue;
    }
    if (c != ctx) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "latency job %d in context %d has had its first beat since cycle %llu, and a "
                    "pass of context %d starts first",
                    waiting, c, static_cast<unsigned long long>(watch_first_beat_[c]), ctx);
      fail(&jobs_[waiting], text);
      continue;
    }
    ++boundary_checked_;
    const int held = static_cast<int>((QLD_SCHED(hold_tag_q) >> 4) & 0x7);
    if (QLD_SCHED(hold_q) && held != c) ++boundary_with_hold_;
  }
}

// A latency load stops once its chased pass has started and the load is past
// pause_beat, at a segment boundary, and resumes pause_cycles later
bool Bench::load_paused(const Load& load) {
  if (!load.latency || options_.pause_beat <= 0 || load.plane_now() != 0) return false;
  if (pause_done_.size() < jobs_.size()) pause_done_.resize(jobs_.size(), false);
  if (paused_job_ == load.job) {
    if (cycle_ < pause_end_) return true;
    paused_job_ = -1;
    return false;
  }
  if (pause_done_[load.job] || load.beat_now() < options_.pause_beat || watch_passes_[load.ctx] == 0) {
    return false;
  }
  pause_done_[load.job] = true;
  paused_job_           = load.job;
  pause_end_            = cycle_ + options_.pause_cycles;
  ++pauses_;
  if (options_.share_trace) {
    std::printf("qld_sim: trace %llu pause job %d ctx%d at beat %d\n",
                static_cast<unsigned long long>(cycle_), load.job, load.ctx, load.beat_now());
  }
  return true;
}

// Summary of one fair-share window: contexts held and loaded on average, and
// admissions, passes, slots and forfeits of each queue
void Bench::trace_window(uint64_t start, uint64_t end) {
  if (!options_.share_trace) return;
  const double cycles = static_cast<double>(std::max<uint64_t>(end - start, 1));
  std::printf("qld_sim: trace window %llu to %llu, %d rounds\n",
              static_cast<unsigned long long>(start), static_cast<unsigned long long>(end),
              watch_rounds_);
  for (int q = 0; q < options_.queues; ++q) {
    const QueueTrace& queue = trace_queue_[q];
    std::printf("qld_sim: trace   q%-2d weight %3d held %.2f loaded %.2f admits %3d passes %4d "
                "slots %6llu forfeit %llu\n",
                q, options_.weights[q], queue.held / cycles, queue.loaded / cycles, queue.admits,
                queue.passes, static_cast<unsigned long long>(queue.slots),
                static_cast<unsigned long long>(queue.forfeit));
  }
}

// Outcome of the directed latency cases
void Bench::report_schedule() {
  char text[240];
  if (options_.pause_beat > 0) {
    if (pauses_ == 0 || pause_abandons_ == 0) {
      std::snprintf(text, sizeof text,
                    "chase pause: %d latency loads paused, %d chased passes abandoned in a pause, "
                    "the case did not arise",
                    pauses_, pause_abandons_);
      fail(nullptr, text);
    }
    const double rate = ratio(static_cast<uint32_t>(pause_issue_),
                              static_cast<uint32_t>(std::max<uint64_t>(pause_cycles_, 1)));
    std::snprintf(text, sizeof text,
                  "target issue-pause(%s): measured %.1f%% of %llu cycles over %d paused latency "
                  "loads (%d abandoned), target %.1f%%, %s",
                  options_.name.c_str(), 100.0 * rate,
                  static_cast<unsigned long long>(pause_cycles_), pauses_, pause_abandons_,
                  100.0 * TARGET_ISSUE_TWO, verdict(rate >= TARGET_ISSUE_TWO));
    target_line(text, rate >= TARGET_ISSUE_TWO);
  }
  if (options_.latency_boundary) {
    std::printf("qld_sim: latency pass 0 at the next boundary %d times, %d of them with bank S "
                "holding a bulk context\n",
                boundary_checked_, boundary_with_hold_);
    if (boundary_checked_ == 0 || boundary_with_hold_ == 0) {
      fail(nullptr, "latency boundary: no latency pass 0 started while bank S held a bulk context");
    }
  }
  if (options_.latency_interleave) {
    std::printf("qld_sim: %d latency loads interleaved with another load\n", mixed_loads_);
    if (mixed_loads_ == 0) fail(nullptr, "latency interleave: no latency load met another load");
  }
  if (abandons_ > 0) std::printf("qld_sim: %d chased passes abandoned\n", abandons_);
}

#undef QLD_SCHED
#undef QLD_SHARE

}  // namespace tb
