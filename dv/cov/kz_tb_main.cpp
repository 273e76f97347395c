// Simulation loop of the network testbench in Verilator

#include <memory>

#include "Vtb_network.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vtb_network> top{new Vtb_network{context.get(), ""}};

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }

  // The router libraries free their models, and with them the coverage counters, in their
  // final blocks, so the counts are written first.
  context->coveragep()->write();
  top->final();
  context->statsPrintSummary();
  return 0;
}
