// =============================================================================
// tb_bucket.cpp : token bucket rewritten in traffic
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "tb_bench.h"

namespace tb {

// -----------------------------------------------------------------------------
// Bucket level
// -----------------------------------------------------------------------------
// Lowest level the bucket can hold, the debt of one latency job at its cap
int Bench::latency_debt() const {
  int debt = 0;
  for (int q = 0; q < options_.queues; ++q) {
    if (!is_latency(q)) continue;
    for (int slots : code_slots_) debt = std::max(debt, (queue_cap(q) + 1) * slots);
  }
  return debt;
}

bool Bench::latency_holds_context() const {
  for (int c = 0; c < build_.num_ctx; ++c) {
    if (ctx_job_[c] >= 0 && jobs_[ctx_job_[c]].latency) return true;
  }
  return false;
}

// A read returns the level of its decode cycle, and a write holds from the
// cycle in which pready_o is high, so the depth as last written is in force at
// every read. The first read after a depth write must find the bucket filled,
// less at most one slot for each cycle since the write.
void Bench::check_bucket_level(const ApbResult& result) {
  const int32_t level = static_cast<int32_t>(result.rdata);
  const int debt      = latency_debt();
  char text[200];
  if (level > bucket_depth_now_ || level < -debt) {
    std::snprintf(text, sizeof text,
                  "BUCKET_LEVEL reads %d, BUCKET_DEPTH in force is %d and one capped latency "
                  "job may owe %d",
                  level, bucket_depth_now_, debt);
    fail(nullptr, text);
  }
  if (fill_pending_) {
    fill_pending_        = false;
    const uint64_t since = result.cycle - depth_written_at_ + 1;
    if (level < bucket_depth_now_ - static_cast<int64_t>(since)) {
      std::snprintf(text, sizeof text,
                    "BUCKET_LEVEL reads %d %llu cycles after BUCKET_DEPTH was written with %d, the "
                    "bucket was not filled",
                    level, static_cast<unsigned long long>(since), bucket_depth_now_);
      fail(nullptr, text);
    }
    ++fills_checked_;
  }
  if (options_.bucket_changes.empty()) return;
  LevelRead read;
  read.decode  = result.cycle - 1;
  read.level   = level;
  read.latency = outstanding_[options_.latency_queues[0]] > 0;
  level_reads_.push_back(read);
}

// -----------------------------------------------------------------------------
// Rewrites
// -----------------------------------------------------------------------------
// Each rewrite is due a set number of cycles after traffic starts, and waits
// for a latency job to hold a context where it asks for one. Its writes,
// a level read after a depth write and a counter snapshot go out back to back,
// so the snapshot that starts the new span lands a few cycles after the first
// write. The level is also read every LEVEL_POLL cycles.
void Bench::bucket_step() {
  if (options_.bucket_changes.empty() || in_reset_ || !configured_) return;
  if (bucket_spans_.empty()) {
    BucketSpan first;
    first.rate          = options_.bucket_rate;
    first.old_rate      = options_.bucket_rate;
    first.depth         = options_.bucket_depth;
    first.rate_written  = true;
    first.depth_written = true;
    bucket_spans_.push_back(first);
  }

  // level poll
  if (!level_busy_ && cycle_ >= next_level_poll_) {
    level_busy_      = true;
    next_level_poll_ = cycle_ + LEVEL_POLL;
    BackgroundAccess read;
    read.addr = REG_BUCKET_LEVEL;
    read.done = [this](const ApbResult& result) {
      level_busy_ = false;
      if (result.error || result.waits != 0) {
        fail(nullptr, "BUCKET_LEVEL read failed during traffic");
      } else {
        check_bucket_level(result);
      }
    };
    background_.push_back(std::move(read));
  }

  if (next_bucket_change_ >= options_.bucket_changes.size() || bucket_busy_ || snapshot_busy_) {
    return;
  }
  const Options::BucketChange change = options_.bucket_changes[next_bucket_change_];
  if (cycle_ - traffic_start_ < change.cycle) return;
  if (change.with_latency && !latency_holds_context()) return;
  ++next_bucket_change_;

  // A latency job released on a pass of tokens must still find one at its
  // pass 0, or the span allowance no longer holds
  const int pass = *std::max_element(code_slots_.begin(), code_slots_.end());
  if (change.depth >= 0 && change.depth < pass) {
    char text[120];
    std::snprintf(text, sizeof text, "bucket change: depth %d holds no pass of %d slots",
                  change.depth, pass);
    fail(nullptr, text);
  }
  bucket_busy_ = true;

  BucketSpan span;
  span.old_rate      = bucket_rate_now_;
  span.rate          = change.rate >= 0 ? change.rate : bucket_rate_now_;
  span.depth         = change.depth >= 0 ? change.depth : bucket_depth_now_;
  span.rate_written  = change.rate >= 0;
  span.depth_written = change.depth >= 0;
  span.snapshot      = bucket_snapshots_.size();
  const size_t index = bucket_spans_.size();
  bucket_spans_.push_back(span);

  // The first write to land stamps the span
  auto write = [this, index](uint32_t addr, int value, const char* name,
                             std::function<void(const ApbResult&)> then) {
    BackgroundAccess access;
    access.write = true;
    access.addr  = addr;
    access.data  = static_cast<uint32_t>(value);
    access.done  = [this, index, name, then](const ApbResult& result) {
      if (result.error || result.waits != 0) {
        fail(nullptr, std::string(name) + " write failed during traffic");
      }
      BucketSpan& written = bucket_spans_[index];
      if (written.written == 0) {
        written.written      = result.cycle;
        written.latency_busy = latency_holds_context();
        std::printf("qld_sim: cycle %llu: bucket rewritten, rate %d/256 (was %d), depth %d%s, %s\n",
                    static_cast<unsigned long long>(result.cycle), written.rate, written.old_rate,
                    written.depth, written.depth_written ? "" : " (kept)",
                    written.latency_busy ? "a latency job holds a context"
                                         : "no latency job in flight");
      }
      then(result);
    };
    background_.push_back(std::move(access));
  };

  // writes, then the fill and the snapshot
  if (change.rate >= 0) {
    write(REG_BUCKET_RATE, change.rate, "BUCKET_RATE", [this, index](const ApbResult& result) {
      bucket_spans_[index].rate_at = result.cycle;
      bucket_rate_now_             = bucket_spans_[index].rate;
    });
  }
  if (change.depth >= 0) {
    write(REG_BUCKET_DEPTH, change.depth, "BUCKET_DEPTH", [this, index](const ApbResult& result) {
      bucket_depth_now_ = bucket_spans_[index].depth;
      depth_written_at_ = result.cycle;
      fill_pending_     = true;
    });

    BackgroundAccess read;
    read.addr = REG_BUCKET_LEVEL;
    read.done = [this](const ApbResult& result) {
      if (result.error || result.waits != 0) {
        fail(nullptr, "BUCKET_LEVEL read after a depth write failed");
        fill_pending_ = false;
      } else {
        check_bucket_level(result);
      }
    };
    background_.push_back(std::move(read));
  }
  request_snapshot();

  // read back
  const struct {
    int value;
    uint32_t addr;
    const char* name;
  } written[] = {{change.rate, REG_BUCKET_RATE, "BUCKET_RATE"},
                 {change.depth, REG_BUCKET_DEPTH, "BUCKET_DEPTH"}};
  for (const auto& reg : written) {
    if (reg.value < 0) continue;
    BackgroundAccess read;
    read.addr = reg.addr;
    read.done = [this, reg](const ApbResult& result) {
      if (result.error || result.rdata != static_cast<uint32_t>(reg.value)) {
        char text[120];
        std::snprintf(text, sizeof text, "%s reads 0x%08x after a write of 0x%08x in traffic",
                      reg.name, result.rdata, static_cast<uint32_t>(reg.value));
        fail(nullptr, text);
      }
    };
    background_.push_back(std::move(read));
  }
  background_.back().done = [this, last = background_.back().done](const ApbResult& result) {
    last(result);
    bucket_busy_ = false;
  };
}

// -----------------------------------------------------------------------------
// Outcome
// -----------------------------------------------------------------------------
// Spans run from the snapshot after one rewrite to the snapshot after the
// next. Every latency job of the run starts with a pass of tokens and so keeps
// priority to its end, and no other debit stops at a limit. The latency slots
// of a span therefore come from the level at its start (at most the depth),
// the refill at its rate up to the next write, and the debt of one capped job.
// The old rate may refill for two more cycles after a rate write, and every
// cycle between the next write and the snapshot that ends the span may carry
// one slot of the next span.
void Bench::report_bucket() {
  if (options_.bucket_changes.empty()) return;
  const int debt = latency_debt();
  char text[320];
  const size_t spans = bucket_spans_.size();
  if (spans < 2 || bucket_snapshots_.size() != spans + 1) {
    std::snprintf(text, sizeof text,
                  "bucket change: %zu spans and %zu snapshots, the spans cannot be measured", spans,
                  bucket_snapshots_.size());
    fail(nullptr, text);
    return;
  }

  // latency slots per span
  for (size_t i = 0; i < spans; ++i) {
    const BucketSpan& span     = bucket_spans_[i];
    const bool last            = i + 1 == spans;
    const BucketSnapshot& from = bucket_snapshots_[span.snapshot];
    const BucketSnapshot& to   = bucket_snapshots_[last ? spans : bucket_spans_[i + 1].snapshot];
    if (!from.valid || !to.valid) continue;
    const uint64_t next_write = last ? to.cycle : bucket_spans_[i + 1].written;
    const uint32_t slots      = to.charged - from.charged;
    const double cycles       = static_cast<double>(next_write - from.cycle + 1);
    const double refill       = span.rate / 256.0 * cycles +
                          2.0 * std::max(0, span.old_rate - span.rate) / 256.0;
    const double carried      = static_cast<double>(to.cycle - next_write + 1);
    const double allowance    = refill + span.depth + debt + carried;
    std::printf("qld_sim: bucket span %zu, cycles %llu to %llu, rate %d/256, depth %d: %u latency "
                "slots against an allowance of %.0f\n",
                i, static_cast<unsigned long long>(from.cycle),
                static_cast<unsigned long long>(to.cycle), span.rate, span.depth, slots, allowance);
    if (slots > allowance) {
      std::snprintf(text, sizeof text,
                    "bucket span %zu: %u latency-class slots, allowance %.0f (refill %.0f, depth %d, "
                    "one capped job %d, next span %.0f)",
                    i, slots, allowance, refill, span.depth, debt, carried);
      fail(nullptr, text);
    }
  }

  // A rate raised from 0 starts refilling in the second cycle after its
  // write, or once the latency job in flight has sent its status, and nothing
  // takes tokens until the next latency job is released. From a level of at
  // least minus one capped job the bucket holds a pass S after
  // ceil((S + debt) x 256 / rate) cycles, and from a level L read during the
  // refill after ceil((S - L) x 256 / rate) cycles. Every read from the
  // nearest of these bounds on, until the next latency job is accepted, must
  // show a pass. That job is released within the release gap and
  // RELEASE_DELAY and must meet the latency bound from its acceptance.
  int raises  = 0;
  int checked = 0;
  for (size_t i = 1; i < spans; ++i) {
    const BucketSpan& span = bucket_spans_[i];
    if (!span.rate_written || span.old_rate != 0 || span.rate == 0) continue;
    ++raises;
    const uint64_t write = span.rate_at;
    const uint64_t next  = i + 1 < spans ? bucket_spans_[i + 1].written : UINT64_MAX;
    const Job* before    = nullptr;
    const Job* after     = nullptr;
    for (const Job& job : jobs_) {
      if (!job.latency || job.bad || job.accept_cycle == 0) continue;
      if (job.accept_cycle <= write && (!job.done || job.done_cycle > write)) before = &job;
      if (job.accept_cycle > write && (!after || job.accept_cycle < after->accept_cycle)) {
        after = &job;
      }
    }
    if (before && !before->done) {
      fail(nullptr, "bucket raise: the latency job in flight at the write never completed");
      continue;
    }
    if (!after || !after->done || after->accept_cycle >= next) {
      std::printf("qld_sim: bucket raise at cycle %llu to rate %d/256: no latency job accepted "
                  "before the next rewrite, not checked\n",
                  static_cast<unsigned long long>(write), span.rate);
      continue;
    }
    const int pass        = code_slots_[after->code_slot];
    const uint64_t start  = std::max(write + 2, before ? before->done_cycle : 0);
    const uint64_t rate   = static_cast<uint64_t>(span.rate);
    const uint64_t worst  = start + (static_cast<uint64_t>(pass + debt) * 256 + rate - 1) / rate;
    const uint64_t until  = std::min(next, after->accept_cycle);
    if (span.depth < pass) {
      std::printf("qld_sim: bucket raise at cycle %llu: depth %d holds no pass, not checked\n",
                  static_cast<unsigned long long>(write), span.depth);
      continue;
    }

    // a read in the refill gives a nearer bound
    uint64_t ready = worst;
    for (const LevelRead& read : level_reads_) {
      if (read.decode < start || read.decode >= until || read.latency) continue;
      const uint64_t missing = static_cast<uint64_t>(std::max(0, pass - read.level));
      ready = std::min(ready, read.decode + (missing * 256 + rate - 1) / rate);
    }
    int reads_after = 0;
    for (const LevelRead& read : level_reads_) {
      if (read.decode < ready || read.decode >= until || read.latency) continue;
      ++reads_after;
      if (read.level < pass) {
        std::snprintf(text, sizeof text,
                      "bucket raise at cycle %llu to rate %d/256: BUCKET_LEVEL reads %d at cycle "
                      "%llu, a pass is %d and the bucket must hold it from cycle %llu",
                      static_cast<unsigned long long>(write), span.rate, read.level,
                      static_cast<unsigned long long>(read.decode), pass,
                      static_cast<unsigned long long>(ready));
        fail(nullptr, text);
        break;
      }
    }
    const uint64_t release = ready + static_cast<uint64_t>(options_.latency_gap_max) + RELEASE_DELAY;
    const uint64_t latency = 400 + 160ull * static_cast<uint64_t>(after->iterations + 1);
    const uint64_t bound   = release - write + latency;
    const uint64_t took    = after->done_cycle - write;
    std::printf("qld_sim: bucket raise at cycle %llu to rate %d/256: refill from cycle %llu, a pass "
                "held by cycle %llu (%d reads after), job %d accepted at cycle %llu and done %llu "
                "cycles after the write at %d iterations, bound %llu\n",
                static_cast<unsigned long long>(write), span.rate,
                static_cast<unsigned long long>(start), static_cast<unsigned long long>(ready),
                reads_after, after->index, static_cast<unsigned long long>(after->accept_cycle),
                static_cast<unsigned long long>(took), after->iterations,
                static_cast<unsigned long long>(bound));
    if (after->accept_cycle > release) {
      std::snprintf(text, sizeof text,
                    "bucket raise at cycle %llu: latency job %d accepted at cycle %llu, the harness "
                    "should have released it by cycle %llu",
                    static_cast<unsigned long long>(write), after->index,
                    static_cast<unsigned long long>(after->accept_cycle),
                    static_cast<unsigned long long>(release));
      fail(nullptr, text);
    }
    if (after->done_cycle - after->accept_cycle > latency) {
      std::snprintf(text, sizeof text,
                    "bucket raise at cycle %llu: latency job %d took %llu cycles from acceptance at "
                    "%d iterations, bound %llu",
                    static_cast<unsigned long long>(write), after->index,
                    static_cast<unsigned long long>(after->done_cycle - after->accept_cycle),
                    after->iterations, static_cast<unsigned long long>(latency));
      fail(nullptr, text);
    }
    ++checked;
  }

  // Between two reads in one span with no latency job in flight, the level
  // gains exactly rate / 256 a cycle up to the depth. A read shows whole
  // slots rounded down, so from a read of L the next read Δ cycles later
  // shows L + floor(rate x Δ / 256) or one more, capped at the depth.
  int pairs  = 0;
  int rising = 0;
  for (size_t k = 1; k < level_reads_.size(); ++k) {
    const LevelRead& first  = level_reads_[k - 1];
    const LevelRead& second = level_reads_[k];
    if (first.latency || second.latency) continue;
    size_t in = 0;
    while (in + 1 < spans && bucket_spans_[in + 1].written <= first.decode) ++in;
    const BucketSpan& span = bucket_spans_[in];
    if (first.decode < std::max(span.written, span.rate_at) + 2) continue;
    if (in + 1 < spans && bucket_spans_[in + 1].written <= second.decode) continue;
    bool quiet = true;
    for (const Job& job : jobs_) {
      if (!job.latency || job.accept_cycle == 0 || job.accept_cycle > second.decode) continue;
      quiet = quiet && job.done && job.done_cycle < first.decode;
    }
    if (!quiet) continue;
    ++pairs;
    const uint64_t gain = static_cast<uint64_t>(span.rate) * (second.decode - first.decode) / 256;
    const int64_t low   = std::min<int64_t>(span.depth, first.level + static_cast<int64_t>(gain));
    const int64_t high  = std::min<int64_t>(span.depth, low + 1);
    rising += second.level < span.depth && gain > 0;
    if (second.level < low || second.level > high) {
      std::snprintf(text, sizeof text,
                    "BUCKET_LEVEL reads %d at cycle %llu and %d at cycle %llu at rate %d/256 and "
                    "depth %d with no latency job in flight, expected %lld to %lld",
                    first.level, static_cast<unsigned long long>(first.decode), second.level,
                    static_cast<unsigned long long>(second.decode), span.rate, span.depth,
                    static_cast<long long>(low), static_cast<long long>(high));
      fail(nullptr, text);
      break;
    }
  }

  // the case arose
  int made = 0;
  int busy = 0;
  int depths = 0;
  for (size_t i = 1; i < spans; ++i) {
    ++made;
    busy += bucket_spans_[i].latency_busy;
    depths += bucket_spans_[i].depth_written;
  }
  std::printf("qld_sim: bucket rewrites: %d of %zu made, %d while a latency job held a context, %d "
              "fills checked, %zu level reads, %d pairs of reads checked for the refill (%d rising "
              "below the depth), %d raises from a rate of 0, %d checked\n",
              made, options_.bucket_changes.size(), busy, fills_checked_, level_reads_.size(), pairs,
              rising, raises, checked);
  if (made < static_cast<int>(options_.bucket_changes.size())) {
    fail(nullptr, "bucket change: a rewrite was never made");
  } else if (busy == 0) {
    fail(nullptr, "bucket change: no rewrite landed while a latency job held a context");
  } else if (fills_checked_ != depths) {
    fail(nullptr, "bucket change: a depth write was not followed by a level read");
  } else if (checked == 0) {
    fail(nullptr, "bucket change: no rate of 0 was raised with a latency job to follow");
  } else if (rising == 0) {
    fail(nullptr, "bucket change: no two level reads fell in a refill below the depth");
  }
}

}  // namespace tb
