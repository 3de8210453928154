Operand feeder
==============

The feeder (``jm_feed``) turns each pass from the sequencer into one weight tile in the PE array, one set of B block scales and one activation row per row of the tile. Passes enter a four-entry pass queue. Each entry holds the pass and its weight bank, and the bank alternates pass by pass across tiles, commands and aborts. Eight agents walk the queue in order: the weight walker, the column buffer, the weight writer, the activation walker, the transpose buffer, the A scale walker, the A scale picker and the launcher. The column buffer and the transpose buffer pass over entries without b_trans or a_trans. An entry is freed when the launcher has launched the last row of its pass and every agent has moved past it.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jm_feed``
     - pass queue, bank state, the three scratchpad readers
   * - ``jm_feed_walk``
     - line address generator of one reader, scale groups first, then data rows
   * - ``jm_feed_reader``
     - scratchpad line reader with credits and a landing buffer of whole lines
   * - ``jm_feed_pick``
     - scale group assembly from landed lines
   * - ``jm_feed_wt``
     - weight writer, B scale collection, split-mode write rules
   * - ``jm_feed_wtcol``
     - double-buffered column buffer for transposed B
   * - ``jm_feed_tpose``
     - double-buffered transpose buffer for transposed A
   * - ``jm_feed_launch``
     - launch decision, accumulator update spacing, launch register
   * - ``jm_feed_skew``
     - folded skew delay lines
   * - ``jm_feed_pkg``
     - line metadata and format functions


Pass shapes
-----------

The formats of a pass set its shape. FP8 on the small build runs the array as two 16 x 8 halves (split mode), so its pass covers 32 values of K on 8 columns.

.. list-table::
   :header-rows: 1

   * - Formats
     - K per pass
     - Columns
     - Blocks per pass
     - B rows per array row
   * - INT8 and UINT8
     - R
     - C
     - none
     - 1
   * - FP8, large build
     - R
     - C
     - 2
     - 1
   * - FP8, small build
     - 2R
     - C/2
     - 1
     - 2 (rows r and r + R)
   * - E2M1
     - 2R
     - C
     - 4 large, 1 small
     - 2 (rows 2r and 2r + 1)


Scratchpad reads
----------------

Each of the three ports (``SPAD_FEED_ACT``, ``SPAD_FEED_WT``, ``SPAD_FEED_SCALE``) has a walker that generates line addresses and a reader that issues one line read per cycle from a registered request. A walker places each address in a two-entry request queue and advances whenever the queue has room. The reader takes the head of the queue, or the walker's address directly when the queue is empty, so the queue adds no cycle. The walker's counters therefore never wait on the reader's ready, which is derived from the scratchpad grant late in the cycle. A reader holds 8 credits, which cover its request register, its reads in flight and its landing buffer of 8 lines. Read data therefore always has room when it returns, 4 cycles (SPAD_RD_LAT) after the request was accepted. Requests may wait on ready for any number of cycles. Every landed line keeps the byte offset of its row, so the consumers select the bytes they need.

The activation walker reads rows m < rows of A at ``a_addr + m * a_stride``. The weight walker first reads the B scale groups of the pass and then rows k < k_valid of B at ``b_addr + k * b_stride``. In split mode it reads row r and then row r + R before moving to row r + 1, so that the writer receives the two rows of one array row back to back. The A scale walker reads one scale group per row when the pass is ``a_scaled``.

Transposed operands are read by stored row. With a_trans the activation walker reads the pass in blocks of one line of each stored row: block j reads the line at ``a_addr + k * a_stride + j * L`` (L is the line size) for every k < k_valid, with the address taken down to its line. With b_trans the weight walker reads stored rows n < n_valid at ``b_addr + n * b_stride``, one line each, and reads the B scale groups after them. Lines of transposed passes are marked in their metadata, so the buffers take them and the launcher and the writer never do.

A scale group is the one to four bytes of a row (A) or column (B) for the blocks of the pass that start below K. Group i of a pass starts at ``scale_addr + i * scale_stride``, where scale_stride is ceil(K/32). A group that crosses a line boundary reads both lines. A line already read for the previous group is not read again, so several rows can share one line read. Within a tile this holds across passes too, and the first pass of a tile always reads its first line again, because a load may have rewritten the scales since the previous tile. The picker (``jm_feed_pick``) holds the last two lines, walks the same addresses and takes a new line from the landing buffer only when a group needs one. It returns one group per cycle, and bytes of blocks that start at or past K are returned as 0x7F without being read. Scale layout does not depend on a_trans or b_trans. The picker works in two registered stages. The first computes a group's address, lines and count from the pass fields and holds them in a group register, and the second compares the lines, selects the bytes and returns the group, so no pass field reaches an output in the same cycle. The A scale picker releases its pass when the last group has been computed (``WALK_AHEAD = 1``), so the next pass's first group is computed while the last group of the pass before waits. The B scale picker inside the weight writer keeps its pass on its inputs until the last group is returned (``WALK_AHEAD = 0``), which puts its first group of each pass one cycle after the pass is offered.

The A scale picker has its own pointer into the pass queue and runs ahead of the launcher through a four-entry group queue. A first group that crosses a line boundary takes two cycles in the picker, and the queue hides that cycle at every pass boundary.

Weight loading
--------------

The weight writer collects the B scale groups of a pass into a register of C groups, with 0x7F for columns at or past n_valid and for passes without b_scaled. It then presents array rows 0 to R-1 on ``feed_array_wt``, one per cycle while data is available. Paired passes take two cycles per array row, because both B rows arrive through the one weight port. The register bytes are as follows (n0 and k0 are the origin of the pass, and B rows at or past k_valid and columns at or past n_valid give zero):

.. list-table::
   :header-rows: 1

   * - Formats
     - Row r, column n
   * - INT8, large-build FP8
     - B[k0 + r][n0 + n]
   * - E2M1
     - low nibble B[k0 + 2r][n0 + n], high nibble B[k0 + 2r + 1][n0 + n]
   * - small-build FP8, n < C/2
     - B[k0 + r][n0 + n]
   * - small-build FP8, n >= C/2
     - B[k0 + R + r][n0 + n - C/2]


A bank can be written from the cycle after the last row of the previous pass on that bank was launched. The B scales are presented on ``feed_colred_bscale`` in the cycle of the first weight write, with the same bank, so they follow the launch-time rule of the weights. The last write marks the bank loaded, and the first row of the pass can be launched in the next cycle. Weights of the next pass thus load while the current pass streams.

``feed_seq_wt_loaded`` pulses from a flop in the cycle after the last weight write of each pass. ``feed_seq_idle`` leaves this pulse out. The pass cannot launch its last row before that cycle, and its queue entry is freed only after the last row, so the feeder is not idle while the pulse is pending. ``jm_feed_chk`` asserts this in ``make test-feed`` and the top-level tests.

In the small build the writer keeps two rules of the split mode. An FP8 weight write to a bank waits until 8 cycles after the last unsplit row on that bank was launched, and an FP8 write to row r is not made exactly 8 cycles after a write of another format to row r.

Transposed weights
------------------

With b_trans one stored row of B (n0 + n, from k0 on) holds column n of the tile. The column buffer (``jm_feed_wtcol``) stores each line, shifted down by the byte offset of ``b_addr``, as column n of one of its two buffers. When the last column has arrived the buffer is full. The writer takes its B scale groups as for any pass and then writes array rows 0 to R-1 from the full buffer, one per cycle, with the same zeroing past k_valid and n_valid as above. Column n of row r is byte r of stored row n for every format, because E2M1 is packed along K. In split mode column n + C/2 is byte R + r of stored row n. Writing the last row frees the buffer.

While the writer loads one pass from one buffer, the column buffer gathers the next transposed pass into the other. A transposed load therefore writes R rows in R cycles, including E2M1 and small-build FP8, where the row-wise load needs two cycles per row, and reads n_valid lines instead of k_valid. The gather adds n_valid cycles ahead of the first pass of a command, and is hidden behind the launch of every later pass of at least R rows.

Transposed activations
----------------------

With a_trans stored row k0 + k holds element k of every activation row. The transpose buffer (``jm_feed_tpose``) gathers a whole block before any row of it is launched, so a stall of any line read delays the block and never one array row alone. A block is the part of the pass that one line of each stored row holds: L rows for the 8-bit formats and 2L rows for E2M1 (L is the line size). The first block starts at the byte offset of ``a_addr`` in its line and ends at the line boundary, later blocks are whole lines, and the last block ends at the last row of the pass.

.. list-table::
   :header-rows: 1

   * - Build and formats
     - Lines per block (k_valid at most)
     - Rows per full block
     - Buffer size
   * - Large, 8-bit formats
     - 64
     - 64
     - 2 x 128 rows x 64 bytes
   * - Large, E2M1
     - 128
     - 128
     - 2 x 128 rows x 64 bytes
   * - Small, INT8 and UINT8
     - 16
     - 32
     - 2 x 64 rows x 32 bytes
   * - Small, FP8 (split)
     - 32
     - 32
     - 2 x 64 rows x 32 bytes
   * - Small, E2M1
     - 32
     - 64
     - 2 x 64 rows x 32 bytes


The stored row k of a block is written into byte k of every buffer row, or nibble k at E2M1. A buffer row is laid out like an untransposed row at offset 0 (elements k0 to k0 + R - 1 in bytes 0 to R-1, split elements in bytes R to 2R-1), so the launcher applies its usual zeroing past k_valid. Rows past the pass are never launched. Because a full block never needs more lines than it has rows, the next block is gathered into the other buffer while the current one launches, and the launch goes on without a bubble as long as the scratchpad answers one read per cycle. A pass whose rows end inside a block reads the whole line of every stored row for that block, so short or ragged passes take up to k_valid cycles per block.

Row launch
----------

The launcher decides once per cycle. It launches the next row of its pass when the weights of the pass are loaded, the activation row is in the landing buffer (in the transpose buffer with a_trans), the row's A scale group is ready (``a_scaled`` passes only) and the spacing rules below hold. Otherwise it launches an invalid row (valid 0, data and tag 0). The launch register presents the row in cycle t, the cycle after the decision. ``feed_array_tag`` carries the row control unskewed in cycle t, and array row k receives its element on ``feed_array_act[k]`` in cycle t + d(k).

.. list-table::
   :header-rows: 1

   * - Array row k
     - Delay d(k)
   * - k < R/2
     - k
   * - k >= R/2
     - R-1-k


Array row k carries A[m][k0 + k] for INT8 and FP8, and the byte of A elements k0 + 2k (low nibble) and k0 + 2k + 1 (high nibble) for E2M1. In split mode ``split_data`` of row k carries A[m][k0 + R + k] with the same delay. Every element at or past k_valid, nibbles included, is launched as zero, so a partial last block contributes nothing on either operand.

The pass tag holds a_fmt, b_fmt, the accumulator half, the row index m, first (set on every row of the first pass of a tile) and last (set only on the last row of the last pass of a tile). ``a_scale`` holds the row's scale group, 0x7F for passes without a_scaled. ``feed_regs_row_launch`` is asserted in every cycle that presents a valid row.

Update spacing
--------------

Row m of a pass other than the first of its tile is launched at least L_ACC (24) cycles after row m of the pass before. The launcher counts the valid rows launched in the last L_ACC-1 cycles and launches a row of a later pass only while that count is below the row count of the pass. Passes of 24 rows or more are never held by this rule. Shorter passes are padded with invalid rows.

In the small build a split row is not launched exactly 8 cycles after an unsplit row, because both would reach column C/2 in the same cycle. The launcher inserts an invalid row instead, which can only happen where a command of another format ends.

Timing
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Pass handshake to its first row at the array edge, bank idle, no stalls, unscaled INT8
     - R + 8 cycles
   * - Launch rate with no scratchpad stalls and passes of at least 24 rows and of at least the weight load
     - one row per cycle, no bubble between passes of a tile
   * - Launch rate with a_trans, same conditions, pass starting at a line and rows a multiple of the full block
     - one row per cycle, no bubble between passes of a tile
   * - Weight load of a pass
     - R cycles, 2R for E2M1 and small-build FP8, plus one cycle per B scale line
   * - Weight load of a pass with b_trans, its columns already gathered
     - R cycles in every format, plus one cycle per B scale line
   * - Column gather with b_trans
     - n_valid cycles, overlapped with the load of the pass before
   * - First weight write of a pass after the last row of the previous pass on its bank
     - 1 cycle (8 for an FP8 load after unsplit rows, small build)
   * - First row of a pass after its last weight write
     - 1 cycle
   * - Pass queue
     - 4 passes
   * - Landing buffers
     - 8 lines each


Abort
-----

While ``cmd_eng_abort`` is asserted, the pass queue, landing buffers, pickers, the scale group queue, both transpose and column buffers and bank state are cleared, no request is issued and only invalid rows are launched. Reads already accepted are marked dropped, and their data is discarded when it returns. ``feed_seq_idle`` is asserted when the pass queue is empty, no request is held and no read is in flight. The command processor releases ``cmd_eng_abort`` only in the cycle after ``seq_cmd_idle``, which includes ``feed_seq_idle``, was high (``make formal-cmd``, task abort), so no read accepted during an abort is still in flight when the abort ends.
