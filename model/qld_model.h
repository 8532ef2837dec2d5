// =============================================================================
// qld_model.h : transaction-level reference model of the decoder
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace qld {

// -----------------------------------------------------------------------------
// Codes
// -----------------------------------------------------------------------------
struct Circulant {
  int row;
  int col;
  int shift;
};

struct Code {
  std::string name;
  std::string path;
  int z = 0;
  int rows = 0;
  int cols = 0;
  int data_cols = 0;
  std::vector<Circulant> circs;  // sorted by column, then row

  int n() const { return cols * z; }
  int k() const { return data_cols * z; }
  int checks() const { return rows * z; }
};

// A bare file name is looked up in $QLD_CODE_DIR, then ./codes, then the
// codes folder of the source tree. Throws std::runtime_error on failure.
std::string resolve_code_path(const std::string& name);
Code load_code(const std::string& name);

// Issue slots as firmware writes them: words 0 to 4 of every slot, and the
// hold of CODE_SLOTS. max_rows is MAX_ROWS of the build. Throws
// std::runtime_error naming every limit a code breaks.
struct SlotTable {
  std::vector<std::array<uint32_t, 5>> words;
  int hold = 0;
  int slots() const { return static_cast<int>(words.size()); }
};
SlotTable compile_code(const Code& code, int max_rows = 20);

// -----------------------------------------------------------------------------
// Encoding and channel
// -----------------------------------------------------------------------------
class Rng {
 public:
  explicit Rng(uint64_t seed);
  uint64_t next();
  double uniform();          // [0, 1)
  uint32_t below(uint32_t n);

 private:
  uint64_t state_[2];
};

class Encoder {
 public:
  // gen_path empty: the .gen file beside the code's .qct file.
  explicit Encoder(const Code& code, const std::string& gen_path = "");
  std::vector<uint8_t> encode(const std::vector<uint8_t>& info) const;

 private:
  const Code* code_;
  int parity_bits_ = 0;
  int words_per_row_ = 0;
  std::vector<uint64_t> matrix_;
};

std::vector<uint8_t> syndrome(const Code& code, const std::vector<uint8_t>& bits);
int syndrome_weight(const Code& code, const std::vector<uint8_t>& bits);

enum Sense { SENSE_HARD = 0, SENSE_SOFT1 = 1, SENSE_SOFT2 = 2, SENSE_SOFT3 = 3 };

// Plane 0 is the hard read; planes 1 to 3 are soft reads.
struct SenseFrame {
  int num_planes = 1;
  std::array<std::vector<uint8_t>, 4> planes;
};

SenseFrame hard_read(const Code& code, const std::vector<uint8_t>& codeword,
                     double rber, Rng& rng);

// -----------------------------------------------------------------------------
// Soft-read channel
// -----------------------------------------------------------------------------
// Cell voltages are Gaussian around +1 (bit 0) and -1 (bit 1). The hard read
// is 1 below 0 V, and soft plane k is 1 when |v| exceeds kSoftThresholds[k - 1].
inline constexpr std::array<double, 3> kSoftThresholds{{0.15, 0.30, 0.55}};

double sigma_for_rber(double rber);
double read_voltage(int bit, double sigma, Rng& rng);
int table_index(double voltage, int sense);

SenseFrame soft_read(const Code& code, const std::vector<uint8_t>& codeword,
                     double rber, int sense, Rng& rng);

// Exact channel LLR, ln P(bit 0) / P(bit 1), of every table index of a sense
// mode. Indices the mode never produces hold 0.
std::array<double, 8> region_llr(double rber, int sense);

// A frame of a seeded run: random data, encoded and read through the channel
// of the sense mode. Each frame index draws from its own stream, so a frame is
// the same whatever the thread count or the process that makes it.
struct Frame {
  std::vector<uint8_t> codeword;
  SenseFrame sense;
};

void make_frame(const Code& code, const Encoder& encoder, uint64_t seed, long index, double rber,
                int sense, Frame& frame);

// -----------------------------------------------------------------------------
// Decoding
// -----------------------------------------------------------------------------
enum Result { RES_CORRECTED = 0, RES_UNCORRECTABLE = 1, RES_STALLED = 2, RES_ABORTED = 3 };

struct DecodeConfig {
  int msg_w = 5;
  int offset = 1;
  int limit = 15;
  int iter_cap = 20;
  std::array<int, 8> llr_table{{6, 6, 6, 6, -6, -6, -6, -6}};
  int stall_passes = 0;
};

struct PassTrace {
  int syn_weight;
  int flips;
};

struct DecodeResult {
  int result = RES_UNCORRECTABLE;
  int iterations = 0;
  int flips = 0;
  int syn_weight = 0;
  std::vector<uint8_t> hd;        // all n hard decisions of the final pass
  std::vector<PassTrace> passes;  // one entry per pass
};

std::vector<int> map_llr(const DecodeConfig& config, const SenseFrame& frame);
DecodeResult decode(const Code& code, const DecodeConfig& config, const std::vector<int>& llr);

}  // namespace qld
