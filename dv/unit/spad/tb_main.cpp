#include <cstdint>
#include <memory>

#include "Vtb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);
    const std::unique_ptr<Vtb> top{new Vtb{context.get()}};

    // reset held for four cycles, released on a falling edge
    constexpr uint64_t reset_edges = 8;
    top->clk = 0;
    top->rst_n = 1;
    top->eval();

    // lowered after the first evaluation, so that the asynchronous flops see an edge
    top->rst_n = 0;
    top->eval();
    for (uint64_t edge = 1; !context->gotFinish(); ++edge) {
        context->timeInc(1);
        top->clk = !top->clk;
        if (edge == reset_edges) {
            top->rst_n = 1;
        }
        top->eval();
    }
    top->final();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    return context->gotError() ? 1 : 0;
}
