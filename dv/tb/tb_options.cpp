// =============================================================================
// tb_options.cpp : command line of qld_sim
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "tb_bench.h"

namespace tb {

bool to_long(const std::string& text, long long& value) {
  if (text.empty()) return false;
  char* end = nullptr;
  value     = std::strtoll(text.c_str(), &end, 0);
  return *end == '\0';
}

namespace {

bool to_double(const std::string& text, double& value) {
  if (text.empty()) return false;
  char* end = nullptr;
  value     = std::strtod(text.c_str(), &end);
  return *end == '\0';
}

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> items;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, separator)) items.push_back(item);
  return items;
}

// A weight list item is W or WxN (N copies of W)
bool parse_weights(const std::string& text, std::vector<int>& weights) {
  for (const std::string& item : split(text, ',')) {
    long long weight = 0;
    long long count  = 1;
    size_t cross     = item.find('x');
    if (cross == std::string::npos) {
      if (!to_long(item, weight)) return false;
    } else if (!to_long(item.substr(0, cross), weight) || !to_long(item.substr(cross + 1), count)) {
      return false;
    }
    if (weight < 1 || weight > 255 || count < 1 || count > MAX_QUEUES) return false;
    for (long long i = 0; i < count; ++i) weights.push_back(static_cast<int>(weight));
  }
  return !weights.empty();
}

// A per-queue list item is V or VxN (N copies of V)
bool parse_queue_list(const std::string& text, std::vector<double>& values) {
  for (const std::string& item : split(text, ',')) {
    double value    = 0.0;
    long long count = 1;
    size_t cross    = item.find('x');
    if (cross == std::string::npos) {
      if (!to_double(item, value)) return false;
    } else if (!to_double(item.substr(0, cross), value) ||
               !to_long(item.substr(cross + 1), count)) {
      return false;
    }
    if (count < 1 || count > MAX_QUEUES) return false;
    for (long long i = 0; i < count; ++i) values.push_back(value);
  }
  return !values.empty();
}

bool parse_queue_ints(const std::string& text, std::vector<int>& values, int low, int high) {
  std::vector<double> items;
  if (!parse_queue_list(text, items)) return false;
  for (double item : items) {
    if (item != static_cast<int>(item) || item < low || item > high) return false;
    values.push_back(static_cast<int>(item));
  }
  return true;
}

bool parse_queue_reals(const std::string& text, std::vector<double>& values, double high) {
  if (!parse_queue_list(text, values)) return false;
  for (double value : values) {
    if (value < 0.0 || value >= high) return false;
  }
  return true;
}

bool parse_int_list(const std::string& text, std::vector<int>& values) {
  for (const std::string& item : split(text, ',')) {
    long long value = 0;
    if (!to_long(item, value)) return false;
    values.push_back(static_cast<int>(value));
  }
  return true;
}

bool parse_sense(const std::string& text, int& sense) {
  static const char* const names[] = {"hard", "soft1", "soft2", "soft3"};
  for (int i = 0; i < 4; ++i) {
    if (text == names[i]) {
      sense = i;
      return true;
    }
  }
  if (text == "mix") {
    sense = SENSE_MIX;
    return true;
  }
  return false;
}

bool parse_faults(const std::string& text, uint32_t& faults) {
  static const char* const names[FAULT_KINDS] = {"",      "early-tlast", "missing-tlast",
                                                 "wrong-plane", "order", "silence"};
  for (const std::string& item : split(text, ',')) {
    bool known = false;
    for (int kind = 1; kind < FAULT_KINDS; ++kind) {
      if (item == names[kind] || item == "all") {
        faults |= 1u << kind;
        known = true;
      }
    }
    if (!known) return false;
  }
  return faults != 0;
}

bool parse_range(const std::string& text, int& low, int& high) {
  const size_t colon = text.find(':');
  long long first    = 0;
  long long second   = 0;
  if (colon == std::string::npos || !to_long(text.substr(0, colon), first) ||
      !to_long(text.substr(colon + 1), second) || first < 1 || second < first ||
      second > 1000000) {
    return false;
  }
  low  = static_cast<int>(first);
  high = static_cast<int>(second);
  return true;
}

// CYCLE:QUEUE:WEIGHT:CLASS, CLASS is bulk or latency
bool parse_class_change(const std::string& text, std::vector<Options::ClassChange>& changes) {
  const std::vector<std::string> items = split(text, ':');
  long long cycle  = 0;
  long long queue  = 0;
  long long weight = 0;
  if (items.size() != 4 || !to_long(items[0], cycle) || !to_long(items[1], queue) ||
      !to_long(items[2], weight) || cycle < 1 || queue < 0 || queue >= MAX_QUEUES || weight < 1 ||
      weight > 255 || (items[3] != "bulk" && items[3] != "latency")) {
    return false;
  }
  Options::ClassChange change;
  change.cycle   = static_cast<uint64_t>(cycle);
  change.queue   = static_cast<int>(queue);
  change.weight  = static_cast<int>(weight);
  change.latency = items[3] == "latency";
  changes.push_back(change);
  return true;
}

// CYCLE:RATE:DEPTH[:latency], a register given as - is not written
bool parse_bucket_change(const std::string& text, std::vector<Options::BucketChange>& changes) {
  const std::vector<std::string> items = split(text, ':');
  if (items.size() != 3 && !(items.size() == 4 && items[3] == "latency")) return false;
  long long cycle = 0;
  if (!to_long(items[0], cycle) || cycle < 1) return false;
  Options::BucketChange change;
  change.cycle        = static_cast<uint64_t>(cycle);
  change.with_latency = items.size() == 4;
  int* fields[2] = {&change.rate, &change.depth};
  for (int i = 0; i < 2; ++i) {
    if (items[i + 1] == "-") continue;
    long long value = 0;
    if (!to_long(items[i + 1], value) || value < 0 || value > 0xFFFF) return false;
    *fields[i] = static_cast<int>(value);
  }
  if (change.rate < 0 && change.depth < 0) return false;
  changes.push_back(change);
  return true;
}

// Options of the contract cases, kept in one block
bool parse_contract_option(const std::string& name, const std::string& value, Options& options,
                           bool& ok) {
  long long number = 0;
  double real      = 0.0;
  if (name == "--stall-passes") {
    ok                   = to_long(value, number) && number >= 0 && number <= 255;
    options.stall_passes = static_cast<int>(number);
  } else if (name == "--load-timeout") {
    ok                   = to_long(value, number) && number >= 1 && number <= 0xFFFFF;
    options.load_timeout = static_cast<int>(number);
  } else if (name == "--sense-faults") {
    ok = parse_faults(value, options.faults);
  } else if (name == "--fault-rate") {
    ok                 = to_double(value, real) && real > 0.0 && real <= 1.0;
    options.fault_rate = real;
  } else if (name == "--stale") {
    ok            = to_double(value, real) && real >= 0.0 && real <= 1.0;
    options.stale = real;
  } else if (name == "--stale-after-reset") {
    ok                        = to_long(value, number) && number >= 1 && number <= 64;
    options.stale_after_reset = static_cast<int>(number);
  } else if (name == "--aborts") {
    ok             = to_long(value, number) && number >= 1 && number <= 10000;
    options.aborts = static_cast<int>(number);
  } else if (name == "--abort-gap") {
    ok = parse_range(value, options.abort_gap_min, options.abort_gap_max);
  } else if (name == "--disabled-queue") {
    ok                     = to_long(value, number) && number >= 0 && number < MAX_QUEUES;
    options.disabled_queue = static_cast<int>(number);
  } else if (name == "--bad-queue") {
    ok                = to_long(value, number) && number >= 1 && number <= 1000;
    options.bad_queue = static_cast<int>(number);
  } else if (name == "--llr-rewrite") {
    ok                   = to_long(value, number) && number >= 1 && number <= 1000;
    options.llr_rewrites = static_cast<int>(number);
  } else if (name == "--code-churn") {
    ok                 = to_long(value, number) && number >= 1 && number <= 1000;
    options.code_churn = static_cast<int>(number);
  } else if (name == "--queue-sense") {
    options.queue_sense.clear();
    ok = parse_queue_ints(value, options.queue_sense, -1, 3);
  } else if (name == "--irq-enable") {
    ok                 = to_long(value, number) && number >= 0 && number <= 0x1F;
    options.irq_enable = static_cast<int>(number);
  } else {
    return false;
  }
  return true;
}

// -----------------------------------------------------------------------------
// Scheduling scenarios and traces
// -----------------------------------------------------------------------------
bool schedule_flag(const std::string& name, Options& options) {
  if (name == "--share-trace") {
    options.share_trace = true;
  } else if (name == "--assert-targets") {
    options.assert_targets = true;
  } else if (name == "--latency-interleave") {
    options.latency_interleave = true;
  } else if (name == "--latency-boundary") {
    options.latency_boundary = true;
    options.perf             = true;
  } else if (name == "--latency-tokens") {
    options.latency_tokens = true;
  } else if (name == "--share-report") {
    options.share_report = true;
  } else {
    return false;
  }
  return true;
}

bool schedule_option(const std::string& name, const std::string& value, Options& options,
                     bool& ok) {
  long long number = 0;
  if (name == "--latency-pause") {
    size_t colon  = value.find(':');
    long long low = 0;
    ok = colon != std::string::npos && to_long(value.substr(0, colon), low) &&
         to_long(value.substr(colon + 1), number) && low >= 1 && low < 160 && number >= 1 &&
         number <= 1000000;
    options.pause_beat   = static_cast<int>(low);
    options.pause_cycles = static_cast<uint64_t>(number);
    options.perf         = true;
  } else if (name == "--latency-phase") {
    ok = to_long(value, number) && number >= 1 && number <= 1000;
    options.latency_phase_step = static_cast<int>(number);
  } else if (name == "--latency-loop") {
    const size_t colon = value.find(':');
    long long low      = 0;
    ok = colon != std::string::npos && to_long(value.substr(0, colon), low) &&
         to_long(value.substr(colon + 1), number) && low >= -256 && number >= low &&
         number <= 100000;
    options.latency_loop = true;
    options.loop_low     = static_cast<int>(low);
    options.loop_high    = static_cast<int>(number);
  } else if (name == "--latency-sweep") {
    ok = parse_range(value, options.latency_sweep_step, options.latency_sweep_span);
  } else if (name == "--reserve") {
    ok              = value == "0" || value == "1";
    options.reserve = value == "1" ? 1 : 0;
  } else if (name == "--reserve-toggle") {
    ok = to_long(value, number) && number >= 1 && number <= 10000000;
    options.reserve_toggle = static_cast<uint64_t>(number);
  } else if (name == "--share-min-weight") {
    ok = to_long(value, number) && number >= 1 && number <= 255;
    options.share_min_weight = static_cast<int>(number);
  } else if (name == "--class-change") {
    ok = parse_class_change(value, options.class_changes);
  } else if (name == "--share-classes") {
    ok                      = value == "bulk" || value == "all";
    options.share_bulk_only = value == "bulk";
  } else if (name == "--share-limit") {
    std::vector<int> limits;
    ok = parse_int_list(value, limits) && limits.size() == 2 && limits[0] >= 0 &&
         limits[0] <= 0xFFFF && limits[1] >= 0 && limits[1] <= 0xFFFF;
    options.credit_limit = ok ? limits[0] : -1;
    options.debt_limit   = ok ? limits[1] : -1;
  } else if (name == "--bucket-change") {
    ok           = parse_bucket_change(value, options.bucket_changes);
    options.perf = true;
  } else if (name == "--share-grace") {
    ok = to_long(value, number) && number >= 0 && number <= 0xFFFFF;
    options.share_grace = static_cast<int>(number);
  } else {
    return false;
  }
  return true;
}

bool check_contract_options(const Options& options, std::string& error) {
  if ((options.faults != 0) != (options.fault_rate > 0.0)) {
    error = "--sense-faults and --fault-rate go together";
  } else if (options.disabled_queue >= options.queues) {
    error = "--disabled-queue names a queue that is not in use";
  } else if ((options.periphery || options.code_churn > 0) && options.reg_checks) {
    error = "--periphery and --code-churn do not mix with --reg-checks";
  } else if (options.code_churn > 0 && options.code2.empty()) {
    error = "--code-churn needs --code2";
  } else if (!options.queue_sense.empty() &&
             static_cast<int>(options.queue_sense.size()) != options.queues) {
    error = "--queue-sense lists " + std::to_string(options.queue_sense.size()) +
            " queues, --queues is " + std::to_string(options.queues);
  } else if (options.llr_rewrites > 0 && options.sense == qld::SENSE_HARD &&
             options.queue_sense.empty()) {
    error = "--llr-rewrite needs soft jobs";
  } else if (options.stale_after_reset > 0 && options.reset_at.empty()) {
    error = "--stale-after-reset needs --reset-at";
  } else if (options.full_queue >= 0 &&
             (options.aborts > 0 || options.disabled_queue >= 0 || options.code_churn > 0)) {
    error = "--full-queue does not mix with aborts, a disabled queue or code churn";
  } else {
    return true;
  }
  return false;
}

}  // namespace

void print_usage() {
  std::printf(
      "usage: qld_sim [options] [+verilator+...]\n"
      "  --code NAME             code of slot 0 (default r889.qct)\n"
      "  --code2 NAME            code of slot 1, jobs pick a slot at random\n"
      "  --sense MODE            hard, soft1, soft2, soft3 or mix (default hard)\n"
      "  --rber X                raw bit error rate of the hard read (default 4e-3)\n"
      "  --error-free            no channel errors\n"
      "  --queues N              queues in use, jobs go round robin (default 16)\n"
      "  --weights LIST          queue weights, W or WxN items (default all 1)\n"
      "  --latency-queues LIST   queues of the latency class\n"
      "  --frames N              jobs in the run (default 400)\n"
      "  --seed N                seed of stimulus and timing (default 7)\n"
      "  --iter-cap N            iteration cap of every job (default 20)\n"
      "  --offset N              offset O of both code slots (default 1)\n"
      "  --limit N               v2c limit L of both code slots (default 2^(MSG_W-1)-1)\n"
      "  --llr e0,...,e7         LLR table 0 (default 4,3,2,1,-4,-3,-2,-1)\n"
      "  --tables N              LLR tables in use, 1 to 8 (tables 1 and up are random)\n"
      "  --bp P                  fraction of cycles with output back-pressure\n"
      "  --bp-burst N            mean length of a back-pressure burst (default 1)\n"
      "  --gap P                 probability of an idle cycle on every input\n"
      "  --bad-desc P            probability of an invalid descriptor\n"
      "  --full-out              output every block column and check the full syndrome\n"
      "  --reg-checks            check reset values, register errors and code-table reads\n"
      "  --reset-at LIST         assert reset at these cycles after traffic starts\n"
      "  --max-cycles N          fail after N cycles (default from the frame count)\n"
      "  --watchdog N            fail after N cycles without a completed job (default 100000)\n"
      "  --trace-fst FILE        write an FST trace (build with TB_TRACE=1)\n"
      "  --verbose               one line per job\n"
      "per queue (lists of V or VxN items, one value a queue):\n"
      "  --queue-rber LIST       raw bit error rate of each queue's jobs\n"
      "  --queue-cap LIST        iteration cap of each queue's jobs\n"
      "  --queue-gap LIST        idle probability within each queue's sense segments\n"
      "  --queue-jobs LIST       jobs of each queue, replaces --frames\n"
      "scheduling and measurement:\n"
      "  --quantum N             QUANTUM register\n"
      "  --bucket-rate N         BUCKET_RATE register (1/256 slot per cycle)\n"
      "  --bucket-depth N        BUCKET_DEPTH register (slots)\n"
      "  --latency-gap MIN:MAX   one latency job per queue at a time, each released MIN to MAX\n"
      "                          cycles after the previous one finished\n"
      "  --latency-target        report the latency bound over jobs that met busy bulk contexts\n"
      "  --full-queue Q          directed case: fill queue Q behind a held request, hold a ninth\n"
      "  --perf                  read the performance counters and report issue rates\n"
      "  --share-window N        snapshot every N cycles and report fair share (implies --perf)\n"
      "  --exact-charge          charged slots must equal (iterations + 1) x slots per job\n"
      "  --name TEXT             scenario name in target lines\n"
      "contract cases:\n"
      "  --stall-passes N        STALL_PASSES register, the model stops the same way\n"
      "  --load-timeout N        LOAD_TIMEOUT register (cycles)\n"
      "  --sense-faults LIST     early-tlast, missing-tlast, wrong-plane, order, silence or all\n"
      "  --fault-rate P          probability that a job's load carries one of those faults\n"
      "  --stale P               probability of replaying a finished load's beats as stale\n"
      "  --stale-after-reset N   send N beats of the loads cut off by each reset after it\n"
      "  --retry                 resubmit every ABORTED job once with the same job ID\n"
      "  --aborts N              abort a queue N times, aimed at each place a job can stand\n"
      "  --abort-gap MIN:MAX     cycles between aborts (default 300:3000)\n"
      "  --disabled-queue Q      queue Q starts disabled and is enabled halfway\n"
      "  --bad-queue N           N descriptors naming a queue at or above NUM_QUEUES\n"
      "  --llr-rewrite N         rewrite the LLR table of a loading soft job N times\n"
      "  --code-churn N          code-slot writes while in use (refused) and while idle\n"
      "  --periphery             every register field, error response, interrupt and a reset\n"
      "                          with an access on every port in its first cycle\n"
      "  --irq-enable MASK       IRQ_ENABLE during traffic (default 0x1F)\n"
      "  --queue-sense LIST      sense mode of each queue's jobs, 0 to 3, or -1 for a mix\n"
      "scheduling scenarios and traces:\n"
      "  --share-trace           print admissions, loads, passes and forfeits, and a summary\n"
      "                          of each fair-share window\n"
      "  --assert-targets        a missed share, latency or issue target fails the run\n"
      "  --latency-pause B:N     every latency load stops for N cycles after B beats\n"
      "  --latency-interleave    latency loads take no precedence at segment boundaries\n"
      "  --latency-phase STEP    release each latency job STEP x k cycles after a bulk pass\n"
      "                          start (k counts the jobs), sweeping the arrival phase\n"
      "  --latency-boundary      a latency job's pass 0 must be the first pass started\n"
      "                          after its first beat, and bank S must hold a bulk context\n"
      "                          at some of those starts\n"
      "  --latency-sweep S:N     release the k-th latency job MIN + (S x k mod N) cycles after\n"
      "                          the previous one finished (MIN from --latency-gap)\n"
      "  --latency-tokens        release a latency job only once BUCKET_LEVEL holds one pass\n"
      "                          of its code\n"
      "  --latency-loop LOW:HIGH the jobs of all latency queues form one stream in job order,\n"
      "                          each going on the descriptor port OFFSET cycles after the first\n"
      "                          cycle in which the status beat of the one before shows on the\n"
      "                          output, OFFSET stepping from LOW to HIGH job by job. A negative\n"
      "                          OFFSET -K sends it once K data beats of that packet are left.\n"
      "                          The first goes once every bulk context holds a bulk job. Every\n"
      "                          one must meet the latency bound, and a BUCKET_LEVEL read at its\n"
      "                          acceptance must show that the bucket held a pass\n"
      "reserve and share assertion:\n"
      "  --reserve 0|1           SCHED_CTRL reserve bit, written before any queue is enabled\n"
      "                          (default leaves the reset value, 1)\n"
      "  --reserve-toggle N      reserve cleared at start and set again N cycles after a bulk\n"
      "                          job takes the highest context. Latency queues wait until\n"
      "                          SCHED_STATUS bit 0 reads 1\n"
      "  --share-min-weight W    share target asserted for queues of weight W and up, lighter\n"
      "                          queues reported only (default 1)\n"
      "  --share-report          shares reported, not asserted\n"
      "  --share-classes C       all (default) or bulk: share measured among bulk queues only\n"
      "closed loop, class changes and share registers:\n"
      "  --closed-loop [N]       each queue submits its next job N cycles (default 0) after the\n"
      "                          status beat of its previous one, and a queue counts as backlogged\n"
      "                          while it has a job outstanding or one still to submit\n"
      "  --class-change C:Q:W:K  at cycle C of traffic, once queue Q holds jobs, write its\n"
      "                          QUEUE_CFG with weight W and class K (bulk or latency), repeatable\n"
      "  --share-limit C,D       SHARE_LIMIT register, credit limit C and debt limit D in slots\n"
      "  --share-grace N         SHARE_GRACE register (cycles)\n"
      "token bucket rewrites:\n"
      "  --bucket-change C:R:D[:latency]\n"
      "                          at cycle C of traffic (and with latency, once a latency job\n"
      "                          holds a context) write BUCKET_RATE R and BUCKET_DEPTH D, either\n"
      "                          may be - to leave it, then snapshot the counters. Repeatable.\n"
      "                          The bucket level, the latency-class slots of every span between\n"
      "                          rewrites and the refill after a rate of 0 are checked\n");
  print_admit_usage();
}

bool parse_options(int argc, char** argv, Options& options, std::string& error) {
  bool weights_given = false;
  for (int i = 1; i < argc; ++i) {
    std::string name = argv[i];
    if (name.rfind("+", 0) == 0) continue;

    // flags
    if (name == "--error-free") {
      options.error_free = true;
      continue;
    }
    if (name == "--full-out") {
      options.full_out = true;
      continue;
    }
    if (name == "--reg-checks") {
      options.reg_checks = true;
      continue;
    }
    if (name == "--verbose") {
      options.verbose = true;
      continue;
    }
    if (name == "--perf") {
      options.perf = true;
      continue;
    }
    if (name == "--exact-charge") {
      options.exact_charge = true;
      options.perf         = true;
      continue;
    }
    if (name == "--latency-target") {
      options.latency_target = true;
      continue;
    }
    if (name == "--retry") {
      options.retry = true;
      continue;
    }
    if (name == "--periphery") {
      options.periphery = true;
      continue;
    }
    if (schedule_flag(name, options)) continue;
    if (admit_flag(name, options)) continue;
    if (name == "--closed-loop") {
      long long turnaround = 0;
      if (i + 1 < argc && to_long(argv[i + 1], turnaround)) {
        ++i;
        if (turnaround < 0 || turnaround > 1000000) {
          error = "bad value '" + std::string(argv[i]) + "' for --closed-loop";
          return false;
        }
      }
      options.closed_loop = static_cast<int>(turnaround);
      continue;
    }
    if (name == "--help" || name == "-h") {
      print_usage();
      std::exit(0);
    }

    // options with a value
    if (i + 1 >= argc) {
      error = "missing value for " + name;
      return false;
    }
    std::string value = argv[++i];
    long long number  = 0;
    double real       = 0.0;
    bool ok           = true;
    if (name == "--code") {
      options.code = value;
    } else if (name == "--code2") {
      options.code2 = value;
    } else if (name == "--sense") {
      ok = parse_sense(value, options.sense);
    } else if (name == "--rber") {
      ok           = to_double(value, real) && real >= 0.0 && real < 0.5;
      options.rber = real;
    } else if (name == "--queues") {
      ok             = to_long(value, number) && number >= 1 && number <= MAX_QUEUES;
      options.queues = static_cast<int>(number);
    } else if (name == "--weights") {
      options.weights.clear();
      ok            = parse_weights(value, options.weights);
      weights_given = true;
    } else if (name == "--latency-queues") {
      options.latency_queues.clear();
      ok = parse_int_list(value, options.latency_queues);
    } else if (name == "--frames") {
      ok             = to_long(value, number) && number >= 1 && number <= 1000000;
      options.frames = static_cast<int>(number);
    } else if (name == "--seed") {
      ok           = to_long(value, number) && number >= 0;
      options.seed = static_cast<uint64_t>(number);
    } else if (name == "--iter-cap") {
      ok               = to_long(value, number) && number >= 0 && number <= 255;
      options.iter_cap = static_cast<int>(number);
    } else if (name == "--offset") {
      ok             = to_long(value, number) && number >= 0 && number <= 31;
      options.offset = static_cast<int>(number);
    } else if (name == "--limit") {
      ok            = to_long(value, number) && number >= 0 && number <= 31;
      options.limit = static_cast<int>(number);
    } else if (name == "--llr") {
      std::vector<int> entries;
      ok = parse_int_list(value, entries) && entries.size() == 8;
      for (int e = 0; ok && e < 8; ++e) {
        ok             = entries[e] >= -8 && entries[e] <= 7 && ((e >= 4) == (entries[e] < 0));
        options.llr[e] = entries[e];
      }
    } else if (name == "--tables") {
      ok             = to_long(value, number) && number >= 1 && number <= LLR_TABLES;
      options.tables = static_cast<int>(number);
    } else if (name == "--bp") {
      ok         = to_double(value, real) && real >= 0.0 && real < 1.0;
      options.bp = real;
    } else if (name == "--bp-burst") {
      ok               = to_long(value, number) && number >= 1 && number <= 100000;
      options.bp_burst = static_cast<int>(number);
    } else if (name == "--gap") {
      ok          = to_double(value, real) && real >= 0.0 && real < 1.0;
      options.gap = real;
    } else if (name == "--bad-desc") {
      ok               = to_double(value, real) && real >= 0.0 && real <= 1.0;
      options.bad_desc = real;
    } else if (name == "--reset-at") {
      std::vector<int> cycles;
      ok = parse_int_list(value, cycles);
      for (int cycle : cycles) {
        ok = ok && cycle > 0;
        options.reset_at.push_back(static_cast<uint64_t>(cycle));
      }
      std::sort(options.reset_at.begin(), options.reset_at.end());
    } else if (name == "--max-cycles") {
      ok                 = to_long(value, number) && number > 0;
      options.max_cycles = static_cast<uint64_t>(number);
    } else if (name == "--watchdog") {
      ok               = to_long(value, number) && number > 0;
      options.watchdog = static_cast<uint64_t>(number);
    } else if (name == "--trace-fst") {
      options.trace = value;
    } else if (name == "--queue-rber") {
      options.queue_rber.clear();
      ok = parse_queue_reals(value, options.queue_rber, 0.5);
    } else if (name == "--queue-cap") {
      options.queue_cap.clear();
      ok = parse_queue_ints(value, options.queue_cap, 0, 255);
    } else if (name == "--queue-gap") {
      options.queue_gap.clear();
      ok = parse_queue_reals(value, options.queue_gap, 1.0);
    } else if (name == "--queue-jobs") {
      options.queue_jobs.clear();
      ok = parse_queue_ints(value, options.queue_jobs, 0, 100000);
    } else if (name == "--quantum") {
      ok              = to_long(value, number) && number >= 0 && number <= 0xFFFF;
      options.quantum = static_cast<int>(number);
    } else if (name == "--bucket-rate") {
      ok                  = to_long(value, number) && number >= 0 && number <= 0xFFFF;
      options.bucket_rate = static_cast<int>(number);
    } else if (name == "--bucket-depth") {
      ok                   = to_long(value, number) && number >= 0 && number <= 0xFFFF;
      options.bucket_depth = static_cast<int>(number);
    } else if (name == "--latency-gap") {
      size_t colon = value.find(':');
      long long low = 0;
      ok = colon != std::string::npos && to_long(value.substr(0, colon), low) &&
           to_long(value.substr(colon + 1), number) && low >= 0 && number >= low &&
           number <= 1000000;
      options.latency_gap_min = static_cast<int>(low);
      options.latency_gap_max = static_cast<int>(number);
    } else if (name == "--full-queue") {
      ok                 = to_long(value, number) && number >= 0 && number < MAX_QUEUES;
      options.full_queue = static_cast<int>(number);
    } else if (name == "--share-window") {
      ok                   = to_long(value, number) && number >= 1000;
      options.share_window = static_cast<uint64_t>(number);
      options.perf         = true;
    } else if (name == "--name") {
      options.name = value;
    } else if (schedule_option(name, value, options, ok)) {
    } else if (admit_option(name, value, options, ok)) {
    } else if (!parse_contract_option(name, value, options, ok)) {
      error = "unknown option " + name;
      return false;
    }
    if (!ok) {
      error = "bad value '" + value + "' for " + name;
      return false;
    }
  }

  // cross checks
  if (!weights_given) options.weights.assign(options.queues, 1);
  if (static_cast<int>(options.weights.size()) != options.queues) {
    error = "--weights lists " + std::to_string(options.weights.size()) + " queues, --queues is " +
            std::to_string(options.queues);
    return false;
  }
  for (int queue : options.latency_queues) {
    if (queue < 0 || queue >= options.queues) {
      error = "latency queue " + std::to_string(queue) + " is not in use";
      return false;
    }
  }
  const struct {
    const char* name;
    size_t size;
  } lists[] = {{"--queue-rber", options.queue_rber.size()},
               {"--queue-cap", options.queue_cap.size()},
               {"--queue-gap", options.queue_gap.size()},
               {"--queue-jobs", options.queue_jobs.size()}};
  for (const auto& list : lists) {
    if (list.size != 0 && static_cast<int>(list.size) != options.queues) {
      error = std::string(list.name) + " lists " + std::to_string(list.size) +
              " queues, --queues is " + std::to_string(options.queues);
      return false;
    }
  }
  if (!options.queue_jobs.empty()) {
    options.frames = 0;
    for (int jobs : options.queue_jobs) options.frames += jobs;
    if (options.frames < 1) {
      error = "--queue-jobs gives no jobs";
      return false;
    }
  }
  if (options.latency_gap_max > 0 && options.latency_queues.empty()) {
    error = "--latency-gap needs --latency-queues";
    return false;
  }
  if (options.perf && !options.reset_at.empty()) {
    error = "counters restart at reset, so --perf and --reset-at do not mix";
    return false;
  }
  if (options.full_queue >= 0) {
    const int queue = options.full_queue;
    int jobs        = 0;
    for (int i = 0; i < options.frames; ++i) jobs += i % options.queues == queue;
    if (!options.queue_jobs.empty() && queue < options.queues) jobs = options.queue_jobs[queue];
    if (queue >= options.queues || options.queues < 2 || jobs <= QUEUE_DEPTH + 1 ||
        !options.reset_at.empty() || options.reg_checks) {
      error = "--full-queue needs a queue in use with more than 9 jobs, another queue, and no "
              "--reset-at or --reg-checks";
      return false;
    }
  }
  if (!check_contract_options(options, error)) return false;
  if (!check_admit_options(options, error)) return false;
  if ((options.pause_beat > 0 || options.latency_phase_step > 0 || options.latency_boundary) &&
      options.latency_queues.empty()) {
    error = "--latency-pause, --latency-phase and --latency-boundary need --latency-queues";
    return false;
  }
  if ((options.latency_phase_step > 0 || options.latency_sweep_step > 0) &&
      options.latency_gap_max == 0) {
    error = "--latency-phase and --latency-sweep need --latency-gap for the least wait between "
            "latency jobs";
    return false;
  }
  if (options.latency_phase_step > 0 && options.latency_sweep_step > 0) {
    error = "--latency-phase and --latency-sweep do not mix";
    return false;
  }
  if (options.latency_tokens && (options.latency_queues.empty() || options.bucket_depth < 0)) {
    error = "--latency-tokens needs --latency-queues and --bucket-depth";
    return false;
  }
  if (options.reserve_toggle > 0) {
    if (options.reserve == 1 || options.latency_queues.empty() || options.periphery ||
        options.reg_checks || !options.reset_at.empty()) {
      error = "--reserve-toggle clears the reserve itself, needs --latency-queues, and does not "
              "mix with --reserve 1, --periphery, --reg-checks or --reset-at";
      return false;
    }
    options.reserve = 0;
  }
  if (options.closed_loop >= 0 && (options.latency_gap_max > 0 || options.full_queue >= 0)) {
    error = "--closed-loop does not mix with --latency-gap or --full-queue";
    return false;
  }
  if (!options.class_changes.empty()) {
    for (const Options::ClassChange& change : options.class_changes) {
      if (change.queue >= options.queues) {
        error = "--class-change names queue " + std::to_string(change.queue) + ", not in use";
        return false;
      }
    }
    if (!options.reset_at.empty() || options.reserve_toggle > 0 || options.disabled_queue >= 0 ||
        options.latency_gap_max > 0 || options.latency_tokens) {
      error = "--class-change does not mix with --reset-at, --reserve-toggle, --disabled-queue, "
              "--latency-gap or --latency-tokens";
      return false;
    }
    std::stable_sort(options.class_changes.begin(), options.class_changes.end(),
                     [](const Options::ClassChange& a, const Options::ClassChange& b) {
                       return a.cycle < b.cycle;
                     });
  }
  if (!options.bucket_changes.empty()) {
    if (options.latency_queues.size() != 1 || !options.latency_tokens ||
        options.bucket_rate < 0 || options.bucket_depth < 0) {
      error = "--bucket-change needs one latency queue, --latency-tokens, --bucket-rate and "
              "--bucket-depth";
      return false;
    }
    if (options.share_window > 0 || !options.class_changes.empty() ||
        options.reserve_toggle > 0 || !options.reset_at.empty()) {
      error = "--bucket-change does not mix with --share-window, --class-change, "
              "--reserve-toggle or --reset-at";
      return false;
    }
    std::stable_sort(options.bucket_changes.begin(), options.bucket_changes.end(),
                     [](const Options::BucketChange& a, const Options::BucketChange& b) {
                       return a.cycle < b.cycle;
                     });
  }
  if (options.latency_loop) {
    if (options.latency_queues.empty() || options.bucket_rate < 0 || options.bucket_depth < 0) {
      error = "--latency-loop needs --latency-queues, --bucket-rate and --bucket-depth";
      return false;
    }
    if (options.latency_gap_max > 0 || options.closed_loop >= 0 || options.latency_tokens ||
        options.latency_phase_step > 0 || options.reserve_toggle > 0 || options.reserve == 0 ||
        !options.class_changes.empty() || !options.bucket_changes.empty() ||
        !options.reset_at.empty() || options.full_queue >= 0 || options.aborts > 0) {
      error = "--latency-loop does not mix with --latency-gap, --closed-loop, --latency-tokens, "
              "--latency-phase, --reserve-toggle, --reserve 0, --class-change, --bucket-change, "
              "--reset-at, --full-queue or --aborts";
      return false;
    }
  }
  if (options.share_bulk_only && options.share_window == 0) {
    error = "--share-classes needs --share-window";
    return false;
  }
  if (options.error_free) options.rber = 0.0;
  return true;
}

}  // namespace tb
