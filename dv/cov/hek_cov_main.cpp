// Simulation loop of the coverage builds
#include <memory>

#include "verilated.h"

// the model class of the testbench top, given by the build (Vhek_tb or Vhek_tb2)
#ifndef HEK_COV_TOP
#error "HEK_COV_TOP must name the model class of the testbench top"
#endif
#define HEK_QUOTE(name) #name
#define HEK_HEADER(name) HEK_QUOTE(name.h)
#include HEK_HEADER(HEK_COV_TOP)

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    // A failing test ends the run instead of aborting it, so its coverage is still
    // written. The exit code still reports the failure.
    context->fatalOnError(false);

    const std::unique_ptr<HEK_COV_TOP> top{new HEK_COV_TOP{context.get(), ""}};
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }

    top->final();
    context->coveragep()->write();
    return context->gotError() ? 1 : 0;
}
