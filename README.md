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

| Feature | State |
|---|---|
| AXI4-Lite register slave, level interrupt, counters, 16 semaphores | built, tested at the top level (both builds) |
| Command ring with prefetch, decode with field checks, in-order retirement, one record per command | built, tested at the top level (both builds) |
| Fence, interrupt, semaphore wait and signal (add or memory write) | built, tested at the top level (both builds) |
| Errors with cancel and halt, CLEAR_ERROR, abort with drain | built, tested at the top level (both builds) |
| AXI4 master with per-requester IDs, 64 reads and 32 writes outstanding | built, tested at the top level (both builds) |
| DMA loads and stores of one to three dimensions, byte-unaligned, 1 beat per cycle | built, tested at the top level (both builds) and in the unit testbench (both builds) |
| Banked scratchpad, XOR bank hash, per-bank arbitration with a wait bound, read-merge-write | built, unit testbench on both builds |
| INT8, FP8 (E4M3, E5M2, mixed) and FP4 (E2M1) matmul with E8M0 block scales | built, tested at the top level (both builds) |
| Exact 32-element block sums rounded once to FP32, FP32 accumulation in ascending K | built, tested at the top level against the model, ml-dtypes and SoftFloat |
| Output conversion to FP32, BF16, E4M3, E5M2, INT8 or raw INT32 with channel scale, bias and overflow mode | built, tested at the top level (both builds) |
| Post-process command with row maximum, row sum, exp of x minus a row value, normalize, three-pass softmax, channel vectors held after the first row | built, tested at the top level (both builds) and in the post-processor testbench (both builds) |
| Special-function unit: exp, tanh, sigmoid, GELU, SiLU, reciprocal, reciprocal square root (CORDIC) | built, unit testbench on both lane counts, accuracy sweep |
| Region scoreboard (`jm_sb`), with early release of load, store and matmul operand ranges | built with its unit testbench and proofs, beside the command processor, early release tested at the top level (both builds) |
| Concurrent engine commands, pipelined completion records | built, tested at the top level (both builds) and in the control testbench (both builds) |
| Matmul operands A, B and C in memory through a staging region, B panels of up to four N tiles, batches, C stored in 64-row groups through a ring behind the drain | built, tested at the top level (both builds), by `make perf` (both builds) and in the sequencer testbench (both builds) |
| Transposed A (double-buffered transpose buffer) and transposed B (column-wise weight load) for every format | built, tested at the top level (both builds) and in the feeder testbench (both builds) |

`make test-top-large` on commit 1bbf03b passed 112 of the 114 tests of
`top_large.list`. `dma_load_beside_matmul` misses its rate figure on the
large build, and `mm_dr7_u8_mem` had no result after 60 minutes
(`doc/known_issues.rst`, Verification).
`doc/known_issues.rst` lists every missing feature, every test that fails
or cannot run, and every missed target.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, commands, records, ordering, errors, numerics |
| `doc/architecture.rst` | microarchitecture |
| `doc/units/` | one document per unit: structure, ports, rates, proofs and unit tests |
| `doc/design_review.rst` | design review cases with their fixes and the tests or runs that check them |
| `doc/known_issues.rst` | missing features, failing tests, missed targets |
| `dv/tests/README.rst` | test plan |
| `sw/jm_mxu_regs.h` | register and command definitions for software |

## Running the tests

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs the targets below side by side and prints when each one passed
or failed. Coverage reads the data that the test runs write, so it runs
in the same job as `make test`, after it, and is printed on its own line
even when a test failed.

| Target | Checks |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds, and a check that every mutant row still finds its line |
| `make elab` | Yosys with read_slang on both builds: latches, combinational loops, undriven and multiply driven nets |
| `make test` | unit testbenches on both builds, small-build top-level tests |
| `make coverage` | line and branch coverage of `rtl/` from the runs of `make test`, 90% of each, and every cover point of `dv/sva` hit (`dv/tests/README.rst`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.csv`, each applied to a copy of the tree and run on the small build, and the equivalence proofs of the survivors that no test can catch (`dv/mutants/README.rst`) |
| `make formal` | every SymbiYosys task of the scoreboard, the command processor, the scratchpad arbiter and the DMA, each with a wall-clock limit (`dv/formal.mk`, properties in `doc/units/sb.rst`, `cmd.rst`, `spad.rst` and `dma.rst`) |

Each of them first runs `make tools`, which fails when a tool is missing
or when a Python package of `dv/py/requirements.txt` is missing or at
another version. `make formal` also fails when SymbiYosys or one of its
solvers is missing. The Python checks use the virtual environment
`build/venv` as `PYTHON`. `make venv` creates it from the pinned packages,
and `.ci/run` does so before `make ci`.

Make runs `JOBS` jobs at once (the number of cores by default) unless `-j`
is given, and prints the output of each job when it ends. The compile jobs
of Verilator and the copies that `make mutants` builds take their slots
from the same make job server, the mutants at most half of them. The
top level is the exception and compiles with four jobs of its own, because
it is the longest build of `make test`. C++ objects go through ccache (`build/ccache`) when it is
installed, so a mutant copy can reuse the objects of the files its change
does not touch. Each testbench is built once per run. Every top-level test is its
own make target, and `make test-top` fails on a failed or missing result.
`.ci/run` calls make with `-k`, so one failure does not stop the other
checks.

The large build is linted and elaborated in two parts, so that its 4,096
PEs are never processed as one design. Its 64 columns are instances of one
module without parameters (`jm_pe_col_large`), so checking that module
once covers all of them.

| Part | Verilator -Wall | Yosys |
|---|---|---|
| `jm_pe_col_large` alone | the whole column | the column flattened |
| `jm_mxu_top`, large build | the column replaced by a shell with its ports only, generated from `jm_pe_col_large.sv` | flattened, with the column as a black box |

The top-level part still checks the widths and connections of the
column's ports. slang elaborates the whole large build, all 4,096 PEs
included, in `make lint`. The small build is linted and elaborated whole.

`make test-<unit>` runs one unit testbench and `make test-top` the
small-build top-level tests. `make coverage` runs `make test` and then
`make coverage-report`, which needs the coverage files of a complete
`make test`. The large build's array test and top-level
tests run outside CI (`make test-array-large`, `make test-top-large`),
because their build and runs take more than an hour, beyond CI's
half-hour aim.
`doc/known_issues.rst` gives the measured times of a CI run and of the
large-build top-level tests beside it.

The tools are Verilator 5.052, slang 11, Yosys 0.69 with read_slang and
Verible, as installed on the flow machines. `.ci/run` installs the Debian
packages it needs (make, g++, ccache, python3 with venv) and the Python
packages.

## Measured results

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Array utilization, 512 cubed INT8 in scratchpad, large build | 90% | 93.1% (commit cf29828) | `make perf PERF_BUILDS=large` |
| Array utilization, 512 cubed INT8 in scratchpad, small build | 90% | missed, the operands do not fit in 256 KiB (95.4% streamed from memory at 1-cycle latency on commit 74331bd, not the target) | `make perf PERF_BUILDS=small` |
| Array utilization, operands in memory, 200-cycle latency, large build | 80% | 81.1% at commit 907a750 (73.0% at 1b764d8, before the B panels and the C ring) | `make perf PERF_BUILDS=large` |
| Array utilization, operands in memory, 200-cycle latency, small build | 80% | 92.9% (commit 74331bd) | `make perf PERF_BUILDS=small` |
| FP8 and E2M1 rows into the array during a pass, small build | 1 row per cycle | 1.000 | `gemm_fp_rate` in `make test-top` |
| exp, tanh, sigmoid in FP32, 1,000,000 points and exponent boundaries | 2 ULP | 0.500, 0.519, 0.500 ULP | `make sfu-accuracy` |
| exp, tanh, sigmoid in BF16 | 1 ULP | 0.500 ULP each | `make sfu-accuracy` |
| DMA sustained rate, long load and store, 200-cycle latency, both builds | 1 beat per cycle | 1.000 beats per cycle (commit 6ed2abe) | `make test-dma` |
| Scratchpad worst wait, any requester | bounded | 15 cycles (8 for activations), proved | `make formal-spad` |
| Worst setup slack at 2.08 ns, ASAP7 slow corner, before layout, small build | 0 ns or more | missed, -0.012 ns at commit 3c2caa6, on the feeder's weight-loaded event into the sequencer's release counter, not fixed yet (`doc/known_issues.rst`, Timing) | `make synth` |
| Worst setup slack at 2.08 ns, ASAP7 slow corner, before layout, large build | 0 ns or more | missed, -0.0005 ns at commit 3c2caa6, on the DMA's completion port into the stop point of the command processor. Commit 89bdeb4 removes the chain of comparisons behind that port and has not been timed in a top (`doc/known_issues.rst`, Timing). | `make synth` |
| Layout of every unit at 2.08 ns, ASAP7 WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | not met as a whole. Five units pass (registers, PE, reduction column, accumulator slice, CORDIC stage). The AXI master fails in clock tree synthesis, and the other units have no result yet (see Layout below). | `make pnr` |
| Line and branch coverage of `rtl/` from the unit testbenches and the small-build top-level tests | 90% of each | 98.8% of lines (3,185 of 3,223) and 97.9% of branches (1,841 of 1,880), all 151 cover points hit, commit 1bbf03b | `make coverage` in `.ci/run` |
| Mutants of `dv/mutants/table.csv`, small build | every survivor given a new test or proved equivalent, at most two waived | 81 rows, 72 killed and 9 proved equivalent, none waived or pending. The proofs pass at commit f98d504 (`make mutants-equiv`), and the kills come from runs on earlier commits listed in `doc/known_issues.rst`. | `make mutants` |
| `.ci/run` on a fresh clone with an empty HOME, 8 cores | 30 minutes | missed, passed in 4,136 s at commit 1bbf03b (lint 366 s, formal 535 s, elab 1,803 s, test 3,964 s, coverage 3,980 s, mutants 4,135 s), with `make test-top-large` running on the same machine | `.ci/run` |

The utilization figures are ACTIVE divided by CYCLES from the block's
counters. `make synth` and `make perf` run outside CI. The large build
has not been timed since commit 36dce41. `make gates`, the gate-level
simulation of the synthesized small top (`syn/README.rst`), also runs
outside CI and has not been run on a netlist, because Icarus Verilog
needs more memory for the small top than the flow machines have.
`doc/known_issues.rst` gives the details and every miss.

## Layout

`make pnr` lays out the units one at a time with the stock OpenROAD flow
on ASAP7, from the synthesis config and SDC in `syn/`, at 2.08 ns. A unit
passes when every net is routed, the detailed router leaves no violation,
and no setup or hold slack (recovery and removal included) is negative
at the slow (WC) or the fast (BC) corner. `make pnr-<unit>` lays out one
unit and `make pnr-report` prints the table. Units of the small build
below 40,000 cells are laid out whole, and larger units as one of their
repeated parts. `syn/README.rst` gives the module and parameters of each
row. The target runs outside CI.

Slack is in ns, and cells include the buffers added by the flow.

| Unit | Size | Commit | Cells | Setup WC | Hold WC | Setup BC | Hold BC | Result |
|---|---|---|---|---|---|---|---|---|
| Registers (`regs`) | whole | 6ed2abe | 6,336 | 0.756 | 0.027 | 1.199 | 0.005 | pass |
| Scoreboard (`sb`) | whole | not run | | | | | | |
| AXI master (`axi_mst`) | whole | a9558c0 | 4,566 before layout | | | | | fail, stopped in clock tree synthesis with hold slack of -0.073 ns |
| Command processor (`cmd`) | whole, past 40,000 cells | not run | | | | | | |
| DMA (`dma`) | whole | not run | | | | | | |
| Sequencer (`seq`) | whole | not run | | | | | | |
| Scratchpad (`spad`) | whole, 32 `fakeram7_256x256` | not run | | | | | | |
| Feeder (`feed`) | whole | not run | | | | | | |
| PE array (`pe_col`) | one column of 16 | not run | | | | | | |
| PE (`pe`) | one PE | 94ee7ef | 2,941 | 0.245 | 0.015 | 0.970 | 0.006 | pass |
| Column reduction (`colred_col`) | one column of 16 | 5b331bd | 8,980 | 0.594 | 0.058 | 1.113 | 0.017 | pass |
| Accumulator (`acc_slice`) | one slice of 8, 8 `fakeregfile_128x64` | b3d0ead | 10,359 | 0.572 | 0.069 | 1.078 | 0.012 | pass |
| Post-processor | no reduced form | not run | | | | | | |
| Special-function lane (`cordic_stage`) | one CORDIC stage of 73 | 9af71e2 | 3,691 | 0.272 | 0.021 | 0.956 | 0.001 | pass |
| Reduction column, large build (`colred_col_large`) | one column of 64 | not run | | | | | | |
| Accumulator slice, large build (`acc_slice_large`) | one slice of 32 | not run | | | | | | |

The AXI master stops in clock tree synthesis, because the resizer
reaches its cap on hold buffers before every input that enters a flop
directly is delayed past the clock tree. It has no routed figures.

The PE array, the column reduction, the accumulator and a
special-function lane are each past 40,000 cells in the small build.
`doc/known_issues.rst` (Layout) gives the reason for every unit without
a result.
