GEMM sequencer
==============

The sequencer (``jm_seq``) expands one decoded matmul into accumulator tiles, K groups and passes. It walks batches in the outer loop, then N tiles, M tiles of T rows, K groups of G passes and passes in ascending K. Operands in memory are read through the sequencer's own DMA queue into double-buffered staging buffers, and C in memory is written by the drain into a staging buffer and stored from there. Block scales and channel vectors are always read from the scratchpad. Addresses advance by additions and shifts only.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jm_seq``
     - command register, start check against held buffers, connections
   * - ``jm_seq_plan``
     - tile height T, resident A, group size, B panels and buffer placement, five pipeline stages
   * - ``jm_seq_group``
     - loop nest down to K groups, prefetch requests, group records
   * - ``jm_seq_walk``
     - takes, passes of each group, drains, staging buffer release marks
   * - ``jm_seq_credit``
     - launched rows, release marks and credits of the A and B staging buffers
   * - ``jm_seq_release``
     - scoreboard releases of A, B and their scales before the matmul completes
   * - ``jm_seq_drain``
     - drain queue forked to the accumulator and the post-processor, tiles waiting for their post-processor done
   * - ``jm_seq_store``
     - C tiles held for their stores, row-group store descriptors, units of the C ring
   * - ``jm_seq_dma``
     - DMA queue with C stores ahead of prefetch, kinds of the descriptors in flight, landed groups
   * - ``jm_seq_done``
     - command done, failed jobs and their reports
   * - ``jm_seq_pkg``
     - plan, group, store and tracking records

Plan
----

A command is planned in six cycles after it is accepted. A pass covers Kp values of K (R for INT8 and large-build FP8, 2R for E2M1 and small-build FP8) and an N tile covers Nt columns (C, or C/2 for small-build FP8). With no operand in memory T is 512 and a K group is the whole of K, as the scratchpad walk needs no staging. Otherwise T, a resident A, G and B panels follow the rule of the specification (doc/interface.rst, Matmul, Staging region). With only C in memory the K group is again the whole of K.

.. list-table::
   :header-rows: 1

   * - Cycle after accept
     - Result
   * - 1
     - pass shape, M rounded up to a power of two, Need(T, 1) for every T, size W of all of A (one 17 x 20 bit product)
   * - 2
     - T for a streamed A, W + Need'(T, 1) for every T
   * - 3
     - resident A and its T, then Need(T, G) for G = 1, 2, 4, 8
   * - 4
     - G, space of A and C beside two B panels
   * - 5
     - B panels and their width P in N tiles, then slot addresses, row strides and the floor of h
   * - 6
     - plan valid, the group walk may start

Loop nest
---------

``jm_seq_group`` keeps one position per operand and loop level and produces one group record per K group. A group that reads from memory first takes its buffer credits, then requests its A and B blocks, and is pushed into a two-entry group queue. ``jm_seq_walk`` pops the records in order.

Each N tile starts with tiles of height h = T. With a resident A, the first N tile of each batch uses h = T_MIN (sub-tiles), so that computing follows the arriving rows. When a tile has more than 8 passes (K > 8 Kp), h is halved before a tile of the last N tile of each batch whenever M - m0 < 2h and h is above the floor. The floor is T_MIN, or 2 T_MIN for a transposed E2M1 A, which is the height of one transpose block of the feeder. The 512 x 512 x 512 INT8 matmul (32 passes per tile) on the small build at T = 512 thus ends with tiles of 256, 128, 64, 32 and 32 rows. With 8 passes or fewer, the last N tile of each batch runs in sub-tiles only with a resident A and B in the scratchpad or held in panels, and otherwise in tiles of T.

A drain takes C / L cycles per row (4 on both builds, with L post-processor lanes) and a tile of h rows takes h ceil(K / Kp) cycles of passes. Because the accumulator has two halves, a tile must finish draining before the tile after next can be taken. With more than 8 passes each drain of a halved tile ends within the passes of the following tile, together with the latency from the last row to the drain, so only the drain and store of the last short tile follow the last pass. At exactly 8 passes the drain takes as long as those passes and each halving stalls for that latency, which dropped the rate of ``gemm_fp_rate`` (512 x 16 x 256 E2M1, one N tile) to 0.958 rows per cycle on the small build. With B streamed by K groups, each added tile reads its groups of B once more. Each tile spends one cycle in the group walk to set h, and each N tile one more to reload it.

.. list-table::
   :header-rows: 1

   * - Level
     - Count
     - A moves by
     - B moves by
     - C moves by
   * - batch
     - batch
     - 64 a_batch_stride
     - 64 b_batch_stride
     - 64 c_batch_stride
   * - N tile
     - ceil(N / Nt)
     - back to the batch start
     - Nt e, or Nt b_stride with b_trans
     - Nt o
   * - M tile
     - one per tile of height h
     - h a_stride, or h e with a_trans
     - back to the N tile start
     - h c_stride
   * - K group
     - ceil(K / (G Kp))
     - G Kp e, or G Kp a_stride with a_trans
     - G Kp b_stride, or G Kp e with b_trans
     -

Here e is the element size (1/2 byte for E2M1) and o the output element size. The scale addresses move as before: the A scales by h ceil(K/32) per M tile, the B scales by Nt ceil(K/32) per N tile, and both by G Kp / 32 per K group. Batches do not move the scales or the vectors.

B panels
--------

When B is held in panels, a panel of plain B covers P N tiles (4, 2 or 1, doc/interface.rst). Its rows are min(P Nt, N - n0) e bytes long, so on the large build an INT8 panel of four N tiles is read in bursts of four beats instead of one. 64 one-beat bursts in flight at 200 cycles carry about 0.31 beats per cycle, while bursts of four beats fill the bus. P is kept below the N tile count, so that every batch has at least two panels and the second one is read while the first one is used. The group walk counts the N tiles of the current panel. The first N tile of a panel requests it, each later N tile moves the pass origin by Nt e bytes within the panel, and the last N tile of the panel (or of the batch) releases its credit. With b_trans a panel stays one N tile, because its stored rows are already K e bytes long.

Prefetch requests
-----------------

Every request is one DMA descriptor of count2 = 1 with the job of the matmul. A transposed operand is staged in its stored orientation, so the block is a set of stored rows in either case. m0, n0 and k0 are the origin of the group, rows = min(h, M - m0) and kv = min(G Kp, K - k0).

.. list-table::
   :header-rows: 1

   * - Request
     - Made for
     - mem_addr
     - count1 rows of
     - spad_addr
   * - A streamed
     - every group
     - A[m0][k0] of the batch, or stored (k0, m0) with a_trans
     - kv e bytes for rows rows, or rows e bytes for kv rows
     - A buffer of the group
   * - A resident
     - first group of each tile of the first N tile
     - A[m0][0] of the batch
     - K e bytes for rows rows
     - row m0 of the resident A
   * - B streamed
     - every group
     - B[k0][n0] of the batch, or stored (n0, k0) with b_trans
     - n_valid e bytes for kv rows, or kv e bytes for n_valid rows
     - B buffer of the group
   * - B panel
     - first group of the first tile of the first N tile of each panel
     - B[0][n0] of the batch, or stored (n0, 0) with b_trans
     - min(P Nt, N - n0) e bytes for K rows, or K e bytes for n_valid rows
     - panel of the N tile
   * - C store
     - every row group of a tile, once the post-processor has written its rows
     - C[m0 + 64 j][n0] of the batch for group j
     - n_valid o bytes for min(64, rows - 64 j) rows
     - row 64 j of the C buffer of the tile

The memory stride is a_stride, b_stride or c_stride, and the scratchpad stride that of the buffer. Stores are placed in the DMA queue ahead of prefetch requests. Completions return in queue order, and a small queue of request kinds tells a landed group (the last request of a staged group) from a finished store.

Passes
------

A group is walked once its requests have landed. The first group of a tile waits for its take, which needs ``acc_seq_owned`` of the next half at 0 and, with C in memory, the rows of the tile in the C ring. One pass per cycle can be handed to the feeder.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - a_addr, a_stride
     - group start plus i Kp e (i Kp times the stride with a_trans), in the A buffer or the scratchpad operand
   * - b_addr, b_stride
     - group start plus i Kp times the stride (i Kp e with b_trans), in the B buffer or the scratchpad operand
   * - a_scale_addr, b_scale_addr
     - a_scale_addr + m0 ceil(K/32) + k/32, b_scale_addr + n0 ceil(K/32) + k/32
   * - rows
     - min(h, M - m0)
   * - k_valid
     - min(Kp, K - k)
   * - n_valid
     - min(Nt, N - n0)
   * - first, last
     - first pass of the tile, last pass of the tile

Staging buffers
---------------

A buffer is reused only after every row of the passes that read it has been launched. The walk counts the rows it hands over, and at the last pass of a group that ends the use of an A or B buffer it records that count as the buffer's release mark. The sequencer counts ``feed_seq_row_launch`` and returns the credit when the count reaches the oldest mark. A row is launched only after its activation line has landed and its weights are loaded, so the feeder reads nothing of a pass after its last row.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Credits
     - Taken
     - Returned
   * - A streamed
     - 2
     - one per group
     - after the last pass of the group
   * - A resident
     - both A credits
     - at the first request of a batch
     - after the last pass of the batch
   * - B streamed
     - 2
     - one per group
     - after the last pass of the group
   * - B panel
     - 2
     - one per panel of P N tiles
     - after the last pass of the panel's last N tile
   * - C
     - 32 units of T/16 rows
     - h/T x 16 units at the take of a tile of height h, and the units up to the end of the ring when the tile would run past it
     - when the store of the tile's last row group has completed

A group waits for its requests to land (the last request of a group marks it in the queue of request kinds).

The two C buffers lie back to back and are used as one ring of 2T rows. A tile takes the next h rows of the ring, so tiles shorter than T share a buffer. Each tile starts at a whole unit, and a tile that would cross the end of the ring starts again at the ring's base. With C in memory, INT8 C on the large build is stored in one-beat bursts, of which 32 are in flight, so the store of a 64-row sub-tile takes about 400 cycles after its drain. With one C buffer per tile, the sub-tiles of the first and last N tile of a resident A waited for the C buffer of the sub-tile before last.

A command that stages operands may start while buffers of earlier commands are still held. The sequencer keeps the span from the staging base to the end of the C buffers of every staged command started since all buffers were last free, and the slot addresses of those commands if they are all the same. A new staged command starts at once in either of two cases:

* its buffers lie outside that span, or
* its A, B and C slots have exactly the same addresses as those held.

Otherwise it starts when every buffer is free. In the second case a buffer passes from one command to the next through its credit. The slot of each kind alternates across commands, and the place in the C ring continues across them. Both are reset only by an abort, so the slot or the rows taken next are always those released first. The check takes one cycle after the plan is valid.

Operand release
---------------

A matmul gives back its scratchpad A and B ranges to the scoreboard before it completes, so that a load into them can run while the matmul drains. ``jm_seq_release`` keeps two queues of four marks, one for A and one for B, each written when the last pass of the command is handed to the feeder. The A mark is the count of rows handed up to and including that pass, and A is released when the count of ``feed_seq_row_launch`` pulses reaches it. The B mark is the count of passes handed, and B is released when the count of ``feed_seq_wt_loaded`` pulses (one per weight tile written into the array) reaches it. Passes are loaded and launched in the order they are handed, so every read of the operand by the feeder has returned by then.

.. list-table::
   :header-rows: 1

   * - Port
     - Regions, in consecutive cycles
     - Released when
   * - ``seq_sb_release[0]``
     - 0 (A), 3 (A scales)
     - the last row of the matmul has been launched
   * - ``seq_sb_release[1]``
     - 1 (B), 4 (B scales)
     - the weights of the last pass have been loaded

Both regions are named even when the operand is in memory or unscaled, which frees nothing. Channel vectors, C and the staging region stay held until ``seq_cmd_done``, because the drain reads the vectors and writes C after the last pass. The last pass of a command waits while either queue is full. The feeder holds at most four passes, so such a wait lasts only while a reached mark is being sent. A prefetch or store error and an abort empty both queues, and the command then keeps its ranges until the command processor releases them.

Drains and completion
---------------------

When the last pass of a tile is handed over, its drain (half, rows, n_valid, output mode, special function, C address and stride, vec_addr, N, n0, and whether it is the first drain of its command) enters a two-entry queue, and a record of the tile enters a four-entry queue. With C in memory the drain names the tile's rows in the C ring, and the tile's store record enters a two-entry store queue in the same cycle. The drain queue head is offered to the accumulator and to the post-processor, each with its own handshake. Each ``vpu_seq_done_valid`` pulse retires one tile record. The command is done with the post-processor done of its last tile, or with C in memory when the store of the last row group of its last tile completes, and ``seq_cmd_done_valid`` follows one cycle later.

Row-group stores
----------------

With C in memory the tile is stored in groups of 64 rows while the post-processor is still draining it. Each ``vpu_seq_row_done`` pulse that arrives while the oldest tile record has C in memory adds one to a count of written rows. The store queue head offers the next group of its tile to the DMA queue as soon as the count covers the rows of that group, and the count is lowered by those rows when the descriptor is taken. Rows of a tile with C in the scratchpad are not counted. Because the post-processor reports rows in drain order and the groups are taken in the same order, a store never reads a row before the post-processor has written it.

.. list-table::
   :header-rows: 1

   * - Group j of a tile
     - Value
   * - rows
     - min(64, rows - 64 j)
   * - spad_addr
     - start of the tile in the C ring plus 64 j times the buffer stride
   * - mem_addr
     - C[m0][n0] plus 64 j c_stride
   * - last group
     - returns the tile's units of the C ring when its store completes, and carries the command's end for the last tile

The group addresses are kept in registers that advance by the stride shifted left by six, so no multiply is needed. A store with an error response ends the command as any other error, and the units of its tile are returned only if the store of the tile's last group completes without an error.

Rate
----

``make seq-rate`` runs the 512 x 512 x 512 INT8 matmul with A and B in memory on both builds against timing stand-ins: a drain of rows x C / L cycles whose rows are reported one by one as they finish, and a memory of 200 cycles latency whose reads and writes each move the bus width per cycle, or less for rows shorter than 1 KiB (64 reads or 32 writes in flight), one request after another. It then runs four 256 x 256 x 256 INT8 matmuls with A, B and C in memory back to back, once in one staging region and once alternating between two regions of half the size. These are estimates of the sequencer's schedule, not measurements of the block. The small build's scratchpad cannot hold C in INT8 below a staging region, so those rows are not run. The rows with INT8 C in memory and the whole scratchpad as staging region are the configuration of ``gemm_512_memory`` in ``make perf``.

The table was measured at commit f2f419c, with B panels of up to four N tiles and the C ring.

.. list-table::
   :header-rows: 1

   * - Build
     - Matmul
     - C placement and output
     - Staging region
     - Cycles
     - Array cycles / cycles
   * - large
     - 512 cubed
     - scratchpad, INT8
     - 256 KiB
     - 59,887
     - 54.7%
   * - large
     - 512 cubed
     - scratchpad, INT8
     - 512 KiB
     - 35,567
     - 92.1%
   * - large
     - 512 cubed
     - memory, INT32
     - 256 KiB
     - 66,297
     - 49.4%
   * - large
     - 512 cubed
     - memory, INT32
     - 512 KiB
     - 35,721
     - 91.7%
   * - large
     - 512 cubed
     - memory, INT32
     - 1,023 KiB
     - 36,281
     - 90.3%
   * - large
     - 512 cubed
     - memory, INT8
     - 1,023 KiB
     - 36,281
     - 90.3%
   * - large
     - 4 x 256 cubed
     - memory, INT32
     - 512 KiB
     - 27,617
     - 59.3%
   * - large
     - 4 x 256 cubed
     - memory, INT32
     - 2 x 256 KiB
     - 29,277
     - 56.0%
   * - small
     - 512 cubed
     - memory, INT32
     - 64 KiB
     - 928,971
     - 56.4%
   * - small
     - 512 cubed
     - memory, INT32
     - 128 KiB
     - 857,034
     - 61.2%
   * - small
     - 512 cubed
     - memory, INT32
     - 255 KiB
     - 569,484
     - 92.1%
   * - small
     - 512 cubed
     - memory, INT8
     - 255 KiB
     - 560,267
     - 93.6%
   * - small
     - 4 x 256 cubed
     - memory, INT32
     - 128 KiB
     - 278,902
     - 94.0%
   * - small
     - 4 x 256 cubed
     - memory, INT32
     - 2 x 64 KiB
     - 448,609
     - 58.4%

On the large top at commit 907a750, ``make perf PERF_BUILDS=large`` gives 81.1% (40,422 cycles) for the 1,023 KiB row with INT8 C, against the 90.3% (36,281 cycles) of the stand-ins. Its busy-cycle breakdown puts 2,876 cycles on groups that have not landed, 1,643 on a busy accumulator half, 1,345 on the drain and store after the last pass and 964 on weight loads that are not hidden. The stand-ins return a group at a fixed rate, while in the block the four-beat B bursts and the eight-beat A bursts share 64 reads in flight, so most of the difference lies in the group waits.

Against the schedule of commit 9e084a5 (one-beat B panels, one C buffer per tile, 64 writes in flight in the stand-in), the large build's 1,023 KiB row with INT32 C moved from 89.4% to 90.3% although the stand-in's writes are now half as fast, and the small build's 255 KiB row from 88.4% to 92.1%. The back-to-back rows on the large build lost 2% to 6% (63.0% and 61.8% before). A 256-column matmul has four N tiles, so its panels are two N tiles wide, and each command's first panel is twice as long to read before its first pass. With a resident A the next command still waits for both A credits, so every command pays that start.

On the small build the block measured 92.9% (below), against 93.6% that the stand-ins estimate. The ring changes the small build's schedule for this matmul only in the halved tiles of its last N tile, because A is streamed and every other tile is 512 rows high. With panels of four N tiles the first pass of the large build waits for A rows 0 to 63 and a whole first panel (32 KiB and 128 KiB), about 2,700 cycles at one beat per cycle. The first N tile then reads the rest of A at the rate the array consumes it.

Measured in the block
---------------------

``make perf`` prints where the busy cycles of ``gemm_512_memory`` go (dv/tests/README.rst). The second row below is from ``make perf PERF_BUILDS=small``, the first from its ``perf_gemm_512_memory`` test run alone. The panels without the ring (commit 6e2ec4f) gave the same 564,640 cycles. On the small build the causes other than ``group not landed`` stay below 0.3% each, in both schedules, so the block waits only on its operand reads. The one-beat B panel bursts of the earlier schedule left 11.8% of the cycles waiting for a group, and the four-beat bursts halve that.

.. list-table::
   :header-rows: 1

   * - Build
     - Schedule (commit)
     - Cycles
     - Group not landed
     - Read bursts (count x beats)
     - Array cycles / cycles
   * - small
     - one-beat B panels (aac8947)
     - 598,274
     - 70,407
     - 65,536 x 8, 16,384 x 1
     - 87.6%
   * - small
     - B panels of four N tiles and the C ring (74331bd)
     - 564,640
     - 35,815
     - 65,536 x 8, 4,096 x 4
     - 92.9%

Errors and abort
----------------

The first prefetch or store completion with an error marks its job as failed, and its cause and address become the job's report. From the next cycle on no further group, take or pass is started, no prefetch is offered to the DMA, and no C store of a failed job is offered. A descriptor that was already on offer stays there until the DMA takes it. Later completions of a failed job are dropped.

The report waits in the done queue until no descriptor of its job is on offer or in the DMA. ``jm_seq_dma`` counts the descriptors of each job (by its retirement queue entry) from acceptance to completion. Because a load completes after its last scratchpad write and a store after its last write response, the FAILED record that follows ``seq_cmd_done`` is written only after every burst of the matmul has ended. The DMA walks the later descriptors of a failed job without bursts (doc/units/dma.rst, Completions), so the wait is short. The done queue holds four reports, one for each job that can have descriptors in flight, and reports of other jobs that reach it after a waiting failure wait behind it.

While ``cmd_eng_abort`` is asserted the plan, both walks, every queue and every credit are reset and no request, take, pass, drain or done is issued. ``seq_cmd_idle`` is asserted when no command is held, every queue is empty, every A and B buffer is free and the feeder, accumulator and post-processor report idle.
