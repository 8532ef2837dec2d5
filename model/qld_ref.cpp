// =============================================================================
// qld_ref.cpp : reference decoder command line and FER sweeps
// =============================================================================

#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <stdexcept>
#include <string>
#include <thread>
#include <vector>

#include "qld_model.h"
#include "qld_ref_args.h"
#include "../sw/qld_regs.h"

namespace qld {
int share_main(int argc, char** argv);
}

namespace {

using qld::Code;
using qld::DecodeConfig;
using qld::DecodeResult;
using qld::Frame;
using qld::kSenseNames;
using qld::make_frame;
using qld::option_value;
using qld::parse_long;
using qld::parse_rate;
using qld::parse_sense;
using qld::UsageError;

constexpr double kTargetFer = 1e-2;
constexpr std::array<int, 8> kSoftTable{{1, 2, 4, 7, -1, -2, -4, -7}};

std::string usage() {
  const DecodeConfig defaults;
  std::string table;
  std::string soft_table;
  for (int e = 0; e < 8; ++e) {
    table += (e ? "," : "") + std::to_string(defaults.llr_table[e]);
    soft_table += (e ? "," : "") + std::to_string(kSoftTable[e]);
  }
  return "usage: qld_ref decode|fer|sense|table|vectors --code NAME [options]\n"
         "       qld_ref share [options] (qld_ref share --help for its options)\n"
         "  decode                           decode one frame and print its pass trace\n"
         "  fer                              frame error rate over an RBER range\n"
         "  sense                            write frames of sense data to stdout\n"
         "  table                            print the code table as written over APB\n"
         "  vectors                          write gate-level test vectors to --out\n"
         "  --sense hard|soft1|soft2|soft3   sense mode (hard)\n"
         "  --rber A | A:B                   raw bit error rate, or a range\n"
         "  --points N                       points across a range, evenly spaced (5)\n"
         "  --frames N                       frames per point (2000)\n"
         "  --frame N                        frame index for decode, first frame for sense (0)\n"
         "  --seed N                         seed (1)\n"
         "  --iter-cap N                     last pass index (" + std::to_string(defaults.iter_cap) + ")\n"
         "  --stall-passes N                 stall limit, 0 disables (0)\n"
         "  --msg-w N                        message width, 4 to 6 (" + std::to_string(defaults.msg_w) + ")\n"
         "  --offset N                       offset O (" + std::to_string(defaults.offset) + ")\n"
         "  --limit N                        v2c limit L (2^(msg_w-1) - 1)\n"
         "  --llr e0,...,e7                  LLR table (hard " + table + ", soft " + soft_table + ")\n"
         "  --threads N                      worker threads for fer (all cores)\n"
         "  --max-rows N                     MAX_ROWS of the build for table and vectors (20)\n"
         "  --out DIR                        folder for vectors\n"
         "  --job SENSE:RBER:CAP:QUEUE       one job of vectors, repeated for more\n"
         "  --latency Q                      queue Q is latency class in vectors\n";
}

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
struct VectorJob {
  int sense = qld::SENSE_HARD;
  double rber = 0.0;
  int iter_cap = 0;
  int queue = 0;
};

struct Options {
  std::string command;
  std::string code;
  int sense = qld::SENSE_HARD;
  double rber_low = 0.0;
  double rber_high = 0.0;
  bool have_rber = false;
  bool range = false;
  int points = 0;
  long frames = 2000;
  long frame = 0;
  uint64_t seed = 1;
  int threads = 0;
  int max_rows = 20;
  bool have_limit = false;
  bool have_table = false;
  DecodeConfig config;
  std::string out;
  std::vector<VectorJob> jobs;
  int latency_queue = -1;
};

// SENSE:RBER:CAP:QUEUE, for example soft2:3e-2:8:1
VectorJob parse_job(const std::string& text) {
  std::vector<std::string> fields;
  std::stringstream list(text);
  std::string field;
  while (std::getline(list, field, ':')) fields.push_back(field);
  if (fields.size() != 4) throw UsageError("--job takes SENSE:RBER:CAP:QUEUE");

  VectorJob job;
  const auto name = std::find(std::begin(kSenseNames), std::end(kSenseNames), fields[0]);
  if (name == std::end(kSenseNames)) throw UsageError("--job sense must be hard, soft1, soft2 or soft3");
  job.sense = static_cast<int>(name - std::begin(kSenseNames));
  job.rber = parse_rate(fields[1]);
  job.iter_cap = static_cast<int>(parse_long("--job cap", fields[2], 0, 255));
  job.queue = static_cast<int>(parse_long("--job queue", fields[3], 0, 15));
  return job;
}

Options parse_options(int argc, char** argv) {
  if (argc < 2) throw UsageError("no command");
  Options options;
  options.command = argv[1];
  if (options.command != "decode" && options.command != "fer" && options.command != "sense" &&
      options.command != "table" && options.command != "vectors") {
    throw UsageError("unknown command " + options.command);
  }

  for (int i = 2; i < argc; ++i) {
    std::string option = argv[i];
    const std::string value = option_value(option, argc, argv, i);

    if (option == "--code") {
      options.code = value;
    } else if (option == "--sense") {
      options.sense = parse_sense(value);
    } else if (option == "--rber") {
      const size_t colon = value.find(':');
      options.have_rber = true;
      options.range = colon != std::string::npos;
      options.rber_low = parse_rate(value.substr(0, colon));
      options.rber_high = options.range ? parse_rate(value.substr(colon + 1)) : options.rber_low;
      if (options.rber_high < options.rber_low) throw UsageError("--rber range must rise");
    } else if (option == "--points") {
      options.points = static_cast<int>(parse_long(option, value, 1, 1000));
    } else if (option == "--frames") {
      options.frames = parse_long(option, value, 1, 1000000000L);
    } else if (option == "--frame") {
      options.frame = parse_long(option, value, 0, 1000000000L);
    } else if (option == "--seed") {
      options.seed = static_cast<uint64_t>(parse_long(option, value, 0, 0x7FFFFFFFFFFFFFFFL));
    } else if (option == "--iter-cap") {
      options.config.iter_cap = static_cast<int>(parse_long(option, value, 0, 255));
    } else if (option == "--stall-passes") {
      options.config.stall_passes = static_cast<int>(parse_long(option, value, 0, 255));
    } else if (option == "--msg-w") {
      options.config.msg_w = static_cast<int>(parse_long(option, value, 4, 6));
    } else if (option == "--offset") {
      options.config.offset = static_cast<int>(parse_long(option, value, 0, 31));
    } else if (option == "--limit") {
      options.config.limit = static_cast<int>(parse_long(option, value, 0, 31));
      options.have_limit = true;
    } else if (option == "--llr") {
      std::stringstream list(value);
      std::string entry;
      int count = 0;
      while (std::getline(list, entry, ',')) {
        if (count == 8) throw UsageError("--llr takes eight entries");
        options.config.llr_table[count++] = static_cast<int>(parse_long(option, entry, -8, 7));
      }
      if (count != 8) throw UsageError("--llr takes eight entries");
      options.have_table = true;
    } else if (option == "--threads") {
      options.threads = static_cast<int>(parse_long(option, value, 1, 256));
    } else if (option == "--max-rows") {
      options.max_rows = static_cast<int>(parse_long(option, value, 1, 20));
    } else if (option == "--out") {
      options.out = value;
    } else if (option == "--job") {
      options.jobs.push_back(parse_job(value));
    } else if (option == "--latency") {
      options.latency_queue = static_cast<int>(parse_long(option, value, 0, 15));
    } else {
      throw UsageError("unknown option " + option);
    }
  }

  // Cross checks
  if (options.code.empty()) throw UsageError("--code is required");
  if (options.command == "table") return options;
  const int max_magnitude = (1 << (options.config.msg_w - 1)) - 1;
  if (options.command == "vectors") {
    if (options.out.empty()) throw UsageError("vectors needs --out");
    if (options.jobs.empty()) throw UsageError("vectors needs at least one --job");
    if (!options.have_limit) options.config.limit = max_magnitude;
    if (options.config.offset > max_magnitude || options.config.limit > max_magnitude) {
      throw UsageError("--offset and --limit must not exceed " + std::to_string(max_magnitude));
    }
    return options;
  }
  if (!options.have_rber) throw UsageError("--rber is required");
  if (!options.have_limit) options.config.limit = max_magnitude;
  if (!options.have_table && options.sense != qld::SENSE_HARD) options.config.llr_table = kSoftTable;
  if (options.config.offset > max_magnitude || options.config.limit > max_magnitude) {
    throw UsageError("--offset and --limit must not exceed " + std::to_string(max_magnitude));
  }
  if (options.points == 0) options.points = options.range ? 5 : 1;
  if (!options.range && options.points != 1) throw UsageError("--points needs an RBER range");
  if (options.range && options.points < 2) throw UsageError("an RBER range needs two or more points");
  if (options.command != "fer" && options.range) throw UsageError(options.command + " takes one RBER");
  return options;
}

// -----------------------------------------------------------------------------
// Frames
// -----------------------------------------------------------------------------
// One byte a bit: the table index in bits 2:0 and the codeword bit in bit 3
void frame_bytes(const Frame& frame, std::vector<uint8_t>& bytes) {
  const size_t n = frame.codeword.size();
  bytes.resize(n);
  for (size_t v = 0; v < n; ++v) {
    int index = (frame.sense.planes[0][v] & 1) * 4;
    for (int p = 1; p < frame.sense.num_planes; ++p) index += frame.sense.planes[p][v] & 1;
    bytes[v] = static_cast<uint8_t>(index | (frame.codeword[v] & 1) << 3);
  }
}

// Position-weighted sum of the frame bytes, modulo 2^64. The sum-product
// reference computes the same figure from the bytes it reads.
uint64_t frame_digest(const std::vector<uint8_t>& bytes, long index) {
  uint64_t position = static_cast<uint64_t>(index) * bytes.size();
  uint64_t digest = 0;
  for (uint8_t byte : bytes) {
    digest += (byte + 1ull) * (position * 0x9E3779B97F4A7C15ull + 0x632BE59BD9B4E019ull);
    ++position;
  }
  return digest;
}

int data_errors(const Code& code, const std::vector<uint8_t>& decoded, const std::vector<uint8_t>& codeword) {
  int errors = 0;
  for (int v = 0; v < code.k(); ++v) errors += decoded[v] != codeword[v];
  return errors;
}

const char* result_name(int result) {
  switch (result) {
    case qld::RES_CORRECTED: return "CORRECTED";
    case qld::RES_UNCORRECTABLE: return "UNCORRECTABLE";
    case qld::RES_STALLED: return "STALLED";
    default: return "ABORTED";
  }
}

std::string table_text(const DecodeConfig& config) {
  std::string text;
  for (int e = 0; e < 8; ++e) text += (e ? "," : "") + std::to_string(config.llr_table[e]);
  return text;
}

std::string llr_text(double rber, int sense) {
  const std::array<double, 8> llr = qld::region_llr(rber, sense);
  std::string text;
  char number[32];
  for (int e = 0; e < 8; ++e) {
    std::snprintf(number, sizeof number, "%s%.17g", e ? "," : "", llr[e]);
    text += number;
  }
  return text;
}

void print_setup(const Options& options, const Code& code) {
  std::printf("code        %s (Z %d, %d x %d, n %d, k %d)\n", code.name.c_str(), code.z, code.rows, code.cols,
              code.n(), code.k());
  std::printf("decoder     msg_w %d, offset %d, limit %d, iter_cap %d, stall_passes %d, llr %s\n",
              options.config.msg_w, options.config.offset, options.config.limit, options.config.iter_cap,
              options.config.stall_passes, table_text(options.config).c_str());
  if (options.sense == qld::SENSE_HARD) {
    std::printf("channel     binary symmetric\n");
  } else {
    std::printf("channel     gaussian at +-1 V, soft thresholds %.2f %.2f %.2f V\n", qld::kSoftThresholds[0],
                qld::kSoftThresholds[1], qld::kSoftThresholds[2]);
  }
}

// -----------------------------------------------------------------------------
// decode
// -----------------------------------------------------------------------------
int run_decode(const Options& options) {
  const Code code = qld::load_code(options.code);
  const qld::Encoder encoder(code);
  Frame frame;
  make_frame(code, encoder, options.seed, options.frame, options.rber_low, options.sense, frame);
  const std::vector<int> llr = qld::map_llr(options.config, frame.sense);
  const DecodeResult result = qld::decode(code, options.config, llr);

  int channel_errors = 0;
  for (int v = 0; v < code.n(); ++v) channel_errors += frame.sense.planes[0][v] != frame.codeword[v];

  print_setup(options, code);
  std::printf("frame       %ld, seed %llu, sense %s, rber %.4e, %d channel errors\n", options.frame,
              static_cast<unsigned long long>(options.seed), kSenseNames[options.sense], options.rber_low,
              channel_errors);
  std::printf("\npass  syn_weight  flips\n");
  for (size_t p = 0; p < result.passes.size(); ++p) {
    std::printf("%4zu  %10d  %5d\n", p, result.passes[p].syn_weight, result.passes[p].flips);
  }
  std::printf("\nresult      %s\n", result_name(result.result));
  std::printf("iterations  %d\n", result.iterations);
  std::printf("flips       %d\n", result.flips);
  std::printf("syn_weight  %d\n", result.syn_weight);
  std::printf("data        %d bit errors\n", data_errors(code, result.hd, frame.codeword));
  return 0;
}

// -----------------------------------------------------------------------------
// sense
// -----------------------------------------------------------------------------
// One text header line, then n bytes a frame (see frame_bytes)
int run_sense(const Options& options) {
  const Code code = qld::load_code(options.code);
  const qld::Encoder encoder(code);
  const double rber = options.rber_low;
  const std::string llr = rber > 0.0 ? llr_text(rber, options.sense) : "none";
  std::printf("QLDSENSE code %s n %d first %ld frames %ld seed %llu sense %s rber %.17g llr %s\n", code.name.c_str(),
              code.n(), options.frame, options.frames, static_cast<unsigned long long>(options.seed),
              kSenseNames[options.sense], rber, llr.c_str());

  Frame frame;
  std::vector<uint8_t> bytes;
  for (long index = options.frame; index < options.frame + options.frames; ++index) {
    make_frame(code, encoder, options.seed, index, rber, options.sense, frame);
    frame_bytes(frame, bytes);
    if (std::fwrite(bytes.data(), 1, bytes.size(), stdout) != bytes.size()) {
      throw std::runtime_error("write to stdout failed");
    }
  }
  if (std::fflush(stdout) != 0) throw std::runtime_error("write to stdout failed");
  return 0;
}

// -----------------------------------------------------------------------------
// table
// -----------------------------------------------------------------------------
// Summary lines, then one line a slot with words 0 to 4 in hex
int run_table(const Options& options) {
  const Code code = qld::load_code(options.code);
  const qld::SlotTable table = qld::compile_code(code, options.max_rows);

  std::array<int, 4> load{};
  std::array<std::array<int, 2>, 4> banks{};
  for (const auto& words : table.words) {
    for (int lane = 0; lane < 4; ++lane) {
      if ((words[lane] >> 30 & 1) == 0) continue;
      ++load[lane];
      ++banks[lane][words[lane] >> 21 & 1];
    }
  }
  std::printf("code        %s (Z %d, %d x %d, %zu circulants)\n", code.name.c_str(), code.z, code.rows, code.cols,
              code.circs.size());
  std::printf("slots       %d\n", table.slots());
  std::printf("hold        %d\n", table.hold);
  std::printf("CODE_SLOTS  0x%08x\n", static_cast<unsigned>(table.slots()) | static_cast<unsigned>(table.hold) << 16);
  for (int lane = 0; lane < 4; ++lane) {
    std::printf("lane %d      %3d circulants, sign banks %2d and %2d\n", lane, load[lane], banks[lane][0],
                banks[lane][1]);
  }
  std::printf("\nslot  word0     word1     word2     word3     word4\n");
  for (int s = 0; s < table.slots(); ++s) {
    const auto& words = table.words[s];
    std::printf("%4d  %08x  %08x  %08x  %08x  %08x\n", s, words[0], words[1], words[2], words[3], words[4]);
  }
  return 0;
}

// -----------------------------------------------------------------------------
// vectors
// -----------------------------------------------------------------------------
// Gate-level test vectors, one $readmemh file each. Every job runs on code
// slot 0, hard jobs with LLR table 0 and soft jobs with table 1.
constexpr int kVectorJobBase = 0x1A7;

using Word256 = std::array<uint64_t, 4>;

void set_bits(Word256& word, int low, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    if ((value >> b & 1) != 0) word[(low + b) / 64] |= 1ull << ((low + b) % 64);
  }
}

std::string hex_text(const Word256& word, int digits) {
  std::string text;
  for (int d = digits - 1; d >= 0; --d) text += "0123456789abcdef"[word[d / 16] >> (4 * (d % 16)) & 0xF];
  return text;
}

std::string hex_text(uint64_t value, int digits) { return hex_text(Word256{{value, 0, 0, 0}}, digits); }

class VectorFile {
 public:
  VectorFile(const std::string& folder, const std::string& name, const std::string& header)
      : path_(folder + "/" + name), stream_(path_) {
    if (!stream_) throw std::runtime_error("cannot write " + path_);
    stream_ << "// " << header << "\n";
  }
  void line(const std::string& text) { stream_ << text << "\n"; }
  void close() {
    stream_.close();
    if (!stream_) throw std::runtime_error("write to " + path_ + " failed");
  }

 private:
  std::string path_;
  std::ofstream stream_;
};

uint32_t llr_word(const std::array<int, 8>& table) {
  uint32_t word = 0;
  for (int e = 0; e < 8; ++e) word |= QLD_LLR_ENTRY(e, table[e]);
  return word;
}

int run_vectors(const Options& options) {
  const Code code = qld::load_code(options.code);
  const qld::Encoder encoder(code);
  const qld::SlotTable table = qld::compile_code(code, options.max_rows);
  if (code.z > 256) throw std::runtime_error("vectors: Z above the stream width");

  const std::string header = "generated by qld_ref vectors --code " + options.code + ", do not edit";
  VectorFile counts(options.out, "counts.hex", header);
  VectorFile apb(options.out, "apb.hex", header);
  VectorFile descs(options.out, "desc.hex", header);
  VectorFile jobs(options.out, "jobs.hex", header);
  VectorFile sense(options.out, "sense.hex", header);
  VectorFile expect_user(options.out, "expect_user.hex", header);
  VectorFile expect_data(options.out, "expect_data.hex", header);
  VectorFile summary(options.out, "jobs.txt", header);

  // Register programming
  std::array<int, 8> hard_table = options.config.llr_table;
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  writes.emplace_back(QLD_LLR_TABLE(0), llr_word(hard_table));
  writes.emplace_back(QLD_LLR_TABLE(1), llr_word(kSoftTable));
  for (int s = 0; s < table.slots(); ++s) {
    for (int w = 0; w < 5; ++w) writes.emplace_back(QLD_CODE_TABLE(0, s, w), table.words[s][w]);
  }
  writes.emplace_back(QLD_CODE_GEOM(0), QLD_CODE_GEOM_VALUE(code.rows, code.cols, code.data_cols));
  writes.emplace_back(QLD_CODE_SLOTS(0), QLD_CODE_SLOTS_VALUE(table.slots(), table.hold));
  writes.emplace_back(QLD_CODE_ARITH(0), QLD_CODE_ARITH_VALUE(options.config.offset, options.config.limit));
  writes.emplace_back(QLD_CODE_CTRL(0), QLD_CODE_CTRL_ENABLE);
  if (options.config.stall_passes != 0) {
    writes.emplace_back(QLD_STALL_PASSES, static_cast<uint32_t>(options.config.stall_passes));
  }
  std::array<bool, 16> used{};
  for (const VectorJob& job : options.jobs) used[job.queue] = true;
  for (int q = 0; q < 16; ++q) {
    if (!used[q]) continue;
    const uint32_t latency = q == options.latency_queue ? QLD_QUEUE_CFG_LATENCY : 0;
    writes.emplace_back(QLD_QUEUE_CFG(q), QLD_QUEUE_CFG_ENABLE | latency | QLD_QUEUE_CFG_WEIGHT(1));
  }
  for (const auto& write : writes) apb.line(hex_text(static_cast<uint64_t>(write.first) << 32 | write.second, 12));

  counts.line(hex_text(writes.size(), 8));
  counts.line(hex_text(options.jobs.size(), 8));
  counts.line(hex_text(static_cast<uint64_t>(code.cols), 8));

  // Jobs in submission order
  summary.line("job    queue  sense  rber        errors  result         iterations  flips  syn_weight  seq");
  std::array<int, 16> sequence{};
  int sense_beats = 0;
  int expect_beats = 0;
  for (size_t j = 0; j < options.jobs.size(); ++j) {
    const VectorJob& job = options.jobs[j];
    const int job_id = kVectorJobBase + static_cast<int>(j);
    const int tbl = job.sense == qld::SENSE_HARD ? 0 : 1;
    DecodeConfig config = options.config;
    config.iter_cap = job.iter_cap;
    config.llr_table = tbl == 0 ? hard_table : kSoftTable;

    Frame frame;
    make_frame(code, encoder, options.seed, options.frame + static_cast<long>(j), job.rber, job.sense, frame);
    const DecodeResult result = qld::decode(code, config, qld::map_llr(config, frame.sense));
    const int seq = sequence[job.queue]++ & 0xFF;

    const uint64_t desc = static_cast<uint64_t>(job.queue) | static_cast<uint64_t>(job_id) << 4 |
                          static_cast<uint64_t>(job.sense) << 21 | static_cast<uint64_t>(tbl) << 24 |
                          static_cast<uint64_t>(job.iter_cap) << 27;
    descs.line(hex_text(desc, 9));

    // Sense planes, beat b of plane p holds block column b
    const int first_sense = sense_beats;
    for (int p = 0; p < frame.sense.num_planes; ++p) {
      for (int b = 0; b < code.cols; ++b) {
        Word256 beat{};
        for (int i = 0; i < code.z; ++i) set_bits(beat, i, 1, frame.sense.planes[p][b * code.z + i]);
        sense.line(hex_text(beat, 64));
        ++sense_beats;
      }
    }

    // Data beats of a corrected job, then the status beat
    const int first_expect = expect_beats;
    const uint64_t user_job = static_cast<uint64_t>(job_id) << 13 | static_cast<uint64_t>(job.queue) << 9;
    if (result.result == qld::RES_CORRECTED) {
      for (int c = 0; c < code.data_cols; ++c) {
        Word256 beat{};
        for (int i = 0; i < code.z; ++i) set_bits(beat, i, 1, result.hd[c * code.z + i]);
        expect_user.line(hex_text(user_job | static_cast<uint64_t>(c), 8));
        expect_data.line(hex_text(beat, 64));
        ++expect_beats;
      }
    }
    Word256 status{};
    set_bits(status, 0, 16, static_cast<uint64_t>(job_id));
    set_bits(status, 16, 4, static_cast<uint64_t>(job.queue));
    set_bits(status, 20, 2, static_cast<uint64_t>(result.result));
    set_bits(status, 22, 3, QLD_REASON_NONE);
    set_bits(status, 25, 8, static_cast<uint64_t>(result.iterations));
    set_bits(status, 33, 16, static_cast<uint64_t>(result.flips));
    set_bits(status, 49, 16, static_cast<uint64_t>(result.syn_weight));
    set_bits(status, 65, 8, static_cast<uint64_t>(seq));
    expect_user.line(hex_text(user_job | 1ull << 8, 8));
    expect_data.line(hex_text(status, 64));
    ++expect_beats;

    const uint64_t latency = job.queue == options.latency_queue ? 1 : 0;
    jobs.line(hex_text(latency, 2) + hex_text(static_cast<uint64_t>(first_sense) << 48 |
                                                          static_cast<uint64_t>(sense_beats - first_sense) << 32 |
                                                          static_cast<uint64_t>(first_expect) << 16 |
                                                          static_cast<uint64_t>(expect_beats - first_expect),
                                                      16));

    int channel_errors = 0;
    for (int v = 0; v < code.n(); ++v) channel_errors += frame.sense.planes[0][v] != frame.codeword[v];
    char text[160];
    std::snprintf(text, sizeof text, "0x%03x  %5d  %-5s  %.4e  %6d  %-13s  %10d  %5d  %10d  %3d", job_id,
                  job.queue, kSenseNames[job.sense], job.rber, channel_errors, result_name(result.result),
                  result.iterations, result.flips, result.syn_weight, seq);
    summary.line(text);
  }

  for (VectorFile* file : {&counts, &apb, &descs, &jobs, &sense, &expect_user, &expect_data, &summary}) file->close();
  return 0;
}

// -----------------------------------------------------------------------------
// fer
// -----------------------------------------------------------------------------
struct PointResult {
  double rber = 0.0;
  long failed = 0;
  long miscorrected = 0;
  long iterations = 0;
  uint64_t digest = 0;
};

PointResult run_point(const Options& options, const Code& code, const qld::Encoder& encoder, double rber,
                      int threads) {
  std::atomic<long> next_frame{0};
  std::atomic<long> failed{0};
  std::atomic<long> miscorrected{0};
  std::atomic<long> iterations{0};
  std::atomic<uint64_t> digest{0};
  std::vector<std::string> errors(threads);

  auto worker = [&](int id) {
    try {
      Frame frame;
      std::vector<uint8_t> bytes;
      PointResult local;
      for (long index = next_frame++; index < options.frames; index = next_frame++) {
        make_frame(code, encoder, options.seed, index, rber, options.sense, frame);
        frame_bytes(frame, bytes);
        local.digest += frame_digest(bytes, index);
        const DecodeResult result = qld::decode(code, options.config, qld::map_llr(options.config, frame.sense));
        const bool data_ok = data_errors(code, result.hd, frame.codeword) == 0;
        local.iterations += result.iterations;
        if (result.result != qld::RES_CORRECTED || !data_ok) ++local.failed;
        if (result.result == qld::RES_CORRECTED && !data_ok) ++local.miscorrected;
      }
      failed += local.failed;
      miscorrected += local.miscorrected;
      iterations += local.iterations;
      digest += local.digest;
    } catch (const std::exception& error) {
      errors[id] = error.what();
      next_frame = options.frames;
    }
  };

  std::vector<std::thread> pool;
  for (int id = 0; id < threads; ++id) pool.emplace_back(worker, id);
  for (auto& thread : pool) thread.join();
  for (const auto& error : errors) {
    if (!error.empty()) throw std::runtime_error(error);
  }
  return PointResult{rber, failed.load(), miscorrected.load(), iterations.load(), digest.load()};
}

// Log-linear between the bracketing points, linear when the lower FER is 0
bool crossing(const PointResult& below, const PointResult& above, long frames, double& rber) {
  const double fer_low = static_cast<double>(below.failed) / frames;
  const double fer_high = static_cast<double>(above.failed) / frames;
  if (!(fer_low < kTargetFer && fer_high >= kTargetFer)) return false;
  double fraction = 0.0;
  if (fer_low > 0.0) {
    fraction = (std::log(kTargetFer) - std::log(fer_low)) / (std::log(fer_high) - std::log(fer_low));
  } else {
    fraction = (kTargetFer - fer_low) / (fer_high - fer_low);
  }
  rber = below.rber + fraction * (above.rber - below.rber);
  return true;
}

int run_fer(const Options& options) {
  const Code code = qld::load_code(options.code);
  const qld::Encoder encoder(code);
  const int cores = std::max(1, static_cast<int>(std::thread::hardware_concurrency()));
  const int threads = static_cast<int>(std::min<long>(options.threads > 0 ? options.threads : cores, options.frames));

  print_setup(options, code);
  std::printf("run         sense %s, %ld frames a point, seed %llu, %d threads\n\n", kSenseNames[options.sense],
              options.frames, static_cast<unsigned long long>(options.seed), threads);
  std::printf("rber        frames  failed  fer         miscorrected  mean_iter  digest\n");
  std::fflush(stdout);

  std::vector<PointResult> points;
  for (int p = 0; p < options.points; ++p) {
    const double rber = options.points == 1 ? options.rber_low
                                            : options.rber_low + (options.rber_high - options.rber_low) * p /
                                                                     (options.points - 1);
    const PointResult point = run_point(options, code, encoder, rber, threads);
    points.push_back(point);
    std::printf("%.4e  %6ld  %6ld  %.4e  %12ld  %9.2f  %016llx\n", point.rber, options.frames, point.failed,
                static_cast<double>(point.failed) / options.frames, point.miscorrected,
                static_cast<double>(point.iterations) / options.frames,
                static_cast<unsigned long long>(point.digest));
    std::fflush(stdout);
  }

  double rber = 0.0;
  bool found = false;
  for (size_t p = 0; p + 1 < points.size() && !found; ++p) {
    found = crossing(points[p], points[p + 1], options.frames, rber);
  }
  if (found) {
    std::printf("\nthreshold %.4e\n", rber);
  } else {
    std::printf("\nthreshold none\n");
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc >= 2 && std::string(argv[1]) == "share") return qld::share_main(argc, argv);
  try {
    const Options options = parse_options(argc, argv);
    if (options.command == "decode") return run_decode(options);
    if (options.command == "sense") return run_sense(options);
    if (options.command == "table") return run_table(options);
    if (options.command == "vectors") return run_vectors(options);
    return run_fer(options);
  } catch (const UsageError& error) {
    std::fprintf(stderr, "qld_ref: %s\n%s", error.what(), usage().c_str());
    return 2;
  } catch (const std::exception& error) {
    std::fprintf(stderr, "qld_ref: %s\n", error.what());
    return 1;
  }
}
