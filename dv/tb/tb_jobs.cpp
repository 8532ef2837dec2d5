// =============================================================================
// tb_jobs.cpp : codes, channel frames and expected results
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <stdexcept>

#include "tb_bench.h"

namespace tb {

namespace {

double q_function(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

// Noise sigma of a +1/-1 channel whose hard read has the given error rate
double sigma_for_rber(double rber) {
  double low  = 0.0;
  double high = 40.0;
  for (int i = 0; i < 200; ++i) {
    double mid = 0.5 * (low + high);
    if (q_function(mid) > rber) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return 1.0 / (0.5 * (low + high));
}

double normal(qld::Rng& rng) {
  double u1 = rng.uniform();
  double u2 = rng.uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

}  // namespace

// -----------------------------------------------------------------------------
// Codes
// -----------------------------------------------------------------------------
bool Bench::load_codes() {
  std::vector<std::string> names{options_.code};
  if (!options_.code2.empty()) names.push_back(options_.code2);
  try {
    codes_.reserve(names.size());
    for (const std::string& name : names) codes_.push_back(qld::load_code(name));
    for (const qld::Code& code : codes_) {
      encoders_.push_back(std::make_unique<qld::Encoder>(code));
      code_slots_.push_back(qld::compile_code(code).slots());
    }
  } catch (const std::exception& error) {
    std::printf("qld_sim: error: %s\n", error.what());
    return false;
  }
  return true;
}

int Bench::own_syndrome_weight(const qld::Code& code, const std::vector<uint8_t>& bits) const {
  const int z = code.z;
  std::vector<uint8_t> checks(static_cast<size_t>(code.rows) * z, 0);
  for (const qld::Circulant& circ : code.circs) {
    for (int i = 0; i < z; ++i) {
      checks[circ.row * z + i] ^= bits[circ.col * z + (i + circ.shift) % z] & 1;
    }
  }
  int weight = 0;
  for (uint8_t check : checks) weight += check;
  return weight;
}

// -----------------------------------------------------------------------------
// Channel
// -----------------------------------------------------------------------------
// Soft planes mark cells read close to the threshold. Plane k is set when the
// cell voltage is within 0.4 k sigma of it, so the count of set soft planes
// grows as the read gets less reliable.
qld::SenseFrame Bench::channel(const qld::Code& code, const std::vector<uint8_t>& codeword,
                               int sense, double rber, qld::Rng& rng) const {
  qld::SenseFrame frame;
  frame.num_planes = sense + 1;
  const size_t n   = codeword.size();

  if (sense == qld::SENSE_HARD) {
    if (rber > 0.0) {
      frame            = qld::hard_read(code, codeword, rber, rng);
      frame.num_planes = 1;
    } else {
      frame.planes[0] = codeword;
    }
    return frame;
  }

  for (int plane = 0; plane <= sense; ++plane) frame.planes[plane].assign(n, 0);
  const double sigma = rber > 0.0 ? sigma_for_rber(rber) : 0.0;
  for (size_t i = 0; i < n; ++i) {
    double level = codeword[i] ? -1.0 : 1.0;
    if (sigma > 0.0) level += sigma * normal(rng);
    frame.planes[0][i] = level < 0.0;
    for (int plane = 1; plane <= sense; ++plane) {
      frame.planes[plane][i] = std::fabs(level) < 0.4 * plane * sigma;
    }
  }
  return frame;
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
void Bench::make_jobs() {
  qld::Rng rng(options_.seed);

  // LLR tables beyond the first are random but keep the sign rule
  tables_.push_back(options_.llr);
  for (int t = 1; t < options_.tables; ++t) {
    std::array<int, 8> table{};
    table[0] = 1 + static_cast<int>(rng.below(7));
    table[4] = -1 - static_cast<int>(rng.below(8));
    for (int e = 1; e < 4; ++e) {
      table[e]     = std::max(0, table[e - 1] - static_cast<int>(rng.below(3)));
      table[4 + e] = std::min(-1, table[3 + e] + static_cast<int>(rng.below(3)));
    }
    tables_.push_back(table);
  }

  // Jobs go round robin over the queues that still have jobs to give
  std::vector<int> order;
  if (options_.queue_jobs.empty()) {
    for (int i = 0; i < options_.frames; ++i) order.push_back(i % options_.queues);
  } else {
    std::vector<int> left = options_.queue_jobs;
    while (static_cast<int>(order.size()) < options_.frames) {
      for (int q = 0; q < options_.queues; ++q) {
        if (left[q] > 0) {
          order.push_back(q);
          --left[q];
        }
      }
    }
  }

  // room for retries, so references to jobs stay valid
  jobs_.reserve(2 * static_cast<size_t>(options_.frames) + 16);
  jobs_.resize(options_.frames);
  size_t faults_drawn = 0;
  for (int i = 0; i < options_.frames; ++i) {
    Job& job      = jobs_[i];
    job.index     = i;
    job.queue     = order[i];
    job.latency   = is_latency(job.queue);
    job.id        = static_cast<uint16_t>(rng.below(65536));
    job.code_slot = codes_.size() > 1 ? static_cast<int>(rng.below(2)) : 0;
    job.sense     = options_.sense == SENSE_MIX ? static_cast<int>(rng.below(4)) : options_.sense;
    if (!options_.queue_sense.empty()) {
      const int sense = options_.queue_sense[job.queue];
      job.sense       = sense < 0 ? static_cast<int>(rng.below(4)) : sense;
    }
    job.llr_tbl   = static_cast<int>(rng.below(options_.tables));
    job.iter_cap  = queue_cap(job.queue);
    job.rber      = queue_rber(job.queue);

    // invalid sense mode, or the disabled code slot when only one is in use
    if (options_.bad_desc > 0.0 && rng.uniform() < options_.bad_desc) {
      job.bad = true;
      if (codes_.size() == 1 && rng.below(2)) {
        job.code_slot = 1;
      } else {
        job.sense = 4 + static_cast<int>(rng.below(4));
      }
      job.invalid = true;
      continue;
    }

    const qld::Code& code = codes_[job.code_slot];
    std::vector<uint8_t> info(code.k());
    for (auto& bit : info) bit = static_cast<uint8_t>(rng.below(2));
    job.codeword = encoders_[job.code_slot]->encode(info);
    if (own_syndrome_weight(code, job.codeword) != 0) {
      fail(&job, "model: encoder output is not a codeword");
    }

    job.frame = channel(code, job.codeword, job.sense, job.rber, rng);
    expect_job(job);

    // Sense faults draw from their own stream, so other runs keep their jobs.
    // Kinds take turns, so a short run still has every kind.
    if (options_.faults != 0 && fault_rng_.uniform() < options_.fault_rate) {
      std::vector<int> kinds;
      for (int kind = 1; kind < FAULT_KINDS; ++kind) {
        if ((options_.faults >> kind) & 1) kinds.push_back(kind);
      }
      job.fault = kinds[faults_drawn++ % kinds.size()];
    }
  }
  if (options_.bad_queue > 0) phantom_left_ = options_.bad_queue;
}

// Independent checks of the expected result against the definitions of the
// interface, so a model fault cannot pass silently.
void Bench::check_model(Job& job) {
  const qld::Code& code           = codes_[job.code_slot];
  const qld::DecodeResult& expect = job.expect;
  if (static_cast<int>(expect.hd.size()) != code.n()) {
    fail(&job, "model: hard decisions have the wrong length");
    return;
  }
  int weight = own_syndrome_weight(code, expect.hd);
  int flips  = 0;
  for (int i = 0; i < code.n(); ++i) flips += (expect.hd[i] & 1) != (job.frame.planes[0][i] & 1);
  char text[160];
  if (weight != expect.syn_weight) {
    std::snprintf(text, sizeof text, "model: syndrome weight %d, recomputed %d", expect.syn_weight,
                  weight);
    fail(&job, text);
  }
  if (flips != expect.flips) {
    std::snprintf(text, sizeof text, "model: flips %d, recomputed %d", expect.flips, flips);
    fail(&job, text);
  }
  bool corrected = expect.result == qld::RES_CORRECTED;
  if (corrected != (weight == 0)) fail(&job, "model: result disagrees with the syndrome weight");
  if (expect.iterations > job.iter_cap) fail(&job, "model: iterations past the cap");
  if (expect.result == qld::RES_UNCORRECTABLE && expect.iterations != job.iter_cap) {
    fail(&job, "model: uncorrectable before the cap");
  }
  if (options_.error_free && (!corrected || expect.iterations != 0)) {
    fail(&job, "model: error-free frame did not stop after pass 0");
  }
}

double Bench::queue_rber(int queue) const {
  if (options_.error_free) return 0.0;
  return options_.queue_rber.empty() ? options_.rber : options_.queue_rber[queue];
}

int Bench::queue_cap(int queue) const {
  return options_.queue_cap.empty() ? options_.iter_cap : options_.queue_cap[queue];
}

double Bench::queue_gap(int queue) const {
  return options_.queue_gap.empty() ? options_.gap : options_.queue_gap[queue];
}

// Class as last written to QUEUE_CFG, so it follows class changes
bool Bench::is_latency(int queue) const { return latency_now_[queue]; }

int Bench::out_cols(const Job& job) const {
  const qld::Code& code = codes_[job.code_slot];
  return options_.full_out ? code.cols : code.data_cols;
}

uint32_t Bench::llr_word(int table) const {
  uint32_t word = 0;
  for (int e = 0; e < 8; ++e) word |= (static_cast<uint32_t>(tables_[table][e]) & 0xF) << (4 * e);
  return word;
}

}  // namespace tb
