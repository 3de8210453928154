Known issues
============

This list holds every feature that is specified but not built, every test
that fails, every check that is skipped, and every target that is missed.
Each entry gives its reason.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Region scoreboard (``jm_sb``)
     - Not built. The command processor dispatches a load, store or matmul
       only when no other one is in flight, which keeps the ordering rules
       of the specification but runs the DMA and the array one command at a
       time.
   * - Matmul with operands in memory, batching, transposes, block scales
     - Not built. The sequencer's DMA queue exists but is never used.
       Decode fails such matmuls with cause FIELD.
   * - FP8 and FP4 matmul at the top level
     - The PE, array and column reduction handle every format and pass
       their unit tests on the small build, and the accumulator has its
       FP32 adder chain, but decode fails FP matmuls with cause FIELD
       until the feeder loads FP weight tiles, block scales and the small
       build's split mode.
   * - Output conversion, channel scale and bias, special-function unit
     - Not built. Only raw INT32 output is accepted.
   * - Post-process command
     - Not built. Decode fails it with cause FIELD.
   * - make coverage, formal, synth, pnr, perf, model
     - Not built. The scratchpad arbiter's wait bound has a SymbiYosys
       proof (``make formal-spad``) that is outside CI.

Limits of what is built
-----------------------

.. list-table::
   :header-rows: 1

   * - Limit
     - Reason
   * - Completion records are written one at a time, one AXI round trip
       per retired command.
     - A second record in flight could land after a failed one, and a
       resume at RING_HEAD would then give that command a second record.
   * - Decode accepts at most one command every two cycles.
     - A decode stage moves only into an empty stage, which keeps the
       ready path from dispatch short.
   * - Matmul staging-region checks are not made, and scale and vector
       extents ignore the batch count.
     - They matter only for features that decode fails today.
   * - The accumulator's drain relies on the register-file macro holding
       its read data until the next read.
     - The team's model of fakeregfile_128x64 holds it. This must be
       confirmed against the macro's Liberty timing before sign-off.
   * - The feeder must keep three spacing rules for small-build FP8 split
       rows, which ``jm_pe_array_chk`` asserts.
     - The split mode uses a shorter weight skew for columns 8 to 15. The
       feeder does not generate FP8 rows yet.

   * - The CORDIC stages of the special-function unit add 48 bits per
       coordinate, not 32.
     - Tanh keeps its relative accuracy down to 2^-12 only with 44
       fraction bits. The wider adder adds about one logic level, and its
       timing is not measured.
   * - A special-function lane has 91 stages and about 22,000 flop bits
       (counted from its stage registers), so the large build's 16 lanes
       hold about 350,000.
     - One radix-2 iteration per stage (43 hyperbolic, 30 linear) with a
       uniform datapath. The radix-4 redundant form would halve the
       stage count and is not built.

Timing
------

No make target synthesizes or times the design yet (make synth and make
pnr are not built), so no timing figure is claimed. Exploratory unit-level
Yosys runs made during design, with no wire load, showed one path over the
2.08 ns period: stage 6 of the column reduction (clamp, 70-bit right shift
and sticky bit). Computing the shift amount a stage earlier is the planned
fix.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - Large-build array unit test (``make test-array-large``) and
       large-build top-level tests (``make test-top-large``)
     - Run outside CI, because each takes about 10 minutes to build and
       the large model simulates a few hundred cycles per second. Both
       passed when last run (array seed 1, 355 rows; top level 36 tests
       and the NumPy check of 56 GEMMs). The large PE column is a
       Verilator hierarchical block through ``jm_pe_col_large``, a wrapper
       without parameters, because Verilator rebuilds a parameterized
       hierarchical block inside its parent. CI runs the top-level tests
       and the array test on the small build.
   * - INT8 sums at K = 65,536
     - Not run. B in the scratchpad takes one line per K row, so the
       largest K that fits is 7,936 on the small build. The u8 x u8 test
       reaches sums of about 2^29. Operands in memory are needed for the
       full K.
   * - Surviving mutants
     - Three of the 30 mutants in ``dv/mutants/table.csv`` survive their
       targets. They are listed with their reasons in
       ``dv/mutants/known_survivors.txt``, reported by ``make mutants``
       and kept out of its pass or fail. Each still needs a test that
       kills it or an equivalence proof. An eqy run on mutant 17 did not
       finish partitioning the scratchpad within ten minutes, and mutant
       30 is equivalent only together with the command processor's abort
       handshake, which a module-level proof cannot see.
   * - Round-robin order among the scratchpad's non-feeder ports
     - Only the wait bound is checked, not the order itself.
   * - Store done after the last write response, descriptors with a zero
       count or length
     - Correct by construction in the DMA, not tested.
   * - Subnormal block sums
     - Only 20 to 30 per seed occur in the array test, so subnormal
       rounding is lightly exercised end to end.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - 90% array utilization on a 512 x 512 x 512 INT8 GEMM in the
       scratchpad, small build
     - Cannot be met as written. The 256 KiB scratchpad cannot hold the
       512 KiB of operands.
   * - 90% in scratchpad (large) and 80% from memory (both builds)
     - Not measured, ``make perf`` is not built.
   * - 2 ULP and 1 ULP special functions
     - Met by the model, which is bit exact to the RTL, with no miss for
       any of the seven functions (``make sfu-accuracy``). The largest
       errors are 0.513 ULP for tanh and 1.676 ULP for GELU in FP32, and
       0.500 ULP in BF16. Results of the RTL inside the engine are not
       measured, because the post-processor does not use the unit yet.
