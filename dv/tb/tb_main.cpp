#include <memory>

#include "Vtb_eel_core.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);

  // an assertion error ends the run through $stop, and the final block of the
  // testbench still prints the TB FAIL line
  context->fatalOnError(false);

  const std::unique_ptr<Vtb_eel_core> top{new Vtb_eel_core{context.get()}};

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();

  return context->gotError() ? 1 : 0;
}
