Region scoreboard
=================

The region scoreboard (``jm_sb``) orders the scratchpad accesses of commands that run at the same time. It holds a table of entries, one per registered byte range, each with its command id, region number, read or write kind and the range [base, end). A command is granted when no entry of an older command conflicts with one of its own: an older write overlapping one of its reads (read after write), or an older read or write overlapping one of its writes (write after read, write after write). Two reads never conflict, and the ranges of one command never block each other.

Registration
------------

The command processor registers every scratchpad range of a command at decode, one range per beat, in ring order. The last beat of a command carries ``cmd_sb_reg_last``. A command without a scratchpad range sends a single beat with ``cmd_sb_reg_used`` at 0. A strided region is registered as its bounding range. Command ids are the command processor's own (its retirement queue index), so an id names at most one command at a time. A command becomes live with its first beat and is then younger than every live command, so age is ring order.

A beat is held in one register stage. In the next cycle it is compared with every entry in parallel and written into the lowest free entry, together with its row of the conflict matrix (the entries it must wait for). The same comparison sets its column for younger entries, which is needed only for a range that the oldest command registers after younger ones (a tile range of the sequencer). The matrix is fixed when an entry is written, so the grant needs no comparator, only an AND-OR over the matrix, registered once.

The last RESERVED free entries are taken only by the command that ``cmd_sb_oldest_id`` names. A beat that finds no entry it may take stays in the register stage and ``sb_cmd_reg_ready`` is 0, which stalls decode. A command that was already granted is never stalled.

Release and flush
-----------------

A release with ``unit_sb_release_all`` frees every entry of the command, and the command processor issues it when the command's engine reports it complete. A release without it frees the entries of one region of the command, when a unit reports that it has finished with that region. ``cmd_sb_flush_ids`` frees every entry of each command it names, in one cycle. The command processor flushes the commands younger than a failing one and, on abort, every command. A beat in the register stage is dropped by a release or a flush that names it, so no entry outlives its release.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cmd_sb_reg_valid``, ``sb_cmd_reg_ready``
     - in, out
     - registration handshake
   * - ``cmd_sb_reg_id``, ``cmd_sb_reg_region``
     - in
     - command id and region number, unique within the command
   * - ``cmd_sb_reg_used``, ``cmd_sb_reg_write``
     - in
     - beat carries a range, range is written
   * - ``cmd_sb_reg_base``, ``cmd_sb_reg_end``
     - in
     - byte range [base, end), end one bit wider than base
   * - ``cmd_sb_reg_last``
     - in
     - last beat of the command
   * - ``cmd_sb_oldest_valid``, ``cmd_sb_oldest_id``
     - in
     - oldest unretired command, allowed into the reserved entries
   * - ``unit_sb_release_valid`` and ``_id``, ``_all``, ``_region``
     - in
     - RELEASES release ports, each of a whole command (``_all`` at 1) or of one region
   * - ``cmd_sb_flush_valid``, ``cmd_sb_flush_ids``
     - in
     - flush of the commands in the id mask
   * - ``sb_cmd_granted``
     - out
     - one bit per id, the command may enter its engine
   * - ``sb_cmd_idle``
     - out
     - no beat held, no entry and no live command

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ENTRIES
     - 16
     - table entries
   * - RESERVED
     - 2
     - entries only the oldest command may take
   * - ID_W
     - 3
     - command id width
   * - REGION_W
     - 3
     - region number width
   * - ADDR_W
     - 20
     - byte address width
   * - RELEASES
     - 2
     - release ports

Timing
------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Last beat accepted to ``sb_cmd_granted``, no conflict
     - 2
   * - Release or flush to ``sb_cmd_granted`` of a waiting command
     - 2
   * - Release or flush to ``sb_cmd_granted`` low for that command
     - 1

A grant, once given, stays asserted until the command is released or flushed. ``sb_cmd_reg_ready`` depends on the release and flush inputs in the same cycle, so those must come from registers.

Use by the units
----------------

A waiting command must hold no engine. The queues dispatch in ring order and look at the grant of their head only. Every conflict points to an older command and the oldest command has none, so the queues cannot deadlock as long as the oldest command's ranges fit in the table. The oldest command may register extra ranges after it was granted (tile ranges) only inside a range of its own of the same kind, and at most RESERVED of them at a time. A range outside its own ranges could overlap a younger command that was already granted.

Integration
-----------

``jm_mxu_top`` instantiates the scoreboard with ENTRIES 26, RESERVED 2, ID_W 3 (the retirement queue index), REGION_W 3, ADDR_W 20 and RELEASES 7. The command processor drives the registration, the flush (every id while it holds ``cmd_eng_abort``) and three release ports with ``unit_sb_release_all`` at 1, one per engine. The sequencer and the DMA drive four more ports with ``unit_sb_release_all`` at 0, so a command can release part of its ranges before it completes. Every release port is driven from a flop in the unit that owns it. Tile ranges are not used, and the reserved entries only let the oldest command register while younger ones fill the table. The command processor waits for ``sb_cmd_idle`` before it leaves a drain. Its registration and dispatch are described in ``doc/units/cmd.rst``.

.. list-table::
   :header-rows: 1

   * - Port
     - Driven by
     - Releases
     - When
   * - 0, 1, 2
     - ``jm_cmd``, from ``dma_cmd_done``, ``seq_cmd_done`` and ``vpu_cmd_done``
     - every range of the command
     - one cycle after the engine reports the command complete
   * - 3
     - ``jm_seq_release`` (``seq_sb_release[0]``)
     - region 0 (A), then region 3 (A scales) in the next cycle
     - once ``feed_seq_row_launch`` has counted the last row of the matmul's last pass
   * - 4
     - ``jm_seq_release`` (``seq_sb_release[1]``)
     - region 1 (B), then region 4 (B scales) in the next cycle
     - once ``feed_seq_wt_loaded`` has counted the weight load of the matmul's last pass
   * - 5
     - ``jm_dma`` (``dma_sb_release[0]``)
     - region 1 of a load (destination)
     - one cycle after the read engine completes the load, which is when its last line write has been accepted
   * - 6
     - ``jm_dma`` (``dma_sb_release[1]``)
     - region 1 of a store (source)
     - one cycle after the data of its last line read has returned

A region that a command did not register (A or B in memory, no scales) is still named by its release, which then frees nothing. The channel vectors, C and the staging region of a matmul and every range of a post-process are held until completion. A unit never names a command after its completion. The sequencer drops the releases it still owes once a prefetch or store of it has failed or an abort starts, and the DMA drops them during an abort, so a failed or aborted command keeps those ranges until its completion release or the flush.

Verification
------------

``make test-sb`` runs ``tb_sb`` in two configurations, three seeds each. The testbench plays the command processor: it registers random commands of up to five ranges in ring order (one in sixteen without a range), dispatches the head of two queues when granted, releases regions early, retires in ring order, registers tile ranges for the oldest command, flushes the commands younger than a random one and aborts. The reference ``jm_sb_shadow`` keeps the ranges per command and region and computes the hazards from the ordering rules. Every grant is compared with it each cycle, a watchdog fails a run in which no command retires for 4,000 cycles, the table must be idle and empty after a final drain, and the run fails if a traffic class (each hazard kind blocking a command, decode stall, flush, abort, tile range, early release) never occurs. ``jm_sb_chk`` is bound to ``jm_sb`` and asserts the same rules as concurrent properties.

.. list-table::
   :header-rows: 1

   * - Configuration
     - ENTRIES
     - RESERVED
     - ADDR_W
     - Range length
   * - dense
     - 8
     - 2
     - 8
     - 1 to 48 bytes
   * - wide
     - 26
     - 2
     - 20
     - 1 to 300,000 bytes

``make formal-sb`` runs SymbiYosys on ``jm_sb_formal`` with 3 entries (2 for the stall task, so that a command of two ranges needs the reserved entry), 1 reserved, 2 command ids, 2 regions and 2-bit addresses. The harness assumes ring-order registration and leaves releases and flushes free. It watches one range of an older command and one overlapping range of a younger command of a conflicting kind, each chosen by a free input.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Result
   * - order
     - the younger command is not granted while both watched ranges are held (read after write, write after read, write after write)
     - bounded proof, depth 16 cycles (abc bmc3)
   * - live
     - a grant names a live, completely registered command and holds until its release, and the oldest complete command is granted within 2 cycles while the table has room outside the reserved entries
     - complete proof (abc pdr)
   * - stall
     - registration is refused only when more than ENTRIES - RESERVED ranges are held, and only when the table is full while the oldest command registers alone
     - complete proof (abc pdr)
   * - cover
     - both conflict kinds and a decode stall are reached
     - reached (smtbmc yices)

The ordering task is bounded because abc pdr did not finish on it within four minutes and k-induction of depth 16 fails its induction step, since the harness states no invariant that ties the watched ranges to the table. Depth 16 covers filling the table, releasing every entry and reusing both ids.

In the top-level tests ``jm_release_chk`` is bound to ``jm_mxu_top``. It keeps the ranges of every command and region as the scoreboard's ports register and release them, and asserts that no unit touches a range that its command has released. Its checks rest while ``cmd_eng_abort`` is asserted and from a failed completion until the abort, because the engines of a failed command run on after its ranges are released.

.. list-table::
   :header-rows: 1

   * - Requester
     - Asserted
   * - feeder, activations, weights and A scales
     - every request in a walker queue or in the reader's request register lies in a held range of the command of its pass (A or staging, B, B scales or staging, A scales)
   * - feeder, staged A or B
     - a request of a pass is made only while its staging buffer's credit is out
   * - DMA line writes
     - the line lies in the range of the oldest load of the read engine, or in the staging region of the matmul whose prefetch it is
   * - DMA line reads
     - the line lies in the range of the store whose span it belongs to, or in the staging region of the matmul whose C it stores
   * - post-processor writes and reads
     - the line lies in C, the staging region or the vectors of a matmul in the sequencer, or in a range of a post-process in the post-processor
   * - region releases
     - the release names a command whose ranges are registered

Rows 41 to 46 of ``dv/mutants/table.csv`` are drawn from ``jm_sb``, and ``make mutants`` expects ``make test-sb`` to kill each of them.
