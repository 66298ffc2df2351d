#include <memory>
#include <string>

#include "Vtb_eel_core.h"
#include "verilated.h"
#include "verilated_cov.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);

  // same as the plain testbench main: the final block prints TB FAIL
  context->fatalOnError(false);

  const std::unique_ptr<Vtb_eel_core> top{new Vtb_eel_core{context.get()}};

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();

  // the runner starts every run in the same folder, so the data file is
  // placed next to the run's own commit log to keep runs apart
  const std::string log_arg = context->commandArgsPlusMatch("log=");
  const std::string prefix = "+log=";
  std::string data_file = context->coverageFilename();
  if (log_arg.size() > prefix.size()) data_file = log_arg.substr(prefix.size()) + ".cov.dat";
  context->coveragep()->write(data_file);

  // below +verilator+error+limit an error report leaves gotError clear
  return context->gotError() || context->errorCount() > 0 ? 1 : 0;
}
