Jumilla-MXU interface specification
===================================

Jumilla-MXU is a matrix engine that software drives through a ring of
64-byte commands in memory. The engine fetches commands over its AXI4
master, moves operands between memory and its scratchpad, multiplies them
in a weight-stationary PE array and writes results and a completion record
for every command. Registers are reached through an AXI4-Lite slave. This
document specifies everything that can be observed at the ports of
``jm_mxu_top``.

Builds
------

``jm_mxu_top`` has one parameter, ``BUILD`` (type ``jm_pkg::jm_build_e``).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large (``JM_BUILD_LARGE``)
     - Small (``JM_BUILD_SMALL``)
   * - PE array, rows (R, along K) by columns (C, along N)
     - 64 x 64
     - 16 x 16
   * - Scratchpad
     - 1 MiB, 16 banks, 64-byte lines
     - 256 KiB, 8 banks, 32-byte lines
   * - Accumulator
     - 2 halves of 512 rows x 64 columns
     - 2 halves of 512 rows x 16 columns
   * - Post-processing lanes (L)
     - 16
     - 4
   * - AXI4 master data width
     - 512 bits
     - 128 bits

Clock and reset
---------------

The block has one clock (``clk``) and one active-low asynchronous reset
(``rst_n``). Reset assertion takes effect at once; release is synchronized
inside the block and completes on the second rising edge of ``clk`` after
``rst_n`` rises. While the block is in reset, and until that second edge,
every ready output (``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``m_axi_rready``, ``m_axi_bready``) is 0 and every valid
output is 0, so no port accepts or starts a transfer. ``irq`` is 0.

Reset returns every register to its reset value and discards every
transfer in progress. The scratchpad keeps its contents across a reset,
except the bytes of writes in progress when reset was asserted, which are
undefined. An AXI4 master cannot abandon a transfer that it has
started, so ``rst_n`` must also reset the AXI interconnect port attached to
``m_axi_*`` and the AXI4-Lite master driving ``s_axil_*``, discarding their
outstanding transfers. Read data or write responses of transfers issued
before the reset must never be returned after it, because the engine
reuses its IDs. To reset the engine alone while the interconnect keeps
running, software must first write CTRL.ABORT, wait until STATUS.BUSY and
STATUS.ABORTING are both 0 (nothing is then outstanding on the master), and
only then assert ``rst_n``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 480 MHz target
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - AXI4-Lite slave
     - address 12, data 32
     - register access (AWPROT and ARPROT are ignored)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - AXI4 master
     - address 48, data 512 (large) or 128 (small), ID 4
     - memory traffic (no AxLOCK, AxQOS, AxREGION or user signals)
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of INT_STATUS and INT_ENABLE

The master uses INCR bursts (AxBURST = 01), AxSIZE equal to the bus width
except for completion records and semaphore writes, AxCACHE = 0011 and
AxPROT = 000. No burst is longer than 1 KiB or crosses a 4 KiB boundary.
At most 64 read bursts and 32 write bursts are outstanding after any clock
edge. A read burst is outstanding from its AR handshake until the edge that
takes its last R beat, and a write burst from its AW handshake until the
edge that takes its B response. A burst that ends on an edge no longer
counts after it, so a new burst may be accepted on that edge at the limit.
Write data is sent in the order of the AW handshakes. The engine needs
responses in order only per ID. It uses these IDs:

.. list-table::
   :header-rows: 1

   * - ID
     - Traffic
   * - 0x0
     - command fetch (reads)
   * - 0x4
     - DMA reads (loads, operand prefetch)
   * - 0x8
     - completion records and semaphore signal writes
   * - 0xC
     - DMA writes (stores)

The memory may return responses of different IDs in any order and may
interleave read data of different IDs.

Port timing
-----------

Every port other than ``clk`` and ``rst_n`` is synchronous to the rising
edge of ``clk``. The partners of the block (the AXI interconnect, the
AXI4-Lite master and the logic behind ``irq``) are on the same clock, and
each of them launches and captures in flops behind a clock tree of its
own. The table gives the budget that the integrator must meet at every
corner. Every figure is measured from the rising edge of ``clk`` at the
port of the block. The block and each of its units are laid out against
these figures at 2.08 ns, and the same figures stand at the ports of
every unit.

.. list-table::
   :header-rows: 1

   * - Delay
     - Value
     - Meaning
   * - Input, maximum
     - 0.52 ns
     - Latest change of an input
   * - Input, minimum
     - 0.10 ns
     - Earliest change of an input
   * - Output, maximum
     - 0.52 ns
     - Time that the partner needs after an output settles, up to its
       next capturing edge
   * - Output, minimum
     - 0 ns
     - Time after the edge for which the partner needs an output held

The maximum input delay covers the partner's clock tree, its
clock-to-output time at the slow corner (up to 0.09 ns for an ASAP7
flop) and the wire and logic between its flop and the port. It is a
quarter of the clock period, so the block keeps three quarters of the
period for the logic behind an input.

The minimum input delay is the partner's earliest launch, which is the
insertion delay of its clock tree plus its clock-to-output time, both
at the fast corner. The partner's tree is balanced with that of the
block, whose layout puts its earliest flops 0.068 ns behind the ``clk``
port at the fast corner and its latest 0.16 ns behind it at the slow
corner (the routed AXI master, ``make pnr-axi_mst`` at commit fdf587b).
A partner flop clocked 0.068 ns after the edge, with a clock-to-output
time of 0.04 ns (an ASAP7 flop at the fast corner), changes its output
about 0.11 ns after the edge, so the budget is 0.10 ns. Port delays are
not set per corner, so the layout applies the same 0.10 ns at the slow
corner, where the partner launches later. An input that changes earlier
can break hold at a flop of the block that captures it directly, and
the integrator must then add delay on the partner's side.

The maximum output delay is the partner's wire and logic from the port
to its flop, plus that flop's setup time, less the insertion delay of
the partner's clock tree. It is a quarter of the clock period, like the
input.

The minimum output delay of zero asks the partner for no hold time past
the edge at ``clk``. Every output changes no earlier than the block's
own insertion delay plus the clock-to-output time of its flop, and the
layout counts that delay at every output. A partner whose capture flops
are balanced with the flops of the block sees the edge at about the same
time, so the clock-to-output time covers its hold time. A partner
clocked later than the flops of the block, by more than the
clock-to-output time less its hold time, must delay the outputs on its
own side.

``rst_n`` is asynchronous at the port and is not timed from it. Below
the top, every unit receives the synchronized reset and times it with
the input delays above.

Registers
---------

All registers are 32 bits wide at 4-byte aligned offsets. Accesses to an
offset not listed return SLVERR (reads return 0). Writes to read-only
registers are ignored and return OKAY. A write with WSTRB other than 0xF
updates only the enabled bytes. Writes marked "disabled only"
return SLVERR and change nothing while CTRL.ENABLE is 1, and writes
marked "disabled and not busy only" do so also while STATUS.BUSY is 1.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4A4D5855
     - identification
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - interface version
   * - 0x008
     - CONFIG0
     - RO
     - build
     - [7:0] array rows, [15:8] array columns, [23:16] post-processing lanes
   * - 0x00C
     - CONFIG1
     - RO
     - build
     - [15:0] scratchpad size in KiB, [31:16] AXI data width in bits
   * - 0x010
     - CTRL
     - RW
     - 0
     - [0] ENABLE, [1] ABORT (write 1, reads 0), [2] CLEAR_ERROR (write 1, reads 0)
   * - 0x014
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] HALTED, [2] ABORTING
   * - 0x020
     - RING_BASE_LO
     - RW, disabled only
     - 0
     - command ring base address [31:6]; bits [5:0] read 0
   * - 0x024
     - RING_BASE_HI
     - RW, disabled only
     - 0
     - [15:0] command ring base address [47:32]
   * - 0x028
     - RING_SIZE
     - RW, disabled and not busy only
     - 1
     - [4:0] log2 of the number of ring slots, 1 to 16. A write whose value
       after the byte enables lies outside 1 to 16, as does every value with
       a bit set above [4:0], returns SLVERR and changes neither RING_SIZE
       nor RING_HEAD and RING_TAIL
   * - 0x02C
     - RING_HEAD
     - RW, disabled and not busy only
     - 0
     - [15:0] slot of the oldest command not yet retired; masked to the ring size
   * - 0x030
     - RING_TAIL
     - RW
     - 0
     - [15:0] doorbell, the slot after the last command written; masked to the ring size
   * - 0x034
     - CQ_BASE_LO
     - RW, disabled only
     - 0
     - completion ring base address [31:3]; bits [2:0] read 0
   * - 0x038
     - CQ_BASE_HI
     - RW, disabled only
     - 0
     - [15:0] completion ring base address [47:32]
   * - 0x03C
     - RETIRED
     - RO
     - 0
     - number of records written with an OKAY response, wrapping at 2^32
   * - 0x040
     - ERR_CAUSE
     - RO
     - 0
     - [7:0] cause of the latched error (table below)
   * - 0x044
     - ERR_INDEX
     - RO
     - 0
     - [15:0] slot of the failing command, or of the first command without a record
   * - 0x048
     - ERR_ADDR_LO
     - RO
     - 0
     - faulting AXI address [31:0] for AXI causes, else 0
   * - 0x04C
     - ERR_ADDR_HI
     - RO
     - 0
     - [15:0] faulting AXI address [47:32]
   * - 0x050
     - INT_STATUS
     - W1C
     - 0
     - [7:0] interrupt commands by vector, [8] error halt, [9] abort done
   * - 0x054
     - INT_ENABLE
     - RW
     - 0
     - [9:0] enables for INT_STATUS
   * - 0x060
     - CYCLES_LO
     - RO
     - 0
     - cycles with STATUS.BUSY = 1, bits [31:0]; the read latches bits [63:32]
   * - 0x064
     - CYCLES_HI
     - RO
     - 0
     - bits [63:32] latched by the last CYCLES_LO read
   * - 0x068
     - ACTIVE_LO
     - RO
     - 0
     - valid activation rows launched into the array, bits [31:0]; the read latches bits [63:32]
   * - 0x06C
     - ACTIVE_HI
     - RO
     - 0
     - bits [63:32] latched by the last ACTIVE_LO read
   * - 0x080 + 4i
     - SEMi (i = 0 to 15)
     - RW
     - 0
     - semaphore i

Array utilization is ACTIVE divided by CYCLES. A valid row performs R x C
multiply-accumulates (2 x R x C at FP4).

STATUS.BUSY is 1 while any command has been fetched and not retired, while
a fetch, record or signal transfer is outstanding, and while an abort or
an error drain is in progress. STATUS.HALTED is 1 from the end of an error
drain until CLEAR_ERROR. STATUS.ABORTING is 1 from an ABORT write until the
abort completes.

An INT_STATUS bit that an interrupt command or event sets on the same
clock edge at which a W1C write clears it stays set.

The C header ``sw/jm_mxu_regs.h`` gives these offsets, fields and the
command layouts.

Command ring
------------

The ring holds 2^RING_SIZE slots of 64 bytes at RING_BASE (slot i at
RING_BASE + 64 i). Software writes commands into the slots from RING_TAIL
on and then writes the new RING_TAIL. The ring is empty when head equals
tail, so software keeps one slot free. Software may overwrite a slot once
RING_HEAD has passed it.

A RING_SIZE write that returns OKAY masks RING_HEAD and RING_TAIL to the
new size, so both keep their low RING_SIZE bits and lie inside the new
ring. A ring of 256 slots with both pointers at 40 (0x28), for example,
holds both at 8 after RING_SIZE is written 4. The fetch pointer is set to
the masked RING_HEAD.

While ENABLE is 1 and HALTED is 0, the engine fetches the commands between
its fetch pointer and RING_TAIL, several ahead of execution. When ENABLE
changes from 0 to 1, the fetch pointer is set to RING_HEAD unless commands
fetched before ENABLE was cleared still wait (behind a blocked semaphore
wait, for example). Those commands are not fetched again. Each runs once,
and fetching resumes after the last of them. No new fetch is requested
from the first cycle of the response to the write that clears ENABLE. A
fetch burst requested before that cycle is still presented on the AXI
master, after any burst that waits for ARREADY, and the commands it reads
run like the commands already fetched. A RING_TAIL write
may come at any time, also while commands run and while the engine is
halted. It only adds commands. A tail value that moves the tail backwards
past commands not yet fetched is a software error with undefined results.

Commands
--------

Every command is 64 bytes, little-endian. Bytes 0 to 3 are common:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0
     - opcode
     - 1 load, 2 store, 3 matmul, 4 post-process, 5 semaphore wait, 6 semaphore signal, 7 fence, 8 interrupt
   * - 1
     - flags
     - per opcode, unused bits must be 0
   * - 2-3
     - tag
     - any value, copied into the completion record

Every byte and bit marked reserved must be 0. A command with an opcode
outside 1 to 8 fails with cause OPCODE. A command with any other illegal
field fails with cause FIELD, except a scratchpad range outside the
scratchpad, which fails with cause RANGE. Where several checks fail, the
cause is the first of fetch error, OPCODE, FIELD and RANGE.

Load and store
~~~~~~~~~~~~~~

A load copies memory into the scratchpad and a store copies the scratchpad
into memory. Both move ``count2`` planes of ``count1`` rows of
``row_bytes`` bytes. Row (i1, i2) is at memory address
``mem_addr + i2 mem_stride2 + i1 mem_stride1`` and at scratchpad address
``spad_addr + i2 spad_stride2 + i1 spad_stride1``. Addresses and lengths
are byte-granular. Rows are copied with i1 innermost. Where two destination
rows overlap, the overlapping bytes are undefined.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Legal values
   * - 1
     - flags
     - 0
   * - 4-7
     - row_bytes
     - 1 to the scratchpad size
   * - 8-15
     - mem_addr
     - below 2^48
   * - 16-19
     - spad_addr
     - see range rule
   * - 20-21
     - count1
     - 1 to 65,535
   * - 22-23
     - count2
     - 1 to 65,535
   * - 24-27
     - mem_stride1
     - any
   * - 28-31
     - mem_stride2
     - any
   * - 32-35
     - spad_stride1
     - below the scratchpad size
   * - 36-39
     - spad_stride2
     - below the scratchpad size
   * - 40-63
     - reserved
     - 0

The memory extent ``mem_addr + (count2-1) mem_stride2 + (count1-1)
mem_stride1 + row_bytes`` must not exceed 2^48 (FIELD otherwise). The
scratchpad extent ``spad_addr + (count2-1) spad_stride2 + (count1-1)
spad_stride1 + row_bytes`` must not exceed the scratchpad size (RANGE
otherwise). Strides are unsigned.

Matmul
~~~~~~

A matmul computes C = A x B for ``batch`` independent products, where A is
M x K, B is K x N and C is M x N.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 1
     - flags
     - [0] a_mem, [1] b_mem, [2] c_mem (operand in memory instead of the scratchpad), [3] a_trans, [4] b_trans, [5] a_scaled, [6] b_scaled, [7] reserved
   * - 4
     - formats
     - [3:0] a_fmt, [7:4] b_fmt (input format table)
   * - 5
     - output
     - [3:0] out_fmt (output format table), [4] ovf_nan, [5] chan_scale, [6] bias, [7] reserved
   * - 6
     - function
     - [3:0] special function applied before conversion (0 none), [7:4] reserved
   * - 7
     - reserved
     -
   * - 8-9, 10-11, 12-13, 14-15
     - m_minus1, n_minus1, k_minus1, batch_minus1
     - M, N, K and batch count minus one
   * - 16-21, 22-27, 28-33
     - a_addr, b_addr, c_addr
     - 48-bit byte addresses
   * - 34-36, 37-39, 40-42
     - a_stride, b_stride, c_stride
     - row strides in bytes
   * - 43-45, 46-48, 49-51
     - a_batch_stride, b_batch_stride, c_batch_stride
     - batch strides in units of 64 bytes
   * - 52-54, 55-57
     - a_scale_addr, b_scale_addr
     - scratchpad addresses of the E8M0 block scales
   * - 58-60
     - vec_addr
     - scratchpad address of the per-channel scale and bias vectors
   * - 61-63
     - staging
     - [13:0] staging region base in units of 64 bytes, [23:14] its size in KiB

Operand layout. A is row-major: element (m, k) is at
``a_addr + m a_stride + k`` for 8-bit formats. With a_trans, A is stored
as K x M, and element (m, k) is at ``a_addr + k a_stride + m``. B is
row-major K x N: element (k, n) is at ``b_addr + k b_stride + n``, and with
b_trans it is stored as N x K. E2M1 elements are packed two per byte, the
even index in bits [3:0], along the stored row. C is row-major M x N with
elements of 4 bytes (INT32, FP32), 2 bytes (BF16) or 1 byte (FP8, INT8).
Batch b adds ``b x 64 x batch_stride`` to a_addr, b_addr and c_addr.
C rows can overlap when C is in memory with a row stride below the row
size, and C batches can overlap when 64 x c_batch_stride is below the
extent of one batch of C, (M - 1) c_stride plus the row size. A byte
written more than once is then undefined, but holds that byte of one of
the C elements written to it. Every other byte of C is exact. Block
scales and the vectors are shared by every batch. The block scale of A
for row m and K block j is the byte at ``a_scale_addr + m ceil(K/32) +
j``, and the scale of B for column n and K block j is at ``b_scale_addr +
n ceil(K/32) + j``. The per-channel scale vector is N
FP32 values at vec_addr, and the bias vector follows it at the next line
boundary (at vec_addr itself when chan_scale is 0).

Legality. INT8 and UINT8 may be mixed, E4M3 and E5M2 may be mixed, and
E2M1 pairs only with E2M1. out_fmt INT32 requires integer inputs and no
channel scale, bias or function. a_scaled and b_scaled require an FP format.
The function must be one of the codes 0 to 7 of the special function
table (FIELD otherwise). For every operand in the scratchpad, the base
address and the row stride must be multiples of the scratchpad line
(64 bytes large, 32 bytes small), and the row stride must hold a whole
stored row (FIELD otherwise). With chan_scale or bias, vec_addr must be a
multiple of the scratchpad line (FIELD otherwise). The extent of every
scratchpad operand, scale and vector must lie inside the scratchpad (RANGE
otherwise). A scratchpad address is taken with every bit of its field
(48 bits for a_addr, b_addr and c_addr, 24 bits for the scale and vector
addresses), so one with a bit set at or above the scratchpad size fails
with RANGE and is never reduced to its low bits. An operand in memory may
start at any byte address and have any row stride, but its extent over
all batches must end at or below 2^48 (FIELD otherwise).

The design as built executes every legal matmul: A, B and C each in the
scratchpad or in memory, any batch count, A and B stored plain or
transposed, INT8 or UINT8 inputs, or FP8 or E2M1 inputs with block scales
on either operand, and every output format, channel scale, bias and
function.

Staging region
^^^^^^^^^^^^^^

A, B and C in memory are moved through the staging region of the command
(base S0, size S bytes). The region is ignored, and never checked, when
a_mem, b_mem and c_mem are all 0. The sequencer reads a tile of A and a K
group of B into staging buffers ahead of the passes that use them, and the
drain writes a tile of C into a staging buffer from which it is stored.
The contents of the region are undefined after the matmul.

The buffer sizes follow from two powers of two, the tile height T (rows of
M in one accumulator tile) and the group G (passes per K group). With K
per pass Kp and the N tile Nt of the pass shape table (doc/units/feed.rst),
element size e (1/2 byte for E2M1, 1 byte otherwise), output element size
o and scratchpad line size L, each buffer is a stack of rows whose stride
is the row size rounded up to at least L:

.. list-table::
   :header-rows: 1

   * - Buffer
     - Present when
     - Rows
     - Row stride
   * - A
     - a_mem, a_trans 0
     - T (one row of A each)
     - max(G Kp e, L)
   * - A
     - a_mem, a_trans 1
     - G Kp (one stored row each)
     - max(T e, L)
   * - B
     - b_mem, b_trans 0
     - G Kp
     - max(Nt e, L)
   * - B
     - b_mem, b_trans 1
     - Nt
     - max(G Kp e, L)
   * - C
     - c_mem
     - T
     - max(Nt o, L)

Each present buffer is held twice. Need(T, G) = 2 (A + B + C) over the
present buffers is the space they take. The choice is made in this order,
with every candidate compared in parallel and no division:

1. T is the largest power of two from T_MIN to 512 with Need(T, 1) <= S
   that is not above M rounded up to a power of two (T_MIN if that is
   smaller). T_MIN is 64 on the large build and 32 on the small build.
2. A is held resident when a_mem is set, a_trans is 0, and all of A for one
   batch, W = M ceil(K e / L) L bytes, fits beside the B and C buffers:
   W + Need'(T', 1) <= S for some T' of the range and cap of step 1, where
   Need' leaves out the A buffers. T is then the largest such T'. One
   buffer of W bytes (rows of ceil(K e / L) L bytes) replaces the two A
   buffers, and A is read once per batch. The first N tile of each batch
   then runs in tiles of T_MIN rows, so that computing follows the
   arriving rows, and so does the last N tile of each batch when K is at
   most 8 Kp and B is in the scratchpad or held in panels (step 4).
3. G is the largest of 1, 2, 4 and 8 with Need(T, G) <= S, or with
   W + Need'(T, G) <= S when A is resident.
4. B is held in panels when b_mem is set and two B panels fit beside A
   and C at T and G. With b_trans a panel is one N tile, Nt rows of
   ceil(K e / L) L bytes. Otherwise a panel covers P N tiles and is K rows
   of max(P Nt e, L) bytes, where P is the largest of 4, 2 and 1 for which
   two panels fit and, for P above 1, P Nt < N. The panels of a batch
   start at its first N tile and take P N tiles each, the last one fewer
   when N ends. The two panels replace the two B buffers and alternate by
   panel.

The buffers are placed from S0 upwards in the order A (two buffers or the
resident A), B (two buffers or two panels), C0 and C1, each starting where
the one before ends. With only C in memory a K group is the whole of K.

When K is above 8 Kp, in the last N tile of each batch of every matmul,
staged or not, a tile has half the height h of the tile before it (of the
N tile's first height for its first tile) when M - m0 < 2h and h is above
T_MIN, or above 2 T_MIN for a transposed E2M1 A. The last drain and store
of a batch are then short.
These choices set only the order and size of the reads and writes in
memory, never a result.

Legality of the staging region, checked when an operand is in memory:

.. list-table::
   :header-rows: 1

   * - Condition
     - Cause
   * - S < Need(T_MIN, 1), which includes S = 0
     - FIELD
   * - The region overlaps A, B or C in the scratchpad (each from the first
       row of batch 0 to the end of the last row of the last batch), the
       block scales of a scaled operand or the vectors of chan_scale and
       bias
     - FIELD
   * - S0 + S is past the end of the scratchpad
     - RANGE

Because Need(T_MIN, 1) is at most 64 KiB on the large build and 8 KiB on
the small build, one eighth of the scratchpad is always enough. A resident
A of a 512 x 512 x 512 INT8 matmul takes 256 KiB, so such a matmul needs
about half the scratchpad as staging region to hold it. As an
example, INT8 inputs with A, B and C in memory and FP32 output need 48 KiB
at T_MIN on the large build (two A buffers of 64 x 64 bytes, two B
buffers of 64 x 64 bytes and two C buffers of 64 x 256 bytes).

Operand reads use AXI ID 0x4 and C writes ID 0xC, as load and store
commands do. A read response error on an operand read fails the matmul
with READ_SLVERR or READ_DECERR, a write response error on a C write with
WRITE_SLVERR or WRITE_DECERR, and ERR_ADDR holds the failing burst's
address as issued. When an operand read and a C write of one matmul both
receive error responses, either cause may be reported, because the order
of the two depends on timing. ERR_ADDR then holds the address of a failing
burst of the kind reported.

Post-process
~~~~~~~~~~~~

A post-process command reads a matrix of FP32, INT32 or BF16 values from
the scratchpad, applies the post-processor's row operations and writes the
result to the scratchpad.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 1
     - flags
     - [0] row_max, [1] row_sum, [2] sub_exp, [3] normalize, [4] chan_scale, [5] bias, [7:6] reserved
   * - 4
     - formats
     - [3:0] in_fmt (0 INT32, 1 UINT32, 2 FP32, 3 BF16), [7:4] out_fmt
   * - 5
     - function
     - [3:0] special function, [4] ovf_nan, [7:5] reserved
   * - 6-7
     - reserved
     -
   * - 8-9, 10-11
     - rows_minus1, cols_minus1
     - rows and columns minus one
   * - 12-15, 16-19
     - src_addr, dst_addr
     - scratchpad addresses, line aligned
   * - 20-23, 24-27
     - src_stride, dst_stride
     - row strides in bytes, line multiples
   * - 28-31
     - row_value_addr
     - one FP32 value per row, used by sub_exp and normalize
   * - 32-35
     - red_addr
     - one FP32 result per row for row_max or row_sum
   * - 36-39
     - vec_addr
     - per-channel scale and bias vectors as for matmul
   * - 40-63
     - reserved
     -

Each value x is converted to FP32, multiplied by the channel scale, added
to the bias, replaced by exp(x - v) with sub_exp (v the row value) or by
the special function, multiplied by 1/v with normalize, and converted to
out_fmt. sub_exp and a special function other than 0 are exclusive, and so
are row_max and row_sum (FIELD otherwise). x - v, the product with 1/v and
every other step are rounded FP32 operations, and 1/v is the special
function unit's reciprocal of v, taken once per row. The destination is
always written. row_max and row_sum reduce the FP32 values after every
step and before conversion to out_fmt, in the order given under numerics,
and write one FP32 result per row at ``red_addr + 4 row``.

Post-process legality. row_value_addr must be a multiple of 4 when sub_exp
or normalize is set, red_addr a multiple of 4 when row_max or row_sum is
set, and vec_addr a multiple of the scratchpad line when chan_scale or bias
is set. The function must be 0 to 7. An address whose step is not
selected is ignored. With more than one row, each stride must hold a whole
row. out_fmt INT32 copies INT32 or
UINT32 values unchanged and allows no flag and no function. Any other
violation of these rules fails with FIELD. The source, destination, row
values, reductions and vectors must lie inside the scratchpad (RANGE
otherwise). A post-process may write its result over its own source when
dst_addr and dst_stride equal src_addr and src_stride and the output
element is not wider than the input element. Any other overlap of the
destination or the reductions with the source, the row values or the
vectors gives undefined results.

Softmax accuracy. A softmax taken in three passes (row_max, then sub_exp
with row_sum and the maximum as row value, then normalize with the sum as
row value) gives for every element x of a row of N FP32 values a result p
with

``|p - q| <= q (|x - m| + D + T + 16) 2^-24 + 2^-146``

where q is the float64 softmax of the row, m the row maximum, D the largest
``|x - m|`` of the row after FP32 rounding and T = 6 + max(0, ceil(N/64) - 1)
the number of additions on one path of the row sum. The bound adds the
relative errors of x - m (``|x - m| 2^-24``), of exp (4 x 2^-24 for 2 ULP), of
the row sum (D + 4 + T units of 2^-24 from its terms and its own
roundings), of the reciprocal (4 units for its 2 ULP, see Special
functions) and of the final product (1 unit), with 3 units for
second-order terms. The absolute term covers results in the subnormal
range.

Semaphore wait and signal
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 1
     - flags
     - [0] mem_write (signal only), other bits 0; must be 0 for wait
   * - 4
     - sem
     - [3:0] semaphore index, [7:4] reserved
   * - 5-7
     - reserved
     -
   * - 8-11
     - value
     - compare value (wait) or added or written value (signal)
   * - 12-15
     - reserved
     -
   * - 16-23
     - mem_addr
     - signal with mem_write only: 4-byte aligned address below 2^48, else 0
   * - 24-63
     - reserved
     -

A wait holds back the dispatch of every later command until SEM[sem] is at
least value (unsigned), then retires. A signal waits until every earlier
command has retired. It then either adds value to SEM[sem] (wrapping) and
retires, or writes the 32-bit value to mem_addr and retires when the write
response is OKAY. A failed signal write fails the signal command with a
write cause.

Fence and interrupt
~~~~~~~~~~~~~~~~~~~

A fence (opcode 7, bytes 1 and 4 to 63 reserved) retires when every earlier
command has retired. It also orders memory: every memory access of a
command before the fence completes before any memory access of a command
after it. Completion records are the exception. They are ordered among
themselves (see Completion records), so the fence writes its record as soon
as every earlier command is complete, while the records of those commands
may still wait for their responses, and it retires after them because their
responses return first. A record of a later command that has no other
memory access (a fence, a wait or a command that fails decode) is likewise
not held back. A fence whose earlier commands are all complete has nothing
outstanding in the sense of the rate table (Rates). A load, store, matmul
or post-process after the fence is dispatched only once every command
before the fence has retired, so its memory accesses follow their records
too.

An interrupt command (opcode 8, byte 4 bits [2:0] vector, the rest
reserved) waits until every earlier command has retired, sets INT_STATUS
bit ``vector`` and retires.

Completion records
------------------

Every command that retires writes one 8-byte record at CQ_BASE + 8 slot, as
one single-beat AXI write with ID 0x8 whose WSTRB covers exactly those
8 bytes. Records are written in ring order, and up to four record writes
are outstanding at a time. RING_HEAD advances past a command and RETIRED
increments when its record write returns OKAY.

A command is complete when its own work has ended, which for a store, a
matmul and a signal with mem_write includes the response to its last memory
write. A record is written only after its command is complete and after the
record of the command before it. The memory returns the responses of one ID
in the order of the AW handshakes, so commands retire in ring order without
a record waiting for the response to the one before it. The engine relies
on the memory to make writes of one ID visible in that order too. A record
therefore never becomes visible before the records of earlier commands, nor
before the memory writes of any command before it, which were answered
before the record was written. Software that needs a command to have
retired reads RING_HEAD or RETIRED, or uses an interrupt command, which
waits for the responses of every earlier record.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0-1
     - slot
     - ring slot of the command
   * - 2-3
     - tag
     - the command's tag for DONE and FAILED, 0 for CANCELLED and ABORTED
       (see below for a failed fetch)
   * - 4
     - status
     - 0 DONE, 1 FAILED, 2 CANCELLED, 3 ABORTED
   * - 5
     - cause
     - error cause for FAILED, else 0
   * - 6-7
     - reserved
     - 0

The FAILED record of a command whose fetch failed takes its tag from the
beat that holds bytes 2 and 3 of the slot. The tag is the command's tag
when that beat arrived with OKAY and undefined when that beat failed. On
the large build a slot is a single beat, so the tag of such a record is
always undefined there.

Ordering
--------

Commands retire in ring order. Load, store, matmul and post-process
commands are dispatched in ring order, and the engine keeps every
scratchpad range of a command ordered against the scratchpad ranges of
older commands of all four kinds: a command never reads scratchpad bytes
before an older command's write to them has completed, and never writes
bytes that an older command still has to read.
Two commands whose scratchpad ranges overlap therefore behave as if run
one after the other in ring order.

Loads and stores, matmuls and post-processes each wait in a queue of their
own in ring order. The command at the head of a queue enters its engine
once no scratchpad range of an older, unfinished command conflicts with one
of its own, so commands without such a conflict run at the same time. A
strided range is taken as its bounding range, so two strided ranges that
interleave without sharing a byte still order their commands.

Memory accesses of different commands are not ordered against each other
except by an intervening fence, semaphore signal or interrupt command. A
load that reads memory written by an earlier store or matmul must come
after a fence to see that data. A store and a matmul retire only after
their last write response, so the data of a retired command is in memory.

A command holds each of its scratchpad ranges only until it has finished
with it, and a younger command whose conflicts are all with released ranges
enters its engine before the older command completes. The ranges are
released at these points.

.. list-table::
   :header-rows: 1

   * - Command
     - Range
     - Released
   * - Load
     - destination
     - when its last scratchpad write has been accepted
   * - Store
     - source
     - when the data of its last scratchpad read has returned, before its
       memory writes end
   * - Matmul
     - A and A scales, in the scratchpad
     - when the last array row that reads them has been launched
   * - Matmul
     - B and B scales, in the scratchpad
     - when the last weight tile has been loaded into the array
   * - Matmul
     - C, channel scale and bias vectors, staging region
     - when the matmul completes
   * - Post-process
     - every range
     - when the post-process completes

A matmul therefore computes with the A and B that were in the scratchpad
when it was granted. A load into its A or B range that is queued right
behind it issues its first AR before the AW of the matmul's completion
record, while the matmul drains and stores C. A load into B waits until the
last pass of the matmul has loaded its weights, and a load into A until the
last row has been launched. The last pass loads its weights into the
weight register that the third pass from the end used, so they can be
loaded once the last row of that pass has been launched, and not before.
In terms of ACTIVE, a load into B issues no AR before ACTIVE has counted
every row of the matmul except those of its last two passes, in the tile
order given under Design constants. Channel vectors and C stay held
through the drain, so a post-process or store that reads C, or a load into
the vectors, waits for the whole matmul.

A RING_TAIL write while commands run only adds commands. A software write
to SEMi in the same cycle as a semaphore signal's add gives SEMi = written
value + added value. A wait compares against the value after both. Two
commands never write the same semaphore in one cycle.

Register reads and writes complete in the order the AXI4-Lite slave
accepts them. A write is accepted in the cycle in which the later of its
address and its data is taken. A read accepted in that same cycle is
answered before the write lands and returns the values from before it,
also when the write sets ABORT. An ABORT write is acted upon from the
cycle after its write response handshake on, as given under Abort.

Rates
-----

The rates below hold while the named path is the only limit: the AXI slave
takes every request at once, and no other command competes for the
scratchpad port or the engine in question. A figure per cycle is a
sustained figure over a long command or a long ring, after the first
request.

.. list-table::
   :header-rows: 1

   * - Path
     - Large
     - Small
   * - Commands without a scratchpad range or memory access (fence with
       nothing outstanding, satisfied semaphore wait), issued and retired
       with their completion records
     - 1 per cycle
     - 1 per 4 cycles, because a 64-byte command takes four beats of the
       128-bit port
   * - Completion record writes
     - 1 per cycle
     - 1 per cycle
   * - Matmul drain, every output format (raw INT32, FP32, BF16, E4M3,
       E5M2, INT8), with or without channel scale, bias and a function.
       With C in memory, only while the store of each C buffer of T rows
       (Staging region) completes, up to its last write response, within
       the drain of the other buffer
     - 1 beat of L columns per cycle, so a tile row of n columns takes
       ceil(n/L) cycles
     - same
   * - Post-process, with or without channel scale and bias
     - 1 source beat per cycle
     - same
   * - Post-process with normalize
     - 1 extra cycle per row
     - same
   * - Post-process with row_max or row_sum
     - 1 idle cycle after every fourth beat of a row
     - 1 source beat per cycle
   * - DMA load or store of the shapes given below, at up to 200 cycles
       of memory latency
     - 1 data beat per cycle
     - 1 data beat per cycle

A drain beat is L columns of a C row. A source beat of a post-process is
likewise L values of a source row in any input format, so a row of n
values takes ceil(n/L) beats whether it holds FP32, INT32 or BF16 values.
On the small build, for example, an FP32 row of 5 values is two beats and
a BF16 row of 16 values four.

The memory latency L of the DMA row is counted from the AR handshake to
the first R beat and from the last W beat to the B response. At most 64
read and 32 write bursts are outstanding, and a burst of b beats keeps its
place for up to L + b + 8 cycles, from its issue to the issue of the burst
that takes the place next. A load therefore keeps one beat per cycle while
its bursts average at least (L + 8)/63 beats, and a store while its bursts
average at least (L + 8)/31 beats. At L = 200 these are 4 beats for a load
(256 bytes on the large build, 64 bytes on the small build) and 7 beats for
a store (448 and 112 bytes). A burst ends at the end of its row and at
every 1 KiB boundary of the memory address for a load, or at every 512-byte
boundary for a store.

On the scratchpad side a row takes one cycle for every line that it
touches, and a line that a load writes only in part holds its bank for two
cycles. The figure therefore also requires that no row touches more
scratchpad lines than it has bus beats and that no two rows of a load share
a scratchpad line. A load on the large build whose scratchpad rows start
off a line boundary can need one line write more per row than it has
beats, and one-beat rows packed into shared lines on the small build load
below the figure.

Errors
------

.. list-table::
   :header-rows: 1

   * - Cause
     - Name
     - Raised by
   * - 1
     - OPCODE
     - opcode outside 1 to 8
   * - 2
     - FIELD
     - any other illegal or unsupported field
   * - 3
     - RANGE
     - scratchpad range outside the scratchpad
   * - 4, 5
     - READ_SLVERR, READ_DECERR
     - read response error on a load or operand read
   * - 6, 7
     - WRITE_SLVERR, WRITE_DECERR
     - write response error on a store, result write or semaphore signal write
   * - 8, 9
     - FETCH_SLVERR, FETCH_DECERR
     - read response error on the fetch of the command's slot
   * - 10, 11
     - RECORD_SLVERR, RECORD_DECERR
     - write response error on a completion record

A failing command gets a FAILED record with its cause. Every command older
than it still completes and retires normally, because the engines keep
serving older commands. When several commands fail, only the oldest of them
counts as the failing command. It gets the FAILED record and is reported in
ERR_INDEX, ERR_CAUSE and ERR_ADDR, and every younger command, failed or
not, retires as CANCELLED. No younger command is dispatched once the failure
is known, and younger commands that were already dispatched are stopped by
the drain and retire as CANCELLED like the others. Once every older
command has retired, the engine stops the array, the sequencer and the
DMA, accepts every outstanding read beat and write response until none is
left, and then retires every younger command up to the RING_TAIL value at
the time of the error as CANCELLED. It then halts: STATUS.HALTED is set,
ERR_CAUSE, ERR_INDEX (the failing slot) and ERR_ADDR hold the error, and
INT_STATUS bit 8 is set. An abort that takes precedence over the drain
(see Abort) leaves ERR_CAUSE, ERR_INDEX and ERR_ADDR at 0 and does not set
INT_STATUS bit 8. RING_TAIL writes during the halt are kept. Writing
CTRL.CLEAR_ERROR clears HALTED and the ERR registers and resumes fetching
at RING_HEAD. The write takes effect at once also during an abort, and
fetching then resumes at RING_HEAD when the abort ends. A CLEAR_ERROR
written while HALTED is 0 has no effect.

ERR_ADDR holds the address of the first failing beat for a fetch error,
the record address for a record error, and the address of the failing
burst as issued for a load, store or signal error. It is 0 for OPCODE,
FIELD and RANGE.

A completion record write that fails latches cause RECORD_SLVERR or
RECORD_DECERR with ERR_INDEX the slot of that record, and the engine halts
after the drain without issuing any further record. The records of up to
three later commands can already be in flight. They may or may not land,
and their responses are ignored, so RING_HEAD stays at ERR_INDEX and
RETIRED does not count them. Every command before ERR_INDEX has exactly one
record, and no record is written beyond ERR_INDEX + 3 unless an abort
follows. CLEAR_ERROR resumes at RING_HEAD, so the commands from ERR_INDEX on
run again and write their records again, over any that landed.

An abort during the drain that follows a record error, or while the engine
is halted after one, writes records again. Every command from RING_HEAD up
to the RING_TAIL value at the abort is retired as ABORTED, one record at a
time and over any record that landed, so RING_HEAD reaches RING_TAIL and
RETIRED counts these records. HALTED, ERR_CAUSE, ERR_INDEX and ERR_ADDR keep
the record error until CLEAR_ERROR, and none of the aborted commands runs
after it. INT_STATUS bit 9 is set when the abort ends, and bit 8 as well
when the abort came during the drain, because the engine halts at its end.
If an ABORTED record write fails too, the abort ends at that record.
ERR_CAUSE, ERR_INDEX and ERR_ADDR then take the new record error, RING_HEAD
stays at the slot of that record, HALTED is set and INT_STATUS bits 8 and 9
are set. This also holds when CLEAR_ERROR was written at any time during
the abort, before or after the failed response, and the new error stays
until the next CLEAR_ERROR. The commands from RING_HEAD on are not retired. A further
ABORT retires them as above, and CLEAR_ERROR without one runs them.

Scratchpad bytes and memory bytes written by a FAILED, CANCELLED or ABORTED
command are undefined. Everything else is exact.

Abort
-----

Writing CTRL.ABORT stops every engine at once: no new burst is issued, no
new row enters the array, and queued work is dropped. Outstanding read
beats and write responses are accepted until none is left, and the
accumulator is released. Every command not yet retired, fetched or not,
from RING_HEAD up to the RING_TAIL value at the abort, is then retired as
ABORTED, INT_STATUS bit 9 is set and STATUS.ABORTING clears. An ABORT
written while STATUS.ABORTING is 1 moves the end of that range to the
RING_TAIL value at the later write. The engine is idle and ready for new
commands at RING_HEAD.

Let t be the cycle of the B handshake of the AXI4-Lite write that sets
CTRL.ABORT. From cycle t+1 on, no ARVALID and no AWVALID rises on the AXI
master for a new burst, except the AW of a completion record. An AR or AW
whose VALID was already high in cycle t and that had not been accepted
stays valid with its payload unchanged until it is accepted, as AXI4
requires. Such a burst counts as issued before the abort: the data beats
of a read are taken and discarded, and the W beats of a write are sent and
its B response taken. STATUS.ABORTING stays 1 until every such burst has
completed. Rows already on their way to the array still enter it, and are
counted in ACTIVE, up to cycle t+2. No row enters the array from cycle t+3
on.

An abort while idle has nothing to stop and retires the commands between
RING_HEAD and RING_TAIL as ABORTED without delay. This holds also while
ENABLE is 0, when those commands were never fetched.

An abort during an error drain takes precedence: the younger commands are
retired as ABORTED and the engine does not halt, unless a record write has
failed (see Errors). An ABORT whose write response is given while
STATUS.HALTED is still 0 counts as one during the drain. An abort while
halted retires every command from RING_HEAD up to RING_TAIL as ABORTED and
leaves HALTED and the ERR registers unchanged until CLEAR_ERROR.

The write response of an ABORT write is returned only when the engine can
keep the rule above. From the cycle after the slave has taken the address
and data of the write, fetch, semaphore signal writes and both DMA engines
start no new burst. The response follows once every burst that they had
already handed to the AXI master is presented on it. This takes up to three
AR handshakes and up to three AW handshakes, and also the handshakes and B
responses of any record writes queued ahead of a semaphore signal write.
While ARREADY or AWREADY is held low the response therefore waits, and no
later register read is accepted until it has been given. With nothing
waiting, the response comes one cycle later than that of any other
register write.

Numerics
--------

Input formats
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Format
     - Decoded value
   * - 0
     - INT8
     - two's complement
   * - 1
     - UINT8
     - unsigned
   * - 2
     - E4M3
     - sign, 4-bit exponent with bias 7, 3-bit mantissa; subnormals; no infinity; S.1111.111 is NaN
   * - 3
     - E5M2
     - sign, 5-bit exponent with bias 15, 2-bit mantissa; subnormals; S.11111.00 is infinity, S.11111.xx with xx not 0 is NaN
   * - 4
     - E2M1
     - sign, 2-bit exponent with bias 1, 1-bit mantissa; subnormals; values 0, 0.5, 1, 1.5, 2, 3, 4, 6

Block sums
~~~~~~~~~~

K is divided into blocks of 32 elements starting at k = 0. The products of
one block are summed exactly. For the FP formats the exact block sum S is
multiplied by 2^(Xa + Xb - 254), where Xa is the E8M0 scale of A for that
row and block and Xb that of B for that column and block (127 when the
operand has no scales), and rounded once to IEEE binary32 with
round-to-nearest-even, with subnormal results and overflow to infinity.
The block sum is the canonical NaN 0x7FC00000 if a scale is 0xFF, if an
element is NaN, if an infinity is multiplied by zero, or if products of
opposite infinities occur in the block. Otherwise a block with a positive
infinite product is +Inf and one with a negative infinite product is -Inf.

Elements past K (in a last partial block) contribute nothing. Blocks that
start at or past K do not exist. The engine never uses their stored scales,
so whatever bytes follow a row's last scale have no effect.

FP32 accumulation
~~~~~~~~~~~~~~~~~

Every FP output element starts at +0 and adds its block sums one at a
time in ascending K, each addition an IEEE binary32 addition with
round-to-nearest-even, subnormals kept. Any NaN operand, and the sum of
opposite infinities, give 0x7FC00000. The order does not depend on the
build or on tiling, so both builds give the same bits.

Error bound. With B = ceil(K/32) blocks, an FP output element that does
not overflow differs from the exact sum of its scaled products
a b 2^(Xa + Xb - 254) by at most
``(B + 1) x 2^-24 x sum |a b 2^(Xa + Xb - 254)| + 2B x 2^-149``. The first
term covers the B block roundings and the B - 1 rounded additions,
including their second-order terms, for every K up to 65,536. The second
term allows one FP32 subnormal spacing (2^-149) for each of the 2B
rounding steps, because a result in the subnormal range has an absolute
rather than a relative error.

Integer accumulation
~~~~~~~~~~~~~~~~~~~~

INT8 products are summed exactly into a 32-bit accumulator. When both
inputs are signed, or the two differ in signedness, the sum is a signed
32-bit value, exact for K up to 65,536. When both are unsigned the sum is
an unsigned 32-bit value, exact for K up to 65,536 (255 x 255 x 65,536 is
below 2^32). Beyond that the sum wraps modulo 2^32. The signedness of the
sum travels with it to output conversion, which converts an unsigned sum
as unsigned.

Output conversion
~~~~~~~~~~~~~~~~~

INT32 output writes the 32-bit sum as it is. For any other output, an
integer sum is first converted to FP32 (round-to-nearest-even, as signed or
unsigned). With chan_scale the value is multiplied by the FP32 scale of its
column, and with bias the column's FP32 bias is added, each a rounded FP32
operation, and the special function of the matmul is then applied, as in a
post-process. The result is converted with round-to-nearest-even to FP32,
BF16, E4M3, E5M2 or INT8. In saturate mode (ovf_nan = 0) an overflow gives the
finite value of largest magnitude with the sign of the value, and NaN
gives 0 for INT8. For INT8 that value is 127 (0x7F) above the range and
-128 (0x80) below it. In NaN mode (ovf_nan = 1) an overflow gives NaN for
E4M3 and INT8 (0x80 for INT8 in both directions) and the infinity with the
sign of the value for E5M2 (0x7C, 0xFC) and BF16 (0x7F80, 0xFF80), and FP32
keeps IEEE overflow to infinity.

Conversion details. An infinite value counts as an overflow. FP32 output in
saturate mode replaces an infinity with the largest finite value of its
sign. Overflow is decided after rounding with an unbounded exponent, so
E4M3 overflows above 464 and E5M2 at or above 61,440. Results below the
smallest normal of a format round into its subnormals and then to zero,
keeping the sign. -0 stays -0 in every FP format and gives 0 for INT8.
INT8 rounds to the nearest integer, ties to even, and overflows outside
-128 to 127. Every NaN output is positive and canonical.

.. list-table::
   :header-rows: 1

   * - Format
     - Largest finite
     - NaN code
   * - FP32
     - 0x7F7FFFFF
     - 0x7FC00000
   * - BF16
     - 0x7F7F
     - 0x7FC0
   * - E4M3
     - 0x7E (448)
     - 0x7F
   * - E5M2
     - 0x7B (57,344)
     - 0x7E
   * - INT8
     - 0x7F (127), 0x80 (-128) below the range
     - 0x00 in saturate mode, 0x80 in NaN mode

Row reductions. A row is split into chunks of 16 columns, chunk j holding
columns 16j to 16j + 15, and the columns missing from the last chunk are
filled with -0 for a sum and -Inf for a maximum. Each chunk is reduced by a
balanced binary tree, whose first level combines columns 2i and 2i + 1 of
the chunk. Chunk results are combined into four partial results, chunk j
into partial j mod 4 in ascending j, each partial starting from its first
chunk. The row result is (p0 op p1) op (p2 op p3), a missing partial
counting as the fill value. Sums are rounded FP32 additions, and a sum
with a NaN operand or of opposite infinities is the canonical NaN
0x7FC00000, as in the FP32 accumulation. The maximum of a NaN and any
value is the canonical NaN, and +0 is greater than -0. A row with a NaN
among the values it reduces therefore gives 0x7FC00000, whether the NaN
came from the source or from a step such as an infinity times a zero
channel scale.
The order is the same on both builds, so their results agree bit for bit.

Output formats.

.. list-table::
   :header-rows: 1

   * - Code
     - Output format
     - Bytes
   * - 0
     - INT32 (raw sum)
     - 4
   * - 1
     - FP32
     - 4
   * - 2
     - BF16
     - 2
   * - 3
     - E4M3
     - 1
   * - 4
     - E5M2
     - 1
   * - 5
     - INT8
     - 1

Special functions
~~~~~~~~~~~~~~~~~

Every SFU lane takes one FP32 argument x and a function code per cycle and
returns one FP32 result SFU_LATENCY cycles later. The code is the
``sfu_fn`` field of a command. SFU_NONE returns x unchanged.

.. list-table::
   :header-rows: 1

   * - Code
     - Function
     - Definition
   * - 0
     - SFU_NONE
     - x
   * - 1
     - SFU_EXP
     - e^x
   * - 2
     - SFU_TANH
     - tanh(x)
   * - 3
     - SFU_SIGMOID
     - 1 / (1 + e^-x)
   * - 4
     - SFU_GELU
     - 0.5 x (1 + tanh(sqrt(2/pi) (x + 0.044715 x^3)))
   * - 5
     - SFU_SILU
     - x / (1 + e^-x)
   * - 6
     - SFU_RECIP
     - 1 / x
   * - 7
     - SFU_RSQRT
     - 1 / sqrt(x)

The functions are evaluated in two's complement fixed point with the unified
CORDIC iteration of the tanh study (Sorayaasa and Ahmadi, "Efficient
Implementation of Tanh: A Comparative Study of New Results", section 3,
equations 7 to 9), in its hyperbolic mode (rotation and vectoring) and in
its linear mode (vectoring, which divides). The rules below define every
result bit. All shifts of signed values are arithmetic (floor), all
products are exact, and nothing is rounded before the final conversion to
FP32 unless a step says so.

Decode. For x with sign s, biased exponent b and significand m (24 bits,
hidden bit set when b is not 0), the exponent is E = max(b, 1) - 127, so
abs(x) = m 2^(E-23). A fixed-point magnitude of abs(x) with F fraction bits is
m shifted left by E - 23 + F, or right by its negative and truncated.

* A44 is abs(x) with 44 fraction bits, or exactly 128 (2^51) when b >= 134.
* G32 is abs(x) with 32 fraction bits, or 0 when b >= 131.
* The normalized significand is m shifted left until bit 23 is set, and
  En is E minus that shift (for x = 0, En = E - 24).

Exponential argument u (44 fraction bits). SFU_EXP uses u = x (that is +A44
or -A44 by s), SFU_SIGMOID and SFU_SILU use u = -x, and SFU_TANH uses
u = min(2 A44, 2^51). SFU_GELU computes, with every product truncated to 32
fraction bits,

* S = floor(G32^2 / 2^32),
* P = GA + floor(GB S / 2^32), with GA = round(2 sqrt(2/pi) 2^32) = 0x19884533D
  and GB = round(2 sqrt(2/pi) 0.044715 2^32) = 0x12444F2A,
* W = floor(P G32 / 2^32), replaced by 2^39 (128) when it is larger or when
  b >= 131,

and u = -W 2^12 for x >= 0 and u = W 2^12 for x < 0. Because
0.5 (1 + tanh(v)) = 1 / (1 + e^-2v), GELU is x times the sigmoid of
2v = W and needs no subtraction near -1.

Range reduction. u = k ln2 + r with

* k = floor((floor(u / 2^36) x 0x17154 + 2^23) / 2^24), where 0x17154 is
  log2(e) with 16 fraction bits, so k is u / ln2 rounded from 8 fraction
  bits of u,
* r = u - floor(k x 0xB17217F7D1CF8 / 2^8), where 0xB17217F7D1CF8 is ln2
  with 52 fraction bits.

abs(k) is at most 185 and abs(r) below 0.36, inside the convergence range of the
hyperbolic iteration.

CORDIC datapath. x, y and z are 48-bit two's complement values with 44
fraction bits (ONE = 2^44). A stage with iteration index i does one of:

.. list-table::
   :header-rows: 1

   * - Mode
     - Direction d = +1 when
     - Update, d = +1 (d = -1 swaps every sign)
   * - hyperbolic rotation
     - z >= 0
     - x += y >> i, y += x >> i, z -= ATANH(i)
   * - hyperbolic vectoring
     - y < 0
     - x += y >> i, y += x >> i, z -= ATANH(i)
   * - linear vectoring
     - y < 0
     - y += x >> i, z -= ONE >> i
   * - pass
     - none
     - none

Both right-hand sides use the values before the stage. ATANH(i) is
atanh(2^-i) x 2^44 rounded to nearest. The hyperbolic stages run the
indices 1 to 40 with 4, 13 and 40 repeated (43 stages) and the linear
stages the indices 0 to 29 (30 stages). The hyperbolic gain of that
schedule is G = prod sqrt(1 - 2^-2i), and the start value 1/G is
INV_GAIN = 0x1351E87200EF, G itself GAIN = 0xD402407B335 (both 44 fraction
bits). The table and these constants are generated by
``rtl/sfu/jm_sfu_table.py``.

Start vector.

.. list-table::
   :header-rows: 1

   * - Function
     - Mode
     - x, y, z
   * - SFU_EXP, SFU_SIGMOID, SFU_GELU, SFU_SILU
     - rotation
     - INV_GAIN, 0, r
   * - SFU_TANH, b >= 126
     - rotation
     - INV_GAIN, 0, r
   * - SFU_TANH, b < 126 (small)
     - rotation
     - INV_GAIN, 0, A44
   * - SFU_RSQRT
     - vectoring
     - a + ONE/4, a - ONE/4, 0
   * - SFU_RECIP
     - pass
     - normalized significand with 44 fraction bits, ONE, 0

For SFU_RSQRT, a is the normalized significand with 44 fraction bits when
En is even and half of it when En is odd, and Er is En or En + 1
accordingly, so a lies in [0.5, 2) and the vectoring ends with
x = G sqrt(a).

After the hyperbolic stages x = cosh z0 and y = sinh z0 for rotation.
For SFU_EXP, SFU_SIGMOID, SFU_GELU, SFU_SILU and the large SFU_TANH,
e^r = x + y (one 48-bit addition). A scale exponent c starts at 0, or at
-En for SFU_RECIP and -(Er / 2) for SFU_RSQRT.

Division operands (numerator N, denominator D).

.. list-table::
   :header-rows: 1

   * - Function
     - N
     - D
     - c
   * - SFU_EXP
     - e^r
     - none (no division)
     - c + k
   * - SFU_SIGMOID, SFU_GELU, SFU_SILU, large SFU_TANH, k >= 0
     - ONE
     - e^r + (ONE >> k)
     - c - k
   * - the same, k < 0
     - ONE
     - ONE + (e^r >> -k)
     - c
   * - small SFU_TANH
     - y (sinh)
     - x (cosh)
     - c
   * - SFU_RSQRT
     - GAIN
     - x
     - c
   * - SFU_RECIP
     - y
     - x
     - c

This is 1 / (1 + 2^k e^r) written as 2^-k / (e^r + 2^-k) when k >= 0, so
neither operand overflows. Before the linear stages D is brought into
[ONE, 2 ONE): halved (c - 1) when it is at least 2 ONE, doubled (c + 1)
when below ONE. If 0 < N < ONE, N is shifted left by its leading zeros
within 48 bits minus 3, so that bit 44 is its leading one, and c is
reduced by that shift. The linear stages start from y = N, x = D, z = 0,
and their final z is the quotient q, below 2 ONE.

Result. The FP32 result is the nearest-even rounding of M 2^X, with M a
non-negative integer and X as follows:

.. list-table::
   :header-rows: 1

   * - Function
     - M
     - X
     - Sign
   * - SFU_EXP
     - e^r
     - c - 44
     - +
   * - SFU_SIGMOID, SFU_RSQRT
     - q
     - c - 44
     - +
   * - SFU_RECIP, small SFU_TANH
     - q
     - c - 44
     - s
   * - large SFU_TANH
     - ONE - (q >> t), t = -c - 1 limited to 0 to 63
     - -44
     - s
   * - SFU_GELU, SFU_SILU
     - m x (q >> 16)
     - c + E - 51
     - s

The large SFU_TANH is 1 - 2/(e^(2 abs(x)) + 1) with the sign applied last. The
conversion counts the leading zeros of M in 64 bits, keeps 24 bits below
and including the leading one, and rounds on the next bit and a sticky
bit of the rest. Results below 2^-126 are shifted into the subnormal range
before that rounding, and results of 2^128 or more after rounding are
infinity, so SFU_EXP overflows to +Inf above 88.72 and underflows through
the subnormals to +0 below -103.97. M = 0 gives a zero with the result
sign.

Special values replace the result in this order: SFU_NONE returns x, a NaN
argument gives 0x7FC00000, then

.. list-table::
   :header-rows: 1

   * - Function
     - Argument
     - Result
   * - SFU_EXP
     - +Inf, -Inf
     - +Inf, +0
   * - SFU_TANH
     - b < 115 (abs(x) below 2^-12, including -0 and subnormals)
     - x
   * - SFU_TANH
     - b >= 131 (abs(x) at least 16, including infinities)
     - +1 or -1 by the sign
   * - SFU_SIGMOID
     - +Inf, -Inf
     - +1, +0
   * - SFU_GELU
     - x <= -16 (including -Inf), +Inf
     - -0, +Inf
   * - SFU_SILU
     - x <= -128 (including -Inf), +Inf
     - -0, +Inf
   * - SFU_RECIP
     - +0, -0, +Inf, -Inf
     - +Inf, -Inf, +0, -0
   * - SFU_RSQRT
     - +0, -0, x < 0 (including -Inf), +Inf
     - +Inf, -Inf, 0x7FC00000, +0

Accuracy. make sfu-accuracy compares the C++ model, which is bit exact to
the RTL (make test-sfu), against NumPy float64 over 1,000,000 points per
function and every exponent boundary. The targets are 2 ULP in FP32 for
exp, tanh and sigmoid and 1 ULP after round-to-nearest-even conversion to
BF16. The measured figures are in ``doc/units/sfu.rst``.

The reciprocal that normalize takes of a row value v must lie within 2 ULP
of 1/v in FP32, the figure that the softmax bound uses. make sfu-accuracy
checks it over 1,000,000 row values, half of them softmax row sums from 1
to 2^17 and half random finite FP32 values of either sign. At commit
1e2ca8e the worst reciprocal was 0.500 ULP, and the normalize result
x (1/v), rounded to FP32, was within 1.443 ULP of x/v for x between 0 and
v wherever 1/v is a normal number.

Design constants
----------------

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - L_acc
     - 24 cycles
     - minimum spacing of two updates of one accumulator row, padded by the feeder
   * - Scratchpad read latency
     - 4 cycles
     - from the accepting cycle of a read to its data, every requester
   * - Scratchpad wait bound
     - 8 cycles
     - a non-feeder requester that has waited this long wins its bank next
   * - SFU_LATENCY
     - 91 cycles
     - from an argument on ``vpu_sfu_arg_s0`` to its result on ``sfu_vpu_result_o``
   * - M tile
     - up to 512 rows
     - one accumulator half
   * - N tile
     - C columns (8 for FP8 on the small build)
     -
   * - K per pass
     - R (INT8, large FP8), 2R (FP4, small FP8)
     -

Tile rule. N tiles of C columns are taken in order of n, and within each N
tile, M tiles of min(512, M - m0) rows in order of m. Each M tile
accumulates its K passes in ascending order into one accumulator half,
alternating between the halves, and is drained through the post-processor
into C. The tile sizes do not change results, only timing.
