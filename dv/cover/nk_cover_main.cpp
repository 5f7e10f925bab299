// ============================================================================
// nk_cover_main.cpp : simulation loop of the instrumented cluster testbench
// ============================================================================

#include <memory>

#include "Vnk_tb_top.h"
#include "verilated.h"

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);
    const std::unique_ptr<Vnk_tb_top> top{new Vnk_tb_top{context.get(), ""}};

    // run until $finish or no event is left
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }

    // The final block of each hierarchical tile deletes the tile's model and
    // its coverage counters with it, so the counts are written before final.
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    top->final();
    context->statsPrintSummary();
    return 0;
}
