// Coverage points of every RTL module

#include <memory>

#include "Vreference.h"
#include "verilated.h"
#include "verilated_cov.h"

// Settle the model once and write its points. The model has no clock, so a
// loop until $finish would never end.
int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vreference> top{new Vreference{context.get(), ""}};
  top->eval();
  top->final();
  context->coveragep()->write();
  return 0;
}
