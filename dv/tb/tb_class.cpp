// =============================================================================
// tb_class.cpp : queue class and weight rewritten in traffic
// =============================================================================

#include <cstdio>

#include "tb_bench.h"

namespace tb {

namespace {

// Cycles either side of a QUEUE_CFG write in which an admission may still
// carry the old class
constexpr uint64_t CLASS_SLACK = 8;

const char* class_name(bool latency) { return latency ? "latency" : "bulk"; }

}  // namespace

// -----------------------------------------------------------------------------
// Class changes
// -----------------------------------------------------------------------------
// Each change is due a set number of cycles after traffic starts and is made
// once its queue has a job outstanding, so the queue holds jobs when its
// QUEUE_CFG is rewritten. The write is read back.
void Bench::class_change_step() {
  if (next_change_ >= options_.class_changes.size() || change_busy_ || in_reset_ || !configured_) {
    return;
  }
  const Options::ClassChange change = options_.class_changes[next_change_];
  const int q                       = change.queue;
  if (cycle_ - traffic_start_ < change.cycle || outstanding_[q] == 0) return;
  ++next_change_;
  change_busy_    = true;
  config_changed_ = true;

  const uint32_t config = 1u | (change.latency ? 2u : 0u) |
                          (static_cast<uint32_t>(change.weight) << 8);
  BackgroundAccess write;
  write.write = true;
  write.addr  = REG_QUEUE_CFG + 4 * static_cast<uint32_t>(q);
  write.data  = config;
  write.done  = [this, q, change](const ApbResult& result) {
    config_changed_ = true;
    if (result.error || result.waits != 0) {
      fail(nullptr, "QUEUE_CFG write of a class change failed during traffic");
    }
    latency_before_[q]   = latency_now_[q];
    latency_now_[q]      = change.latency;
    weight_now_[q]       = change.weight;
    class_written_at_[q] = result.cycle;
    ++changes_done_;
    if (outstanding_[q] > 0) ++changes_busy_queue_;
    std::printf("qld_sim: cycle %llu: queue %d rewritten from %s to %s, weight %d, with %d jobs "
                "outstanding\n",
                static_cast<unsigned long long>(result.cycle), q, class_name(latency_before_[q]),
                class_name(change.latency), change.weight, outstanding_[q]);
  };
  background_.push_back(std::move(write));

  BackgroundAccess read;
  read.addr = REG_QUEUE_CFG + 4 * static_cast<uint32_t>(q);
  read.done = [this, q, config](const ApbResult& result) {
    change_busy_ = false;
    if (result.error || result.rdata != config) {
      char text[120];
      std::snprintf(text, sizeof text, "QUEUE_CFG of queue %d reads 0x%08x after a class change "
                    "to 0x%08x", q, result.rdata, config);
      fail(nullptr, text);
    }
  };
  background_.push_back(std::move(read));
}

// The class bit of a sense request is the queue's class at admission, one
// cycle before the request rises. Near a QUEUE_CFG write the order is free.
bool Bench::request_class_ok(int queue, bool latency) const {
  const uint64_t at = class_written_at_[queue];
  if (at == 0) return latency == latency_now_[queue];
  if (sreq_since_ + CLASS_SLACK >= at && sreq_since_ <= at + CLASS_SLACK) {
    return latency == latency_now_[queue] || latency == latency_before_[queue];
  }
  return latency == (sreq_since_ < at ? latency_before_[queue] : latency_now_[queue]);
}

void Bench::report_class_changes() {
  if (options_.class_changes.empty()) return;
  bool flips = false;
  for (const Options::ClassChange& change : options_.class_changes) {
    bool initial = false;
    for (int latency : options_.latency_queues) initial = initial || latency == change.queue;
    flips = flips || change.latency != initial;
  }
  std::printf("qld_sim: class changes: %d of %zu made, %d while the queue had jobs outstanding, %d "
              "sense requests carried a class other than at submission\n",
              changes_done_, options_.class_changes.size(), changes_busy_queue_, changed_requests_);
  if (changes_done_ < static_cast<int>(options_.class_changes.size())) {
    fail(nullptr, "class change: a change was never made, its queue had no job outstanding");
  } else if (changes_busy_queue_ == 0) {
    fail(nullptr, "class change: no queue had a job outstanding when its QUEUE_CFG was written");
  } else if (flips && changed_requests_ == 0) {
    fail(nullptr, "class change: no sense request carried the new class");
  }
}

}  // namespace tb
