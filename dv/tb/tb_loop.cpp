// =============================================================================
// tb_loop.cpp : latency jobs submitted on the previous status
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>

#include "tb_bench.h"

namespace tb {

// -----------------------------------------------------------------------------
// Release
// -----------------------------------------------------------------------------
// The output beat comes from registers, so the beat of this cycle can be read
// before the inputs of the cycle are driven. The offsets seen are checked
// against the plan at the end of the run.
bool Bench::status_presented(const Job& job) const {
  if (!top_->m_axis_tvalid_o) return false;
  const OutUser user = out_user(top_->m_axis_tuser_o);
  return user.status && user.queue == job.queue && user.id == job.id;
}

// Offset of the next job, one step per job after the first
int Bench::loop_offset() const {
  const int span = options_.loop_high - options_.loop_low + 1;
  return options_.loop_low + (loop_count_ - 1) % span;
}

// Latency queues form one stream, taken in job order
int Bench::loop_next() const {
  int next = -1;
  for (int queue : options_.latency_queues) {
    if (pending_[queue].empty()) continue;
    const int front = pending_[queue].front();
    if (next < 0 || front < next) next = front;
  }
  return next;
}

bool Bench::loop_due(int queue) const {
  if (pending_[queue].empty() || pending_[queue].front() != loop_next()) return false;
  if (loop_last_ < 0) {
    int bulk = 0;
    for (int c = 0; c < build_.num_ctx; ++c) {
      bulk += ctx_job_[c] >= 0 && !jobs_[ctx_job_[c]].latency;
    }
    return bulk == build_.num_ctx - 1;
  }

  const Job& before = jobs_[loop_last_];
  const int offset  = loop_offset();
  uint64_t status   = before.status_cycle;
  if (status == UINT64_MAX && status_presented(before)) status = cycle_;
  if (status != UINT64_MAX) {
    return offset <= 0 || cycle_ >= status + static_cast<uint64_t>(offset);
  }

  // ahead of the status beat, by the data beats still to go
  if (offset >= 0 || before.presented_cycle == UINT64_MAX) return false;
  const int data = before.expect.result == qld::RES_CORRECTED ? out_cols(before) : 0;
  return data - before.out_beats <= -offset;
}

// A BUCKET_LEVEL read at every acceptance shows the level at arrival, less
// at most the refill since then. Below a pass the bound would not apply.
void Bench::loop_accepted(Job& job) {
  job.loop_job    = true;
  job.loop_before = loop_last_;
  if (job.loop_before >= 0) job.loop_planned = loop_offset();
  loop_last_ = job.index;
  ++loop_count_;

  const int index         = job.index;
  const uint64_t accepted = cycle_;
  BackgroundAccess read;
  read.addr = REG_BUCKET_LEVEL;
  read.done = [this, index, accepted](const ApbResult& result) {
    Job& loop_job = jobs_[index];
    ++loop_bucket_reads_;
    if (result.error || result.waits != 0) {
      fail(&loop_job, "BUCKET_LEVEL read at a latency loop acceptance failed");
      return;
    }
    check_bucket_level(result);
    const int32_t level  = static_cast<int32_t>(result.rdata);
    const uint64_t since = result.cycle - 1 - accepted;
    const int64_t refill = (static_cast<int64_t>(bucket_rate_now_) * since + 255) / 256;
    const int pass       = code_slots_[loop_job.code_slot];
    if (level - refill < pass) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "BUCKET_LEVEL reads %d %llu cycles after acceptance, so the bucket may have "
                    "held less than a pass of %d slots and the latency bound does not apply",
                    level, static_cast<unsigned long long>(since), pass);
      fail(&loop_job, text);
      return;
    }
    loop_job.loop_bucket_ok = true;
  };
  background_.push_back(std::move(read));
}

// -----------------------------------------------------------------------------
// Outcome
// -----------------------------------------------------------------------------
void Bench::report_loop() {
  if (!options_.latency_loop) return;
  struct OffsetRow {
    int jobs        = 0;
    long long low   = 0;
    long long high  = 0;
    long long worst = 0;
    long long admit = 0;
  };
  std::map<int, OffsetRow> rows;
  int count        = 0;
  int contended    = 0;
  int misses       = 0;
  long long margin = 0;
  const Job* worst = nullptr;
  char text[320];

  for (Job& job : jobs_) {
    if (!job.loop_job || !job.done || job.bad) continue;
    ++count;
    contended += job.contended;
    const long long took  = static_cast<long long>(job.done_cycle - job.accept_cycle);
    const long long bound = 400 + 160LL * (job.iterations + 1);
    const long long admit = static_cast<long long>(job.request_cycle) -
                            static_cast<long long>(job.accept_cycle);
    if (!job.loop_bucket_ok) fail(&job, "latency loop: no BUCKET_LEVEL read showed a pass");
    if (!worst || took - bound > margin) {
      worst  = &job;
      margin = took - bound;
    }

    // offset seen from the status beat of the job before
    long long seen = 0;
    if (job.loop_before >= 0) {
      const Job& before = jobs_[job.loop_before];
      if (before.status_cycle == UINT64_MAX) {
        fail(&job, "latency loop: the status beat of the job before was never seen");
        continue;
      }
      seen = static_cast<long long>(job.accept_cycle) - static_cast<long long>(before.status_cycle);
      const bool exact = job.loop_planned >= 0;
      if ((exact && seen != job.loop_planned) || (!exact && seen > 0)) {
        std::snprintf(text, sizeof text,
                      "latency loop: accepted %lld cycles from the status beat of job %d, planned "
                      "at %d",
                      seen, before.index, job.loop_planned);
        fail(&job, text);
      }
      OffsetRow& row = rows[job.loop_planned];
      row.low        = row.jobs == 0 ? seen : std::min(row.low, seen);
      row.high       = row.jobs == 0 ? seen : std::max(row.high, seen);
      row.admit      = std::max(row.admit, admit);
      row.worst      = row.jobs == 0 ? took - bound : std::max(row.worst, took - bound);
      ++row.jobs;
    }

    if (took > bound) {
      ++misses;
      std::snprintf(text, sizeof text,
                    "qld_sim: latency loop miss: job %d (queue %d, id 0x%04x, seq %d) accepted at "
                    "cycle %llu, %lld cycles from the status beat of job %d, sense request %lld "
                    "cycles after acceptance, status %lld cycles after acceptance at %d "
                    "iterations, bound %lld",
                    job.index, job.queue, job.id, job.seq,
                    static_cast<unsigned long long>(job.accept_cycle), seen, job.loop_before,
                    admit, took, job.iterations, bound);
      std::printf("%s\n", text);
    }
  }

  // per planned offset
  std::printf("qld_sim: latency loop, from the status beat of the job before to acceptance\n");
  std::printf(
      "qld_sim:   planned  jobs  seen            worst to bound  request after acceptance\n");
  for (const auto& [planned, row] : rows) {
    std::printf("qld_sim:   %7d  %4d  %5lld to %5lld  %+14lld  %24lld\n", planned, row.jobs,
                row.low, row.high, row.worst, row.admit);
  }
  std::printf("qld_sim: latency loop: %d jobs, %d accepted while every bulk context held a bulk "
              "job, %d over the bound, %d bucket reads\n",
              count, contended, misses, loop_bucket_reads_);

  if (count < 2 || rows.empty()) {
    fail(nullptr, "latency loop: fewer than two latency jobs ran in the loop");
    std::printf("target latency-loop(%s): not measured, missed\n", options_.name.c_str());
    ++targets_missed_;
    return;
  }
  if (contended == 0) fail(nullptr, "latency loop: no latency job met busy bulk contexts");
  const long long took  = static_cast<long long>(worst->done_cycle - worst->accept_cycle);
  const long long bound = 400 + 160LL * (worst->iterations + 1);
  const std::string offset = worst->loop_before < 0
                                 ? "first of the loop"
                                 : "offset " + std::to_string(worst->loop_planned);
  std::snprintf(text, sizeof text,
                "target latency-loop(%s): measured %lld cycles at %d iterations (job %d, %s, "
                "worst of %d jobs, %lld cycles to spare), target %lld, %s",
                options_.name.c_str(), took, worst->iterations, worst->index, offset.c_str(), count,
                -margin, bound, took <= bound ? "met" : "missed");
  target_line(text, took <= bound);
}

}  // namespace tb
