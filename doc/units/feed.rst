Operand feeder
==============

The feeder (``jm_feed``) turns each pass from the sequencer into one weight tile in the PE array and one activation row per row of the tile. Passes enter a four-entry pass queue. Each entry holds the pass and its weight bank, and the bank alternates pass by pass across tiles, commands and aborts. Four agents walk the queue in order: the weight reader, the weight writer, the activation reader and the launcher. An entry is freed when the launcher has launched the last row of its pass.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jm_feed``
     - pass queue, weight writer, bank state
   * - ``jm_feed_reader``
     - scratchpad line reader with credits and a landing buffer, one for weights and one for activations
   * - ``jm_feed_launch``
     - launch decision, accumulator update spacing, launch register
   * - ``jm_feed_skew``
     - folded skew delay lines


Scratchpad reads
----------------

Each reader issues one line read per row, from a registered request. The weight reader reads rows k < k_valid of B at ``b_addr + k * b_stride``, and the activation reader reads rows m < rows of A at ``a_addr + m * a_stride``. In the large build a row is a whole 64-byte line. In the small build it is the 16-byte half of a 32-byte line selected by address bit 4. A reader holds 8 credits, which cover its request register, its reads in flight and its landing buffer of 8 rows. Read data therefore always has room when it returns, 4 cycles (SPAD_RD_LAT) after the request was accepted. Requests may wait on ready for any number of cycles.

Weight loading
--------------

The weight writer presents array rows 0 to R-1 of a pass on ``feed_array_wt``, one per cycle while data is available. Row k, column n carries B[k0+k][n0+n], and rows at or past k_valid and columns at or past n_valid carry zero. Rows past k_valid need no read. A bank can be written from the cycle after the last row of the previous pass on that bank was launched. The last write marks the bank loaded, and the first row of the pass can be launched in the next cycle. Weights of the next pass thus load while the current pass streams, and a pass of at least R rows hides the whole load.

B block scales are not read yet (``feed_colred_bscale.valid`` is 0). When they are, the scales of a pass are presented in the cycle of its last weight write with the same bank, so they obey the launch-time rule of the weights.

Row launch
----------

The launcher decides once per cycle. It launches the next row of its pass when the weights of the pass are loaded, the activation row is in the landing buffer and the spacing rule below holds. Otherwise it launches an invalid row (valid 0, data and tag 0). Elements at or past k_valid are launched as zero. The launch register presents the row in cycle t, the cycle after the decision. ``feed_array_tag`` carries the row control unskewed in cycle t, and array row k receives its element on ``feed_array_act[k]`` in cycle t + d(k).

.. list-table::
   :header-rows: 1

   * - Array row k
     - Delay d(k)
   * - k < R/2
     - k
   * - k >= R/2
     - R-1-k


The pass tag holds a_fmt, b_fmt, the accumulator half, the row index m, first (set on every row of the first pass of a tile) and last (set only on the last row of the last pass of a tile). A scales are 0x7F. ``split_data`` is 0. ``feed_regs_row_launch`` is asserted in every cycle that presents a valid row.

Update spacing
--------------

Row m of a pass other than the first of its tile is launched at least L_ACC (24) cycles after row m of the pass before. The launcher counts the valid rows launched in the last L_ACC-1 cycles and launches a row of a later pass only while that count is below the row count of the pass. Passes of 24 rows or more are never held by this rule. Shorter passes are padded with invalid rows.

Timing
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Pass handshake to its first row at the array edge, bank idle, no stalls
     - R + 8 cycles
   * - Launch rate with no scratchpad stalls and passes of at least R and 24 rows
     - one row per cycle, no bubble between passes of a tile
   * - First weight write of a pass after the last row of the previous pass on its bank
     - 1 cycle
   * - First row of a pass after its last weight write
     - 1 cycle
   * - Pass queue
     - 4 passes
   * - Landing buffers
     - 8 rows each


Abort
-----

While ``cmd_eng_abort`` is asserted, the pass queue, landing buffers and bank state are cleared, no request is issued and only invalid rows are launched. Reads already accepted are marked dropped, and their data is discarded when it returns. ``feed_seq_idle`` is asserted when the pass queue is empty, no request is held and no read is in flight.
