Design review
=============

Before design work, concrete cases were worked through the architecture.
Each row gives a failing case, its severity, the fix taken into the
architecture (or the reason for none) and the tests or runs that check it.
The state of every test is in ``dv/tests/README.rst`` and
``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-1
     - critical
     - Ring of load A, load B, matmul into RC, store RC. The store reaches
       the DMA before the sequencer has registered its drain write to RC,
       finds no older write and copies stale C. A load placed after a
       matmul can likewise overwrite its resident A panel between N tiles.
     - Every scratchpad range of a command is registered at decode, in
       ring order, so age is ring order. A queue head enters its engine
       only when all its ranges are granted.
     - Top-level ``dr1_slow_loads`` (slow read data, fast writes, a load
       into A after the matmul, small build). ``make test-ctrl``
       concurrent (every engine handshake checked against the ranges of
       older unfinished commands). ``make test-sb`` and ``make formal-sb``
       (scoreboard unit, ordering proved by induction for tables of 3, 8
       and 26 entries). ``jm_release_chk`` in every top-level test (no unit
       touches a range its command has released)
   * - DR-2
     - high
     - A load at the DMA queue head waits for a running matmul's read of
       RA while the matmul's B prefetch queues behind it on the same DMA.
       A post-process holding the post-processor blocks the matmul's last
       drain.
     - A waiting command holds no engine. The sequencer's prefetch and
       store traffic has its own DMA queue, served first, and a waiting
       load or store is passed by at most four of its descriptors.
       Scoreboard entries are reserved for the oldest command, so it can
       register while younger commands fill the table.
     - Top-level ``dr2_b_mem_resident_a`` (matmul with B in memory and
       resident A, a load into A and a post-process of C, small build).
       Top-level ``pp_dr2_drain`` (post-process commands
       of C queued behind and between matmuls, small build). ``make
       test-ctrl`` concurrent (heads wait for their grants outside the
       engines)
   * - DR-3
     - high
     - SLVERR on burst 5 of a load while a matmul that reads its region
       waits on the scoreboard. Nothing releases the waiter and no record
       is written. Outstanding reads of the failed job can reach a
       restarted engine.
     - On error, entries and waiters of younger commands are flushed, a
       blocked semaphore wait is released, the array empties, every
       outstanding AXI transfer drains, then younger commands retire as
       CANCELLED.
     - Top-level ``dr3_load_error_waiter`` (SLVERR and DECERR on burst 5
       of a load that a younger matmul waits on), ``err_load_read``,
       ``err_store_write``, ``err_fetch``, ``err_record``,
       ``err_signal_write``, ``err_random_reads``, ``abort_dma`` (small
       build). ``dr3_load_error_mem_waiter`` (the same with B and C in
       memory). ``dr3_error_array_busy`` (a
       younger matmul in the array and a waiter behind it).
       ``random_ring_errors``. DMA unit test error phases. ``make
       test-ctrl`` failing load with a waiter
   * - DR-4
     - high
     - SLVERR on the write of command 7's record gives command 7 a second
       record, and a completion ring base that decodes to DECERR makes
       the cancel sweep loop.
     - Record errors have their own causes. RETIRED advances only on OKAY,
       no record is issued once a record write has failed (at most three
       issued behind it may still land), and the slot of the first command
       without a record is latched.
     - Top-level ``err_record`` (small build). ``make test-ctrl`` record
       error with records in flight, and resume
   * - DR-5
     - high
     - Matmul E4M3 x E4M3 followed by E5M2 x E4M3 while rows of the first
       are still in the array and reduction when global mode bits switch.
       With M = 1 the drain starts before the last column's update lands.
     - A pass tag (formats, half, row, first and last markers) travels with
       each row and sets the mode in the PEs, reduction and accumulator.
       The drain waits for the last-row marker at the last column's write
       port.
     - ``make test-acc`` (M = 1, drain after the last column).
       ``make test-pe`` (formats switching row by row). Top-level GEMMs
       with M = 1 (small build). Top-level ``gemm_fp_back_to_back``
       (six matmuls of five format pairs with no wait between them)
   * - DR-6
     - medium
     - tanh(2^-40) returns 0 from fixed-point CORDIC, tanh(-0) returns +0,
       and tanh(-88.5) overflows to -Inf in the quotient form.
     - tanh returns x below 2^-12 and uses 1 - 2/(e^2|x| + 1) for large
       arguments with the sign applied last.
     - ``make test-sfu`` (``dr6`` run, RTL against the model and the exact
       results). ``make sfu-accuracy`` (exponent boundaries, -0,
       subnormals and saturation)
   * - DR-7
     - medium
     - 255 x 255 at K = 65,536 gives 0xFE010000, which a signed conversion
       reads as -33,488,896, so saturating INT8 output gives -128.
     - The signedness travels with the accumulator, and unsigned sums
       convert as unsigned.
     - ``gemm_u8_u8_max_k`` at the largest K the scratchpad holds
       (sums near 2^29, raw INT32). Top-level ``cvt_dr7_u8_sum``
       (K = 65,536 with transposed B, INT8 and FP32 outputs).
       ``cvt_uint32_limits`` (0xFE010000 and other UINT32 sums above 2^31
       converted by a post-process). Top-level ``mm_dr7_u8_mem``
       (K = 65,536 with A and B in memory, plain and transposed, sums
       from 0xE1000000 to 0xFE010000 as INT32, INT8, FP32 and BF16)
   * - DR-8
     - critical
     - Large build, FP8, M = N = 512, K = 128: a tile computes in 1,024
       cycles but drains in 2,048, so the next tile on the same half
       overwrites rows before they are drained.
     - Each accumulator half has an ownership flag taken by the sequencer
       and released by the drain. Tile time is max(passes x M, M x C / L).
     - ``make test-acc`` (ownership, drain backpressure). Top-level
       ``gemm_chain`` (small build). Top-level ``gemm_fp_short_k`` (one
       pass per tile, M = 513 and 600)
   * - DR-9
     - high
     - Transposed A. One row FIFO of the skew runs empty for a cycle
       because its read lost a bank cycle, so that array row slips by one
       and later products land on the neighbouring output row.
     - A row is launched only when all its elements and scales are
       present, decided once per row, and fixed delay lines give the skew.
       Transposed A is gathered a block at a time into a double buffer.
     - ``make test-feed`` (transposed A and B at 30%, 55% and 80%
       scratchpad refusal with every element checked, then no bubble
       with the scratchpad free). Top-level ``dr9_trans_contention``
       (transposed A, B and both for INT8, FP8 and E2M1 beside loads and
       post-processes, which stand in for refusals because the top level
       cannot force them) and
       ``mm_trans_int``, ``mm_trans_fp8``, ``mm_trans_e2m1`` (small
       build)
   * - DR-10
     - medium
     - 512 cubed INT8 with C stored to memory: the last tile's store waits
       for its whole drain (about 88%). With operands in memory the first
       N tile waits for all of A (about 80%).
     - Drain and store proceed in row groups. With a resident A the first
       N tile runs in sub-tiles of T_MIN rows (64 large, 32 small) behind
       the arriving A, and the last N tile halves its tiles when a tile has
       more than 8 passes. B is read in
       panels of up to four N tiles, and C passes through a ring of 32
       units.
     - ``make perf`` (``gemm_512_spad`` against 90% in the scratchpad,
       93.1% on the large build at commit cf29828, and ``gemm_512_memory``
       against 80% with A, B and C in memory at 200-cycle latency, 81.1%
       on the large build at commit 907a750 and 92.9% on the small build
       at commit 74331bd).
       ``make seq-rate`` estimates the schedule against timing
       stand-ins. C is stored in row groups behind the drain. Every
       matmul with more than 8 passes per tile halves the tiles of its
       last N tile down to T_MIN, and ``make test-seq`` runs them on every
       placement of A and in every input format. With 8 passes or fewer
       only a matmul with a resident A runs its last N tile in shorter
       tiles.
   * - DR-11
     - high
     - Neither build can be laid out, nor the large build synthesized flat,
       within 24 GB. The large array alone is about 5 million cells.
     - make pnr runs units under 40,000 cells whole and the others as
       their submodules, one repeated part or a reduced size. make synth
       is hierarchical. The PE, reduction column, accumulator slice,
       feeder buffers and post-processor are synthesized once and read by
       the tops as timing models.
     - ``make synth``, both tops at 187d5e2 with their blocks as timing
       models: large top 17,688,874 cells, 0.209 ns, small top 2,649,464
       cells, 0.299 ns, both on the command processor's status path.
       Every block and unit has a figure of its own (3c2caa6, or 187d5e2
       for the units changed since), read by those tops
       (``syn/README.rst``, Results). ``make pnr`` results are given per
       row in ``syn/README.rst`` (Layout results), and the rows that do
       not pass or have no result in ``doc/known_issues.rst`` (Layout).
   * - DR-12
     - high
     - The small build cannot hold the 512 KiB of operands of the 512 cubed
       GEMM in its 256 KiB scratchpad, and the plan had replaced the
       target with a streaming run.
     - The target stays as written and is listed as missed for capacity.
       The streaming figure is reported beside it under its own name.
     - ``make perf`` prints the capacity miss (``gemm_512_spad``) and
       the streamed figure (``gemm_512_streamed``) on the small build
   * - DR-13
     - medium
     - Two carry-propagate CORDIC iterations in one stage take about
       2.35 ns.
     - One iteration per stage, or two only in the radix-4 redundant form.
     - ``jm_sfu_stage`` holds one iteration (one 48-bit addition per
       coordinate). ``make synth`` times the stage alone
       (``cordic_stage``, 0.343 ns slack) and all 73 stages inside
       ``sfu_lane`` (0.574 ns), the lane model inside ``vpu_large``
       (0.200 ns) and ``vpu_small`` (0.334 ns), all of the RTL of
       3c2caa6, whose RTLIL is unchanged at 187d5e2 (``make synth-same``),
       where both tops read them and meet (0.209 ns large, 0.299 ns small).
   * - DR-14
     - high
     - A long matmul (command 0) and an independent load (command 1) run
       together, and command 1 gets SLVERR. If an error stops every engine
       as an abort does, command 0 never finishes, never retires, and
       command 1's failure is never reported.
     - An error stops only the failing command and younger ones. Engines
       keep serving older commands until they retire, then drain and
       halt. Abort alone stops everything at once. Queue heads older than
       the failing command are still dispatched, and the drain starts when
       the FAILED record has been written.
     - Top-level ``err_younger_during_matmul`` (small build).
       ``dr14_mem_matmul_younger_error`` (A and C in memory, SLVERR
       halfway through a younger load, small build).
       ``dr14_younger_error_in_flight`` (the error must arrive while the
       matmul has rows left). ``make test-ctrl`` younger error
   * - DR-15
     - medium
     - Large build, FP4 with scales, M = 2, K = 32. A pass covers four
       blocks, three past K. The scale byte after row 0's only scale is
       row 1's 0xFF, which would make row 0's result NaN.
     - Blocks that start at or past K take scale 127 on both operands in
       the feeder, and stored scale bytes past a row's last block are
       never used.
     - Rule in the specification. Top-level ``gemm_fp_dr15`` (FP4 and
       FP8, M = 2, K = 32, 0xFF after each scale row, both builds)
   * - DR-16
     - medium
     - Command 0 stores scratchpad X to memory P, command 1 loads P into a
       disjoint scratchpad range. No scratchpad hazard exists, and AXI
       does not order the load's read after the store's write, so command
       1 can read old data.
     - Memory accesses of different commands are ordered only by an
       intervening fence, signal or interrupt command, and stores and
       matmuls retire only after their last write response. The model
       and the random tests follow this rule, and every top-level
       comparison fails where two commands meet on memory without one.
     - Top-level ``order_fence``, ``random_ring``,
       ``random_ring_slow_memory``, ``random_ring_errors`` (small build)
   * - DR-17
     - high
     - rst_n is pulsed on one engine while the interconnect keeps running
       with reads and part of a write burst outstanding. Old read beats
       return with reused IDs and the interconnect takes the rest of the
       old burst from the next one.
     - rst_n must reset the attached AXI port too. An engine-only reset is
       allowed only after an abort has drained every transfer.
     - Top-level ``reset_mid_traffic`` and ``reg_first_cycle_access``
       (small build)
   * - DR-18
     - high
     - Abort in pass 3 of 8 of a tile. The last-row marker never enters
       the array, so the drain never starts and the half stays owned. A
       later matmul needing that half waits forever.
     - On abort or error drain, once the accumulator pipeline is empty,
       pending drains are cancelled and both halves released before idle
       is reported. While a half is owned, the release also waits
       ARRAY_LAT + COLRED_LAT + 1 cycles from the start of the abort, so
       that rows already launched into the array reach the accumulator
       first.
     - ``make test-acc`` (six mid-tile aborts). Top-level
       ``abort_matmul`` and ``dr18_abort_mid_tile`` (aborts at a quarter,
       a half and three quarters of the first tile, small build), with
       ``jm_acc_abort_chk`` asserting that no row of a released half is
       left in the array or the reduction
