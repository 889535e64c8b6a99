// Simulation loop of the coverage build
#include <memory>

#include "Vhek_tb.h"
#include "verilated.h"

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    // A failing test ends the run instead of aborting it, so its coverage is still
    // written. The exit code still reports the failure.
    context->fatalOnError(false);

    const std::unique_ptr<Vhek_tb> top{new Vhek_tb{context.get(), ""}};
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }

    top->final();
    context->coveragep()->write();
    return context->gotError() ? 1 : 0;
}
