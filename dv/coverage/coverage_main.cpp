// ============================================================================
// coverage_main.cpp : simulation loop that keeps coverage of failing tests
// ============================================================================

#include <memory>

#include "verilated.h"
#include "Vtop.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);

  // An error ends the run through $finish rather than exit(), so that the
  // final blocks run and the coverage of a failing test is still written.
  context->fatalOnError(false);

  const std::unique_ptr<Vtop> top{new Vtop{context.get(), ""}};

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }

  const bool finished = context->gotFinish();
  if (!finished) VL_PRINTF("%%Error: simulation ended without $finish\n");

  top->final();
  context->coveragep()->write();
  context->statsPrintSummary();

  return (context->gotError() || !finished) ? 1 : 0;
}
