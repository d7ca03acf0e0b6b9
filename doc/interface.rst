Interface specification
=======================

Mweru-SpMV computes y = αAx + βy in IEEE 754 binary64 or binary32. Host
software packs the sparse matrix A into one stream of values, one of column
indices and one of structure entries per lane, cuts it into tiles, and posts a
descriptor in a ring in memory. The engine reads the descriptor, the tables
and the streams through its AXI4 read ports, rebuilds the row of every
nonzero by replaying the host's dealing rule, and writes y and a completion
record through its AXI4 write port. This document specifies everything that
is visible at the ports, in the registers and in memory. Where it does not
state an order, the order is free.

Builds
------

One RTL ships in two builds. The top module ``mw_spmv_top`` takes the build
from its parameters and refuses any other set at elaboration. The file lists
``rtl/mw_large.f`` and ``rtl/mw_small.f`` select the builds.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - ``LANES``
     - 16
     - 4
   * - ``RD_PORTS`` (AXI4 read managers, 256-bit)
     - 8
     - 2
   * - ``TILE_ENTRIES`` (x and y tile entries)
     - 16,384
     - 4,096

Ports
-----

All ports are synchronous to ``clk`` except ``qreq_n``. Read port ``p`` of a
flattened bus occupies bits ``[p*W +: W]`` of a bus of ``RD_PORTS*W`` bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Engine clock, 400 MHz, also the clock of every bus port
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``test_en``
     - in
     - 1
     - Test enable of every unit clock gate, which opens the gate while high
       so that scan test can clock the gated registers. It must be held low
       in functional use.
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 subordinate control
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address; bits 1:0 are ignored
   * - ``s_apb_pwdata``, ``s_apb_prdata``
     - in, out
     - 32
     - Write and read data
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write byte strobes, honoured on every writable register
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1
     - Transfer done, error for an unmapped address
   * - ``m_axi_rd_ar*``
     - out
     - per port
     - ``arvalid`` (1), ``araddr`` (48), ``arlen`` (8), ``arsize`` (3),
       ``arburst`` (2), ``arid`` (4), ``arcache`` (4), ``arprot`` (3),
       ``arlock`` (1), ``arqos`` (4); ``arready`` (1) is an input
   * - ``m_axi_rd_r*``
     - in
     - per port
     - ``rvalid`` (1), ``rdata`` (256), ``rresp`` (2), ``rlast`` (1),
       ``rid`` (4); ``rready`` (1) is an output
   * - ``m_axi_wr_aw*``
     - out
     - 1 port
     - ``awvalid``, ``awaddr`` (48), ``awlen`` (8), ``awsize`` (3),
       ``awburst`` (2), ``awid`` (4), ``awcache`` (4), ``awprot`` (3),
       ``awlock``, ``awqos`` (4); ``awready`` is an input
   * - ``m_axi_wr_w*``
     - out
     - 1 port
     - ``wvalid``, ``wdata`` (256), ``wstrb`` (32), ``wlast``;
       ``wready`` is an input
   * - ``m_axi_wr_b*``
     - in
     - 1 port
     - ``bvalid``, ``bresp`` (2), ``bid`` (4); ``bready`` is an output
   * - ``irq``
     - out
     - 1
     - Level interrupt, registered
   * - ``qreq_n``
     - in
     - 1
     - Q-channel quiescence request, asynchronous, synchronized inside
   * - ``qaccept_n``, ``qdeny``, ``qactive``
     - out
     - 1
     - Q-channel accept, deny and activity

Every read and write burst uses ID 0, ``size`` 5 (32 bytes), INCR bursts of
1 to 8 beats that never cross a 256-byte boundary, ``lock`` 0 and the cache,
protection and QoS values of ``AXI_ATTR``. A burst whose valid rises in the
cycle after the access phase of an ``AXI_ATTR`` write can still carry the old
values, and every later burst carries the new ones. Read data of one port
return in order. ``rready`` is high at all times outside reset, because a read burst is
issued only when its destination has room for all of it. The one exception is
a read burst that ends early (see Errors). ``rid`` and ``bid`` are not
checked.

Registers
---------

The registers are 32 bits wide. An access to an offset not listed completes
with ``pslverr`` high, reads zero and changes nothing. Writes to read-only
registers are ignored without an error, and bits outside the listed fields
read zero and ignore writes. ``pready`` is high in the access
phase (no wait states) except in reset and while the Q-channel is accepted.
The C header ``sw/include/mw_spmv_regs.h`` gives software the offsets, fields
and codes of this section and the memory formats below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D570101
     - Block identifier [31:16], major revision [15:8], minor revision [7:0]
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [7:0] lanes, [15:8] read ports, [20:16] log2 of the tile entries
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``RESUME`` (write 1, reads 0), [2] ``SLEEP_EN``,
       [3] ``CNT_CLEAR`` (write 1, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] ``BUSY``, [1] ``HALTED``, [2] ``FATAL``, [15:8] status of the
       last record written
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``DONE``, [1] ``ERROR``, [2] ``FATAL``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x018, 0x01C
     - ``DRING_BASE_LO``, ``_HI``
     - RW
     - 0
     - Descriptor ring base [31:5] and [47:32]; bits 4:0 read zero
   * - 0x020
     - ``DRING_SIZE``
     - RW
     - 0
     - [15:0] entries
   * - 0x024
     - ``DRING_PROD``
     - RW
     - 0
     - [15:0] producer index, written by software (the doorbell)
   * - 0x028
     - ``DRING_CONS``
     - RO
     - 0
     - [15:0] consumer index: the next descriptor to start
   * - 0x02C, 0x030
     - ``CRING_BASE_LO``, ``_HI``
     - RW
     - 0
     - Completion ring base [31:5] and [47:32]; bits 4:0 read zero
   * - 0x034
     - ``CRING_SIZE``
     - RW
     - 0
     - [15:0] slots
   * - 0x038
     - ``CRING_WR``
     - RO
     - 0
     - [15:0] write index: the slot of the next record
   * - 0x03C
     - ``CRING_RD``
     - RW
     - 0
     - [15:0] read index, written by software
   * - 0x040
     - ``AXI_ATTR``
     - RW
     - 0x33
     - [3:0] ARCACHE, [7:4] AWCACHE, [10:8] ARPROT, [14:12] AWPROT,
       [19:16] ARQOS, [23:20] AWQOS
   * - 0x044
     - ``TIMEOUT``
     - RW
     - 0x100000
     - [31:0] cycles without progress before a job fails with ``TIMEOUT``
       or a watched transfer stops the engine (see Watchdog); 0 disables
       every watch
   * - 0x048
     - ``ECC_STATUS``
     - W1C
     - 0
     - [15:0] corrected errors, [16] uncorrectable error seen
   * - 0x04C
     - ``ECC_INJECT``
     - RW
     - 0
     - [0] x single-bit, [1] x double-bit, [2] y single-bit,
       [3] y double-bit, [14:8] ``BIT0``, [22:16] ``BIT1``
   * - 0x050
     - ``FATAL_TAG``
     - RO
     - 0
     - Tag of the job or record that caused a fatal stop, or for a
       descriptor read (``SOURCE`` 1) its ring index in [15:0]
   * - 0x054
     - ``FATAL_STATUS``
     - RO
     - 0
     - [7:0] status, [9:8] ``SOURCE``: 0 a job's drain, 1 a descriptor
       read, 2 the write port
   * - 0x058
     - ``ECC_ENTRY``
     - RW
     - 0
     - [14:0] entry that the next injection applies to
   * - 0x060
     - ``CNT_JOBS``
     - RO
     - 0
     - Records written
   * - 0x064, 0x068
     - ``CNT_NNZ_LO``, ``_HI``
     - RO
     - 0
     - Nonzeros multiplied: products that reached the row accumulators,
       added at each job's end
   * - 0x06C, 0x070
     - ``CNT_BUSY_LO``, ``_HI``
     - RO
     - 0
     - Cycles with a job in the datapath. It advances by exactly the cycles
       of each record.
   * - 0x074, 0x078
     - ``CNT_RD_BYTES_LO``, ``_HI``
     - RO
     - 0
     - Bytes read, 32 per R beat on any read port
   * - 0x07C, 0x080
     - ``CNT_WR_BYTES_LO``, ``_HI``
     - RO
     - 0
     - Bytes written, 32 per W beat
   * - 0x084
     - ``CNT_ECC_CORR``
     - RO
     - 0
     - Words read with a corrected single-bit error, x and y
   * - 0x088
     - ``CNT_ECC_UNCORR``
     - RO
     - 0
     - Words read with an uncorrectable error, x and y
   * - 0x08C
     - ``CNT_LANE_SEL``
     - RW
     - 0
     - [3:0] lane whose counters 0x090 to 0x0A0 show
   * - 0x090
     - ``CNT_LANE_BUSY``
     - RO
     - 0
     - Busy cycles of the selected lane
   * - 0x094
     - ``CNT_LANE_NNZ``
     - RO
     - 0
     - Nonzeros multiplied by the selected lane
   * - 0x098
     - ``CNT_LANE_STALL_X``
     - RO
     - 0
     - Busy cycles of the selected lane waiting for x
   * - 0x09C
     - ``CNT_LANE_STALL_STREAM``
     - RO
     - 0
     - Busy cycles of the selected lane with no nonzero ready
   * - 0x0A0
     - ``CNT_LANE_STALL_Y``
     - RO
     - 0
     - Busy cycles of the selected lane held by a full product queue

``BUSY`` is set while a job is in the datapath or a record is pending, and
from a fatal stop until reset.

Counters
~~~~~~~~

The counters sit in the command processor, which is never clock gated. They
count from reset, wrap at their width and are cleared together by writing 1
to ``CTRL.CNT_CLEAR``. ``CNT_JOBS``, ``CNT_NNZ`` and ``CNT_BUSY`` drop an
increment of the clear cycle. The byte, SECDED and lane counters register
their events before they count them, so an event in the one or two cycles
before the clear is dropped and an event of the clear cycle is counted after
it.
Each 64-bit counter has its own latch for the high half: a read of the low
half returns the low half and loads the latch, and a read of the high half
returns the latch. Read the low half first, so the pair is consistent. A
clear also clears the latches. After a fatal stop every counter holds its
value, as if each cycle were a clear that keeps the count: the increments of
the first cycle in which ``STATUS.FATAL`` reads 1 are dropped, and the byte,
SECDED and lane counters also drop those of the one or two cycles before it.
A clear still works, and a read of a low half still loads its latch. To measure a job, read the counters before
and after it and take the difference modulo the width. ``CNT_LANE_SEL``
values at or above the build's ``LANES`` read zero from every lane counter.

A lane is busy from the cycle its job enters the datapath until the end of its
last tile passes its multiplier issue point, or, when the job is aborted,
until the abort starts. Every busy cycle of a lane is
counted under exactly one of four classes, in this order of priority:

.. list-table::
   :header-rows: 1

   * - Class
     - Counter
     - The lane in that cycle
   * - Multiply
     - ``CNT_LANE_NNZ``
     - starts the multiply of a nonzero
   * - y side
     - ``CNT_LANE_STALL_Y``
     - has a nonzero waiting and its product queue full, because the row
       accumulator, the combiner or the y buffer holds it back
   * - x
     - ``CNT_LANE_STALL_X``
     - has a nonzero waiting for its x entry
   * - Stream
     - ``CNT_LANE_STALL_STREAM``
     - has no nonzero waiting: a value, index or structure stream is empty,
       the decoder has not dealt the lane's next row, or a tile end passes

``CNT_LANE_BUSY`` is formed as the sum of the other four lane counters, so
the five reads agree whenever the lane is not busy. Over a job that completes
with ``OK``, ``CNT_LANE_NNZ`` of lane ``l`` equals the nonzeros dealt to lane
``l``, and an aborted job can leave it lower. The lane counters count
multiplies started, so after an aborted job the sum of the lane multiply
counters can exceed ``CNT_NNZ`` by up to the products dropped in flight.
``CNT_ECC_CORR`` and ``CNT_ECC_UNCORR`` count words as read from a bank: a
read shared by several lanes of one replica counts once, and each replica
counts its own reads. ``ECC_STATUS[15:0]`` counts the same corrected words
but saturates.
``irq`` is registered from ``IRQ_STATUS & IRQ_ENABLE``, so it rises and falls
one cycle after that term. A bit set by the engine in the cycle of a write
that clears it stays set. Ring bases and
sizes must be written while ``ENABLE`` is 0; writes to them while it is 1 are
ignored. Any write to a ring's size register while ``ENABLE`` is 0 sets both
of that ring's indices to 0, whatever its strobes.

Operation
---------

Software sets up both rings, writes ``ENABLE``, and posts work by writing
descriptors into the descriptor ring and then advancing ``DRING_PROD``. Entry
``i`` of the descriptor ring is at ``DRING_BASE + 128*i`` and slot ``i`` of the
completion ring at ``CRING_BASE + 32*i``. Indices wrap from ``SIZE - 1`` to 0.
The descriptor ring is empty when ``DRING_PROD`` equals ``DRING_CONS``, so it
holds at most ``DRING_SIZE - 1`` descriptors.

The engine fetches the next descriptor while the current job runs, validates
it and holds it until the datapath can take it. ``DRING_CONS`` advances when a
descriptor starts in the datapath, or when it fails validation or its read
fails and its record is queued. The
entries from ``DRING_CONS`` up to ``DRING_PROD`` belong to the engine except
while the ring is halted.

A descriptor is fetched only when a completion slot is free for it: the
records that software has not read (``CRING_WR - CRING_RD`` modulo the size),
plus the jobs fetched whose record is not written, plus one, must not exceed
``CRING_SIZE - 1``. Software frees slots by advancing ``CRING_RD``.

Each descriptor gets exactly one record, in ring order, and ``CRING_WR``
advances after the record's write response. An error response to a record
write is a fatal stop (see Fatal stop) and does not advance ``CRING_WR``. ``IRQ_STATUS.DONE`` is set on that
response when the descriptor had its ``IRQ`` flag set, and ``IRQ_STATUS.ERROR``
when the record's status is not ``OK``. ``CRING_WR``, ``STATUS[15:8]`` and the
``IRQ_STATUS`` bits of a record read their new values from the second cycle
after its write response handshake, and ``irq`` rises in the third.

A job's reads begin once the previous job's writeback presents the address
of its last burst, before that address is accepted. The acceptance of that
address, the write data of the job's bursts, their responses and the record
of that one job can therefore overlap the next job. A descriptor with
``FENCE`` starts only after every earlier job's record has its write
response.

After a record with a status other than ``OK``, the ring halts:
``STATUS.HALTED`` is set as soon as the error is detected, while the job
still drains, and no descriptor is fetched or started. A ``RESUME`` written while records are still
pending takes effect once they have their write responses. A descriptor
that was fetched but had not started is discarded, so software may rewrite
any entry from ``DRING_CONS`` on while the ring is halted. Writing
``CTRL.RESUME`` leaves the halted state, and the engine fetches and validates
that entry again. Clearing ``ENABLE`` stops new fetches, and the job in the
datapath completes. A fetched descriptor that has not started is discarded
and fetched again once ``ENABLE`` is set. A fetch in flight is read to its
last beat before it is discarded, and a descriptor already offered to the
datapath when the write takes effect still starts.

Memory formats
--------------

All multi-byte fields are little-endian. Every table and stream starts on a
32-byte boundary. Address fields are 64 bits and must be zero above bit 47.
The element size is 8 bytes in binary64 and 4 in binary32.

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Byte
     - Size
     - Field
   * - 0x00
     - 4
     - Control: [7:0] opcode (0x01, SpMV), [8] precision (0 binary64,
       1 binary32), [9] format (0 row-interleaved, 1 block-interleaved),
       [10] ``FENCE``, [11] ``IRQ``, [23:16] lane count the matrix was packed
       for; other bits are reserved and ignored
   * - 0x04
     - 4
     - Tag, copied into the record (see Errors for a failed descriptor read)
   * - 0x08
     - 4
     - M, rows of A and y
   * - 0x0C
     - 4
     - N, columns of A and rows of x
   * - 0x10
     - 4
     - H, row tile height
   * - 0x14
     - 4
     - W, column tile width
   * - 0x18
     - 8
     - Reserved
   * - 0x20
     - 8
     - α (in binary32, bits 31:0, with bits 63:32 ignored)
   * - 0x28
     - 8
     - β (in binary32, bits 31:0, with bits 63:32 ignored)
   * - 0x30
     - 8
     - x address
   * - 0x38
     - 8
     - y address
   * - 0x40
     - 8
     - Lane table address
   * - 0x48
     - 8
     - Tile table address
   * - 0x50
     - 48
     - Reserved

A descriptor is valid when the opcode is 0x01; the lane count equals the
build's ``LANES``; M and N are nonzero and below 2\ :sup:`31`; H and W are
nonzero multiples of 32 no larger than ``TILE_ENTRIES``; the four addresses
are 32-byte aligned and zero above bit 47; and neither the y region
(M elements from the y address) nor the x region (N elements) reaches beyond
2\ :sup:`48`. The lane table's stream addresses are checked in the same way
when the table is read, before any stream is read; a failure gives
``DESC_INVALID`` with unit 0 and detail bit 6.

Lane table
~~~~~~~~~~

One 32-byte entry per lane, lane ``l`` at ``lane table + 32*l``: the value
stream address at byte 0, the index stream address at byte 8, the structure
stream address at byte 16, and 8 reserved bytes.

Tile table
~~~~~~~~~~

One entry per tile in walk order (tile ``t`` at ``tile table + 8*LANES*t``).
An entry holds one 64-bit word per lane, lane ``l`` at byte ``8*l``: bits 31:0
are the lane's nonzero count in the tile and bits 63:32 its structure entry
count in the tile.

Streams
~~~~~~~

Each lane's three streams are packed and continuous across tiles: the entries
of tile ``t+1`` follow those of tile ``t`` with no padding. The engine reads no
byte beyond the last element that the tile table gives a lane, except within
the last 32-byte beat of a stream. Likewise, when β is nonzero y is read in
whole 32-byte beats, so the y region must be readable up to the next 32-byte
boundary.

.. list-table::
   :header-rows: 1

   * - Stream
     - Element
   * - Value
     - One element per nonzero in dealing order
   * - Index
     - 16 bits per nonzero, the column relative to the tile's first column
   * - Structure
     - 16 bits per entry, as below

.. list-table::
   :header-rows: 1

   * - Bits 15:14
     - Meaning
     - Bits 13:0
   * - ``0x``
     - Row start (``CONT`` = 0), LENGTH in bits 14:0
     - (part of LENGTH)
   * - ``10``
     - Block continuation (``CONT`` = 1), LENGTH 1 to 8 in bits 14:0
     - LENGTH
   * - ``11``
     - Empty run
     - Number of empty rows, 1 to 16,383

Completion record
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Byte
     - Size
     - Field
   * - 0x00
     - 4
     - Tag
   * - 0x04
     - 1
     - Status code
   * - 0x05
     - 1
     - Unit detail: lane of a lane or decoder error, port of a read error,
       otherwise 0
   * - 0x06
     - 2
     - Bit 15 (bit 63 of the first 8 bytes) is 1 in every record; others 0
   * - 0x08
     - 8
     - Detail: the burst address of a read error, the tile number in walk
       order of a lane or decoder error, the invalid-descriptor bits of an
       invalid descriptor, one bit for each check that fails (0 opcode,
       1 lane count, 2 M or N, 3 H or W, 4 alignment, 5 address range,
       6 lane table), the AXI address of the first write burst of the job
       whose response was an error, the buffer and entry of an
       uncorrectable ECC error (see below), otherwise 0
   * - 0x10
     - 8
     - Cycles from the job's start in the datapath to its end
   * - 0x18
     - 8
     - Nonzeros multiplied: products that reached the row accumulators, as
       ``CNT_NNZ`` counts them

Tiles and the dealing rule
--------------------------

Tiles are walked row tile by row tile and, inside a row tile, column tile by
column tile. Tile (r, c) covers rows r·H up to min(M, (r+1)·H) and columns
c·W up to min(N, (c+1)·W). Every row of the row tile appears in every tile of
it. The tile width is the number of columns the tile covers, min(W, N − c·W),
so the last column tile can be narrower than W; every check against the tile
width uses this number.

In the row-interleaved format an entry is one row of the tile (``CONT`` = 0,
LENGTH up to the tile width, zero allowed). In the block-interleaved format
the row's nonzeros in the tile are cut in stream order into blocks of eight,
the last block holding one to eight; the first block is a row start and the
others are continuations. A row with no nonzeros in the tile is one entry of
LENGTH 0. In either format, consecutive empty rows that the dealing rule gives
to one lane may be written as one empty-run entry.

The dealing rule assigns the entries of each tile, in order, to lanes. Each
lane has a finish time, 0 at the start of the tile. Each entry goes to the
lane with the smallest finish time, the lowest-numbered lane on a tie, and
that lane's finish time grows by the entry's LENGTH (0 for an empty run). A
zero-length entry therefore leaves its lane first in line. The global order
of a tile's entries is the order in which they were dealt. The row of an
entry is the row tile's first row plus the number of rows started before it
in global order; a row start starts one row, an empty run starts its count,
and a continuation starts none, because it belongs to the row of the last row
start before it. A lane's values and indices follow its own
entries in order. The dealing rule is the as-soon-as-possible
schedule of the condensed interleaved representation in *Expressing Sparse
Computations on Spatial Architectures* (section 1, and the design of section
3.1), with tie-breaking and empty runs fixed as above. The
block-interleaved format follows the blocked schedule of the second case
study in section 3 of the same document, with blocks of eight and the
continuation rule above.

Summation order
---------------

Every operation rounds to nearest even, accepts and produces subnormals, and
returns the canonical quiet NaN (0x7FF8000000000000, or 0x7FC00000 in
binary32) for every NaN result. Arithmetic is in the job's precision.

1. Each product is a ⊗ x.
2. A segment is the run of entries of one row that one lane takes in one tile
   (in the row-interleaved format, one entry). Its products, numbered
   k = 0, 1, … in stream order, go to slot k mod 8; a slot is the
   left-to-right sum of its products. The segment sum is
   ((s0 ⊕ s1) ⊕ (s2 ⊕ s3)) ⊕ ((s4 ⊕ s5) ⊕ (s6 ⊕ s7)), where an empty slot is
   left out and a node with one present input passes that input unchanged.
3. A row's tile sum is the left-to-right sum of its segments in global order
   of their first entries.
4. S, a row's sum over the row tile, is the left-to-right sum of its tile
   sums in column tile order, over the tiles in which the row has nonzeros.
   It is +0 if there are none.
5. y = (α ⊗ S) ⊕ (β ⊗ y_old). When β is +0 or -0, y = α ⊗ S and y_old is not
   read.

The result depends only on the streams, so it is bit-identical under any
memory latency or backpressure.

Errors
------

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Cause
   * - 0x00
     - ``OK``
     -
   * - 0x01
     - ``DESC_INVALID``
     - A descriptor or lane table field fails validation
   * - 0x02
     - ``READ_ERROR``
     - SLVERR or DECERR on any read beat of the job, or a read burst of the
       job whose ``rlast`` is not on its last beat
   * - 0x03
     - ``WRITE_ERROR``
     - SLVERR or DECERR on a y write response of the job
   * - 0x04
     - ``COLUMN_RANGE``
     - A column index at or beyond the tile width
   * - 0x05
     - ``LENGTH_MISMATCH``
     - Lane nonzero counts, row count, LENGTH over the tile width or over 8,
       an empty run of 0, or a broken continuation rule (see below)
   * - 0x06
     - ``ECC_ERROR``
     - Uncorrectable error in the x or y buffer
   * - 0x07
     - ``TIMEOUT``
     - No progress for ``TIMEOUT`` cycles
   * - 0x08
     - ``PRIOR_WRITE_ERROR``
     - The previous job failed on a write response while this job ran

A continuation is valid only in a block-interleaved job, with LENGTH 1 to 8,
and only when the entry dealt just before it in global order is a row start
or a continuation of LENGTH 8. A lane's nonzero count fails when its entries'
LENGTHs in the tile would exceed the tile table's count or fall short of it at
its last entry, and the row count fails when the tile's entries would start a
row beyond the row tile or start fewer rows than the row tile holds.

An error aborts its job. Dealing and new reads stop, no new write burst
starts, and a burst whose address was already issued completes as it was
assembled. Outstanding reads and writes drain, the record carries the first
error's status, ``IRQ_STATUS.ERROR`` is set and the ring halts. A descriptor
that fails validation issues no data read. When a write error of job k is
reported after job k+1 has started, job k's record carries ``WRITE_ERROR``
and job k+1 is aborted with ``PRIOR_WRITE_ERROR``.

An error response on any beat of a descriptor gives ``READ_ERROR``, which
takes precedence over validation, and the descriptor never starts. It issues
no data read, and its record takes its place in ring order with unit 0 (the
port that reads descriptors), the address of its ring entry as detail, and 0
cycles and 0 nonzeros. The first beat holds the control word and the tag.
When that beat returns an error, the record carries tag 0 and the
descriptor's ``FENCE`` and ``IRQ`` flags are taken as 0, so the record does
not set ``IRQ_STATUS.DONE``. After an error on a later beat the record
carries the posted tag, and the flags are those posted.

Every read burst is framed by the length it requested, not by ``rlast``. A
beat with ``rlast`` before the burst's last beat is an error response on that
beat. The read port then supplies the burst's remaining beats itself, each as
an error response with zero data, one per cycle, and holds ``rready`` low
meanwhile. The burst's last beat by count, when it arrives without ``rlast``,
is an error response on that beat, and the port then takes and discards the
memory's beats up to and including the next one with ``rlast``. Either case
is reported exactly as an error response from the memory on the same beat. A
job gets ``READ_ERROR`` with the same record, unit and detail, and a
descriptor gets ``READ_ERROR`` under the rule above. Unlike SLVERR or DECERR
data, the data of a beat that fails only by its ``rlast`` is passed on as it
arrived, so a descriptor read whose ``rlast`` arrives with its first beat
carries the posted tag and flags.

No write of an aborted job lands outside its y rows (M elements from its y
address) and its completion slot, and no write burst of the job is issued
after the error is detected. A row written before detection holds the value
computed from the data as read, so you must treat y as undefined when a job
reports an error.

Watchdog
~~~~~~~~

``TIMEOUT`` bounds every wait of the engine on memory. Three watches run,
each with its own count. The descriptor read and write port watches run
whether or not a job is in the datapath, so a descriptor fetched ahead during
a job and a record written while the next job runs are watched as well.

.. list-table::
   :header-rows: 1

   * - Watch
     - Runs while
     - Its count restarts on
   * - Job
     - A job is in the datapath, from its start to its end
     - Every R or W beat at the ports, every product that a lane retires,
       every table beat, and every tile that the sequencer hands on or sees
       finished
   * - Descriptor read
     - A descriptor read is in flight, from the start of its fetch until its
       fourth beat is taken, whether its address is pending or accepted
     - Every AR handshake and every R beat of read port 0
   * - Write port
     - A write of the write port, a y burst or a record, has its address or
       data pending or its response outstanding
     - Every AW, W and B handshake

The job watch also counts the cycles in which the engine works with no event
of the table. The longest such stretches come at the end of a row tile,
while the row accumulators, the combiner and the y buffer work off column
tiles that the lanes finished ahead of them, until the first W beat of the
row tile. The y buffer's tag sweep of 256 cycles after reset and after every
255th row tile is another. A job that makes progress cannot fail when
``TIMEOUT`` is at least 3,000 in the large build or 900 in the small build,
plus twice the memory's longest response time. The response time is the
longest wait on any channel from a valid to its handshake, from a read
address to its first beat, between two beats of a burst, or from the last
beat of a write to its response. It counts twice because the data of a write
burst can wait for the acceptance of the address before it and then for its
own handshake.

Port 0 also carries the data and table reads, whose beats return in order
ahead of the descriptor's, so their handshakes count as the descriptor's
progress. A count restarts when its watch starts and on each of its events,
and otherwise adds one in every cycle. A watch starts no later than the
cycle in which the ``arvalid`` or ``awvalid`` of its transfer first rises.
A watch reaches ``TIMEOUT`` in the first cycle in which its count is equal
to or above ``TIMEOUT`` as the register stands in that cycle, so a write
that lowers ``TIMEOUT`` to a running count or below takes effect in the
cycle after the write. An event in the cycle in which the count reaches
``TIMEOUT`` comes too late to restart it.

When the job watch reaches ``TIMEOUT``, the job fails with ``TIMEOUT`` and is
aborted. The count then restarts and runs on every cycle of the drain,
whatever moves, and if the drain does not finish within ``TIMEOUT`` cycles,
for example because a read response never arrives, the engine takes a fatal
stop. When the descriptor read watch or the write port watch reaches
``TIMEOUT``, the engine takes a fatal stop at once. ``STATUS.FATAL`` then
reads 1 from the next cycle, which is the ``TIMEOUT`` + 2nd cycle after the
count's last restart when ``TIMEOUT`` did not change, and ``irq`` rises one
cycle later when ``IRQ_ENABLE.FATAL`` is set. With
``TIMEOUT`` at 0 no watch runs, so the drain has no limit and a transfer that
memory never answers holds the engine until reset.

Fatal stop
~~~~~~~~~~

A fatal stop ends all work until reset. It sets ``STATUS.FATAL``,
``FATAL_TAG``, ``FATAL_STATUS`` and ``IRQ_STATUS.FATAL`` once, for the first
cause. Causes that meet in one cycle are taken in the order of this table.
An error response to a record write is a cause in the cycle after its B
handshake, so ``STATUS.FATAL`` reads 1 from the second cycle after it, and it
sets neither ``IRQ_STATUS.DONE`` nor ``IRQ_STATUS.ERROR``.

.. list-table::
   :header-rows: 1

   * - Cause
     - ``FATAL_STATUS`` [7:0]
     - ``SOURCE``
     - ``FATAL_TAG``
   * - Drain of an aborted job past ``TIMEOUT``
     - The job's first error
     - 0
     - The job's tag
   * - Error response to a record write
     - ``WRITE_ERROR``
     - 2
     - The record's tag
   * - Write port watch
     - ``TIMEOUT``
     - 2
     - The tag of the oldest write of the port: a record's own tag, or for a
       y burst the tag of its job
   * - Descriptor read watch
     - ``TIMEOUT``
     - 1
     - The descriptor's ring index (``DRING_CONS``) in [15:0], whatever beats
       have returned, because the tag is not known before the first beat

The oldest write of the port is the one whose response is due next, because
responses return in order. A record written while the next job runs is
therefore named by its own tag when its write is the oldest, and a y burst of
the running job by the running job's tag. A descriptor fetched ahead during
a job is named by its ring index, and the running job gets no record.

After the stop the engine behaves as follows:

* A job in the datapath is aborted. No record is written, for it or for any
  later descriptor, and no descriptor is fetched and no job starts until
  reset. ``CTRL.RESUME`` has no effect.
* No ``arvalid`` or ``awvalid`` rises after the first cycle in which
  ``STATUS.FATAL`` reads 1. An ``arvalid``, ``awvalid`` or ``wvalid`` that is
  high stays high with its payload until it is accepted, and a write burst
  whose address was issued sends all of its beats.
* ``rready`` and ``bready`` stay high, so late beats and responses are taken
  and dropped. They write nothing and change no register.
* No register changes except by an APB write: ``STATUS`` (``BUSY`` reads 1,
  and ``HALTED`` keeps its value from before the stop), the ring indices,
  ``ECC_STATUS``, ``ECC_INJECT`` and the counters hold, and ``IRQ_STATUS``
  only clears. A ring size written with ``CTRL.ENABLE`` clear still sets
  that ring's indices to 0.
* Every quiescence request is denied and ``qactive`` stays high.

SECDED
------

Every x word is stored with a Hsiao (72,64) code, value in bits 63:0 and check
bits in bits 71:64. A y word also stores the tag of the row tile that wrote
it, and its 80 bits are protected by a Hsiao (80,72) code whose 72 data bits
are the value and the tag: the value is in bits 63:0, the check bits in bits
71:64 and the tag in bits 79:72. The first 64 columns of the y code are those
of the x code. Every word is checked on every read, so a single flip of any
stored bit is corrected and any double flip is detected, in the tag as in the
value. A single-bit error is corrected in the read path, adds one to ``ECC_STATUS[15:0]`` (which saturates
at 0xFFFF) and leaves the result bit-identical. An uncorrectable error in a
word that is read sets ``ECC_STATUS[16]`` and aborts the job with
``ECC_ERROR``. The record's detail is the entry in bits 14:0 and the buffer
in bit 16 (0 for x, 1 for y). For x the entry is the x buffer entry that was
read, and for y it is the row within the row tile. A y word with an
uncorrectable error fails whatever its tag reads, because the tag can be one
of the flipped bits, and the y buffer then rewrites all of its words (the
sweep of the Power section) before it takes the next row tile.

``ECC_INJECT`` lets you exercise both paths on a running job. Set one of
bits 0 to 3 and the bit positions (0 to 71 of an x word, 0 to 79 of a y word,
where positions 72 to 79 are the tag), and write the entry to ``ECC_ENTRY``
first. The next write of that entry into that
buffer stores the word with bit ``BIT0`` flipped (single) or bits ``BIT0``
and ``BIT1`` flipped (double, ``BIT1`` must differ from ``BIT0``), and the
engine then clears the applied bit. An x write goes to every replica, so the
flip is seen by every lane. For y, the entry is the row within the row tile,
and the write can be the first write of a tile sum or a read-modify-write.
An injection stays armed until a write of its entry applies it, across jobs,
and is cleared only by that write, by writing 0 to its bit or by reset. A
bit position above the top bit of the word (71 for x, 79 for y) flips
nothing. ``ECC_STATUS[15:0]`` clears bitwise
like the other W1C fields, so write 0xFFFF to clear the count.

x buffer entries
----------------

Column ``j`` of column tile ``c`` is x buffer entry ``base + (j - c·W)``.
When the job has more than one column tile and W is at most half of
``TILE_ENTRIES``, the buffer is used as two halves: the k-th x load of the
job (k = 0, 1, …, counted over every row tile) has base
``(k mod 2) · TILE_ENTRIES / 2``, and it is loaded while the lanes still read
the other half. Otherwise the base is 0.

Shared resources and ordering
-----------------------------

.. list-table::
   :header-rows: 1

   * - Where requests meet
     - Outcome
   * - Two updates of one y row
     - Tile sums are added in column tile order; a row is written to memory
       once per job
   * - y rows of one job
     - Written in increasing address order; each byte once
   * - y rows of two jobs
     - Job k+1's writes may issue before job k's responses return; a FENCE
       descriptor waits for every earlier record's response
   * - x bank reads by several lanes
     - Order free; requests of one replica for the same entry in the same
       cycle are served by one bank read; each lane receives its data in
       request order
   * - Descriptor ring entry
     - Read once per start; again after a halt and resume
   * - Completion slot
     - Written once per descriptor, in ring order, after every y write of the
       job has its response
   * - Read ports
     - Order between ports is free; data of one port return in order
   * - APB write in the cycle a descriptor fetch decides
     - The fetch uses the indices registered before the write

Reset
-----

``rst_n`` is synchronous and active low, and resets the whole engine: every
register takes its reset value, both rings are disabled and every index is 0.
While ``rst_n`` is low no port accepts a transfer: ``pready``, ``arvalid``,
``rready``, ``awvalid``, ``wvalid`` and ``bready`` are low. An APB access in
the first cycle after reset is served normally.

AXI4 requires both sides of an interface to share their reset. An engine
reset during traffic must therefore reset the interconnect ports it is
attached to, or be applied only while no transaction is outstanding, for
example after you have cleared ``ENABLE``, seen ``STATUS.BUSY`` low and had a
quiescence request accepted and released, because ``qreq_n`` must be high
while ``rst_n`` is low. Responses to transactions issued before the reset
must not reach the engine after it.

Power
-----

The command processor, the job sequencer, the Q-channel logic and the APB
port run on ``clk`` at all times. Every other unit has its own clock gate:
the stream fetch with its read managers, the structure decoder, each lane
with its row accumulator, the combiner, the x buffer, the y buffer and the
write manager. A unit's gate is open in every reset cycle, in every cycle in
which a valid transfer or an abort is presented to the unit, and while the
unit holds work. It closes once the unit has reported idle for
four cycles. These rules hold with ``test_en`` low. With ``test_en`` high
every gate is open. Because the gate opens in the cycle the transfer
is presented, gating neither loses nor delays a transfer: the wake latency is
zero cycles, and gating is not visible at the ports.

Inside a unit, every datapath register bank loads only in a cycle in which
its stage holds a valid operand, and the operands of the adders and
multipliers hold their value otherwise. Every unit clock enable and every
datapath register enable is low within 32 cycles after the engine becomes
idle, which is the first cycle in which ``STATUS.BUSY`` is 0, no descriptor
fetch is in flight, no AXI transaction is outstanding and the y buffer is not
sweeping its row tile tags. The sweep takes 256 cycles and runs after reset,
after every 255th row tile and after an uncorrectable y word.

Bank sleep
~~~~~~~~~~

With ``CTRL.SLEEP_EN`` set, the x and y memory macros that a tile does not use
sleep. An x macro sleeps when none of its entries lies in the extent of the
x loads in use, which is the entries from ``base`` up to ``base`` plus the
tile width of the current column tile and, when the buffer is used as two
halves, the entries of the other half's load as well. A y macro sleeps when
none of its rows lies in the row tiles in use, which are the row tile being
updated and the row tile being written back, each up to the end of its last
writeback burst (rows at or above M that a burst reads included). A sleeping
macro keeps its contents and takes no access. ``SLEEP_EN`` is sampled when a
job starts, and with it clear
no macro sleeps.

A macro wakes at least one cycle before the first access to it. The extent of
an x load is applied in the cycle the sequencer programs the load, before any
of its data can arrive, and the extent of a row tile when the row tile is
programmed, before its first update. An extent shrinks only when no access to
the macros it leaves is pending or still to come: the y extent of a row tile
is dropped only after writeback has read its last row. Results are bit-identical with ``SLEEP_EN``
set or clear.

Q-channel
---------

The engine leaves reset running (``qaccept_n`` high, ``qdeny`` low) and
answers a quiescence request on ``qreq_n``, which must be high while
``rst_n`` is low. It accepts
(``qaccept_n`` low) when no job is active and no descriptor is held, no
record is pending, the ring is empty, disabled or
halted, no descriptor fetch is in flight and no AXI transaction is
outstanding. Otherwise it denies (``qdeny`` high) until ``qreq_n`` rises. The
decision and the start of any descriptor fetch or resume are taken from the
same registered state. The deciding cycle is the cycle before ``qaccept_n``
falls or ``qdeny`` rises, and an APB write whose setup or access phase falls
in it gets a deny, because the registered state does not show a doorbell or
a resume that it carries. No descriptor fetch or resume starts while a
request is pending or accepted. A job that is running when a request arrives keeps its traffic and
the request is denied. ``qactive`` is
high while work is pending, and also follows ``s_apb_psel`` through a
combinational OR, so that a register access while the clock is stopped asks
for the clock. While accepted, ``pready`` is held low, so an access waits
until ``qreq_n`` rises, the engine leaves the accepted state and the access
completes. After a fatal stop every request is denied until reset.

Integration
-----------

Clock and reset
~~~~~~~~~~~~~~~

The engine has one clock, ``clk``, which also clocks the APB port and every
AXI port. The reference flow closes timing at 400 MHz. Inside the engine
``clk`` feeds the command processor, the sequencer and the power manager
directly, and every other unit through its own clock gate (see Power), so
the clock tree of the block starts at ``clk`` and passes through the
``mw_clk_gate`` cells.

``rst_n`` is synchronous and active low, and it is sampled on the rising edge
of ``clk`` like any other input. Every clock gate is open while ``rst_n`` is
low, so the gated units see the reset edge as well. The testbench holds
``rst_n`` low for 4 to 8 cycles, and you should hold it for at least four.
What a reset does is given under Reset. Memory contents (the x and y banks
and the FIFO storage) are not reset. The y buffer clears its row tile tags in
the 256-cycle sweep after reset (see Power).

``qreq_n`` is the only asynchronous input. It passes through a two-flop
synchronizer (``mw_sync``) whose flops reset to 1, so ``qaccept_n`` or
``qdeny`` changes at the earliest on the third rising edge of ``clk`` after
``qreq_n`` falls.

Outputs are driven from flops, with these exceptions:

* ``pready`` and every AXI valid and ready output are ANDed with ``rst_n``,
  so they are low from the first cycle of a reset.
* ``rready`` is also decoded from the read manager's burst state, and it is
  low while a port supplies the beats of a burst that ended early (see
  Errors).
* ``prdata`` and ``pslverr`` follow the APB inputs in the access phase.
* ``qactive`` ORs ``s_apb_psel`` into a registered term (see Q-channel).

Test enable
~~~~~~~~~~~

``test_en`` goes to the test enable of every unit clock gate and to nothing
else. While it is high every gate passes ``clk``, so that scan insertion can
reach every gated flop. It does not bypass the reset, the synchronizer or the
memories. You must hold it low in functional use, whether it is tied or
driven by a test controller. Every testbench holds ``test_en`` low. Only
mutant M64 of the test plan ties the gates' test enable high, in its own
copy of the RTL.

SRAM macros
~~~~~~~~~~~

Every memory sits behind one of three wrappers. ``mw_ram_sp`` is a
single-port RAM, ``mw_ram_1r1w`` has one read and one write port, and
``mw_ram_stack`` stacks ``mw_ram_sp`` slices in depth with a sleep input per
slice. An array of at most 4,096 bits is built from flops. A larger one is
built from one kind of ASAP7 macro, the kind with the least total area in
the table of ``rtl/mw_ram_macros.vh``, tiled in width and depth. Only the
macro row that holds the addressed word is enabled in a cycle, and a sleeping
macro has its enables held low. The ASAP7 macros have no power-down pin,
so a library that has one would be connected inside the wrapper.

Read data are registered in the macro and valid only in the cycle after the
read. In ``mw_ram_1r1w`` a read and a write of one address in the same cycle
return the old word. The files of ``dv/models/`` are simulation models of the
ASAP7 macros, written from their pin lists, and are read by lint, simulation
and elaboration only. Synthesis and layout read the platform's LEF and
Liberty views instead.

The elaborated builds contain the macros below (Yosys ``stat`` after
``read_slang`` of each file list).

.. list-table::
   :header-rows: 1

   * - Unit
     - Memory (instance)
     - Macro
     - Large
     - Small
   * - ``mw_xbuf``
     - x banks (``g_bank``), 1,024 entries in 4 slices (large), 512 entries
       in 2 slices (small)
     - ``fakeram7_256x32``
     - 384 (2 replicas of 16 banks)
     - 48 (1 replica of 8 banks)
   * - ``mw_ybuf``
     - y banks (``u_store``), 2,048 rows (large) or 1,024 rows (small) of
       80 bits
     - ``fakeram7_256x32``
     - 192 (8 banks)
     - 48 (4 banks)
   * - ``mw_ybuf``
     - Writeback y_old FIFO (``u_wb.u_yold_fifo``)
     - ``fakeregfile_128x64``
     - 8
     - 4
   * - ``mw_ybuf``
     - Writeback stage FIFO (``u_wb.u_stage_fifo``)
     - ``fakeregfile_32x46``
     - 7
     - 7
   * - ``mw_fetch``
     - Value FIFOs (``u_val``), per lane
     - ``fakeregfile_128x64``
     - 64
     - 16
   * - ``mw_fetch``
     - Index and structure FIFOs (``u_idx``, ``u_str``), per lane
     - ``fakeregfile_32x46``
     - 192
     - 48
   * - ``mw_fetch``
     - x load FIFOs (``u_xld``), per port
     - ``fakeregfile_128x64``
     - 40
     - 20
   * - ``mw_fetch``
     - y_old FIFOs (``u_yold``), per port
     - ``fakeregfile_32x46`` (large), ``fakeregfile_64x64`` (small)
     - 48
     - 10
   * - ``mw_fetch``
     - Table response FIFO (``g_block.u_tbl.u_rsp``)
     - ``fakeregfile_64x64``
     - 5
     - 5
   * - ``mw_seq``
     - Tile table store (``u_tbl.u_store``)
     - ``fakeregfile_32x46``
     - 6
     - 0 (flops)
   * - ``mw_comb``
     - Order queue (``u_order.u_queue``)
     - ``fakeregfile_64x64``
     - 5
     - 2
   * - Total
     -
     -
     - 951
     - 208

File lists
~~~~~~~~~~

The file lists name every file relative to the root of the repository, so
you run the tools from there. ``rtl/mw_rtl.f`` holds the include folder
(``+incdir+rtl``) and every RTL file, with ``mw_spmv_top.v`` last.
``rtl/mw_large.f`` reads it as it is, because the large build is the default
of ``mw_spmv_top``. ``rtl/mw_small.f`` defines ``MW_BUILD_SMALL`` and then
reads it. You can also set the three build parameters of ``mw_spmv_top``
directly, but it refuses any set other than the two builds. Add the models
of ``dv/models/`` for simulation.

.. list-table::
   :header-rows: 1

   * - Define
     - Set by
     - Effect
   * - ``MW_BUILD_SMALL``
     - ``rtl/mw_small.f``
     - Selects the small build's parameters
   * - ``MW_ASAP7_CELLS``
     - The synthesis flow (``syn/config.mk``)
     - Builds ``mw_clk_gate`` from the ASAP7 clock gate cell
       ``ICGx1_ASAP7_75t_R`` instead of its latch model, and
       ``mw_fanout_buf`` from the ASAP7 buffer ``BUFx12f_ASAP7_75t_R``
       instead of a wire, and ``mw_reset_gate`` from the ASAP7 AND cell
       ``AND2x2_ASAP7_75t_R`` instead of an AND expression

Timing constraints
~~~~~~~~~~~~~~~~~~

``syn/constraint.sdc`` constrains the top level and every unit run alone. Its
times are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - Period 2,500 ps, uncertainty 50 ps
   * - Input and output delay, maximum
     - 750 ps (30% of the period) on every data port
   * - Input and output delay, minimum
     - 20 ps on every data port
   * - False path
     - From ``qreq_n``

The false path on ``qreq_n`` is there because the input is asynchronous and
enters through the synchronizer, so no path from it has a required time.
``rst_n`` is synchronous and timed like any other input. When a unit is
synthesized or laid out alone, its maximum port delays are taken from a
virtual clock of the same period and uncertainty, and its minimum port delays
from the clock pin of one of its own flops, because every port of a unit
faces a flop on the same clock tree at the top level. A unit without a clock
port (the SECDED encoder and decoder) is timed against a virtual clock. The
clock gating checks come from the library timing of the gate cell and need
no constraint of their own.
