#include <memory>

#include "Vtb_tree.h"
#include "verilated.h"

// The final process of each dkt_top wrapper deletes its model, and the model's coverage
// counters with it, so the coverage data is written before the final processes run.
int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vtb_tree> top{new Vtb_tree{context.get(), ""}};

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }

#if VM_COVERAGE
  context->coveragep()->write();
#endif
  top->final();
  context->statsPrintSummary();
  return 0;
}
