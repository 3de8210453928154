Scratchpad
==========

The scratchpad (``jm_spad``) holds the operands and results of the engine in single-port SRAM banks. Seven requesters reach it through valid/ready ports indexed by ``jm_spad_port_e``. Each bank has its own arbiter and grants one access per cycle, so requests to different banks are accepted in the same cycle. A read returns its line exactly SPAD_RD_LAT (4) cycles after the cycle in which it was accepted.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jm_spad``
     - bank decode, request ages, grant and payload registers, request and response crossbars
   * - ``jm_spad_age``
     - refused-cycle counter of one requester
   * - ``jm_spad_arb``
     - arbiter of one bank
   * - ``jm_spad_bank``
     - bank request register, read-merge-write, one ``jm_ram_sp``
   * - ``jm_ram_sp``
     - generic single-port RAM built from fakeram7_256x256 macros


Addressing
----------

Requests carry a line address. The bank is the XOR of the consecutive BANK_W-bit fields of the line address starting at bit 0, the last field padded with zeros. The index within the bank is the line address shifted right by BANK_W. Power-of-two strides therefore visit every bank. The line address is exactly as wide as the scratchpad, so every request lands in a bank.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large build
     - Small build
   * - Capacity
     - 1 MiB
     - 256 KiB
   * - Line
     - 64 bytes
     - 32 bytes
   * - Line address
     - 14 bits
     - 13 bits
   * - Banks
     - 16
     - 8
   * - Lines per bank
     - 1,024
     - 1,024
   * - Macros per bank (wide x deep)
     - 2 x 4
     - 1 x 4


Requests
--------

DMA write and post-processor write are write ports, and the other five are read ports. A write port must set ``write`` on every request and a read port must clear it. The port kind, not the flag, selects the data path, and the bound checker flags a mismatch. A requester keeps valid and the whole request stable until ready. Ready depends on valid and on the line address in the same cycle.

A write with every mask bit set takes one bank cycle. A write with any mask bit clear is a read-merge-write and holds its bank for two cycles. A write accepted in cycle t is seen by every read accepted after cycle t, from any port. Write ports never respond, and their ``spad_unit_rsp_valid`` bits are 0. Read responses of one port arrive in request order because the latency is fixed. ``spad_unit_rsp`` holds the last response until the next one.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - t
     - bank decode and arbitration, ready
   * - t+1
     - grant and payload registers, request crossbar into the bank
   * - t+2
     - bank request register drives the macros
   * - t+3
     - macro read data, response crossbar, merge write of a partial write
   * - t+4
     - registered response


The merge cycle of a partial write reuses the index, mask and data held in the bank request register, because the arbiter grants nothing to that bank in the cycle after a partial write. Read data is taken only in the cycle after the read, so the design does not depend on the macro holding its output.

Arbitration
-----------

Each bank arbiter picks one request per cycle in three classes.

1. Urgent requests, in round-robin order. A request becomes urgent after it has been refused for SPAD_WAIT_BOUND (8) cycles.
2. Feeder requests, activations before weights before scales.
3. Other requests, in round-robin order. The post-processor read is left out of this class while the post-processor write requests the same bank.

The round-robin pointer is shared by classes 1 and 3 and moves past every port it grants. Feeder ports age like the others, so activations cannot starve weights or scales. Nothing is granted in the merge cycle of a partial write.

A post-process from BF16 to FP32 on the large build writes one destination line per source beat and reads one source line every second beat. A refused write cycle is therefore lost, while a refused read cycle is taken from the slack of the read side. The post-processor read yields to the post-processor write for this reason. It keeps aging, so it is granted when the write moves to another bank or, after SPAD_WAIT_BOUND refused cycles, as an urgent request ahead of the write.

.. list-table::
   :header-rows: 1

   * - Port
     - Worst refused cycles
   * - Feeder activations
     - 8
   * - Every other port
     - 15


Both bounds are proved by ``make formal-spad`` (task prove) on one arbiter with its age counters, and cover traces reach them (task cover) for the DMA read, the post-processor read and the feeder activations. The same task proves that the post-processor read is never granted over the post-processor write before it is urgent, and a cover trace grants an urgent post-processor read beside the write. A request is therefore accepted no later than its 16th cycle of valid. ``jm_spad_chk``, bound to ``jm_spad``, asserts the same bound on every port in every simulation ("spad port waited cycles").

RAM wrapper
-----------

``jm_ram_sp`` builds a WIDTH x DEPTH single-port RAM from fakeram7_256x256 macros (256 words of 256 bits, no write mask). Columns are padded up to a multiple of 256 bits and rows of 256 words are selected by the upper address bits. Read data is valid only in the cycle after an enabled cycle with ``write`` clear. The wrapper does not hold it, because the scratchpad takes every read word in that cycle. In every later cycle ``read_data`` is undefined.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``enable``
     - in
     - 1
     - access in this cycle
   * - ``write``
     - in
     - 1
     - write when set, read when clear
   * - ``address``
     - in
     - $clog2(DEPTH)
     - word address
   * - ``write_data``
     - in
     - WIDTH
     - write data
   * - ``read_data``
     - out
     - WIDTH
     - read data, valid in the cycle after the read


Verification
------------

``make test-spad`` runs the unit testbench on both builds with seeds 1, 2 and 3, and the wrapper testbench at 70 x 600 and 512 x 1024. The unit testbench drives all seven ports at once with random valid patterns, masks and addresses concentrated on a few banks, and compares every read with a byte-array reference. It checks the latency, the response order, write visibility and the worst wait of each port, and it counts cycles in which all seven ports are accepted on separate banks. Eight times per run the scratchpad is reset in the middle of traffic, and every port then presents a request in the first cycle after release, which must be accepted when its bank is free. After the random run every line is written, the scratchpad is reset with no transfer in flight, and every line is read back unchanged.

The post-processor ports then run 2,048 cycles in the pattern of a widening post-process. A full write is presented in every cycle on ascending lines, and a read in every second cycle on the bank of the write beside it, so every read meets a bank conflict. All 2,048 writes must be accepted without a refused cycle and all 1,024 reads must be accepted in the same 2,048 cycles. Eight reads are then held on one bank beside a stream of writes to that bank, and each must be accepted after exactly SPAD_WAIT_BOUND refused cycles.

The bound checkers cover the handshake of every port, one grant per bank per cycle, the arbitration classes, the yield of the post-processor read, the merge cycle, the response count and the address range. ``jm_spad_bank_chk`` also asserts that a merge write takes its read data in the cycle after the read.

The simulation model of fakeram7_256x256 in ``dv/models`` drives its read word only in the cycle after a read. In every later cycle, including the cycle after a write, it drives noise that changes each cycle under Verilator and X under Icarus Verilog, so any user that expects a held output reads wrong data. The wrapper testbench compares read data in the cycle after each read only.
