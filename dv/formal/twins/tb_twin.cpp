// =============================================================================
// tb_twin.cpp : clock and reset for the twin harnesses
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <memory>

#include "verilated.h"
#include TWIN_HEADER

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<TWIN_TOP>(context.get());

  long cycles = 20000;
  if (const char* arg = context->commandArgsPlusMatch("cycles=")) {
    if (arg[0]) cycles = std::atol(arg + 8);
  }

  // Reset, with a falling edge so that the asynchronous resets take effect
  // before the first clock edge
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();
  for (int i = 0; i < 4; ++i) {
    top->clk = !top->clk;
    context->timeInc(5);
    top->eval();
  }
  top->rst_n = 1;

  // Run
  for (long cycle = 0; cycle < cycles && !context->gotFinish(); ++cycle) {
    top->clk = 1;
    context->timeInc(5);
    top->eval();
    top->clk = 0;
    context->timeInc(5);
    top->eval();
  }

  top->final();
  std::printf("twin: %ld cycles\n", cycles);
  return context->gotError() ? 1 : 0;
}
