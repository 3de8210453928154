PE array and column reduction
=============================

The array holds R x C processing elements (64 x 64 in the large build, 16 x 16 in the small build) and is folded at its middle row. Rows 0 to R/2-1 pass partial sums downward, starting from zero at row 0, and rows R/2 to R-1 pass them upward, starting from zero at row R-1. Both halves end at the middle, where ``jm_colred`` turns each column's two partial sums into block sums for the accumulator. Activations move one column to the right per cycle through a register in every PE.

Processing element
------------------

``jm_pe`` holds two weight registers, each with the format written beside it. The row's bank bit selects the register that multiplies. Stage one decodes the activation with the row's ``a_fmt`` and the weight with its stored format, multiplies the significands and shifts the product into the 70-bit lane. The shift is the sum of max(e, 1) - 1 of both operands, which places the least significant bit at the product's LSB exponent for every FP8 pair. A negative product is registered inverted and completed by the carry-in of the stage two adder, so the two's complement increment stays out of stage one. Stage two adds the product to the incoming partial sum and ORs the special-value flags. Every 70-bit add in the array and the reduction is a Sklansky prefix adder (``jm_prefix_add``), because the flow maps a plain ``+`` of that width to a carry chain of about 2.7 ns.

When both formats are E2M1, a PE multiplies the two nibble pairs of its bytes and adds their sum into one 14-bit lane of the partial sum. The lane is fixed at elaboration by the row (``FP4_LANE`` is (row mod R/2) / 16), and the carry of that add never leaves the lane. Invalid rows add nothing.

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Work
   * - 1
     - ``product_s1`` and flags
     - operand decode, 8 x 8 multiply, 70-bit alignment, conditional inversion
   * - 2
     - ``pe_next_psum_s2``
     - 70-bit add with carry-in, or the 14-bit add of one FP4 lane


Timing contract
---------------

Cycle t is the cycle in which a row is launched. The delay of array row k is d(k) = k in the upper half and R-1-k in the lower half.

.. list-table::
   :header-rows: 1

   * - Signal
     - Cycle
     - Content
   * - ``feed_array_tag``
     - t
     - valid, bank, pass tag and A scales of the row, unskewed
   * - ``feed_array_act[k]``
     - t + d(k)
     - element of array row k, column n sees it at t + d(k) + n
   * - ``feed_array_wt``
     - any
     - one weight row, used by rows launched after the cycle it is presented in
   * - ``array_colred_psum[n]``
     - t + R/2 + 1 + n
     - upper and lower partial sums of column n with the row control
   * - ``feed_colred_bscale``
     - any
     - B scales of one bank, used by rows launched after the cycle they are presented in
   * - ``colred_acc_upd[n]``
     - t + R/2 + 8 + n
     - block sums of column n


The array latency ``ARRAY_LAT`` is R/2 + 1 (33 large, 9 small). The reduction adds a fixed 7 cycles in both builds, so an update leaves column n at t + R/2 + 8 + n (t + 40 + n large, t + 16 + n small). Invalid rows leave both units with every field zero.

A weight write is skewed inside the array. Column n delays its byte by n cycles at the edge, and a chain of R/2 stages behind it is tapped by row k at stage d(k). A shared control chain of R/2 + C - 1 stages carries valid, bank, row and format, and PE (k, n) compares the row index at stage d(k) + n. The feeder can therefore load the idle bank one row per cycle from the cycle after the last row that uses it was launched.

Small build at FP8
------------------

A 32-element block is taller than the 16-row array, so a row whose formats are both FP8 runs the array as two 16 x 8 halves. Column 8 takes ``split_data`` from the edge with the skew of column 0, and column 7's element of such a row is dropped at column 8. Columns 8 to 15 of a split row produce in the same cycles as columns 0 to 7, and the reduction adds column n + 8 into column n and sends nothing on columns 8 to 15.

FP8 weights written in the small build reach columns 8 to 15 eight cycles earlier than other weights, with the skew of column 0, so that a split row launched right after the load sees them. The split mode therefore places three rules on the feeder, each checked by ``jm_pe_array_chk``.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - A split row is not launched exactly 8 cycles after a valid unsplit row.
     - Both rows would reach column 8 in the same cycle.
   * - FP8 weights are written to a bank at least 8 cycles after the last unsplit row that used it.
     - The early write would otherwise reach that row in columns 8 to 15.
   * - An FP8 weight write to a row does not come exactly 8 cycles after another format's write to that row.
     - Both writes would reach the same PE in the same cycle.


A split row launched fewer than 8 cycles after an unsplit row reaches columns 8 to 15 of ``array_colred_psum`` before it. The reduction drops split rows on those columns, so every column of ``colred_acc_upd`` stays in launch order.

Column reduction
----------------

``jm_colred`` has one slice per column (``jm_colred_col``). Each slice keeps its column's skew and takes the mode of every row from its pass tag.

.. list-table::
   :header-rows: 1

   * - Build and formats
     - Blocks (ascending K)
     - Count
   * - INT8 and UINT8, both builds
     - upper + lower as a 32-bit sum
     - 1
   * - Large, FP8
     - upper lane, lower lane
     - 2
   * - Large, FP4
     - upper lane 0, upper lane 1, lower lane 0, lower lane 1
     - 4
   * - Small, FP4
     - upper lane 0 + lower lane 0
     - 1
   * - Small, FP8
     - upper + lower of columns n and n + 8, on columns 0 to 7
     - 1


The update kind is ACC_UINT32 when both formats are UINT8, ACC_INT32 for other integer pairs and ACC_FP32 otherwise. Each FP block is multiplied by 2^(LSB + Xa + Xb - 254) and rounded once to binary32 (round to nearest even, with subnormals, overflow to infinity). A scale of 0xFF, a NaN flag or both infinity flags give 0x7FC00000, and otherwise an infinity flag gives the signed infinity. An exact zero block gives +0.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - lane combine (integer sum, FP4 lane extraction, small-build half sums), block exponents, B scale read
   * - 2
     - small build only, sum of the two column halves of a split row
   * - 3
     - absolute value
   * - 4
     - leading-zero count
   * - 5
     - normalizing shift, biased exponent
   * - 6
     - right shift into the subnormal range, sticky bit
   * - 7
     - rounding increment, special values


The B scales are written in launch time like the weights. A write lands in a pending register of its bank in every column and is copied into the active register of column n R/2 + 1 + n cycles later, when the rows launched before it have read the old value. Two B scale writes to the same bank must therefore be at least R/2 + C cycles apart (96 large, 24 small), which ``jm_colred_chk`` checks. A feeder that writes the scales with the first weight row of each load meets this, because loads alternate between the banks and each takes at least R cycles.

The B scale valid and bank bits that the feeder broadcasts reach the columns through registered copies in ``jm_colred``, one for every group of eight columns, so that no copy drives more than nine loads. Synthesis does not buffer a net that leaves a kept module, and a keep attribute stops Yosys from merging the copies. The pending register of a column is therefore written one cycle after the port, while the commit into the active register stays R/2 + 1 + n cycles after the port, so the new value is in place R/2 - 1 cycles before the first commit reads it. The spacing rule above and the port timing seen by the feeder and the checkers are unchanged.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Testbench
     - Content
   * - ``make test-pe``
     - ``dv/unit/pe/tb_pe.sv``
     - four PEs per build against a lane model in ``tb_lane_pkg``, 200,000 cycles per seed, every format pair, both banks, formats changing row by row, subnormals, zeros, NaN and infinity
   * - ``make test-array``
     - ``dv/unit/array/tb_array.sv``
     - ``jm_pe_array`` and ``jm_colred`` with a skewing driver, weight and scale reloads into the idle bank, INT8, FP8 and FP4 tiles compared with integer dot products and exactly rounded binary32 block sums


A synthesis of one PE (Yosys ``synth -noabc``, ABC mapping to the ASAP7 RVT slow-corner cells, no wire load) gives 1.73 ns on its worst path, from the weight register through decode, multiply and alignment into the stage one register.

The array testbench is built with ``--hierarchical`` and ``dv/unit/array/tb_array.vlt``, which makes ``jm_pe_col`` a hierarchical block so that the PE column is compiled once. A flat build of the large array produces several hundred megabytes of C++, so any simulation of the large build that contains the array needs the same two options. The large build runs 300 rows and the small build 3,000 rows per seed.
