#include <memory>

#include "Vtb.h"
#include "verilated.h"
#include "verilated_cov.h"

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    // An error stops the run at the end of its time step instead of exiting at once, so that a failing
    // test still writes its coverage data and then exits with a non-zero status.
    context->fatalOnError(false);

    const std::unique_ptr<Vtb> top{new Vtb{context.get(), ""}};
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }
    if (!context->gotFinish()) {
        VL_PRINTF("%%Error: no events left before $finish\n");
        context->gotError(true);
    }

    top->final();
    context->coveragep()->write();

    // +verilator+error+limit lets a run go on past its errors without marking it as failed
    return (context->gotError() || context->errorCount() > 0) ? 1 : 0;
}
