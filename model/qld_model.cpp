// =============================================================================
// qld_model.cpp : code tables, encoder, channel and LLR mapping
// =============================================================================

#include "qld_model.h"

#include <sys/stat.h>

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <stdexcept>

#ifndef QLD_SOURCE_DIR
#define QLD_SOURCE_DIR "."
#endif

namespace qld {

namespace {

// -----------------------------------------------------------------------------
// Code slot limits
// -----------------------------------------------------------------------------
constexpr int kLanes          = 4;
constexpr int kMaxZ           = 256;
constexpr int kMaxRows        = 20;
constexpr int kMaxCols        = 160;
constexpr int kMaxCirculants  = 704;
constexpr int kMaxRowWeight   = 160;
constexpr int kMaxSlots       = 296;
constexpr int kBankDepth      = 88;
constexpr int kSignDelay      = 9;
constexpr int kLlrMin         = -8;
constexpr int kLlrMax         = 7;
constexpr double kPi          = 3.14159265358979323846;

[[noreturn]] void fail(const std::string& message) { throw std::runtime_error(message); }

bool file_exists(const std::string& path) {
  struct stat info;
  return stat(path.c_str(), &info) == 0 && S_ISREG(info.st_mode);
}

bool ends_with(const std::string& text, const std::string& suffix) {
  return text.size() >= suffix.size() &&
         text.compare(text.size() - suffix.size(), suffix.size(), suffix) == 0;
}

int parse_int(const std::string& text, const std::string& where) {
  size_t used = 0;
  long value = 0;
  try {
    value = std::stol(text, &used, 10);
  } catch (const std::exception&) {
    fail(where + ": bad number '" + text + "'");
  }
  if (used != text.size() || value < -(1L << 30) || value > (1L << 30)) {
    fail(where + ": bad number '" + text + "'");
  }
  return static_cast<int>(value);
}

uint64_t splitmix64(uint64_t& state) {
  state += 0x9E3779B97F4A7C15ull;
  uint64_t mixed = state;
  mixed = (mixed ^ (mixed >> 30)) * 0xBF58476D1CE4E5B9ull;
  mixed = (mixed ^ (mixed >> 27)) * 0x94D049BB133111EBull;
  return mixed ^ (mixed >> 31);
}

uint64_t rotate_left(uint64_t value, int amount) {
  return (value << amount) | (value >> (64 - amount));
}

}  // namespace

// -----------------------------------------------------------------------------
// Code files
// -----------------------------------------------------------------------------
std::string resolve_code_path(const std::string& name) {
  if (name.empty()) fail("empty code name");

  std::vector<std::string> names{name};
  if (!ends_with(name, ".qct")) names.push_back(name + ".qct");
  for (const auto& candidate : names) {
    if (file_exists(candidate)) return candidate;
  }

  std::vector<std::string> folders;
  if (name[0] != '/') {
    const char* environment = std::getenv("QLD_CODE_DIR");
    if (environment != nullptr && *environment != '\0') folders.push_back(environment);
    folders.push_back("codes");
    folders.push_back(std::string(QLD_SOURCE_DIR) + "/codes");
  }

  std::string tried = name;
  for (const auto& folder : folders) {
    for (const auto& candidate : names) {
      const std::string path = folder + "/" + candidate;
      if (file_exists(path)) return path;
    }
    tried += ", " + folder + "/";
  }
  fail("code '" + name + "' not found (tried " + tried + ")");
}

Code load_code(const std::string& name) {
  Code code;
  code.path = resolve_code_path(name);
  std::ifstream input(code.path);
  if (!input) fail(code.path + ": cannot open");

  // Header and circulant lines
  std::string line;
  int line_number = 0;
  bool have_name = false;
  code.z = code.rows = code.cols = code.data_cols = -1;
  while (std::getline(input, line)) {
    ++line_number;
    const std::string where = code.path + ":" + std::to_string(line_number);
    const size_t first = line.find_first_not_of(" \t\r");
    if (first == std::string::npos || line[first] == '#') continue;

    std::istringstream fields(line);
    std::vector<std::string> words;
    for (std::string word; fields >> word;) words.push_back(word);
    const std::string& key = words[0];

    if (key == "code" && words.size() == 2) {
      code.name = words[1];
      have_name = true;
    } else if (key == "z" && words.size() == 2) {
      code.z = parse_int(words[1], where);
    } else if (key == "rows" && words.size() == 2) {
      code.rows = parse_int(words[1], where);
    } else if (key == "cols" && words.size() == 2) {
      code.cols = parse_int(words[1], where);
    } else if (key == "data_cols" && words.size() == 2) {
      code.data_cols = parse_int(words[1], where);
    } else if (key == "circ" && words.size() == 4) {
      if (code.z < 1 || code.rows < 1 || code.cols < 1) fail(where + ": circulant before z, rows and cols");
      Circulant circulant{parse_int(words[1], where), parse_int(words[2], where), parse_int(words[3], where)};
      if (circulant.row < 0 || circulant.row >= code.rows) fail(where + ": row out of range");
      if (circulant.col < 0 || circulant.col >= code.cols) fail(where + ": column out of range");
      if (circulant.shift < 0 || circulant.shift >= code.z) fail(where + ": shift out of range");
      code.circs.push_back(circulant);
    } else {
      fail(where + ": cannot parse '" + line + "'");
    }
  }

  // Consistency
  if (!have_name) fail(code.path + ": no code line");
  if (code.z < 1 || code.rows < 1 || code.cols < 1 || code.data_cols < 0) {
    fail(code.path + ": z, rows, cols and data_cols are required");
  }
  if (code.data_cols != code.cols - code.rows) fail(code.path + ": data_cols must equal cols - rows");
  std::sort(code.circs.begin(), code.circs.end(), [](const Circulant& a, const Circulant& b) {
    return a.col != b.col ? a.col < b.col : a.row < b.row;
  });
  for (size_t i = 1; i < code.circs.size(); ++i) {
    if (code.circs[i].col == code.circs[i - 1].col && code.circs[i].row == code.circs[i - 1].row) {
      fail(code.path + ": two circulants at row " + std::to_string(code.circs[i].row) + ", column " +
           std::to_string(code.circs[i].col));
    }
  }
  return code;
}

// -----------------------------------------------------------------------------
// Code table compiler
// -----------------------------------------------------------------------------
namespace {

struct Entry {
  bool valid = false;
  int row = 0;
  int shift = 0;
  int pos = 0;
  int saddr = 0;
  bool row_last = false;
};

struct Slot {
  int col = 0;
  bool col_first = false;
  bool col_last = false;
  std::array<Entry, kLanes> lane;
};

std::string limit_text(const std::string& what, int value, int limit) {
  return what + " " + std::to_string(value) + ", the limit is " + std::to_string(limit);
}

// Every limit the code breaks, in one message
void check_limits(const Code& code, int max_rows, const std::string& label) {
  if (code.z < 1 || code.z > kMaxZ) fail(label + "Z is " + std::to_string(code.z) + ", it must lie in 1 to 256");
  if (code.rows < 1 || code.cols < 1) fail(label + "no block rows or no block columns");
  if (code.cols < code.rows) fail(label + "fewer block columns than block rows");
  for (const auto& circulant : code.circs) {
    if (circulant.row < 0 || circulant.row >= code.rows || circulant.col < 0 || circulant.col >= code.cols ||
        circulant.shift < 0 || circulant.shift >= code.z) {
      fail(label + "circulant (" + std::to_string(circulant.row) + ", " + std::to_string(circulant.col) +
           ") lies outside the code");
    }
  }

  std::vector<std::string> broken;
  if (code.rows > kMaxRows) broken.push_back(limit_text("block rows", code.rows, kMaxRows));
  if (code.rows > max_rows && max_rows < kMaxRows) {
    broken.push_back(limit_text("block rows", code.rows, max_rows) + " (MAX_ROWS of the build)");
  }
  if (code.cols > kMaxCols) broken.push_back(limit_text("block columns", code.cols, kMaxCols));
  const int circulants = static_cast<int>(code.circs.size());
  if (circulants > kMaxCirculants) broken.push_back(limit_text("circulants", circulants, kMaxCirculants));
  std::vector<int> edges(code.rows, 0);
  for (const auto& circulant : code.circs) ++edges[circulant.row];
  for (int row = 0; row < code.rows; ++row) {
    if (edges[row] > kMaxRowWeight) {
      broken.push_back("block row " + std::to_string(row) + " has " + std::to_string(edges[row]) +
                       " edges, the limit is " + std::to_string(kMaxRowWeight));
    }
  }
  if (broken.empty()) return;

  std::string message = label;
  for (size_t i = 0; i < broken.size(); ++i) message += (i ? "; " : "") + broken[i];
  fail(message);
}

// Slots in column order, four circulants a slot by row, and the rest of a
// column in the lanes that hold the fewest circulants so far
std::vector<Slot> pack_columns(const Code& code, const std::vector<Circulant>& circulants, int& hold) {
  std::vector<Slot> slots;
  std::array<int, kLanes> load{};
  int widest = 1;
  size_t next = 0;
  for (int col = 0; col < code.cols; ++col) {
    std::vector<const Circulant*> column;
    for (; next < circulants.size() && circulants[next].col == col; ++next) column.push_back(&circulants[next]);
    const int weight = static_cast<int>(column.size());
    const int parts = std::max(1, (weight + kLanes - 1) / kLanes);
    widest = std::max(widest, parts);

    for (int part = 0; part < parts; ++part) {
      Slot slot;
      slot.col = col;
      slot.col_first = part == 0;
      slot.col_last = part == parts - 1;
      const int first = part * kLanes;
      const int count = std::min(kLanes, weight - first);

      std::array<int, kLanes> lanes{0, 1, 2, 3};
      if (count < kLanes) {
        std::stable_sort(lanes.begin(), lanes.end(), [&](int a, int b) { return load[a] < load[b]; });
        std::sort(lanes.begin(), lanes.begin() + std::max(count, 0));
      }
      for (int i = 0; i < count; ++i) {
        Entry& entry = slot.lane[lanes[i]];
        entry.valid = true;
        entry.row = column[first + i]->row;
        entry.shift = column[first + i]->shift;
        ++load[lanes[i]];
      }
      slots.push_back(slot);
    }
  }
  hold = widest - 1;
  return slots;
}

// The entries of one lane that lie the sign distance apart form chains, and
// banks alternate along a chain. Even chains start in bank 0 and odd chains
// start in banks 0 and 1 in turn, so the banks end up ceil(N/2) and floor(N/2).
void assign_sign_banks(std::vector<Slot>& slots, int distance, const std::string& label) {
  const int count = static_cast<int>(slots.size());
  for (int lane = 0; lane < kLanes; ++lane) {
    std::vector<int> bank(count, -1);
    int odd_chains = 0;
    for (int s = 0; s < count; ++s) {
      if (!slots[s].lane[lane].valid || (s >= distance && slots[s - distance].lane[lane].valid)) continue;
      int length = 0;
      for (int t = s; t < count && slots[t].lane[lane].valid; t += distance) ++length;
      int start = 0;
      if (length % 2 == 1) start = odd_chains++ % 2;
      for (int t = s, k = 0; t < count && slots[t].lane[lane].valid; t += distance, ++k) bank[t] = start ^ (k & 1);
    }

    std::array<int, 2> filled{0, 0};
    for (int s = 0; s < count; ++s) {
      if (bank[s] < 0) continue;
      if (filled[bank[s]] == kBankDepth) {
        fail(label + "sign bank " + std::to_string(bank[s]) + " of lane " + std::to_string(lane) +
             " overflows at slot " + std::to_string(s));
      }
      slots[s].lane[lane].saddr = 2 * filled[bank[s]] + bank[s];
      ++filled[bank[s]];
    }
  }
}

}  // namespace

SlotTable compile_code(const Code& code, int max_rows) {
  const std::string label = "code " + code.name + ": ";
  check_limits(code, max_rows, label);

  std::vector<Circulant> circulants = code.circs;
  std::sort(circulants.begin(), circulants.end(), [](const Circulant& a, const Circulant& b) {
    return a.col != b.col ? a.col < b.col : a.row < b.row;
  });
  for (size_t i = 1; i < circulants.size(); ++i) {
    if (circulants[i].col == circulants[i - 1].col && circulants[i].row == circulants[i - 1].row) {
      fail(label + "two circulants at block row " + std::to_string(circulants[i].row) + ", block column " +
           std::to_string(circulants[i].col));
    }
  }

  int hold = 0;
  std::vector<Slot> slots = pack_columns(code, circulants, hold);
  const int slot_count = static_cast<int>(slots.size());
  if (slot_count > kMaxSlots) {
    fail(label + limit_text("issue slots", slot_count, kMaxSlots) + " (every block column takes one or more)");
  }

  // Edge positions and row ends
  std::vector<int> row_weight(code.rows, 0);
  std::vector<Entry*> row_end(code.rows, nullptr);
  for (auto& slot : slots) {
    for (auto& entry : slot.lane) {
      if (!entry.valid) continue;
      entry.pos = row_weight[entry.row]++;
      row_end[entry.row] = &entry;
    }
  }
  for (int row = 0; row < code.rows; ++row) {
    if (row_end[row] != nullptr) row_end[row]->row_last = true;
  }

  assign_sign_banks(slots, kSignDelay + hold, label);

  // APB words
  SlotTable table;
  table.hold = hold;
  for (const auto& slot : slots) {
    std::array<uint32_t, 5> words{};
    for (int lane = 0; lane < kLanes; ++lane) {
      const Entry& entry = slot.lane[lane];
      if (!entry.valid) continue;
      words[lane] = static_cast<uint32_t>(entry.row) | static_cast<uint32_t>(entry.shift) << 5 |
                    static_cast<uint32_t>(entry.pos) << 13 | static_cast<uint32_t>(entry.saddr) << 21 |
                    static_cast<uint32_t>(entry.row_last) << 29 | 1u << 30;
    }
    words[4] = static_cast<uint32_t>(slot.col) | static_cast<uint32_t>(slot.col_first) << 8 |
               static_cast<uint32_t>(slot.col_last) << 9;
    table.words.push_back(words);
  }
  return table;
}

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
// xoroshiro128+ (24, 16, 37), seeded by two splitmix64 outputs
Rng::Rng(uint64_t seed) {
  uint64_t mix = seed;
  state_[0] = splitmix64(mix);
  state_[1] = splitmix64(mix);
  if (state_[0] == 0 && state_[1] == 0) state_[1] = 1;
}

uint64_t Rng::next() {
  const uint64_t s0 = state_[0];
  uint64_t s1 = state_[1];
  const uint64_t result = s0 + s1;
  s1 ^= s0;
  state_[0] = rotate_left(s0, 24) ^ s1 ^ (s1 << 16);
  state_[1] = rotate_left(s1, 37);
  return result;
}

// Top 53 bits, because the low bits of xoroshiro128+ are weak
double Rng::uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }

// Lemire's multiply and reject on the top 32 bits
uint32_t Rng::below(uint32_t n) {
  if (n == 0) throw std::invalid_argument("Rng::below(0)");
  uint64_t product = (next() >> 32) * static_cast<uint64_t>(n);
  uint32_t low = static_cast<uint32_t>(product);
  if (low < n) {
    const uint32_t threshold = static_cast<uint32_t>(-n) % n;
    while (low < threshold) {
      product = (next() >> 32) * static_cast<uint64_t>(n);
      low = static_cast<uint32_t>(product);
    }
  }
  return static_cast<uint32_t>(product >> 32);
}

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------
Encoder::Encoder(const Code& code, const std::string& gen_path) : code_(&code) {
  std::string path = gen_path;
  if (path.empty()) {
    path = ends_with(code.path, ".qct") ? code.path.substr(0, code.path.size() - 4) + ".gen" : code.path + ".gen";
  }
  std::ifstream input(path, std::ios::binary);
  if (!input) fail(path + ": cannot open generator");

  // Header line
  std::string header;
  std::getline(input, header);
  std::istringstream fields(header);
  std::string magic, name;
  int z = 0, rows = 0, cols = 0, data_cols = 0, free_bits = 0;
  if (!(fields >> magic >> name >> z >> rows >> cols >> data_cols >> free_bits) || magic != "QLDGEN") {
    fail(path + ": bad generator header");
  }
  if (name != code.name || z != code.z || rows != code.rows || cols != code.cols || data_cols != code.data_cols) {
    fail(path + ": generator does not belong to code " + code.name);
  }

  // Parity matrix, little-endian words
  parity_bits_ = code.rows * code.z;
  words_per_row_ = (parity_bits_ + 63) / 64;
  const size_t words = static_cast<size_t>(parity_bits_) * words_per_row_;
  std::vector<unsigned char> raw(words * 8);
  input.read(reinterpret_cast<char*>(raw.data()), static_cast<std::streamsize>(raw.size()));
  if (static_cast<size_t>(input.gcount()) != raw.size() || input.peek() != std::char_traits<char>::eof()) {
    fail(path + ": generator size does not match its header");
  }
  matrix_.resize(words);
  for (size_t w = 0; w < words; ++w) {
    uint64_t value = 0;
    for (int b = 7; b >= 0; --b) value = value << 8 | raw[w * 8 + b];
    matrix_[w] = value;
  }
}

std::vector<uint8_t> Encoder::encode(const std::vector<uint8_t>& info) const {
  const Code& code = *code_;
  if (static_cast<int>(info.size()) != code.k()) throw std::invalid_argument("encode: wrong information length");

  // Syndrome of the information part
  std::vector<uint64_t> partial(words_per_row_, 0);
  for (const auto& circulant : code.circs) {
    if (circulant.col >= code.data_cols) continue;
    const uint8_t* bits = info.data() + static_cast<size_t>(circulant.col) * code.z;
    const int base = circulant.row * code.z;
    for (int i = 0; i < code.z; ++i) {
      int j = i + circulant.shift;
      if (j >= code.z) j -= code.z;
      if (bits[j] & 1) partial[(base + i) >> 6] ^= 1ull << ((base + i) & 63);
    }
  }

  // Parity through the stored matrix
  std::vector<uint8_t> codeword(info.size() + parity_bits_);
  for (size_t i = 0; i < info.size(); ++i) codeword[i] = info[i] & 1;
  for (int p = 0; p < parity_bits_; ++p) {
    const uint64_t* row = matrix_.data() + static_cast<size_t>(p) * words_per_row_;
    uint64_t sum = 0;
    for (int w = 0; w < words_per_row_; ++w) sum ^= row[w] & partial[w];
    codeword[info.size() + p] = static_cast<uint8_t>(__builtin_parityll(sum));
  }
  return codeword;
}

// -----------------------------------------------------------------------------
// Syndrome
// -----------------------------------------------------------------------------
std::vector<uint8_t> syndrome(const Code& code, const std::vector<uint8_t>& bits) {
  if (static_cast<int>(bits.size()) != code.n()) throw std::invalid_argument("syndrome: wrong frame length");
  std::vector<uint8_t> checks(code.checks(), 0);
  for (const auto& circulant : code.circs) {
    const uint8_t* column = bits.data() + static_cast<size_t>(circulant.col) * code.z;
    uint8_t* row = checks.data() + static_cast<size_t>(circulant.row) * code.z;
    for (int i = 0; i < code.z; ++i) {
      int j = i + circulant.shift;
      if (j >= code.z) j -= code.z;
      row[i] ^= column[j] & 1;
    }
  }
  return checks;
}

int syndrome_weight(const Code& code, const std::vector<uint8_t>& bits) {
  const std::vector<uint8_t> checks = syndrome(code, bits);
  return static_cast<int>(std::count(checks.begin(), checks.end(), 1));
}

// -----------------------------------------------------------------------------
// Channel and LLR mapping
// -----------------------------------------------------------------------------
SenseFrame hard_read(const Code& code, const std::vector<uint8_t>& codeword, double rber, Rng& rng) {
  if (static_cast<int>(codeword.size()) != code.n()) throw std::invalid_argument("hard_read: wrong frame length");
  if (!(rber >= 0.0 && rber <= 1.0)) throw std::invalid_argument("hard_read: RBER outside 0 to 1");
  SenseFrame frame;
  frame.num_planes = 1;
  frame.planes[0].resize(codeword.size());
  for (size_t v = 0; v < codeword.size(); ++v) {
    const uint8_t flip = rng.uniform() < rber ? 1 : 0;
    frame.planes[0][v] = static_cast<uint8_t>((codeword[v] & 1) ^ flip);
  }
  return frame;
}

// -----------------------------------------------------------------------------
// Soft-read channel
// -----------------------------------------------------------------------------
namespace {

// Upper tail of the standard normal
double upper_tail(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

// Probability of lying between two standard scores, taken from the nearer tail
// so that intervals deep in one tail keep their precision
double normal_interval(double low, double high) {
  if (high <= 0.0) return upper_tail(-high) - upper_tail(-low);
  if (low >= 0.0) return upper_tail(low) - upper_tail(high);
  return 1.0 - upper_tail(-low) - upper_tail(high);
}

void check_sense(int sense, const char* where) {
  if (sense < SENSE_HARD || sense > SENSE_SOFT3) {
    throw std::invalid_argument(std::string(where) + ": sense mode outside 0 to 3");
  }
}

}  // namespace

double sigma_for_rber(double rber) {
  if (!(rber > 0.0 && rber < 0.5)) throw std::invalid_argument("sigma_for_rber: RBER outside (0, 0.5)");

  // Bisection on 1 / sigma, which the tail probability falls with
  double low = 0.0;
  double high = 40.0;
  for (int step = 0; step < 200; ++step) {
    const double middle = 0.5 * (low + high);
    if (upper_tail(middle) > rber) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 1.0 / (0.5 * (low + high));
}

// Box-Muller, cosine branch only, so every call takes exactly two uniforms
double read_voltage(int bit, double sigma, Rng& rng) {
  const double level = bit & 1 ? -1.0 : 1.0;
  if (sigma == 0.0) return level;
  const double radius = std::sqrt(-2.0 * std::log(1.0 - rng.uniform()));
  const double angle = 2.0 * kPi * rng.uniform();
  return level + sigma * radius * std::cos(angle);
}

int table_index(double voltage, int sense) {
  check_sense(sense, "table_index");
  const double magnitude = std::fabs(voltage);
  int index = voltage < 0.0 ? 4 : 0;
  for (int k = 0; k < sense; ++k) index += magnitude > kSoftThresholds[k] ? 1 : 0;
  return index;
}

SenseFrame soft_read(const Code& code, const std::vector<uint8_t>& codeword, double rber, int sense, Rng& rng) {
  if (static_cast<int>(codeword.size()) != code.n()) throw std::invalid_argument("soft_read: wrong frame length");
  if (!(rber >= 0.0 && rber < 0.5)) throw std::invalid_argument("soft_read: RBER outside [0, 0.5)");
  check_sense(sense, "soft_read");

  const double sigma = rber > 0.0 ? sigma_for_rber(rber) : 0.0;
  SenseFrame frame;
  frame.num_planes = sense + 1;
  for (int p = 0; p <= sense; ++p) frame.planes[p].resize(codeword.size());
  for (size_t v = 0; v < codeword.size(); ++v) {
    const double voltage = read_voltage(codeword[v], sigma, rng);
    const double magnitude = std::fabs(voltage);
    frame.planes[0][v] = voltage < 0.0 ? 1 : 0;
    for (int k = 1; k <= sense; ++k) frame.planes[k][v] = magnitude > kSoftThresholds[k - 1] ? 1 : 0;
  }
  return frame;
}

std::array<double, 8> region_llr(double rber, int sense) {
  check_sense(sense, "region_llr");
  const double sigma = sigma_for_rber(rber);

  // Each region is an interval of voltage, taken on its own side of 0 V
  std::array<double, 8> llr{};
  for (int hard = 0; hard < 2; ++hard) {
    for (int n = 0; n <= sense; ++n) {
      const double inner = n == 0 ? 0.0 : kSoftThresholds[n - 1];
      const double outer = n == sense ? HUGE_VAL : kSoftThresholds[n];
      const double low = hard ? -outer : inner;
      const double high = hard ? -inner : outer;
      const double zero = normal_interval((low - 1.0) / sigma, (high - 1.0) / sigma);
      const double one = normal_interval((low + 1.0) / sigma, (high + 1.0) / sigma);
      llr[hard * 4 + n] = std::log(zero) - std::log(one);
    }
  }
  return llr;
}

// -----------------------------------------------------------------------------
// Seeded frames
// -----------------------------------------------------------------------------
namespace {

uint64_t frame_seed(uint64_t seed, uint64_t frame) {
  uint64_t mixed = seed * 0x9E3779B97F4A7C15ull ^ (frame + 0x632BE59BD9B4E019ull);
  mixed = (mixed ^ (mixed >> 30)) * 0xBF58476D1CE4E5B9ull;
  mixed = (mixed ^ (mixed >> 27)) * 0x94D049BB133111EBull;
  return mixed ^ (mixed >> 31);
}

}  // namespace

// Hard frames keep the binary symmetric channel, so earlier hard sweeps repeat
void make_frame(const Code& code, const Encoder& encoder, uint64_t seed, long index, double rber, int sense,
                Frame& frame) {
  Rng rng(frame_seed(seed, static_cast<uint64_t>(index)));
  std::vector<uint8_t> info(code.k());
  uint64_t word = 0;
  for (size_t i = 0; i < info.size(); ++i) {
    if ((i & 63) == 0) word = rng.next();
    info[i] = static_cast<uint8_t>((word >> (i & 63)) & 1);
  }
  frame.codeword = encoder.encode(info);
  if (sense == SENSE_HARD) {
    frame.sense = hard_read(code, frame.codeword, rber, rng);
  } else {
    frame.sense = soft_read(code, frame.codeword, rber, sense, rng);
  }
}

std::vector<int> map_llr(const DecodeConfig& config, const SenseFrame& frame) {
  for (int e = 0; e < 8; ++e) {
    const int entry = config.llr_table[e];
    const bool sign_ok = e < 4 ? entry >= 0 : entry < 0;
    if (entry < kLlrMin || entry > kLlrMax || !sign_ok) {
      throw std::invalid_argument("map_llr: LLR table entry " + std::to_string(e) + " breaks the sign rule");
    }
  }
  if (frame.num_planes < 1 || frame.num_planes > 4) throw std::invalid_argument("map_llr: 1 to 4 planes");
  const size_t n = frame.planes[0].size();
  for (int p = 1; p < frame.num_planes; ++p) {
    if (frame.planes[p].size() != n) throw std::invalid_argument("map_llr: planes differ in length");
  }

  std::vector<int> llr(n);
  for (size_t v = 0; v < n; ++v) {
    int index = (frame.planes[0][v] & 1) * 4;
    for (int p = 1; p < frame.num_planes; ++p) index += frame.planes[p][v] & 1;
    llr[v] = config.llr_table[index];
  }
  return llr;
}

}  // namespace qld
