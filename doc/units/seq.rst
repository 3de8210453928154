GEMM sequencer
==============

The sequencer (``jm_seq``) expands one decoded matmul into accumulator tiles and K passes. It walks N tiles in the outer loop, M tiles of up to 512 rows (one accumulator half) inside, and K passes innermost in ascending K. A pass covers R values of K (INT8, large-build FP8) or 2R (E2M1, small-build FP8), and an N tile covers C columns, C/2 for small-build FP8. A tile takes the next accumulator half, and the halves alternate take by take across commands and aborts. Before the first pass of a tile the sequencer waits until ``acc_seq_owned`` of that half is 0 and then asserts ``seq_acc_take_valid`` for one cycle. Addresses advance by additions and shifts only.

Passes
------

One pass per cycle can be handed to the feeder.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - a_addr
     - address of A[m0][k0] (byte k0/2 of the row at E2M1)
   * - b_addr
     - address of B[k0][n0] (byte n0/2 of the row at E2M1)
   * - a_scale_addr
     - a_scale_addr + m0 * S + k0/32
   * - b_scale_addr
     - b_scale_addr + n0 * S + k0/32
   * - scale_stride
     - S = ceil(K/32)
   * - rows
     - min(512, M - m0)
   * - k_valid
     - min(K per pass, K - k0)
   * - n_valid
     - min(N tile, N - n0)
   * - half
     - half taken for the tile
   * - first
     - k0 = 0
   * - last
     - last pass of the tile


Strides, formats and the scale flags are copied from the command. The shape of the command (K per pass, N tile and the address steps) is fixed when the command is accepted, and C moves by the size of an output element per column (4 bytes for INT32 and FP32, 2 for BF16, 1 for the 8-bit formats).

Drains and completion
---------------------

When the last pass of a tile is handed over, its drain (half, rows, n_valid, output mode, special function, address of C[m0][n0], c_stride, vec_addr, N and n0) enters a two-entry queue. The queue head is offered to the accumulator and to the post-processor, each with its own handshake, and leaves when both have taken it. A four-entry queue holds one record per drained tile with the job and a flag for the last tile of the command. Each ``vpu_seq_done_valid`` pulse retires one record, and the record of the last tile raises ``seq_cmd_done_valid`` in the next cycle with error 0. The last pass of a tile waits while either queue is full. A new matmul is accepted as soon as the walk of the previous one has ended, while its drains are still running.

Timing
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Command accepted to take
     - 1 cycle, half free
   * - Take to first pass valid
     - 1 cycle
   * - Last vpu done of a command to seq_cmd_done_valid
     - 1 cycle


Idle and abort
--------------

``seq_cmd_idle`` is asserted when no command is held or walked, both queues are empty and the feeder, accumulator and post-processor report idle. While ``cmd_eng_abort`` is asserted the walk and both queues are dropped, no command is accepted and no take, pass, drain or done is issued. The DMA queue (``seq_dma_desc_valid``) stays 0 while every operand sits in the scratchpad.
