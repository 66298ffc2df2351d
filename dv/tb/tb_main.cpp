#include <memory>

#include "Vtb_eel_core.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);

  // an assertion error ends the run through $stop unless +verilator+error+limit
  // is raised, and either way the final block of the testbench prints TB FAIL
  context->fatalOnError(false);

  const std::unique_ptr<Vtb_eel_core> top{new Vtb_eel_core{context.get()}};

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();

  // below +verilator+error+limit an error report leaves gotError clear
  return context->gotError() || context->errorCount() > 0 ? 1 : 0;
}
