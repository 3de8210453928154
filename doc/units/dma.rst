DMA
===

The DMA (``jm_dma``) copies descriptors between memory and the scratchpad. It has two request queues, the command queue (loads and stores of the command processor) and the sequencer queue (operand prefetch and C stores of the sequencer), and two engines, the read engine for loads and the write engine for stores. Either queue can hold loads and stores in any mix. Every descriptor goes to the engine of its direction, and its completion (done) is returned on its own queue. Each engine serves both queues in the order in which it accepted their descriptors, and many descriptors of both queues can be in flight in one engine at a time. The DMA reaches memory through ``jm_axi_mst`` with AXI ID 0x4 for every read and 0xC for every write, whichever queue the descriptor came from.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jm_dma``
     - request queues, dispatch, completion ordering, idle
   * - ``jm_dma_intake``
     - descriptor numbering, owner FIFO and descriptor FIFO of one engine
   * - ``jm_dma_agen``
     - row, plane and burst walk of one descriptor at a time
   * - ``jm_dma_rd``, ``jm_dma_rd_pack``, ``jm_dma_pair_fifo``
     - read engine: AR issue, outstanding count, burst records, rotation of read data into scratchpad lines, line output FIFO that takes two entries per cycle
   * - ``jm_dma_wr``, ``jm_dma_wr_pack``, ``jm_dma_wr_buf``
     - write engine: scratchpad line reads, alignment to the bus, write buffer, AW and W issue, response tracking
   * - ``jm_dma_pkg``
     - queue index, engine records, build-dependent sizes
   * - ``jm_axi_mst``, ``jm_axi_addr``, ``jm_axi_slice``
     - AXI master: address channel arbitration (one ``jm_axi_addr`` each for AR and AW), ID routing of R and B, W order, outstanding counts

Queues and dispatch
-------------------

Each queue is a two-entry FIFO, and descriptors are dispatched from its head only, one per queue per cycle. A head goes to the read engine when ``store`` is 0 and to the write engine when it is 1, and the two queues dispatch in the same cycle when their heads need different engines. When both heads need the same engine, the sequencer queue is served first. A command head that waits is passed by at most DMA_SEQ_RUN (4) sequencer descriptors for that engine, and then it is dispatched ahead of the next one. The count restarts when a command descriptor is dispatched to that engine. A load at the head of a queue therefore waits for the read engine even while the write engine is free, and the descriptors behind it wait too.

A descriptor is accepted when ``valid`` and ``ready`` are both 1. ``ready`` of a queue is 1 while its FIFO has room, and the DMA takes one descriptor per queue per cycle. To keep the engines busy across descriptor boundaries, the requester must offer the next descriptor while the current one runs.

Engines
-------

The intake of each engine numbers the accepted descriptors, keeps their owners (queue and job) in order, and holds the next two descriptors for the address generator. Up to DMA_INFLIGHT (96) descriptors can be between intake and done in one engine, and up to DMA_ORDER_DEPTH (96) per queue. The address generator takes the next descriptor in the cycle in which the last burst of the current one leaves, so one burst per cycle is produced across descriptor boundaries, also for descriptors of one burst each.

Rows are walked with i1 innermost. ``mem_stride1`` and ``mem_stride2`` are unsigned and are added to the 48-bit memory address without sign extension. Scratchpad addresses wrap at the scratchpad size. A descriptor with ``count1``, ``count2`` or ``row_bytes`` equal to 0 moves nothing and is still reported done.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Read engine
     - Write engine
   * - Burst split
     - at every 1 KiB boundary of the memory address and at row ends
     - at every 512-byte boundary (4,096 bits) and at row ends
   * - Outstanding bursts
     - AXI_MAX_READS (64)
     - AXI_MAX_WRITES (32)
   * - Buffering
     - burst records for 64 bursts, two-beat R skid, six-entry line output FIFO
     - write buffer of 12,288 data bits and eight bursts, line FIFO of seven large or fifteen small lines and one line ahead of it, plan FIFO of eight bursts
   * - AXI ID
     - 0x4
     - 0xC

A read burst is issued as soon as a record and an outstanding slot are free. Its data is rotated into scratchpad line alignment and written as full lines where possible, and a partial line is written with a byte mask. The last beat of a row can complete two lines, and both enter the line output FIFO in the same cycle. In the write engine the first beat of a row can need two new lines, and a line held ahead of the line FIFO lets both be taken in one cycle. A write burst is issued only when all its data is in the write buffer, so a burst in flight always completes. Its W beats follow in AW order. W valid of a burst rises no earlier than the cycle after its AW handshake, so a W beat never reaches the AXI master ahead of its address.

Write buffer
------------

``jm_dma_wr_buf`` holds the aligned write beats between the packing stage and the AXI master. Its storage is allotted by beats. Every beat is written into a ring of flops as it arrives, and a burst enters a queue of burst records (address, length, descriptor number and descriptor end) with its last beat, so several short bursts can wait in the space of one long one. The head of the queue issues its AW once the burst is in the queue, that is once all its beats are in the ring. Its W beats are read from the ring in AW order without a gap, the first in the cycle after the AW handshake. A beat leaves the ring when it is loaded into the W register, and a record leaves the queue with the last W beat of its burst. The packing stage is stalled while the ring is full or all records are taken.

.. list-table::
   :header-rows: 1

   * - Storage
     - Large build
     - Small build
   * - beat ring (BUFFER_BEATS, three bursts of 4,096 bits)
     - 24 beats of 512 data and 64 strobe bits
     - 96 beats of 128 data and 16 strobe bits
   * - burst queue
     - 8 records
     - 8 records
   * - response tracking FIFO (AXI_MAX_WRITES + 8)
     - 40 entries
     - 40 entries

A record is held from the cycle after the last beat of its burst is written until its last W beat is sent. While W sends a burst of b beats, the fill runs b + 1 beats ahead of it (its beats and the AW cycle), and each of those beats can belong to a burst of its own. A stream of bursts of up to b beats therefore needs b + 2 records to send one W beat per cycle. Rows of one to four beats need six, and the queue has eight, which covers bursts of up to six beats and keeps its pointers a power of two. The write response latency does not enter the queue size, because it counts only against the 32 outstanding writes. With the response 8 cycles after the last W beat, the short-row stores of the Rates section keep at most ten writes outstanding.

The ring is kept in flops, because its 24 or 96 words would fill only part of the 128-word macros behind ``jm_ram_1r1w``, and the registered read of a macro would add a cycle ahead of the first W beat of every burst.

A descriptor end without beats (the marker of an empty, failing or aborted descriptor) takes a record and no beats. A burst of a failing descriptor, and every burst during an abort, is not issued. Its record enters the response tracking FIFO without a response, and its beats are dropped from the ring in the cycle in which it reaches the W side.

Completions
-----------

Each queue returns exactly one done per accepted descriptor, in the order in which the queue accepted them, loads and stores mixed. ``done.job`` is the job of the descriptor. The rules that a requester can rely on are these:

.. list-table::
   :header-rows: 1

   * - Event
     - Done
   * - load
     - after the last scratchpad line write of the descriptor has been accepted
   * - store
     - after the write response of the last burst of the descriptor
   * - SLVERR or DECERR on a read beat
     - ``error`` 1, cause READ_SLVERR or READ_DECERR
   * - SLVERR or DECERR on a write response
     - ``error`` 1, cause WRITE_SLVERR or WRITE_DECERR
   * - abort
     - none, for every descriptor not yet reported

``done.addr`` of a failing descriptor is the AxADDR of its first failing burst as issued, aligned down to the bus width. A failing descriptor issues no further bursts once its error response has been taken, and its bursts already issued complete before its done.

The DMA also remembers the job of the last failing descriptor of the sequencer queue, from the cycle after its engine completes it until the next abort. A later descriptor of that job (same ``job`` field) is walked in either engine without issuing bursts, from its next burst on, and reports done with ``error`` 0. Bursts that had already left the address generator are still issued, which in the write engine includes those queued in the plan FIFO and the buffer slots. Such a descriptor still completes after its own issued bursts, so a requester that waits for the dones of a job knows that all its traffic has ended. Descriptors of other jobs in either queue run and report normally, and the DMA never stops by itself.

An engine completes its descriptors in its own order, and each queue remembers which engine took each of its descriptors. A done waits in a holding FIFO of DMA_HELD_DEPTH (8) entries per engine until its queue reaches it. A full holding FIFO stalls the last scratchpad write of the next load or the last write response of the next store. This cannot deadlock, because every done that waits belongs to a descriptor dispatched after the one that its queue waits for.

Scoreboard releases
-------------------

The DMA gives back the scratchpad range of a load or store of the command queue before its done, on two ports that are driven from flops (``dma_sb_release``). Descriptors of the sequencer queue release nothing, because the staging region stays held until the matmul completes.

.. list-table::
   :header-rows: 1

   * - Port
     - Range
     - Released
   * - ``dma_sb_release[0]``
     - region 1 of a load (destination)
     - in the cycle after the read engine completes the load, which is when its last line write has been accepted
   * - ``dma_sb_release[1]``
     - region 1 of a store (source)
     - in the cycle after the data of its last line read has returned

A load's done can still wait behind an older store of its queue, so its release can come well before its done. In the write engine each descriptor's owner waits in a four-entry FIFO until its last burst enters the span and plan FIFOs. The engine counts the lines queued in spans and the lines returned. The last burst of a command store records the queued count as its mark in a four-entry FIFO, and the store is released when the returned count reaches it. The burst waits while that FIFO is full, and a descriptor waits at the intake while the owner FIFO is full. Neither has been seen to limit a rate of ``make test-dma``. A failing store is released like any other, and nothing is released during an abort.

Abort
-----

While ``cmd_eng_abort`` is 1 both queues are emptied, descriptors offered on either queue are accepted and dropped (``ready`` is 1), no new AR or AW is issued, and no done is reported. Descriptors already in an engine are walked without issuing bursts. Outstanding read beats are accepted and discarded, W beats of every accepted AW are sent, and write responses are accepted, until nothing is outstanding. ``dma_cmd_idle`` is 1 only when both queues and both engines are empty and no burst is outstanding, and the abort must be held until it is 1.

``regs_dma_hold`` comes from the register slave, which asserts it from the cycle after it has taken an ABORT write until the abort has finished, and therefore some cycles before ``cmd_eng_abort``. While it is 1 the read engine issues no AR and the write buffer sends no AW. The next burst waits in the address generator or in the write buffer instead of being skipped, because its descriptor may still complete before ``cmd_eng_abort`` arrives. A burst already in the AR or AW register stays there until the master takes it.

Rates
-----

``make test-dma`` measures the rates with a memory model of fixed latency and no backpressure, with all descriptors offered back to back. The scratchpad accepts every request, or a random 90% of them where stated. A rate is the number of R or W beats divided by the cycles from the first beat to the last. The bound is one beat per cycle, or for bursts of b beats min(1, N b / (L + 8)) with N outstanding bursts (64 reads, 32 writes) and latency L, where 8 cycles cover the round trip outside the memory. A row also needs one cycle per scratchpad line that it touches, divided by the fraction of requests that the scratchpad accepts, and the bound includes that too. The test fails below 0.95 of the bound. The figures below were measured on commit ec74ddf and are the same for seeds 1, 2 and 3.

.. list-table::
   :header-rows: 1

   * - Case (32 descriptors unless stated)
     - Latency
     - Large build (beats per cycle)
     - Small build (beats per cycle)
   * - one load of 4,096 beats
     - 0 and 200
     - 1.000
     - 1.000
   * - one store of 4,096 beats
     - 0 and 200
     - 1.000
     - 1.000
   * - loads of 2 KiB, command queue
     - 0 and 200
     - 1.000
     - 1.000
   * - stores of 2 KiB, command queue
     - 0 and 200
     - 1.000
     - 1.000
   * - loads of 2,001 bytes at memory offset 13, packed in the scratchpad from offset 7
     - 0 and 200
     - 0.994 (bound 0.992)
     - 1.000
   * - stores of 2,001 bytes at memory offset 13, packed in the scratchpad from offset 7
     - 0 and 200
     - 0.991 (bound 0.992)
     - 1.000
   * - 64 loads and stores of 2 KiB alternating in the sequencer queue
     - 0 and 200
     - 1.000 R and 1.000 W
     - 1.000 R and 1.000 W
   * - 1,024 loads of one 64-byte row, sequencer queue
     - 0
     - 1.000
     - 1.000
   * - 1,024 loads of one 64-byte row, sequencer queue
     - 200
     - 0.329 (bound 0.308)
     - 1.000
   * - 1,024 stores of one 64-byte row, sequencer queue
     - 0
     - 1.000
     - 1.000
   * - 1,024 stores of one 64-byte row, sequencer queue
     - 200
     - 0.162 (bound 0.154)
     - 0.629 (bound 0.615)
   * - 64 loads of 16 rows of 64 bytes at a 1 KiB stride
     - 0 and 200
     - as one-row loads
     - as one-row loads
   * - 64 stores of 16 rows of 64 bytes at a 1 KiB stride
     - 0 and 200
     - as one-row stores
     - as one-row stores
   * - loads of 2 KiB, scratchpad accepting 90%
     - 0
     - 0.887 (bound 0.900)
     - 1.000
   * - loads of 2 KiB, scratchpad accepting 90%
     - 200
     - 0.897 (bound 0.900)
     - 1.000
   * - stores of 2 KiB, scratchpad accepting 90%
     - 0
     - 0.919 (bound 0.900)
     - 1.000
   * - stores of 2 KiB, scratchpad accepting 90%
     - 200
     - 0.896 (bound 0.900)
     - 1.000

A measured rate can lie slightly above its steady-state bound because the window from the first beat to the last leaves out the first round trip and the last partial row.

Stores of short rows are measured with the write response 8 cycles after the last W beat. Each case is one descriptor of 100 rows, line aligned in the scratchpad from offset 0, except the last, in which 24 descriptors of one four-beat row alternate with 24 descriptors of eight one-beat rows at a stride of 128 bytes. A burst leaves only once all its beats are buffered, so W loses a cycle for each beat by which a burst is longer than every burst before it. The bound is N / (N + b - 1) for N W beats and a longest burst of b beats, and the test fails below it. The figures were measured on commit ec74ddf with seeds 1, 2 and 3.

.. list-table::
   :header-rows: 1

   * - Rows of a store, memory stride
     - Large build (beats per cycle)
     - Small build (beats per cycle)
   * - 2 lines, 303 bytes
     - 0.997 (bound 0.993)
     - 0.998 (bound 0.992)
   * - 1 line, 303 bytes
     - 0.995 (bound 0.995)
     - 0.997 (bound 0.993)
   * - 3 lines, 1,000 bytes
     - 0.997 (bound 0.992)
     - 0.998 (bound 0.991)
   * - 4 lines, 777 bytes
     - 0.998 (bound 0.992)
     - 0.999 (bound 0.991)
   * - 5 lines, 4,100 bytes
     - 0.998 (bound 0.992)
     - 0.999 (bound 0.991)
   * - 6 lines, 517 bytes
     - 0.999 (bound 0.991)
     - 0.999 (bound 0.991)
   * - one row of 4 beats, then 8 rows of 1 beat, 24 times
     - 1.000 (bound 0.990)
     - 1.000 (bound 0.990)

Verification
------------

``make test-dma`` runs the unit testbench (``dv/unit/dma``) on both builds with seeds 1, 2 and 3, and the rate cases above. The top-level tests ``dma_1d``, ``dma_2d``, ``dma_3d``, ``dma_long_rows``, ``dma_overlap`` and ``abort_dma`` run the DMA through the whole engine. The bound checkers ``jm_dma_chk``, ``jm_dma_agen_chk``, ``jm_dma_pair_fifo_chk``, ``jm_dma_wr_buf_chk`` and ``jm_axi_mst_chk`` check the AXI rules that the DMA relies on and its own queues.

``make formal-dma`` proves with SymbiYosys, for ``jm_dma`` with engine stand-ins that take and complete jobs in order at arbitrary times, that each done is the oldest descriptor of its queue without one, that no done is reported during an abort, that nothing is left without a done once the DMA is idle, and that a waiting command head is passed by at most 4 sequencer descriptors. The proof is bounded at 10 cycles from reset, with order FIFOs of 4 and holding FIFOs of 2 entries (parameters ORDER_DEPTH and HELD_DEPTH), and its cover task reaches dones on both queues in one cycle, a full holding FIFO, an abort that drains work in flight and a sequencer run of 4.

.. list-table::
   :header-rows: 1

   * - Property of ``make formal-dma``, task order
     - Assertion in ``jm_dma_chk``
   * - each done is the oldest descriptor of its queue that has none yet
     - "command queue done for slot out of order", "sequencer queue done for slot out of order"
   * - no done is reported during an abort
     - "done reported during an abort"
   * - nothing is left without a done once the DMA is idle
     - "idle with command and sequencer descriptors not done"
   * - a waiting command head is passed by at most 4 sequencer descriptors
     - "command head passed by sequencer descriptors"

.. list-table::
   :header-rows: 1

   * - Property
     - Checker
   * - burst shape: AxSIZE is the bus width, at most 1 KiB, no 4 KiB crossing
     - ``jm_dma_chk`` (``jm_axi_mst_chk`` checks AxSIZE only against the bus width, because records and signal writes are narrower)
   * - every burst starts on a bus word and stays inside one aligned window of 1 KiB (reads) or 512 bytes (writes)
     - ``jm_dma_chk``, ``jm_dma_agen_chk``
   * - at most 64 reads and 32 writes outstanding, nothing outstanding when idle
     - ``jm_dma_chk``, ``jm_axi_mst_chk``
   * - no W beat before its AW, WLAST at AWLEN
     - ``jm_dma_chk``, ``jm_axi_mst_chk`` (at the port W may lead AW by two bursts)
   * - the W beats of a burst follow one another without a gap, because its data is buffered before the AW
     - ``jm_dma_chk``, ``jm_axi_mst_chk``
   * - every write burst enters the write buffer whole and fits its ring, and the ring holds exactly the beats of its queued bursts and of the burst being filled
     - ``jm_dma_wr_buf_chk``
   * - WSTRB only on the byte lanes of its beat, with the narrow record and signal writes
     - ``jm_axi_mst_chk``
   * - valid held until ready with a stable payload on AR, AW, W and both scratchpad ports
     - ``jm_dma_chk``, ``jm_axi_mst_chk``
   * - no new AR or AW and no done during an abort
     - ``jm_dma_chk``
   * - each done is the oldest accepted descriptor of its queue
     - ``jm_dma_chk``
   * - a waiting command head is passed by at most 4 sequencer descriptors of its engine
     - ``jm_dma_chk``
   * - only the engine's own IDs are issued, and every R or B matches an outstanding burst of its ID
     - ``jm_axi_mst_chk``
   * - no valid and no ready in reset or in the first cycle after it
     - ``jm_axi_mst_chk``
   * - the memory ends every read burst with RLAST at ARLEN and answers a write only after its last W beat
     - ``jm_axi_mst_chk`` (checks of the memory model, which the engine relies on)
