#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_sfu.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "jm_sfu_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef TB_LANES
#error "TB_LANES must be defined"
#endif

namespace {

constexpr int lanes = TB_LANES;
constexpr uint32_t function_count = 8;

const char* const function_names[function_count] = {"none", "exp",  "tanh",  "sigmoid",
                                                     "gelu", "silu", "recip", "rsqrt"};

struct Entry {
    bool valid = false;
    uint32_t fn = 0;
    uint32_t arg = 0;
    uint32_t expected = 0;
};

uint32_t bits_of(float value) {
    uint32_t bits = 0;
    std::memcpy(&bits, &value, sizeof(bits));
    return bits;
}

// arguments near the rules of the specification
const std::vector<uint32_t> boundary_args = {
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x7F800001,
    0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000, 0x80800000, 0x7F7FFFFF,
    0xFF7FFFFF, 0x39800000, 0x397FFFFF, 0xB9800000, 0xB97FFFFF, 0x3F000000, 0x3EFFFFFF,
    0xBF000000, 0x41800000, 0x417FFFFF, 0xC1800000, 0xC17FFFFF, 0x42B17218, 0x42B17217,
    0x42B20000, 0xC2AEAC50, 0xC2CFF1B5, 0xC2CFF1B4, 0xC2D00000, 0x43000000, 0x42FFFFFF,
    0xC3000000, 0xC2FFFFFF, 0x3F800000, 0xBF800000, 0x2B800000, 0x41100000, 0x418A6666,
    0x41500000, 0xC1500000, 0x40800000, 0x3E800000, 0x7E800000, 0x00400000,
};

class Stimulus {
   public:
    explicit Stimulus(uint32_t seed) : rng_(seed) {}

    uint32_t argument() {
        switch (pick(6)) {
            case 0:
                return uint32_t(rng_());
            case 1:
                return bits_of(uniform(-20.0f, 20.0f));
            case 2:
                return bits_of(uniform(-110.0f, 110.0f));
            case 3:
                return boundary_args[pick(uint32_t(boundary_args.size()))];
            case 4: {
                // exponent boundary and its neighbours
                const uint32_t biased = pick(256);
                const uint32_t mantissa_choice[] = {0, 1, 0x7FFFFF, 0x400000};
                const uint32_t bits = (pick(2) << 31) | (biased << 23) | mantissa_choice[pick(4)];
                return biased == 0 && pick(2) ? bits - (bits & 0x7FFFFF ? 1 : 0) : bits;
            }
            default:
                return (pick(2) << 31) | ((100 + pick(40)) << 23) | (uint32_t(rng_()) & 0x7FFFFF);
        }
    }

    uint32_t pick(uint32_t count) { return uint32_t(rng_() % count); }

   private:
    float uniform(float low, float high) {
        return std::uniform_real_distribution<float>(low, high)(rng_);
    }

    std::mt19937 rng_;
};

template <typename T>
void put_bit(T& field, int lane, bool value) {
    field = T((field & ~(T(1) << lane)) | (T(value) << lane));
}

template <typename T>
void put_nibble(T& field, int lane, uint32_t value) {
    field = T((field & ~(T(0xF) << (4 * lane))) | (T(value & 0xF) << (4 * lane)));
}

}  // namespace

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);
    const std::unique_ptr<Vtb_sfu> top{new Vtb_sfu{context.get()}};

    std::string test = "random";
    uint32_t seed = 1;
    long cycles = 20000;
    for (int i = 1; i < argc; ++i) {
        const std::string option = argv[i];
        if (option.rfind("+test=", 0) == 0) {
            test = option.substr(6);
        } else if (option.rfind("+seed=", 0) == 0) {
            seed = uint32_t(std::stoul(option.substr(6)));
        } else if (option.rfind("+cycles=", 0) == 0) {
            cycles = std::stol(option.substr(8));
        }
    }
    if (test != "random" && test != "dr6") {
        std::printf("ERROR: unknown test %s\n", test.c_str());
        return 1;
    }

    Stimulus stimulus(seed);

    // reset, lowered after the first evaluation so that the asynchronous flops see an edge
    top->clk = 0;
    top->rst_n = 1;
    top->valid = 0;
    top->eval();
    top->rst_n = 0;
    top->eval();
    for (int i = 0; i < 4; ++i) {
        top->clk = 1;
        top->eval();
        top->clk = 0;
        top->eval();
    }
    top->rst_n = 1;
    top->eval();
    const long latency = long(top->latency);

    // DR-6: tanh(2^-40), tanh(-0) and tanh(-88.5), with their exact results
    const uint32_t dr6_args[] = {0x2B800000, 0x80000000, 0xC2B10000};
    const uint32_t dr6_expected[] = {0x2B800000, 0x80000000, 0xBF800000};

    std::vector<std::vector<Entry>> history{size_t(cycles), std::vector<Entry>(size_t(lanes))};
    long errors = 0;
    long checked = 0;
    long counts[function_count] = {};
    const long drain = cycles + latency + 2;

    for (long cycle = 0; cycle < drain; ++cycle) {
        // drive this cycle
        for (int lane = 0; lane < lanes; ++lane) {
            Entry entry;
            if (cycle < cycles) {
                const bool bubbles = cycle >= cycles / 2;
                entry.valid = !bubbles || stimulus.pick(5) != 0;
                entry.fn = stimulus.pick(function_count);
                entry.arg = stimulus.argument();
                if (test == "dr6" && (lane + cycle) % 2 == 0) {
                    entry.fn = uint32_t(jm::SfuFn::kTanh);
                    entry.arg = dr6_args[(cycle + lane) / 2 % 3];
                }
                entry.expected = jm::sfu_eval(jm::SfuFn(entry.fn), entry.arg);
                if (test == "dr6" && entry.fn == uint32_t(jm::SfuFn::kTanh)) {
                    for (int i = 0; i < 3; ++i) {
                        if (entry.arg == dr6_args[i] && entry.expected != dr6_expected[i]) {
                            std::printf("ERROR: model tanh(0x%08X) = 0x%08X, expected 0x%08X\n",
                                        entry.arg, entry.expected, dr6_expected[i]);
                            ++errors;
                        }
                    }
                }
                history[size_t(cycle)][size_t(lane)] = entry;
            }
            put_bit(top->valid, lane, entry.valid);
            put_nibble(top->fn, lane, entry.fn);
            top->arg[lane] = entry.arg;
        }
        top->eval();

        // results of the arguments driven latency cycles ago
        for (int lane = 0; lane < lanes; ++lane) {
            const long source = cycle - latency;
            const Entry entry = (source >= 0 && source < cycles) ? history[size_t(source)][size_t(lane)]
                                                                 : Entry{};
            const bool valid = (top->result_valid >> lane) & 1;
            const uint32_t result = top->result[lane];
            if (valid != entry.valid) {
                if (errors < 20) {
                    std::printf("ERROR: cycle %ld lane %d valid %d, expected %d\n", cycle, lane,
                                valid, entry.valid);
                }
                ++errors;
            } else if (valid) {
                ++checked;
                ++counts[entry.fn];
                if (result != entry.expected) {
                    if (errors < 20) {
                        std::printf("ERROR: cycle %ld lane %d %s(0x%08X) = 0x%08X, model 0x%08X\n",
                                    cycle, lane, function_names[entry.fn], entry.arg, result,
                                    entry.expected);
                    }
                    ++errors;
                }
            }
        }

        context->timeInc(1);
        top->clk = 1;
        top->eval();
        context->timeInc(1);
        top->clk = 0;
        top->eval();
        if (context->gotFinish()) {
            std::printf("ERROR: simulation stopped by an assertion at cycle %ld\n", cycle);
            return 1;
        }
    }
    top->final();
#if VM_COVERAGE
    context->coveragep()->write();
#endif

    std::printf("tb_sfu %s lanes %d seed %u latency %ld:", test.c_str(), lanes, seed, latency);
    for (uint32_t fn = 0; fn < function_count; ++fn) {
        std::printf(" %s %ld", function_names[fn], counts[fn]);
    }
    std::printf("\n");
    if (errors != 0 || checked == 0) {
        std::printf("tb_sfu: FAILED, %ld errors in %ld results\n", errors, checked);
        return 1;
    }
    std::printf("tb_sfu: passed, %ld results\n", checked);
    return 0;
}
