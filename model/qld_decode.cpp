// =============================================================================
// qld_decode.cpp : offset min-sum flooding decoder, bit exact
// =============================================================================

#include <algorithm>
#include <stdexcept>

#include "qld_model.h"

namespace qld {

namespace {

constexpr int kLlrMin = -8;
constexpr int kLlrMax = 7;
constexpr int kMaxIterCap = 255;
constexpr int kMaxStallPasses = 255;

// -----------------------------------------------------------------------------
// Code graph
// -----------------------------------------------------------------------------
// Columns are walked in order, so every check sees its edges in position
// order, which the idx rule depends on. Bit j of a circulant with shift s
// meets check (j - s) mod Z, so each circulant is two contiguous runs.
struct Circ {
  int row;
  int shift;
  int pos;
};

struct Graph {
  int z = 0;
  int rows = 0;
  int cols = 0;
  std::vector<Circulant> key;
  std::vector<Circ> circs;
  std::vector<int> column_begin;
  int max_column_weight = 0;
};

struct CheckArrays {
  std::vector<int8_t> min1;
  std::vector<int8_t> min2;
  std::vector<uint8_t> idx;
  std::vector<uint8_t> sign;

  void reset(int checks) {
    min1.assign(checks, 0);
    min2.assign(checks, 0);
    idx.assign(checks, 0);
    sign.assign(checks, 0);
  }
};

struct Workspace {
  bool built = false;
  Graph graph;
  CheckArrays previous;
  CheckArrays current;
  std::vector<uint8_t> check_syndrome;
  std::vector<uint8_t> edge_sign;
  std::vector<int> c2v;
  std::vector<int> sum;
  std::vector<uint8_t> hard;
};

thread_local Workspace workspace;

bool same_code(const Graph& graph, const Code& code) {
  if (graph.z != code.z || graph.rows != code.rows || graph.cols != code.cols ||
      graph.key.size() != code.circs.size()) {
    return false;
  }
  for (size_t i = 0; i < code.circs.size(); ++i) {
    const Circulant& a = graph.key[i];
    const Circulant& b = code.circs[i];
    if (a.row != b.row || a.col != b.col || a.shift != b.shift) return false;
  }
  return true;
}

void build_graph(Graph& graph, const Code& code) {
  if (code.z < 1 || code.rows < 1 || code.cols < 1) throw std::invalid_argument("decode: empty code");
  std::vector<Circulant> ordered = code.circs;
  std::sort(ordered.begin(), ordered.end(), [](const Circulant& a, const Circulant& b) {
    return a.col != b.col ? a.col < b.col : a.row < b.row;
  });

  graph.z = code.z;
  graph.rows = code.rows;
  graph.cols = code.cols;
  graph.key = code.circs;
  graph.circs.clear();
  graph.column_begin.assign(code.cols + 1, 0);

  // Positions in column order
  std::vector<int> row_weight(code.rows, 0);
  for (size_t t = 0; t < ordered.size(); ++t) {
    const Circulant& circulant = ordered[t];
    if (circulant.row < 0 || circulant.row >= code.rows || circulant.col < 0 || circulant.col >= code.cols ||
        circulant.shift < 0 || circulant.shift >= code.z) {
      throw std::invalid_argument("decode: circulant outside the code");
    }
    if (t > 0 && ordered[t - 1].col == circulant.col && ordered[t - 1].row == circulant.row) {
      throw std::invalid_argument("decode: two circulants at one row and column");
    }
    if (row_weight[circulant.row] > 255) throw std::invalid_argument("decode: row weight above 256");
    graph.circs.push_back(Circ{circulant.row, circulant.shift, row_weight[circulant.row]++});
    ++graph.column_begin[circulant.col + 1];
  }
  graph.max_column_weight = 1;
  for (int c = 0; c < code.cols; ++c) {
    graph.max_column_weight = std::max(graph.max_column_weight, graph.column_begin[c + 1]);
    graph.column_begin[c + 1] += graph.column_begin[c];
  }
}

inline int clamp(int value, int low, int high) { return value < low ? low : (value > high ? high : value); }

// -----------------------------------------------------------------------------
// Edge runs
// -----------------------------------------------------------------------------
// A run is a stretch of bits of one circulant whose checks are contiguous.
// Check and bit pointers are both passed at the start of the run.
struct C2vRun {
  const int8_t* __restrict min1;
  const int8_t* __restrict min2;
  const uint8_t* __restrict idx;
  const uint8_t* __restrict sign;
};

// Signs are applied without branches because they are unpredictable
inline void c2v_run(const C2vRun& check, const uint8_t* __restrict edge_sign, int pos, int offset, int length,
                    int* __restrict c2v, int* __restrict sum) {
  for (int j = 0; j < length; ++j) {
    const int minimum = check.idx[j] == pos ? check.min2[j] : check.min1[j];
    const int magnitude = std::max(minimum - offset, 0);
    const int negative = check.sign[j] ^ edge_sign[j];
    const int message = (magnitude ^ -negative) + negative;
    c2v[j] = message;
    sum[j] += message;
  }
}

struct V2cRun {
  int8_t* __restrict min1;
  int8_t* __restrict min2;
  uint8_t* __restrict idx;
  uint8_t* __restrict sign;
  uint8_t* __restrict syndrome;
};

inline void v2c_run(const V2cRun& check, uint8_t* __restrict edge_sign, int pos, int limit, int max_magnitude,
                    int length, const int* __restrict c2v, const int* __restrict posterior,
                    const uint8_t* __restrict hard) {
  if (pos == 0) {
    for (int j = 0; j < length; ++j) {
      const int v2c = clamp(posterior[j] - c2v[j], -limit, limit);
      const uint8_t negative = v2c < 0 ? 1 : 0;
      edge_sign[j] = negative;
      check.min1[j] = static_cast<int8_t>(negative ? -v2c : v2c);
      check.min2[j] = static_cast<int8_t>(max_magnitude);
      check.idx[j] = 0;
      check.sign[j] = negative;
      check.syndrome[j] ^= hard[j];
    }
    return;
  }
  for (int j = 0; j < length; ++j) {
    const int v2c = clamp(posterior[j] - c2v[j], -limit, limit);
    const uint8_t negative = v2c < 0 ? 1 : 0;
    const int magnitude = negative ? -v2c : v2c;
    const int min1 = check.min1[j];
    const int min2 = check.min2[j];
    edge_sign[j] = negative;
    check.min2[j] = static_cast<int8_t>(magnitude < min1 ? min1 : (magnitude < min2 ? magnitude : min2));
    check.min1[j] = static_cast<int8_t>(magnitude < min1 ? magnitude : min1);
    check.idx[j] = magnitude < min1 ? static_cast<uint8_t>(pos) : check.idx[j];
    check.sign[j] ^= negative;
    check.syndrome[j] ^= hard[j];
  }
}

}  // namespace

// -----------------------------------------------------------------------------
// Decoder
// -----------------------------------------------------------------------------
DecodeResult decode(const Code& code, const DecodeConfig& config, const std::vector<int>& llr) {
  if (config.msg_w < 4 || config.msg_w > 6) throw std::invalid_argument("decode: MSG_W outside 4 to 6");
  const int max_magnitude = (1 << (config.msg_w - 1)) - 1;
  if (config.offset < 0 || config.offset > max_magnitude) throw std::invalid_argument("decode: offset outside 0 to M");
  if (config.limit < 0 || config.limit > max_magnitude) throw std::invalid_argument("decode: limit outside 0 to M");
  if (config.iter_cap < 0 || config.iter_cap > kMaxIterCap) {
    throw std::invalid_argument("decode: iter_cap outside 0 to 255");
  }
  if (config.stall_passes < 0 || config.stall_passes > kMaxStallPasses) {
    throw std::invalid_argument("decode: stall_passes outside 0 to 255");
  }
  if (static_cast<int>(llr.size()) != code.n()) throw std::invalid_argument("decode: wrong frame length");
  for (int value : llr) {
    if (value < kLlrMin || value > kLlrMax) throw std::invalid_argument("decode: LLR outside 4 bits");
  }

  // Graph, kept across calls for the same code
  Workspace& work = workspace;
  if (!work.built || !same_code(work.graph, code)) {
    work.built = false;
    build_graph(work.graph, code);
    work.built = true;
  }
  const Graph& graph = work.graph;
  const int z = graph.z;
  const int checks = graph.rows * z;
  work.previous.reset(checks);
  work.current.reset(checks);
  work.check_syndrome.assign(checks, 0);
  work.edge_sign.assign(graph.circs.size() * static_cast<size_t>(z), 0);
  work.c2v.assign(static_cast<size_t>(graph.max_column_weight) * z, 0);
  work.sum.assign(z, 0);
  work.hard.assign(z, 0);

  const int posterior_low = -(1 << (config.msg_w + 2));
  const int posterior_high = (1 << (config.msg_w + 2)) - 1;
  int* c2v = work.c2v.data();
  int* sum = work.sum.data();
  uint8_t* hard = work.hard.data();

  DecodeResult result;
  result.hd.assign(code.n(), 0);
  int minimum_weight = 0;
  int passes_without_minimum = 0;

  for (int pass = 0;; ++pass) {
    CheckArrays& previous = work.previous;
    CheckArrays& current = work.current;
    std::fill(work.check_syndrome.begin(), work.check_syndrome.end(), 0);
    int flips = 0;

    for (int c = 0; c < graph.cols; ++c) {
      const int first = graph.column_begin[c];
      const int weight = graph.column_begin[c + 1] - first;
      const int* channel = llr.data() + static_cast<size_t>(c) * z;
      std::copy(channel, channel + z, sum);

      // c2v from pass p - 1
      if (pass == 0) {
        std::fill(c2v, c2v + static_cast<size_t>(weight) * z, 0);
      } else {
        for (int k = 0; k < weight; ++k) {
          const Circ& circ = graph.circs[first + k];
          const uint8_t* edge_sign = work.edge_sign.data() + static_cast<size_t>(first + k) * z;
          int* message = c2v + static_cast<size_t>(k) * z;
          for (int wrap = 0; wrap < 2; ++wrap) {
            const int check = circ.row * z + (wrap == 0 ? 0 : z - circ.shift);
            const int bit = wrap == 0 ? circ.shift : 0;
            const int length = wrap == 0 ? z - circ.shift : circ.shift;
            const C2vRun run{previous.min1.data() + check, previous.min2.data() + check, previous.idx.data() + check,
                             previous.sign.data() + check};
            c2v_run(run, edge_sign + bit, circ.pos, config.offset, length, message + bit, sum + bit);
          }
        }
      }

      // Posterior and hard decision
      uint8_t* decision = result.hd.data() + static_cast<size_t>(c) * z;
      for (int j = 0; j < z; ++j) {
        sum[j] = clamp(sum[j], posterior_low, posterior_high);
        hard[j] = sum[j] < 0 ? 1 : 0;
        decision[j] = hard[j];
        flips += hard[j] != (channel[j] < 0 ? 1 : 0);
      }

      // v2c and check state of pass p
      for (int k = 0; k < weight; ++k) {
        const Circ& circ = graph.circs[first + k];
        uint8_t* edge_sign = work.edge_sign.data() + static_cast<size_t>(first + k) * z;
        const int* message = c2v + static_cast<size_t>(k) * z;
        for (int wrap = 0; wrap < 2; ++wrap) {
          const int check = circ.row * z + (wrap == 0 ? 0 : z - circ.shift);
          const int bit = wrap == 0 ? circ.shift : 0;
          const int length = wrap == 0 ? z - circ.shift : circ.shift;
          const V2cRun run{current.min1.data() + check, current.min2.data() + check, current.idx.data() + check,
                           current.sign.data() + check, work.check_syndrome.data() + check};
          v2c_run(run, edge_sign + bit, circ.pos, config.limit, max_magnitude, length, message + bit, sum + bit,
                  hard + bit);
        }
      }
    }

    // Pass totals and termination
    const int syn_weight = static_cast<int>(std::count(work.check_syndrome.begin(), work.check_syndrome.end(), 1));
    result.passes.push_back(PassTrace{syn_weight, flips});
    result.iterations = pass;
    result.flips = flips;
    result.syn_weight = syn_weight;
    std::swap(work.previous, work.current);

    // Only a strictly lower weight counts as a new minimum
    if (pass == 0 || syn_weight < minimum_weight) {
      minimum_weight = syn_weight;
      passes_without_minimum = 0;
    } else {
      ++passes_without_minimum;
    }

    // Zero syndrome first, then the cap, then the stall stop
    if (syn_weight == 0) {
      result.result = RES_CORRECTED;
      break;
    }
    if (pass == config.iter_cap) {
      result.result = RES_UNCORRECTABLE;
      break;
    }
    if (config.stall_passes != 0 && passes_without_minimum >= config.stall_passes) {
      result.result = RES_STALLED;
      break;
    }
  }
  return result;
}

}  // namespace qld
