// =============================================================================
// qld_sim.cpp : top-level simulation of qld_top against the model
// =============================================================================

#include <cstdio>
#include <memory>

#include "tb_bench.h"

int main(int argc, char** argv) {
  tb::Options options;
  std::string error;
  if (!tb::parse_options(argc, argv, options, error)) {
    std::printf("qld_sim: error: %s\n", error.c_str());
    tb::print_usage();
    std::printf("qld_sim: 0 passed, 0 failed\n");
    return 1;
  }
#if !VM_TRACE_FST
  if (!options.trace.empty()) {
    std::printf("qld_sim: error: --trace-fst needs a build with TB_TRACE=1\n");
    return 1;
  }
#endif

  // Random initial state by default. +verilator+ arguments still override it.
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(options.seed % 0x7FFFFFFF) + 1);
  context->fatalOnError(false);
  context->commandArgs(argc, argv);

  tb::Bench bench(options, context.get());
  const int status = bench.run();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  return status;
}
