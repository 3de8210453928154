# Jumilla-MXU

Jumilla-MXU is a low-precision matrix engine for LLM inference. A
weight-stationary PE array (64 x 64 in the large build, 16 x 16 in the
small build) multiplies INT8, FP8 and FP4 operands held in a banked
scratchpad. Software places 64-byte commands in a ring in memory and rings
a doorbell. The engine fetches, runs and retires them in order and writes
a completion record for each.

```
              AXI4-Lite                         AXI4 master (512 / 128 bits)
                  |                                        |
             +---------+     +---------+             +------------+
   irq <-----| jm_regs |<--->| jm_cmd  |<----------->| jm_axi_mst |
             +---------+     +---------+             +------------+
                              |       |                  ^      ^
                     load/store     matmul               |      |
                              v       v                  |      |
                         +--------+  +--------+          |      |
                         | jm_dma |  | jm_seq |----------+      |
                         +--------+  +--------+  prefetch/store |
                              |          |                      |
                              |     +---------+                 |
                              +---->| jm_spad |<---------+------+
                                    +---------+          |
                                      |     ^            |
                                      v     |            |
                                 +---------+ |      +--------+
                                 | jm_feed | |      | jm_vpu |
                                 +---------+ |      +--------+
                                      |      |           ^
                                      v      |           |
                               +-------------+   +--------+
                               | jm_pe_array |-->| jm_acc |
                               | jm_colred   |   +--------+
                               +-------------+
```

## Features

| Feature | State |
|---|---|
| AXI4-Lite register slave, level interrupt, counters, 16 semaphores | built, tested at the top level (both builds) |
| Command ring with prefetch, decode with field checks, in-order retirement, one record per command | built, tested at the top level (both builds) |
| Fence, interrupt, semaphore wait and signal (add or memory write) | built, tested at the top level (both builds) |
| Errors with cancel and halt, CLEAR_ERROR, abort with drain | built, tested at the top level (both builds) |
| AXI4 master with per-requester IDs, 64 reads and 32 writes outstanding | built |
| DMA loads and stores of one to three dimensions, byte-unaligned, 1 beat per cycle | built, unit testbench on both builds |
| Banked scratchpad, XOR bank hash, per-bank arbitration with a wait bound, read-merge-write | built, unit testbench on both builds |
| INT8 matmul with A, B and C in the scratchpad, raw INT32 output | built, tested at the top level (both builds) |
| PE for INT8, FP8 and FP4, folded array, block-sum rounding in the column reduction | built, unit testbenches on both builds |
| FP32 and INT32 accumulator with forwarding, ownership and row-group drain | built, unit testbench on both builds |
| Region scoreboard and concurrent engine commands | not built |
| Operands in memory, batching, transposes, block scales, FP matmul at the top level | not built |
| Output conversion, scale and bias, post-process command, special-function unit | not built |

`doc/known_issues.rst` lists every missing feature, every test that fails or
cannot run, and every missed target.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, commands, records, ordering, errors, numerics |
| `doc/architecture.rst` | microarchitecture |
| `doc/design_review.rst` | review findings with fixes and covering tests |
| `doc/known_issues.rst` | missing features, failing tests, missed targets |
| `dv/tests/README.rst` | test plan |
| `sw/jm_mxu_regs.h` | register and command definitions for software |

## Running the tests

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `make lint` (Verilator -Wall and slang on both builds), `make test`
(unit testbenches and top-level tests on both builds) and `make elab`
(Yosys with read_slang on both builds, checking for latches, combinational
loops and undriven or multiply driven nets). Each target fails when a tool
it needs is missing. `make test-<unit>` runs one unit testbench. The large build's array test and top-level tests take about 10 minutes to build each and run outside CI: `make test-array-large` and `make test-top-large`.

The tools are Verilator 5.052, slang 11, Yosys 0.69 with read_slang and
Verible, as installed on the flow machines. `.ci/run` installs the Debian
packages it needs (make, g++, python3 with NumPy and venv).

## Measured results

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Array utilization, 512 cubed INT8 in scratchpad | 90% | not measured | `make perf` (not built) |
| Array utilization, operands in memory, 200-cycle latency | 80% | not measured | `make perf` (not built) |
| DMA sustained rate, long load and store, 200-cycle latency, both builds | 1 beat per cycle | 1.000 beats per cycle | `make test-dma` |
| Scratchpad worst wait, any requester | bounded | 15 cycles (8 for activations), proved | `make formal-spad` |
