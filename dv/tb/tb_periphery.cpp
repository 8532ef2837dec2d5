// =============================================================================
// tb_periphery.cpp : register fields, error responses, interrupts, reset
// =============================================================================

#include <cstdio>
#include <vector>

#include "tb_bench.h"

namespace tb {

namespace {

struct Pattern {
  uint32_t addr;
  std::vector<uint32_t> values;
  const char* name;
};

}  // namespace

// -----------------------------------------------------------------------------
// Directed register checks before traffic
// -----------------------------------------------------------------------------
void Bench::check_periphery() {
  const uint32_t queues      = static_cast<uint32_t>(build_.num_queues);
  const uint32_t arith_field = (1u << (build_.msg_w - 1)) - 1;
  const uint32_t arith_mask  = arith_field | (arith_field << 8);
  const uint32_t code1       = CODE_REG_STRIDE;

  // reset values
  const struct {
    uint32_t addr;
    uint32_t value;
    const char* name;
  } resets[] = {{REG_ERR_STATUS, 0, "ERR_STATUS"},
                {REG_IRQ_ENABLE, 0, "IRQ_ENABLE"},
                {REG_STRAY_COUNT, 0, "STRAY_COUNT"},
                {REG_ABORT, 0, "ABORT"},
                {REG_ABORT_STATUS, 0, "ABORT_STATUS"},
                {REG_STALL_PASSES, 0, "STALL_PASSES"},
                {REG_LOAD_TIMEOUT, LOAD_TIMEOUT_RESET, "LOAD_TIMEOUT"},
                {REG_QUANTUM, QUANTUM_RESET, "QUANTUM"},
                {REG_SHARE_LIMIT, SHARE_LIMIT_RESET, "SHARE_LIMIT"},
                {REG_SHARE_GRACE, SHARE_GRACE_RESET, "SHARE_GRACE"},
                {REG_BUCKET_RATE, 0, "BUCKET_RATE"},
                {REG_BUCKET_DEPTH, 0, "BUCKET_DEPTH"},
                {REG_BUCKET_LEVEL, 0, "BUCKET_LEVEL"},
                {REG_SCHED_CTRL, 1, "SCHED_CTRL"},
                {REG_SCHED_STATUS, 1, "SCHED_STATUS"},
                {REG_PERF_CTRL, 0, "PERF_CTRL"},
                {REG_PERF_HELD, 0, "PERF_HELD"},
                {REG_PERF_FORGIVEN, 0, "PERF_FORGIVEN"},
                {REG_CODE_CTRL + code1, 0, "CODE_CTRL of code slot 1"}};
  for (const auto& reg : resets) expect_reg(reg.addr, reg.value, reg.name);
  if (top_->irq_o) fail(nullptr, "irq_o high after reset");

  // every field written and read back
  const std::vector<Pattern> patterns = {
      {REG_QUANTUM, {0xFFFF, 0x5A5A, 0xA5A5, 0x0001}, "QUANTUM"},
      {REG_BUCKET_RATE, {0xFFFF, 0x5A5A, 0xA5A5, 0}, "BUCKET_RATE"},
      {REG_SHARE_LIMIT, {0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0, SHARE_LIMIT_RESET}, "SHARE_LIMIT"},
      {REG_SHARE_GRACE, {0xFFFFF, 0x5A5A5, 0xA5A5A, 0, SHARE_GRACE_RESET}, "SHARE_GRACE"},
      {REG_STALL_PASSES, {0xFF, 0x5A, 0xA5, 0}, "STALL_PASSES"},
      {REG_LOAD_TIMEOUT, {0xFFFFF, 0x5A5A5, 0xA5A5A, 1}, "LOAD_TIMEOUT"},
      {REG_IRQ_ENABLE, {ERR_ALL, 0x0A, 0x15, 0}, "IRQ_ENABLE"},
      {REG_QUEUE_CFG, {0xFF03, 0x5A02, 0xA501, 0x0100}, "QUEUE_CFG"},
      {REG_QUEUE_CFG + 4 * (queues - 1), {0xFF03, 0x5A02, 0xA501, 0x0100}, "last QUEUE_CFG"},
      {REG_LLR_TABLE, {0xFFFF7777, 0x88880000, 0x9ABC0123, LLR_RESET_VALUE}, "LLR_TABLE 0"},
      {REG_LLR_TABLE + 4 * (LLR_TABLES - 1), {0xFFFF7777, 0x9ABC0123, LLR_RESET_VALUE},
       "LLR_TABLE 7"},
      {REG_CODE_GEOM + code1, {0x00FFFF1F, 0x005A5A0A, 0x00A5A515, 0}, "CODE_GEOM"},
      {REG_CODE_SLOTS + code1,
       {static_cast<uint32_t>(MAX_CODE_SLOTS) | (4u << 16), 1, 0x00020090, 0x000100AA},
       "CODE_SLOTS"},
      {REG_CODE_ARITH + code1, {arith_mask, 0x0101 & arith_mask, 0x0202 & arith_mask, 0},
       "CODE_ARITH"},
      {REG_CODE_CTRL + code1, {0x2, 0}, "CODE_CTRL"},
  };
  for (const Pattern& pattern : patterns) {
    for (uint32_t value : pattern.values) {
      write_reg(pattern.addr, value);
      expect_reg(pattern.addr, value, pattern.name);
    }
  }

  // bits outside the fields read as 0
  const struct {
    uint32_t addr;
    uint32_t value;
    const char* name;
  } widths[] = {{REG_QUANTUM, 0xFFFF, "QUANTUM"},
                {REG_BUCKET_RATE, 0xFFFF, "BUCKET_RATE"},
                {REG_SHARE_GRACE, 0xFFFFF, "SHARE_GRACE"},
                {REG_STALL_PASSES, 0xFF, "STALL_PASSES"},
                {REG_LOAD_TIMEOUT, 0xFFFFF, "LOAD_TIMEOUT"},
                {REG_IRQ_ENABLE, ERR_ALL, "IRQ_ENABLE"},
                {REG_QUEUE_CFG, 0xFF03, "QUEUE_CFG"},
                {REG_CODE_GEOM + code1, 0x00FFFF1F, "CODE_GEOM"},
                {REG_CODE_ARITH + code1, arith_mask, "CODE_ARITH"},
                {REG_CODE_CTRL + code1, 0x3, "CODE_CTRL"}};
  for (const auto& reg : widths) {
    write_reg(reg.addr, 0xFFFFFFFF);
    expect_reg(reg.addr, reg.value, reg.name);
    write_reg(reg.addr, reg.addr == REG_QUEUE_CFG ? QUEUE_CFG_RESET : 0);
  }
  write_reg(REG_QUANTUM, QUANTUM_RESET);
  write_reg(REG_SHARE_GRACE, SHARE_GRACE_RESET);

  // reserve bit, its status follows at once while every context is free
  for (uint32_t value : {0xFFFFFFFEu, 0xFFFFFFFFu, 0u, 1u}) {
    write_reg(REG_SCHED_CTRL, value);
    expect_reg(REG_SCHED_CTRL, value & 1, "SCHED_CTRL");
    expect_reg(REG_SCHED_STATUS, value & 1, "SCHED_STATUS with every context free");
  }

  // a depth write fills the bucket
  for (uint32_t depth : {0xFFFFu, 0x0123u, 0u}) {
    write_reg(REG_BUCKET_DEPTH, depth);
    expect_reg(REG_BUCKET_DEPTH, depth, "BUCKET_DEPTH");
    expect_reg(REG_BUCKET_LEVEL, depth, "BUCKET_LEVEL after a BUCKET_DEPTH write");
  }

  // lane bit 31 reads 0, the slot is stored by the write of word 4
  const uint32_t last_slot =
      REG_CODE_TABLE + CODE_TABLE_STRIDE + SLOT_STRIDE * (MAX_CODE_SLOTS - 1);
  const uint32_t lanes[][4] = {{0xFFFFFFFF, 0x2AAAAAAA, 0x55555555, 0x00000001},
                               {0x12345678, 0x7FFFFFFF, 0x00000000, 0x40000000}};
  const uint32_t headers[] = {0x3FF, 0x1A5};
  for (int set = 0; set < 2; ++set) {
    for (int w = 0; w < 4; ++w) write_reg(last_slot + 4 * w, lanes[set][w]);
    write_reg(last_slot + 16, headers[set]);
    for (int w = 0; w < 4; ++w) {
      expect_reg(last_slot + 4 * w, lanes[set][w] & 0x7FFFFFFF, "CODE_TABLE lane word");
    }
    expect_reg(last_slot + 16, headers[set], "CODE_TABLE slot header");
  }

  // refused writes change nothing
  auto refuse = [this](uint32_t addr, uint32_t data, uint32_t strb, const char* what) {
    const uint32_t before = read_reg(addr);
    write_reg(addr, data, true, strb);
    expect_reg(addr, before, what);
  };
  refuse(REG_QUEUE_CFG, 0x0003, 0xF, "QUEUE_CFG after a weight-0 write");
  refuse(REG_CODE_SLOTS + code1, 0, 0xF, "CODE_SLOTS after a write of 0 slots");
  refuse(REG_CODE_SLOTS + code1, MAX_CODE_SLOTS + 1, 0xF, "CODE_SLOTS after a write of 297");
  refuse(REG_CODE_SLOTS + code1, 10 | (5u << 16), 0xF, "CODE_SLOTS after a write of hold 5");
  const uint32_t strobed[] = {REG_QUANTUM,      REG_STALL_PASSES,      REG_LOAD_TIMEOUT,
                              REG_IRQ_ENABLE,   REG_QUEUE_CFG,         REG_LLR_TABLE,
                              REG_BUCKET_DEPTH, REG_CODE_GEOM + code1, REG_CODE_CTRL + code1,
                              REG_SHARE_LIMIT,  REG_SHARE_GRACE};
  const uint32_t strobes[] = {0x0, 0x1, 0x7, 0xE};
  for (uint32_t addr : strobed) {
    for (uint32_t strb : strobes) refuse(addr, 0x00000101, strb, "register after a partial write");
  }
  write_reg(REG_ABORT, 0, true, 0x1);
  write_reg(REG_ERR_STATUS, ERR_ALL, true, 0x3);
  if (build_.num_queues < MAX_QUEUES) {
    write_reg(REG_ABORT, queues, true);
    write_reg(REG_ABORT, MAX_QUEUES - 1, true);
  }

  // an abort of an idle queue leaves nothing pending
  write_reg(REG_ABORT, queues - 1);
  expect_reg(REG_ABORT_STATUS, 0, "ABORT_STATUS after aborting an idle queue");

  // an enabled code slot refuses every configuration write
  write_reg(REG_CODE_GEOM + code1, 0x00000201);
  write_reg(REG_CODE_SLOTS + code1, 1);
  write_reg(REG_CODE_ARITH + code1, 0x0101 & arith_mask);
  write_reg(REG_CODE_CTRL + code1, 1);
  refuse(REG_CODE_GEOM + code1, 0x00000302, 0xF, "CODE_GEOM of an enabled slot");
  refuse(REG_CODE_SLOTS + code1, 2, 0xF, "CODE_SLOTS of an enabled slot");
  refuse(REG_CODE_ARITH + code1, 0, 0xF, "CODE_ARITH of an enabled slot");
  refuse(last_slot + 16, 0x001, 0xF, "CODE_TABLE of an enabled slot");
  write_reg(REG_CODE_CTRL + code1, 0);
  expect_reg(REG_CODE_CTRL + code1, 0, "CODE_CTRL after disabling an idle slot");

  // unmapped and misaligned addresses read 0 with PSLVERR
  for (uint32_t addr : {0x001Cu, 0x0050u, 0x082Cu, 0x0001u, 0x0022u, 0x0310u + CODE_REG_STRIDE,
                        REG_CODE_TABLE + SLOT_STRIDE * MAX_CODE_SLOTS,
                        REG_CODE_TABLE + SLOT_STRIDE * 3 + 4 * 5,
                        REG_CODE_TABLE + 2 * CODE_TABLE_STRIDE}) {
    const ApbResult result = apb(false, addr, 0);
    if (!result.error || result.rdata != 0) {
      char text[96];
      std::snprintf(text, sizeof text, "read of 0x%04x: pslverr %d, data 0x%08x, expected 1 and 0",
                    addr, result.error, result.rdata);
      fail(nullptr, text);
    }
  }
  write_reg(0x0050, 1, true);
  write_reg(0x0026, 1, true);

  // read-only registers refuse writes
  for (uint32_t addr : {REG_ID, REG_BUILD, REG_CTX_BUSY, REG_STRAY_COUNT, REG_BUCKET_LEVEL,
                        REG_SCHED_STATUS, REG_ABORT_STATUS, REG_QUEUE_LEVEL, REG_PERF_CYCLES,
                        REG_PERF_HELD, REG_PERF_FORGIVEN, REG_PERF_CHARGED,
                        REG_QUEUE_DEFICIT}) {
    refuse(addr, 0x00000001, 0xF, "read-only register after a write");
  }

  // Interrupts, from a stray beat and a descriptor for a missing queue. irq_o
  // is checked in the cycle after each write completes, when it must already
  // follow the new register values.
  auto settle = [this](const char* what, bool high) {
    if ((top_->irq_o != 0) != high) {
      fail(nullptr, std::string("irq_o ") + (high ? "low " : "high ") + what);
    }
  };
  // The drop of a stray beat is not tied to the cycle of its transfer, so the
  // registers are read a few cycles later.
  StrayBeat stray;
  stray.id = static_cast<uint16_t>(fault_rng_.below(65536));
  strays_.push_back(stray);
  for (int i = 0; i < 64 && !strays_.empty() && !stopped(); ++i) tick();
  for (int i = 0; i < STRAY_SETTLE; ++i) tick();
  expect_reg(REG_ERR_STATUS, ERR_STRAY, "ERR_STATUS after a stray beat");
  expect_reg(REG_STRAY_COUNT, 1, "STRAY_COUNT after a stray beat");
  settle("with IRQ_ENABLE 0", false);
  write_reg(REG_IRQ_ENABLE, ERR_STRAY);
  settle("with the stray bit enabled and set", true);
  write_reg(REG_ERR_STATUS, ERR_ALL & ~ERR_STRAY);
  write_reg(REG_ERR_STATUS, 0);
  expect_reg(REG_ERR_STATUS, ERR_STRAY, "ERR_STATUS after writing zeros to its bit");
  write_reg(REG_IRQ_ENABLE, ERR_ALL & ~ERR_STRAY);
  settle("with the stray bit masked", false);
  write_reg(REG_IRQ_ENABLE, ERR_ALL);
  settle("with every bit enabled", true);
  write_reg(REG_ERR_STATUS, ERR_STRAY);
  expect_reg(REG_ERR_STATUS, 0, "ERR_STATUS after clearing");
  settle("after ERR_STATUS was cleared", false);
  expect_reg(REG_STRAY_COUNT, 1, "STRAY_COUNT after clearing ERR_STATUS");
  if (build_.num_queues < MAX_QUEUES) {
    present_phantom();
    for (int i = 0; i < 64 && desc_job_ == PHANTOM_JOB && !stopped(); ++i) tick();
    expect_reg(REG_ERR_STATUS, ERR_QUEUE, "ERR_STATUS after a descriptor for a missing queue");
    settle("after a descriptor for a missing queue", true);
    write_reg(REG_ERR_STATUS, ERR_QUEUE);
    settle("after ERR_STATUS.QUEUE was cleared", false);
  }

  // reset alone, with registers away from their reset values
  write_reg(REG_QUANTUM, 0x1234);
  write_reg(REG_SHARE_LIMIT, 0x01230456);
  write_reg(REG_SHARE_GRACE, 0x789);
  write_reg(REG_STALL_PASSES, 7);
  write_reg(REG_LOAD_TIMEOUT, 100);
  write_reg(REG_QUEUE_CFG, 0x0503);
  write_reg(REG_LLR_TABLE, 0x9ABC0123);
  write_reg(REG_CODE_CTRL + code1, 0x2);
  write_reg(REG_BUCKET_DEPTH, 0x40);
  strays_.push_back(stray);
  for (int i = 0; i < 64 && !strays_.empty() && !stopped(); ++i) tick();
  first_cycle_accesses();

  for (const auto& reg : resets) {
    if (reg.addr == REG_ERR_STATUS || reg.addr == REG_STRAY_COUNT) continue;
    expect_reg(reg.addr, reg.value, reg.name);
  }
  expect_reg(REG_QUEUE_CFG, QUEUE_CFG_RESET, "QUEUE_CFG after reset");
  expect_reg(REG_LLR_TABLE, LLR_RESET_VALUE, "LLR_TABLE after reset");
  expect_reg(REG_CTX_BUSY, 0, "CTX_BUSY after reset");
  expect_reg(REG_QUEUE_LEVEL, 0, "QUEUE_LEVEL after reset");
  expect_reg(REG_ERR_STATUS, err_expect_, "ERR_STATUS after the first cycle after reset");
  expect_reg(REG_STRAY_COUNT, static_cast<uint32_t>(stray_sent_), "STRAY_COUNT after reset");
  if (top_->irq_o) fail(nullptr, "irq_o high after reset with IRQ_ENABLE 0");
  write_reg(REG_ERR_STATUS, ERR_ALL);
  err_expect_ = 0;
}

// An APB setup, a stray sense beat and, where the build has a missing queue,
// a descriptor for it all arrive in the first cycle after reset. The beat and
// the descriptor must be taken in that cycle.
void Bench::first_cycle_accesses() {
  reset();
  StrayBeat stray;
  stray.id  = static_cast<uint16_t>(fault_rng_.below(65536));
  stray.gen = static_cast<int>(fault_rng_.below(16));
  strays_.push_back(stray);
  if (build_.num_queues < MAX_QUEUES) present_phantom();
  apb_write_   = false;
  apb_addr_    = REG_ID;
  apb_data_    = 0;
  apb_strb_    = 0xF;
  apb_result_  = ApbResult{};
  apb_pending_ = true;
  apb_done_    = false;
  tick();
  if (!strays_.empty()) fail(nullptr, "sense beat not taken in the first cycle after reset");
  if (desc_job_ == PHANTOM_JOB) {
    fail(nullptr, "descriptor not taken in the first cycle after reset");
  }
  while (!apb_done_ && !stopped()) tick();
  if (apb_result_.error || apb_result_.rdata != ID_VALUE || apb_result_.waits != 0) {
    fail(nullptr, "ID read in the first cycle after reset failed");
  }
  for (int i = 0; i < 64 && (!strays_.empty() || desc_job_ == PHANTOM_JOB) && !stopped(); ++i) {
    tick();
  }
}

}  // namespace tb
