// Simulation loop of the coverage builds

#include "verilated.h"

// Written by dv/coverage.sh into each build folder, naming the model class
#include "coverage_model.h"

#include <memory>

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    // Let $stop and $fatal end the run as $finish does, so that a failing test
    // still writes its coverage. The exit status still reports the failure.
    context->fatalOnError(false);

    const std::unique_ptr<CoverageModel> model{new CoverageModel{context.get(), ""}};
    while (!context->gotFinish()) {
        model->eval();
        if (!model->eventsPending()) break;
        context->time(model->nextTimeSlot());
    }

    model->final();
    context->coveragep()->write();
    context->statsPrintSummary();
    return context->gotError() ? 1 : 0;
}
