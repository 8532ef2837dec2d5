// =============================================================================
// tb_agents.cpp : descriptor source, sense source and output sink
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "tb_bench.h"

namespace tb {

namespace {

uint32_t field(const std::array<uint32_t, AXIS_WORDS>& words, int low, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = low + i;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return static_cast<uint32_t>(value);
}

const char* result_name(int result) {
  static const char* const names[] = {"CORRECTED", "UNCORRECTABLE", "STALLED", "ABORTED"};
  return result >= 0 && result < 4 ? names[result] : "?";
}

}  // namespace

// -----------------------------------------------------------------------------
// Descriptor source
// -----------------------------------------------------------------------------
// Only descriptors whose queue shows room are presented, so a full queue
// never holds the port. Latency jobs with a release gap wait for the previous
// one of their queue to finish.
bool Bench::desc_eligible(int queue) const {
  if (pending_[queue].empty()) return false;
  if ((static_cast<uint32_t>(top_->desc_full_o) >> queue) & 1) return false;
  if (wait_scenario()) return wait_eligible(queue);
  // A descriptor for a disabled queue completes ABORTED, so descriptors wait
  // for their queue to be enabled. Those of the disabled queue wait for the
  // code tables, because a waiting descriptor keeps its code slot in use.
  if (!queue_enabled_[queue] && !(queue == options_.disabled_queue && configured_)) return false;
  const Job& front = jobs_[pending_[queue].front()];
  if (desc_blocked_[queue] || table_blocked_[front.llr_tbl] || code_blocked_[front.code_slot & 1]) {
    return false;
  }
  if (options_.latency_gap_max > 0 && is_latency(queue) &&
      (outstanding_[queue] > 0 || cycle_ < release_[queue])) {
    return false;
  }
  if (options_.closed_loop >= 0 && (outstanding_[queue] > 0 || cycle_ < release_[queue])) {
    return false;
  }
  if (options_.latency_loop && is_latency(queue) && !loop_due(queue)) return false;
  if (is_latency(queue) && toggle_ != ToggleState::OFF && toggle_ != ToggleState::SHOWN) {
    return false;
  }
  if (options_.latency_tokens && is_latency(queue) && !tokens_ok_[queue]) return false;
  if (options_.latency_phase_step > 0 && is_latency(queue) &&
      (phase_release_[queue] == 0 || cycle_ < phase_release_[queue])) {
    return false;
  }
  const bool directed = queue == options_.full_queue;
  switch (full_phase_) {
    case FullPhase::FILL:
      return directed;
    case FullPhase::HOLD:
    case FullPhase::RESUME:
      return false;
    case FullPhase::OTHERS:
      return !directed;
    default:
      return true;
  }
}

void Bench::drive_desc() {
  if (desc_job_ == PHANTOM_JOB && !in_reset_) {
    top_->desc_valid_i = 1;
    top_->desc_i       = phantom_desc_;
    return;
  }
  if (!traffic_ || in_reset_) {
    top_->desc_valid_i = 0;
    top_->desc_i       = timing_rng_.next() & ((1ull << 35) - 1);
    return;
  }

  if (desc_job_ == NO_JOB && phantom_left_ > 0 && fault_rng_.below(256) == 0) {
    present_phantom();
    phantom_counted_ = true;
  }
  // a latency job due on the loop goes ahead of the random pick and the gap
  for (size_t i = 0; i < options_.latency_queues.size() && options_.latency_loop; ++i) {
    const int queue = options_.latency_queues[i];
    if (desc_job_ == NO_JOB && desc_eligible(queue)) desc_job_ = pending_[queue].front();
  }
  if (desc_job_ == NO_JOB && !(options_.gap > 0.0 && timing_rng_.uniform() < options_.gap)) {
    int eligible[MAX_QUEUES];
    int count = 0;
    for (int q = 0; q < options_.queues; ++q) {
      if (desc_eligible(q)) eligible[count++] = q;
    }
    if (count > 0) desc_job_ = pending_[eligible[timing_rng_.below(count)]].front();
  }

  if (desc_job_ == PHANTOM_JOB) {
    top_->desc_valid_i = 1;
    top_->desc_i       = phantom_desc_;
    return;
  }
  if (desc_job_ < 0) {
    top_->desc_valid_i = 0;
    top_->desc_i       = timing_rng_.next() & ((1ull << 35) - 1);
    return;
  }
  const Job& job = jobs_[desc_job_];
  uint64_t desc =
      static_cast<uint64_t>(job.queue) | (static_cast<uint64_t>(job.id) << 4) |
      (static_cast<uint64_t>(job.code_slot) << 20) | (static_cast<uint64_t>(job.sense) << 21) |
      (static_cast<uint64_t>(job.llr_tbl) << 24) | (static_cast<uint64_t>(job.iter_cap) << 27);
  top_->desc_valid_i = 1;
  top_->desc_i       = desc;
}

// A job has surely left its queue once its sense request or, for an invalid
// descriptor, its status has been seen, so the full bit needs eight others.
void Bench::sample_desc() {
  const uint32_t full_bits = top_->desc_full_o;
  for (int q = 0; q < options_.queues; ++q) {
    const int most = static_cast<int>(accepted_[q].size()) - left_queue_[q];
    if (((full_bits >> q) & 1) && most < QUEUE_DEPTH) {
      fail(nullptr, "queue " + std::to_string(q) + " shows full with at most " +
                        std::to_string(most) + " descriptors in it");
    }
  }

  if (desc_job_ == PHANTOM_JOB) {
    if (!top_->desc_ready_o) {
      fail(nullptr, "desc_ready_o low for a descriptor naming a queue at or above NUM_QUEUES");
      return;
    }
    if (phantom_counted_) {
      --phantom_left_;
      ++phantoms_sent_;
    }
    phantom_counted_ = false;
    err_expect_ |= ERR_QUEUE;
    err_possible_ |= ERR_QUEUE;
    desc_job_     = NO_JOB;
    return;
  }
  if (desc_job_ < 0) return;
  Job& job        = jobs_[desc_job_];
  const bool full = (static_cast<uint32_t>(top_->desc_full_o) >> job.queue) & 1;
  if (!top_->desc_ready_o) {
    if (!full)
      fail(nullptr,
           "desc_ready_o low for queue " + std::to_string(job.queue) + ", whose full bit is clear");
    return;
  }
  if (full) fail(&job, "descriptor accepted while its queue shows full");

  // descriptor checks are made at acceptance
  if (contract_checks() && !job.bad && !queue_enabled_[job.queue]) {
    job.bad        = true;
    job.bad_reason = REASON_DESC;
  }
  if (job.bad) {
    err_expect_ |= ERR_DESC;
    err_possible_ |= ERR_DESC;
  }
  job.accepted         = true;
  job.arrived_idle     = output_ptr_[job.queue] == accepted_[job.queue].size();
  job.seq              = next_seq_[job.queue];
  next_seq_[job.queue] = (next_seq_[job.queue] + 1) & 0xFF;
  job.accept_cycle     = cycle_;
  accepted_[job.queue].push_back(job.index);
  pending_[job.queue].pop_front();
  desc_job_ = -1;
  ++outstanding_[job.queue];
  if (!job.bad) ++waiting_[job.queue];
  if (full_phase_ == FullPhase::OTHERS && job.queue != options_.full_queue) ++full_others_;

  // every bulk context already holds a bulk job
  if (job.latency) {
    tokens_ok_[job.queue] = false;
    int bulk = 0;
    for (int c = 0; c < build_.num_ctx; ++c) bulk += ctx_job_[c] >= 0 && !jobs_[ctx_job_[c]].latency;
    job.contended = bulk == build_.num_ctx - 1;
  }
  if (job.latency && options_.latency_loop) loop_accepted(job);
}

// Directed case: sense requests are held, so queue full_queue fills to eight
// behind its first admitted job. A ninth descriptor for it is held on the
// port, other queues then flow while it stays full, and the ninth goes in once
// requests flow again and the queue drains. The queue stays enabled, because a
// descriptor accepted into a disabled queue completes ABORTED.
void Bench::full_queue_step() {
  if (full_phase_ == FullPhase::OFF || full_phase_ == FullPhase::DONE || in_reset_) return;
  const int q     = options_.full_queue;
  const bool full = (static_cast<uint32_t>(top_->desc_full_o) >> q) & 1;
  char text[160];

  switch (full_phase_) {
    case FullPhase::FILL:
      if (!full || desc_job_ >= 0) break;
      full_phase_ = FullPhase::HOLD;
      full_since_ = cycle_;
      desc_job_   = pending_[q].front();
      {
        BackgroundAccess access;
        access.addr = REG_QUEUE_LEVEL + 4 * q;
        access.done = [this, q](const ApbResult& result) {
          ++full_level_reads_;
          if (result.error || result.rdata != QUEUE_DEPTH) {
            char message[120];
            std::snprintf(message, sizeof message,
                          "QUEUE_LEVEL of full queue %d reads %u (pslverr %d), expected %d", q,
                          result.rdata, result.error, QUEUE_DEPTH);
            fail(nullptr, message);
          }
        };
        background_.push_back(std::move(access));
      }
      std::printf("qld_sim: cycle %llu: queue %d holds 8, ninth descriptor presented\n",
                  static_cast<unsigned long long>(cycle_), q);
      break;

    case FullPhase::HOLD:
    case FullPhase::OTHERS:
      if (!full) {
        std::snprintf(text, sizeof text,
                      "queue %d holds 8 descriptors, desc_full_o bit is clear", q);
        fail(nullptr, text);
        full_phase_ = FullPhase::DONE;
        break;
      }
      if (full_phase_ == FullPhase::HOLD) {
        if (cycle_ - full_since_ < FULL_HOLD_CYCLES) break;
        full_phase_  = FullPhase::OTHERS;
        desc_job_    = -1;
        full_others_ = 0;
        break;
      }
      {
        bool others_left = false;
        for (int other = 0; other < options_.queues; ++other)
          others_left = others_left || (other != q && !pending_[other].empty());
        if ((full_others_ < FULL_OTHERS && others_left) || desc_job_ >= 0) break;
      }
      std::printf("qld_sim: cycle %llu: %d descriptors of other queues taken, requests flow\n",
                  static_cast<unsigned long long>(cycle_), full_others_);
      full_phase_ = FullPhase::RESUME;
      desc_job_   = pending_[q].front();
      break;

    case FullPhase::RESUME:
      if (desc_job_ >= 0) break;
      full_phase_ = FullPhase::DONE;
      std::printf("qld_sim: cycle %llu: ninth descriptor of queue %d accepted\n",
                  static_cast<unsigned long long>(cycle_), q);
      if (full_level_reads_ != 1) fail(nullptr, "QUEUE_LEVEL of the full queue was not read");
      break;

    default:
      break;
  }
}

// -----------------------------------------------------------------------------
// Sense requests
// -----------------------------------------------------------------------------
void Bench::drive_sreq() {
  sreq_ready_ =
      traffic_ && !in_reset_ && !(options_.gap > 0.0 && timing_rng_.uniform() < options_.gap);
  if (full_phase_ == FullPhase::FILL || full_phase_ == FullPhase::HOLD ||
      full_phase_ == FullPhase::OTHERS) {
    sreq_ready_ = false;
  }
  top_->sreq_ready_i = sreq_ready_;
}

// Jobs of one queue are admitted in order, so a request must name the oldest
// accepted job of its queue that has not been requested yet.
void Bench::sample_sreq() {
  if (!top_->sreq_valid_o || !sreq_ready_) return;
  const uint64_t request = top_->sreq_o;
  const int cols         = request & 0xFF;
  const int latency      = (request >> 8) & 1;
  const int planes_m1    = (request >> 9) & 0x3;
  const int gen          = (request >> 11) & 0xF;
  const int ctx          = (request >> 15) & 0x7;
  const int queue        = (request >> 18) & 0xF;
  const int id           = (request >> 22) & 0xFFFF;
  char text[160];

  if (queue >= options_.queues) {
    std::snprintf(text, sizeof text, "sense request for unused queue %d (job 0x%04x)", queue, id);
    fail(nullptr, text);
    return;
  }
  // A job admitted before the abort cycle may raise its request as late as
  // that cycle, one admitted in it gets no request.
  size_t ptr = request_ptr_[queue];
  while (ptr < accepted_[queue].size()) {
    const Job& next = jobs_[accepted_[queue][ptr]];
    const bool admitted_at_abort =
        next.bad_reason == REASON_ABORT && sreq_since_ <= next.abort_cycle;
    if (!next.bad || admitted_at_abort) break;
    ++ptr;
  }
  if (ptr >= accepted_[queue].size()) {
    std::snprintf(text, sizeof text, "sense request for queue %d job 0x%04x, no accepted job waits",
                  queue, id);
    fail(nullptr, text);
    return;
  }
  request_ptr_[queue]   = ptr + 1;
  Job& job              = jobs_[accepted_[queue][ptr]];
  const qld::Code& code = codes_[job.code_slot];
  const bool was_waiting = !job.bad;
  job.requested         = true;
  job.ctx               = ctx;
  job.gen               = gen;
  job.request_cycle     = sreq_since_;
  ++left_queue_[queue];
  if (was_waiting) --waiting_[queue];

  // time at the head of its queue, waiting for a context
  const uint64_t enabled = enabled_at_[queue] == UINT64_MAX ? 0 : enabled_at_[queue];
  const uint64_t head    = std::max({job.accept_cycle, last_request_[queue], enabled});
  if (was_waiting && sreq_since_ >= head) {
    const uint64_t wait = sreq_since_ - head;
    wait_sum_[queue] += wait;
    ++wait_count_[queue];
    if (wait > longest_wait_[queue]) {
      longest_wait_[queue]     = wait;
      longest_wait_job_[queue] = job.index;
    }
  }
  last_request_[queue] = sreq_since_;

  // back in a context after an absence
  if (absent_since_[queue] != 0) {
    const uint64_t absence = sreq_since_ - std::min(sreq_since_, absent_since_[queue]);
    longest_absence_[queue] = std::max(longest_absence_[queue], absence);
    ++absences_[queue];
    absent_since_[queue] = 0;
  }

  // The class bit follows QUEUE_CFG, and near a class change either value
  // may be seen
  const bool class_ok = request_class_ok(queue, latency != 0);
  if (class_ok) {
    if ((latency != 0) != job.latency) ++changed_requests_;
    job.latency = latency != 0;
  }
  if (id != job.id || cols != code.cols || planes_m1 != job.sense || !class_ok) {
    std::snprintf(
        text, sizeof text,
        "sense request job 0x%04x cols %d planes_m1 %d latency %d, expected 0x%04x %d %d %d", id,
        cols, planes_m1, latency, job.id, code.cols, job.sense, is_latency(queue));
    fail(&job, text);
  }
  if (ctx >= build_.num_ctx) {
    std::snprintf(text, sizeof text, "sense request names context %d", ctx);
    fail(&job, text);
    return;
  }
  // The reserve holds for admissions from the cycle in which its write completes
  const bool top = ctx == build_.num_ctx - 1;
  if (!job.latency && top && reserve_bit_ && sreq_since_ > reserve_set_at_) {
    std::snprintf(text, sizeof text, "bulk job admitted to context %d, reserved for latency jobs",
                  ctx);
    fail(&job, text);
  }
  if (!job.latency && top && !reserve_bit_) ++top_bulk_jobs_;
  if (!job.latency && reserve_set_at_ > 0 && reserve_bit_ && sreq_since_ > reserve_set_at_) {
    ++bulk_after_set_;
  }
  if (ctx_job_[ctx] >= 0) {
    std::snprintf(text, sizeof text, "context %d admitted job %d before job %d sent its status",
                  ctx, job.index, ctx_job_[ctx]);
    fail(&job, text);
  }
  ctx_job_[ctx] = job.index;

  // shared contexts taken while both classes had descriptors waiting
  if (ctx < build_.num_ctx - 1) {
    bool latency_waits = false;
    bool bulk_waits    = false;
    for (int q = 0; q < options_.queues; ++q) {
      if (waiting_[q] > 0 && is_latency(q)) latency_waits = true;
      if (waiting_[q] > 0 && !is_latency(q) && enabled_at_[q] != UINT64_MAX) bulk_waits = true;
    }
    if (latency_waits && bulk_waits) {
      ++contested_;
      contested_bulk_ += !job.latency;
      if (job.latency && contested_latency_at_ == 0) contested_latency_at_ = sreq_since_;
    }
  }
  for (const Load& load : loads_) {
    if (load.ctx == ctx) {
      std::snprintf(text, sizeof text, "context %d requested again while job %d still streams", ctx,
                    load.job);
      fail(&job, text);
    }
  }
  if (options_.verbose) {
    std::printf("qld_sim: cycle %llu: request for job %d (queue %d, id 0x%04x), context %d, "
                "generation %d, planes %d, fault kind %d\n",
                static_cast<unsigned long long>(cycle_), job.index, queue, job.id, ctx, gen,
                job.sense + 1, job.fault);
  }

  // last_gen_ holds the previous generation plus one, 0 before the first load
  if (last_gen_[ctx] == gen + 1) {
    std::snprintf(text, sizeof text, "context %d reuses generation %d of its previous load", ctx,
                  gen);
    fail(&job, text);
  }
  last_gen_[ctx] = gen + 1;

  Load load;
  load.job     = job.index;
  load.ctx     = ctx;
  load.gen     = gen;
  load.planes  = job.sense + 1;
  load.cols    = code.cols;
  load.latency = job.latency;
  plan_load(load, job);
  if (load.plan.empty()) return;
  loads_.push_back(load);
  loads_max_ = std::max(loads_max_, loads_.size());
}

// -----------------------------------------------------------------------------
// Sense beats
// -----------------------------------------------------------------------------
// A pending latency-class load starts at the next segment boundary. Other
// loads take turns at random, so their segments interleave. Stray beats go
// out alone as one-beat segments between the segments of loads.
void Bench::start_segment() {
  std::vector<int> ready;
  for (size_t i = 0; i < loads_.size(); ++i) {
    if (!load_paused(loads_[i])) ready.push_back(static_cast<int>(i));
  }
  if (ready.empty()) return;
  int pick = -1;
  for (size_t i = 0; i < ready.size() && pick < 0 && !options_.latency_interleave; ++i) {
    if (loads_[ready[i]].latency) pick = ready[i];
  }
  if (pick < 0) pick = ready[timing_rng_.below(static_cast<uint32_t>(ready.size()))];
  Load& load = loads_[pick];
  int length =
      timing_rng_.below(2) ? SEG_BEATS : 1 + static_cast<int>(timing_rng_.below(SEG_BEATS));

  // a segment never crosses the end of a plane
  int in_plane      = 0;
  const int plane   = load.plan[load.next].plane;
  for (size_t i = load.next; i < load.plan.size() && load.plan[i].plane == plane; ++i) ++in_plane;
  if (load.next >= load.long_from && in_plane > SEG_BEATS) {
    length         = SEG_BEATS + 1 + static_cast<int>(fault_rng_.below(8));
    load.long_from = SIZE_MAX;
  }

  // single beats past the pause point, so the pause can start at any beat
  if (load.latency && options_.pause_beat > 0 && load.plane_now() == 0 &&
      load.beat_now() >= options_.pause_beat) {
    length = 1;
  }
  seg_load_ = pick;
  seg_left_ = std::min(length, in_plane);
}

void Bench::send_plan_beat(const qld::SenseFrame* frame, uint16_t id, const BeatPlan& beat,
                           int ctx, int gen, bool last) {
  const int z       = build_.z;
  const size_t base = static_cast<size_t>(beat.beat) * z;

  // bits Z and up carry noise, the block must ignore them
  for (int w = 0; w < AXIS_WORDS; ++w) {
    uint32_t word = random_word();
    for (int j = 0; j < 32 && frame; ++j) {
      int bit = 32 * w + j;
      if (bit >= z) break;
      const uint32_t value = frame->planes[beat.plane][base + bit] & 1;
      word                 = (word & ~(1u << j)) | (value << j);
    }
    top_->s_axis_tdata_i[w] = word;
  }
  top_->s_axis_tuser_i =
      static_cast<uint64_t>(beat.beat) | (static_cast<uint64_t>(beat.plane_field & 3) << 8) |
      (static_cast<uint64_t>(gen) << 10) | (static_cast<uint64_t>(ctx) << 14) |
      (static_cast<uint64_t>(id) << 17);
  top_->s_axis_tlast_i  = last;
  top_->s_axis_tvalid_i = 1;
}

void Bench::drive_sense() {
  if (in_reset_) {
    top_->s_axis_tvalid_i = 0;
    return;
  }
  if (beat_held_) return;

  // stray beats only between segments, also before traffic starts
  if (seg_load_ < 0) {
    while (!strays_.empty() && !stray_still_stale(strays_.front())) strays_.pop_front();
    if (!strays_.empty()) {
      const StrayBeat& stray = strays_.front();
      const qld::SenseFrame* frame = stray.job >= 0 ? &jobs_[stray.job].frame : nullptr;
      send_plan_beat(frame, stray.id, stray.beat, stray.ctx, stray.gen, true);
      seg_stray_ = true;
      beat_held_ = true;
      return;
    }
  }
  if (!traffic_) {
    top_->s_axis_tvalid_i = 0;
    return;
  }

  double gap = options_.gap;
  if (seg_load_ >= 0) gap = queue_gap(jobs_[loads_[seg_load_].job].queue);
  bool idle = gap > 0.0 && timing_rng_.uniform() < gap;
  if (!idle && seg_load_ < 0 && !loads_.empty()) start_segment();
  if (idle || seg_load_ < 0) {
    top_->s_axis_tvalid_i = 0;
    top_->s_axis_tlast_i  = timing_rng_.below(2);
    top_->s_axis_tuser_i  = timing_rng_.next() & ((1ull << 33) - 1);
    for (int w = 0; w < AXIS_WORDS; ++w) top_->s_axis_tdata_i[w] = random_word();
    return;
  }

  const Load& load     = loads_[seg_load_];
  const BeatPlan& beat = load.plan[load.next];
  bool last            = seg_left_ == 1;
  if (beat.tlast >= 0) last = beat.tlast != 0;
  send_plan_beat(&jobs_[load.job].frame, jobs_[load.job].id, beat, load.ctx, load.gen, last);
  beat_held_ = true;
}

void Bench::sample_sense() {
  if (!beat_held_ || !top_->s_axis_tready_o) return;
  beat_held_ = false;
  if (seg_stray_) {
    seg_stray_ = false;
    strays_.pop_front();
    ++stray_sent_;
    err_expect_ |= ERR_STRAY;
    err_possible_ |= ERR_STRAY;
    return;
  }

  // an early TLAST ends the segment where it stands
  Load& load           = loads_[seg_load_];
  const BeatPlan& beat = load.plan[load.next];
  ++jobs_[load.job].beats_sent;
  ++load.next;
  --seg_left_;
  if (beat.tlast == 1) seg_left_ = 0;
  if (seg_left_ == 0) {
    if (load.next == load.plan.size()) loads_.erase(loads_.begin() + seg_load_);
    seg_load_ = -1;
  }
}

// -----------------------------------------------------------------------------
// Output sink
// -----------------------------------------------------------------------------
void Bench::drive_sink() {
  bool ready = !in_reset_;
  if (bp_left_ > 0) {
    --bp_left_;
    ready = false;
  } else if (options_.bp > 0.0 && timing_rng_.uniform() < bp_start_) {
    int length = options_.bp_burst == 1
                     ? 1
                     : 1 + static_cast<int>(timing_rng_.below(2 * options_.bp_burst - 1));
    bp_left_   = length - 1;
    ready      = false;
  }
  top_->m_axis_tready_i = ready;
}

void Bench::sample_sink() {
  if (!top_->m_axis_tvalid_o) return;

  const OutUser user = out_user(top_->m_axis_tuser_o);
  const int beat     = user.beat;
  const bool status  = user.status;
  const int queue    = user.queue;
  const int id       = user.id;

  // first cycle a job's output and its status beat show
  if (queue < options_.queues && output_ptr_[queue] < accepted_[queue].size()) {
    Job& job = jobs_[accepted_[queue][output_ptr_[queue]]];
    if (job.id == id && job.presented_cycle == UINT64_MAX) job.presented_cycle = cycle_;
    if (job.id == id && status && job.status_cycle == UINT64_MAX) job.status_cycle = cycle_;
  }

  if (!top_->m_axis_tready_i) return;
  const bool last = top_->m_axis_tlast_o != 0;
  std::array<uint32_t, AXIS_WORDS> data{};
  for (int w = 0; w < AXIS_WORDS; ++w) data[w] = top_->m_axis_tdata_o[w];
  char text[200];

  // segment framing
  if (seg_open_ && (queue != seg_queue_ || id != seg_job_)) {
    std::snprintf(text, sizeof text,
                  "output segment of queue %d job 0x%04x has a beat of queue %d job 0x%04x",
                  seg_queue_, seg_job_, queue, id);
    fail(nullptr, text);
    seg_len_ = 0;
  }
  if (!seg_open_) {
    if (prev_unfinished_ && (queue != prev_queue_ || id != prev_job_)) ++interleaved_;
    seg_open_  = true;
    seg_queue_ = queue;
    seg_job_   = id;
    seg_len_   = 0;
  }
  if (++seg_len_ == SEG_BEATS + 1) fail(nullptr, "output segment longer than 16 beats");
  if (last) {
    seg_open_        = false;
    prev_unfinished_ = !status;
    prev_queue_      = queue;
    prev_job_        = id;
  }
  if (status && !last) fail(nullptr, "status beat without m_axis_tlast_o");

  // packets of one queue leave in acceptance order, one at a time
  if (queue >= options_.queues) {
    std::snprintf(text, sizeof text, "output beat for unused queue %d", queue);
    fail(nullptr, text);
    return;
  }
  if (output_ptr_[queue] >= accepted_[queue].size()) {
    std::snprintf(text, sizeof text, "output beat for queue %d job 0x%04x, no job outstanding",
                  queue, id);
    fail(nullptr, text);
    return;
  }
  Job& job = jobs_[accepted_[queue][output_ptr_[queue]]];
  if (id != job.id) {
    std::snprintf(text, sizeof text, "output beat carries job 0x%04x, queue order expects 0x%04x",
                  id, job.id);
    fail(&job, text);
  }

  if (status) {
    ++output_ptr_[queue];
    if (beat != 0) fail(&job, "status beat has a nonzero beat field");
    finish_job(job, std::vector<uint32_t>(data.begin(), data.end()));
    return;
  }

  // data beat, allowed only where the outcome may be the model's
  const bool want_data = !job.bad && job.fault == FAULT_NONE &&
                         job.expect.result == qld::RES_CORRECTED &&
                         (job.abort_cycle == 0 || job.abort_class >= ABORT_DECODING);
  const int cols       = out_cols(job);
  const int column     = job.out_beats++;
  if (!want_data) {
    if (column == 0) fail(&job, "data beat for a job the model does not correct");
    return;
  }
  if (beat != column || column >= cols) {
    std::snprintf(text, sizeof text, "data beat for column %d, expected column %d of %d", beat,
                  column, cols);
    fail(&job, text);
    return;
  }
  const int z       = build_.z;
  const size_t base = static_cast<size_t>(column) * z;
  int wrong         = 0;
  int first         = -1;
  for (int bit = 0; bit < AXIS_BITS; ++bit) {
    int got  = (data[bit / 32] >> (bit % 32)) & 1;
    int want = bit < z ? job.expect.hd[base + bit] & 1 : 0;
    if (got != want) {
      ++wrong;
      if (first < 0) first = bit;
    }
  }
  if (options_.full_out) {
    if (job.out_bits.empty())
      job.out_bits.assign(static_cast<size_t>(codes_[job.code_slot].n()), 0);
    for (int bit = 0; bit < z; ++bit) job.out_bits[base + bit] = (data[bit / 32] >> (bit % 32)) & 1;
  }
  if (wrong > 0) {
    if (job.data_errors == 0) {
      std::snprintf(text, sizeof text, "data beat for column %d has %d wrong bits, first bit %d",
                    column, wrong, first);
      fail(&job, text);
    }
    ++job.data_errors;
  }
}

void Bench::finish_job(Job& job, const std::vector<uint32_t>& record) {
  std::array<uint32_t, AXIS_WORDS> words{};
  std::copy(record.begin(), record.end(), words.begin());
  const uint32_t id    = field(words, 0, 16);
  const int queue      = static_cast<int>(field(words, 16, 4));
  const int result     = static_cast<int>(field(words, 20, 2));
  const int reason     = static_cast<int>(field(words, 22, 3));
  const int iterations = static_cast<int>(field(words, 25, 8));
  const int flips      = static_cast<int>(field(words, 33, 16));
  const int syn_weight = static_cast<int>(field(words, 49, 16));
  const int seq        = static_cast<int>(field(words, 65, 8));
  char text[240];

  if (!job.requested) ++left_queue_[job.queue];
  job.done       = true;
  job.done_cycle = cycle_;
  --outstanding_[job.queue];
  if (job.requested && job.ctx >= 0 && job.ctx < build_.num_ctx && ctx_job_[job.ctx] == job.index) {
    ctx_job_[job.ctx] = -1;
    if (job.ctx == build_.num_ctx - 1) top_free_since_ = cycle_;

    // a backlogged queue left with no context starts an absence
    bool holds = false;
    for (int c = 0; c < build_.num_ctx; ++c) {
      holds = holds || (ctx_job_[c] >= 0 && jobs_[ctx_job_[c]].queue == job.queue);
    }
    if (!holds && waiting_[job.queue] > 0 && absent_since_[job.queue] == 0) {
      absent_since_[job.queue] = cycle_;
    }
  }
  if (options_.closed_loop >= 0) {
    release_[job.queue] = cycle_ + static_cast<uint64_t>(options_.closed_loop);
  }
  if (options_.latency_gap_max > 0 && job.latency) {
    const uint32_t span = static_cast<uint32_t>(options_.latency_gap_max - options_.latency_gap_min);
    release_[job.queue] = cycle_ + options_.latency_gap_min + timing_rng_.below(span + 1);
    if (options_.latency_sweep_step > 0) {
      const uint64_t phase = static_cast<uint64_t>(sweep_index_++) *
                             static_cast<uint64_t>(options_.latency_sweep_step) %
                             static_cast<uint64_t>(options_.latency_sweep_span);
      release_[job.queue] = cycle_ + options_.latency_gap_min + phase;
    }
  }
  job.result     = result;
  job.iterations = iterations;
  code_last_record_[job.code_slot & 1] = cycle_;
  ++completed_;
  last_completion_ = cycle_;

  // record framing
  bool upper_clear = (words[2] >> (STATUS_BITS - 64)) == 0;
  for (int w = 3; w < AXIS_WORDS; ++w) upper_clear = upper_clear && words[w] == 0;
  if (!upper_clear) fail(&job, "status beat has bits set above the record");
  if (id != job.id || queue != job.queue || seq != job.seq) {
    std::snprintf(text, sizeof text, "status names job 0x%04x queue %d seq %d", id, queue, seq);
    fail(&job, text);
  }

  check_outcome(job, result, reason, iterations, flips, syn_weight);
  const int cols = out_cols(job);

  // rules that hold whatever the model says
  if (result == qld::RES_CORRECTED && syn_weight != 0)
    fail(&job, "CORRECTED with a nonzero syndrome weight");
  if (!job.bad && result != qld::RES_ABORTED && iterations > job.iter_cap) {
    fail(&job, "iterations past the job's cap");
  }
  if (result == qld::RES_UNCORRECTABLE && iterations != job.iter_cap) {
    fail(&job, "UNCORRECTABLE before the iteration cap");
  }
  if (options_.error_free && !job.bad && result != qld::RES_ABORTED &&
      (result != qld::RES_CORRECTED || iterations != 0 || flips != 0)) {
    fail(&job, "error-free frame did not end CORRECTED after pass 0 with no flips");
  }
  if (options_.full_out && result == qld::RES_CORRECTED && job.out_beats == cols &&
      !job.out_bits.empty()) {
    check_output_codeword(job, static_cast<uint64_t>(flips));
  }
  job.out_bits.clear();
  job.out_bits.shrink_to_fit();

  // stale beats of the finished load, and a retry with the same job ID
  if (job.requested && job.leftover.empty() && options_.stale > 0.0 &&
      fault_rng_.uniform() < options_.stale) {
    const int planes = job.sense + 1;
    const int cols   = codes_[job.code_slot].cols;
    for (int i = 0; i < STALE_BEATS; ++i) {
      StrayBeat stray;
      stray.job               = job.index;
      stray.id                = job.id;
      stray.ctx               = job.ctx;
      stray.gen               = job.gen;
      stray.beat.plane        = static_cast<int>(fault_rng_.below(planes));
      stray.beat.plane_field  = stray.beat.plane;
      stray.beat.beat         = static_cast<int>(fault_rng_.below(cols));
      if (build_.num_ctx < 8 && fault_rng_.below(4) == 0) {
        stray.ctx = build_.num_ctx + static_cast<int>(fault_rng_.below(8 - build_.num_ctx));
      }
      strays_.push_back(stray);
    }
  }
  for (size_t i = 0; i < job.leftover.size() && i < STALE_BEATS; ++i) {
    StrayBeat stray;
    stray.job  = job.index;
    stray.id   = job.id;
    stray.ctx  = job.ctx;
    stray.gen  = job.gen;
    stray.beat = job.leftover[i];
    strays_.push_back(stray);
  }
  job.leftover.clear();
  const bool retried = !job.bad || job.bad_reason == REASON_ABORT;
  if (options_.retry && result == qld::RES_ABORTED && retried && job.retry_of < 0) {
    retry_job(job);
  }

  if (options_.verbose) {
    std::printf(
        "qld_sim: job %d queue %d id 0x%04x seq %d %s iterations %d flips %d syn %d "
        "cycles %llu%s\n",
        job.index, job.queue, job.id, job.seq, result_name(result), iterations, flips, syn_weight,
        static_cast<unsigned long long>(job.done_cycle - job.accept_cycle),
        job.failed ? " FAILED" : "");
  }
}

// Recomputed from the output bits alone, without the model
void Bench::check_output_codeword(Job& job, uint64_t flips) {
  const qld::Code& code = codes_[job.code_slot];
  int weight            = own_syndrome_weight(code, job.out_bits);
  uint64_t own_flips    = 0;
  for (int i = 0; i < code.n(); ++i)
    own_flips += (job.out_bits[i] & 1) != (job.frame.planes[0][i] & 1);
  char text[128];
  if (weight != 0) {
    std::snprintf(text, sizeof text, "full syndrome of the CORRECTED output has weight %d", weight);
    fail(&job, text);
  }
  if (own_flips != flips) {
    std::snprintf(
        text, sizeof text, "output differs from the hard read in %llu bits, status says %llu",
        static_cast<unsigned long long>(own_flips), static_cast<unsigned long long>(flips));
    fail(&job, text);
  }
}

}  // namespace tb
