// =============================================================================
// tb_cnu.cpp : simulation loop and exit status of the qld_cnu testbench
// =============================================================================

#include <cstdio>
#include <memory>

#include "Vtb_cnu.h"
#include "Vtb_cnu__Dpi.h"
#include "verilated.h"

namespace {
bool g_reported = false;
int g_passed = 0;
int g_failed = 0;
}  // namespace

void cnu_report(int passed, int failed) {
  g_reported = true;
  g_passed = passed;
  g_failed = failed;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_cnu>(context.get());

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif

  // The totals come last, after the simulator's own messages
  if (!g_reported) {
    std::printf("cnu: benches did not finish\n");
    return 1;
  }
  std::printf("cnu: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
