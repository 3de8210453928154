Command processor
=================

The command processor (``jm_cmd``) fetches commands from the ring, decodes them, registers their scratchpad ranges in the region scoreboard (``jm_sb``), hands loads, stores, matmuls and post-processes to their engines, executes semaphores, fences and interrupts itself, and retires every command in ring order with one completion record.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jm_cmd``
     - issue, engine queues, scoreboard registration and releases, signal writes
   * - ``jm_cmd_control``
     - fetch restart, stop point, drain, sweep and halt, abort, semaphores and status
   * - ``jm_cmd_retire``
     - retirement queue, record and signal write requests
   * - ``jm_cmd_fetch``
     - ring reads, prefetch buffer of PREFETCH_DEPTH (8) commands
   * - ``jm_cmd_decode``
     - decode pipeline, extent products and sums, output queue of two commands
   * - ``jm_cmd_decode_fields``
     - opcode and field checks, extent terms of every unit
   * - ``jm_cmd_decode_output``
     - limit and staging checks, cause, descriptors and scoreboard ranges
   * - ``jm_cmd_ranges``
     - registration of one command's ranges, one beat per cycle
   * - ``jm_cmd_queue``
     - ring-order queue of one engine with its descriptor register
   * - ``jm_cmd_write``
     - record and signal writes, a stage of RECORD_STAGE (2) requests, RECORD_DEPTH (4) outstanding
   * - ``jm_cmd_pkg``
     - depths, range, queue, decode stage and control state types

Fetch and control read flopped copies of the ring base and size, one cycle behind the registers. Both can only be written while the ring is disabled, and the write that enables the ring comes at least three cycles later, so the copies are current when fetch starts.

A RING_SIZE write masks the tail in ``jm_regs`` in the cycle in which it is taken. The head is masked there as well and passed to ``jm_cmd_control`` as a head write (``head_we``), which lands in the next cycle and restarts fetch at the masked slot. The head moves only while STATUS.BUSY is 1, and the write is refused then, so no retirement can move the head between the two cycles.

Decode
------

Decode is a pipeline of four register stages followed by an output queue of two commands. The stages hold the field checks with the extent terms of every unit (``jm_cmd_decode_fields``), the products of counts and strides with the stride checks, the pair sums, and the extent ends. The limit and staging checks, the cause, the descriptors and the scoreboard ranges (``jm_cmd_decode_output``) are computed from the last stage as the command is written into the queue. A command can be issued five cycles after it leaves the prefetch buffer.

All four stages move together while the queue has room or the last stage is empty. This condition is taken from flops only, so the issue decision never reaches the prefetch buffer in the same cycle, and issue itself moves only the read pointer and count of the queue. Decode therefore takes one command per cycle for as long as issue takes one per cycle. When the queue is full and the last stage holds a command, the whole pipeline waits, empty stages included. A restart empties the stages and the queue.

A ring of short commands is not limited by decode. Fetch reserves buffer space for up to PREFETCH_DEPTH (8) commands, which covers the six cycles from a read request to the command's departure from the buffer, so on the large build a ring of short commands is fetched, issued and retired at one command per cycle. On the small build fetch reads a command in four beats of the 128-bit bus, which sets the rate to one command every four cycles.

.. list-table::
   :header-rows: 1

   * - Target and test
     - Ring
     - Build
     - Cycles per command
   * - ``make test-top``, ``cmd_rate_waits``
     - 255 waits, memory latency of zero, always ready, first to last record W beat
     - small
     - 4.00
   * - ``make test-ctrl``, issue rate
     - 200 waits, memory latency of zero, every request taken and answered at once
     - large
     - 1.00 (three seeds)
   * - ``make test-ctrl``, issue rate
     - 200 waits, memory latency of zero, every request taken and answered at once
     - small
     - 4.00 (three seeds)
   * - ``make test-ctrl``, issue rate
     - the same ring at one cycle of memory latency
     - large
     - 1.24 (three seeds)
   * - ``make test-ctrl``, issue rate
     - the same ring at one cycle of memory latency
     - small
     - 4.00 (three seeds)
   * - ``make test-ctrl``, issue rate
     - 200 fences, memory latency of zero, every request taken and answered at once
     - large
     - 1.00 (three seeds)
   * - ``make test-ctrl``, issue rate
     - 200 fences, memory latency of zero, every request taken and answered at once
     - small
     - 4.00 (three seeds)
   * - ``make test-ctrl``, issue rate
     - 200 fences at one cycle of memory latency
     - large
     - 1.24 (three seeds)
   * - ``make test-ctrl``, issue rate
     - 200 fences at one cycle of memory latency
     - small
     - 4.00 (three seeds)
   * - ``make top-small-cmd_rate_fences``
     - 255 fences, memory latency of zero, always ready, first to last record W beat
     - small
     - 4.00

The ``make test-ctrl`` rows of waits were measured on commit b8f9d5d, and ``cmd_rate_waits`` gave 4.00 again on commit 6ed2abe. The rows of fences were measured on commit e76e358, where the waits gave the same figures again. Before that commit a fence waited for the record responses of the commands before it. The fence ring of ``make test-ctrl``, run on a copy holding the RTL of commit 9912249, took 7.00 cycles per command at zero latency on the small build (8.00 at one cycle of latency), and ``cmd_rate_fences`` gave 7.00 on that commit. The test fails above one cycle per command on the large build and four on the small build at zero latency. At one cycle of latency a record returns five cycles after its address handshake, so four outstanding records allow four commands per five cycles on the large build. The top-level test ``cmd_rate_waits`` applies the same limits to the cycles between the first and the last record W beat of 255 waits.

Issue
-----

Decoded commands are issued in ring order, one per cycle at most. Every issued command takes the next entry of the retirement queue (RETIRE_DEPTH, 8 entries), and the index of that entry is its command id. The id travels in ``jm_job_t`` through the engine and returns with its completion, and it names the command in the scoreboard. An id is reused only after its command has retired.

A load, store, matmul or post-process is issued when the queue of its engine has room and the range register is free. In the same cycle its ranges go to ``jm_cmd_ranges`` and its descriptor, carrying the id, to the engine queue. A wait is issued once its semaphore is high enough and holds every later command in decode until then. A signal or interrupt is issued only when every earlier command has retired. A fence is issued once no earlier command is pending in an engine, while their records can still be in flight. Its record follows theirs on the same AXI ID, so the fence still retires after them. A load, store, matmul or post-process behind the fence is held in decode until the fence is the oldest entry of the retirement queue, which means that every earlier record has returned. The pending engine commands are kept as one bit per retirement entry, set at issue and cleared by the completion. The bits and the held fence are cleared at the end of a drain. A command that fails decode is issued directly into the retirement queue as FAILED.

A signal waits one cycle when the register port writes its semaphore in the same cycle, so its add lands on the written value and the semaphore ends at the sum that the interface requires. The written value then reaches the semaphore without an adder behind the port.

Scoreboard ranges
-----------------

Decode computes every scratchpad range of a command as the bounding range [base, end) of its strided region, from the same extent sums it uses for the RANGE check. Each range has a fixed region number.

.. list-table::
   :header-rows: 1

   * - Region
     - Load or store
     - Matmul
     - Post-process
   * - 0
     -
     - A (read), if in the scratchpad
     - source (read)
   * - 1
     - scratchpad range (written by a load, read by a store)
     - B (read), if in the scratchpad
     - destination (written)
   * - 2
     -
     - C (written), if in the scratchpad
     - row values, 4 bytes per row (read)
   * - 3
     -
     - A scales (read)
     - reductions, 4 bytes per row (written)
   * - 4
     -
     - B scales (read)
     -
   * - 5
     -
     - channel scales and bias (read)
     - channel scales and bias (read)
   * - 6
     -
     - staging region (written), with any operand in memory
     -

``jm_cmd_ranges`` sends the used ranges of one command to the scoreboard, lowest region first, and marks the last one. It takes the next command in the cycle its last beat is accepted, so a command with one range registers in one cycle. A full table holds the beat and so stalls issue, never a dispatched command.

The table has SB_ENTRIES (26) entries, SB_RESERVED (2) of them kept for the oldest command. A matmul or post-process uses at most six ranges, so four of them fit beside the reserved entries. The command processor drives three of the scoreboard's seven release ports, one per engine.

Dispatch
--------

The DMA queue (DMA_QUEUE_DEPTH, 4) holds loads and stores, the matmul queue (2) holds matmuls for the sequencer and the post-process queue (2) holds post-processes for the post-processor. Each queue moves its head into a descriptor register when ``sb_cmd_granted`` is set for the head's id, the register is free or being taken, and the head is older than the stop point. The register holds the descriptor until the engine takes it. While a failure older than the held command is known, the register withdraws its valid, so no younger command enters an engine after the stop point is set, and the drain later sweeps it as CANCELLED. A waiting head therefore holds no engine, and each queue keeps ring order while the three queues run independently. The DMA queue offers the next load while the current one runs, which keeps the DMA read channel busy across command boundaries.

Every engine reports its completions with the id. The completion clears the pending flag of the retirement entry and, one cycle later from a register, releases every range of the command. The DMA and the sequencer report a command only after their last scratchpad access, so the release needs no retirement.

Some ranges are released earlier by the engines themselves, on release ports of their own that name one region of the command. The DMA releases the range of a load once its last line write has been accepted and the range of a store once the data of its last line read has returned. The sequencer releases A and the A scales of a matmul once the feeder has launched its last row, and B and the B scales once the weights of its last pass are loaded. Every other range is held until the completion. The ports and their signals are listed in ``doc/units/sb.rst`` (Integration).

Retirement and records
----------------------

The retirement queue holds commands in ring order. A record is issued for the oldest entry without a record once its command is no longer pending. Responses return in order on AXI ID 0x8. An OKAY response retires the oldest entry, advances RING_HEAD and counts RETIRED.

``jm_cmd_write`` takes a record or signal write into a stage of RECORD_STAGE (2) entries, whose ready depends only on its count. The head of the stage is offered to the AXI master while fewer than RECORD_DEPTH (4) writes are outstanding, or in the cycle of an OKAY response, which frees its slot at once. A write is outstanding from its address handshake with the master to its response. At the handshake the W beat (payload and byte lane) enters a queue of RECORD_DEPTH entries, from which the master takes it one cycle later, and the address enters a queue for the error address. With a memory that answers in the cycle after the W beat, a write returns four cycles after its address handshake, so four outstanding writes keep one record per cycle going. The retirement queue counts a record from its request until its response or its drop (below), at most RECORD_DEPTH + RECORD_STAGE (6).

.. list-table::
   :header-rows: 1

   * - Record write
     - Effect
   * - OKAY for a DONE entry
     - retires it
   * - OKAY for a FAILED entry
     - retires it, latches the error and starts the drain
   * - SLVERR or DECERR
     - latches RECORD_SLVERR or RECORD_DECERR for that slot and starts the drain, later responses are ignored

No record is issued after a FAILED one, so a FAILED record is always the last in flight. A failed response frees no slot, and from the next cycle the latched record error empties the stage and withholds its head from the master. The dropped requests are taken off the record count. At most three records behind the failed one therefore reach the bus. The records of a cancel or abort sweep are written one at a time.

Records are withheld while ``rec_stop`` is set in the control state. The failed response sets it, and the start of an abort sweep and CLEAR_ERROR clear it. A CLEAR_ERROR written after an ABORTED record has failed leaves it set for the halt that follows. By the time the sweep starts, the drain has taken the response of every record behind the failed one, so the sweep writes its ABORTED records through an empty writer. A failed ABORTED record sets ``rec_stop`` again and ends the sweep at its slot.

Errors
------

A failure is a decode failure, an engine completion with an error or a failed signal write. The first failure latches RING_TAIL as the end of the cancel range and stops issue. The oldest failing command is the stop point: queue heads older than it are still dispatched, younger ones are not. Older commands therefore finish in their engines and retire normally. When the FAILED record has returned OKAY, every older command has retired. The drain then starts.

The drain holds ``cmd_eng_abort`` until the DMA and the sequencer report idle, and for at least one cycle. In the same cycles the engine queues, the range register and the scoreboard (every id) are flushed. Younger commands that were already in an engine are stopped there. Once fetch, the writer and the scoreboard are idle too, the sweep writes CANCELLED records from RING_HEAD to the latched tail, and the block halts. A wait blocked in decode is dropped with the rest of decode when fetching restarts.

An abort takes the same drain at once, without waiting for older commands, and sweeps with ABORTED records.

An abort request is taken one cycle after the ABORT write lands, in any state but the finish cycle. Every request latches RING_TAIL as the end of the sweep, also one that lands while an abort is under way, so a second ABORT extends the sweep to the tail at its own write. No drain or sweep ends while a request waits. Without that hold, a sweep that reaches its old end in the cycle in which the request moves the end would finish one slot short. A request that lands in the finish cycle, or waits there, starts a new drain and sweep from RING_HEAD in the next cycle. The finish cycle then leaves INT_STATUS bit 9 to the end of the new abort and does not halt for an error other than a record error, because the abort landed before HALTED was set.

After a record error the drain ends without a sweep and the block halts. An abort during that drain or while halted sweeps from RING_HEAD to the tail at the abort with ABORTED records, and the finish halts again with the record error kept in the ERR registers.

CLEAR_ERROR is taken in every state while HALTED is set. It clears HALTED, the ERR registers, ``rec_error`` and ``rec_stop`` in the next cycle. In the run state it also restarts the fetch at RING_HEAD. During an abort the finish cycle restarts the fetch instead. A record error that the abort latched before the clear, or latches in its cycle, keeps its flags and halts the block at the finish with its own cause, because its assignments come after those of the clear.

The register slave (``jm_regs``) lets an ABORT write land only when no burst is waiting to be presented on the AXI master. From the cycle after it holds both the address and the data of the write, it asserts ``issue_hold`` in ``jm_regs_cmd_t`` and ``regs_dma_hold`` to the DMA. The hold stops fetch and command issue, so no signal write starts, and stalls both DMA engines at their burst issue. The AXI master sets ``axi_regs_waiting`` while fetch or the DMA presents a request on its ports or a granted request waits in the skid register of either address channel, and ``jm_cmd_write`` sets ``signal_queued`` in ``jm_cmd_regs_t`` while a signal write is in its stage. Records are left out, because they may still be written. In the first cycle with the hold asserted and neither flag set, the write is taken into the registers, and it lands in the next cycle with its response and the abort strobe. Every burst granted before the hold is then on the bus or accepted, and no new one can reach the bus. The hold stays asserted until STATUS.ABORTING has fallen, so nothing is issued between the response and the drain that the abort strobe starts. ``jm_abort_chk``, bound to ``jm_mxu_top``, asserts that from the cycle after the response handshake of an ABORT write until STATUS.ABORTING falls no AR and no AW other than a record's comes up on the master, either with a rising VALID or behind an accepted burst.

Verification
------------

``make test-ctrl`` runs ``jm_ctrl_tb`` for both builds and three seeds each. The testbench connects the registers, the command processor, the scoreboard and the AXI master to a memory model, a DMA stand-in and two engine stand-ins, which run at the same time with random delays. The DMA stand-in takes no descriptor while ``regs_dma_hold`` is asserted. It computes the scratchpad ranges of every command it writes from the command fields and checks at every engine handshake that no older, unfinished command has a conflicting range. At every engine handshake it also checks that RING_HEAD has reached the latest fence written before the command. ``jm_cmd_chk`` asserts that a descriptor reaches its engine only while its id is granted and that records are issued in ring order. It asserts that a CLEAR_ERROR while HALTED is set leaves HALTED and the ERR registers at 0 in the next cycle, unless it lands in the finish cycle that halts for a record error latched during the abort. It also asserts that each descriptor register keeps its valid and payload until the engine takes the descriptor, except while ``cmd_eng_abort`` is asserted and except a descriptor whose id is not older than the stop point, by the same age test as ``jm_cmd``. ``jm_regs_chk`` asserts the AXI4-Lite rules of the register port: no ready and no response in reset or in the first cycle after it, responses held until taken, one read and one write at a time, a write response only after both the address and the data of its write, only OKAY and SLVERR, and no read taken behind a write until the write has landed. A write lands in the first cycle of its response, in which SEMi and RING_HEAD writes reach the command processor, and they show in its status from the cycle after. The checker asserts that every write strobe to the command processor (RING_TAIL, RING_HEAD, SEMi, ABORT and CLEAR_ERROR) comes in that cycle, and that no read is taken in it, whatever register was written.

.. list-table::
   :header-rows: 1

   * - Test
     - Case and check
   * - register read behind a write
     - SEM9, RING_TAIL, INT_ENABLE and RING_HEAD are each written and read back 0 to 3 cycles after the write is taken, before its response. Every read returns the written value. Then RING_HEAD is written 13 to 16 in a ring of 16 slots, RING_SIZE is written 2, and RING_HEAD is read 0 to 3 cycles behind it and must return the head masked to 4 slots.
   * - ring size change
     - With a wait blocked and ENABLE cleared, a RING_SIZE write must answer SLVERR and leave the size. After 14 commands in a ring of 16 slots, RING_SIZE 2 must leave RING_HEAD and RING_TAIL at 2, RING_HEAD written 18 must read 2, and a fence, a signal and a fence then retire at slots 2, 3 and 0.
   * - partial semaphore write beside a signal add
     - Byte 3 of SEM6 (0xFF) is written with 0 while a signal adds 1, at 48 delays from the release of the wait ahead of the signal. SEM6 must read 0x100, the result in either order, and the test fails unless an add lands in the cycle in which the write is taken.
   * - concurrent
     - 300 random loads, stores, matmuls and post-processes over four scratchpad areas. It fails unless two engines ran at once and a queue head waited for its grant.
   * - younger error
     - DR-14, a long matmul and a younger independent load that gets SLVERR while the matmul runs. The matmul retires DONE, the load FAILED and the rest CANCELLED.
   * - failing load with a waiter
     - DR-3, a matmul waits for a load into its A operand and the load gets DECERR. The matmul never reaches the sequencer and retires CANCELLED.
   * - pipelined records
     - 24 waits at 150 cycles of memory latency must retire in fewer than 1,800 cycles with more than one and at most four record writes outstanding
   * - abort with every engine busy
     - an abort while the DMA, the sequencer and the post-processor each hold a command, then a new ring
   * - stop point across the id wrap
     - A post-process waits in its descriptor register with the last retirement id behind a running one, and a younger command fails decode with id 0. The test fails unless the stop point stood there, and unless the waiting post-process reaches its engine and retires DONE.
   * - record error with records in flight
     - The record of slot 5 fails with later records in flight. Earlier records are exact, slots 6 to 8 are either absent or exact, later ones are absent and RING_HEAD stays at 5. After CLEAR_ERROR every record is rewritten.
   * - second abort during an abort
     - A wait blocks slot 0 ahead of four fences, and every write is answered 60 cycles after its W beat. Three fences are published while the first abort sweeps, and a second ABORT follows. All eight slots must retire ABORTED.
   * - abort at the end of a cancel sweep
     - Slot 6 fails decode and slot 7 is cancelled. A fence is published behind the latched tail, and the ABORT write lands in the cycle in which the CANCELLED record of slot 7 is answered. The test fails unless it landed there, and slot 8 must retire ABORTED without a halt.
   * - abort while halted by a record error
     - The record of slot 4 of ten fences, loads and stores fails. An abort while that record still fails must end at slot 4 with RECORD_SLVERR latched again and INT_STATUS bits 8 and 9 set. With the record path repaired and three fences published during the halt, a second abort must retire slots 4 to 12 as ABORTED and keep HALTED and the record error, and nothing may run after CLEAR_ERROR.
   * - abort in the drain of a record error
     - The record of slot 5 of twelve waits fails at 60 cycles of latency, and the ABORT write lands in the drain while later records are in flight. Slots 5 to 11 must retire ABORTED with RING_HEAD at 12, HALTED and RECORD_SLVERR at slot 5.
   * - failure behind waiting descriptors
     - An older matmul and an older store wait in their descriptor registers behind a busy sequencer and a busy DMA when a younger command fails decode. Both must reach their engines and retire DONE, and the test fails unless both waited there while the stop point was set.
   * - abort landing
     - A second ABORT is written 0 to 15 cycles after the response to the first. After a decode failure, an ABORT write begins 0 to 19 cycles after the stop point is set, while the response to the FAILED record is held for the first four of them. The test fails unless aborts landed in the drain, in the sweep, in the finish cycle and after the halt. Every wait published before an ABORT must retire ABORTED, and the engine must halt only if HALTED was already set when the ABORT landed.
   * - clear during an abort
     - A decode failure (a fence, opcode 0x33 and a fence) or a failed record halts the block, and six fences are published. The CLEAR_ERROR write begins 0, 1, 2 and more cycles after the ABORT response, until it lands after the abort. HALTED and the ERR registers must read 0 after the abort, INT_STATUS must hold bit 9 alone, the six fences must retire ABORTED, and a fence published next must retire DONE without a second CLEAR_ERROR. In a third sweep the fourth ABORTED record fails. RECORD_SLVERR at that slot must stand with HALTED and INT_STATUS bits 8 and 9, and the fences from that slot on must retire DONE after CLEAR_ERROR. The test fails unless the write landed in the drain, the sweep and the finish cycle, and in the cycle of the failed response.
   * - issue rate
     - 200 waits on a satisfied semaphore and then 200 fences, with a memory that takes and answers every request at once, each ring failing above one cycle per issued command on the large build and four on the small build, then the same rings at one cycle of latency, printed only

Formal proof
------------

``make formal-cmd`` runs SymbiYosys on ``jm_cmd`` with its own ``jm_cmd_control``, ``jm_cmd_retire``, ``jm_cmd_queue``, ``jm_cmd_ranges``, ``jm_cmd_write`` and ``jm_fifo`` instances. Fetch and decode are replaced by stand-ins in ``dv/unit/cmd/formal``. The fetch stand-in offers one command per cycle from free bits until RING_TAIL, and the decode stand-in passes it on in the same cycle with a free kind, semaphore value and range. The three engines take descriptors whenever their free ready is set, complete held commands in any order with or without an error, and drop every held command while ``cmd_eng_abort`` is asserted. Grants, registration ready and scoreboard idle are free inputs.

The ring has 8 slots and RING_TAIL is fixed after reset. CMD_ID_W is 3, as in the product, so every retirement entry can be in use. CTRL.ABORT is free, and no other register is written. Every write response is OKAY, so record and signal write errors are not part of the proof.

.. list-table::
   :header-rows: 1

   * - Property
     - Task
     - Assertion in ``jm_cmd_chk``
   * - An engine command takes a retirement entry in the cycle it leaves decode, and an entry is reused only after its command has retired.
     - order
     - "engine command left decode without a retirement entry", "reused before its command retired"
   * - An engine takes a command at most once, only after decode, and only the engine of its kind.
     - order
     - "took id twice, unissued or of another engine"
   * - Commands retire once each and in ring order, RING_HEAD is at the slot of the retiring command, and an engine command retires only after its engine completed it.
     - order
     - "retired out of order, twice or before its engine completed", "head jumped"
   * - From the cycle after the stop point is set, no descriptor younger than the stop point is newly offered to an engine.
     - order
     - "offered id, younger than failing id"
   * - A drain ends with RING_HEAD at the latched tail.
     - order
     - "sweep ended at slot before slot"
   * - A fence is issued only when every earlier engine command has completed, and a load, store, matmul or post-process is issued behind a fence only once the fence is the oldest unretired command.
     - order
     - "fence issued with an earlier engine command not done", "issued before the records ahead of fence id returned"
   * - No engine takes a command younger than the failing one once the failure has arrived.
     - stop
     - "offered id, younger than failing id", which also covers a command left in a descriptor register
   * - ``cmd_eng_abort`` falls only in the cycle after ``dma_cmd_idle`` and ``seq_cmd_idle`` were both high.
     - abort
     - "abort released before the DMA and the sequencer were idle"

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
   * - order
     - abc bmc3
     - bounded proof, depth 12 cycles
   * - stop
     - abc bmc3
     - bounded proof, depth 12 cycles
   * - abort
     - smtbmc yices
     - complete proof, k-induction of depth 1
   * - cover
     - smtbmc yices
     - every cover reached within 13 cycles

The abort task is built with ABORT_HOLD set, which leaves out the bounded properties, so that its one property is proved by induction. Every engine reader that marks reads dropped under the abort relies on it, because ``seq_cmd_idle`` includes the idle of each feeder reader.

The stop task covers the descriptor registers as well as the queue heads. A younger command that left its queue before the stop point was set stays in its register with its valid withdrawn, so the engine never takes it. ``jm_cmd_chk`` asserts the same rule in simulation.

The covers reach a retirement through each engine, an error drain that ends at the latched tail, an abort that ends at the tail with a dispatched command not yet retired (step 12), a new descriptor offered after a failure, a fence issued while an earlier command has not retired, and an engine command issued behind a fence that has not retired. The abort cover needs one cycle more than the proofs' bound, because a record reaches the write response only through the stage of ``jm_cmd_write``, so the cover task runs to 13 cycles. An error drain with a younger command still in its engine needs more than 12 cycles and is not reached by the proofs.

abc bmc3 took about 100 seconds for cycle 12 and 300 seconds for cycle 13, which sets the bound. ``jm_cmd_chk`` asserts the six order properties in every simulation of ``jm_cmd``. With queue heads that ignore the stop point, its stop-point assertion fails on all three seeds of the small ``make test-ctrl`` build.

Each order property fails when a fault is planted in a copy of the RTL:

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Failing check
     - Step
   * - the descriptor register stays valid after the engine takes it
     - one dispatch per command
     - 5
   * - post-processes go to the DMA queue
     - engine of its kind
     - 4
   * - records are issued for commands still pending
     - retirement after completion
     - 4
   * - the retirement read pointer advances by two
     - ring order
     - 5
   * - queue heads ignore the stop point
     - stop point
     - 7
   * - the sweep ends one slot before the latched tail
     - retirement once
     - 6
   * - a fence is issued with engine commands pending
     - fence
     - 3
   * - engine commands behind a fence are not held
     - fence
     - 4
