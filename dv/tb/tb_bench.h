// =============================================================================
// tb_bench.h : top-level harness for qld_top
// =============================================================================

#pragma once

#include <array>
#include <chrono>
#include <cstdint>
#include <deque>
#include <functional>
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
constexpr uint32_t REG_QUANTUM       = 0x0020;
constexpr uint32_t REG_BUCKET_RATE   = 0x0024;
constexpr uint32_t REG_BUCKET_DEPTH  = 0x0028;
constexpr uint32_t REG_BUCKET_LEVEL  = 0x002C;
constexpr uint32_t REG_ERR_STATUS    = 0x0010;
constexpr uint32_t REG_IRQ_ENABLE    = 0x0014;
constexpr uint32_t REG_STRAY_COUNT   = 0x0018;
constexpr uint32_t REG_STALL_PASSES  = 0x0030;
constexpr uint32_t REG_LOAD_TIMEOUT  = 0x0034;
constexpr uint32_t REG_SCHED_CTRL    = 0x0038;
constexpr uint32_t REG_SCHED_STATUS  = 0x003C;
constexpr uint32_t REG_ABORT         = 0x0040;
constexpr uint32_t REG_ABORT_STATUS  = 0x0044;
constexpr uint32_t REG_SHARE_LIMIT   = 0x0048;
constexpr uint32_t REG_SHARE_GRACE   = 0x004C;
constexpr uint32_t REG_PERF_CTRL     = 0x0800;
constexpr uint32_t REG_PERF_CYCLES   = 0x0804;
constexpr uint32_t REG_PERF_HELD     = 0x0824;
constexpr uint32_t REG_PERF_FORGIVEN = 0x0828;
constexpr uint32_t REG_PERF_CHARGED  = 0x0840;
constexpr uint32_t REG_QUEUE_DEFICIT = 0x0880;
constexpr uint32_t REG_QUEUE_CFG     = 0x0100;
constexpr uint32_t REG_QUEUE_LEVEL   = 0x0140;
constexpr uint32_t REG_LLR_TABLE     = 0x0200;
constexpr uint32_t REG_CODE_CTRL     = 0x0300;
constexpr uint32_t REG_CODE_GEOM     = 0x0304;
constexpr uint32_t REG_CODE_SLOTS    = 0x0308;
constexpr uint32_t REG_CODE_ARITH    = 0x030C;
constexpr uint32_t CODE_REG_STRIDE   = 0x20;
constexpr uint32_t REG_CODE_TABLE    = 0x4000;
constexpr uint32_t CODE_TABLE_STRIDE = 0x4000;
constexpr uint32_t CODE_HOLD_SHIFT   = 16;
constexpr uint32_t SLOT_STRIDE       = 0x20;
constexpr uint32_t ID_VALUE          = 0x514C4401;
constexpr uint32_t LLR_RESET_VALUE   = 0xFFFF1111;
constexpr uint32_t QUEUE_CFG_RESET   = 0x00000100;
constexpr uint32_t QUANTUM_RESET     = 8;
constexpr uint32_t SHARE_LIMIT_RESET = 640u | (1280u << 16);
constexpr uint32_t SHARE_GRACE_RESET = 2048;

constexpr int MAX_QUEUES   = 16;
constexpr int QUEUE_DEPTH  = 8;
constexpr int SEG_BEATS    = 16;
constexpr int AXIS_BITS    = 256;
constexpr int AXIS_WORDS   = AXIS_BITS / 32;
constexpr int STATUS_BITS  = 73;
constexpr int LLR_TABLES   = 8;
constexpr int SENSE_MIX    = -1;
constexpr int NO_JOB       = -1;
constexpr int PHANTOM_JOB  = -2;
constexpr int REASON_NONE    = 0;
constexpr int REASON_DESC    = 1;
constexpr int REASON_INPUT   = 2;
constexpr int REASON_TIMEOUT = 3;
constexpr int REASON_ABORT   = 4;
constexpr int APB_TIMEOUT  = 256;
constexpr int RESET_CYCLES = 8;
constexpr int DRAIN_CYCLES = 2000;
constexpr int PERF_WORDS   = 8;
constexpr int PERF_SNAPSHOT = 1;

// ERR_STATUS and IRQ_ENABLE bits
constexpr uint32_t ERR_STRAY   = 1u << 0;
constexpr uint32_t ERR_INPUT   = 1u << 1;
constexpr uint32_t ERR_TIMEOUT = 1u << 2;
constexpr uint32_t ERR_DESC    = 1u << 3;
constexpr uint32_t ERR_QUEUE   = 1u << 4;
constexpr uint32_t ERR_ALL     = 0x1F;

constexpr uint32_t LOAD_TIMEOUT_RESET = 65536;
constexpr uint32_t CODE_IN_USE        = 1u << 8;
constexpr int MAX_CODE_SLOTS          = 296;

// Cycles a queue's descriptors stay held back after an abort or enable write,
// and after a record leaves before its code slot counts as idle
constexpr uint64_t HOLD_SLACK  = 8;
constexpr uint64_t ABORT_AIM_WAIT = 5000;
constexpr int STRAY_SETTLE        = 16;
constexpr uint64_t RELEASE_SLACK = 64;

// Stale beats replayed after a job's record, at most
constexpr int STALE_BEATS = 3;

// Latency admission: how long a bulk descriptor may wait while latency jobs
// hold every shared context, and the request delay allowed at admission
constexpr uint64_t ADMIT_WAIT_LIMIT = 300;
constexpr uint64_t ADMIT_SLACK      = 32;

// Directed full-queue case
constexpr int FULL_HOLD_CYCLES = 200;
constexpr int FULL_OTHERS      = 8;

// Cycles an APB write that takes a counter snapshot may wait behind another
// background access
constexpr uint64_t SNAPSHOT_SLACK = 16;

// Directed latency cases: cycles from a latency job's first beat to the first
// pick that may take its chase
constexpr uint64_t BOUNDARY_SLACK = 8;

// Reserve toggle: SCHED_STATUS poll period, and BUCKET_LEVEL retry period
// while a latency job waits for a pass of tokens
constexpr uint64_t STATUS_POLL  = 32;
constexpr uint64_t TOKENS_RETRY = 64;

// Bucket rewrites: BUCKET_LEVEL poll period, and the cycles the harness may
// take to release a latency job once the bucket holds a pass, beyond the
// release gap (a retry period and the background accesses queued before it)
constexpr uint64_t LEVEL_POLL     = 256;
constexpr uint64_t RELEASE_DELAY  = TOKENS_RETRY + 192;

// Targets of the requirements
constexpr double TARGET_ISSUE_TWO = 0.90;
constexpr double TARGET_ISSUE_ONE = 144.0 / 158.0;
constexpr double TARGET_SHARE     = 0.10;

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

  // per-queue stimulus, empty when not given
  std::vector<double> queue_rber;
  std::vector<int> queue_cap;
  std::vector<double> queue_gap;
  std::vector<int> queue_jobs;

  // scheduling registers, -1 leaves the reset value
  int quantum      = -1;
  int bucket_rate  = -1;
  int bucket_depth = -1;

  // latency jobs one at a time, each released this many cycles after the last
  int latency_gap_min = 0;
  int latency_gap_max = 0;

  // directed cases and measurements
  int full_queue         = -1;
  bool perf              = false;
  uint64_t share_window  = 0;
  bool exact_charge      = false;
  bool latency_target    = false;
  std::string name       = "run";

  // contract checks: sense faults, aborts, bad descriptors, periphery
  int stall_passes          = -1;
  int load_timeout          = -1;
  uint32_t faults           = 0;
  double fault_rate         = 0.0;
  double stale              = 0.0;
  int stale_after_reset     = 0;
  bool retry                = false;
  int aborts                = 0;
  int abort_gap_min         = 300;
  int abort_gap_max         = 3000;
  int disabled_queue        = -1;
  int bad_queue             = 0;
  int llr_rewrites          = 0;
  int code_churn            = 0;
  bool periphery            = false;
  int irq_enable            = -1;

  // scheduling scenarios, traces and asserted targets
  bool share_trace        = false;
  bool assert_targets     = false;
  int pause_beat          = -1;
  uint64_t pause_cycles   = 0;
  bool latency_interleave = false;
  int latency_phase_step  = 0;
  bool latency_boundary   = false;
  std::vector<int> queue_sense;

  // reserve control, share assertion and latency release
  int reserve             = -1;
  uint64_t reserve_toggle = 0;
  int share_min_weight    = 1;
  int latency_sweep_step  = 0;
  int latency_sweep_span  = 0;
  bool latency_tokens     = false;

  // closed loop, class changes and the share rules' registers
  int closed_loop          = -1;
  struct ClassChange {
    uint64_t cycle = 0;
    int queue      = 0;
    int weight     = 1;
    bool latency   = false;
  };
  std::vector<ClassChange> class_changes;
  bool share_bulk_only     = false;
  bool share_report        = false;
  int credit_limit         = -1;
  int debt_limit           = -1;
  int share_grace          = -1;

  // latency jobs submitted on the status beat of the one before, offsets
  // stepping from loop_low to loop_high cycles
  bool latency_loop = false;
  int loop_low      = 0;
  int loop_high     = 0;

  // token bucket rewritten in mid-traffic, -1 leaves a register as it is
  struct BucketChange {
    uint64_t cycle    = 0;
    int rate          = -1;
    int depth         = -1;
    bool with_latency = false;
  };
  std::vector<BucketChange> bucket_changes;

  // admission waits: queues held back to a cycle of traffic, descriptors
  // kept waiting, a queue aborted or disabled, and bucket refills
  bool wait_bound = false;
  std::array<uint64_t, MAX_QUEUES> hold{};
  std::vector<int> keep_waiting;
  int wait_abort     = -1;
  bool wait_disable  = false;
  int wait_disabled  = -1;
  int bucket_refills = 0;
};

bool parse_options(int argc, char** argv, Options& options, std::string& error);
void print_usage();
bool to_long(const std::string& text, long long& value);
bool admit_flag(const std::string& name, Options& options);
bool admit_option(const std::string& name, const std::string& value, Options& options, bool& ok);
bool check_admit_options(const Options& options, std::string& error);
void print_admit_usage();

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
// One beat of a load as the sense source sends it. Faults edit the plan.
struct BeatPlan {
  int plane       = 0;
  int beat        = 0;
  int plane_field = 0;
  int tlast       = -1;
};

enum Fault { FAULT_NONE, FAULT_EARLY_TLAST, FAULT_MISSING_TLAST, FAULT_WRONG_PLANE, FAULT_ORDER,
             FAULT_SILENCE, FAULT_KINDS };

// Where a job stood when its queue was aborted
enum AbortClass { ABORT_FIFO, ABORT_LOADING, ABORT_DECODING, ABORT_HELD, ABORT_STARTED,
                  ABORT_CLASSES };

// Fields of m_axis_tuser_o
struct OutUser {
  int beat    = 0;
  bool status = false;
  int queue   = 0;
  int id      = 0;
};

inline OutUser out_user(uint32_t user) {
  OutUser fields;
  fields.beat   = static_cast<int>(user & 0xFF);
  fields.status = ((user >> 8) & 1) != 0;
  fields.queue  = static_cast<int>((user >> 9) & 0xF);
  fields.id     = static_cast<int>((user >> 13) & 0xFFFF);
  return fields;
}

struct StrayBeat {
  int job     = -1;
  uint16_t id = 0;
  int ctx     = 0;
  int gen     = 0;
  BeatPlan beat;
};

struct Job {
  int index         = 0;
  int queue         = 0;
  uint16_t id       = 0;
  int code_slot     = 0;
  int sense         = 0;
  int llr_tbl       = 0;
  int iter_cap      = 0;
  double rber       = 0.0;
  bool latency      = false;
  bool bad          = false;
  bool arrived_idle = false;
  bool contended    = false;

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
  uint64_t accept_cycle  = 0;
  uint64_t request_cycle = 0;
  uint64_t done_cycle    = 0;
  std::vector<uint8_t> out_bits;

  // contract cases
  bool invalid               = false;
  int bad_reason            = REASON_DESC;
  int fault                 = FAULT_NONE;
  int fault_reason          = REASON_NONE;
  int gen                   = 0;
  int retry_of              = -1;
  uint64_t abort_cycle      = 0;
  int abort_class           = -1;
  uint64_t presented_cycle  = UINT64_MAX;
  std::vector<BeatPlan> leftover;

  // latency loop: first cycle the status beat shows, the job submitted on
  // the status of this one, and the offset it was planned at
  uint64_t status_cycle = UINT64_MAX;
  int loop_before       = -1;
  int loop_planned      = 0;
  bool loop_job         = false;
  bool loop_bucket_ok   = false;
};

// -----------------------------------------------------------------------------
// Agent state
// -----------------------------------------------------------------------------
struct Load {
  int job          = 0;
  int ctx          = 0;
  int gen          = 0;
  int planes       = 1;
  int cols         = 0;
  bool latency     = false;
  size_t next      = 0;
  size_t long_from = SIZE_MAX;
  std::vector<BeatPlan> plan;

  int plane_now() const { return next < plan.size() ? plan[next].plane : planes; }
  int beat_now() const { return next < plan.size() ? plan[next].beat : cols; }
};

struct ApbResult {
  uint32_t rdata = 0;
  bool error     = false;
  int waits      = 0;
  uint64_t cycle = 0;
};

// An APB access made while traffic runs, completed by a callback
struct BackgroundAccess {
  bool write    = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::function<void(const ApbResult&)> done;
};

// Counters of one snapshot, in register order from PERF_CYCLES
struct Snapshot {
  uint64_t cycle = 0;
  bool valid     = false;
  std::array<uint32_t, PERF_WORDS> perf{};
  uint32_t held = 0;
  std::array<uint32_t, MAX_QUEUES> charged{};
  std::array<int32_t, MAX_QUEUES> deficit{};
  uint32_t forgiven = 0;

  // queue configuration rewritten in the window that ends here
  bool config_changed = false;

  // backlog of each queue in the window that ends here
  std::array<bool, MAX_QUEUES> sure_all{};
  std::array<bool, MAX_QUEUES> possible_any{};
};

enum PerfWord { CYCLES, ISSUE, OCC1, OCC1_ISS, OCC2, OCC2_ISS, GRANTED, FORFEIT };

// One backlogged queue in one fair-share window
struct ShareCell {
  uint32_t charged = 0;
  double share     = 0.0;
  double owed      = 0.0;
};

struct ShareWindow {
  uint64_t start    = 0;
  uint64_t cycles   = 0;
  uint32_t slots    = 0;
  uint32_t occ2     = 0;
  uint32_t occ2_iss = 0;
  uint32_t held     = 0;
  bool mixed        = false;
  bool changed      = false;
  uint32_t latency_slots = 0;
  std::array<bool, MAX_QUEUES> backlogged{};
  std::array<ShareCell, MAX_QUEUES> cells{};
};

enum class FullPhase { OFF, FILL, HOLD, OTHERS, RESUME, DONE };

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
                          double rber, qld::Rng& rng) const;
  void check_model(Job& job);
  void reset();
  void reset_in_traffic();
  void pulse_reset();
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

  // background APB accesses
  void service_background(bool poll);
  void run_background();

  // descriptor source
  void drive_desc();
  void sample_desc();
  bool desc_eligible(int queue) const;
  void full_queue_step();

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
  void check_admission();

  // performance counters and targets
  void request_snapshot();
  void snapshot_done(const Snapshot& snapshot);
  void track_backlog();
  void close_window(const Snapshot& from, const Snapshot& to);
  void report_perf();
  void report_share();
  void report_targets();
  void report_waits();
  void report_latency_slots();
  void target_line(const char* text, bool met);

  // reserve control and latency release
  void reserve_step();
  void tokens_step();
  void report_reserve();

  // queue class and weight rewritten in mid-traffic
  void class_change_step();
  bool request_class_ok(int queue, bool latency) const;
  void report_class_changes();

  // token bucket rewritten in mid-traffic
  void bucket_step();
  void check_bucket_level(const ApbResult& result);
  int latency_debt() const;
  bool latency_holds_context() const;
  void report_bucket();

  // latency jobs submitted on the status of the one before
  bool status_presented(const Job& job) const;
  int loop_offset() const;
  int loop_next() const;
  bool loop_due(int queue) const;
  void loop_accepted(Job& job);
  void report_loop();

  // scheduling trace and directed latency cases
  void watch_schedule();
  void trace_window(uint64_t start, uint64_t end);
  void report_schedule();
  bool load_paused(const Load& load);

  // admission waits and bucket refills
  bool wait_scenario() const;
  bool wait_eligible(int queue) const;
  void wait_step();
  void wait_abort_step();
  void wait_heads();
  void wait_withdraw();
  void refill_step();
  void report_admit_wait();

  // reporting
  void fail(Job* job, const std::string& message);
  void dump_outstanding();
  int report();

  // contract cases
  void expect_job(Job& job);
  void plan_load(Load& load, Job& job);
  void send_plan_beat(const qld::SenseFrame* frame, uint16_t id, const BeatPlan& beat, int ctx,
                      int gen, bool last);
  bool stray_still_stale(const StrayBeat& stray) const;
  void contract_step();
  void abort_step();
  void mark_abort(int queue, uint64_t cycle);
  int abort_class(const Job& job) const;
  void poll_abort_status();
  void rewrite_step();
  void churn_step();
  bool code_surely_busy(int slot, uint64_t since) const;
  bool code_surely_idle(int slot) const;
  void retry_job(const Job& job);
  void check_outcome(Job& job, int result, int reason, int iterations, int flips,
                     int syn_weight);
  void check_irq();
  void final_error_checks();
  void report_contract();
  void check_periphery();
  void first_cycle_accesses();
  bool contract_checks() const;
  void present_phantom();

  // shared helpers
  int own_syndrome_weight(const qld::Code& code, const std::vector<uint8_t>& bits) const;
  int out_cols(const Job& job) const;
  bool is_latency(int queue) const;
  double queue_rber(int queue) const;
  int queue_cap(int queue) const;
  double queue_gap(int queue) const;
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
  std::vector<int> code_slots_;
  std::vector<std::unique_ptr<qld::Encoder>> encoders_;
  std::vector<std::array<int, 8>> tables_;
  std::vector<Job> jobs_;
  qld::Rng timing_rng_;
  qld::Rng fault_rng_;

  std::chrono::steady_clock::time_point start_ = std::chrono::steady_clock::now();
  uint64_t cycle_                              = 0;
  bool in_reset_                               = false;
  bool traffic_                                = false;
  bool fatal_                                  = false;
  int completed_                               = 0;
  size_t next_reset_                           = 0;
  uint64_t last_completion_                    = 0;
  uint64_t traffic_start_                      = 0;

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
  uint32_t poll_expect_ = 0;
  std::deque<BackgroundAccess> background_;
  bool background_busy_ = false;

  // descriptors
  std::array<std::deque<int>, MAX_QUEUES> pending_;
  std::array<std::vector<int>, MAX_QUEUES> accepted_;
  std::array<size_t, MAX_QUEUES> request_ptr_{};
  std::array<size_t, MAX_QUEUES> output_ptr_{};
  std::array<int, MAX_QUEUES> next_seq_{};
  std::array<int, MAX_QUEUES> left_queue_{};
  std::array<int, MAX_QUEUES> waiting_{};
  std::array<int, MAX_QUEUES> outstanding_{};
  std::array<uint64_t, MAX_QUEUES> release_{};
  std::array<uint64_t, MAX_QUEUES> enabled_at_{};
  int desc_job_ = -1;

  // directed full-queue case
  FullPhase full_phase_  = FullPhase::OFF;
  uint64_t full_since_   = 0;
  int full_others_       = 0;
  int full_level_reads_  = 0;

  // sense requests and beats
  std::vector<Load> loads_;
  std::array<int, 8> ctx_job_{};
  uint64_t sreq_since_ = 0;
  bool admission_failed_ = false;
  int contested_         = 0;
  int contested_bulk_    = 0;
  uint64_t contested_latency_at_ = 0;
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

  // performance counters
  Snapshot pending_snapshot_;
  Snapshot first_snapshot_;
  Snapshot last_snapshot_;
  int snapshots_          = 0;
  bool snapshot_busy_     = false;
  bool snapshot_error_    = false;
  uint64_t next_snapshot_ = 0;
  std::array<bool, MAX_QUEUES> sure_all_{};
  std::array<bool, MAX_QUEUES> possible_any_{};
  std::vector<ShareWindow> windows_;
  int targets_missed_ = 0;
  bool held_missing_  = false;

  // absence of a backlogged queue from every context, from a job's status
  // beat to the queue's next sense request
  std::array<uint64_t, MAX_QUEUES> absent_since_{};
  std::array<uint64_t, MAX_QUEUES> longest_absence_{};
  std::array<int, MAX_QUEUES> absences_{};

  // wait of each queue's head for a context
  std::array<uint64_t, MAX_QUEUES> last_request_{};
  std::array<uint64_t, MAX_QUEUES> longest_wait_{};
  std::array<int, MAX_QUEUES> longest_wait_job_{};
  std::array<uint64_t, MAX_QUEUES> wait_sum_{};
  std::array<int, MAX_QUEUES> wait_count_{};

  // reserve control bit as last written, and the directed toggle
  enum class ToggleState { OFF, WAIT_BULK, SETTING, POLL, SHOWN };
  bool reserve_bit_           = true;
  uint64_t reserve_set_at_    = 0;
  ToggleState toggle_         = ToggleState::OFF;
  uint64_t toggle_since_      = 0;
  uint64_t top_free_since_    = 0;
  uint64_t status_shown_at_   = 0;
  uint64_t next_status_poll_  = 0;
  bool status_busy_           = false;
  int status_zero_reads_      = 0;
  int status_one_reads_       = 0;
  int bulk_after_set_         = 0;
  int top_bulk_jobs_          = 0;

  // class and weight of each queue as last written, and the class changes
  std::array<bool, MAX_QUEUES> latency_now_{};
  std::array<int, MAX_QUEUES> weight_now_{};
  std::array<bool, MAX_QUEUES> latency_before_{};
  std::array<uint64_t, MAX_QUEUES> class_written_at_{};
  size_t next_change_      = 0;
  bool change_busy_        = false;
  bool config_changed_     = false;
  int changes_done_        = 0;
  int changes_busy_queue_  = 0;
  int changed_requests_    = 0;
  bool forgiven_missing_   = false;

  // Token bucket as last written, one span per rewrite. A span starts at the
  // counter snapshot taken after its writes.
  struct BucketSpan {
    uint64_t written   = 0;
    uint64_t rate_at   = 0;
    int rate           = 0;
    int old_rate       = 0;
    int depth          = 0;
    bool rate_written  = false;
    bool depth_written = false;
    bool latency_busy  = false;
    size_t snapshot    = 0;
  };
  struct BucketSnapshot {
    uint64_t cycle   = 0;
    uint32_t charged = 0;
    bool valid       = false;
  };
  struct LevelRead {
    uint64_t decode = 0;
    int32_t level   = 0;
    bool latency    = false;
  };
  int bucket_rate_now_          = 0;
  int bucket_depth_now_         = 0;
  uint64_t depth_written_at_    = 0;
  bool fill_pending_            = false;
  size_t next_bucket_change_    = 0;
  bool bucket_busy_             = false;
  bool level_busy_              = false;
  uint64_t next_level_poll_     = 0;
  int fills_checked_            = 0;
  std::vector<BucketSpan> bucket_spans_;
  std::vector<BucketSnapshot> bucket_snapshots_;
  std::vector<LevelRead> level_reads_;

  // latency jobs released once the bucket holds a pass
  std::array<bool, MAX_QUEUES> tokens_ok_{};
  bool tokens_busy_ = false;
  int sweep_index_  = 0;

  // scheduling trace, from the harness and a few public RTL registers
  struct QueueTrace {
    uint64_t held    = 0;
    uint64_t loaded  = 0;
    uint64_t slots   = 0;
    uint64_t forfeit = 0;
    int admits       = 0;
    int passes       = 0;
  };
  std::array<QueueTrace, MAX_QUEUES> trace_queue_{};
  std::array<int, 8> watch_job_{};
  std::array<int, 8> watch_passes_{};
  std::array<uint64_t, 8> watch_since_{};
  int watch_rounds_          = 0;
  uint64_t watch_window_     = 0;
  uint64_t last_pass_start_  = 0;

  // directed latency cases
  std::vector<bool> pause_done_;
  int paused_job_            = -1;
  uint64_t pause_end_        = 0;
  uint64_t pause_cycles_     = 0;
  uint64_t pause_issue_      = 0;
  int pauses_                = 0;
  int pause_abandons_        = 0;
  int abandons_              = 0;
  std::array<uint64_t, 8> watch_first_beat_{};
  std::array<int, 8> watch_beats_{};
  std::array<bool, 8> watch_mixed_{};
  int mixed_loads_           = 0;
  int boundary_checked_      = 0;
  int boundary_with_hold_    = 0;
  int phase_index_           = 0;
  std::array<uint64_t, MAX_QUEUES> phase_release_{};

  // latency loop: the newest loop job of any latency queue, and the loop
  // jobs so far
  int loop_last_         = -1;
  int loop_count_        = 0;
  int loop_bucket_reads_ = 0;

  // activity seen
  int busy_max_     = 0;
  size_t loads_max_ = 0;
  int interleaved_  = 0;

  // contract cases
  std::deque<StrayBeat> strays_;
  bool seg_stray_              = false;
  uint64_t stray_sent_         = 0;
  uint32_t err_expect_         = 0;
  uint32_t err_possible_       = 0;
  uint32_t irq_enable_         = 0;
  std::array<bool, MAX_QUEUES> queue_enabled_{};
  std::array<bool, MAX_QUEUES> desc_blocked_{};
  std::array<uint64_t, MAX_QUEUES> unblock_at_{};
  std::array<bool, LLR_TABLES> table_blocked_{};
  std::array<bool, 2> code_blocked_{};
  int phantom_left_            = 0;
  uint64_t phantom_desc_       = 0;
  bool phantom_counted_        = false;
  int phantoms_sent_           = 0;
  uint64_t next_abort_         = 0;
  int aborts_done_             = 0;
  int abort_pick_              = 0;
  uint64_t abort_aim_since_    = 0;
  bool abort_busy_             = false;
  std::array<int, ABORT_CLASSES> abort_classes_{};
  std::array<int, FAULT_KINDS> fault_counts_{};
  int retries_                 = 0;
  int rewrites_done_           = 0;
  int rewrites_mid_load_       = 0;
  bool rewrite_busy_           = false;
  uint64_t next_rewrite_       = 0;
  uint64_t next_abort_poll_    = 0;
  bool irq_failed_             = false;
  int churn_done_              = 0;
  int churn_refused_           = 0;
  int churn_rewritten_         = 0;
  bool churn_busy_             = false;
  int churn_drain_             = -1;
  uint64_t next_churn_         = 0;
  bool disabled_enabled_       = false;
  bool configured_             = false;
  std::array<uint64_t, 2> code_last_record_{};

  // admission waits: the head of each queue and the admissions that passed
  // it over, the queue abort and disabled queue, and the bucket refills
  struct HeadWait {
    int job               = -1;
    bool active           = false;
    bool record_only      = false;
    bool failed           = false;
    uint64_t since        = 0;
    int bulk_passes       = 0;
    int latency_passes    = 0;
    int open_passes       = 0;
    uint64_t open_pending = 0;
    int open_by           = -1;
  };
  struct WaitWorst {
    int passes = 0;
    int heads  = 0;
  };
  enum class AbortState { WAIT_ACCEPT, DISABLING, DUE, WRITTEN, CHECKED };
  enum class RefillState { START, RELEASE, RUN, DONE };
  std::array<HeadWait, MAX_QUEUES> head_wait_{};
  std::array<WaitWorst, MAX_QUEUES> wait_worst_{};
  std::array<size_t, MAX_QUEUES> head_pos_{};
  std::array<size_t, MAX_QUEUES> admit_scan_{};
  std::array<size_t, MAX_QUEUES> record_scan_{};
  uint64_t latency_held_at_    = 0;
  AbortState wait_abort_state_ = AbortState::WAIT_ACCEPT;
  uint64_t wait_abort_due_     = 0;
  uint64_t wait_abort_at_      = 0;
  uint64_t wait_disabled_at_   = 0;
  bool wait_status_read_       = false;
  bool wait_disable_sent_      = false;
  bool wait_disabled_done_     = false;
  bool wait_withdrawn_         = false;
  int withdrawn_               = 0;
  RefillState refill_state_    = RefillState::START;
  bool refill_busy_            = false;
  bool refill_release_         = false;
  int refill_rounds_           = 0;
  uint32_t refill_charged_     = 0;
  int32_t refill_spent_        = 0;
  std::vector<int32_t> refill_levels_;

  // stability
  bool sreq_held_       = false;
  uint64_t sreq_last_   = 0;
  bool m_held_          = false;
  uint32_t m_user_last_ = 0;
  bool m_last_last_     = false;
  std::array<uint32_t, AXIS_WORDS> m_data_last_{};
};

}  // namespace tb
