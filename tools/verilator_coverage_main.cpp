// =============================================================================
// verilator_coverage_main.cpp: suite main that saves coverage before final
// =============================================================================

#include "verilated.h"
#include "verilated_cov.h"

#include <memory>

// HD_MODEL names the model's class, and its header has the same name
#define HD_STRING(text) #text
#define HD_HEADER(model) HD_STRING(model.h)
#include HD_HEADER(HD_MODEL)

int main(int argc, char** argv, char**) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    const std::unique_ptr<HD_MODEL> top{new HD_MODEL{context.get(), ""}};

    // Run to $finish
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }

    // The final call of a prebuilt part's wrapper deletes the part's model,
    // which holds its counters, so the counts are written first.
    context->coveragep()->write();
    top->final();
    context->statsPrintSummary();
    return 0;
}
