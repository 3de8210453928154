Post-processor
==============

``jm_vpu`` converts accumulator rows during a matmul drain and scratchpad rows
for post-process commands, and writes the results to the scratchpad. Both
kinds of work run through the same pipeline of L lanes (16 large, 4 small),
one beat of L columns per cycle. A beat enters at the issue stage, passes the
lane arithmetic and the special-function unit, and leaves as L output codes
that are packed into scratchpad lines.

Blocks
------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jm_vpu``
     - lane input stages, special-function unit, beat credit, idle
   * - ``jm_vpu_intake``
     - drain queue and vector request queue, two entries each
   * - ``jm_vpu_vec``
     - channel scale and bias buffers of the drains
   * - ``jm_vpu_src``
     - source, vector and row-value reader of a post-process command, held
       vector lines
   * - ``jm_vpu_rd``
     - scratchpad read port, request holding register, response owner
   * - ``jm_vpu_issue``
     - post-process command register, job and beat position, issue register
   * - ``jm_vpu_lane_in``
     - one lane up to the special function
   * - ``jm_vpu_lanes_out``
     - reciprocal register, normalize and conversion of every lane, row reductions
   * - ``jm_vpu_out``
     - beat queue, line packer, reduction lines, write stage and port, completions
   * - ``jm_vpu_pkg``
     - records passed between the blocks (``drain_ctrl_t``, ``vec_req_t``,
       ``ctrl_t``, ``operands_t``, ``src_beat_t``)

Lane pipeline
-------------

Every lane applies the steps below in order. A step that is not selected is
still executed with a neutral operand (a product with 1.0 or a sum with -0),
which leaves every value unchanged, so every beat has the same latency.

.. list-table::
   :header-rows: 1

   * - Step
     - Module
     - Latency (cycles)
     - Operation
   * - issue
     - ``jm_vpu_issue``
     - 1
     - beat register, operands selected
   * - to FP32
     - ``jm_vpu_tofp``
     - 3
     - INT32 and UINT32 rounded to nearest even, BF16 widened, FP32 unchanged
   * - channel scale
     - ``jm_fp32_mul``
     - 5
     - product with the column's scale
   * - bias
     - ``jm_fp32_add``
     - 5
     - sum with the column's bias
   * - row value
     - ``jm_fp32_add``
     - 5
     - x - v for sub_exp
   * - special function
     - ``jm_sfu``
     - SFU_LATENCY
     - exp for sub_exp, otherwise the selected function
   * - normalize
     - ``jm_fp32_mul``
     - 5
     - product with 1/v
   * - conversion
     - ``jm_vpu_cvt``
     - 4
     - rounding to out_fmt, overflow mode, NaN codes

A raw INT32 output bypasses both multipliers and uses the integer mode of both
adders, so the sum reaches the scratchpad unchanged. The row reductions take
the FP32 value after normalize.

Flow control
------------

The lane pipeline cannot stall. Converted beats wait in a 128-entry queue
held in ``jm_ram_1r1w`` (``jm_vpu_ram_fifo``) for the line packer and the
write port, both in ``jm_vpu_out``. The queue reads a beat only while its
two-entry skid FIFO has room for it, and the skid FIFO takes the beat in the
cycle after the read, so the RAM runs with HOLD clear. A beat is issued only while the beats in flight plus the queue
fill stay below the queue depth, so the queue never overflows and the drain
keeps one beat per cycle as long as the pipeline latency is below 127 cycles.

Requests to the scratchpad leave through a holding register on the read port
and a stage of two lines on the write port. A request once shown is kept
until the scratchpad accepts it, also during an abort, because the
scratchpad requires it. An abort drops the stage lines that were never shown.
Read data of a read accepted during an abort is dropped.

Each port registers the bank of its request (``jm_cfg::spad_bank_of``, the
hash of ``jm_spad``) when the request is loaded. On the large build a
post-process with 4-byte input reads one source line per beat, so its read
has no slack. A post-process line that meets the shown read on its bank in
its first cycle in the stage therefore lets the next line of the stage go
first, or is shown one cycle later when that line is absent, is the last line
of the command, is a reduction line or has the read's bank too. The line is
shown late only while the beat queue holds fewer than 6 beats, well below its
credit. The read then goes on, and a late line leaves a spare line in the
stage, so later meetings swap lines at no cost. A line is passed over at most
once. With other input formats and on the small build the source reads leave
slack, and the read yields the bank to the write as described for
``jm_spad``.

Matmul drain
------------

A drain row of C values is taken as ceil(n_valid/L) beats. Beat b of row r
lands at ``c_addr + r c_stride + b L s``, with s the output element size.
The line packer merges beats into a line and writes the line at the end of
the line or of the row, with a byte mask of the valid columns. The channel
scale and bias vectors of a drain are read by ``jm_vpu_vec`` into one of two
buffers of C words each, only the lines that hold the tile's columns n0 to
n0 + n_valid - 1, while the previous drain is still running. A later drain
of the same matmul whose vector lines equal those of the buffer loaded last
reuses it, so the M tiles of one N tile read their vectors once. The
scoreboard holds a matmul's vectors until it completes, so they cannot
change between its drains. The first drain of every matmul reads its lines
again and marks both buffers empty, because a load can rewrite the vectors
between two matmuls while the post-processor stays busy.

Each drain (``jm_drain_t``) carries the matmul's function, vec_addr and N,
the first column n0 of its tile, and cmd_first, which the sequencer sets on
the first drain of each command. The scale vector of the tile is at
``vec_addr + 4 n0``. The bias vector is at ``vec_addr + 4 n0`` without
chan_scale and at ``B + 4 n0`` with it, where B is ``vec_addr + 4 N``
rounded up to the next line.

Drain progress
--------------

The sequencer learns from two pulses how far a drain has reached the
scratchpad. Both are registered from the write port and are asserted in the
cycle after the scratchpad accepts the write in question, so a row they
report can be read back by any later request.

.. list-table::
   :header-rows: 1

   * - Signal
     - Asserted for one cycle
   * - ``vpu_seq_row_done``
     - per drain row, after the last line of the row is accepted
   * - ``vpu_seq_done_valid``
     - per drain, after the last line of its last row is accepted

Rows are reported in drain order, at most one per cycle, and the pulse of the
last row of a drain falls in the same cycle as its ``vpu_seq_done_valid``. A
drain of zero rows gives only ``vpu_seq_done_valid``. Post-process commands
and reduction lines give neither pulse. The last beat of a row always closes
its line, so the line packer never holds the end of one row together with
the next.

Post-process command
--------------------

``jm_vpu_src`` reads the source rows, the vector lines and the row values
through one read port into four line queues of 8 lines, and cuts them into
beats. With normalize, every row starts with one extra beat that carries the
row value through the special-function unit as a reciprocal. Its result is
held as 1/v for the data beats of that row.

Every row needs the same scale and bias lines, so the first row also writes
the first HOLD_LINES (128) lines of each vector into a ``jm_ram_1r1w`` of
its own. The later rows read those lines from the RAM, one line per cycle
for each vector, and only lines past the 128th from the scratchpad. A held
line is read only when every scratchpad read of its vector has returned,
because the RAM and the scratchpad fill the same line queue and the queue
must stay in row order. The line queue takes a held line in the cycle after
its read, so this RAM also runs with HOLD clear. The held lines are dropped at the start of every
command and at an abort, because the scratchpad can change between
commands.

.. list-table::
   :header-rows: 1

   * - Stream
     - Lines read from the scratchpad
   * - source
     - ceil(cols s_in / line) per row, s_in 4 or 2 bytes
   * - scale, bias
     - n = ceil(cols / words per line) in the first row, max(0, n - 128) in
       every later row
   * - row values
     - one per line of row values

Row reductions
--------------

``jm_vpu_reduce`` combines a beat with a tree of L - 1 combine units, whose
first level takes lanes 2i and 2i + 1. On the small build a chunk of 16
columns is four beats, and two levels of ``jm_vpu_pair`` join the beat
results in arrival order. The last item of a row without a partner is
combined with the fill value, which gives the same bits as the fill columns
of the specification. A chunk result is added to partial j mod 4, and the
row result (p0 op p1) op (p2 op p3) is formed from a snapshot of the four
partials. Sums use ``jm_fp32_add`` and the maximum a comparison delayed to
the same latency.

On the large build every beat is a chunk, and the partial of chunk j + 4
must wait for the result of chunk j. The issue stage therefore inserts one
idle cycle after every fourth beat of a row when a reduction is selected.

Sizes
-----

The figures below follow from the structure.

.. list-table::
   :header-rows: 1

   * - Item
     - Large
     - Small
   * - Lanes (L)
     - 16
     - 4
   * - Beats per drain row
     - ceil(n_valid / 16)
     - ceil(n_valid / 4)
   * - Beat queue entries
     - 128
     - 128
   * - Issue to beat queue
     - 28 + SFU_LATENCY cycles
     - 28 + SFU_LATENCY cycles
   * - Extra cycles per post-process row with normalize
     - 1
     - 1
   * - Extra cycles with a reduction
     - 1 per 4 beats
     - 0
   * - Held lines per vector (HOLD_LINES)
     - 128, or 2,048 columns
     - 128, or 1,024 columns
   * - RAM macros of the held lines (128 x 64 bits)
     - 16
     - 8
   * - Write stage
     - 2 lines
     - 2 lines

Rates
-----

Every row of a post-process after the first runs at one source beat per
cycle, with or without chan_scale and bias, as long as each vector of the
row fits in the 128 held lines (2,048 columns on the large build, 1,024 on
the small build). The first row reads its vector lines from the scratchpad
through the same read port as its source lines. On the large build a
vector line holds the columns of one beat, so that row takes one extra
line read per beat for each vector. Rows with longer vectors read the lines
past the 128th again, and the beats that need them wait for the read port.
On the small build an FP32 source line and a vector line each hold two
beats, so one vector read again with every source line still fits in the
port's rate of one line per cycle, as the row of 129 lines shows. Normalize and the row reductions
of the large build add the idle cycles given under Sizes.

``make test-vpu`` measures the rate as the source beats taken per cycle
between the first and the last beat of one command, and again from the
first beat of the second row, with FP32 input and output and a scratchpad
that is always ready. It fails when a command whose vectors fit in the held
lines takes more than one cycle per beat after its first row. The table was
measured on commit 6ed2abe.

.. list-table::
   :header-rows: 1

   * - Command
     - Large, whole command
     - Large, after the first row
     - Small, whole command
     - Small, after the first row
   * - 16 rows of 16 beats
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - 16 rows of 16 beats, chan_scale
     - 0.969
     - 1.000
     - 1.000
     - 1.000
   * - 16 rows of 16 beats, chan_scale and bias
     - 0.941
     - 1.000
     - 1.000
     - 1.000
   * - 4 rows of 128 vector lines (2,048 large, 1,024 small columns), chan_scale and bias
     - 0.680
     - 1.000
     - 0.895
     - 1.000
   * - 4 rows of 129 vector lines (2,064 large, 1,028 small columns), chan_scale and bias
     - 0.670
     - 0.969
     - 0.895
     - 1.000
   * - 3 rows of 256 vector lines (4,096 large, 2,048 small columns), chan_scale and bias
     - 0.432
     - 0.500
     - 0.752
     - 0.800

Verification
------------

``make test-vpu`` checks ``jm_fp32_mul`` against the host FP32 multiply, the
conversion lane (``jm_vpu_tofp`` and ``jm_vpu_cvt``) against a C++
conversion written from the specification, with every input kind, output
format and overflow mode, and ``jm_vpu_reduce`` with 16 and 4 lanes against
a C++ reduction in the order of the specification, on rows of 1 to 300
columns with NaN, infinities and both zeros.

It also runs the whole unit (``dv/unit/vpu/tb_vpu.sv``) on both builds with
40 random post-process commands per seed (one seed on the large build,
three on the small build). Each command is run by the reference model
through its ring and by the design against a scratchpad whose read and
write ports accept a request with a probability of 30% to 100%, and the
whole scratchpad is compared byte for byte after every command. The
commands draw every input kind and output format, row_max, row_sum,
sub_exp, normalize, chan_scale, bias and the special functions, with 1 to
10 rows of 1 to 400 (large) or 160 (small) columns, and 1 to 6 rows of up
to 4,128 (large) or 2,056 (small) columns, whose vectors can pass the 128
held lines. The vectors are written anew before every command, often at the
same address, so a line held from an earlier command would show as a
difference.

``make test-vpu-rate`` runs ``dv/unit/vpu/tb_vpu_spad.sv``, the unit against
``jm_spad``, on both builds with every port ready. It loads the source
through the DMA write port and runs post-processes of 24 and of 48 rows of 16 beats from FP32 to
FP32, FP32 to BF16 and BF16 to FP32, with source at 0, destination at a
quarter of the scratchpad plus 0, 3, 8, 11, 12 and 14 lines, and both
strides 1,024 bytes. The destination is read back through the DMA read port
and compared with the reference model. It fails when the added 24 rows take
more than 16.010 cycles per row. The same three conversions then run with
destination rows two lines apart (a destination stride of 1,152 bytes on the
large build and 1,088 on the small build) at 3 and 8 lines past the quarter,
where a row end may cost a cycle, so the limit is 17.000 cycles per row.

The testbench also runs two drains of a full N tile with chan_scale and
bias and the same vector lines, from two commands, with a post-process
between them that keeps the unit from going idle. The vectors are rewritten
in the scratchpad while the post-process runs, and the second drain must
write results from the new vectors. The testbench fails when the unit goes
idle between the drains, because the case is then not reached. The rest of
the drain path is checked by ``make test-acc`` and the whole unit by the
top-level tests. ``dv/sva/jm_vpu_chk.sv`` checks the handshakes, row order
and queue credits in every simulation that holds the unit, and
``dv/sva/jm_vpu_src_chk.sv`` checks that a held vector line is read only
after it has been written and behind every scratchpad read of its vector.
``dv/sva/jm_vpu_out_chk.sv`` checks that a line is passed over once, that a
late line is shown in the next cycle, that a passed line is shown after the
line that went first, and that only post-process data lines other than the
last go first.
The fakeregfile_128x64 model in ``dv/models`` drives noise on its output in
every cycle after the one that follows a read, so a RAM user that relies on
a held output fails these tests.
