// =============================================================================
// jm_sim_main.cpp : Verilator main that keeps coverage of failing runs
// =============================================================================

#include "Vtb.h"
#include "verilated.h"

#include <memory>

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    // A failed assertion or $stop ends the run here instead of exiting the
    // process, so that the coverage of the run is still written. The exit
    // code stays 1, as without this setting.
    context->fatalOnError(false);

    const std::unique_ptr<Vtb> top{new Vtb{context.get(), ""}};

    // Run
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }

    top->final();

    // Results
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    context->statsPrintSummary();
    return context->gotError() ? 1 : 0;
}
