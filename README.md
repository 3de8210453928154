# Jumilla-MXU

Jumilla-MXU is a low-precision matrix engine for LLM inference. A
weight-stationary PE array (64 x 64 in the large build, 16 x 16 in the
small build) multiplies INT8, FP8 and FP4 operands held in a banked
scratchpad. Software places 64-byte commands in a ring in memory and rings
a doorbell. The engine fetches, runs and retires them in order and writes
a completion record for each.

```
            AXI4-Lite                                     AXI4 master (512 / 128 bits)
                |                                                      |
           +---------+      +---------------------------------+   +------------+
  irq <----| jm_regs |<---->|          jm_cmd, jm_sb          |<->| jm_axi_mst |
           +---------+      +---------------------------------+   +------------+
                               |   ^        |   ^        |   ^          ^
                    load, store|   |  matmul|   |  post- |   |          |
                               v   |        v   | process|   |          |
                           +--------+   +--------+   +-----------+      |
                           | jm_dma |<--| jm_seq |   |  jm_vpu   |      |
                           |        |   +--------+   | (jm_sfu)  |      |
                           +--------+                +-----------+      |
                            |  ^  |                    ^  |  ^          |
                            |  |  +--------------------|--|--|----------+
                            v  |                       |  v  |
                     +-------------------------------------+ |
                     |               jm_spad               | |
                     +-------------------------------------+ |
                            |                                |
                            v                                |
                       +---------+   +-------------+   +----------+
                       | jm_feed |-->| jm_pe_array |-->|  jm_acc  |
                       +---------+   | jm_colred   |   +----------+
                                     +-------------+
```

The arrows back into `jm_cmd` and `jm_sb` carry completions and the early
release of scratchpad ranges. The sequencer also hands passes to the
feeder and drains to the accumulator and the post-processor, and it reads
operands from memory and stores C through its own DMA queue.

## Features

| Feature | Tested by |
|---|---|
| AXI4-Lite register slave, level interrupt, counters, 16 semaphores | top-level tests |
| Command ring with prefetch, decode with field checks, in-order retirement, one record per command | top-level tests |
| Fence, interrupt, semaphore wait and signal (add or memory write) | top-level tests |
| Errors with cancel and halt, CLEAR_ERROR, abort with drain | top-level tests |
| AXI4 master with per-requester IDs, 64 reads and 32 writes outstanding | top-level tests |
| DMA loads and stores of one to three dimensions, byte-unaligned, one beat per cycle | top-level tests, DMA testbench |
| Banked scratchpad, XOR bank hash, per-bank arbitration with a wait bound, read-merge-write | scratchpad testbench, proofs |
| INT8, FP8 (E4M3, E5M2, mixed) and FP4 (E2M1) matmul with E8M0 block scales | top-level tests |
| Exact 32-element block sums rounded once to FP32, FP32 accumulation in ascending K | top-level tests against the model, ml-dtypes and SoftFloat |
| Output conversion to FP32, BF16, E4M3, E5M2, INT8 or raw INT32 with channel scale, bias and overflow mode | top-level tests |
| Post-process command with row maximum, row sum, exp of x minus a row value, normalize, three-pass softmax, channel vectors held after the first row | top-level tests, post-processor testbench |
| Special-function unit: exp, tanh, sigmoid, GELU, SiLU, reciprocal, reciprocal square root (CORDIC) | unit testbench on both lane counts, accuracy sweep |
| Region scoreboard (`jm_sb`) with early release of load, store and matmul operand ranges | unit testbench, proofs, top-level tests |
| Concurrent engine commands, pipelined completion records | top-level tests, control testbench |
| Matmul operands A, B and C in memory through a staging region, B panels of up to four N tiles, batches, C stored in 64-row groups through a ring behind the drain | top-level tests, `make perf`, sequencer testbench |
| Transposed A (double-buffered transpose buffer) and transposed B (column-wise weight load) for every format | top-level tests, feeder testbench |

Every feature is built in both builds. The top-level tests and the unit
testbenches run on both builds, the scoreboard's in two configurations and
the special-function unit's on both lane counts. `doc/known_issues.rst`
lists the features that are not built, the tests that fail, the checks
that were not run and the limits of the design.

## Measured results

The utilization figures are ACTIVE divided by CYCLES from the block's
counters.

| Figure | Target | Result | Commit | Make target |
|---|---|---|---|---|
| Array utilization, 512 x 512 x 512 INT8 in the scratchpad, large build | 90% | 93.1% (35,191 cycles) | cf29828, 7535081 | `make perf PERF_BUILDS=large` |
| The same, small build | 90% | missed, the 512 KiB of operands do not fit in 256 KiB | 74331bd | `make perf PERF_BUILDS=small` |
| Array utilization, operands in memory at 200-cycle latency, large build | 80% | 81.1% (ACTIVE 32,768 in 40,422 cycles) | 907a750, 7535081 | `make perf PERF_BUILDS=large` |
| The same, small build | 80% | 92.9% (ACTIVE 524,288 in 564,640 cycles) | 74331bd | `make perf PERF_BUILDS=small` |
| FP8 and E2M1 rows into the array during a pass, small build | 1 row per cycle | 1.000, recorded at cf29828, and within the test's 0.98 to 1.01 at 187d5e2 | cf29828, 187d5e2 | `make top-small-gemm_fp_rate` |
| exp, tanh and sigmoid in FP32, 1,000,000 points and the exponent boundaries | 2 ULP | 0.500, 0.519 and 0.500 ULP (GELU 1.673, the largest of the seven) | 589a89c | `make sfu-accuracy` |
| exp, tanh and sigmoid in BF16 | 1 ULP | 0.500 ULP each | 589a89c | `make sfu-accuracy` |
| DMA sustained rate, long load and store at 200-cycle latency, both builds | 1 beat per cycle | 1.000 | 6ed2abe | `make test-dma` |
| DMA store of 100 rows of 1 to 6 lines at 8 cycles of B latency, both builds | 1 beat per cycle | 0.995 to 1.000 from the first to the last W beat | 2d13a79 | `make test-dma` |
| Post-process, 16 source beats per row, packed rows, large build | 1 source beat per cycle | 16.000 cycles per row for every one of the 22 format pairs at 16 destination offsets, except one offset each of six groups with 4-byte input at 16.042 (one cycle once per command, known failures) | 9b40eeb | `make top-large-pp_rate_placements_<group>` |
| The same with destination rows two lines apart | 1 source beat per cycle, less a cycle per row end (Rates) | 16.000, and 16.041 from FP32 to FP32 at destination 0x400C0 | 42e2620 | `make test-vpu-rate` |
| Scratchpad worst wait of any requester | bounded | 15 cycles (8 for activations), proved | 46a01a4 | `make formal-spad` |
| Worst setup slack before layout at 2.08 ns, ASAP7 slow corner, small build | 0 ns or more | 0.218 ns | a838706 | `make synth` |
| The same, large build | 0 ns or more | 0.209 ns | 187d5e2 | `make synth` |
| Layout of every unit at 2.08 ns, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | not met, 37 of 58 rows pass on the current RTL and SDC, 2 passed with the earlier minimum input delay, 19 have no result | per row | `make pnr` |
| Gate-level checks of the small build | one top-level test on the top netlist, every unit netlist leaves reset with known control outputs | not met. All 24 unit and block netlists pass the X check, and `gemm_s8_s8` and `pp_softmax` pass with the datapath as netlists under the RTL top. The whole top netlist has not run a test | a838706 | `make gates-x`, `make gates-mixed`, `make gates-top` |
| Line and branch coverage of `rtl/`, unit testbenches and small-build top-level tests | 90% of each | 98.8% of lines (3,223 of 3,263), 98.0% of branches (1,880 of 1,918), 151 of 151 cover points | 187d5e2 | `make coverage` |
| The same with the large build's top-level tests | 90% of each | 98.5% of lines (3,186 of 3,234), 96.9% of branches (1,793 of 1,850), 151 of 151 cover points | 36187e2 | `make coverage-large` |
| Mutants of `dv/mutants/table.csv`, small build | every survivor killed by a new test or proved equivalent, at most two waived | 100 rows, 91 killed, 9 proved equivalent, none waived | c60aca2, f98d504 | `make mutants-run`, `make mutants-equiv` |
| `.ci/run` on a fresh clone, 8 cores | 30 minutes | 762 s, 89.4 CPU minutes (5,077 s user, 290 s system) | 187d5e2 | `.ci/run` |
| The same beside the large-build tests and two layouts on the same 8 cores | 30 minutes | 1,789 s, 123.4 CPU minutes (6,837 s user, 565 s system), every target passed | a0f360a | `.ci/run` |
| The same beside one layout, 8 cores | 30 minutes | 2,978 s, 276.9 CPU minutes, every target passed; the mutant copies then still built the post-process rate testbench (known issues) | a1d14a6 | `.ci/run` |
| `.ci/run` on a fresh clone, 2 cores | 100 CPU minutes, so that 2 cores finish within an hour | 90.7 CPU minutes (5,151 s user, 288 s system), 4,013 s beside a layout on all cores | 187d5e2 | `.ci/run` |

The large build's top-level tests ran in `make test-top-large` on
ecc49d4, whose RTL is that of the current tree: of the 172 runs 170 passed, 1 failed and
1 was a known failure (`dma_load_beside_matmul`), in 25,483 CPU seconds
with five jobs beside two layouts, and the three Python checks of the
dumps passed. The failure is
`mm_dr7_u8_mem`, which reached the run script's wall-clock limit of
3,600 s on the loaded machine. Run again by itself with
`JM_TEST_TIMEOUT=7200`, beside one layout, it passed in 3,210 s of wall time and 3,334 CPU
seconds, so on the large build it needs nearly the whole limit. The eight
`pp_rate_placements_` tests, added after that run, ran on 9b40eeb (same
RTL): 2 passed and 6 failed by one cycle each, which are listed as known
failures.

## Layout

`make pnr` lays out the units one at a time with OpenROAD-flow-scripts
on ASAP7 at 2.08 ns, with the port delays of `doc/interface.rst` (Port
timing) on every port. 37 of the 58 rows pass with those delays on the
RTL of the current tree, 2 more passed with the earlier minimum input
delay of 0.20 ns and were not laid out again, and 19 have no result. `syn/README.rst`
(Layout) gives every row with its figures and commit, and
`doc/known_issues.rst` (Layout) the reason for each row that does not
pass.

## Running the checks

CI runs `.ci/run`, which installs the missing Debian packages and the
pinned Python packages into `build/venv` and then runs `make -k ci`.
`make ci` runs the targets below side by side and prints the wall and
CPU time of each. The times are of the runs at 187d5e2, the 2-core run
beside a layout on all cores.

| Target | Checks | 8 cores, wall and CPU s | 2 cores, wall and CPU s |
|---|---|---|---|
| `make lint` | Verilator -Wall and slang on both builds, every mutant row still finds its line, `rtl/` and `dv/sva/` in Verible's default format | 107, 63 | 57, 54 |
| `make elab` | Yosys with read_slang on both builds: latches, combinational loops, undriven and multiply driven nets | 305, 321 | 833, 319 |
| `make test` | unit testbenches on both builds, small-build top-level tests | 750, 2,676 | 3,815, 2,741 |
| `make coverage` | 90% of lines and of branches of `rtl/` from the runs of `make test`, every cover point of `dv/sva` hit | 5, 5 | 6, 5 |
| `make mutants` | the mutants of `dv/mutants/table.csv` on the small build, and the equivalence proofs of the survivors | 526, 2,152 | 2,344, 2,169 |
| `make formal` | the SymbiYosys tasks of the scoreboard, command processor, scratchpad arbiter and DMA, each with a wall-clock limit | 199, 140 | 179, 141 |

In the 2-core run the 140 top-level tests took 1,250 CPU seconds, the
longest `mm_dr7_u8_mem` (187), `mm_mem_tiles` (100) and `cvt_dr7_u8_sum`
(80).

The targets below run outside CI.

| Target | Checks |
|---|---|
| `make test-top-large`, `make test-array-large` | large-build top-level tests (47 minutes with four jobs at 2091219) and array testbench |
| `make coverage-large` | coverage with the large build's top-level tests |
| `make formal-slow` | the scoreboard's age_top task at 26 entries (138 s) |
| `make perf` | array utilization, both builds |
| `make synth` | synthesis and timing of every block, unit and top |
| `make pnr` | layout of every row |
| `make gates` | X check of the unit netlists and a top-level test on the netlists, small build |

`make test-<unit>` runs one unit testbench, `make top-small-<test>` and
`make top-large-<test>` one top-level test. Every target first runs
`make tools`, which fails when a tool or a pinned Python package is
missing. Make runs `JOBS` jobs (the number of cores by default), and
`LARGE_JOB_WRAPPER` can name a lock that the large elaboration runs
under on a shared machine.

## Tools

Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible,
SymbiYosys, OpenROAD-flow-scripts with OpenSTA, and Icarus Verilog, as
installed on the flow machines. The Python packages are pinned in
`dv/py/requirements.txt`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, commands, records, ordering, errors, numerics |
| `doc/architecture.rst` | microarchitecture |
| `doc/units/` | one document per unit: structure, ports, rates, proofs and unit tests |
| `doc/design_review.rst` | design review cases with their fixes and checks |
| `doc/known_issues.rst` | features not built, failing tests, checks not run, limits |
| `dv/tests/README.rst` | test plan and cover points |
| `dv/mutants/README.rst` | mutants and their proofs |
| `syn/README.rst` | synthesis, timing, layout and gate-level results |
| `sw/jm_mxu_regs.h` | register and command definitions for software |
