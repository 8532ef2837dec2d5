// =============================================================================
// qld_share_model.cpp : pass-level model of fair-share scheduling
// =============================================================================

#include <sys/stat.h>

#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <memory>
#include <sstream>
#include <stdexcept>
#include <string>
#include <thread>
#include <vector>

#include "qld_model.h"
#include "qld_ref_args.h"

namespace qld {

namespace {

// -----------------------------------------------------------------------------
// Timing of the pass-level model, in cycles
// -----------------------------------------------------------------------------
constexpr int kTurnaround   = 14;  // self-loop turnaround, plus H
constexpr int kRequest      = 12;  // admission to the first sense beat
constexpr int kLoadToReady  = 2;
constexpr int kDoneToOutput = 2;
constexpr int kAdmitGap     = 3;   // one admission shows in N before the next
constexpr int kSegmentBeats = 16;
constexpr int kQueueDepth   = 8;
constexpr int kHeldFactor   = 9;
constexpr long kWindow      = 20000;
constexpr long kCycleLimit  = 40000000;
constexpr double kTarget    = 0.10;

constexpr std::array<int, 8> kHardTable{{4, 3, 2, 1, -4, -3, -2, -1}};
constexpr std::array<int, 8> kSoftTable{{1, 2, 4, 7, -1, -2, -4, -7}};
constexpr long kOverdue     = 64;
const char* const kDisplacedNames[] = {"ended", "owed", "limit", "ended-owed"};

// -----------------------------------------------------------------------------
// Rules and scenarios
// -----------------------------------------------------------------------------
enum Displaced { DISPLACED_ENDED = 0, DISPLACED_OWED = 1, DISPLACED_LIMIT = 2, DISPLACED_BOTH = 3 };
enum AdmitOrder { ADMIT_KEYED = 0, ADMIT_DISPLACED_RR = 1, ADMIT_DISPLACED_KEY = 2, ADMIT_LIMIT_TIER = 3 };
const char* const kAdmitNames[] = {"keyed", "displaced-rr", "displaced-key", "limit-tier"};

struct Rules {
  int quantum           = 8;
  int credit_limit      = 1280;
  int debt_limit        = 1280;
  long grace            = 2048;
  int entitle           = 2;  // F4
  int job_term          = 1024;
  bool no_context_first = true;
  bool per_weight       = false;
  int admit_order       = ADMIT_DISPLACED_KEY;
  long overdue          = kOverdue;  // pass-overs that make a head overdue

  // Variants of the rule set, each off or as written by default
  int displaced         = DISPLACED_ENDED;
  bool grace_credit     = false;  // a queue within its grace time gains credit and counts in W
  bool held             = true;
  bool held_entitled    = false;  // only entitled queues hold while queues outnumber the contexts
  bool limit_leaves_w   = false;  // a queue at +CREDIT_LIMIT leaves W
  bool limit_after      = false;  // at-limit queues after flagged displaced queues in tier 2
  int rotating_key      = 0;      // waiting deficits added to the keys of non-entitled contexts
  bool transfer         = false;  // waiting queues' gains also go to non-entitled holders
};

// What a scenario is judged on
enum Goal { GOAL_ALL, GOAL_HEAVY, GOAL_REPORT, GOAL_ISSUE };

struct Scenario {
  std::string name      = "custom";
  std::vector<int> weights{1, 1};
  std::vector<int> latency;
  std::vector<int> queue_jobs;
  long frames           = 0;
  int contexts          = 4;
  bool reserve          = false;
  std::string code      = "r889.qct";
  int slots             = 0;  // 0: from the code table
  double rber           = 4e-3;
  std::vector<int> sense{SENSE_HARD};
  int iter_cap          = 20;
  long closed_loop      = -1;  // firmware turnaround, -1 keeps queues full
  int bucket_rate       = 0;
  int bucket_depth      = 0;
  int goal              = GOAL_ALL;
  int heavy_weight      = 0;
  int credit_limit      = -1;  // -1 keeps the rules' CREDIT_LIMIT
};

std::vector<int> expand_list(const std::string& option, const std::string& text, long low, long high);

Scenario preset(const std::string& name) {
  Scenario s;
  s.name = name;
  if (name == "two") {
    s.weights = {3, 1};
    s.queue_jobs = {150, 50};
  } else if (name == "even") {
    s.weights = {1, 1};
    s.queue_jobs = {96, 96};
  } else if (name == "four-open") {
    s.weights = {4, 2, 1, 1};
    s.queue_jobs = {128, 64, 32, 32};
  } else if (name == "binary-open") {
    s.weights = {8, 4, 2, 1};
    s.queue_jobs = {160, 80, 40, 20};
  } else if (name == "four") {
    s.weights = {4, 2, 1, 1, 1};
    s.latency = {4};
    s.queue_jobs = {128, 64, 32, 32, 0};
    s.reserve = true;
  } else if (name == "binary") {
    s.weights = {8, 4, 2, 1, 1};
    s.latency = {4};
    s.queue_jobs = {160, 80, 40, 20, 0};
    s.reserve = true;
  } else if (name == "team") {
    s.weights = expand_list("--weights", "8,8,4,4,1x12", 1, 255);
    s.frames = 400;
    s.goal = GOAL_HEAVY;
    s.heavy_weight = 4;
  } else if (name == "binary-c3") {
    s.weights = {8, 4, 2, 1};
    s.queue_jobs = {160, 80, 40, 20};
    s.contexts = 3;
    s.reserve = true;
    s.goal = GOAL_REPORT;
  } else if (name == "team-flat") {
    s.weights = expand_list("--weights", "4,4,4,4,1x12", 1, 255);
    s.frames = 400;
    s.goal = GOAL_REPORT;
  } else if (name == "closed") {
    s.weights = {3, 1};
    s.queue_jobs = {150, 50};
    s.closed_loop = 100;
  } else if (name == "short") {
    s.weights = {4, 2, 1, 1};
    s.queue_jobs = {128, 64, 32, 32};
    s.slots = 120;
    s.goal = GOAL_ISSUE;
  } else if (name == "soft") {
    s.weights = {4, 2, 1, 1, 1};
    s.latency = {4};
    s.queue_jobs = {24, 12, 6, 6, 0};
    s.reserve = true;
    s.sense = {SENSE_SOFT2, SENSE_SOFT2, SENSE_SOFT3, SENSE_SOFT3, SENSE_HARD};
    s.rber = 2.6e-2;
    s.iter_cap = 60;
    s.goal = GOAL_REPORT;
  } else if (name == "latency-stream") {
    s.weights = {4, 2, 1, 1, 1};
    s.latency = {4};
    s.queue_jobs = {128, 64, 32, 32, 60};
    s.reserve = true;
    s.bucket_rate = 32;
    s.bucket_depth = 4096;
  } else if (name == "latency-open") {
    s.weights = {3, 1, 1};
    s.latency = {2};
    s.queue_jobs = {150, 50, 60};
    s.contexts = 2;
    s.bucket_rate = 32;
    s.bucket_depth = 4096;
  } else if (name == "latency-flat") {
    s.weights = {4, 4, 4, 1, 1};
    s.latency = {4};
    s.queue_jobs = {100, 100, 100, 40, 60};
    s.bucket_rate = 32;
    s.bucket_depth = 4096;
  } else if (name == "wait-bulk") {
    s.weights = {1, 8, 8, 8, 8, 1};
    s.latency = {5};
    s.queue_jobs = {5, 60, 60, 60, 60, 60};
    s.reserve = true;
    s.bucket_rate = 64;
    s.bucket_depth = 1064;
    s.goal = GOAL_REPORT;
  } else if (name == "wait-limit") {
    s.weights = {1, 4, 4, 4};
    s.queue_jobs = {5, 60, 60, 60};
    s.reserve = true;
    s.credit_limit = 0;
    s.goal = GOAL_REPORT;
  } else if (name == "wait-latency") {
    s.weights = {1, 1, 1, 8};
    s.latency = {2, 3};
    s.queue_jobs = {60, 0, 5, 60};
    s.reserve = true;
    s.goal = GOAL_REPORT;
  } else if (name == "wait-open") {
    s.weights = {1, 1, 1, 8};
    s.latency = {3};
    s.queue_jobs = {60, 60, 60, 5};
    s.goal = GOAL_REPORT;
  } else {
    throw UsageError("unknown scenario " + name);
  }
  return s;
}

const std::vector<std::string> kScenarios{"two",       "even",      "four-open", "binary-open", "four",
                                          "binary",    "team",      "binary-c3", "team-flat",   "closed",
                                          "short",     "soft",      "latency-stream", "latency-open",
                                          "latency-flat"};
const std::vector<std::string> kWaitScenarios{"wait-bulk", "wait-limit", "wait-latency", "wait-open"};

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
// V or VxN items, comma separated
std::vector<int> expand_list(const std::string& option, const std::string& text, long low, long high) {
  std::vector<int> values;
  std::stringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    const size_t times = item.find('x');
    const int value = static_cast<int>(parse_long(option, item.substr(0, times), low, high));
    const long count = times == std::string::npos ? 1 : parse_long(option, item.substr(times + 1), 1, 16);
    for (long i = 0; i < count; ++i) values.push_back(value);
  }
  if (values.empty()) throw UsageError(option + " needs a list");
  return values;
}

bool parse_switch(const std::string& option, const std::string& text) {
  if (text == "on") return true;
  if (text == "off") return false;
  throw UsageError(option + " takes on or off");
}

struct Options {
  std::vector<std::string> scenarios;
  std::vector<std::pair<std::string, std::string>> overrides;
  Rules rules;
  uint64_t seed = 7;
  int threads   = 2;
  std::string cache;
  bool verbose  = false;
  bool trace    = false;
};

std::string usage() {
  return "usage: qld_ref share [--scenario NAME|all|waits] [options]\n"
         "scenarios: two even four-open binary-open four binary team binary-c3 team-flat closed\n"
         "           short soft latency-stream latency-open latency-flat\n"
         "           (or custom, from the options alone)\n"
         "waits:     wait-bulk wait-limit wait-latency wait-open, not in all (--scenario waits)\n"
         "  --weights LIST          queue weights, W or WxN items\n"
         "  --reserve 0|1           reserve bit (highest context for the latency class)\n"
         "  --contexts N            NUM_CTX, 2 to 8\n"
         "  --code FILE             code table, S and H from its compiled slots (r889.qct)\n"
         "  --slots N               pass length in slots in place of the code's\n"
         "  --rber X                raw bit error rate of every job (4e-3)\n"
         "  --sense MODE[,MODE..]   hard, soft1, soft2 or soft3, one for all or one a queue\n"
         "  --iter-cap N            iteration cap of every job (20)\n"
         "  --frames N              jobs in the run, round robin over the queues\n"
         "  --queue-jobs LIST       jobs of each queue, replaces --frames\n"
         "  --closed-loop T         one job a queue, each submitted T cycles after the last status\n"
         "  --latency-queues LIST   queues of the latency class\n"
         "  --bucket-rate N         BUCKET_RATE (1/256 slot a cycle)\n"
         "  --bucket-depth N        BUCKET_DEPTH (slots)\n"
         "rules:\n"
         "  --quantum N             QUANTUM (8)\n"
         "  --credit-limit N        CREDIT_LIMIT (1280)\n"
         "  --debt-limit N          DEBT_LIMIT (1280)\n"
         "  --grace N               SHARE_GRACE in cycles (2048)\n"
         "  --entitle F4            eligibility 4 x B x weight >= F4 x Wb, 1 to 4 (2)\n"
         "  --job-term J            job term of the admission key in slots (1024)\n"
         "  --no-context-first on|off  queues without a context first in the key tier (on)\n"
         "  --pick-key deficit|per-weight  pass pick key (deficit)\n"
         "  --admit-order ORDER[-N] displaced-key: overdue tier, round-robin latency heads, latency\n"
         "                          room beside bulk, displaced tier by key (default);\n"
         "                          displaced-rr: as displaced-key with the displaced tier round-robin;\n"
         "                          limit-tier: as displaced-key with an at-limit tier, round-robin,\n"
         "                          ahead of the displaced tier; keyed: every tier by key, no overdue\n"
         "                          tier; -N makes a head overdue at N pass-overs, not 64\n"
         "variants:\n"
         "  --displaced RULE        a waiting queue is marked displaced at another admission when\n"
         "                          its job has ended (ended), it is owed credit (owed), both\n"
         "                          (ended-owed), or only at +CREDIT_LIMIT (limit)\n"
         "  --grace-credit on|off   a queue within its grace time gains credit (off)\n"
         "  --held on|off           held passes (on)\n"
         "  --held-entitled on|off  only entitled queues hold while queues outnumber contexts (off)\n"
         "  --limit-leaves-w on|off a queue at +CREDIT_LIMIT leaves W (off)\n"
         "  --limit-after on|off    at-limit queues after flagged displaced ones (off)\n"
         "  --rotating-key off|sum|max  waiting queues' deficits added to non-entitled contexts (off)\n"
         "  --transfer on|off       waiting queues' gains also shared over non-entitled holders (off)\n"
         "run:\n"
         "  --seed N                seed of the frames (7)\n"
         "  --trace                 print every bulk admission and pass start\n"
         "  --threads N             decoder threads for the frames (2)\n"
         "  --cache DIR             keep decoded job lengths in DIR\n"
         "  --verbose               print every window\n";
}

Options parse_options(int argc, char** argv) {
  Options options;
  for (int i = 2; i < argc; ++i) {
    std::string option = argv[i];
    if (option == "--verbose") {
      options.verbose = true;
      continue;
    }
    if (option == "--help") {
      std::printf("%s", usage().c_str());
      std::exit(0);
    }
    if (option == "--trace") {
      options.trace = true;
      continue;
    }
    const std::string value = option_value(option, argc, argv, i);

    Rules& r = options.rules;
    if (option == "--scenario") {
      if (value == "all") {
        options.scenarios.insert(options.scenarios.end(), kScenarios.begin(), kScenarios.end());
      } else if (value == "waits") {
        options.scenarios.insert(options.scenarios.end(), kWaitScenarios.begin(), kWaitScenarios.end());
      } else {
        std::stringstream list(value);
        std::string name;
        while (std::getline(list, name, ',')) {
          if (name != "custom") preset(name);
          options.scenarios.push_back(name);
        }
      }
    } else if (option == "--quantum") {
      r.quantum = static_cast<int>(parse_long(option, value, 1, 65535));
    } else if (option == "--credit-limit") {
      r.credit_limit = static_cast<int>(parse_long(option, value, 0, 65535));
    } else if (option == "--debt-limit") {
      r.debt_limit = static_cast<int>(parse_long(option, value, 0, 65535));
    } else if (option == "--grace") {
      r.grace = parse_long(option, value, 0, (1 << 20) - 1);
    } else if (option == "--entitle") {
      r.entitle = static_cast<int>(parse_long(option, value, 1, 4));
    } else if (option == "--job-term") {
      r.job_term = static_cast<int>(parse_long(option, value, 0, 65535));
    } else if (option == "--no-context-first") {
      r.no_context_first = parse_switch(option, value);
    } else if (option == "--pick-key") {
      if (value != "deficit" && value != "per-weight") throw UsageError("--pick-key takes deficit or per-weight");
      r.per_weight = value == "per-weight";
    } else if (option == "--admit-order") {
      const size_t dash = value.rfind('-');
      const bool threshold = dash != std::string::npos && dash + 1 < value.size() &&
                             value.find_first_not_of("0123456789", dash + 1) == std::string::npos;
      const std::string order = threshold ? value.substr(0, dash) : value;
      if (order == "keyed") {
        if (threshold) throw UsageError("--admit-order keyed takes no overdue threshold");
        r.admit_order = ADMIT_KEYED;
      } else if (order == "displaced-key" || order == "displaced-rr" || order == "limit-tier") {
        r.admit_order = order == "displaced-key"  ? ADMIT_DISPLACED_KEY
                        : order == "displaced-rr" ? ADMIT_DISPLACED_RR
                                                  : ADMIT_LIMIT_TIER;
        if (threshold) r.overdue = parse_long(option, value.substr(dash + 1), 1, 255);
      } else {
        throw UsageError("--admit-order takes displaced-key[-N], displaced-rr[-N], limit-tier[-N] or keyed");
      }
    } else if (option == "--displaced") {
      if (value != "ended" && value != "owed" && value != "limit" && value != "ended-owed") {
        throw UsageError("--displaced takes ended, owed, ended-owed or limit");
      }
      r.displaced = value == "owed"         ? DISPLACED_OWED
                    : value == "limit"      ? DISPLACED_LIMIT
                    : value == "ended-owed" ? DISPLACED_BOTH
                                            : DISPLACED_ENDED;
    } else if (option == "--grace-credit") {
      r.grace_credit = parse_switch(option, value);
    } else if (option == "--held-entitled") {
      r.held_entitled = parse_switch(option, value);
    } else if (option == "--limit-leaves-w") {
      r.limit_leaves_w = parse_switch(option, value);
    } else if (option == "--rotating-key") {
      if (value != "off" && value != "sum" && value != "max") throw UsageError("--rotating-key takes off, sum or max");
      r.rotating_key = value == "sum" ? 1 : value == "max" ? 2 : 0;
    } else if (option == "--limit-after") {
      r.limit_after = parse_switch(option, value);
    } else if (option == "--transfer") {
      r.transfer = parse_switch(option, value);
    } else if (option == "--held") {
      r.held = parse_switch(option, value);
    } else if (option == "--seed") {
      options.seed = static_cast<uint64_t>(parse_long(option, value, 0, 0x7FFFFFFFL));
    } else if (option == "--threads") {
      options.threads = static_cast<int>(parse_long(option, value, 1, 64));
    } else if (option == "--cache") {
      options.cache = value;
    } else if (option == "--weights" || option == "--reserve" || option == "--contexts" || option == "--code" ||
               option == "--slots" || option == "--rber" || option == "--sense" || option == "--iter-cap" ||
               option == "--frames" || option == "--queue-jobs" || option == "--closed-loop" ||
               option == "--latency-queues" || option == "--bucket-rate" || option == "--bucket-depth") {
      options.overrides.emplace_back(option, value);
    } else {
      throw UsageError("unknown option " + option);
    }
  }
  if (options.scenarios.empty()) options.scenarios.push_back("custom");
  return options;
}

// Scenario options given on the command line replace the preset's
void apply_overrides(Scenario& s, const Options& options) {
  for (const auto& [option, value] : options.overrides) {
    if (option == "--weights") {
      s.weights = expand_list(option, value, 1, 255);
    } else if (option == "--reserve") {
      s.reserve = parse_long(option, value, 0, 1) != 0;
    } else if (option == "--contexts") {
      s.contexts = static_cast<int>(parse_long(option, value, 2, 8));
    } else if (option == "--code") {
      s.code = value;
    } else if (option == "--slots") {
      s.slots = static_cast<int>(parse_long(option, value, 1, 296));
    } else if (option == "--rber") {
      s.rber = parse_rate(value);
    } else if (option == "--sense") {
      s.sense.clear();
      std::stringstream list(value);
      std::string item;
      while (std::getline(list, item, ',')) s.sense.push_back(parse_sense(item));
    } else if (option == "--iter-cap") {
      s.iter_cap = static_cast<int>(parse_long(option, value, 0, 255));
    } else if (option == "--frames") {
      s.frames = parse_long(option, value, 1, 1000000);
      s.queue_jobs.clear();
    } else if (option == "--queue-jobs") {
      s.queue_jobs = expand_list(option, value, 0, 1000000);
      s.frames = 0;
    } else if (option == "--closed-loop") {
      s.closed_loop = parse_long(option, value, 0, 1000000);
    } else if (option == "--latency-queues") {
      s.latency = expand_list(option, value, 0, 15);
    } else if (option == "--bucket-rate") {
      s.bucket_rate = static_cast<int>(parse_long(option, value, 0, 65535));
    } else if (option == "--bucket-depth") {
      s.bucket_depth = static_cast<int>(parse_long(option, value, 0, 65535));
    }
  }

  const int queues = static_cast<int>(s.weights.size());
  if (queues > 16) throw UsageError("at most 16 queues");
  if (s.sense.size() == 1) s.sense.assign(queues, s.sense[0]);
  if (static_cast<int>(s.sense.size()) != queues) throw UsageError("--sense needs one mode or one a queue");
  if (!s.queue_jobs.empty() && static_cast<int>(s.queue_jobs.size()) != queues) {
    throw UsageError("--queue-jobs needs one count a queue");
  }
  if (s.queue_jobs.empty() && s.frames == 0) s.frames = 50L * queues;
  for (int q : s.latency) {
    if (q >= queues) throw UsageError("latency queue " + std::to_string(q) + " has no weight");
  }
}

// -----------------------------------------------------------------------------
// Job lengths from the decoder
// -----------------------------------------------------------------------------
struct JobLength {
  int passes;
  bool corrected;
};

// Frames of one sense mode, RBER and cap. Frame i of a pool is the same in
// every run, so a cached pool only grows.
class LengthPool {
 public:
  LengthPool(const Code& code, int sense, double rber, int iter_cap, uint64_t seed, const std::string& cache)
      : code_(code), sense_(sense), rber_(rber), iter_cap_(iter_cap), seed_(seed) {
    if (!cache.empty()) {
      char name[200];
      std::snprintf(name, sizeof name, "/share_%s_%s_%.6g_cap%d_seed%llu.txt", code.name.c_str(),
                    kSenseNames[sense], rber, iter_cap, static_cast<unsigned long long>(seed));
      path_ = cache + name;
      std::ifstream in(path_);
      int passes = 0;
      int corrected = 0;
      while (in >> passes >> corrected) lengths_.push_back({passes, corrected != 0});
    }
  }

  void fill(size_t count, int threads) {
    if (lengths_.size() >= count) return;
    const size_t first = lengths_.size();
    lengths_.resize(count);
    const Encoder encoder(code_);
    DecodeConfig config;
    config.iter_cap = iter_cap_;
    config.llr_table = sense_ == SENSE_HARD ? kHardTable : kSoftTable;
    std::atomic<size_t> next{first};
    std::vector<std::string> errors(threads);

    auto worker = [&](int id) {
      try {
        for (size_t index = next++; index < count; index = next++) {
          Frame frame;
          make_frame(code_, encoder, seed_, static_cast<long>(index), rber_, sense_, frame);
          const DecodeResult result = decode(code_, config, map_llr(config, frame.sense));
          lengths_[index] = {result.iterations + 1, result.result == RES_CORRECTED};
        }
      } catch (const std::exception& error) {
        errors[id] = error.what();
        next = count;
      }
    };
    std::vector<std::thread> pool;
    for (int id = 0; id < threads; ++id) pool.emplace_back(worker, id);
    for (auto& thread : pool) thread.join();
    for (const auto& error : errors) {
      if (!error.empty()) throw std::runtime_error(error);
    }

    if (!path_.empty()) {
      std::ofstream out(path_);
      for (const JobLength& length : lengths_) out << length.passes << ' ' << (length.corrected ? 1 : 0) << '\n';
      if (!out) throw std::runtime_error("cannot write " + path_);
    }
  }

  const JobLength& at(size_t index) const { return lengths_[index]; }

 private:
  const Code& code_;
  int sense_;
  double rber_;
  int iter_cap_;
  uint64_t seed_;
  std::string path_;
  std::vector<JobLength> lengths_;
};

// -----------------------------------------------------------------------------
// Simulation state
// -----------------------------------------------------------------------------
enum CtxState { CTX_FREE, CTX_LOADING, CTX_READY, CTX_DECODING, CTX_DONE };

struct Job {
  int queue;
  int passes;
  bool corrected;
  int planes;
};

struct Context {
  int state        = CTX_FREE;
  int job          = -1;
  int passes_run   = 0;
  long pass_end    = -1;  // cycle after the last issue of the latest pass
  long free_at     = 0;
  long load_start  = 0;
  long ready_at    = 0;
  int beats_left   = 0;
  bool keep_priority = false;
  long out_at      = 0;
  int out_left     = 0;
};

struct Queue {
  int weight       = 1;
  bool latency     = false;
  std::vector<int> jobs;   // submission order
  size_t submitted = 0;
  size_t admitted  = 0;
  size_t completed = 0;    // status sent
  int undecided    = 0;
  int held         = 0;    // N
  long deficit     = 0;
  long idle_since  = -1;
  bool ended       = false;
  bool displaced   = false;
  long submit_at   = 0;    // closed loop
  long absent_from = -1;
  long absent_worst = 0;
  long passed_over = 0;    // bulk admissions of other queues since the head arrived
  long passed_worst = 0;
  long head_since  = -1;
  long head_worst  = 0;

  int waiting() const { return static_cast<int>(submitted - admitted); }
  bool backlogged() const { return waiting() > 0 || undecided > 0; }
  bool outstanding() const { return submitted > completed; }
};

struct Window {
  long start = 0;
  long cycles = 0;
  long occ2 = 0;
  long occ2_issue = 0;
  long held = 0;
  std::vector<long> slots;
  std::vector<bool> sure;
  std::vector<bool> any;
};

struct QueueResult {
  double worst = -1.0;  // largest |error| over measured windows
  double signed_worst = 0.0;
  long latency_worst = -1;  // most slots of a latency queue in a window
};

struct RunResult {
  std::vector<QueueResult> queues;
  int measured = 0;
  double worst_issue = 2.0;
  std::vector<double> issue;  // per full window with two or more contexts occupied, -1 for none
  long held = 0;
  long cycles = 0;
  long forfeit = 0;
  long forgiven = 0;
  bool complete = true;
  double goal_worst = -1.0;
  bool met = false;
  bool reported = false;
  long latency_bound = 0;
};

class Model {
 public:
  Model(const Scenario& s, const Rules& rules, const Code& code, int slots, int hold, std::vector<Job> jobs)
      : s_(s), rules_(rules), slots_(slots), hold_(hold), plane_beats_(s.slots ? s.slots : code.cols),
        data_beats_(s.slots ? s.slots * code.data_cols / code.cols : code.data_cols), jobs_(std::move(jobs)) {
    turnaround_ = kTurnaround + hold_;
    held_allowed_ = rules_.held && slots_ >= kHeldFactor * turnaround_;
    contexts_.resize(s.contexts);
    queues_.resize(s.weights.size());
    for (size_t q = 0; q < queues_.size(); ++q) queues_[q].weight = s.weights[q];
    for (int q : s.latency) queues_[q].latency = true;
    for (size_t j = 0; j < jobs_.size(); ++j) queues_[jobs_[j].queue].jobs.push_back(static_cast<int>(j));
    bucket_ = static_cast<long>(s.bucket_depth) * 256;
  }

  RunResult run(bool verbose);
  void set_trace(bool trace) { trace_ = trace; }
  long absence(int q) const { return queues_[q].absent_worst; }
  long head_wait(int q) const { return queues_[q].head_worst; }
  long passed_over(int q) const { return queues_[q].passed_worst; }
  size_t done(int q) const { return queues_[q].completed; }
  size_t jobs(int q) const { return queues_[q].jobs.size(); }

 private:
  void submit(long t);
  void admit(long t);
  void pick(long t);
  void issue(long t);
  void decide(long t);
  void output(long t);
  void input(long t);
  template <typename Eligible>
  int segment_pick(int last, Eligible eligible) const;
  void credit(long t);
  void measure(long t);
  void account(long t);
  void entitle();
  bool has_priority(int c) const;
  long context_key(int c) const;
  double admit_key(int q) const;
  int admit_bulk(long t, const std::vector<int>& free_contexts);
  int round_robin(int last, const std::vector<bool>& candidates) const;
  bool latency_held() const;
  void start_job(long t, int c, int q);
  RunResult report(bool verbose);

  const Scenario& s_;
  const Rules& rules_;
  int slots_;
  int hold_;
  int plane_beats_;
  int data_beats_;
  int turnaround_ = 0;
  bool held_allowed_ = false;
  int bulk_contexts_ = 0;
  std::vector<Job> jobs_;
  std::vector<Context> contexts_;
  std::vector<Queue> queues_;

  long busy_until_ = 0;
  int running_ = -1;
  int last_start_ = -1;
  bool waited_with_other_ = false;
  long held_ = 0;
  long issued_since_ = 0;
  long bucket_ = 0;
  long forfeit_ = 0;
  long forgiven_ = 0;
  long last_admit_ = -kAdmitGap;
  int last_admit_queue_ = -1;
  int last_latency_queue_ = -1;
  int last_bulk_queue_ = -1;
  int in_seg_ = -1;
  int in_seg_beats_ = 0;
  int in_rr_ = 0;
  int out_seg_ = -1;
  int out_seg_beats_ = 0;
  int out_rr_ = 0;
  long completed_ = 0;
  std::vector<Window> windows_;
  Window window_;
  bool trace_ = false;
  std::vector<bool> entitled_;
  bool crowded_ = false;
  long waiting_sum_ = 0;
};

bool Model::has_priority(int c) const {
  const Context& ctx = contexts_[c];
  if (!queues_[jobs_[ctx.job].queue].latency) return false;
  return ctx.keep_priority || bucket_ >= static_cast<long>(slots_) * 256;
}

// Key of a context's queue, with the deficits of the waiting bulk queues added
// for a queue that is not entitled
long Model::context_key(int c) const {
  const int q = jobs_[contexts_[c].job].queue;
  long deficit = queues_[q].deficit;
  if (rules_.rotating_key && !queues_[q].latency && !entitled_[q]) deficit += waiting_sum_;
  deficit = std::clamp<long>(deficit, -32768, 32767);
  if (!rules_.per_weight) return deficit;
  return deficit * 256 / queues_[q].weight;
}

double Model::admit_key(int q) const {
  const Queue& queue = queues_[q];
  const double deficit = static_cast<double>(std::clamp<long>(queue.deficit, -524288, 524287));
  return (deficit - static_cast<double>(rules_.job_term) * (queue.held + 1)) / queue.weight;
}

// -----------------------------------------------------------------------------
// Descriptors
// -----------------------------------------------------------------------------
void Model::submit(long t) {
  for (Queue& queue : queues_) {
    if (s_.closed_loop < 0) {
      while (queue.submitted < queue.jobs.size() && queue.waiting() < kQueueDepth) ++queue.submitted;
    } else if (queue.submitted < queue.jobs.size() && !queue.outstanding() && t >= queue.submit_at) {
      ++queue.submitted;
    }
  }
}

// -----------------------------------------------------------------------------
// Admission
// -----------------------------------------------------------------------------
void Model::start_job(long t, int c, int q) {
  Queue& queue = queues_[q];
  Context& ctx = contexts_[c];
  const Job& job = jobs_[queue.jobs[queue.admitted]];
  ctx = Context();
  ctx.state = CTX_LOADING;
  ctx.job = queue.jobs[queue.admitted];
  ctx.load_start = t + kRequest;
  ctx.beats_left = job.planes * plane_beats_;
  ++queue.admitted;
  ++queue.undecided;
  ++queue.held;
  queue.ended = false;
  queue.displaced = false;
  last_admit_ = t;
  last_admit_queue_ = q;
  if (queue.latency) {
    last_latency_queue_ = q;
  } else {
    last_bulk_queue_ = q;
  }

  queue.head_worst = std::max(queue.head_worst, t - queue.head_since);
  queue.head_since = queue.waiting() > 0 ? t : -1;
  queue.passed_worst = std::max(queue.passed_worst, queue.passed_over);
  queue.passed_over = 0;
}

// Entitled queues, and whether backlogged bulk queues outnumber the bulk contexts
void Model::entitle() {
  const int queues = static_cast<int>(queues_.size());
  long wb = 0;
  int backlogged = 0;
  bool latency_backlogged = false;
  for (const Queue& queue : queues_) {
    if (queue.latency) {
      latency_backlogged = latency_backlogged || queue.backlogged();
    } else if (queue.backlogged()) {
      wb += queue.weight;
      ++backlogged;
    }
  }

  // bulk contexts, one fewer while latency work is present
  bulk_contexts_ = s_.contexts - (s_.reserve || latency_backlogged || latency_held() ? 1 : 0);
  crowded_ = backlogged > bulk_contexts_;
  std::vector<int> eligible;
  for (int q = 0; q < queues; ++q) {
    const Queue& queue = queues_[q];
    if (queue.latency || !queue.backlogged()) continue;
    if (4L * bulk_contexts_ * queue.weight >= static_cast<long>(rules_.entitle) * wb) eligible.push_back(q);
  }
  std::stable_sort(eligible.begin(), eligible.end(),
                   [&](int a, int b) { return queues_[a].weight > queues_[b].weight; });
  entitled_.assign(queues, false);
  for (int i = 0; i < static_cast<int>(eligible.size()) && i < bulk_contexts_ - 1; ++i) entitled_[eligible[i]] = true;
}

// First candidate in round-robin order after queue last
int Model::round_robin(int last, const std::vector<bool>& candidates) const {
  const int queues = static_cast<int>(queues_.size());
  for (int step = 1; step <= queues; ++step) {
    const int q = (last + step + queues) % queues;
    if (candidates[q]) return q;
  }
  return -1;
}

bool Model::latency_held() const {
  for (const Context& ctx : contexts_) {
    if (ctx.state != CTX_FREE && queues_[jobs_[ctx.job].queue].latency) return true;
  }
  return false;
}

// Tiered bulk admission to the first free shared context
int Model::admit_bulk(long t, const std::vector<int>& free_contexts) {
  enum { TIER_OVERDUE, TIER_ENTITLED, TIER_AT_LIMIT, TIER_DISPLACED, TIER_LIMIT, TIER_KEY, TIER_KEY_HELD, TIERS };
  const int queues = static_cast<int>(queues_.size());
  if (free_contexts.empty()) return -1;
  const bool overdue = rules_.admit_order != ADMIT_KEYED;
  const bool limit_tier = rules_.admit_order == ADMIT_LIMIT_TIER;
  std::vector<bool> round_robin_tier(TIERS, false);
  round_robin_tier[TIER_OVERDUE]   = overdue;
  round_robin_tier[TIER_AT_LIMIT]  = limit_tier;
  round_robin_tier[TIER_DISPLACED] = rules_.admit_order == ADMIT_DISPLACED_RR;
  round_robin_tier[TIER_LIMIT]     = rules_.admit_order == ADMIT_DISPLACED_RR;

  entitle();
  const std::vector<bool>& entitled = entitled_;

  // tiers
  std::vector<int> tier(queues, -1);
  for (int q = 0; q < queues; ++q) {
    const Queue& queue = queues_[q];
    if (queue.latency || queue.waiting() == 0) continue;
    const bool at_limit = queue.held == 0 && queue.deficit >= rules_.credit_limit;
    if (overdue && queue.passed_over >= rules_.overdue) {
      tier[q] = TIER_OVERDUE;
    } else if (entitled[q] && queue.held == 0) {
      tier[q] = TIER_ENTITLED;
    } else if (limit_tier && at_limit) {
      tier[q] = TIER_AT_LIMIT;
    } else if (queue.displaced) {
      tier[q] = TIER_DISPLACED;
    } else if (at_limit) {
      tier[q] = rules_.limit_after ? TIER_LIMIT : TIER_DISPLACED;
    } else {
      tier[q] = rules_.no_context_first && queue.held > 0 ? TIER_KEY_HELD : TIER_KEY;
    }
  }
  int first = TIERS;
  for (int q = 0; q < queues; ++q) {
    if (tier[q] >= 0) first = std::min(first, tier[q]);
  }
  if (first == TIERS) return -1;

  // round-robin tiers after the last bulk admission, the others by key
  int best = -1;
  if (round_robin_tier[first]) {
    std::vector<bool> members(queues);
    for (int q = 0; q < queues; ++q) members[q] = tier[q] == first;
    best = round_robin(last_bulk_queue_, members);
  } else {
    for (int step = 1; step <= queues; ++step) {
      const int q = (last_admit_queue_ + step + queues) % queues;
      if (tier[q] != first) continue;
      if (best < 0 || admit_key(q) > admit_key(best)) best = q;
    }
  }

  // displaced marks and pass-over counts on every other waiting queue
  for (int q = 0; q < queues; ++q) {
    Queue& queue = queues_[q];
    if (q == best || queue.latency || queue.waiting() == 0) continue;
    ++queue.passed_over;
    if (queue.held > 0) continue;
    const bool owed = queue.deficit > 0;
    switch (rules_.displaced) {
      case DISPLACED_ENDED: queue.displaced = queue.displaced || queue.ended; break;
      case DISPLACED_OWED: queue.displaced = queue.displaced || owed; break;
      case DISPLACED_BOTH: queue.displaced = queue.displaced || (queue.ended && owed); break;
      default: break;
    }
  }
  if (trace_) {
    std::printf("%8ld admit q%d tier %d to c%d, deficits", t, best, tier[best], free_contexts.front());
    for (const Queue& queue : queues_) std::printf(" %ld/%d", queue.deficit, queue.held);
    std::printf("\n");
  }
  start_job(t, free_contexts.front(), best);
  return best;
}

void Model::admit(long t) {
  const int queues = static_cast<int>(queues_.size());
  const bool bounded = rules_.admit_order != ADMIT_KEYED;

  // a queue without a head restarts its wait and pass-over count
  for (Queue& queue : queues_) {
    if (queue.waiting() == 0) {
      queue.head_since = -1;
      queue.passed_over = 0;
    } else if (queue.head_since < 0) {
      queue.head_since = t;
    }
  }

  if (t - last_admit_ < kAdmitGap) return;
  const int reserved = s_.reserve ? s_.contexts - 1 : -1;
  std::vector<int> shared;
  bool reserved_free = false;
  for (int c = 0; c < s_.contexts; ++c) {
    if (contexts_[c].state != CTX_FREE || t < contexts_[c].free_at) continue;
    if (c == reserved) {
      reserved_free = true;
    } else {
      shared.push_back(c);
    }
  }
  if (shared.empty() && !reserved_free) return;

  // latency class first, by key or round-robin after the last latency admission
  bool bulk_waits = false;
  int latency = -1;
  std::vector<bool> latency_heads(queues, false);
  for (int step = 1; step <= queues; ++step) {
    const int q = (last_admit_queue_ + step + queues) % queues;
    const Queue& queue = queues_[q];
    if (queue.waiting() == 0) continue;
    if (!queue.latency) {
      bulk_waits = true;
    } else {
      latency_heads[q] = true;
      if (latency < 0 || admit_key(q) > admit_key(latency)) latency = q;
    }
  }
  if (bounded) latency = round_robin(last_latency_queue_, latency_heads);

  // The reserved context, or a shared one while no bulk head waits. With the
  // reserve cleared every order but keyed also lets one latency job in beside bulk.
  if (latency >= 0) {
    if (reserved_free) {
      start_job(t, reserved, latency);
      return;
    }
    const bool room = !bulk_waits || (bounded && !s_.reserve && !latency_held());
    if (room && !shared.empty()) {
      start_job(t, shared.front(), latency);
      return;
    }
  }
  if (bulk_waits) admit_bulk(t, shared);
}

// -----------------------------------------------------------------------------
// Pass pick
// -----------------------------------------------------------------------------
void Model::pick(long t) {
  if (t < busy_until_) return;
  if (rules_.held_entitled || rules_.rotating_key) entitle();
  if (entitled_.empty()) entitled_.assign(queues_.size(), false);
  waiting_sum_ = 0;
  bool first = true;
  for (const Queue& queue : queues_) {
    if (queue.latency || queue.waiting() == 0 || queue.held > 0) continue;
    if (rules_.rotating_key == 1) {
      waiting_sum_ += queue.deficit;
    } else if (first || queue.deficit > waiting_sum_) {
      waiting_sum_ = queue.deficit;
    }
    first = false;
  }
  std::vector<int> ready;
  for (int c = 0; c < s_.contexts; ++c) {
    const Context& ctx = contexts_[c];
    if ((ctx.state == CTX_READY && t >= ctx.ready_at) || (ctx.state == CTX_DECODING && t >= ctx.pass_end + turnaround_)) {
      ready.push_back(c);
    }
  }

  // held pass of the context that ran last while its decision is pending
  if (last_start_ >= 0) {
    const Context& last = contexts_[last_start_];
    if (last.state == CTX_DECODING && t < last.pass_end + turnaround_) {
      bool hold = false;
      if (has_priority(last_start_) && last.keep_priority) {
        hold = true;
      } else if (held_allowed_ && !ready.empty() && last.passes_run - 1 < s_.iter_cap &&
                 !(rules_.held_entitled && crowded_ && !entitled_[jobs_[last.job].queue])) {
        hold = true;
        const long own = rules_.rotating_key ? context_key(last_start_)
                                             : std::clamp<long>(queues_[jobs_[last.job].queue].deficit, -32768, 32767);
        for (int c : ready) {
          const long other = rules_.rotating_key
                                 ? context_key(c)
                                 : std::clamp<long>(queues_[jobs_[contexts_[c].job].queue].deficit, -32768, 32767);
          if (has_priority(c) || own <= other + slots_) hold = false;
        }
      }
      if (hold) {
        if (!ready.empty()) waited_with_other_ = true;
        return;
      }
    }
  }
  if (ready.empty()) return;

  int best = -1;
  for (int step = 1; step <= s_.contexts; ++step) {
    const int c = (last_start_ + step + s_.contexts) % s_.contexts;
    if (std::find(ready.begin(), ready.end(), c) == ready.end()) continue;
    if (best < 0) {
      best = c;
      continue;
    }
    const bool priority = has_priority(c);
    const bool best_priority = has_priority(best);
    if (priority != best_priority) {
      if (priority) best = c;
      continue;
    }
    if (context_key(c) > context_key(best)) best = c;
  }

  Context& ctx = contexts_[best];
  if (trace_) {
    std::printf("%8ld pass c%d q%d%s, deficits", t, best, jobs_[ctx.job].queue,
                best == last_start_ && waited_with_other_ ? " held" : "");
    for (const Queue& queue : queues_) std::printf(" %ld", queue.deficit);
    std::printf("\n");
  }
  if (best == last_start_ && waited_with_other_) ++held_;
  waited_with_other_ = false;
  if (ctx.passes_run == 0 && queues_[jobs_[ctx.job].queue].latency && has_priority(best)) ctx.keep_priority = true;
  ++ctx.passes_run;
  ctx.state = CTX_DECODING;
  ctx.pass_end = t + slots_;
  busy_until_ = ctx.pass_end;
  running_ = best;
  last_start_ = best;
}

// -----------------------------------------------------------------------------
// Issue, charge and decisions
// -----------------------------------------------------------------------------
void Model::issue(long t) {
  if (t >= busy_until_ || running_ < 0) return;
  const int q = jobs_[contexts_[running_].job].queue;
  Queue& queue = queues_[q];
  ++window_.slots[q];
  ++issued_since_;
  if (queue.deficit - 1 < -rules_.debt_limit) {
    ++forgiven_;
  } else {
    --queue.deficit;
  }
  if (queue.latency) {
    const Context& ctx = contexts_[running_];
    const long floor = ctx.keep_priority ? -static_cast<long>(s_.iter_cap + 1) * slots_ * 256 : 0;
    if (bucket_ - 256 >= floor) {
      bucket_ -= 256;
    } else if (bucket_ > floor) {
      bucket_ = floor;
    }
  }
}

void Model::decide(long t) {
  for (Context& ctx : contexts_) {
    if (ctx.state != CTX_DECODING || t != ctx.pass_end + turnaround_ - 1) continue;
    const Job& job = jobs_[ctx.job];
    if (ctx.passes_run < job.passes) continue;
    Queue& queue = queues_[job.queue];
    ctx.state = CTX_DONE;
    ctx.out_at = t + kDoneToOutput;
    ctx.out_left = (job.corrected ? data_beats_ : 0) + 1;
    --queue.undecided;
    --queue.held;
    queue.ended = true;
  }
}

// -----------------------------------------------------------------------------
// Streams
// -----------------------------------------------------------------------------
// Both streams move one beat a cycle in segments of up to 16 beats, latency
// class first at segment boundaries, others in turn.
template <typename Eligible>
int Model::segment_pick(int last, Eligible eligible) const {
  int pick = -1;
  for (int step = 1; step <= s_.contexts; ++step) {
    const int c = (last + step) % s_.contexts;
    if (!eligible(c)) continue;
    if (pick < 0 || (queues_[jobs_[contexts_[c].job].queue].latency &&
                     !queues_[jobs_[contexts_[pick].job].queue].latency)) {
      pick = c;
    }
  }
  return pick;
}

void Model::output(long t) {
  auto eligible = [&](int c) {
    const Context& ctx = contexts_[c];
    if (ctx.state != CTX_DONE || t < ctx.out_at || ctx.out_left == 0) return false;
    const Queue& queue = queues_[jobs_[ctx.job].queue];
    return queue.jobs[queue.completed] == ctx.job;
  };
  if (out_seg_ < 0) {
    out_seg_ = segment_pick(out_rr_, eligible);
    if (out_seg_ < 0) return;
    out_seg_beats_ = 0;
    out_rr_ = out_seg_;
  }
  Context& ctx = contexts_[out_seg_];
  --ctx.out_left;
  ++out_seg_beats_;
  if (ctx.out_left == 0) {
    Queue& queue = queues_[jobs_[ctx.job].queue];
    ++queue.completed;
    ++completed_;
    queue.submit_at = t + 1 + std::max(0L, s_.closed_loop);
    ctx.state = CTX_FREE;
    ctx.free_at = t + 1;
    out_seg_ = -1;
  } else if (out_seg_beats_ == kSegmentBeats) {
    out_seg_ = -1;
  }
}

void Model::input(long t) {
  auto eligible = [&](int c) {
    const Context& ctx = contexts_[c];
    return ctx.state == CTX_LOADING && ctx.beats_left > 0 && t >= ctx.load_start;
  };
  if (in_seg_ < 0) {
    in_seg_ = segment_pick(in_rr_, eligible);
    if (in_seg_ < 0) return;
    in_seg_beats_ = 0;
    in_rr_ = in_seg_;
  }
  Context& ctx = contexts_[in_seg_];
  --ctx.beats_left;
  ++in_seg_beats_;
  if (ctx.beats_left == 0) {
    ctx.state = CTX_READY;
    ctx.ready_at = t + kLoadToReady;
    in_seg_ = -1;
  } else if (in_seg_beats_ == kSegmentBeats || ctx.beats_left % plane_beats_ == 0) {
    in_seg_ = -1;
  }
}

// -----------------------------------------------------------------------------
// Credit rounds, limits and grace
// -----------------------------------------------------------------------------
void Model::credit(long t) {
  auto gains = [&](const Queue& queue) {
    if (rules_.limit_leaves_w && queue.deficit >= rules_.credit_limit) return false;
    return queue.backlogged() || (rules_.grace_credit && queue.idle_since >= 0 && t - queue.idle_since < rules_.grace);
  };
  long weight_sum = 0;
  for (const Queue& queue : queues_) {
    if (gains(queue)) weight_sum += queue.weight;
  }
  const long round = static_cast<long>(rules_.quantum) * weight_sum;
  if (weight_sum > 0 && issued_since_ >= round) {
    issued_since_ -= round;

    // The gain of queues waiting without a context is shared out again over
    // the holders of rotating contexts, so running queues stay zero-sum.
    long waiting_gain = 0;
    int rotating = 0;
    if (rules_.transfer) {
      entitle();
      for (size_t q = 0; q < queues_.size(); ++q) {
        const Queue& queue = queues_[q];
        if (queue.latency || !queue.backlogged()) continue;
        if (queue.held == 0 && queue.waiting() > 0) waiting_gain += static_cast<long>(queue.weight) * rules_.quantum;
        if (queue.held > 0 && !entitled_[q]) ++rotating;
      }
    }
    for (size_t q = 0; q < queues_.size(); ++q) {
      Queue& queue = queues_[q];
      if (!gains(queue)) continue;
      long gain = static_cast<long>(queue.weight) * rules_.quantum;
      if (rotating > 0 && !queue.latency && queue.held > 0 && !entitled_[q]) gain += waiting_gain / rotating;
      if (queue.deficit > rules_.credit_limit) {
        forfeit_ += gain;
      } else {
        queue.deficit += gain;
      }
    }
  }
  for (Queue& queue : queues_) {
    if (queue.deficit > rules_.credit_limit) {
      forfeit_ += queue.deficit - rules_.credit_limit;
      queue.deficit = rules_.credit_limit;
    }
    if (queue.backlogged()) {
      queue.idle_since = -1;
      continue;
    }
    queue.displaced = false;
    if (queue.idle_since < 0) queue.idle_since = t;
    if (t - queue.idle_since >= rules_.grace && queue.deficit != 0) {
      if (queue.deficit > 0) {
        forfeit_ += queue.deficit;
      } else {
        forgiven_ -= queue.deficit;
      }
      queue.deficit = 0;
    }
  }
  if (s_.bucket_rate > 0) bucket_ = std::min(bucket_ + s_.bucket_rate, static_cast<long>(s_.bucket_depth) * 256);
}

// -----------------------------------------------------------------------------
// Measurement
// -----------------------------------------------------------------------------
void Model::measure(long t) {
  const int queues = static_cast<int>(queues_.size());
  if (window_.cycles == kWindow) {
    window_.held = held_;
    windows_.push_back(window_);
    window_ = Window();
  }
  if (window_.slots.empty()) {
    window_.start = t;
    window_.slots.assign(queues, 0);
    window_.sure.assign(queues, true);
    window_.any.assign(queues, false);
  }
}

// Occupancy and backlog at the end of a cycle
void Model::account(long t) {
  const int queues = static_cast<int>(queues_.size());
  int occupied = 0;
  for (const Context& ctx : contexts_) occupied += ctx.state == CTX_DECODING;
  if (occupied >= 2) {
    ++window_.occ2;
    if (t < busy_until_) ++window_.occ2_issue;
  }
  for (int q = 0; q < queues; ++q) {
    Queue& queue = queues_[q];

    // A closed-loop queue never has a second descriptor waiting, so it counts
    // as backlogged while it has a job outstanding or one about to be submitted.
    const bool active = s_.closed_loop >= 0 ? queue.submitted < queue.jobs.size() || queue.outstanding()
                                            : queue.waiting() > 0;
    window_.sure[q] = window_.sure[q] && active;
    window_.any[q] = window_.any[q] || queue.outstanding();

    const bool absent = !queue.latency && queue.waiting() > 0 && queue.held == 0;
    if (absent && queue.absent_from < 0) queue.absent_from = t;
    if (!absent && queue.absent_from >= 0) {
      queue.absent_worst = std::max(queue.absent_worst, t - queue.absent_from);
      queue.absent_from = -1;
    }
  }
  ++window_.cycles;
}

// -----------------------------------------------------------------------------
// Run and report
// -----------------------------------------------------------------------------
RunResult Model::run(bool verbose) {
  long t = 0;
  const long total = static_cast<long>(jobs_.size());
  for (; completed_ < total && t < kCycleLimit; ++t) {
    measure(t);
    submit(t);
    pick(t);
    issue(t);
    decide(t);
    output(t);
    input(t);
    admit(t);
    credit(t);
    account(t);
  }
  for (Queue& queue : queues_) {
    if (queue.absent_from >= 0) queue.absent_worst = std::max(queue.absent_worst, t - queue.absent_from);
    if (queue.head_since >= 0) queue.head_worst = std::max(queue.head_worst, t - queue.head_since);
    queue.passed_worst = std::max(queue.passed_worst, queue.passed_over);
  }
  RunResult result = report(verbose);
  result.cycles = t;
  result.complete = completed_ == total;
  return result;
}

RunResult Model::report(bool verbose) {
  const int queues = static_cast<int>(queues_.size());
  RunResult result;
  result.queues.resize(queues);
  result.held = held_;
  result.forfeit = forfeit_;
  result.forgiven = forgiven_;
  result.latency_bound = static_cast<long>(s_.bucket_rate) * kWindow / 256 + s_.bucket_depth +
                         static_cast<long>(s_.iter_cap + 1) * slots_;

  long previous_held = 0;
  for (size_t w = 0; w < windows_.size(); ++w) {
    const Window& window = windows_[w];
    char text[160];
    std::string line;
    const long held = window.held - previous_held;
    previous_held = window.held;
    if (window.occ2 > 0) {
      const double rate = static_cast<double>(window.occ2_issue) / window.occ2;
      result.worst_issue = std::min(result.worst_issue, rate);
      result.issue.push_back(rate);
      std::snprintf(text, sizeof text, "  %4zu %8ld %6.1f%% %4ld", w, window.start, 100.0 * rate, held);
    } else {
      result.issue.push_back(-1.0);
      std::snprintf(text, sizeof text, "  %4zu %8ld      - %4ld", w, window.start, held);
    }
    line = text;

    int backlogged = 0;
    bool mixed = false;
    long slots = 0;
    double weights = 0.0;
    for (int q = 0; q < queues; ++q) {
      if (window.any[q] && !window.sure[q]) mixed = true;
      if (!window.sure[q]) continue;
      ++backlogged;
      if (queues_[q].latency) continue;
      slots += window.slots[q];
      weights += queues_[q].weight;
    }
    if (mixed || backlogged < 2 || slots == 0) {
      if (verbose) std::printf("%s  %s\n", line.c_str(), mixed ? "backlog changed" : "under two backlogged");
      continue;
    }
    ++result.measured;
    for (int q = 0; q < queues; ++q) {
      if (!window.sure[q]) {
        line += "      -";
        continue;
      }
      if (queues_[q].latency) {
        result.queues[q].latency_worst = std::max(result.queues[q].latency_worst, window.slots[q]);
        std::snprintf(text, sizeof text, " %6ld", window.slots[q]);
        line += text;
        continue;
      }
      const double error = (static_cast<double>(window.slots[q]) / slots) / (queues_[q].weight / weights) - 1.0;
      std::snprintf(text, sizeof text, " %+6.1f", 100.0 * error);
      line += text;
      QueueResult& cell = result.queues[q];
      if (std::fabs(error) > cell.worst) {
        cell.worst = std::fabs(error);
        cell.signed_worst = error;
      }
    }
    if (verbose) std::printf("%s\n", line.c_str());
  }
  return result;
}

// -----------------------------------------------------------------------------
// Scenario run
// -----------------------------------------------------------------------------
RunResult run_scenario(const Scenario& s, const Options& options, bool print) {
  const Code code = load_code(s.code);
  const SlotTable table = compile_code(code);
  const int slots = s.slots > 0 ? s.slots : table.slots();
  const int queues = static_cast<int>(s.weights.size());

  // job order: each queue's count, or round robin
  std::vector<int> order;
  if (s.queue_jobs.empty()) {
    for (long i = 0; i < s.frames; ++i) order.push_back(static_cast<int>(i % queues));
  } else {
    std::vector<int> left = s.queue_jobs;
    bool any = true;
    while (any) {
      any = false;
      for (int q = 0; q < queues; ++q) {
        if (left[q] > 0) {
          order.push_back(q);
          --left[q];
          any = true;
        }
      }
    }
  }

  // one pool per sense mode, frames numbered by job
  std::vector<std::unique_ptr<LengthPool>> pools(4);
  std::vector<size_t> needed(4, 0);
  for (size_t j = 0; j < order.size(); ++j) needed[s.sense[order[j]]] = j + 1;
  for (int sense = 0; sense < 4; ++sense) {
    if (needed[sense] == 0) continue;
    pools[sense] = std::make_unique<LengthPool>(code, sense, s.rber, s.iter_cap, options.seed, options.cache);
    pools[sense]->fill(needed[sense], options.threads);
  }
  std::vector<Job> jobs;
  long passes = 0;
  for (size_t j = 0; j < order.size(); ++j) {
    const int sense = s.sense[order[j]];
    const JobLength& length = pools[sense]->at(j);
    jobs.push_back({order[j], length.passes, length.corrected, sense + 1});
    passes += length.passes;
  }

  Rules rules = options.rules;
  if (s.credit_limit >= 0) rules.credit_limit = s.credit_limit;
  Model model(s, rules, code, slots, table.hold, jobs);
  if (print) {
    std::printf("scenario %s: %d queues, weights", s.name.c_str(), queues);
    for (int w : s.weights) std::printf(" %d", w);
    std::printf(", %d contexts, reserve %s, code %s (S %d, H %d), %zu jobs, %.2f passes a job\n", s.contexts,
                s.reserve ? "set" : "cleared", code.name.c_str(), slots, table.hold, jobs.size(),
                jobs.empty() ? 0.0 : static_cast<double>(passes) / jobs.size());
    if (s.credit_limit >= 0) std::printf("  CREDIT_LIMIT %d for this scenario\n", s.credit_limit);
    if (!s.latency.empty() && s.bucket_rate > 0) {
      std::printf("  latency slots a window at most %ld (bucket rate x window + depth + one capped job)\n",
                  static_cast<long>(s.bucket_rate) * kWindow / 256 + s.bucket_depth +
                      static_cast<long>(s.iter_cap + 1) * slots);
    }
    if (options.verbose) std::printf("  window   start  issue2 held  error per queue (%%), latency queues in slots\n");
  }
  model.set_trace(options.trace);
  RunResult result = model.run(print && options.verbose);

  // goal of the scenario
  for (int q = 0; q < queues; ++q) {
    const bool latency = std::find(s.latency.begin(), s.latency.end(), q) != s.latency.end();
    if (latency) continue;
    if (s.goal == GOAL_HEAVY && s.weights[q] < s.heavy_weight) continue;
    result.goal_worst = std::max(result.goal_worst, result.queues[q].worst);
  }
  result.met = result.complete && result.measured > 0 && result.goal_worst <= kTarget && result.worst_issue >= 0.9;
  for (int q = 0; q < queues; ++q) {
    if (result.queues[q].latency_worst > result.latency_bound) result.met = false;
  }
  if (s.goal == GOAL_ISSUE) result.met = result.complete && result.worst_issue >= 0.9;
  result.reported = s.goal == GOAL_REPORT;

  if (print) {
    std::printf("  queue  weight  worst error  longest absence  longest wait  passed over  jobs done\n");
    for (int q = 0; q < queues; ++q) {
      const QueueResult& cell = result.queues[q];
      char error[32];
      if (cell.latency_worst >= 0) {
        std::snprintf(error, sizeof error, "%ld slots", cell.latency_worst);
      } else if (cell.worst >= 0.0) {
        std::snprintf(error, sizeof error, "%+.1f%%", 100.0 * cell.signed_worst);
      } else {
        std::snprintf(error, sizeof error, "-");
      }
      std::printf("  %5d  %6d  %11s  %15ld  %12ld  %11ld  %4zu/%zu\n", q, s.weights[q], error, model.absence(q),
                  model.head_wait(q), model.passed_over(q), model.done(q), model.jobs(q));
    }
    std::printf("  %ld slots forfeited, %ld forgiven\n", result.forfeit, result.forgiven);
    std::string rates = "  issue rate per window, two or more contexts occupied (%):";
    for (double rate : result.issue) {
      char cell[16] = " -";
      if (rate >= 0.0) std::snprintf(cell, sizeof cell, " %.1f", 100.0 * rate);
      rates += cell;
    }
    std::printf("%s\n", rates.c_str());
  }
  return result;
}

}  // namespace

// -----------------------------------------------------------------------------
// Entry
// -----------------------------------------------------------------------------
int share_main(int argc, char** argv) {
  try {
    const Options options = parse_options(argc, argv);
    if (!options.cache.empty()) mkdir(options.cache.c_str(), 0755);
    const Rules& r = options.rules;
    const char* const rotating[] = {"off", "sum", "max"};
    std::printf("rules: QUANTUM %d, CREDIT_LIMIT %d, DEBT_LIMIT %d, SHARE_GRACE %ld, F4 %d, job term %d, "
                "no-context-first %s, pick key %s, admit order %s, overdue %s\n",
                r.quantum, r.credit_limit, r.debt_limit, r.grace, r.entitle, r.job_term,
                r.no_context_first ? "on" : "off", r.per_weight ? "per-weight" : "deficit",
                kAdmitNames[r.admit_order], r.admit_order == ADMIT_KEYED ? "off" : std::to_string(r.overdue).c_str());
    std::printf("variants: displaced %s, grace credit %s, held %s, held entitled %s, limit leaves W %s, "
                "limit after %s, rotating key %s, transfer %s\n",
                kDisplacedNames[r.displaced], r.grace_credit ? "on" : "off", r.held ? "on" : "off",
                r.held_entitled ? "on" : "off", r.limit_leaves_w ? "on" : "off", r.limit_after ? "on" : "off",
                rotating[r.rotating_key], r.transfer ? "on" : "off");
    std::vector<std::pair<std::string, RunResult>> results;
    for (const std::string& name : options.scenarios) {
      Scenario s = name == "custom" ? Scenario() : preset(name);
      apply_overrides(s, options);
      results.emplace_back(name, run_scenario(s, options, true));
    }

    std::printf("\nscenario         measured  worst error  worst issue2  held  complete   cycles  target\n");
    for (const auto& [name, result] : results) {
      char error[16];
      char issue[16];
      if (result.goal_worst >= 0.0) {
        std::snprintf(error, sizeof error, "%.1f%%", 100.0 * result.goal_worst);
      } else {
        std::snprintf(error, sizeof error, "-");
      }
      if (result.worst_issue <= 1.0) {
        std::snprintf(issue, sizeof issue, "%.1f%%", 100.0 * result.worst_issue);
      } else {
        std::snprintf(issue, sizeof issue, "-");
      }
      std::printf("%-16s %8d  %11s  %12s  %4ld  %8s  %7ld  %s\n", name.c_str(), result.measured, error, issue,
                  result.held, result.complete ? "yes" : "NO", result.cycles,
                  result.reported ? "reported" : result.met ? "met" : "missed");
    }
    return 0;
  } catch (const UsageError& error) {
    std::fprintf(stderr, "qld_ref share: %s\n%s", error.what(), usage().c_str());
    return 2;
  } catch (const std::exception& error) {
    std::fprintf(stderr, "qld_ref share: %s\n", error.what());
    return 1;
  }
}

}  // namespace qld
