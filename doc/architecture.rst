Jumilla-MXU microarchitecture
=============================

The engine runs on one clock. Commands arrive through a ring in memory,
operands pass through a banked scratchpad, and the PE array works on one
activation row per cycle. Every unit below is a separate module with a
``jm_`` prefix. Sizes that differ between the builds come from the class
``jm_cfg #(BUILD)`` in ``jm_pkg``, which also holds the payload types that
change with the build (scratchpad lines, AXI beats, array rows and
columns). Fixed formats such as commands, DMA descriptors and pass tags are
plain packed structs in ``jm_pkg``.

Control path
------------

``jm_regs`` is the AXI4-Lite slave. It holds the software-visible
registers and passes the ring pointers, control bits and semaphore writes
to the command processor in one struct (``jm_regs_cmd_t``). It receives
status, error, head, retired count, semaphore values and interrupt events
back in another (``jm_cmd_regs_t``).

``jm_cmd`` fetches up to eight commands ahead of execution into a buffer,
one AXI beat per command on the large build and a four-beat burst on the
small build. Decode checks every field and computes the scratchpad and memory
extents of load, store and matmul commands in a pipeline of its own, so
the multiplies of counts by strides do not share a cycle with anything
else. Commands leave decode in ring order. Loads and stores go to the DMA
as ``jm_dma_desc_t``, matmuls to the sequencer as ``jm_mm_desc_t``, and
the other opcodes are executed in the command processor. Every scratchpad
range of a command is registered in ring order in the region scoreboard
(``jm_sb``, a block of its own beside the command processor),
and loads and stores, matmuls and post-processes each wait in a queue of
their own until the scoreboard grants them, so independent commands run at
the same time (``doc/units/cmd.rst``). The DMA and the sequencer give back
the ranges of loads, stores and matmul operands as soon as they have
finished with them, and every other range is held until its command
completes (``doc/units/sb.rst``). Retirement is in ring order and
writes one 8-byte record per command through the AXI master, with up to
four record writes outstanding.

``jm_axi_mst`` merges four requesters onto the AXI4 master: command fetch
and DMA reads on the read side, records and signal writes and DMA writes on
the write side. Each requester has a fixed ID, so responses need to be in
order only per requester. Write data follows the order of granted AW
handshakes through a small owner FIFO, because AXI4 carries no write ID on
the W channel. Outstanding bursts are counted against the limits of 64
reads and 32 writes.

Data movement
-------------

``jm_dma`` has a read engine for loads and a write engine for stores, fed
from two descriptor queues. The sequencer's queue is served first. An
address generator walks the three dimensions and splits every row into
bursts of at most 1 KiB that do not cross 4 KiB. Load data is rotated into
scratchpad line alignment and written as whole lines, with byte masks only
on the first and last line of a row. Store data is read from the
scratchpad, rotated into bus alignment and buffered per burst, and the AW
of a burst is issued only when its data is complete, so a burst in flight
never waits for the scratchpad.

``jm_spad`` holds the operands in single-port SRAM banks behind the
``jm_ram_sp`` wrapper. The bank of a line is the XOR of the line address's
bank-width fields, so power-of-two strides spread across banks. Seven
requesters compete per bank. The feeder's three ports come first, the
others take turns, and a requester that has waited eight cycles is served
ahead of the feeder. A read returns its line four cycles after it was
accepted. The macros have no write mask, so a partial-line write reads the
line, merges and writes it back, holding the bank for two cycles.

Compute path
------------

``jm_seq`` walks a matmul as N tiles of C columns, M tiles of up to 512
rows (one accumulator half) and K passes, K innermost and ascending. For
each tile it takes an accumulator half through its ownership flag, hands
the feeder one descriptor per pass and then hands the accumulator and the
post-processor the tile's drain. Operands in memory are read through the
sequencer's own DMA queue into staging buffers in the scratchpad, A by
tiles or held whole, B by K groups or in panels of up to four N tiles,
and C is stored from a ring of staging rows in groups of 64 rows behind
the drain (``doc/units/seq.rst``).

``jm_feed`` reads activation rows and weight rows through its scratchpad
ports. Weights for the next pass are loaded into the idle weight register
of every PE while the current pass streams. A weight write is ordered in
launch time: it applies to every row launched after it and to none before,
so the idle bank can be written from the cycle after the last row using it
was launched. An activation row is launched only when all of its elements
are in the row buffer. The decision is made once per row, and fixed delay
lines then skew the row's elements into the folded array (array row k is
delayed by k in the upper half and by R-1-k in the lower half). Passes
shorter than L_acc (24 cycles) are padded with invalid rows, so two
updates of one accumulator row are always at least L_acc apart.

``jm_pe_array`` is folded. The upper half passes partial sums down, the
lower half passes them up, and both reach the middle row together. A PE
has two pipeline stages: decode, multiply and alignment into a 70-bit lane
with NaN and infinity flags, then the addition into the incoming partial
sum. Each PE holds two weight registers with their format bits, and the
row's bank bit selects one. The pass tag (formats, accumulator half and
row, first and last markers) travels with every row, so format changes and
tile ends take effect row by row. Activations move one column per cycle,
so column n sees a row n cycles after column 0.

``jm_colred`` sits at the middle row. For INT8 it adds the upper and lower
partial sums into one 32-bit value per column and marks it signed or
unsigned. For the FP formats it forms the 32-element block sums, applies
the block scales and rounds each block sum once to FP32.

``jm_acc`` keeps two halves of 512 rows in 1R1W register-file macros
behind the ``jm_ram_1r1w`` wrapper. Each column slice carries its own row
address, so the array's column skew is kept all the way to the macros. An
update reads the row, adds the column's block sums in K order and writes
the row back, and a result still in the pipeline or the write port is
forwarded to a later read of the same row. A drain starts only after the
tile's last-row marker has left the write port of the last column, and it
releases the half when its last row has been read.

``jm_vpu`` takes drained rows through L lanes and writes them into the
scratchpad as whole lines where it can. It also runs post-process commands
on scratchpad rows through the same lanes. Every lane holds a
special-function lane of ``jm_sfu`` (a pipelined CORDIC), and a
post-process holds the channel scale and bias lines of its first row for
the rows after it (``doc/units/vpu.rst``).
