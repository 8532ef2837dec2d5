// =============================================================================
// tb_bench.h : top-level harness for qld_top
// =============================================================================

#pragma once

#include <array>
#include <chrono>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vqld_top.h"
#include "qld_model.h"
#include "verilated.h"

#if VM_TRACE_FST
#include "verilated_fst_c.h"
#endif

namespace tb {

// -----------------------------------------------------------------------------
// Register map and interface constants
// -----------------------------------------------------------------------------
constexpr uint32_t REG_ID            = 0x0000;
constexpr uint32_t REG_BUILD         = 0x0004;
constexpr uint32_t REG_CTX_BUSY      = 0x0008;
constexpr uint32_t REG_QUEUE_CFG     = 0x0100;
constexpr uint32_t REG_QUEUE_LEVEL   = 0x0140;
constexpr uint32_t REG_LLR_TABLE     = 0x0200;
constexpr uint32_t REG_CODE_CTRL     = 0x0300;
constexpr uint32_t REG_CODE_GEOM     = 0x0304;
constexpr uint32_t REG_CODE_SLOTS    = 0x0308;
constexpr uint32_t REG_CODE_ARITH    = 0x030C;
constexpr uint32_t CODE_REG_STRIDE   = 0x20;
constexpr uint32_t REG_CODE_TABLE    = 0x4000;
constexpr uint32_t CODE_TABLE_STRIDE = 0x2000;
constexpr uint32_t SLOT_STRIDE       = 0x20;
constexpr uint32_t ID_VALUE          = 0x514C4401;
constexpr uint32_t LLR_RESET_VALUE   = 0xFFFF1111;
constexpr uint32_t QUEUE_CFG_RESET   = 0x00000100;

constexpr int MAX_QUEUES   = 16;
constexpr int QUEUE_DEPTH  = 8;
constexpr int SEG_BEATS    = 16;
constexpr int AXIS_BITS    = 256;
constexpr int AXIS_WORDS   = AXIS_BITS / 32;
constexpr int STATUS_BITS  = 73;
constexpr int LLR_TABLES   = 8;
constexpr int SENSE_MIX    = -1;
constexpr int REASON_NONE  = 0;
constexpr int REASON_DESC  = 1;
constexpr int APB_TIMEOUT  = 256;
constexpr int RESET_CYCLES = 8;
constexpr int DRAIN_CYCLES = 2000;

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
struct Options {
  std::string code = "r889.qct";
  std::string code2;
  int sense   = qld::SENSE_HARD;
  double rber = 4e-3;
  int queues  = 16;
  std::vector<int> weights;
  std::vector<int> latency_queues;
  int frames    = 400;
  uint64_t seed = 7;
  int iter_cap  = 20;
  int offset    = 1;
  int limit     = -1;
  std::array<int, 8> llr{{4, 3, 2, 1, -4, -3, -2, -1}};
  int tables          = 1;
  double bp           = 0.0;
  int bp_burst        = 1;
  double gap          = 0.0;
  bool error_free     = false;
  bool full_out       = false;
  double bad_desc     = 0.0;
  bool reg_checks     = false;
  uint64_t max_cycles = 0;
  uint64_t watchdog   = 100000;
  std::vector<uint64_t> reset_at;
  std::string trace;
  bool verbose = false;
};

bool parse_options(int argc, char** argv, Options& options, std::string& error);
void print_usage();

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
struct Job {
  int index         = 0;
  int queue         = 0;
  uint16_t id       = 0;
  int code_slot     = 0;
  int sense         = 0;
  int llr_tbl       = 0;
  int iter_cap      = 0;
  bool latency      = false;
  bool bad          = false;
  bool arrived_idle = false;

  qld::SenseFrame frame;
  std::vector<uint8_t> codeword;
  qld::DecodeResult expect;

  bool accepted         = false;
  bool requested        = false;
  bool done             = false;
  bool failed           = false;
  int seq               = -1;
  int ctx               = -1;
  int beats_sent        = 0;
  int out_beats         = 0;
  int data_errors       = 0;
  int result            = -1;
  int iterations        = -1;
  uint64_t accept_cycle = 0;
  uint64_t done_cycle   = 0;
  std::vector<uint8_t> out_bits;
};

// -----------------------------------------------------------------------------
// Agent state
// -----------------------------------------------------------------------------
struct Load {
  int job      = 0;
  int ctx      = 0;
  int gen      = 0;
  int planes   = 1;
  int cols     = 0;
  int plane    = 0;
  int beat     = 0;
  bool latency = false;
};

struct ApbResult {
  uint32_t rdata = 0;
  bool error     = false;
  int waits      = 0;
};

struct BuildParams {
  int z          = 0;
  int num_ctx    = 0;
  int msg_w      = 0;
  int num_queues = 0;
  int max_rows   = 0;
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context);
  ~Bench();
  int run();

 private:
  // setup
  bool load_codes();
  void make_jobs();
  qld::SenseFrame channel(const qld::Code& code, const std::vector<uint8_t>& codeword, int sense,
                          qld::Rng& rng) const;
  void check_model(Job& job);
  void reset();
  void reset_in_traffic();
  bool program();
  void check_registers_at_reset();
  void check_registers_after_program();
  void program_code(int slot);

  // clock
  void tick();
  bool stopped() const;

  // APB master
  ApbResult apb(bool write, uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read_reg(uint32_t addr, bool expect_error = false);
  void write_reg(uint32_t addr, uint32_t data, bool expect_error = false, uint32_t strb = 0xF);
  void expect_reg(uint32_t addr, uint32_t value, const char* what);
  void drive_apb();
  void sample_apb();
  void service_poll(bool start);

  // descriptor source
  void drive_desc();
  void sample_desc();

  // sense source
  void drive_sreq();
  void sample_sreq();
  void drive_sense();
  void sample_sense();
  void start_segment();

  // output sink
  void drive_sink();
  void sample_sink();
  void finish_job(Job& job, const std::vector<uint32_t>& record);
  void check_output_codeword(Job& job, uint64_t flips);

  // output stability and reset checks
  void check_reset_outputs();
  void check_stability();

  // reporting
  void fail(Job* job, const std::string& message);
  void dump_outstanding();
  int report();

  // shared helpers
  int own_syndrome_weight(const qld::Code& code, const std::vector<uint8_t>& bits) const;
  int out_cols(const Job& job) const;
  bool is_latency(int queue) const;
  uint32_t llr_word(int table) const;
  uint32_t random_word();

  const Options& options_;
  VerilatedContext* context_;
  std::unique_ptr<Vqld_top> top_;
#if VM_TRACE_FST
  std::unique_ptr<VerilatedFstC> trace_;
#endif

  BuildParams build_;
  int limit_ = 0;
  std::vector<qld::Code> codes_;
  std::vector<std::unique_ptr<qld::Encoder>> encoders_;
  std::vector<std::array<int, 8>> tables_;
  std::vector<Job> jobs_;
  qld::Rng timing_rng_;

  std::chrono::steady_clock::time_point start_ = std::chrono::steady_clock::now();
  uint64_t cycle_                              = 0;
  bool in_reset_                               = false;
  bool traffic_                                = false;
  bool fatal_                                  = false;
  int completed_                               = 0;
  size_t next_reset_                           = 0;
  uint64_t last_completion_                    = 0;

  // errors
  int global_errors_ = 0;
  int messages_      = 0;

  // APB
  enum class ApbPhase { IDLE, SETUP, ACCESS };
  ApbPhase apb_phase_ = ApbPhase::IDLE;
  bool apb_pending_   = false;
  bool apb_done_      = false;
  bool apb_write_     = false;
  uint32_t apb_addr_  = 0;
  uint32_t apb_data_  = 0;
  uint32_t apb_strb_  = 0xF;
  ApbResult apb_result_;
  bool polling_         = false;
  uint32_t poll_expect_ = 0;

  // descriptors
  std::array<std::deque<int>, MAX_QUEUES> pending_;
  std::array<std::vector<int>, MAX_QUEUES> accepted_;
  std::array<size_t, MAX_QUEUES> request_ptr_{};
  std::array<size_t, MAX_QUEUES> output_ptr_{};
  std::array<int, MAX_QUEUES> next_seq_{};
  std::array<int, MAX_QUEUES> left_queue_{};
  int desc_job_ = -1;

  // sense requests and beats
  std::vector<Load> loads_;
  std::array<int, 8> last_gen_{};
  int seg_load_    = -1;
  int seg_left_    = 0;
  bool beat_held_  = false;
  bool sreq_ready_ = false;

  // output sink
  int bp_left_          = 0;
  double bp_start_      = 0.0;
  bool seg_open_        = false;
  int seg_queue_        = 0;
  int seg_job_          = 0;
  int seg_len_          = 0;
  bool prev_unfinished_ = false;
  int prev_queue_       = 0;
  int prev_job_         = 0;

  // activity seen
  int busy_max_     = 0;
  size_t loads_max_ = 0;
  int interleaved_  = 0;

  // stability
  bool sreq_held_       = false;
  uint64_t sreq_last_   = 0;
  bool m_held_          = false;
  uint32_t m_user_last_ = 0;
  bool m_last_last_     = false;
  std::array<uint32_t, AXIS_WORDS> m_data_last_{};
};

}  // namespace tb
