Accumulator and post-processor drain path
=========================================

Accumulator
-----------

``jm_acc`` holds two halves of 512 rows, each row C values of 32 bits, in ``fakeregfile_128x64`` macros behind ``jm_ram_1r1w``. Two adjacent columns (2p and 2p+1) share one 64-bit macro word and form one slice (``jm_acc_slice``). A slice owns one RAM of 512 x 64 bits per half (four macros deep), so a half is C/2 macros wide. Every slice carries its own row address, which keeps the column skew of the array all the way to the macros. Column 2p is delayed by one cycle inside the slice so that both columns of a pair use the same address in the same cycle.

An update reads its row, forms the new value and writes it back. INT32 and UINT32 updates add ``sum[0]`` to the old value (or to zero when ``tag.first`` is set) with 32-bit wraparound. FP32 updates add ``sum[0]`` to ``sum[count-1]`` one at a time in ascending K, starting from +0 when ``tag.first`` is set. Both kinds go through the same chain of ``jm_fp32_add`` instances, so every update has the same latency. Integer updates use the adder's integer mode, and an FP32 block past ``count`` is added as -0, which leaves every value unchanged.

.. list-table::
   :header-rows: 1

   * - Item
     - Large
     - Small
   * - Columns (C)
     - 64
     - 16
   * - Slices
     - 32
     - 8
   * - Macros
     - 256
     - 64
   * - Read hold flops
     - 4,096
     - 1,024
   * - Adders per column (CHAIN)
     - 4
     - 1
   * - Adder latency
     - 5 cycles
     - 5 cycles
   * - Chain latency (D)
     - 20 cycles
     - 5 cycles
   * - Largest FP32 ``count`` accepted
     - 4
     - 1


Update timing
~~~~~~~~~~~~~

Cycle t is the cycle in which the odd column of a pair is on ``colred_acc_upd``. The even column is on the port at t-1.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Action
   * - t+1
     - s0
     - read issued to the macros of the half
   * - t+2
     - s1
     - read data from the macros, forwarding select, start value
   * - t+3
     - s2
     - first adder of the chain
   * - t+3+D
     - write
     - write port, written at the end of the cycle


A later update of the same row reads the macros before the earlier result is written whenever the two are fewer than D+3 cycles apart. The result is then forwarded from the write port, from the word written one cycle earlier, or from the last adder stage. The slice gives the right sum for any spacing of D cycles or more, which is below L_ACC (24) in both builds.

Ownership and drain
~~~~~~~~~~~~~~~~~~~

``acc_seq_owned[h]`` is set in the cycle after ``seq_acc_take_valid`` with ``seq_acc_take_half`` = h. A drain waits in a two-entry queue until the update with ``tag.last`` = 1 for its half has been written by the last slice. Split rows of the small build (both formats FP8) update only columns 0 to C/2-1, so their marker is taken from slice C/4-1 instead. A split row and an unsplit row never reach these two slices in the same cycle, because the feeder does not launch a split row 8 cycles after an unsplit one. The drain then reads rows 0 to ``rows``-1 in order, up to two rows in three cycles, which is faster than the post-processor takes them. A drain row can wait several cycles for the ``acc_vpu_row`` register, but the macro output is valid only in the cycle after a read. Each slice therefore instantiates ``jm_ram_1r1w`` with HOLD set, and the wrapper keeps the row in its own flops until the next read of that half. These flops serve as the second row buffer behind ``acc_vpu_row``. The half stays owned until its last row has been moved into that register. A drain with ``rows`` = 0 releases its half without sending a row.

The first drain row is valid four cycles after the last-row marker has been written, if the drain is already queued. ``kind`` on the drained rows is the kind of the update that carried the marker.

Abort
~~~~~

While ``cmd_eng_abort`` is 1 the update pipeline runs on. Rows that the feeder launched before the abort are still inside the array and invisible on the ports, so while a half is owned the accumulator first waits ARRAY_LAT + COLRED_LAT + 1 cycles (41 large, 17 small) from the first abort cycle, which is one cycle more than a row needs from the array edge to the column 0 port. ``jm_acc_abort_chk``, bound to the top, asserts that latency and that no row of a released half is left in the array or the reduction. With no half owned no row can be in flight and there is no wait, so an abort while idle still completes at once. Once that wait has passed and no update is on the ports or in any slice, the drain queue, the running drain and the row register are cleared and both ownership flags drop. ``acc_seq_idle`` is 1 when no update is on the ports or in a slice, no drain is queued or running, no row is waiting and, during an abort, the wait has passed.

Drain into the post-processor
-----------------------------

The post-processor (``doc/units/vpu.rst``) takes each drain from the sequencer and its rows from ``acc_vpu_row``, ceil(n_valid/L) beats of L values per row, which is C/L = 4 beats for a full row on both builds. ``make test-acc`` runs it with raw INT32 output. Row r of a drain then goes to scratchpad bytes ``c_addr + r*c_stride + 4n``, little-endian, for columns n < ``n_valid``. The large build writes one 64-byte line per beat, and the small build gathers two beats of 4 values into one 32-byte line. Bytes of columns at or past ``n_valid`` are masked. ``vpu_seq_done_valid`` pulses in the cycle after the last write of a drain has been accepted. While ``cmd_eng_abort`` is 1 the post-processor accepts and drops new drains and accumulator rows, clears its queues and reports ``vpu_seq_idle`` = 1 once empty.

RAM wrapper
-----------

``jm_ram_1r1w`` builds a WIDTH x DEPTH RAM with one read port and one write port from fakeregfile_128x64 macros (128 words of 64 bits with a bit write mask). WIDTH must be a multiple of 64 and DEPTH a multiple of 128. Groups of 128 words are selected by the upper address bits. A read of the word written at the same edge returns the old word.

Read data appears in the cycle after ``rd_en``. With HOLD clear it is valid in that cycle only. With HOLD set the wrapper captures the word in that cycle in a flop enabled by the registered ``rd_en`` and drives it from the flop until the next read. The read latency is one cycle either way, and the bypass adds one 2:1 multiplexer after the macro output. ``make build/synth/acc_slice_small.sta`` gives the small slice 9,396 cells and a worst slack of 0.996 ns at commit c3814b6, against 8,592 cells and 0.870 ns without the hold flops at commit 471e8a8. Neither worst path starts at a macro.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Direction
     - Width
     - Meaning
   * - WIDTH, DEPTH
     - parameter
     -
     - word width and word count
   * - HOLD
     - parameter
     - 1
     - keep read data until the next read
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and asynchronous reset of the hold valid flop
   * - ``rd_en``, ``rd_addr``
     - in
     - 1, $clog2(DEPTH)
     - read request
   * - ``rd_data``
     - out
     - WIDTH
     - read data
   * - ``wr_en``, ``wr_addr``
     - in
     - 1, $clog2(DEPTH)
     - write request
   * - ``wr_data``, ``wr_mask``
     - in
     - WIDTH
     - write data and bit mask


.. list-table::
   :header-rows: 1

   * - Instance
     - HOLD
     - Read data taken
   * - ``jm_acc_slice``, one per half
     - 1
     - by an update in s1, by a drain when ``acc_vpu_row`` is free
   * - ``jm_vpu_ram_fifo``
     - 0
     - by the skid FIFO in the cycle after the read
   * - ``jm_vpu_src``, held vector lines
     - 0
     - by the line queue in the cycle after the read


The simulation model of fakeregfile_128x64 in ``dv/models`` drives the read word only in the cycle after ``ren_in``. In every later cycle it drives noise that changes each cycle under Verilator and X under Icarus Verilog, so a user that expects the macro to hold its output reads wrong data. ``jm_acc_slice_chk`` asserts that the drain data of a slice does not change before the next read of its half. On a copy of commit d3e84c2 with HOLD clear in ``jm_acc_slice``, run by hand outside any make target, ``tb_acc`` on the small build with seed 1 stopped at this assertion within its first ten cycles, and with the models alone changed at commit 471e8a8 every ``tb_acc`` seed of both builds failed its row compare.

Verification
------------

``make test-acc`` runs three testbenches from ``dv/unit/acc``:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Build
     - Seeds
     - Content
   * - ``tb_fp32_add``
     - both (one leaf)
     - 0x5EED0A11
     - 2,000,000 random and edge operands against host binary32 addition, integer mode included
   * - ``tb_acc``
     - large
     - 1, 2
     - accumulator and post-processor (raw INT32 drains) against a reference model
   * - ``tb_acc``
     - small
     - 1, 2, 3, 4
     - as above


``tb_acc`` drives each column with its skew and runs integer tiles with wraparound values, FP32 tiles with zeros, subnormals, infinities and NaN, single-row tiles, spacing of exactly L_ACC, spacing of D to D+3 cycles, mixed tiles, split tiles of the small build (FP8 updates on columns 0 to C/2-1 only, mixed with other tiles) and aborts in mid-tile. FP32 tiles of the small build that are not split carry E2M1 formats, because an FP8 tag marks a split row there. Drains are offered with random delay and the scratchpad port drops ready at random. Every drained row is compared with the model, and at every done pulse every byte of the drain is compared with the scratchpad image. A write to a byte outside the current drain is an error. The checkers in ``dv/sva/acc.f`` are compiled in.
