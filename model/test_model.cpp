// =============================================================================
// test_model.cpp : self-test of the reference model
// =============================================================================

#include <dirent.h>
#include <unistd.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <string>
#include <vector>

#include "qld_model.h"

#ifndef QLD_SOURCE_DIR
#define QLD_SOURCE_DIR "."
#endif

namespace {

using qld::Circulant;
using qld::Code;
using qld::DecodeConfig;
using qld::DecodeResult;
using qld::PassTrace;

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL  %s\n", name.c_str());
  }
}

// Runs one group of checks and counts an escaped exception as a failure
void group(const std::string& name, const std::function<void()>& body) {
  try {
    body();
  } catch (const std::exception& error) {
    check(false, name + ": exception " + error.what());
  }
}

bool throws(const std::function<void()>& body) {
  try {
    body();
  } catch (const std::exception&) {
    return true;
  }
  return false;
}

Code make_code(int z, int rows, int cols, std::vector<Circulant> circs) {
  Code code;
  code.name = "hand";
  code.z = z;
  code.rows = rows;
  code.cols = cols;
  code.data_cols = cols - rows;
  std::sort(circs.begin(), circs.end(), [](const Circulant& a, const Circulant& b) {
    return a.col != b.col ? a.col < b.col : a.row < b.row;
  });
  code.circs = circs;
  return code;
}

DecodeConfig make_config(int msg_w, int offset, int limit, int iter_cap, int stall_passes = 0) {
  DecodeConfig config;
  config.msg_w = msg_w;
  config.offset = offset;
  config.limit = limit;
  config.iter_cap = iter_cap;
  config.stall_passes = stall_passes;
  return config;
}

std::vector<uint8_t> random_bits(qld::Rng& rng, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = static_cast<uint8_t>(rng.next() >> 63);
  return bits;
}

// -----------------------------------------------------------------------------
// Hand-worked decodes
// -----------------------------------------------------------------------------
struct Expected {
  int result;
  int iterations;
  int flips;
  int syn_weight;
  std::vector<uint8_t> hd;
  std::vector<PassTrace> passes;
};

void check_decode(const std::string& name, const Code& code, const DecodeConfig& config,
                  const std::vector<int>& llr, const Expected& expected) {
  group(name, [&] {
    const DecodeResult result = qld::decode(code, config, llr);
    check(result.result == expected.result, name + ": result");
    check(result.iterations == expected.iterations, name + ": iterations");
    check(result.flips == expected.flips, name + ": flips");
    check(result.syn_weight == expected.syn_weight, name + ": syndrome weight");
    check(result.hd == expected.hd, name + ": hard decisions");
    bool same = result.passes.size() == expected.passes.size();
    for (size_t p = 0; same && p < expected.passes.size(); ++p) {
      same = result.passes[p].syn_weight == expected.passes[p].syn_weight &&
             result.passes[p].flips == expected.passes[p].flips;
    }
    check(same, name + ": pass trace");
  });
}

void test_hand_decodes() {
  constexpr int C = qld::RES_CORRECTED;
  constexpr int U = qld::RES_UNCORRECTABLE;

  // One check over three bits
  const Code single3 = make_code(1, 1, 3, {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}});
  check_decode("single check, offset 1", single3, make_config(5, 1, 15, 20), {3, 2, -1},
               {C, 1, 1, 0, {0, 0, 0}, {{1, 0}, {0, 1}}});
  check_decode("single check, offset floors c2v at 0", single3, make_config(5, 2, 15, 2), {3, 2, -1},
               {U, 2, 0, 1, {0, 0, 1}, {{1, 0}, {1, 0}, {1, 0}}});
  check_decode("single check, offset above min1 and min2", single3, make_config(5, 3, 15, 2), {3, 2, -1},
               {U, 2, 0, 1, {0, 0, 1}, {{1, 0}, {1, 0}, {1, 0}}});
  check_decode("single check, limit 0", single3, make_config(5, 0, 0, 3), {3, 2, -1},
               {U, 3, 0, 1, {0, 0, 1}, {{1, 0}, {1, 0}, {1, 0}, {1, 0}}});
  check_decode("single check, limit 2 holds", single3, make_config(5, 0, 2, 2), {3, 5, -4},
               {U, 2, 0, 1, {0, 0, 1}, {{1, 0}, {1, 0}, {1, 0}}});
  check_decode("single check, limit 15 miscorrects", single3, make_config(5, 0, 15, 2), {3, 5, -4},
               {C, 1, 1, 0, {1, 0, 1}, {{1, 0}, {0, 1}}});

  // Tie on min1
  const Code single4 = make_code(1, 1, 4, {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}, {0, 3, 0}});
  check_decode("tie on min1 sets min2", single4, make_config(5, 0, 15, 20), {2, -2, 2, 5},
               {C, 1, 1, 0, {0, 0, 0, 0}, {{1, 0}, {0, 1}}});

  // Circulant shift with Z = 3
  const Code shifted = make_code(3, 1, 2, {{0, 0, 0}, {0, 1, 1}});
  check_decode("shift 1 at Z = 3", shifted, make_config(5, 1, 15, 20), {4, 3, 5, 2, -1, 6},
               {C, 1, 1, 0, {0, 0, 0, 0, 0, 0}, {{1, 0}, {0, 1}}});

  // Two checks, three passes
  const Code chain = make_code(1, 2, 3, {{0, 0, 0}, {0, 1, 0}, {1, 1, 0}, {1, 2, 0}});
  check_decode("two checks, three passes", chain, make_config(5, 0, 15, 20), {-3, 1, 3},
               {C, 2, 1, 0, {0, 0, 0}, {{1, 0}, {1, 0}, {0, 1}}});
  check_decode("two checks, capped at pass 1", chain, make_config(5, 0, 15, 1), {-3, 1, 3},
               {U, 1, 0, 1, {1, 0, 0}, {{1, 0}, {1, 0}}});

  // Weight-1 check, min2 starts at M
  const Code lone = make_code(1, 2, 2, {{0, 0, 0}, {0, 1, 0}, {1, 1, 0}});
  check_decode("min2 starts at M for MSG_W 4", lone, make_config(4, 1, 3, 20), {2, -7},
               {C, 1, 1, 0, {0, 0}, {{2, 0}, {0, 1}}});

  // Error-free frame and iteration cap 0
  check_decode("error-free single check", single3, make_config(5, 1, 15, 20), {3, 2, 1},
               {C, 0, 0, 0, {0, 0, 0}, {{0, 0}}});
  check_decode("iteration cap 0", single3, make_config(5, 1, 15, 0), {3, 2, -1},
               {U, 0, 0, 1, {0, 0, 1}, {{1, 0}}});

  // Refused inputs
  check(throws([&] { qld::decode(single3, make_config(5, 16, 15, 20), {3, 2, -1}); }), "offset above M refused");
  check(throws([&] { qld::decode(single3, make_config(4, 1, 8, 20), {3, 2, -1}); }), "limit above M refused");
  check(throws([&] { qld::decode(single3, make_config(5, 1, 15, 20), {3, 8, -1}); }), "LLR above 7 refused");
  check(throws([&] { qld::decode(single3, make_config(5, 1, 15, 20), {3, 2}); }), "short frame refused");
}

// -----------------------------------------------------------------------------
// Stall stop
// -----------------------------------------------------------------------------
void test_stall() {
  constexpr int C = qld::RES_CORRECTED;
  constexpr int U = qld::RES_UNCORRECTABLE;
  constexpr int S = qld::RES_STALLED;

  // Two separate checks. The first corrects in pass 1, and the second keeps
  // weight 1 because its tie on min1 leaves every c2v at 0 under offset 1.
  // Weights run 2, 1, 1, 1 and on.
  const Code pair = make_code(1, 2, 6, {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}, {1, 3, 0}, {1, 4, 0}, {1, 5, 0}});
  const std::vector<int> llr = {3, 2, -1, 1, 1, -1};
  const std::vector<uint8_t> settled = {0, 0, 0, 0, 0, 1};
  auto trace = [](int passes) {
    std::vector<PassTrace> weights{{2, 0}};
    for (int p = 1; p < passes; ++p) weights.push_back({1, 1});
    return weights;
  };
  check_decode("stall 0 disables", pair, make_config(5, 1, 15, 5, 0), llr, {U, 5, 1, 1, settled, trace(6)});
  check_decode("stall 1, equal weight is no new minimum", pair, make_config(5, 1, 15, 5, 1), llr,
               {S, 2, 1, 1, settled, trace(3)});
  check_decode("stall 2 counts from the last new minimum", pair, make_config(5, 1, 15, 5, 2), llr,
               {S, 3, 1, 1, settled, trace(4)});
  check_decode("stall 3 before the cap", pair, make_config(5, 1, 15, 5, 3), llr, {S, 4, 1, 1, settled, trace(5)});
  check_decode("stall 3 at the cap ends UNCORRECTABLE", pair, make_config(5, 1, 15, 4, 3), llr,
               {U, 4, 1, 1, settled, trace(5)});
  check_decode("stall 4 at the cap ends UNCORRECTABLE", pair, make_config(5, 1, 15, 5, 4), llr,
               {U, 5, 1, 1, settled, trace(6)});

  // Weights 1, 1, 0: stall 1 stops a frame that would correct
  const Code chain = make_code(1, 2, 3, {{0, 0, 0}, {0, 1, 0}, {1, 1, 0}, {1, 2, 0}});
  check_decode("stall 1 stops before a correction", chain, make_config(5, 0, 15, 20, 1), {-3, 1, 3},
               {S, 1, 0, 1, {1, 0, 0}, {{1, 0}, {1, 0}}});
  check_decode("stall 2 lets it correct", chain, make_config(5, 0, 15, 20, 2), {-3, 1, 3},
               {C, 2, 1, 0, {0, 0, 0}, {{1, 0}, {1, 0}, {0, 1}}});

  // Pass 0 only sets the minimum
  const Code single3 = make_code(1, 1, 3, {{0, 0, 0}, {0, 1, 0}, {0, 2, 0}});
  check_decode("stall 1, error-free frame", single3, make_config(5, 1, 15, 20, 1), {3, 2, 1},
               {C, 0, 0, 0, {0, 0, 0}, {{0, 0}}});
  check_decode("stall 1, iteration cap 0", single3, make_config(5, 2, 15, 0, 1), {3, 2, -1},
               {U, 0, 0, 1, {0, 0, 1}, {{1, 0}}});
  check_decode("stall 1, weight 1 again in pass 1", single3, make_config(5, 2, 15, 20, 1), {3, 2, -1},
               {S, 1, 0, 1, {0, 0, 1}, {{1, 0}, {1, 0}}});

  check(throws([&] { qld::decode(pair, make_config(5, 1, 15, 5, 256), llr); }), "stall_passes 256 refused");
  check(throws([&] { qld::decode(pair, make_config(5, 1, 15, 5, -1), llr); }), "negative stall_passes refused");
}

// -----------------------------------------------------------------------------
// Random decodes against a check-by-check reading of the arithmetic
// -----------------------------------------------------------------------------
DecodeResult naive_decode(const Code& code, const DecodeConfig& config, const std::vector<int>& llr) {
  const int z = code.z;
  const int top = (1 << (config.msg_w - 1)) - 1;
  const int bound = 1 << (config.msg_w + 2);

  // Edges of every check in position order
  struct Edge {
    int bit;
    int pos;
    int sign = 0;
    int c2v = 0;
    int v2c = 0;
  };
  std::vector<Edge> edges;
  std::vector<std::vector<int>> check_edges(code.checks());
  std::vector<std::vector<int>> bit_edges(code.n());
  for (int row = 0; row < code.rows; ++row) {
    std::vector<Circulant> in_row;
    for (const auto& circulant : code.circs) {
      if (circulant.row == row) in_row.push_back(circulant);
    }
    std::sort(in_row.begin(), in_row.end(), [](const Circulant& a, const Circulant& b) { return a.col < b.col; });
    for (int pos = 0; pos < static_cast<int>(in_row.size()); ++pos) {
      for (int i = 0; i < z; ++i) {
        const int bit = in_row[pos].col * z + (i + in_row[pos].shift) % z;
        check_edges[row * z + i].push_back(static_cast<int>(edges.size()));
        bit_edges[bit].push_back(static_cast<int>(edges.size()));
        edges.push_back(Edge{bit, pos});
      }
    }
  }

  struct State {
    int min1 = 0;
    int min2 = 0;
    int idx = 0;
    int product = 0;
  };
  std::vector<State> state(code.checks());
  DecodeResult result;
  result.hd.assign(code.n(), 0);
  for (int pass = 0;; ++pass) {
    for (int check = 0; check < code.checks(); ++check) {
      for (int e : check_edges[check]) {
        Edge& edge = edges[e];
        if (pass == 0) {
          edge.c2v = 0;
          continue;
        }
        const int m = edge.pos == state[check].idx ? state[check].min2 : state[check].min1;
        const int magnitude = m - config.offset > 0 ? m - config.offset : 0;
        edge.c2v = (state[check].product ^ edge.sign) ? -magnitude : magnitude;
      }
    }

    int flips = 0;
    for (int bit = 0; bit < code.n(); ++bit) {
      int posterior = llr[bit];
      for (int e : bit_edges[bit]) posterior += edges[e].c2v;
      posterior = std::min(std::max(posterior, -bound), bound - 1);
      result.hd[bit] = posterior < 0;
      if (result.hd[bit] != (llr[bit] < 0)) ++flips;
      for (int e : bit_edges[bit]) {
        edges[e].v2c = std::min(std::max(posterior - edges[e].c2v, -config.limit), config.limit);
      }
    }

    int weight = 0;
    for (int check = 0; check < code.checks(); ++check) {
      State next;
      int parity = 0;
      for (size_t k = 0; k < check_edges[check].size(); ++k) {
        Edge& edge = edges[check_edges[check][k]];
        const int m = std::abs(edge.v2c);
        edge.sign = edge.v2c < 0;
        parity ^= result.hd[edge.bit];
        if (k == 0) {
          next = State{m, top, 0, edge.sign};
          continue;
        }
        if (m < next.min1) {
          next.min2 = next.min1;
          next.min1 = m;
          next.idx = edge.pos;
        } else if (m < next.min2) {
          next.min2 = m;
        }
        next.product ^= edge.sign;
      }
      state[check] = next;
      weight += parity;
    }

    result.passes.push_back(PassTrace{weight, flips});
    result.iterations = pass;
    result.flips = flips;
    result.syn_weight = weight;
    if (weight == 0) {
      result.result = qld::RES_CORRECTED;
      return result;
    }
    if (pass == config.iter_cap) {
      result.result = qld::RES_UNCORRECTABLE;
      return result;
    }
  }
}

// Where the termination rules stop a run, read from the trace of the same
// frame decoded with no stall stop
struct Stop {
  int result;
  int pass;
};

Stop expected_stop(const std::vector<PassTrace>& passes, int iter_cap, int stall_passes) {
  int minimum = 0;
  int idle = 0;
  for (int p = 0; p < static_cast<int>(passes.size()); ++p) {
    const int weight = passes[p].syn_weight;
    if (weight == 0) return {qld::RES_CORRECTED, p};
    if (p == iter_cap) return {qld::RES_UNCORRECTABLE, p};
    if (p > 0 && weight >= minimum) {
      ++idle;
    } else {
      minimum = weight;
      idle = 0;
    }
    if (stall_passes > 0 && idle == stall_passes) return {qld::RES_STALLED, p};
  }
  return {-1, -1};
}

void test_random_decodes() {
  group("random decodes", [] {
    qld::Rng rng(2024);
    int mismatches = 0;
    int corrected = 0;
    int multi_pass = 0;
    int stall_mismatches = 0;
    int stalls = 0;
    const int cases = 400;
    for (int n = 0; n < cases; ++n) {
      const int z = std::vector<int>{1, 2, 3, 5, 8}[rng.below(5)];
      const int rows = 1 + static_cast<int>(rng.below(5));
      const int cols = rows + 1 + static_cast<int>(rng.below(6));
      std::vector<Circulant> circs;
      for (int row = 0; row < rows; ++row) {
        for (int col = 0; col < cols; ++col) {
          if (rng.below(2)) circs.push_back({row, col, static_cast<int>(rng.below(z))});
        }
      }
      const Code code = make_code(z, rows, cols, circs);

      const int msg_w = 4 + static_cast<int>(rng.below(3));
      const int top = (1 << (msg_w - 1)) - 1;
      DecodeConfig config = make_config(msg_w, static_cast<int>(rng.below(3)), 1 + static_cast<int>(rng.below(top)),
                                        static_cast<int>(rng.below(12)));
      if (rng.below(8) == 0) config.offset = static_cast<int>(rng.below(top + 1));
      if (rng.below(8) == 0) config.limit = 0;
      std::vector<int> llr(code.n());
      for (auto& value : llr) value = static_cast<int>(rng.below(16)) - 8;

      const DecodeResult model = qld::decode(code, config, llr);
      const DecodeResult naive = naive_decode(code, config, llr);
      bool same = model.result == naive.result && model.iterations == naive.iterations &&
                  model.flips == naive.flips && model.syn_weight == naive.syn_weight && model.hd == naive.hd &&
                  model.passes.size() == naive.passes.size();
      for (size_t p = 0; same && p < naive.passes.size(); ++p) {
        same = model.passes[p].syn_weight == naive.passes[p].syn_weight &&
               model.passes[p].flips == naive.passes[p].flips;
      }
      if (!same) ++mismatches;
      if (naive.result == qld::RES_CORRECTED && naive.iterations > 0) ++corrected;
      if (naive.iterations > 1) ++multi_pass;

      // Same frame with a stall stop, against the stop read from the trace
      DecodeConfig stalling = config;
      stalling.stall_passes = 1 + static_cast<int>(rng.below(3));
      const Stop stop = expected_stop(naive.passes, config.iter_cap, stalling.stall_passes);
      const DecodeResult stalled = qld::decode(code, stalling, llr);
      DecodeConfig truncated = config;
      truncated.iter_cap = std::max(stop.pass, 0);
      const DecodeResult prefix = naive_decode(code, truncated, llr);
      bool stall_same = stop.pass >= 0 && stalled.result == stop.result && stalled.iterations == stop.pass &&
                        stalled.hd == prefix.hd && stalled.passes.size() == static_cast<size_t>(stop.pass + 1);
      for (int p = 0; stall_same && p <= stop.pass; ++p) {
        stall_same = stalled.passes[p].syn_weight == naive.passes[p].syn_weight &&
                     stalled.passes[p].flips == naive.passes[p].flips;
      }
      if (stall_same) stall_same = stalled.flips == naive.passes[stop.pass].flips;
      if (!stall_same) ++stall_mismatches;
      if (stop.result == qld::RES_STALLED) ++stalls;
    }
    check(stall_mismatches == 0, "random decodes with a stall stop match, " + std::to_string(stall_mismatches) +
                                     " of " + std::to_string(cases) + " differ");
    check(stalls > cases / 10, "random decodes stall some frames (" + std::to_string(stalls) + ")");
    check(mismatches == 0, "random decodes match, " + std::to_string(mismatches) + " of " + std::to_string(cases) +
                               " differ");
    check(corrected > cases / 20 && multi_pass > cases / 4, "random decodes correct some frames over several passes");
  });
}

// -----------------------------------------------------------------------------
// Syndrome, LLR mapping, channel and random numbers
// -----------------------------------------------------------------------------
void test_syndrome() {
  group("syndrome", [] {
    const Code shifted = make_code(3, 1, 2, {{0, 0, 0}, {0, 1, 1}});
    check(qld::syndrome(shifted, {0, 0, 0, 0, 1, 0}) == std::vector<uint8_t>({1, 0, 0}), "syndrome of bit 4");
    check(qld::syndrome(shifted, {0, 0, 0, 1, 0, 0}) == std::vector<uint8_t>({0, 0, 1}), "syndrome of bit 3");
    check(qld::syndrome(shifted, {1, 0, 0, 0, 1, 0}) == std::vector<uint8_t>({0, 0, 0}), "check 0 sees bits 0, 4");
    check(qld::syndrome_weight(shifted, {1, 1, 0, 0, 0, 0}) == 2, "syndrome weight");
  });
}

void test_map_llr() {
  group("map_llr", [] {
    DecodeConfig config;
    config.llr_table = {{0, 1, 2, 3, -1, -2, -3, -4}};
    qld::SenseFrame frame;
    frame.num_planes = 4;
    frame.planes[0] = {0, 0, 1, 1};
    frame.planes[1] = {0, 1, 1, 0};
    frame.planes[2] = {0, 0, 1, 1};
    frame.planes[3] = {0, 1, 1, 0};
    check(qld::map_llr(config, frame) == std::vector<int>({0, 2, -4, -2}), "SOFT3 table index");
    frame.num_planes = 2;
    check(qld::map_llr(config, frame) == std::vector<int>({0, 1, -2, -1}), "SOFT1 ignores planes 2 and 3");
    frame.num_planes = 1;
    check(qld::map_llr(config, frame) == std::vector<int>({0, 0, -1, -1}), "HARD uses entries 0 and 4");

    config.llr_table = {{0, 1, 2, 3, 0, -2, -3, -4}};
    check(throws([&] { qld::map_llr(config, frame); }), "entry 4 of 0 refused");
    config.llr_table = {{-1, 1, 2, 3, -1, -2, -3, -4}};
    check(throws([&] { qld::map_llr(config, frame); }), "negative entry 0 refused");
    config.llr_table = {{0, 1, 2, 3, -9, -2, -3, -4}};
    check(throws([&] { qld::map_llr(config, frame); }), "entry below -8 refused");
  });
}

void test_channel() {
  group("channel", [] {
    qld::Rng first(42), second(42), other(43);
    bool same = true, differs = false;
    for (int i = 0; i < 100; ++i) {
      const uint64_t a = first.next();
      same = same && a == second.next();
      differs = differs || a != other.next();
    }
    check(same, "same seed, same stream");
    check(differs, "other seed, other stream");

    qld::Rng rng(7);
    double sum = 0.0;
    bool in_range = true;
    std::vector<int> seen(3, 0);
    for (int i = 0; i < 30000; ++i) {
      const double u = rng.uniform();
      in_range = in_range && u >= 0.0 && u < 1.0;
      sum += u;
      const uint32_t pick = rng.below(3);
      in_range = in_range && pick < 3;
      if (pick < 3) ++seen[pick];
    }
    check(in_range, "uniform and below stay in range");
    check(sum / 30000 > 0.49 && sum / 30000 < 0.51, "uniform mean near 0.5");
    check(seen[0] > 9500 && seen[1] > 9500 && seen[2] > 9500, "below(3) reaches every value evenly");

    const Code code = make_code(16, 1, 625, {{0, 0, 0}});
    const std::vector<uint8_t> word = random_bits(rng, code.n());
    check(qld::hard_read(code, word, 0.0, rng).planes[0] == word, "RBER 0 reads the codeword");
    const std::vector<uint8_t> inverse = qld::hard_read(code, word, 1.0, rng).planes[0];
    int flipped = 0;
    for (int v = 0; v < code.n(); ++v) flipped += inverse[v] != word[v];
    check(flipped == code.n(), "RBER 1 flips every bit");
    const std::vector<uint8_t> noisy = qld::hard_read(code, word, 0.1, rng).planes[0];
    flipped = 0;
    for (int v = 0; v < code.n(); ++v) flipped += noisy[v] != word[v];
    check(flipped > 900 && flipped < 1100, "RBER 0.1 flips about a tenth");
  });
}

// -----------------------------------------------------------------------------
// Soft-read channel
// -----------------------------------------------------------------------------
double normal_tail(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

int errors_against(const std::vector<uint8_t>& plane, const std::vector<uint8_t>& word) {
  int errors = 0;
  for (size_t v = 0; v < word.size(); ++v) errors += plane[v] != word[v];
  return errors;
}

void test_soft_channel() {
  const Code code = make_code(16, 1, 625, {{0, 0, 0}});
  const double t1 = qld::kSoftThresholds[0];
  const double t2 = qld::kSoftThresholds[1];
  const double t3 = qld::kSoftThresholds[2];

  group("soft thresholds and table index", [&] {
    check(0.0 < t1 && t1 < t2 && t2 < t3 && t3 < 1.0, "thresholds rise between 0 and 1 V");
    for (double rber : {1e-4, 1e-2, 0.2}) {
      const double sigma = qld::sigma_for_rber(rber);
      check(std::fabs(normal_tail(1.0 / sigma) / rber - 1.0) < 1e-9,
            "sigma inverts the tail at " + std::to_string(rber));
    }
    check(qld::table_index(t1, 3) == 0 && qld::table_index(std::nextafter(t1, 1.0), 3) == 1, "plane 1 above t1 only");
    check(qld::table_index(-t2, 3) == 5 && qld::table_index(std::nextafter(-t2, -1.0), 3) == 6, "plane 2 below -t2");
    check(qld::table_index(-2.0, 3) == 7 && qld::table_index(2.0, 3) == 3, "all planes far from 0 V");
    check(qld::table_index(2.0, 1) == 1 && qld::table_index(2.0, 2) == 2 && qld::table_index(-2.0, 0) == 4,
          "a mode counts only its own planes");
    check(qld::table_index(0.0, 3) == 0 && qld::table_index(-1e-12, 3) == 4, "hard read is 1 below 0 V");

    // Count of planes never falls as |v| rises
    bool monotone = true;
    int last_positive = 0;
    int last_negative = 4;
    for (int step = 0; step <= 2000; ++step) {
      const double magnitude = step * 1e-3 + 1e-12;
      const int positive = qld::table_index(magnitude, 3);
      const int negative = qld::table_index(-magnitude, 3);
      monotone = monotone && positive >= last_positive && negative >= last_negative && negative - 4 == positive;
      last_positive = positive;
      last_negative = negative;
    }
    check(monotone && last_positive == 3, "plane count rises with |v| on both sides");
    check(throws([] { qld::table_index(0.5, 4); }), "sense mode 4 refused");
  });

  group("soft read", [&] {
    qld::Rng source(31);
    const std::vector<uint8_t> word = random_bits(source, code.n());

    // Planes are the table index of one voltage a bit
    for (int sense = 0; sense <= 3; ++sense) {
      qld::Rng first(77), second(77);
      const qld::SenseFrame frame = qld::soft_read(code, word, 2e-2, sense, first);
      const double sigma = qld::sigma_for_rber(2e-2);
      bool same = frame.num_planes == sense + 1;
      bool nested = true;
      for (int v = 0; same && v < code.n(); ++v) {
        const int index = qld::table_index(qld::read_voltage(word[v], sigma, second), sense);
        int count = 0;
        for (int p = 1; p <= sense; ++p) count += frame.planes[p][v];
        same = index == frame.planes[0][v] * 4 + count;
        for (int p = 2; p <= sense; ++p) nested = nested && frame.planes[p][v] <= frame.planes[p - 1][v];
      }
      check(same, "sense " + std::to_string(sense) + ": planes follow the voltage");
      check(nested, "sense " + std::to_string(sense) + ": plane k set only with plane k - 1");
    }

    // Hard read error rate
    for (double rber : {1e-2, 5e-2}) {
      qld::Rng rng(101);
      long errors = 0;
      const int frames = 40;
      for (int f = 0; f < frames; ++f) {
        errors += errors_against(qld::soft_read(code, word, rber, 3, rng).planes[0], word);
      }
      const double expected = rber * frames * code.n();
      check(std::fabs(errors - expected) < 4.0 * std::sqrt(expected), "hard read errors " + std::to_string(errors) +
                                                                          " near " + std::to_string(expected));
    }

    // RBER 0 reads the codeword with every soft plane set
    qld::Rng rng(5);
    const qld::SenseFrame clean = qld::soft_read(code, word, 0.0, 3, rng);
    check(clean.planes[0] == word && clean.planes[3] == std::vector<uint8_t>(code.n(), 1), "RBER 0 is all confident");
    check(throws([&] { qld::soft_read(code, word, 0.5, 3, rng); }), "RBER 0.5 refused");
    check(throws([&] { qld::soft_read(code, word, 1e-2, 4, rng); }), "sense mode 4 refused");
    check(throws([&] { qld::soft_read(code, std::vector<uint8_t>(10), 1e-2, 3, rng); }), "short frame refused");
  });

  group("region LLRs", [&] {
    for (double rber : {3e-3, 1e-2, 3e-2}) {
      const double hard = std::log((1.0 - rber) / rber);
      for (int sense = 0; sense <= 3; ++sense) {
        const std::array<double, 8> llr = qld::region_llr(rber, sense);
        const std::string name = "rber " + std::to_string(rber) + " sense " + std::to_string(sense);
        bool antisymmetric = true;
        bool rising = true;
        bool unused = true;
        for (int n = 0; n < 4; ++n) {
          if (n <= sense) {
            antisymmetric = antisymmetric && std::fabs(llr[n] + llr[4 + n]) < 1e-9 * std::max(1.0, std::fabs(llr[n]));
            rising = rising && llr[n] > 0.0 && (n == 0 || llr[n] > llr[n - 1]);
          } else {
            unused = unused && llr[n] == 0.0 && llr[4 + n] == 0.0;
          }
        }
        check(antisymmetric, name + ": antisymmetric");
        check(rising, name + ": positive and rising with the plane count");
        check(unused, name + ": unused indices hold 0");
        if (sense == 0) check(std::fabs(llr[0] - hard) < 1e-9 * hard, name + ": hard LLR is ln((1 - p) / p)");
      }
    }
    check(throws([] { qld::region_llr(0.0, 3); }), "RBER 0 refused");

    // Frequencies of every index under each bit value
    const double rber = 2e-2;
    std::array<std::array<long, 8>, 2> counts{};
    qld::Rng rng(202);
    for (int bit = 0; bit < 2; ++bit) {
      const std::vector<uint8_t> word(code.n(), static_cast<uint8_t>(bit));
      for (int f = 0; f < 60; ++f) {
        const qld::SenseFrame frame = qld::soft_read(code, word, rber, 3, rng);
        for (int v = 0; v < code.n(); ++v) {
          ++counts[bit][frame.planes[0][v] * 4 + frame.planes[1][v] + frame.planes[2][v] + frame.planes[3][v]];
        }
      }
    }
    const std::array<double, 8> llr = qld::region_llr(rber, 3);
    for (int index = 0; index < 8; ++index) {
      const long zero = counts[0][index];
      const long one = counts[1][index];
      const bool enough = zero >= 100 && one >= 100;
      const double measured = enough ? std::log(static_cast<double>(zero) / one) : 0.0;
      const double tolerance = 4.0 / std::sqrt(static_cast<double>(std::max(zero, 1L))) +
                               4.0 / std::sqrt(static_cast<double>(std::max(one, 1L)));
      check(enough && std::fabs(measured - llr[index]) < tolerance,
            "index " + std::to_string(index) + ": measured LLR " + std::to_string(measured) + " near " +
                std::to_string(llr[index]));
    }
  });
}

// -----------------------------------------------------------------------------
// Code table compiler
// -----------------------------------------------------------------------------
constexpr int kLanes = 4;
constexpr int kSignDelay = 9;

struct LaneField {
  bool valid;
  int row;
  int shift;
  int pos;
  int saddr;
  bool row_last;
};

LaneField lane_field(uint32_t word) {
  return {(word >> 30 & 1) != 0, static_cast<int>(word & 0x1F), static_cast<int>(word >> 5 & 0xFF),
          static_cast<int>(word >> 13 & 0xFF), static_cast<int>(word >> 21 & 0xFF), (word >> 29 & 1) != 0};
}

uint32_t lane_word(int row, int shift, int pos, int saddr, int row_last) {
  return static_cast<uint32_t>(row) | static_cast<uint32_t>(shift) << 5 | static_cast<uint32_t>(pos) << 13 |
         static_cast<uint32_t>(saddr) << 21 | static_cast<uint32_t>(row_last) << 29 | 1u << 30;
}

uint32_t header_word(int col, bool first, bool last) {
  return static_cast<uint32_t>(col) | static_cast<uint32_t>(first) << 8 | static_cast<uint32_t>(last) << 9;
}

// Every rule of the table, worked out again from the words alone
void check_table(const Code& code, const qld::SlotTable& table, const std::string& name) {
  const int count = table.slots();
  std::vector<std::vector<int>> rows_of_col(code.cols);
  for (const auto& circulant : code.circs) rows_of_col[circulant.col].push_back(circulant.row);
  for (auto& rows : rows_of_col) std::sort(rows.begin(), rows.end());

  // Columns, headers and circulants
  std::vector<Circulant> seen;
  bool order = true;
  bool headers = true;
  bool packing = true;
  bool distinct = true;
  bool clean = true;
  int widest = 1;
  int s = 0;
  std::array<int, kLanes> load{};
  int most_load = 0;
  for (int col = 0; col < code.cols && order; ++col) {
    const int weight = static_cast<int>(rows_of_col[col].size());
    const int parts = std::max(1, (weight + 3) / 4);
    widest = std::max(widest, parts);
    for (int part = 0; part < parts; ++part, ++s) {
      if (s >= count) {
        order = false;
        break;
      }
      const auto& words = table.words[s];
      headers = headers && words[4] == header_word(col, part == 0, part == parts - 1);

      // Four by row, the rest in the least loaded lanes, lower lane on a tie
      const int used = std::min(4, weight - 4 * part);
      std::array<int, kLanes> ranked{0, 1, 2, 3};
      std::stable_sort(ranked.begin(), ranked.end(), [&](int a, int b) { return load[a] < load[b]; });
      std::vector<int> chosen(ranked.begin(), ranked.begin() + std::max(used, 0));
      std::sort(chosen.begin(), chosen.end());
      if (used == 4) chosen = {0, 1, 2, 3};
      std::vector<int> rows;
      for (int lane = 0; lane < kLanes; ++lane) {
        const LaneField field = lane_field(words[lane]);
        clean = clean && (words[lane] >> 31) == 0 && (field.valid || words[lane] == 0);
        if (!field.valid) continue;
        rows.push_back(field.row);
        seen.push_back({field.row, col, field.shift});
        ++load[lane];
      }
      for (int i = 0; i < used; ++i) {
        const LaneField field = lane_field(words[chosen[i]]);
        packing = packing && field.valid && field.row == rows_of_col[col][4 * part + i];
      }
      packing = packing && static_cast<int>(rows.size()) == std::max(used, 0);
      std::vector<int> sorted = rows;
      std::sort(sorted.begin(), sorted.end());
      distinct = distinct && std::adjacent_find(sorted.begin(), sorted.end()) == sorted.end();
      clean = clean && (words[4] >> 10) == 0;
    }
  }
  for (int lane = 0; lane < kLanes; ++lane) most_load = std::max(most_load, load[lane]);
  order = order && s == count;
  std::vector<Circulant> expected = code.circs;
  auto by_place = [](const Circulant& a, const Circulant& b) {
    return a.col != b.col ? a.col < b.col : a.row != b.row ? a.row < b.row : a.shift < b.shift;
  };
  std::sort(expected.begin(), expected.end(), by_place);
  std::sort(seen.begin(), seen.end(), by_place);
  bool same = expected.size() == seen.size();
  for (size_t i = 0; same && i < seen.size(); ++i) {
    same = seen[i].row == expected[i].row && seen[i].col == expected[i].col && seen[i].shift == expected[i].shift;
  }
  check(order, name + ": slots follow the columns, ceil(w/4) each");
  check(same, name + ": slots carry exactly the circulants of the code");
  check(headers, name + ": col, col_first and col_last");
  check(packing, name + ": four by row, the rest in the least loaded lanes");
  check(distinct, name + ": rows of every slot distinct");
  check(clean, name + ": unused bits read 0");
  check(most_load <= 176, name + ": lane load " + std::to_string(most_load) + " within 176");
  check(count <= 296, name + ": " + std::to_string(count) + " slots within 296");
  check(table.hold == widest - 1, name + ": hold " + std::to_string(table.hold) + " is most slots of a column - 1");
  if (!order) return;

  // Edge positions and row ends
  std::vector<int> next_pos(code.rows, 0);
  std::vector<std::pair<int, int>> last(code.rows, {-1, -1});
  bool positions = true;
  bool ends = true;
  for (int slot = 0; slot < count; ++slot) {
    for (int lane = 0; lane < kLanes; ++lane) {
      const LaneField field = lane_field(table.words[slot][lane]);
      if (!field.valid) continue;
      positions = positions && field.pos == next_pos[field.row]++;
      last[field.row] = {slot, lane};
    }
  }
  for (int slot = 0; slot < count; ++slot) {
    for (int lane = 0; lane < kLanes; ++lane) {
      const LaneField field = lane_field(table.words[slot][lane]);
      if (!field.valid) continue;
      ends = ends && field.row_last == (last[field.row] == std::make_pair(slot, lane));
    }
  }
  check(positions, name + ": pos counts each row's edges in slot order");
  check(ends, name + ": row_last on each row's highest pos only");

  // Sign banks, rechecked by walking every chain from its start
  const int distance = kSignDelay + table.hold;
  bool apart = true;
  bool dense = true;
  bool chains = true;
  bool balanced = true;
  for (int lane = 0; lane < kLanes; ++lane) {
    auto valid = [&](int slot) { return slot >= 0 && slot < count && lane_field(table.words[slot][lane]).valid; };
    std::array<int, 2> filled{0, 0};
    int odd_chains = 0;
    std::vector<int> start_bank(count, -1);
    for (int slot = 0; slot < count; ++slot) {
      if (!valid(slot) || valid(slot - distance)) continue;
      int length = 0;
      while (valid(slot + length * distance)) ++length;
      start_bank[slot] = length % 2 == 1 ? odd_chains++ % 2 : 0;
    }
    for (int slot = 0; slot < count; ++slot) {
      if (!valid(slot)) continue;
      const LaneField field = lane_field(table.words[slot][lane]);
      const int bank = field.saddr & 1;
      dense = dense && field.saddr >> 1 == filled[bank] && filled[bank] < 88;
      ++filled[bank];
      if (valid(slot - distance)) apart = apart && bank != (lane_field(table.words[slot - distance][lane]).saddr & 1);
      int back = 0;
      while (valid(slot - (back + 1) * distance)) ++back;
      chains = chains && bank == (start_bank[slot - back * distance] ^ (back & 1));
    }
    balanced = balanced && filled[0] - filled[1] >= 0 && filled[0] - filled[1] <= 1;
  }
  check(apart, name + ": sign banks differ at distance 9 + H");
  check(dense, name + ": sign addresses 2n + bank within 88 a bank");
  check(chains, name + ": banks alternate along chains, odd chains start in turn");
  check(balanced, name + ": bank 0 holds ceil(N/2) of each lane");
}

void test_compile_hand() {
  group("compile hand table", [] {
    std::vector<Circulant> circs = {{0, 0, 1}, {1, 0, 2}, {2, 0, 3}, {3, 0, 4}, {4, 0, 5},  {0, 1, 6},
                                    {4, 1, 7}, {5, 3, 0}, {6, 3, 15}, {7, 3, 8}, {1, 4, 9}, {2, 4, 10},
                                    {3, 4, 11}, {5, 4, 12}, {6, 5, 13}, {6, 6, 14}, {6, 7, 0}};
    const Code code = make_code(16, 8, 8, circs);
    const qld::SlotTable table = qld::compile_code(code);
    check(table.slots() == 9, "nine slots");
    check(table.hold == 1, "hold 1 for a column of two slots");
    if (table.slots() != 9) return;

    using Words = std::array<uint32_t, 5>;
    const std::vector<Words> expected = {
        {lane_word(0, 1, 0, 0, 0), lane_word(1, 2, 0, 0, 0), lane_word(2, 3, 0, 0, 0), lane_word(3, 4, 0, 0, 0),
         header_word(0, true, false)},
        {lane_word(4, 5, 0, 1, 0), 0, 0, 0, header_word(0, false, true)},
        {0, lane_word(0, 6, 1, 1, 1), lane_word(4, 7, 1, 1, 1), 0, header_word(1, true, true)},
        {0, 0, 0, 0, header_word(2, true, true)},
        {lane_word(5, 0, 0, 2, 0), lane_word(6, 15, 0, 2, 0), 0, lane_word(7, 8, 0, 1, 1), header_word(3, true, true)},
        {lane_word(1, 9, 1, 3, 1), lane_word(2, 10, 1, 3, 1), lane_word(3, 11, 1, 2, 1), lane_word(5, 12, 1, 2, 1),
         header_word(4, true, true)},
        {0, 0, lane_word(6, 13, 1, 3, 0), 0, header_word(5, true, true)},
        {0, 0, 0, lane_word(6, 14, 2, 3, 0), header_word(6, true, true)},
        {lane_word(6, 0, 3, 4, 1), 0, 0, 0, header_word(7, true, true)},
    };
    for (int s = 0; s < 9; ++s) check(table.words[s] == expected[s], "slot " + std::to_string(s) + " words");
    check_table(code, table, "hand table");

    // Two fields packed by hand
    check(table.words[4][3] == 0x60200107u, "slot 4 lane 3 literal");
    check(table.words[1][4] == 0x200u, "slot 1 header literal");
  });

  // Lane 0 busy in every slot of a chain of two and a chain of three
  group("compile sign chains", [] {
    std::vector<Circulant> circs;
    const std::vector<int> lane0 = {0, 1, 9, 10, 18};
    for (int col = 0; col < 20; ++col) {
      if (std::find(lane0.begin(), lane0.end(), col) != lane0.end()) {
        for (int row = 0; row < 4; ++row) circs.push_back({row, col, 0});
      }
    }
    const qld::SlotTable table = qld::compile_code(make_code(16, 4, 20, circs));
    auto saddr = [&](int slot) { return static_cast<int>(table.words[slot][0] >> 21 & 0xFF); };
    check(table.hold == 0 && table.slots() == 20, "twenty one-slot columns");
    check(saddr(0) == 0 && saddr(9) == 1 && saddr(18) == 4, "odd chain 0, 9, 18 starts in bank 0");
    check(saddr(1) == 2 && saddr(10) == 3, "even chain 1, 10 starts in bank 0");
    check_table(make_code(16, 4, 20, circs), table, "sign chains");
  });
}

// Random codes at the full limits: 20 x 160, 704 circulants, columns of
// weight 1, 5, 9, 13 or 17 so every code takes 296 slots, or of any weight
Code random_limit_code(uint64_t seed, bool any_weight) {
  qld::Rng rng(seed);
  std::vector<int> weight(160, 1);
  int total = 160;
  while (total < 704) {
    const int col = static_cast<int>(rng.below(160));
    const int step = any_weight ? 1 : 4;
    const int cap = any_weight ? 20 : 17;
    if (weight[col] + step > cap || total + step > 704) continue;
    weight[col] += step;
    total += step;
  }
  std::vector<Circulant> circs;
  for (int col = 0; col < 160; ++col) {
    std::vector<int> rows(20);
    for (int r = 0; r < 20; ++r) rows[r] = r;
    for (int i = 0; i < weight[col]; ++i) {
      std::swap(rows[i], rows[i + rng.below(static_cast<uint32_t>(20 - i))]);
      circs.push_back({rows[i], col, static_cast<int>(rng.below(256))});
    }
  }
  Code code = make_code(256, 20, 160, circs);
  code.name = "limit" + std::to_string(seed);
  return code;
}

void test_compile_limits() {
  group("compile random codes at the limits", [] {
    int full = 0;
    for (uint64_t seed = 1; seed <= 40; ++seed) {
      const Code code = random_limit_code(seed, seed % 2 == 0);
      const qld::SlotTable table = qld::compile_code(code);
      full += table.slots() == 296;
      check_table(code, table, code.name);
    }
    check(full == 20, "every code of weights 1 mod 4 takes 296 slots");
  });

  auto refused = [](const Code& code, const std::string& text, int max_rows = 20) {
    try {
      qld::compile_code(code, max_rows);
    } catch (const std::exception& error) {
      const bool named = std::string(error.what()).find(text) != std::string::npos;
      if (!named) std::printf("      message: %s\n", error.what());
      return named;
    }
    return false;
  };

  group("compile at and beyond each limit", [&] {
    // 20 rows, one row of 160 edges, 704 circulants, 296 slots, all accepted
    std::vector<Circulant> circs;
    for (int col = 0; col < 160; ++col) circs.push_back({0, col, col % 256});
    for (int col = 0; col < 136; ++col) {
      for (int row = 1; row <= 4; ++row) circs.push_back({(row + col) % 19 + 1, col, 255});
    }
    const Code top = make_code(256, 20, 160, circs);
    const qld::SlotTable table = qld::compile_code(top);
    check(table.slots() == 296 && table.hold == 1, "limits accepted: 296 slots, hold 1");
    check_table(top, table, "at the limits");

    // One step beyond each
    check(refused(make_code(16, 21, 22, {{0, 0, 0}}), "block rows 21, the limit is 20"), "21 block rows refused");
    check(refused(make_code(16, 9, 10, {{0, 0, 0}}), "block rows 9, the limit is 8 (MAX_ROWS of the build)", 8),
          "9 block rows refused at MAX_ROWS 8");
    check(!refused(make_code(16, 8, 10, {{7, 0, 0}}), "", 8), "8 block rows accepted at MAX_ROWS 8");
    check(refused(make_code(16, 4, 161, {{0, 0, 0}}), "block columns 161, the limit is 160"), "161 columns refused");
    std::vector<Circulant> wide;
    for (int col = 0; col < 161; ++col) wide.push_back({7, col, 0});
    check(refused(make_code(16, 8, 161, wide), "block row 7 has 161 edges, the limit is 160"),
          "161 edges in a row refused");
    std::vector<Circulant> many = circs;
    many.push_back({2, 159, 3});
    check(refused(make_code(256, 20, 160, many), "circulants 705, the limit is 704"), "705 circulants refused");

    // Columns without circulants each take a slot
    std::vector<Circulant> heavy;
    for (int col = 0; col < 35; ++col) {
      for (int row = 0; row < 20; ++row) heavy.push_back({row, col, 0});
    }
    check(refused(make_code(16, 20, 160, heavy), "issue slots 300, the limit is 296"), "300 slots refused");
    check(!refused(make_code(16, 20, 156, heavy), ""), "296 slots with empty columns accepted");

    // Malformed codes
    check(refused(make_code(16, 4, 8, {{0, 0, 0}, {0, 0, 3}}), "two circulants at block row 0, block column 0"),
          "two circulants at one place refused");
    check(refused(make_code(16, 4, 8, {{0, 0, 16}}), "lies outside the code"), "shift Z refused");
    check(refused(make_code(16, 5, 4, {{0, 0, 0}}), "fewer block columns than block rows"), "C < R refused");
  });
}

// -----------------------------------------------------------------------------
// Code files and encoder
// -----------------------------------------------------------------------------
void write_file(const std::string& path, const std::string& text) {
  std::ofstream output(path, std::ios::binary);
  output << text;
}

void test_tiny_code() {
  char folder[] = "/tmp/qld_model_XXXXXX";
  if (mkdtemp(folder) == nullptr) {
    check(false, "temporary folder");
    return;
  }
  const std::string base = folder;
  write_file(base + "/tiny.qct",
             "# tiny test code\ncode tiny\nz 1\nrows 2\ncols 4\ndata_cols 2\n\n"
             "circ 0 0 0\ncirc 1 1 0\ncirc 0 2 0\ncirc 1 2 0\ncirc 1 3 0\n");
  std::string generator = "QLDGEN tiny 1 2 4 2 0\n";
  for (int value : {1, 3}) {
    generator += static_cast<char>(value);
    generator += std::string(7, '\0');
  }
  write_file(base + "/tiny.gen", generator);
  write_file(base + "/bad.qct", "code bad\nz 4\nrows 1\ncols 2\ndata_cols 1\ncirc 0 0 4\n");

  const char* saved = std::getenv("QLD_CODE_DIR");
  const std::string saved_value = saved ? saved : "";
  setenv("QLD_CODE_DIR", folder, 1);
  group("tiny code", [&] {
    check(qld::resolve_code_path("tiny") == base + "/tiny.qct", "bare name found in QLD_CODE_DIR");
    const Code code = qld::load_code("tiny.qct");
    check(code.name == "tiny" && code.z == 1 && code.rows == 2 && code.cols == 4 && code.data_cols == 2,
          "header fields");
    check(code.circs.size() == 5 && code.circs[2].row == 0 && code.circs[2].col == 2, "circulants sorted");
    const qld::Encoder encoder(code);
    check(encoder.encode({1, 1}) == std::vector<uint8_t>({1, 1, 1, 0}), "encode 11");
    check(encoder.encode({1, 0}) == std::vector<uint8_t>({1, 0, 1, 1}), "encode 10");
    check(encoder.encode({0, 1}) == std::vector<uint8_t>({0, 1, 0, 1}), "encode 01");
    check(throws([] { qld::load_code("bad"); }), "shift equal to Z refused");
    check(throws([] { qld::load_code("missing_code"); }), "missing code refused");
  });
  if (saved) {
    setenv("QLD_CODE_DIR", saved_value.c_str(), 1);
  } else {
    unsetenv("QLD_CODE_DIR");
  }
  for (const char* name : {"/tiny.qct", "/tiny.gen", "/bad.qct"}) unlink((base + name).c_str());
  rmdir(folder);
}

// -----------------------------------------------------------------------------
// Project codes
// -----------------------------------------------------------------------------
std::vector<std::string> project_codes() {
  const char* environment = std::getenv("QLD_CODE_DIR");
  const std::string folder =
      environment != nullptr && *environment != '\0' ? environment : std::string(QLD_SOURCE_DIR) + "/codes";
  std::vector<std::string> paths;
  if (DIR* directory = opendir(folder.c_str())) {
    while (dirent* entry = readdir(directory)) {
      const std::string name = entry->d_name;
      if (name.size() > 4 && name.compare(name.size() - 4, 4, ".qct") == 0) paths.push_back(folder + "/" + name);
    }
    closedir(directory);
  }
  std::sort(paths.begin(), paths.end());
  if (paths.empty()) check(false, "no .qct code in " + folder);
  return paths;
}

// Frame errors over a run, with every CORRECTED result checked on its own.
// The reset LLR table of +-1 is not used, because with offset 1 every c2v is 0.
int frame_errors(const Code& code, const qld::Encoder& encoder, double rber, int frames) {
  DecodeConfig config = make_config(5, 1, 15, 20);
  config.llr_table = {{6, 6, 6, 6, -6, -6, -6, -6}};
  int errors = 0;
  bool syndromes_zero = true;
  for (int f = 0; f < frames; ++f) {
    qld::Rng rng(1000 + f);
    const std::vector<uint8_t> codeword = encoder.encode(random_bits(rng, code.k()));
    const qld::SenseFrame frame = qld::hard_read(code, codeword, rber, rng);
    const DecodeResult result = qld::decode(code, config, qld::map_llr(config, frame));
    if (result.result == qld::RES_CORRECTED) {
      syndromes_zero = syndromes_zero && qld::syndrome_weight(code, result.hd) == 0;
    }
    if (result.result != qld::RES_CORRECTED || result.hd != codeword) ++errors;
  }
  check(syndromes_zero, code.name + ": CORRECTED results have zero syndrome at rber " + std::to_string(rber));
  return errors;
}

void test_project_codes() {
  for (const auto& path : project_codes()) {
    group(path, [&] {
      const Code code = qld::load_code(path);
      const qld::Encoder encoder(code);
      check_table(code, qld::compile_code(code), code.name);

      // Encoder
      qld::Rng rng(99);
      bool zero = true;
      for (int f = 0; f < 4; ++f) {
        zero = zero && qld::syndrome_weight(code, encoder.encode(random_bits(rng, code.k()))) == 0;
      }
      check(zero, code.name + ": codewords have zero syndrome");

      // Error-free frame
      const std::vector<uint8_t> codeword = encoder.encode(random_bits(rng, code.k()));
      const DecodeConfig config;
      const qld::SenseFrame frame = qld::hard_read(code, codeword, 0.0, rng);
      const DecodeResult clean = qld::decode(code, config, qld::map_llr(config, frame));
      check(clean.result == qld::RES_CORRECTED && clean.iterations == 0 && clean.flips == 0 && clean.syn_weight == 0 &&
                clean.passes.size() == 1 && clean.hd == codeword,
            code.name + ": error-free frame stops after pass 0");

      // Frame error rate rises with RBER. Two weight-1 columns in one block
      // row pin each other's v2c at the channel LLR, so an error on either
      // cannot be corrected at offset 1. Such codes are probed at 1e-4.
      std::vector<int> column_weight(code.cols, 0);
      std::vector<int> single_columns(code.rows, 0);
      for (const auto& circulant : code.circs) ++column_weight[circulant.col];
      for (const auto& circulant : code.circs) single_columns[circulant.row] += column_weight[circulant.col] == 1;
      const bool pinned = *std::max_element(single_columns.begin(), single_columns.end()) > 1;
      const double rber = pinned ? 1e-4 : 1e-3;
      const std::string rate = pinned ? "1e-4" : "1e-3";
      const int low = frame_errors(code, encoder, rber, 40);
      const int high = frame_errors(code, encoder, 0.15, 40);
      check(low < high, code.name + ": FER at " + rate + " (" + std::to_string(low) + "/40) below FER at 0.15 (" +
                            std::to_string(high) + "/40)");
    });
  }
}

}  // namespace

int main() {
  test_hand_decodes();
  test_stall();
  test_random_decodes();
  test_syndrome();
  test_map_llr();
  test_channel();
  test_soft_channel();
  test_compile_hand();
  test_compile_limits();
  test_tiny_code();
  test_project_codes();
  std::printf("model: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
