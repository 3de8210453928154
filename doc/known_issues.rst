Known issues
============

Seven top-level tests fail, all on the large build:
``dma_load_beside_matmul`` and six of the eight ``pp_rate_placements_``
tests. They are listed with their build in ``dv/tests/known_failures.txt``,
so ``make test-top-large`` reports them as known failures.
``mm_dr7_u8_mem`` reached the wall-clock limit of a run in the full
large-build run and passed when run again with a longer limit. Every figure below names
the make target that measured it and, where it was recorded, the commit.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Figure
     - Measured by
     - Reason
   * - Halved last tiles for tiles of 8 passes or fewer (K up to 8 Kp)
       without a resident A (DR-10)
     - 0.958 rows per cycle in ``gemm_fp_rate`` (512 x 16 x 256 E2M1) with
       the halving at 8 passes, against the test's 0.98
     - ``make top-small-gemm_fp_rate`` before 57f8536
       (``doc/units/seq.rst``, Loop nest)
     - A halved tile hides its drain only with more than 8 passes. In such
       a matmul the last drain and store follow the last pass, and the
       512 cubed INT8 matmul of the large build (8 passes per tile) keeps
       the T_MIN tiles of its resident A in the last N tile.
   * - A second weight port
     - FP passes of E2M1 and of small-build FP8 load their weights in 2R
       cycles, plus one cycle per B scale line with b_scaled, so passes of
       fewer than 32 rows (small) or 128 rows (large) run below one row
       per cycle
     - none
     - Both B rows of one array row come through the one weight port,
       which reads one line per cycle.
   * - Radix-4 CORDIC stages
     - 91 stages and about 22,000 flop bits per special-function lane,
       about 350,000 in the 16 lanes of the large build
     - counted from the stage registers
     - Each stage does one radix-2 iteration (43 hyperbolic, 30 linear) on
       a uniform datapath. The redundant radix-4 form would halve the
       stage count.

Failing tests
-------------

The stimulus of each test is in ``dv/tests/README.rst`` (Test plan).

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
     - Measured by
     - Cause and fix
   * - ``pp_rate_placements_fp32_wide``, ``_fp32_byte``, ``_int32_wide``,
       ``_int32_byte``, ``_uint32_wide`` and ``_uint32_byte``, large build,
       seeds 2551, 2552 and 2555 to 2558
     - In each, one placement of a 4-byte input with packed rows takes
       16.042 cycles per row over the 24 added rows (538 and 923 busy
       cycles for 24 and 48 rows, one cycle more than the others), against
       the test's pass figure of 16.010: FP32, INT32 and UINT32 to BF16 at
       destination 0x40300 or 0x403C0 and to INT8 at 0x40180. Every other
       placement of the 22 format pairs takes 16.000, and both BF16 tests
       pass. The small build passes.
     - ``make top-large-pp_rate_placements_<group>`` at 9b40eeb
     - The cycle is lost once per command, which the Rates section of the
       interface specification allows for packed rows, while the test
       allows none. It has not been traced to its line. The write stage
       loses a cycle where it has no line to swap (Limits of the design).
   * - ``mm_dr7_u8_mem``, large build, seed 2307
     - Stopped at the wall-clock limit of 3,600 s of ``run_top.sh`` in the
       full run beside two layouts. Run again with a limit of 7,200 s
       beside one layout, it passed in 3,210 s of wall time and 3,334 CPU
       seconds.
     - ``make test-top-large`` at ecc49d4, and the rerun by
       ``run_top.sh`` with ``JM_TEST_TIMEOUT=7200``
     - The test needs nearly the whole limit of a large-build run, so it
       times out whenever the machine is shared. The limit was not raised.
   * - ``dma_load_beside_matmul``, large build, seed 2352
     - A matmul and 18 loads of 64 KiB take 30,084 busy cycles together
       at read latency 0 (0.625 of the longer one's rate, 0.613 load beats
       per cycle), against the test's pass figure of 19,785. Alone the
       matmul takes 18,796 cycles and the loads 18,465. At latency 200 they take 31,908 against 21,149. The
       specification gives no figure for loads beside a matmul. The small
       build passes.
     - ``make top-large-dma_load_beside_matmul`` at 49d8495, and failed
       again in ``make test-top-large`` at 2091219 and 368dbf9
     - Every issued command holds one of the 8 entries of the retirement
       queue until it retires in ring order, and the matmul retires only
       after its last C line. At latency 0 the matmul and 7 loads filled
       the queue from cycle 43,878 to 62,654, the DMA then had no command
       for about 10,300 cycles, and the other 11 loads ran after the
       matmul (18,796 + 11 x 1,024 = 30,060 cycles). At latency 200 the
       queue was full from cycle 124,233 until the matmul retired at
       143,209, and 12 of the 19 loads ran after it.

       The scratchpad costs the rest. The DMA write port was refused in
       342, 369 and 346 of three windows of 2,048 cycles (0.82 to 0.83
       lines per cycle), each time because another port was granted the
       same bank (feeder activations 319 to 341 times, weights 11 to 17,
       post-processor 0 to 15). The arbiters follow the specified rule.
       The large build writes one line per beat, so a refused cycle is
       lost, while the small build writes a line every second beat and
       needs only 4 loads beside its matmul.

       The test passes with two changes that leave the specification as
       it is. The retirement queue must hold more commands than overlap a
       long matmul (CMD_ID_W above 3 in the command processor, the job
       ids and the scoreboard), and the DMA write side must keep one line
       per cycle through single-cycle bank conflicts, for example by
       offering a younger buffered line of another bank. With the deeper
       queue alone the loads are estimated at about 21,300 cycles (16,400
       beside the feeder at 0.825 lines per cycle, the rest at 1.0),
       which was not run. The figures come from monitors bound into ``jm_spad``
       and ``jm_cmd_retire`` for one run, which are not kept.

Targets missed
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Measured by
     - Reason
   * - ``.ci/run`` within 30 minutes and about 120 CPU minutes on 8
       cores
     - 2,978 s and 276.9 CPU minutes, every target passed. ``make
       mutants`` took 7,969 CPU s and ``make test`` 7,460, against 3,000
       or less each on earlier runs.
     - ``.ci/run`` on a fresh clone of a1d14a6 with an empty HOME, beside
       one layout of 3 threads
     - The 8 mutant copies of the post-processor ran ``test-vpu``, which
       then built and ran the new rate testbench against the scratchpad
       on both builds. From 685819f that testbench is ``test-vpu-rate``,
       which ``make test`` runs once and the mutants do not, and CI was
       not run again on it. Its large-build run took 16 minutes of wall
       time in that CI run and 3 minutes in ``make test-vpu-rate`` on
       685819f with the machine nearly idle.
   * - 90% array utilization on a 512 x 512 x 512 INT8 GEMM in the
       scratchpad, small build
     - Cannot be run. The same GEMM streamed from memory at 1-cycle
       latency gives 95.4% (ACTIVE 524,288 in 549,761 cycles), and the
       reduced 256 x 128 x 256 GEMM with INT32 C 96.3% (ACTIVE 32,768 in
       34,016 cycles). Neither is the target.
     - ``make perf PERF_BUILDS=small`` at 74331bd (the reduced GEMM's
       commit is not recorded)
     - The 256 KiB scratchpad cannot hold the 512 KiB of operands (DR-12).
       ``make perf`` prints the line as a miss and exits non-zero, as it
       also does for the reduced 512 x 256 x 512 GEMM with INT32 C of the
       large build (87.1% at 907a750, not a target, bounded by the drain
       of four-byte results).
   * - Layout of every unit at 2.08 ns at the WC and BC corners
     - 37 of the 58 rows pass with the port delays of the interface
       specification on the current RTL, 2 passed with the earlier
       minimum input delay of 0.20 ns and 19 have no result
     - ``make pnr``, each row on its own commit (``syn/README.rst``,
       Layout)
     - Rows not reached in the time available, and the reasons of the
       others, are under Layout below.
   * - Gate-level checks of the small build
     - Every one of the 24 unit and block netlists passes the X check.
       The whole top netlist has not run a top-level test. The datapath
       as netlists (PE array, reduction, accumulator and post-processor
       with its lanes, 1,924,569 cells) passed ``gemm_s8_s8`` and
       ``pp_softmax`` under the RTL top with the RTL cycle counts.
     - ``make gates-x`` and ``make gates-mixed`` on the netlists of
       a838706
     - Under Checks not run below.

Checks not run
--------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
     - Measured by
     - Reason
   * - ``.ci/run`` alone on the RTL of the ABORT hold and the new tests
     - The one run at d843faa shared the 8 cores with a layout pair, the
       large-build tests and gate-level builds, and took 4,461 s and
       266.8 CPU minutes, against 762 s and 89.4 CPU minutes alone at
       187d5e2. The 14 new top-level tests took about 54 CPU seconds,
       measured beside other builds.
     - ``.ci/run`` at d843faa, coverage report again at e3dc916
     - Its time alone, on 8 or on 2 cores, has not been measured since
       187d5e2.
   * - Large-build array testbench
     - Passed (355 rows) inside ``make coverage-large``, not run since
     - ``make test-array-large`` at 36187e2
     - Outside CI for its build time.
   * - Rate figures of the large build
     - The rate tests other than ``dma_load_beside_matmul`` passed at
       2091219, but only these figures were kept: ``cmd_rate_fences`` 1.00 cycles per fence with 1.00 cycles
       from a record's B response to the next record's AW, and the row
       reduction over rows of eight beats 9.000 cycles per row (9.062 for
       sub_exp with row_sum) against the 10 specified.
       ``dv/tests/README.rst`` gives the small build's figures.
     - ``make test-top-large`` at 2091219
     - The figures of the other rate tests were not recorded from that
       run.
   * - Small-build utilization from memory since the operand release
     - The 92.9% of ``gemm_512_memory`` is of 74331bd. The operand
       release and the split of ``jm_seq`` (2b39388) came later. They pass
       ``make test-seq``, and the large top ran them at 907a750.
     - ``make perf PERF_BUILDS=small`` at 74331bd
     - Not run again since.
   * - ``.ci/run`` on two free cores
     - 90.7 CPU minutes and 4,013 s (66.9 minutes) on two cores beside a
       layout of 8 threads, at a load average of 15 to 25, where the run
       got 1.35 cores on average. At two full cores it would take about 46
       minutes, an estimate that was not measured.
     - ``env -i HOME=$(mktemp -d) PATH=/usr/local/bin:/usr/bin:/bin
       CI=true taskset -c 0,1 nice -n 10 ./.ci/run`` at 187d5e2
     - The run shared the machine with a layout, and no run on two free
       cores was made.
   * - ``.ci/run`` with the latest build settings
     - The large sequencer testbench at -O1 (595fe27) and the control
       testbench at -Og (1b62899) took 44 and 21 CPU seconds off ``make
       test-seq`` and ``make test-ctrl``.
     - ``make test-seq`` and ``make test-ctrl`` at 187d5e2
     - Both came after the last ``.ci/run``.
   * - ``make mutants`` in full
     - The last run of the whole target, with the proofs, was of the 81
       rows up to row 86 (72 killed, 9 proved equivalent). Every one of
       the 100 rows now in the table was later run by ``run.py`` without
       the proofs (91 killed, 9 survived as listed in
       ``known_survivors.txt``), and rows 87 to 99 and 110 to 115 also one
       by one.
     - ``.ci/run`` at 187d5e2, ``make mutants-run`` with the ``run.py``
       of c60aca2, ``run.py --ids`` at 86fe18c, 00d504f and 1285b99
       (``dv/mutants/README.rst``)
     - The rows added after 187d5e2 have not run in ``.ci/run``.
   * - Large-build proof of the commit stages of ``jm_colred`` (mutant 62)
     - Passed once in 212 s
     - ``dv/mutants/equiv.py`` on the RTL of 6ed2abe
     - Left out of ``make mutants`` for its time. The large build differs
       only in the number of commit stages and scale copies.
   * - ``make formal-slow``
     - Task age_top of the scoreboard (every conflict bit points to an
       older command and a grant holds until its command is released, at
       26 entries) passed in 138 s of wall time and 135 CPU seconds
     - ``make formal-slow`` at 1a0ba55
     - Outside CI, because its one task takes over two minutes.
   * - Top-level test on the whole small top netlist
     - Not run on the whole netlist. On the small top netlist of a838706
       every repeated block and the post-processor is verilated and
       compiled into a library of its own, each Verilator run below
       3 GB. The Verilator run of the design around them (529,729 cells
       in 13 modules, about 6 GB expected at the 66 to 76 bytes per byte
       of netlist that the blocks took), its compile and the tests
       ``gemm_s8_s8`` (seed 1021) and ``pp_softmax`` (seed 1208) have not
       run. The command processor, sequencer, DMA, scratchpad, feeder,
       registers, AXI master and scoreboard last passed ``gemm_s8_s8`` as
       netlists at 187d5e2 and 471e8a8 (``make gates-mixed``).
     - ``make gates-top`` on the netlists of a838706
     - Its largest Verilator step must run alone among the large jobs,
       and the layouts and the large-build tests held that slot.
   * - ``make synth`` of the large top and of the large feeder on the
       current RTL
     - ``top_large``, ``feed_tpose_large`` and ``feed_large`` were not
       synthesized on a838706, and no design was synthesized on the RTL
       of the ABORT hold after it. The ``pe_fp4_lane1`` netlist is timed
       alone but not yet inside a large top.
     - ``make synth`` at a838706 (small top, every block and unit), 187d5e2
       and 3c2caa6 for the rest
     - Together about two hours of the shared job queue beside the
       layouts, which did not fit in the time.
   * - House style of the RTL
     - About 100 register assignments still load in every cycle without
       an enable, among them pipeline valids and delay lines, the
       feeder's launch and weight registers, the AXI register slice and
       counters of ``jm_regs``, ``jm_sb``, ``jm_dma``,
       ``jm_dma_pair_fifo`` and the command processor. About 330
       declarations use literal widths, most of them command, record and
       FP32 field widths.
     - read at d3dc86a with a script over every ``always_ff`` block, and
       ``verible-verilog-format`` on every file
     - The read was done once. Registers without a reset were checked by
       name only. ``make lint`` checks the format of ``rtl/`` and
       ``dv/sva/`` and not of the unit testbenches.

Timing
------

The figures of ``make synth`` are in ``syn/README.rst`` (Results). They
are pre-layout, with ideal clocks and no wire delay, and a unit timed alone
carries the 0.52 ns port delays on every port.

.. list-table::
   :header-rows: 1

   * - Limit
     - Figure
     - Measured by
     - Reason
   * - The scoreboard has its own port for every early release, 7 in
       ``jm_mxu_top``, and each port adds one id and region comparison per
       entry on the path from a release port to ``sb_cmd_reg_ready``.
     - 0.396 ns alone. The worst path into the scoreboard has 0.818 ns in
       the large top and 0.844 ns in the small top.
     - ``make synth`` at 3c2caa6
     - The sequencer releases A and B, and the DMA loads and stores, on
       separate ports, because their events can fall in the same cycle.
       The worst path alone runs from a release port to the registration
       ready through about 15 cells.
   * - The address valid of ``jm_cmd_write`` depends on the write response
       of the same cycle, which comes from the B register slice of the AXI
       master and goes on to its address arbiter.
     - Neither the command processor alone nor the large top has its
       worst path there.
     - ``make synth`` at 3c2caa6
     - An OKAY response frees its slot in the cycle it arrives, which one
       record per cycle with four outstanding needs.
   * - The ABORT hold added paths through ``jm_regs``, ``jm_axi_mst``,
       ``jm_cmd`` and ``jm_dma`` that ``make synth`` has not timed.
     - Worst slacks of 0.762 ns (regs), 0.863 ns (axi_mst), 0.471 ns
       (cmd), 0.741 ns (dma_rd) and 0.746 ns (dma_wr_buf), and at least
       0.720 ns on every path through the new signals
     - ``make pnr-synth-<row>`` at b00e2e2 with OpenSTA and the project
       SDC, no wires
     - ``make synth`` of the tops was not run after the change.
   * - ``make synth`` on the RTL of this tree
     - Not run since the abort and CLEAR_ERROR controls of
       ``jm_cmd_control`` and ``jm_cmd_retire``, the failure tracking of
       ``jm_seq`` and ``jm_dma``, the beat ring of ``jm_dma_wr_buf``, the
       read yield of ``jm_spad_arb`` and the write stage of
       ``jm_vpu_out`` changed. The rows that hold them are listed with
       their layout results in ``syn/README.rst`` (Layout results).
     - ``make pnr-<row>`` (``syn/README.rst``, Layout results)
     - A synthesis of the tops takes about 7 GB and did not fit beside
       the layouts and the large-build tests. The write buffer at full
       size had 1.265 ns of register to register slack in a flow
       synthesis at 2d13a79 (OpenSTA, WC, no wires).
   * - Registered copies of the B scale valid and bank bits in
       ``jm_colred`` (``doc/units/array.rst``, Column reduction)
     - 2,062 flops in the large build and 514 in the small build, where
       384 of them hold bits that the columns do not read and stay in the
       top netlist, because the columns are black boxes there
     - not recorded
     - Synthesis does not buffer a net that leaves a kept module, so the
       broadcast to 64 columns is copied once per eight columns.

Layout
------

``make pnr`` fails while any row fails or has no result. Every row with
its figures and commit is in ``syn/README.rst`` (Layout).

.. list-table::
   :header-rows: 1

   * - Rows
     - State
     - Measured by
     - Reason
   * - ``seq``, ``seq_large``, ``dma_rd_pack``, ``cmd_decode``,
       ``feed_wtcol``, ``spad``, ``pe_col``, ``acc_slice_large``,
       ``vpu_src``, ``vpu_reduce``, ``sfu_reduce``, and the cut rows
       ``cmd``, ``dma``, ``dma_rd``, ``dma_wr``, ``feed``, ``pe_array``
       and ``colred``
     - Not run
     - ``make pnr-report``
     - Not reached in the time available. The rows are laid out two or
       three at a time with no other large job beside them, and took 4 to
       53 minutes each with 2 or 3 threads on a shared machine. The
       sequencer, ``cmd_decode``, ``feed_wtcol``, ``spad``, ``pe_col`` and
       ``acc_slice_large`` need an hour or more each, and ``spad`` about
       19 GB, as the cut row ``vpu`` did. None of them holds RTL that
       changed since 8f7d09a, and ``spad`` has the same RTLIL as there
       (``syn/same_rtlil.py``).
   * - ``acc`` (cut row)
     - No result. The out-of-memory killer stopped the detailed router at
       23.9 GB in its third guide iteration, on a core of 190 um at 1.5%
       utilization with the pins on one layer.
     - ``make pnr-acc`` at c88cff6
     - The router's memory grows with the core area. Since fd26977 the
       cut rows under 20% place their pins on two layers of each
       direction, and ``acc`` runs at 6%, which has not been laid out.
   * - ``axi_mst_large``, ``cmd_fetch``
     - Passed with the earlier minimum input delay of 0.20 ns
     - ``make pnr-<row>`` on the commits of ``syn/README.rst`` (Layout
       results)
     - Not laid out again with the 0.10 ns of the current SDC in the time
       available. Their hold at BC depends on it wherever an input enters
       a flop directly, as in the rows laid out again, which needed 0
       to 1,839 hold buffers.
   * - Hold margin of inputs that enter a flop directly
     - The least hold slack after routing is 3 ps at BC in ``acc_slice``
       and 3 ps at WC in ``feed_launch``, with 700 and 160 hold buffers
     - ``make pnr-acc_slice``, ``make pnr-feed_launch`` at ab8d2cd
     - The 0.10 ns minimum input delay leaves a flop that captures an
       input directly less than its own clock latency, so the repair
       buffers every such path to the margin and no further.
   * - Combinational paths from an input port to an output port of a row
     - 1.04 ns of the 2.08 ns clock
     - ``make pnr-iopath-<row>`` (``syn/README.rst``, Sizing)
     - Every port of a row carries the budget of the interface
       specification. Inside the design such a path usually starts and
       ends at flops of the neighbours and has more time, which ``make
       synth`` times, but a row that fails only on such a path fails.
   * - Reduced rows ``dma_wr_buf``, ``vpu_src``, ``feed_tpose``
     - Storage laid out at a reduced size (``syn/README.rst``, Reduced
       sizes). ``feed_tpose`` passed at 8-byte lines.
     - ``make pnr-feed_tpose`` at 531733d
     - These storage arrays are past 40,000 cells. Their storage paths at
       full size are timed only by ``make synth``.
   * - Cut rows
     - The ports of a cut carry the port budget, and a cut row can hold
       logic that constants from the removed children would remove in the
       whole unit. Of the ten, ``vpu_lanes_out`` passed.
     - ``make pnr-vpu_lanes_out`` at 687d2ef
     - The budget is an assumption, not the timing of the removed
       neighbour. The large build's parents and the wider parts of its
       split units have no rows.
   * - Units laid out by file
     - The DMA (221,503 cells in ``make synth``, small build) and its
       engines (67,023 cells for ``jm_dma_rd`` and 142,967 for
       ``jm_dma_wr`` in the flow's synthesis with the engine boundaries
       kept, RTL of 471e8a8), the command processor, the feeder and the
       post-processor outside its lanes are past 40,000 cells.
     - ``make synth``, flow synthesis at 471e8a8
     - ``cmd_decode`` stays whole, because its registers cut from its two
       combinational stages were 67,261 cells against 45,154 for the
       whole module.

Limits of the design
--------------------

.. list-table::
   :header-rows: 1

   * - Limit
     - Figure
     - Measured by
     - Reason
   * - The write response of an ABORT write waits until every burst that
       fetch, signal writes and the DMA engines had handed to the AXI
       master is presented, and register reads wait behind it.
     - Up to three address handshakes on each channel under ARREADY or
       AWREADY backpressure, and one cycle more than any other register
       write with nothing waiting
     - ``doc/interface.rst`` (Abort), ``make top-small-abort_acted_cycle_backpressure``
     - No new burst may come up after the response, and a burst that a
       requester has already counted cannot be withdrawn.
   * - At most eight commands are issued and not yet retired, so only
       seven younger commands can run beside a long command at the head of
       the ring.
     - ``dma_load_beside_matmul`` loses about 10,300 cycles on the large
       build (Failing tests)
     - ``make top-large-dma_load_beside_matmul`` at 49d8495
     - Commands retire in ring order, and the retirement queue has one
       entry per command id (RETIRE_DEPTH 8, CMD_ID_W 3).
   * - A DMA load on the large build loses every cycle in which another
       port is granted the bank of its next line.
     - 0.82 to 0.83 lines per cycle beside a matmul
     - ``make top-large-dma_load_beside_matmul`` at 49d8495
     - The DMA presents its lines one at a time in order and receives one
       line per cycle, so a refused cycle is never made up.
   * - Completion records go out at one per cycle only while the memory
       answers each record in the cycle after its W beat.
     - 1.24 cycles per command for a ring of short commands at one cycle
       of memory latency, large build
     - ``make test-ctrl`` at b8f9d5d
     - At most four record writes may be outstanding, and with the
       register slices on AW, W and B a record returns four cycles after
       its address handshake at the earliest.
   * - The cancel and abort sweeps write one record at a time.
     - One AXI round trip per swept command
     - none
     - They run once per error or abort.
   * - A matmul that stages operands starts beside the held buffers of
       earlier matmuls only when its buffers lie outside theirs or have
       exactly the same slot addresses. Otherwise it waits until every
       staging buffer is free.
     - Four 256 x 256 x 256 INT8 matmuls from memory reach 59.3% on the
       large build
     - ``make seq-rate`` at f2f419c
     - Buffers that overlap in part would need a check per buffer. Each
       of these matmuls also reads its first B panel of two N tiles before
       its first pass.
   * - The first pass of a matmul with B panels waits for its first panel.
     - About 2,700 cycles for the 512 cubed INT8 matmul of the large build
       with A resident (A rows 0 to 63 and a panel of 128 KiB)
     - reckoned at one beat per cycle (``doc/units/seq.rst``, Rate)
     - A narrower first panel would start sooner, but the panel of the
       second N tile would then be read during the first N tile, while A
       already fills the bus.
   * - Utilization from memory falls with the staging region.
     - 49% on the large build with a 256 KiB region, where A cannot stay
       resident, and 56% to 61% on the small build with 64 or 128 KiB
     - ``make seq-rate`` at f2f419c (stand-ins)
     - A resident A needs a region that holds all of A beside the
       staging buffers (``doc/interface.rst``, Staging region).
   * - A transposed A in memory is never held resident.
     - none
     - none
     - It would need one request of up to 65,536 stored rows, so it is
       streamed by K groups at the rate its bursts allow.
   * - A transposed A pass that starts or ends inside a transpose block (L
       rows, 2L at E2M1) still reads one whole line of each of its k_valid
       stored rows for that block.
     - Short passes and passes that start inside a line launch below one
       row per cycle. At E2M1 on the large build this holds for every pass
       whose first row is not a multiple of 128.
     - none
     - The rows of a block are launched only after the whole block has
       arrived (DR-9). ``make test-feed`` checks the launch rate of
       transposed A only for passes that fill whole blocks.
   * - The transpose and column buffers of the feeder are flops.
     - 131,072 bits for A and 65,536 for B on the large build (663,704 and
       366,582 cells), 32,768 and 8,192 on the small build
     - ``make synth`` at 3c2caa6
     - A block is written by stored row and read by array row in the same
       cycles, which one macro port cannot serve.
   * - Small-build FP8 split rows must keep three spacing rules, which
       ``jm_pe_array_chk`` asserts.
     - Up to 8 cycles where a command of another format ends
     - none
     - The split mode uses a shorter weight skew for columns 8 to 15, and
       the feeder keeps the rules with an invalid row or a delayed weight
       write.
   * - A scale group that crosses a line boundary and shares neither line
       with the group before takes two cycles in the picker.
     - One cycle per such row, large build only
     - none
     - Only the large build has groups of more than one byte.
   * - The accumulator's abort wait (ABORT_FLUSH, ARRAY_LAT + COLRED_LAT + 1
       cycles) relies on ``COLRED_LAT`` of ``jm_pkg``, which
       ``jm_colred_col`` does not use to set its stage count.
     - Without the wait a release race has a window of 16 cycles on the
       small build
     - found by ``random_ring_errors`` (seed 2323) on the large build
     - ``jm_acc_abort_chk``, bound to the top only, asserts that a row on
       the array edge reaches column 0 exactly ARRAY_LAT + COLRED_LAT
       cycles later and that no row of a half is in flight when an abort
       releases it. A change of the reduction latency is therefore caught
       only by the top-level tests.
   * - Staging buffers and a matmul's A are released by counting launched
       rows (``feed_regs_row_launch``), and B by counting weight loads
       (``feed_seq_wt_loaded``).
     - none
     - none
     - This relies on the feeder reading nothing of a pass after its last
       row is launched and nothing of its B after its weights are written.
       ``jm_release_chk`` asserts both but is bound only in the top-level
       tests, so a change of the feeder's read order is caught by ``make
       test-top`` and not by ``make test-feed``. Its checks rest during an
       abort and from a failed completion until the abort.
   * - The CORDIC stages carry 48 bits per coordinate, and the GELU and
       k ln2 stages hold multipliers of up to 37 x 18 and 10 x 53 bits.
     - The lane meets 2.08 ns with 0.574 ns and a stage with 0.343 ns
     - ``make synth`` at 3c2caa6
     - Tanh keeps its relative accuracy down to 2^-12 only with 44
       fraction bits.
   * - The first row of a post-process with chan_scale or bias reads its
       vector lines through the one read port beside its source lines.
     - 0.969 (chan_scale) and 0.941 (both vectors) beats per cycle for 16
       rows of 256 columns on the large build, 1.000 on the small build
     - ``make test-vpu`` at aded6c7
     - The vectors are read once per command, because the scratchpad can
       change between commands. Every row after the first runs at one
       beat per cycle.
   * - A post-process row whose vectors are longer than the 128 held lines
       (2,048 columns large, 1,024 small) reads the lines past the 128th
       again in every row.
     - With both vectors 0.969 beats per cycle at 129 lines and 0.500 at
       256 on the large build, 1.000 and 0.800 on the small build
     - ``make test-vpu`` at aded6c7
     - Each vector is held in one RAM of 128 lines. Longer rows would need
       more macros.
   * - The held vector lines use RAM macros.
     - 16 macros of 128 x 64 bits on the large build, 8 on the small
       build
     - ``make synth`` at 3c2caa6
     - A flop store of 128 lines per vector would hold 131,072 bits on the
       large build.
   * - A post-process with 4-byte input on the large build whose
       destination rows leave gaps between them can lose a cycle where
       the end of a row meets the source read on a scratchpad bank.
     - 16.041 cycles per row of 16 beats from FP32 to FP32 at destination
       0x400C0 with a destination stride of 0x480, and 16.000 at 0x40200
       with the same stride and at every placement of packed rows
     - ``make test-vpu-rate`` (``tb_vpu_spad``, large build)
     - The next destination line goes first when it lies on another bank
       than the read. Two lines in a row of one bank (lines 0x7F and 0x80
       of every 256, or the last line of a row and the first of the next
       across a gap) leave no choice, and the line is then shown late,
       which the beat queue absorbs only a few times per command. A third
       line in the write stage would remove most of these cases and was not
       built.
   * - A post-process with normalize spends one extra beat per row.
     - none
     - none
     - The row value passes through the special-function unit as a
       reciprocal ahead of the row.
   * - A post-process with row_max or row_sum on the large build idles one
       cycle after every fourth beat of a row.
     - none
     - none
     - A chunk arrives every beat, and the partial of chunk j + 4 needs the
       5-cycle sum of chunk j.
   * - The queue of reduction lines has no credit, and its overflow is
       asserted in ``jm_vpu_out_chk``.
     - none
     - none
     - A reduction line holds 8 or 16 rows of at least one beat each, and
       reduction lines take the write port first.
   * - The drain keeps one beat per cycle only while the post-processor
       pipeline is shorter than its 128-entry beat queue.
     - 119 cycles with SFU_LATENCY = 91
     - none
     - The lane pipeline cannot stall, so every beat in flight holds a
       queue entry.
   * - A tile range, registered by the oldest command after younger ones,
       must lie inside a range of its own of the same kind, and at most
       RESERVED (2) may be held at a time.
     - none
     - none
     - A younger command that was already granted is not stopped, and more
       tile ranges than reserved entries can deadlock a full table. No
       unit of ``jm_mxu_top`` registers such a range.
   * - A strided scratchpad range is registered as its bounding range.
     - none
     - none
     - Two commands whose strided ranges interleave without sharing a byte
       run one after the other.
   * - A read beat or write response with an ID that the engine did not
       issue is dropped by ``jm_axi_mst``, but its RLAST or B still lowers
       the count of outstanding bursts, which can wrap and hang the
       engine.
     - none
     - none
     - The AXI4 protocol lets the memory answer only the IDs it was given.
       ``jm_axi_mst_chk`` asserts that every R and B matches an
       outstanding burst of its ID.
   * - DMA traffic of a failed matmul
     - The DMA learns that a sequencer job failed when the failing
       descriptor's engine reports done, not at the error beat, so bursts
       walked in between are still issued (8 of 72 in the DMA testbench's
       failure phase). Write bursts already planned or buffered are
       issued too. The DMA keeps only the latest failing job, so when two
       jobs fail before the drain the earlier one's descriptors run
       normally.
     - ``make test-dma`` (failure phase), ``make test-seq``
     - The sequencer reports the failure only once no descriptor of the
       job is on offer or in the DMA, so the record still follows the
       last beat and response of the job. Only the drain takes longer.
       The depth of 4 of the sequencer's done queues comes from the three
       jobs that can have descriptors in flight, which is reasoned and
       not proved.
   * - Matmul drain rate with C in memory
     - The condition of the drain row of Rates is needed but not enough.
       With a staging region of 16 KiB (T = 128) the store of each C
       buffer completes within the drain of the other, and a drain-bound
       512 x 64 x 16 INT8 matmul still takes 4.35 cycles per row of 4
       beats on the small build, against 4.0.
     - A probe on the small build at 6a8519a, not kept
     - Tile n + 2 must also be taken and computed before its own drain.
       The specification states the store condition only.

Limits of the verification
--------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Limit
     - Measured by
     - Reason
   * - Random start of memories
     - Verilator draws one random value per variable, so every word of a
       memory starts with the same value for a given seed, in the RTL
       (RAMs, FIFOs, register files) and in the testbenches alike.
     - Probe module on Verilator 5.052, outside the repository
     - A fault that confuses one unwritten word with another is not
       found by the random start.
   * - Rules of the specification without a test of their own
     - The register read order against a write accepted in the same
       cycle, the ERR registers after an abort that takes precedence over
       a drain, the choice of the oldest of several failing commands, a
       W1C clear on the edge of a set, and the bound of t+2 on rows that
       enter the array after an ABORT response are stated from the RTL and
       from probes of the small build. No kept test checks them directly.
     - Probes on the small build at 6a8519a, not kept
     - Found when the points were written into the specification.
   * - Outstanding count on an edge at the limit
     - The rule lets a burst be accepted on the edge on which another
       ends at the limit of 64 reads or 32 writes. The design never did
       so in ``cover_reads_writes_at_limit``, which counts such edges
       (0 of each).
     - ``make top-small-cover_reads_writes_at_limit`` at 835e2b0
     - The memory model checks the count after every edge, so a design
       that used the allowance would be checked, but no test forces it.
   * - RING_SIZE bits in a disabled byte
     - No test writes RING_SIZE with a bit set only in a byte whose
       WSTRB bit is 0. The specification takes the value after the byte
       enables, and the model does the same.
     - ``ring_size_high_bits`` (reading of the test)
     - Every case of the test sets its high bit in an enabled byte.
   * - Scoreboard proofs
     - The live and stall proofs are complete for tables of 3 and 2
       entries, not for the 26 of the top level, where only age_top and
       order_top are proved.
     - ``make formal-sb``, trial runs at 81c50b3
     - At 26 entries k-induction returns a counterexample to induction at
       depth 4, and abc pdr gave no result on the live task within 900 s.
       ``doc/units/sb.rst`` (Verification) gives what is proved and what
       is argued, and ``jm_sb_chk`` asserts the properties in every
       simulation.
   * - DMA completion-order proof
     - Bounded at 10 cycles, with engine stand-ins, order FIFOs of 4 and
       holding FIFOs of 2
     - ``make formal-dma`` (task order)
     - abc bmc3 took 11 s for cycle 10 and 89 s for cycle 11.
       ``jm_dma_chk`` checks the order in every simulation.
   * - Command processor proofs
     - Bounded at 12 cycles with an 8-slot ring, stand-ins for fetch,
       decode, the engines and the scoreboard, and OKAY on every write
       response. Record and signal write errors and an error drain with a
       younger command still in its engine are not explored.
     - ``make formal-cmd`` (tasks order and stop)
     - abc bmc3 took about 100 s for cycle 12 and 300 s for cycle 13.
       ``jm_cmd_chk`` asserts the same properties in every simulation.
   * - Known survivors 17, 30, 31, 37, 40, 61, 62, 64 and 70
     - Proved equivalent in 339 s with ``--jobs 2`` at a load average of
       about 24, 232 s of it for the ten proofs of rows 61, 62 and 64
     - ``make mutants-equiv`` at f98d504
     - The proofs run Yosys, ABC and SymbiYosys through ``equiv.py``
       instead of eqy or mcy, which the requirements name, because a
       miter with a stated invariant was needed where the mutated register
       differs from the clean one in unobserved cycles. Mutant 30 is proved
       under the abort protocol that ``make formal-cmd`` (task abort)
       proves.
   * - Mutant rows whose text stands on several lines of its file
       (rows 13, 14 and 15)
     - The line nearest the drawn line number is mutated.
     - ``dv/mutants/run.py``
     - That line may not be the line that was drawn.
   * - DMA rates of the unit testbench
     - Measured with a scratchpad that accepts every request or a random
       90% of them, not behind the arbiter
     - ``make test-dma`` at 6ed2abe
     - The feeder is served first in every bank, so the rate beside a
       matmul equals the unit figure only where the feeder leaves the bank
       free. The top-level rate tests measure it behind the arbiter.
   * - ``dma_load_stream_rate`` at latency 0
     - One load at a time gave 0.937 to 0.940 beats per cycle, close to
       the bound of 0.95, and 0.541 at latency 200
     - ``make top-small-dma_load_stream_rate``
     - The run at latency 200 is the one that separates the designs.
   * - ``dma_load_stream_64k``
     - Compares only the last four of its eight loads with the model on
       the small build
     - ``make top-small-dma_load_stream_64k``
     - not recorded
   * - Scratchpad arbitration
     - Only the wait bound is checked, not the round-robin order among
       the ports other than the feeder.
     - ``make formal-spad``, ``make test-spad``
     - not recorded
   * - Subnormal block sums
     - 20 to 30 per seed in the array test, so subnormal rounding is
       lightly exercised end to end
     - ``make test-array``
     - not recorded
   * - FP results near FP32 overflow in ``dv/py/gemm_check.py``
     - An element is held to the error bound only when no block sum or
       partial sum can reach FP32 overflow. Otherwise an infinity of a
       sign that can overflow, or NaN when both can, is accepted, and the
       element is compared bit for bit with the model only.
     - ``make test-top``
     - not recorded
   * - FP32 roundings inside the design
     - ``dv/py/fp_round_check.py`` repeats the roundings of the model, and
       the design's results are compared with the model bit for bit.
     - ``make test-top``
     - Block sums and partial sums are not visible at the top level.
   * - DR-15 at the top level
     - On the small build, where CI runs ``gemm_fp_dr15``, a pass of K =
       32 holds one block, so the test checks results only.
     - ``make top-small-gemm_fp_dr15``
     - The case needs a pass that holds more than one block, which only
       the large build has.
   * - DR-9 at the top level
     - ``dr9_trans_contention`` runs transposed GEMMs beside loads and
       post-processes, and its share of refused feeder requests is not
       known. The 30% to 80% refusal case runs in ``make test-feed``
       only.
     - ``make top-small-dr9_trans_contention``
     - The top level cannot make the scratchpad refuse feeder requests.
   * - ERR_ADDR at the top level
     - Accepted when it is the address of any burst or beat that got an
       error response in the run
     - ``make test-top``
     - The test does not tie an error response to the failing command.
   * - Reach of the concurrency and error tests
     - ``dr14_younger_error_in_flight``, ``dr3_error_array_busy``,
       ``dr18_abort_mid_tile`` and ``abort_every_engine`` check that their
       case was reached from samples taken a few cycles after the event.
       ``err_mm_prefetch``, ``err_mm_c_store`` and ``err_post_in_flight``
       do not check that other commands were running when the error
       arrived.
     - ``make test-top``
     - not recorded
   * - Order checks of the model
     - The random rings swap only neighbouring loads, stores and matmuls.
       The memory-order check takes matmul operands in memory, and loads
       and stores of more than 4,096 rows, by their bounding range.
     - ``make test-top``
     - Post-processes and commands across fences, signals, waits and
       interrupts keep their places.
   * - Release points at the top level
     - A load that starts within one counter read (about ten cycles) of
       its release point is not caught. C and the channel vectors are
       checked by results only.
     - ``order_release_a``, ``order_release_b``, ``order_release_held``
     - A release is seen only through the first AR of a load behind the
       matmul and ACTIVE read back to back, and completion is not visible
       at the ports.
   * - Ordering at the ports
     - An interrupt bit, a semaphore add or RING_HEAD that changes within
       a few cycles of an earlier record response is not caught. A write
       after a write across a fence is checked only between a store and a
       signal write, and a wait freed by software from the cycle in which
       the SEM write was started.
     - the tests of ``jm_test_sync.cpp``, both builds
     - The tests see registers only through AXI4-Lite reads taken in turn
       and assign bursts to commands by address and ID. Their checks were
       seen to fail only in tests run by hand on rings other than the one
       submitted, because no design with an ordering fault was at hand.
   * - Landing order of completion records
     - The testbench memories apply writes in the order of the AW
       handshakes, so no test sees a record land before an earlier one.
     - ``cmd_rate_fences``, ``order_records_slow_b``
     - A host that reads the records of a fence ring as they land relies
       on that ordering of its memory system.
   * - Landing cycle of a register write
     - ``jm_regs_chk`` asserts that every write strobe to the command
       processor comes in the first cycle of the write response and that
       no read is taken in it. That SEMi and RING_HEAD show in
       ``cmd_regs_status`` from the next cycle is not asserted, and no
       read data is compared with the value written.
     - ``make test-ctrl-small CTRL_SEEDS=1`` on a copy of 09bb67b, not
       kept
     - The strobe assertion was seen to fire only on that copy, whose SEMi
       strobe was also raised in the cycle in which the write is taken.
   * - RING_SIZE and RING_HEAD writes refused while busy
     - A refusal with only records in flight is checked by no test.
     - ``ctl_enable_clear``
     - The design refuses both while STATUS.BUSY is 1, and the model, which
       has no timing, only while a wait blocks. The harness compares
       every ``write_reg`` response with the model, so the tests write
       them while disabled only once the engine is idle.
   * - CYCLES_HI and ACTIVE_HI
     - The latch of a non-zero upper half is not checked at the top level.
     - ``ctl_reg_responses``
     - The counts stay below 2^32 and the testbench cannot preset them.
   * - SEM write in the cycle of a signal add
     - A same-cycle write that loses the add looks like a write one cycle
       after it and is not caught.
     - ``ctl_sem_same_cycle``
     - The add is not visible at the ports, so the test sweeps the write
       over every offset across it and checks for the sum or the written
       value.
   * - ERR registers after an abort during an error drain
     - ``ctl_abort_halt_drain`` accepts ERR_CAUSE 0 or the cause of the
       failing command and does not read ERR_INDEX or ERR_ADDR.
     - ``make top-small-ctl_abort_halt_drain``
     - The specification sets them at the halt, which the abort prevents.
   * - Order of DMA commands with overlapping rows
     - Checked by results only
     - ``dma_overlap_rows``
     - The testbench does not see whether the DMA offered the younger load
       while the store was still reading.
   * - Row rate tests
     - They pass at 0.95 of the specified rate, so normalize passes with
       up to 1.47 extra cycles per row of eight beats and a reduction on
       the small build with up to 0.42 idle cycles per row. Only rows of
       eight beats, FP32 in and out, are measured.
     - ``pp_rate_normalize``, ``pp_rate_reduce``
     - The margin is that of the DMA rate tests.
   * - Rate of completion records
     - One record per cycle is seen only within groups of eight that fall
       due together, and the test times the record AW handshakes, not the
       W beats.
     - ``cmd_rate_records``
     - The retirement queue holds eight, and on the small build a ring of
       short commands is fetched at one per four cycles.
   * - Model against the timing stand-ins
     - 90.3% estimated for ``gemm_512_memory`` on the large build against
       81.1% measured. Of the 7,654 idle cycles, 2,876 wait for a staging
       group, 1,643 for an accumulator half, 1,345 are the drain and store
       after the last pass, 964 weight loads not hidden and 484 the C
       buffer or its store.
     - ``make seq-rate`` at f2f419c, ``make perf PERF_BUILDS=large`` at
       907a750
     - Most of the difference of about 3,900 cycles lies in the group
       waits. The stand-ins return a group at a fixed rate, while the
       four-beat B bursts share 64 reads in flight with the A rows.
   * - X check of the unit netlists
     - The check covers the 400 cycles after reset with no valid
       asserted. Payload inputs are X, every other input is held at 0,
       the SRAM models start with random contents rather than X, and the
       PE array and the post-processor are checked around stubs of their
       columns and lanes.
     - ``make gates-x``
     - The check is of the reset state (``syn/README.rst``, X check).
   * - Coverage files of earlier builds
     - The report writes the SHA-256 of every file of ``rtl/`` when it
       runs, not when the testbenches were built, so a coverage file left
       from a build of other sources is not detected.
     - ``make coverage-report``
     - ``make coverage`` and ``make coverage-large`` remove the old files
       first.
   * - Specified behaviour without a test
     - ``dv/tests/README.rst`` (Test plan) lists the rules of the interface
       specification that no test checks, with their reasons. The reading
       of the test plan against ``doc/interface.rst`` that found them was
       not exhaustive.
     - read by hand
     - Each rule has its reason in the test plan.

Coverage
--------

``make coverage`` and ``make coverage-large`` pass their 90% targets (the
measured results of ``README.md``). The table gives the units whose lines
or branches the large build's merge leaves unhit. The 151 cover points
are all hit (acc 4, axi 1, cmd 52, dma 12, sb 4, seq 2, sfu 55, spad 21).

======  ========================  ========================
Unit    Lines                     Branches
======  ========================  ========================
acc     104 of 106 (98.1%)        67 of 68 (98.5%)
cmd     541 of 544 (99.4%)        246 of 255 (96.5%)
colred  65 of 73 (89.0%)          71 of 72 (98.6%)
dma     292 of 292 (100.0%)       200 of 202 (99.0%)
feed    288 of 300 (96.0%)        181 of 194 (93.3%)
regs    108 of 108 (100.0%)       97 of 98 (99.0%)
seq     537 of 537 (100.0%)       271 of 274 (98.9%)
vpu     567 of 590 (96.1%)        254 of 281 (90.4%)
whole   3,186 of 3,234 (98.5%)    1,793 of 1,850 (96.9%)
======  ========================  ========================

The table is of ``make coverage-large`` at 36187e2, which leaves out
``mm_dr7_u8_mem`` because K = 65,536 with operands in memory takes hours on
the instrumented top. Every line and branch of the other units is hit:
array (56 lines, 57 branches), axi (35, 32), common (200, 88), mxu_top (17 lines, no branch),
sb (37, 36), sfu (266, 147) and spad (73, 46). Of the 48 unhit lines,
38 are unhit in both builds and 10 are reached only by the small build
(the split paths of ``jm_feed_wt`` for the folded array and the ``fp8``
function of ``jm_acc_slice``). The 16 lines that only the large build has
(three operand pipes of the later chain links in ``jm_acc_slice``, 13 in
``g_large_combine`` and ``g_narrow`` of ``jm_colred_col``) are all hit.

The 38 lines unhit in both builds, counted at 36187e2, are these.

* 34 lines and 26 case items of functions whose ``case`` items or ``if``
  arms end in ``return`` (``engine_of`` of ``jm_cmd``, ``lsb_exponent`` of
  ``jm_colred_col``, five functions of ``jm_vpu_cvt`` and ``size_log_of``
  of ``jm_vpu_issue``). Verilator 5.052 never counts such an arm, as a
  stand-alone function with three of them showed, so they are not
  excluded.
* 4 lines of ``jm_feed_pick`` that take a scale group from two held
  lines. The block scale layout places the groups of a pass one row of
  scales apart, which reads as unreachable by a legal command. That was
  reasoned from the code and not proved, so the lines are not excluded.

The lines of colred are below 90% on both builds (53 of 61, 86.9%, in
``make coverage`` at 1bbf03b), and the whole figure carries them.

