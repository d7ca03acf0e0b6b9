Verification
============

The engine is checked at job level against a reference model that was written
from the interface specification alone. A test case starts as a short JSON
definition in ``dv/tests/cases/``. The packer (``dv/packer/mw_pack.py``) builds
A, x and y0 from it with numpy's seeded generator and scipy.sparse, cuts A into
tiles, deals every tile to the lanes and writes a memory image, a setup file
and the matrices. The Verilator testbench loads the image into its AXI memory
model, runs the jobs and dumps y. The C++ reference model
(``dv/model/mw_ref_model.cpp``) runs the same jobs on the same image and must
agree with the RTL bit for bit. ``dv/check/mw_check.py`` then checks y, from
either source, against SciPy's CSR product and against exact rational sums.

The packer and the model share no code. The packer deals rows to lanes from
the CSR matrix, and the model rebuilds every row from the structure streams
alone, so a model result that passes the checks shows that the packer, the
dealing rule and the summation order agree.

Test inputs
-----------

The packer writes three files per case into ``$(BUILD)/cases/``. None of them
is committed.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``<case>.img``
     - Memory image as text. Lines beginning with ``#`` are comments.
       ``@<hex>`` sets the current byte address. Any other line is hex bytes,
       two digits per byte in increasing address order with no spaces,
       written from the current address, which then advances. Unwritten bytes
       read as 0.
   * - ``<case>.json``
     - Setup of the rings and the expected outcome of every job
   * - ``<case>.npz``
     - A, x, y0, α and β of every job, for the checks

The image holds every descriptor at ``dring_base + 128 * i`` for job ``i``,
which is its ring entry unless the case gives a ring smaller than its job
list. Such a ring wraps, and the testbench copies each descriptor into its
entry when it posts the job. The image also holds each job's lane table,
tile table, the three streams of every lane, x and y0. Regions are separated
by gaps of at least 256 bytes, every region starts on a 32-byte boundary at a
varying offset inside a 256-byte window, and every address is below
2\ :sup:`40`. Job ``i`` is placed from
``job_base + i * job_stride`` (16 MiB apart from 0x1000000 by default).

The setup file has these keys:

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``build``
     - ``large`` or ``small``
   * - ``dring_base``, ``dring_size``, ``cring_base``, ``cring_size``
     - Ring registers to program (integers)
   * - ``jobs``
     - One object per descriptor, in ring order
   * - ``npz``
     - Name of the matrix file

Each job object has the keys below. The testbench may ignore the ones marked
as extra.

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``desc_addr``, ``tag``
     - Descriptor address and the posted tag, which the record must carry
       unless the descriptor's first beat is read with an error (the record
       then carries tag 0)
   * - ``prec``, ``fmt``
     - ``b64`` or ``b32``, ``row`` or ``block``
   * - ``m``, ``y_addr``
     - The y region to dump after the job (M elements)
   * - ``expect_status``
     - Status code of the job's record
   * - ``inject``
     - List of ``{"kind": "rresp"|"bresp"|"rlast", "addr": a, "resp":
       0|2|3}``. The memory model answers the read beat, or the write burst,
       that contains byte ``a`` with that response, once. With ``rlast``
       (``resp`` 0) it instead ends the read burst at that beat with RLAST
       and OKAY and never sends the burst's later beats, and the port may
       then hold ``rready`` low for one cycle per beat not sent. The run
       fails if that beat is already the last of its burst.
   * - ``n``, ``h``, ``w``, ``nnz``, ``tiles`` (extra)
     - Descriptor dimensions, nonzeros and tile count. ``nnz`` is the count
       that a record with status ``OK`` must carry.
   * - ``or_discarded`` (extra)
     - The job may also end with ``OK``, because the error of the job before
       it can halt the ring before this one starts, and the job then runs
       after the resume
   * - ``ecc``
     - SECDED injection: ``entry`` for ``ECC_ENTRY``, ``inject`` for
       ``ECC_INJECT``, ``corrected`` as [low, high] for ``ECC_STATUS[15:0]``,
       ``uncorrectable``, and ``reads``, the number of nonzeros that read the
       entry (1 for a y entry)
   * - ``expect_detail``
     - Record detail that a record with ``expect_status`` must carry
   * - ``expect_unit``
     - Record unit byte (the lane) that a record with ``expect_status``
       must carry. For a job that expects ``COLUMN_RANGE`` the testbench
       takes the unit and the detail from the reference model, and the case
       fails to load when the packer's values differ.
   * - ``write_detail``
     - A ``WRITE_ERROR`` record must carry the address of the job's first
       y burst whose response was an error
   * - ``slow_reads``
     - List of ``{"addr": a, "bytes": b, "extra": c}``. A read burst that
       starts in the region gets c more cycles of latency.
   * - ``hold``
     - ``{"addr": a, "timeout": t}``. The testbench programs ``TIMEOUT``
       to t before the first job and holds the data of the first read
       burst that contains byte a until ``STATUS.HALTED`` is set. The job
       then expects ``TIMEOUT`` with unit 0 and detail 0. At most one job
       of a case has it.
   * - ``lane_nnz`` (extra)
     - Nonzeros the packer dealt to each lane over the whole job, in lane
       order, for the lane counters
   * - ``beats`` (extra)
     - Beats the job moves over the bus when it completes: descriptor,
       lane table, tile table, every lane's three streams, x once per row
       tile, y_old when β is not zero, y and the record, for the completion
       bound

The testbench programs the rings, writes ``ENABLE``, rings the doorbell with
the number of jobs and reads the completions. After a record with a status
other than ``OK`` it writes ``CTRL.RESUME``, so that the rest of the jobs run.
Cases tagged ``resume`` depend on this.

A job with ``ecc`` runs alone. The testbench posts it once every earlier
record has been read, after writing ``ECC_ENTRY`` and then ``ECC_INJECT``,
and posts the next job only after its record. In a case with any such job,
every record is followed by a read of ``ECC_STATUS``, which must count
between the job's ``corrected`` bounds (0 for a job without ``ecc``) and
have bit 16 set exactly for an uncorrectable injection. ``ECC_INJECT``
must read 0 in bits 3:0 after an injected job, and ``ECC_STATUS`` is then
cleared by writing ones.

A case with ``ecc_saturate`` needs ``ecc`` in every job and never clears
``ECC_STATUS``. After each record the testbench takes the job's corrected
reads from the change of ``CNT_ECC_CORR``, which must lie within the job's
``corrected`` bounds, and ``ECC_STATUS[15:0]`` must equal the corrected reads
of the case so far, limited to 0xFFFF. The case fails when its last job
leaves that sum at 0xFFFF or below, because the count then never saturated.

The matrix file holds, for job ``i``, the arrays ``j<i>_data``,
``j<i>_indices``, ``j<i>_indptr`` and ``j<i>_shape`` of the CSR matrix and
``j<i>_x``, ``j<i>_y0``, ``j<i>_alpha`` and ``j<i>_beta``, all in the job's
precision. For a job with a planted error the arrays hold the matrix before
the error was planted.

y dump
~~~~~~

A y dump (``<case>.y.bin`` from the testbench, ``<case>.model.y.bin`` from the
model) holds one record per job in ring order. Each record is a 32-byte
header followed by ``count`` elements of y, little-endian, in the job's
precision. A job whose status is not ``OK`` may dump no elements.

.. list-table::
   :header-rows: 1

   * - Byte
     - Size
     - Field
   * - 0x00
     - 4
     - ``MWY1``
   * - 0x04
     - 4
     - Job index
   * - 0x08
     - 1
     - Status of the record
   * - 0x09
     - 1
     - 1 for binary32, else 0
   * - 0x0C
     - 4
     - ``count``, elements that follow (M, or 0)
   * - 0x10
     - 8
     - y address
   * - 0x18
     - 8
     - Nonzeros multiplied, from the record

Case definitions
----------------

A file in ``dv/tests/cases/`` holds ``{"cases": {<name>: <case>}}``, and a case
name is unique across the files. A case gives ``build``, ``seed``, optional
ring sizes and bases, optional ``tags`` (``throughput``, ``reset``,
``resume``, ``block``, ``sleep``, ``sleep_write``, ``power``, ``counters``,
``attr``, ``enable``, ``order``, ``gate``, ``stall``, ``regress``), an
optional ``reset_reads`` (the read bursts a
``reset`` or ``reset_idle`` run waits for before it asserts ``rst_n``, 4 by
default), optional ``plusargs`` (harness options that the top-level runner
appends to the plain run, after its own) and a
list of ``jobs``. The seed of job ``i`` is
``(seed, i)``, so editing one job leaves the others unchanged. A job with
``repeat`` set to k stands for k copies of itself, each with its own seed.
A case with ``ecc_saturate`` keeps ``ECC_STATUS`` over all of its jobs, as
described with the SECDED checks.

Every case uses one stream format. The block-interleaved jobs of a scenario
are placed in a case of their own, named ``<name>_block`` and tagged
``block``, next to the row-interleaved case ``<name>``. A failure in one
format therefore never hides the result of the other. A case that has only
block-interleaved jobs keeps its name and carries the tag as well.

.. list-table::
   :header-rows: 1

   * - Job key
     - Meaning
   * - ``matrix``
     - Recipe (below)
   * - ``h``, ``w``
     - Tile height and width. The default is the tile entries of the build,
       or M and N rounded up to 32 where that is smaller.
   * - ``prec``, ``fmt``
     - Precision and stream format
   * - ``alpha``, ``beta``
     - A number, a name (``nan``, ``inf``, ``-inf``, ``-0``) or raw bits in
       hex (``0x7FF4000000000001``)
   * - ``y0``
     - ``uniform`` (default), ``positive``, ``nan``, ``big`` (0.75 of the
       largest finite value) or ``tiny`` (uniform in ±1 times a power of two
       within 24 binades of the smallest normal, so that β ⊗ y_old
       underflows for small β)
   * - ``empty_runs``
     - How runs of zero-length rows are written: ``max`` (default, runs of
       up to 16,383), ``none`` (one LENGTH 0 entry each), ``ones`` (runs of
       1) or ``mixed`` (random split)
   * - ``order``
     - ``shuffled`` permutes the nonzeros of every row in the stream
   * - ``fence``, ``irq``, ``reserved_bits``
     - Descriptor flags (``reserved_bits`` fills every reserved bit and
       byte)
   * - ``plant``
     - One error, below
   * - ``inject``
     - Responses to inject: ``kind``, ``resp``, ``target`` (``descriptor``,
       ``value``, ``index``, ``structure``, ``lane_table``, ``tile_table``,
       ``x``, ``y``), ``lane`` and ``element`` (a number, ``middle``,
       ``last`` or a fraction of the target below 1.0). A descriptor
       element is one of its four beats. The kind ``rlast`` (a read that
       ends early with OKAY) takes only the ``descriptor`` target and an
       element below the last, and the job then expects ``READ_ERROR``.
   * - ``expect_status``, ``or_discarded``, ``or_no_record``
     - Override the expected status. Status 255 means that the job gets no
       record because a fatal stop comes first, and ``or_no_record`` also
       accepts that
   * - ``ecc``
     - SECDED injection, below
   * - ``write_detail``
     - Check the record detail of a write error
   * - ``slow_lane``
     - ``lane`` and ``extra``: every read burst of that lane's value stream
       gets ``extra`` more cycles of latency (4,000 by default)
   * - ``hold``
     - A read held past ``TIMEOUT``: ``target`` (``tile_table``, ``x``,
       ``y``, ``value``, ``index`` or ``structure``), ``element`` as for
       ``inject``, ``lane`` (a number or ``busiest``, the lane with the
       most elements of that stream) and ``timeout``, the value to program
   * - ``watch``
     - A transfer of the descriptor read or the write port held for the
       watchdog (one per case): ``transfer`` (below), ``beat`` of the
       descriptor (0 to 3) or ``element`` of y as for ``inject``,
       ``timeout``, the value to program, and ``release``, the cycles the
       transfer is held. Without ``release`` it is held until the fatal stop,
       and this job and every later one expect no record. ``records`` and
       ``consumed`` give the records answered and the descriptors started
       before the stop, when the case fixes them. The keys of the fatal stop
       cases are given under Watchdog.
   * - ``report_double_steps``
     - The packer prints, for the job's tiles, how often a replay that serves
       finish times t and t+1 in one cycle would meet each of its cases (see
       the double step cases under Test cases)

.. list-table::
   :header-rows: 1

   * - Recipe
     - Matrix
   * - ``random``
     - M rows of ``row_nnz`` [low, high] nonzeros at distinct uniform
       columns. With ``"cols": "tile_local"`` row r lies in column tile r mod
       the tile count.
   * - ``pattern``
     - ``groups`` of [rows, low, high] in row order, optional ``col_range``
   * - ``specials``
     - One row per named kind (NaN, infinities, signed zeros, subnormal
       products, overflow in each summation step). Columns 0 to 7 of x hold
       the special x values.
   * - ``throughput_row``
     - 200,000 nonzeros, rows of 8 to 48 at distinct columns uniform over
       one x tile, N = W = H = tile entries
   * - ``throughput_block``
     - One row of 50,000 nonzeros over N = 65,536 columns, other rows of 8
       to 48 in column tile r mod the tile count, W = half the tile entries,
       H = tile entries
   * - ``mixed``
     - Runs of ``rows`` as [class, count] over ``n`` columns in column
       tiles of ``w``. The classes are ``zero``, ``single``, ``block`` (2 to
       8 nonzeros in one column tile), ``blocks`` (9 to 40), ``lanes`` (more
       blocks of eight in one column tile than the build has lanes),
       ``span`` (a nonzero in every column tile), ``empty_run`` and
       ``singles`` (long runs of zero-length or one-nonzero rows),
       ``pair`` (9 to 16 nonzeros in one column tile, a full block and a
       continuation) and ``zeros`` (values of +0 and −0 only). With
       ``weights`` ({class: weight}) in place of ``rows``, each of ``m`` rows
       draws its class, so that rows of every block length start and end
       next to each other. A fraction ``specials`` of the
       values and ``x_specials`` entries of x are replaced by NaN, ±inf,
       ±0, 0.75 of the largest finite value, a value whose square
       overflows, or a value whose products are subnormal.
   * - ``combiner_specials``
     - One row per named kind, each of ``blocks`` blocks of eight, with
       every special at the start of its own block, so that the segments of
       a row on different lanes carry NaN, infinities of either sign, signed
       zeros, subnormal sums or overflowing sums into the combiner. Columns
       0 to 63 of x are +0, 64 to 127 are −0, 128 to 191 are tiny, 192 to
       194 are NaN, +inf and −inf.
   * - ``underflow``
     - Runs of ``rows`` as [class, count] over ``n`` columns, with every x
       entry near the square root of the smallest normal and A chosen for
       the exponent of each product. The classes are ``subnormal`` (1 to 24
       products from two binades below the smallest subnormal up to the
       smallest normal), ``wide`` (9 to 40 such products), ``single`` (one),
       ``straddle`` (2 to 24 products of either sign within a few binades
       of the smallest normal), ``ordinary`` (products near 1) and
       ``empty``.

Planted errors are made only in ways the specification defines, one per job,
and placed in the last tile of the job unless ``tile`` says otherwise, so that
no later tile reads a shifted stream.

.. list-table::
   :header-rows: 1

   * - Plant
     - Change
     - Status
   * - ``column_range``
     - One index set to ``at`` (a number at or beyond the tile width,
       ``width`` or ``last`` for 0xFFFF). With ``lane`` the index is that
       lane's ``nonzero``-th nonzero of the tile in its stream order (0 by
       default), and without it the middle nonzero of the tile's middle
       entry with nonzeros. The packer sets ``expect_unit`` to the lane
       that takes the index and ``expect_detail`` to the tile in walk order.
     - ``COLUMN_RANGE``
   * - ``tile_nnz``
     - Tile table nonzero count of ``lane`` changed by ``delta``, which
       must not take it below zero
     - ``LENGTH_MISMATCH``
   * - ``rows_extra``, ``rows_missing``
     - One row start added at the end of the tile, or the last row removed
     - ``LENGTH_MISMATCH``
   * - ``length_over_width``
     - One entry of LENGTH W + 1 (row format) or 9 (block format), with
       valid indices and matching counts
     - ``LENGTH_MISMATCH``
   * - ``empty_run_zero``
     - Empty run of 0 rows at the start of the tile
     - ``LENGTH_MISMATCH``
   * - ``continuation_row_format``, ``continuation_first``
     - A continuation in a row-format job, or as the first entry of a tile
     - ``LENGTH_MISMATCH``
   * - ``continuation_zero``
     - A continuation of LENGTH 0 right after a row start of fewer than
       eight nonzeros, in a block-format job, so that only its LENGTH breaks
       the continuation rule
     - ``LENGTH_MISMATCH``
   * - ``continuation_pair``
     - Two row starts shorter than a block, each after an entry that is not
       a full block, made continuations with their LENGTHs kept, so the
       dealing does not change. The first is served at finish time t, where
       no lane takes a LENGTH of 1, and the second at t+1 on a lower lane.
       The packer sets ``expect_unit`` to the first one's lane.
     - ``LENGTH_MISMATCH``
   * - ``desc`` with ``field``
     - ``opcode``, ``lanes``, ``m_zero``, ``n_big``, ``h_not_32``,
       ``w_over_tile``, ``w_zero``, ``x_align``, ``tile_table_align``,
       ``y_high``, ``y_end``, ``lane_table_align``, ``lane_table_high``
     - ``DESC_INVALID``

The ``ecc`` key injects one SECDED error through ``ECC_ENTRY`` and
``ECC_INJECT`` before the job is posted. It needs a job of one row tile,
because an x load or a y entry in a later row tile would be a second write
of the entry. The packer picks the entry from the dealt streams and prints it.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``buffer``
     - ``x`` or ``y``
   * - ``double``
     - Flip ``bit0`` and ``bit1`` (uncorrectable) instead of ``bit0`` alone
   * - ``bit0``, ``bit1``
     - Bit positions of the stored word, 0 to 71 for x and 0 to 79 for y
       (72 to 79 are the row tile tag)
   * - ``pick``
     - x: ``one_read`` (a column that exactly one nonzero reads, on
       ``lane`` if given) or ``read`` (the column read most often). y:
       ``two_tiles`` (a row with nonzeros in two or more column tiles and at
       most eight in each) or ``one_tile`` (a row of one to eight nonzeros in
       a job of one column tile), taking the ``index``-th such row.
   * - ``load``
     - x only: the x load whose write the error rides on. Load 1 is
       allowed only when the job uses the buffer halves, and its entry is
       then half the tile entries plus the column within the tile.

A single-bit error must leave y bit-identical and count once per corrected
read. Exactly one nonzero reads a ``one_read`` column, and a ``y`` row with
at most eight nonzeros per tile is one segment, so the flipped y word is read
once, by the read-modify-write of the second tile sum or by the writeback.
Those jobs expect a count of exactly 1. A ``read`` column is read by several
lanes, and requests of one replica in one cycle may share a bank read, so
its count is only bounded by 1 and the number of nonzeros. A double-bit
error expects ``ECC_ERROR``, a count of 0 and the detail entry, plus
2\ :sup:`16` for y.

Reference model
---------------

``dv/model/mw_ref_model.h`` declares the model. ``MwMem`` is a sparse byte
memory that loads an image with ``load_img``. ``mw_ref_run_job(mem,
desc_addr, lanes, tile_entries)`` reads and validates the descriptor and the
lane table, walks the tiles, replays the dealing rule from the tile table
counts and the structure streams, forms every product, applies the summation
order, writes y into ``mem`` and returns an ``MwJobResult`` with the status and
the number of products. It reports ``DESC_INVALID``, ``COLUMN_RANGE`` and
``LENGTH_MISMATCH`` from the data. For ``COLUMN_RANGE`` the result also holds
the record's unit and detail: the lane that took the first index at or beyond
the tile width and that tile's number in walk order. ``READ_ERROR``,
``WRITE_ERROR``, ``ECC_ERROR`` and ``PRIOR_WRITE_ERROR`` come from injection,
which only the testbench knows, so the model returns ``OK`` for those jobs.
When a job fails, y is undefined and the model leaves it partly written.

Arithmetic uses ``double`` and ``float`` with round to nearest even and no
flushing. Every NaN result is replaced by the canonical quiet NaN after each
operation, because the host keeps NaN payloads. You must compile the model
with ``-ffp-contract=off``, so that no fused multiply-add changes a rounding,
and without ``-march=native``.

The model checks a continuation entry more strictly than the packer needs:
it must be in a block-format job, follow a row start or continuation of
LENGTH 8 in global order and have a LENGTH of 1 to 8. LENGTH and column
indices are checked against the width of the tile, which is less than W in
the last column tile when W does not divide N.

``dv/model/mw_ref_main.cpp`` runs every job of a case in ring order on one
memory and writes a y dump::

   mw_ref_main --build small --img case.img --out case.model.y.bin 0x10000 0x10080

With ``--products FILE`` it also lists every product it forms as the job, the
y row, the column of x and the raw bits of the value. ``mw_check.py
--accounting`` compares that list with the CSR matrix of every job the model
completes. With ``--records FILE`` it writes one line per job with the job
index, status, unit and detail in decimal.

Register header
---------------

The testbench and the reference model take every register offset, field,
reset value, code and memory layout from the software header
``sw/include/mw_spmv_regs.h`` and keep no copy of their own, so a header that
disagrees with the RTL fails them. The counter and decoder unit benches take
their counter offsets and structure entry codes from it as well, the counter
bench through SystemVerilog defines that ``dv/packer/mw_header.py --sv``
writes into its build folder. The testbench holds the header's structures to
its offset macros at compile time. The ``registers`` test reads every offset
the header names and expects ``pslverr`` and zero data at every other word of
the 4 KB window. Its register walks expect exactly the bits of the header's
fields to read back, so a field that the header gives too narrow or too wide
fails as well.

The packer is Python and keeps its own constants. ``make model-check`` first
runs ``dv/packer/check_header.py`` (``make header-check``), which evaluates the header's macros and
structures and compares them with the packer's status codes, descriptor,
lane table, tile table and structure entry constants, every 16-bit structure
entry word and the ``ECC_INJECT`` fields. It fails on any difference and on
any header line it cannot read.

The small testbench was run twice with a copy of the header that carried one
wrong value, which no make target does. With ``MW_REG_ECC_ENTRY`` moved to
0x05C, ``registers`` and ``ecc registers`` failed on the ``pslverr`` of their
first read of it, and with ``MW_RING_BASE_LO_MASK`` one bit too narrow
(0xFFFFFFC0), ``registers`` failed on the ``DRING_BASE_LO`` walk.

Result checks
-------------

``mw_check.py`` compares every status with ``expect_status`` and, for a job
with status ``OK``, the product count with ``nnz`` and every element of y. It
accepts two other outcomes, exactly as the testbench does, because the
specification allows them after a write error:

* ``PRIOR_WRITE_ERROR`` for a job whose predecessor's record carries
  ``WRITE_ERROR``
* ``OK`` for a job marked ``or_discarded``, whose y is then checked in full

With ``--run-model`` it also reads the model's records, and for every job
that expects ``COLUMN_RANGE`` and gets it from the model, the model's lane
and tile must equal the packer's ``expect_unit`` and ``expect_detail``. A
record line that does not parse, or such a job without both keys, fails the
case.

The testbench checks the record of a ``COLUMN_RANGE`` job against the same
lane and tile, exactly, along with the tag and flags of every record. Its
cycle count must be above 0 and its nonzero count at most the sum of
``lane_nnz``. The specification does not say how many nonzeros an aborted
job multiplies, so only that bound is checked.

A row is checked by one of the rules below, chosen from its inputs (the row's
values, the x entries it uses, α, and β and y_old when β is not zero).

.. list-table::
   :header-rows: 1

   * - Row
     - Rule
   * - Every input finite, Σ\|terms\| and Σ\|a\ :sub:`ij`·x\ :sub:`j`\| not
       above the largest finite value
     - \|y − ŷ\| ≤ γ\ :sub:`n` Σ\|terms\| + (1 + γ\ :sub:`n`)·c·η
   * - Every input finite, every term exactly 0
     - y is a zero, and where every product is a signed zero its sign is the
       one IEEE 754 gives for any order
   * - Every input finite, Σ\|terms\| or Σ\|a\ :sub:`ij`·x\ :sub:`j`\|
       above the largest finite value
     - If every term has one sign and \|ŷ\|(1 − γ\ :sub:`n`) exceeds the
       largest finite value, y is the infinity of that sign. Otherwise the
       row is counted as exempt.
   * - An input NaN or infinite
     - y has the class (NaN, +inf or −inf) of the exact evaluation in the
       extended reals, with S formed before α is applied. Where the finite
       part of the row (Σ\|a\ :sub:`ij`·x\ :sub:`j`\| over finite pairs,
       scaled by α, or β·y_old) exceeds the largest finite value, an
       overflow can meet the infinities in either order, and a row whose y
       is not finite but of another class is counted as exempt.

The terms are α·a\ :sub:`ij`·x\ :sub:`j` and β·y_old, ŷ is their exact sum, k
is the row length, n = k + 2, γ\ :sub:`n` = nu/(1 − nu) with u = 2\ :sup:`−53`
or 2\ :sup:`−24`, and η is half the smallest subnormal (2\ :sup:`−1075` or
2\ :sup:`−150`). The underflow count c is k·\|α\| + 1 when β is zero and
k·\|α\| + 2 otherwise.

The bound follows the summation order of the interface specification. A
multiplication returns p(1 + δ) + ε for the exact product p, with
\|δ\| ≤ u, \|ε\| ≤ η and at most one of the two nonzero. An addition
returns s(1 + δ) with no ε, because an exact sum below the smallest normal
is a multiple of the smallest subnormal and is therefore representable,
while a larger sum rounds with a relative error of at most u. The slot sums,
the tree, the segment and tile sums and the final addition can therefore
never round in the subnormal range, and only the multiplications are
counted in c. Each of the k products loses up to η, which the writeback
scales by \|α\|. The products α ⊗ S and β ⊗ y_old lose up to η each and are
scaled by nothing after them. A product term passes through at most n
roundings (its product, k − 1 additions, α ⊗ S and the final addition) and
β·y_old through two, which gives γ\ :sub:`n` Σ\|terms\|. The additions after an
ε can enlarge it by no more than the factor 1 + γ\ :sub:`n`.

The SciPy check takes ŷ from SciPy's CSR product in binary64 and widens the
bound by γ\ :sub:`n+1` Σ\|terms\| + (1 + γ\ :sub:`n+1`)·c·2\ :sup:`−1075` for
SciPy's own rounding. Its underflow parts are formed with ``ldexp`` and
rounded up, because 2\ :sup:`−1075` by itself rounds to zero in binary64. The
exact check takes ŷ and Σ\|terms\| as ``fractions.Fraction`` and applies the
bound as written. It runs on every job with at most 5,000 nonzeros
(``--exact-limit``). The checks print, per job, how many rows each rule
covered and the largest error as a fraction of the SciPy bound and of the
exact bound. Where a binary64 job's error comes from underflow, the SciPy
figure is low because SciPy rounds the products as the engine does, and the
exact figure shows whether the bound is tight. The directed cases contain no
exempt rows, whereas the random regression draws values that overflow and
can have some.

Test cases
----------

Every case below exists for both builds (``small_<name>`` and
``large_<name>``) unless the table gives one build. The block-interleaved
jobs of a row are in ``<name>_block``. The requirement column refers to the
requirements' corner cases, invariants and targets, and the finding column
to the design review.

.. list-table::
   :header-rows: 1
   :widths: 22 48 18 12

   * - Case
     - Covers
     - Requirement
     - Finding
   * - ``small_row_one_tile``
     - One tile, rows of 0 to 12 nonzeros
     - Accuracy
     -
   * - ``small_gate_top``
     - One 16 by 16 binary64 job with 43 nonzeros in one tile, α 1.5 and
       β 0.5, small enough for the gate-level bench (tag ``gate``)
     - Sign-off
     -
   * - ``tiles``
     - M = 1,000 by N = 777 over several row and column tiles with a narrow
       last tile, both formats and precisions, shuffled stream order
     - Accuracy, each nonzero once
     - R4
   * - ``random_rows``
     - Rows of 8 to 48 nonzeros, both formats and precisions
     - Accuracy
     -
   * - ``zero_single_rows``
     - Zero-length rows mixed with single-nonzero rows, every empty-run
       policy
     - Corner case
     - R3
   * - ``back_to_back_single``
     - Long runs of one-nonzero rows, then rows of 9 that cut into blocks
     - Row accumulator rate
     -
   * - ``wide_row``
     - A row spanning every column and several column tiles, dealt over all
       lanes in the block format
     - Corner case
     -
   * - ``empty_runs``
     - Empty runs at the start and end of a tile and of a lane, a whole row
       tile of empty rows and runs of 1, with runs of 16,383 in the large
       build
     - Corner case
     - R3
   * - ``tile_local_rows``
     - Rows whose nonzeros lie in one column tile, so that many rows are
       empty in the last column tile
     - Each nonzero once
     - R4
   * - ``long_row_empty_tile``
     - A long row as its lane's last entry of tile 0 and an empty last
       column tile
     - Each nonzero once
     - S1
   * - ``ping_pong``
     - W at most half the tile entries with several column tiles
     - Accuracy
     - R9
   * - ``narrow_columns``
     - 16 to 32 column tiles of 64 to 128 columns over three to five row
       tiles, so that x loads alternate halves many times and across row
       tiles, both formats and precisions
     - Accuracy
     - R9
   * - ``half_width``
     - W of exactly half the tile entries, four column tiles and three row
       tiles, row format. Its record gives the cycles with overlapped x
       loads.
     - Accuracy
     - R9
   * - ``ring``
     - Three jobs of mixed precision per format with a three-slot completion
       ring, so that ``CRING_WR`` wraps, and mixed ``FENCE`` and ``IRQ``
       flags, for a testbench that advances ``CRING_RD`` slowly
     - Command processor
     - R10
   * - ``high_address``
     - Rings and data above 2\ :sup:`32`, every reserved bit set
     - Command processor
     -
   * - ``specials``
     - NaN with payloads, signalling NaN, infinities, inf − inf, 0 × inf,
       signed zero products, subnormal products, overflow in the product,
       slot, tree, tile sum and S steps, β = 0 and −0
     - Corner case
     -
   * - ``small_scale_steps``
     - Overflow in α ⊗ S, in β ⊗ y_old and in the final sum
     - Corner case
     -
   * - ``underflow``
     - Products below and around the smallest normal in rows of 1 to 40
       nonzeros over several row and column tiles, \|α\| of 2\ :sup:`20`,
       1.5·2\ :sup:`20` and 2\ :sup:`−20`, and \|β\| of 2\ :sup:`20`,
       2\ :sup:`−20` and 1.5·2\ :sup:`−20` with y0 ``tiny``, so that
       β ⊗ y_old underflows, in both precisions. The worst error of every
       job is near its bound, so a bound that is too loose is seen.
     - Accuracy, subnormal products
     -
   * - ``alpha_beta``
     - β = +0 and −0 with y0 all NaN, α = ±inf, NaN, −0 and subnormal,
       β = NaN and −inf
     - Corner case
     -
   * - ``column_range_w``, ``column_range_first_tile``
     - Index equal to W, or 0xFFFF in the first tile, after an OK job of
       the same format
     - Corner case, no stray write
     - R1
   * - ``column_range_narrow_tile``
     - Index equal to the width of a narrow last tile but below W
     - Corner case
     -
   * - ``column_range_second_tile``
     - M = 32 by N = 39 with H = W = 32, so two column tiles, the second 7
       wide. Lane 2's first nonzero in tile 1 is set to 7. The rows hold 1
       to 3 nonzeros (small) or 4 to 12 (large).
     - Error status
     -
   * - ``column_range_row_tile``
     - M = 96 by N = 32 with H = W = 32, so three row tiles of one column
       tile each. Lane 1's first nonzero in tile 2 is set to 32. The rows
       hold 1 to 3 nonzeros (small) or 4 to 12 (large).
     - Error status
     -
   * - ``nnz_count_high``, ``nnz_count_low``, ``rows_extra``,
       ``rows_missing``, ``length_over_width``, ``length_over_block``,
       ``empty_run_zero``, ``continuation_row_format``,
       ``continuation_first``
     - One length error each, after an OK job of the same format. Where
       the two formats differ, the OK job is in ``<name>`` and the error in
       ``<name>_block``.
     - Corner case, no stray write
     - R1
   * - ``desc_invalid``
     - Thirteen invalid descriptors, resumed after each, then a valid one
     - Command processor
     -
   * - ``rresp_value``, ``rresp_index``, ``rresp_structure``,
       ``rresp_tables``, ``rresp_x``
     - SLVERR or DECERR on a read in mid-job
     - SLVERR on a read
     -
   * - ``rresp_y_old``
     - SLVERR on a y_old beat
     - SLVERR on a read
     - R7
   * - ``rlast_descriptor_first``, ``rlast_descriptor_third``
     - A descriptor read that ends with RLAST and OKAY after its first or
       third beat, between an OK job and a job that must not start while
       the ring is halted and must complete after ``RESUME``. The record
       must carry ``READ_ERROR``, the posted tag, unit 0, the ring entry
       as detail and no cycles or nonzeros.
     - Error status, command processor
     -
   * - ``bresp_y``
     - Write error on the first, middle and last y burst
     - Error status
     -
   * - ``rresp_next_job``
     - Read error on job k+1's lane table while job k writes back. Job k is
       block-interleaved, so the read error runs without a predecessor in
       ``rresp_next_job`` and job k alone in ``rresp_next_job_block``.
     - Error ownership
     - R6
   * - ``bresp_last_write``
     - Write error on job k's last burst, after which job k+1 reports
       ``PRIOR_WRITE_ERROR`` or never starts
     - Error ownership
     - R6
   * - ``resume_after_error``
     - Jobs after a failed one, run after ``RESUME``
     - Command processor
     - S5
   * - ``stall_value``
     - A value-stream read in mid-job of the second of three jobs, answered
       with SLVERR in the plain run. The recovery runs below drop it, hold it
       or rewrite the next descriptor after it.
     - Error status, command processor
     -
   * - ``reset_traffic``
     - Jobs of both formats for the testbench to interrupt with ``rst_n`` in
       mid-traffic, resetting the memory model with the engine, then to run
       again in full with an APB access in the first cycle after reset
     - Reset
     - S4
   * - ``wide_row_among_short``
     - Rows spanning every column and three or more column tiles, dealt
       over every lane in the block format, between runs of zero-length and
       one-nonzero rows written as single entries or mixed empty runs
     - Corner case
     -
   * - ``combiner_specials``
     - NaN, +inf and −inf, inf − inf, signed zero and subnormal segment
       sums, and sums that overflow, each in a block of its own, so that in
       the block format they meet in the combiner from different lanes of
       one row, in both precisions
     - Corner case
     -
   * - ``long_rows_error``
     - Rows of 40 to 200 nonzeros over three column tiles, so that the
       combiner holds partial sums when the job fails. SLVERR on a
       value-stream read in mid-job, an index equal to W in the middle tile
       and a lane count one high in the last tile, each after an OK job and
       followed by one
     - Corner case, no stray write
     - R1
   * - ``reset_long_rows``
     - Rows of 60 to 250 nonzeros, reset once 60 read bursts have issued
       and again once y writes are in flight
     - Reset
     - S4
   * - ``lagging_lane``
     - A row over every column, then 600 (small) or 900 (large) rows of 9
       to 40 nonzeros, with 6,000 more cycles of latency on one lane's value
       reads. The row format deals the whole wide row to that lane, and in
       the block format the lane's segments of the wide row finish long after
       hundreds of later rows on the other lanes.
     - Corner case
     -
   * - ``secded_x``
     - Single-bit x errors on a column one nonzero reads (count 1) and on
       one several lanes read, double-bit errors on a column read only by
       lane 0 and one read only by the last lane, each followed by a good
       job after ``RESUME``, in both precisions
     - SECDED
     - R7
   * - ``secded_y``
     - Single-bit and double-bit y errors on a row with nonzeros in two
       column tiles (read by the read-modify-write) and on a row of a job of
       one column tile (read by the writeback), in both precisions
     - SECDED
     - R7
   * - ``secded_y_tag``
     - Single flips of y tag bits on a row read by the read-modify-write
       and on a row read only by the writeback, and double flips within the
       tag and across the tag and the check or value bits, each double
       followed by a good job after ``RESUME``, in both precisions. The
       block-format case exists in the small build only.
     - SECDED of the y tag
     - R7
   * - ``secded_x_halves``
     - Single-bit and double-bit x errors riding on the second x load of a
       job that uses the buffer halves, so the entry is half the tile
       entries plus the column
     - SECDED, x buffer entries
     - R7, R9
   * - ``bresp_detail``
     - SLVERR on a middle and on the last y burst, and on two bursts of one
       job, with the record detail equal to the address of the first
       failing burst. Every job after the first has ``FENCE``.
     - Error status
     - R6
   * - ``sleep_narrow``
     - Tiles with W and H well below the tile entries, over several row
       tiles, and a job of two column tiles with W above half the tile
       entries and a narrow last tile, both precisions
     - Bank sleep
     -
   * - ``sleep_halves``
     - W at most half the tile entries (one job at exactly half) with three
       to six column tiles and several row tiles, so that x loads land in
       a half whose macros sleep and the half of a row tile's first load
       alternates
     - Bank sleep, x buffer entries
     - R9
   * - ``sleep_write`` (small build only)
     - One job of six column tiles 256 entries wide and four row tiles, for
       the writes of ``SLEEP_EN`` outside a job start
     - Bank sleep
     -
   * - ``power_idle``
     - Two small jobs for the Q-channel and reset runs while idle (row
       format only)
     - Q-channel, reset
     - S4
   * - ``counters``
     - Eight jobs: one over several tiles with β nonzero, single-bit errors
       on a column one nonzero reads, on a y row read by the
       read-modify-write, on the second x load of a job with buffer halves
       and on the column read most often, double-bit x and y errors, and a
       last job after ``CNT_CLEAR``
     - Counters, SECDED
     - R7
   * - ``attr_race``
     - Two jobs over several row and column tiles, for the ``attr`` run, in
       which an ``AXI_ATTR`` write meets the acceptance of the first y burst
       and, in a second run, of a read burst of the last read port
     - AXI attributes
     -
   * - ``enable_clear``
     - Three jobs, the first over 16 (small) or 12 (large) tiles, for the
       ``enable`` and ``enable_fetch`` runs, which clear ``ENABLE`` while the
       first job runs and the second job's descriptor is fetched or its read
       is in flight
     - Command processor
     -
   * - ``order_last_burst``
     - Two jobs posted together, with the AW of the first job's last y burst
       held for 300 cycles, for the ``order`` run
     - Command processor
     -
   * - ``throughput_row``, ``throughput_row_beta_zero``
     - Row-interleaved throughput matrix, binary64, α = 1.5 with β = 0.5,
       and the same matrix with β = 0, so that y_old is not read
     - 85% of peak
     - R1, R2, R5, R12
   * - ``throughput_block``
     - Block-interleaved throughput matrix
     - 80% of peak
     - R3, R13

``column_range_narrow_tile`` expects ``COLUMN_RANGE`` because the
specification bounds the index by the tile width, and the tile (r, c) covers
only the columns below N.

``column_range_second_tile`` and ``column_range_row_tile`` check that the
record names the tile of the faulting index while the same lane's end of the
previous tile still waits for x data. The planted job follows an OK job of
the same shape, because as the first job after reset it does not reach that
state. The case runs with a memory latency of 1 cycle and no backpressure
(``"plusargs": ["+latency=fixed", "+fixed=1", "+bp=0"]``). The large build's
rows are longer so that each of its 16 lanes has about as many nonzeros in
the tile before the error as a lane of the small build. Whether the lane still waits for x
at that point depends on the timing of the run, so another seed or shape, or
a change of the RTL's timing, can leave the case without that state.

The memory model checks the cache, protection and QoS values of every burst
as it is accepted, against ``AXI_ATTR`` as written over APB. A burst whose
valid rises in the cycle after the access phase of an ``AXI_ATTR`` write can
carry the old or the new values, and a burst whose valid rises later must
carry the new ones. A burst presented in the cycle after the one before it
was accepted counts as a rise. The bound checkers hold each manager to the
cycle in which it loads a burst. ``a_attr`` of ``mw_wr_mgr_chk`` compares
every y write burst, and ``a_attr`` of ``mw_rd_mgr_axi_chk`` every read
burst, with ``axi_attr`` of the cycle before its valid rises. Record writes
are checked by the memory model only.

The ``attr`` run of ``attr_race`` makes that race on purpose. The testbench
holds ``awready`` low from the start, so that the first y burst of job 0
waits. After 100 cycles it writes new values to every field of
``AXI_ATTR`` with the access phase in cycle c, and raises ``awready`` in
cycle c only. The waiting burst is accepted in cycle c, and the run fails
unless the next y burst is presented in cycle c+1 with either the old or
the new values. A second run does the same with ``arready`` of the last read
port, held once that port has taken 16 bursts. A port held from the start
can have its stream requests held behind the first x load, and then no
burst is loaded behind the waiting one. Each run then completes both jobs
with every check of a plain run, reads the new value back from ``AXI_ATTR``
and fails unless the write port and every read port issued at least one
burst that only the new value allows.

The cases below check the behaviour that the decoder's double step, the
combiner's resize and a second x load in flight must keep (design review
rows T24 to T43).

.. list-table::
   :header-rows: 1
   :widths: 22 48 18 12

   * - Case
     - Covers
     - Requirement
     - Finding
   * - ``double_step_block``
     - ``mixed`` rows drawn by weight (zero-length, one nonzero, 2 to 8, 9 to
       16 and 9 to 40 nonzeros, rows over every lane and over every column
       tile) with empty runs mixed, one per row and as long as possible, in
       one job of one column tile, one of several column tiles and one of
       several row tiles, in both precisions
     - Corner case, each nonzero once
     - T24, T31 to T35, T43
   * - ``double_step_slow_block``
     - The same rows with 6,000 more cycles of latency on the value reads of
       lane 0 and of the last lane, so that rows dealt later reach the y
       buffer before that lane's segments
     - Each nonzero once
     - T24
   * - ``double_step_errors_block``
     - Two broken continuations in one double step, the one served at t+1
       on a lower lane than the one served at t, in the only tile and in the
       second of four, then a good job after ``RESUME``. The record must name
       the lane served at t.
     - Corner case, no stray write
     - T28, T36
   * - ``many_rows_block``
     - Rows of 0 to 8 nonzeros at the combiner's full row rate over one and
       several column tiles, one job with a slow lane
     - Corner case
     - T27, T37
   * - ``narrow_tiles_sleep``
     - Column tiles of 32, 64 and 96 entries over one to eight row tiles,
       so that up to 32 x loads per row tile alternate halves, run with
       ``SLEEP_EN`` clear and set
     - Bank sleep, x buffer entries
     - T38, T39
   * - ``narrow_tiles_reset``
     - Column tiles of 32 and 64 entries, reset once 40 read bursts have
       issued and again once y writes are in flight, with the Q-channel runs
     - Reset
     - T42
   * - ``xload_rresp``
     - SLVERR on the second x load and DECERR on the fourth, each followed
       by a clean job with halves after ``RESUME``
     - SLVERR on a read
     - T40, T42
   * - ``xload_secded``
     - A double-bit x error in the second load of a job with halves, a good
       job after ``RESUME``, then a single-bit error in the second load read
       by one nonzero
     - SECDED
     - T41, T43

With ``report_double_steps`` the packer replays each tile's dealing with
finish times and counts, over the cycles that would serve two finish times,
the lanes served at t+1 that are numbered below a lane served at t, the
continuations among them, the nonzero entries among them that lie below a
nonzero lane of t (the row marks of T24), the zero-length entries served at
t+1, the lanes that leave and the tile ends. Every double step case prints
nonzero counts for each in at least one job of each build. The
``desc_invalid`` cases also check that a job that fails validation, its lane
table included, reads none of its x or y (T25).

Error recovery
~~~~~~~~~~~~~~

Cases tagged ``stall`` get three more runs in the CI suite, each a harness
mode that reuses the address of the case's injected read error. The
``lost`` and ``delay`` runs remove the injection and program ``TIMEOUT`` to
2,000 cycles (``+timeout``).

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
     - Expected
   * - ``lost``
     - The memory model accepts the burst and never returns its data.
     - No record for the job and no change to its slot, no write outside its
       y rows, ``STATUS.FATAL`` set, ``FATAL_TAG`` equal to its tag,
       ``FATAL_STATUS`` equal to ``TIMEOUT`` and ``irq`` high with
       ``IRQ_STATUS.FATAL``. After a reset of the engine and the memory
       model, an APB access in the first cycle and a full run of the case
       with every y checked.
   * - ``delay``
     - The data are held for more than ``TIMEOUT`` cycles, until
       ``STATUS.HALTED`` is set, then delivered. If ``HALTED`` is still clear
       1.5 ``TIMEOUT`` after the last AXI handshake, the data are delivered
       anyway so that the record can be checked, and the run fails.
     - ``STATUS.HALTED`` set before the data arrive, a record with status
       ``TIMEOUT``, ``IRQ_STATUS.ERROR``, and after ``RESUME`` the third
       job with correct y.
   * - ``rewrite``
     - The SLVERR halts the ring. Before ``RESUME`` the testbench rewrites
       the next descriptor with a new tag, a doubled α and y moved to free
       memory 8 MiB above the packed y, with y_old copied there.
     - The new tag in the record, y equal to the reference model run on the
       rewritten descriptor, and the packed y region left unchanged.

Ring control and job order
~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/tests/cases/enable.json`` (tag ``enable``) and
``dv/tests/cases/order.json`` (tag ``order``) check two rules of Operation in
the interface specification: what clearing ``ENABLE`` does to a descriptor
fetched ahead, and when a job's reads may begin. Each run also makes every
check of a plain run on the records and on y.

The testbench tells the reads of one job apart by address. The packer places
a job's lane table, tile table, streams, x and y in that order in the job's
own region, and the testbench checks that order, so a read that overlaps the
range from the lane table to the end of y belongs to that job. Descriptor
reads are those in the ring. A read counts from the cycle in which its
``arvalid`` rises, which includes a new address presented right after the
handshake of the one before.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
     - Expected
   * - ``enable``
     - The three jobs are posted at once. ``ENABLE`` is cleared 64 cycles
       after job 1's descriptor has been read to its last beat, while job 0
       runs. 2,000 cycles after job 0's record has been read, the testbench
       rewrites descriptor 1 as in ``rewrite`` (new tag, doubled α, y moved
       with y_old copied) and sets ``ENABLE`` again.
     - Job 0 completes with its record while ``ENABLE`` is clear. Until
       ``ENABLE`` is set, no read of job 1 and no descriptor read rises from
       the second cycle after the write's access phase, and ``DRING_CONS``
       reads 1. After it, entry 1 is read again before any read of job 1,
       the record carries the new tag, y at the new address equals the
       reference model run on the rewritten descriptor, the packed y region
       is unchanged, and job 2 completes.
   * - ``enable_fetch``
     - As ``enable``, but the memory model holds the data of job 1's
       descriptor read from its acceptance. ``ENABLE`` is cleared 100 cycles
       after that, and the data are released 100 cycles after the write.
     - No beat of the read arrives before the write, and the read completes
       with all four beats. The rest is as for ``enable``.
   * - ``order``
     - Job 0's watch holds the AW of its last y burst for 300 cycles
       (``y_address``, ``element`` ``last``, ``release`` 300, ``TIMEOUT``
       2,000), and job 1 is posted with job 0, so its descriptor is fetched
       ahead.
     - Job 1's first read (lane table, tile table, stream, x or y_old) rises
       no earlier than the cycle in which the held address is presented and
       no later than its release, so before it is accepted. No y burst of
       job 0 follows the held one. y and the records are checked as in any
       run.

A descriptor already offered to the datapath when the ``ENABLE`` write takes
effect still starts, so the write races with the hand-off from job 0 to
job 1. The ``enable`` and ``enable_fetch`` runs avoid that race and do not
test it. Each fails unless job 0's last y burst address, which hands the
datapath on, is presented at least 1,000 cycles after the write. Neither run
dumps y for the SciPy check, because the rewritten job is not the packed one.
The ``order`` cases hold their AW through the watch keys below but are not
tagged ``watch``.

Watchdog
~~~~~~~~

The cases in ``dv/tests/cases/watchdog.json`` (tag ``watch``) hold one
transfer of the descriptor read or of the write port in the memory model.
The ``transfer`` key of the job's ``watch`` names it.

.. list-table::
   :header-rows: 1

   * - ``transfer``
     - Held
   * - ``descriptor_address``
     - The AR of the job's descriptor is never accepted (``arready`` low
       while it is offered)
   * - ``descriptor_data``
     - The descriptor's beat ``beat`` and the beats after it are not
       returned
   * - ``record_address``
     - The AW of the job's record is never accepted
   * - ``record_data``
     - The W beat of the job's record is never accepted
   * - ``record_response``
     - The B of the job's record is not returned
   * - ``y_response``
     - The B of the y burst that holds ``element`` is not returned
   * - ``y_address``
     - The AW of the y burst that holds ``element`` is not accepted. It
       needs a ``release``, because a y burst taken after a stop would count
       as a write after it.
   * - ``record_error``
     - Nothing is held. The B of the job's record returns SLVERR.

The memory model sees the valid outputs before it drives the ready inputs of
a cycle, so it can refuse exactly the named address or data transfer.
Because responses and read data return in order, a held B also holds every
later response, and held descriptor data hold every later burst of port 0.
Every case of ``watchdog.json`` runs with ``TIMEOUT`` at 2,000 cycles, except
``watch_desc_no_timeout`` (0) and the ``record_error`` cases, which leave
``TIMEOUT`` at its reset value. The cases of ``fatal_stop.json`` and
``fatal_rules.json`` below use 2,000 cycles as well, except the
``*_timeout_one`` cases (1), the ``watch_race_*``, ``fatal_race_*``,
``fatal_resume_ahead`` and ``fatal_resume_qreq`` cases (4,000) and the
``record_error`` cases (reset value).

.. list-table::
   :header-rows: 1

   * - Case
     - Covers
   * - ``watch_desc_address``, ``watch_desc_first_beat``,
       ``watch_desc_later_beat``
     - The first job's descriptor read, with no job in the datapath
       (``SOURCE`` 1, ``FATAL_TAG`` 0)
   * - ``watch_desc_address_ahead``, ``watch_desc_first_beat_ahead``,
       ``watch_desc_later_beat_ahead``
     - The second descriptor, fetched while a long first job runs, which
       then gets no record (``FATAL_TAG`` 1, ``DRING_CONS`` 1)
   * - ``watch_record_address``, ``watch_record_data``,
       ``watch_record_response``, ``watch_y_response``
     - The record or a y response of the only job (``SOURCE`` 2,
       ``FATAL_TAG`` the job's tag)
   * - ``watch_record_address_next``, ``watch_record_data_next``,
       ``watch_record_response_next``, ``watch_y_response_next``
     - The record or the last y response of the second of three jobs while
       the third runs, so that the oldest write names the second job
       (``DRING_CONS`` 3, one record)
   * - ``watch_record_error``, ``watch_record_error_next``
     - An error response to the record of the only job, and to the record of
       the second of three jobs while the third runs (``FATAL_STATUS``
       0x203, ``FATAL_TAG`` the record's tag). ``CRING_WR`` does not count
       the failed record.
   * - ``watch_desc_slow``, ``watch_record_slow``
     - A descriptor read and a record response held for 1,000 cycles, under
       ``TIMEOUT``. Both jobs complete and y is compared as usual.
   * - ``watch_desc_no_timeout``
     - ``TIMEOUT`` 0 and a descriptor read held for 6,000 cycles, three
       times the other cases' ``TIMEOUT``, with no fatal stop. The job
       completes once the read is released.

In a case held until the fatal stop, the testbench expects ``irq`` to rise
with ``IRQ_STATUS.FATAL`` (see Detection and interrupt timing, which
``record_error`` skips) and then checks the following:

* ``STATUS`` has ``BUSY`` and ``FATAL`` set, ``FATAL_STATUS`` is
  ``SOURCE`` << 8 | ``TIMEOUT``, ``FATAL_TAG`` is the ring index or the tag,
  ``CRING_WR`` counts the record responses seen on the bus, and
  ``DRING_CONS`` is the held descriptor's index or, for a write, lies between
  the held job's successor and the last descriptor posted.
* A quiescence request is denied and ``qactive`` stays high.
* The held transfer is then released and must complete, with every
  outstanding burst, within 20,000 cycles, ``bready`` high throughout.
  ``TIMEOUT`` cycles later (2,000 at least), no ``arvalid`` or ``awvalid``
  has risen at or after the ``irq`` rise, no record and no y burst has been
  written, ``IRQ_STATUS`` and ``irq`` stay clear, and ``STATUS``, the fatal
  registers, the ring indices, ``ECC_STATUS`` and every counter, the lane
  counters of every lane included, read as they did at the stop.

The cases in ``dv/tests/cases/fatal_stop.json`` (tag ``watch`` as well) use
the same held transfers with the further keys of the job's ``watch`` below.

.. list-table::
   :header-rows: 1

   * - Key
     - Effect
   * - ``edge``
     - The held descriptor beat or record response is released so that its
       handshake falls exactly ``TIMEOUT`` − 1 cycles after the last event of
       its watch, and it is presented without a backpressure gap. The run
       must end with no fatal stop, and it fails when the handshake lands on
       any other cycle.
   * - ``timeout_write``
     - ``after`` and ``value``: ``TIMEOUT`` is written with ``value``
       ``after`` cycles into the hold. The hold must still be in place when
       the write completes.
   * - ``after_stop``
     - After the stop the testbench clears ``CTRL.ENABLE`` and sets it again
       with ``CTRL.RESUME``. It then writes a doorbell, an x injection into
       ``ECC_INJECT``, ``TIMEOUT`` 64 and ones to ``IRQ_STATUS``, and keeps
       the transfer held for 256 more cycles, four times the new
       ``TIMEOUT``, before it is released. Besides the usual checks,
       ``CTRL`` must read ``ENABLE`` alone, and ``DRING_PROD``,
       ``ECC_INJECT`` and ``TIMEOUT`` must read the written values. After a
       final ``CTRL.CNT_CLEAR`` every counter must read 0, at once and 500
       cycles later, and the other held registers must not change.
   * - ``reset``
     - After the stop checks, the engine and the memory model are reset for
       5 cycles. The first access and the reset values are checked as after
       any reset, and every job of the case runs again with nothing held,
       each expecting its modelled status.
   * - ``qreq``
     - ``qreq_n`` falls this many cycles from ``TIMEOUT`` after the watch's
       last event and stays low through the stop. It must be denied and
       never accepted, and ``qdeny`` must stay high until ``qreq_n`` rises.
   * - ``post_after_y``, ``record_error_at``
     - The job is posted only when the job before it issues its first y
       burst, so that its descriptor read overlaps that job's record. The
       record answers SLVERR, kept back until its B handshake falls
       ``record_error_at`` cycles from ``TIMEOUT`` after the last event of
       read port 0. These cases run without backpressure, and each fails
       when the handshake lands on any other cycle.
   * - ``post_after_y``, ``meet_at``
     - The job is posted as above. Once read port 0 holds nothing but the
       held descriptor burst and its data are due, the memory model stops
       the AR channel of port 0 and every handshake of the write port. 50
       cycles later it lets AW, W and B through for one cycle, and
       ``meet_at`` cycles after that cycle it returns one descriptor beat,
       so that the two watches' last events lie ``meet_at`` cycles apart.
       These cases run without backpressure, and each fails when either
       event is missing or another event of port 0 or the write port
       follows it. y bursts that were already offered at the stop complete
       after it, so only the rise of a new ``awvalid`` counts against them.

.. list-table::
   :header-rows: 1

   * - Case
     - Covers
   * - ``watch_desc_timeout_one``, ``watch_desc_address_timeout_one``
     - ``TIMEOUT`` 1 with the first descriptor's data or address held. The
       stop must fall in the usual window.
   * - ``watch_desc_edge``, ``watch_record_edge``
     - The fourth beat of the first descriptor and the record response of
       the only job complete one cycle before their watch reaches
       ``TIMEOUT``, with no stop
   * - ``watch_desc_timeout_zero``, ``watch_record_timeout_zero``
     - ``TIMEOUT`` written to 0 1,000 cycles into a 6,000-cycle hold, after
       which no watch runs and both runs complete with no stop
   * - ``watch_desc_after_stop``, ``watch_record_after_stop``
     - The writes of ``after_stop`` at a descriptor watch stop with no job
       running, and at a write port watch stop on the second of three jobs
       while the third runs
   * - ``watch_desc_reset``, ``watch_y_reset``
     - A reset after a descriptor watch stop taken while a long job runs, and
       after a write port watch stop on a y response, each followed by a
       full run of the case
   * - ``watch_desc_qreq``, ``watch_record_qreq``
     - A quiescence request that falls one cycle before the watch reaches
       ``TIMEOUT``, so that its answer meets the stop
   * - ``watch_race_three_before``, ``watch_race_one_before``,
       ``watch_race_same``, ``watch_race_one_after``,
       ``watch_race_three_after``
     - A record error response at −3, −1, 0, +1 and +3 cycles from the
       second descriptor's watch reaching ``TIMEOUT`` (4,000 cycles)
   * - ``watch_meet_desc_first``, ``watch_meet_same``,
       ``watch_meet_write_first``
     - The descriptor watch's last event one cycle before, in the same cycle
       as, and one cycle after the write port watch's. ``irq`` must rise
       ``TIMEOUT`` + 3 cycles after the earlier event. The earlier watch
       names the stop, and in the same cycle the write port watch does
       (``FATAL_STATUS`` 0x207 and the first job's tag, or 0x107 and
       ``FATAL_TAG`` 1).

A raced record error answered 3 or more cycles before the watch reaches
``TIMEOUT`` must be the cause (``FATAL_STATUS`` 0x203, ``FATAL_TAG`` the
first job's tag, ``irq`` within the 4 cycles of an injected error response),
because its ``irq`` is then due before the watch's own. One answered 3 or
more cycles after that point comes after the stop, so the descriptor watch
must be the cause (``FATAL_STATUS`` 0x107, ``FATAL_TAG`` 1) and the late
error must change no register. In between, either cause is accepted, but
``FATAL_STATUS`` and ``FATAL_TAG`` must both belong to it and must not change
afterwards. In every outcome ``CRING_WR`` stays 0.

The cases in ``dv/tests/cases/fatal_rules.json`` (tag ``watch`` as well)
check the rules of the Fatal stop and Watchdog sections of the interface
specification to the cycle. A watch reaches ``TIMEOUT`` in the cycle before
``STATUS.FATAL`` reads 1, which is ``TIMEOUT`` + 1 cycles after its last event,
and ``irq`` rises one cycle after ``STATUS.FATAL``. The cases use the keys
below besides those of the fatal stop cases.

.. list-table::
   :header-rows: 1

   * - Key
     - Effect
   * - ``timeout_write`` with no ``release``
     - The value written lies at or below the watch's count, so the watch
       reaches ``TIMEOUT`` in the cycle after the write completes. ``STATUS``
       is read right after the write, in its second cycle, and must show
       ``FATAL``, and ``irq`` must rise three cycles after the write. With
       ``below_count`` in place of ``value``, the value is the watch's count in
       the cycle after the write less ``below_count``. The case fails when the
       write or the read completes on another cycle than planned, or when the
       watch's last event moves.
   * - ``late_event``
     - The held descriptor beat or y response is released so that its
       handshake falls in the cycle in which the watch reaches ``TIMEOUT``,
       and it is presented without a backpressure gap. The stop must still
       come, with ``irq`` ``TIMEOUT`` + 3 cycles after the watch's last event
       before that handshake.
   * - ``release`` with ``record_error``
     - The SLVERR response to the record is kept back for ``release`` cycles
       after its address handshake and presented in the next cycle.
       ``IRQ_STATUS`` is read three and five cycles after the B handshake and
       must read ``FATAL`` alone.
   * - ``error_cycle``
     - With the response above, ``STATUS`` is also read one cycle before and
       one cycle after the B handshake. ``FATAL`` must read 0 in both, and
       ``irq`` must rise three cycles after the handshake.
   * - ``record_error_exact``
     - The raced cause of ``record_error_at`` is judged to the cycle. A record
       error response before the cycle in which the descriptor watch reaches
       ``TIMEOUT`` (``record_error_at`` 0 or less) must be the cause, with
       ``irq`` three cycles after its handshake, and one in that cycle or
       later must leave the stop to the watch.
   * - ``resume_halted``
     - Once ``STATUS`` reads ``HALTED`` and ``BUSY`` with the transfer held,
       ``RESUME`` is written, and ``STATUS`` read right after must still show
       both. At the stop ``STATUS`` must show ``HALTED``. Every register is
       read before the release, ``STATUS`` is read back to back through the
       drain and for 2,000 cycles after the last outstanding burst, and every
       register must then read as before the release. The testbench's own
       resume after an error record is left out.
   * - ``resume_qreq``
     - With ``resume_halted``, the testbench waits for ``HALTED`` with
       ``BUSY`` clear instead, then drops ``qreq_n`` and writes ``RESUME`` once
       the request is denied, so that the resume waits for the request. The
       request stays up until the stop checks withdraw it, and ``STATUS`` is
       read 16 cycles after the withdrawal.
   * - ``ring_sizes``
     - After the stop, ``ENABLE`` is cleared and both ring sizes are written
       with their values. ``DRING_CONS``, ``DRING_PROD``, ``CRING_WR`` and
       ``CRING_RD`` must then read 0. ``ENABLE`` is set again and
       ``DRING_PROD`` written with 2, and no ``arvalid`` may rise. The held
       registers are read again as the reference for the release.

.. list-table::
   :header-rows: 1

   * - Case
     - Covers
   * - ``fatal_resume_halted``
     - A planted ``COLUMN_RANGE`` halts the ring while the job's first y
       response is held, ``RESUME`` waits for the job's record, and the write
       port watch stops the engine (``FATAL_STATUS`` 0x207)
   * - ``fatal_resume_ahead``
     - The last y write of job 0 is answered with SLVERR 1,500 cycles late
       (``+bresp_hold=1500``), so job 1 is aborted with
       ``PRIOR_WRITE_ERROR`` while it runs and job 0's record is answered.
       ``RESUME`` waits for job 1, and the descriptor watch on job 2's
       descriptor, fetched during job 1, stops the engine (``FATAL_STATUS``
       0x107, ``FATAL_TAG`` 2, ``CRING_WR`` 1)
   * - ``fatal_resume_qreq``
     - The last y write of job 0 is answered with SLVERR and job 1 is posted
       at job 0's first y burst, with its descriptor held. With the ring
       halted and idle, a denied quiescence request holds ``RESUME``, the
       descriptor watch stops the engine (``FATAL_STATUS`` 0x107,
       ``FATAL_TAG`` 1), and the withdrawal of the request must not apply the
       resume
   * - ``fatal_lower_desc_equal``, ``fatal_lower_record_below``
     - ``TIMEOUT`` lowered 1,000 cycles into the hold to the watch's count
       (first descriptor beat), or to 500 below it (record response)
   * - ``fatal_late_desc``, ``fatal_late_y``
     - The fourth descriptor beat of the first job, and the last y response
       of the only job, in the cycle in which their watch reaches
       ``TIMEOUT``
   * - ``fatal_record_error_halted``
     - The record of a job with a planted ``COLUMN_RANGE`` and its ``IRQ``
       flag answered with SLVERR 600 cycles after its address, which must set
       neither ``DONE`` nor ``ERROR``
   * - ``fatal_record_error_cycle``
     - The same on a job that completes with ``OK``, with ``error_cycle``
   * - ``fatal_ring_sizes``
     - A write port watch stop on the record of the second of three jobs
       (``DRING_CONS`` 3, ``CRING_WR`` 1), with ``ring_sizes``
   * - ``fatal_race_meet``, ``fatal_race_reach``, ``fatal_race_after_reach``
     - A record error response one cycle before the cycle in which the second
       descriptor's watch reaches ``TIMEOUT`` (4,000 cycles), so that both
       causes meet and the table order gives the stop to the record error
       (``FATAL_STATUS`` 0x203), and in that cycle and one cycle later, which
       leave the stop to the watch (``FATAL_STATUS`` 0x107)

``fatal_resume_halted`` and ``fatal_resume_ahead`` cannot show a pending
resume that takes effect after the stop. The aborted job keeps its record
entry (``jobs_open_reg`` and ``rq_count_reg`` of the command processor stay at
1 after the drain), so the engine stays busy and a resume that waits on a busy
ring never takes effect. ``fatal_resume_qreq`` shows it, because without the
stop's mask the withdrawal of the request would apply the pending resume and
clear ``HALTED`` (mutant M100).

``make test-watch-large`` and ``make test-watch-small`` run only the cases
tagged ``watch`` of one build, for the mutant rows. The cases also run in the
CI suite.

The cases in ``dv/tests/cases/issued.json`` hold write responses to make the
y buffer issue row tiles in consecutive cycles. Each holds the B of the first
y burst of its only job for 3,500 cycles with ``TIMEOUT`` 0, so no watch
runs, and every later response waits behind it. The job has many short row
tiles, each written back as one burst, and it runs without backpressure at a
fixed latency of 50 cycles (``+bp=0 +latency=fixed +fixed=50``). While the
responses are held, the write manager reaches its 32 outstanding writes and
the y buffer's burst queue fills with the last bursts of several row tiles.
After the release the responses come in consecutive cycles with ``awready``
and ``wready`` high, so the write manager takes the queued bursts back to
back and ``m_ytile_issued`` is high in consecutive cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Job
   * - ``issued_back_to_back``
     - binary64, 80 row tiles of 32 rows (8 beats) and a last one of 28 rows
       (7 beats)
   * - ``issued_back_to_back_b32``
     - binary32, 100 row tiles of 32 rows (4 beats) and a last one of 24 rows
       (3 beats)

``mw_ybuf_chk`` follows each row tile from its handshake to the handshake of
the burst that holds its last byte. Every ``m_ytile_issued`` pulse must
belong to a row tile that has been taken and not yet issued, and that row
tile's last burst must have been taken by the write manager in that cycle or
earlier. The checker also counts the cycles in which ``m_ytile_issued`` is
high in the cycle after another, and with ``+issued_pairs=N`` a run fails at
its end when it counted fewer than N. Both cases give ``+issued_pairs=1``.
y and the record are checked as in any run. The cases are not tagged
``watch``.

The cases in ``dv/tests/cases/watch_floor.json`` check the specification's
lowest safe ``TIMEOUT`` for a job that makes progress (Watchdog). Each job is
one dense row over every column, cut into narrow column tiles, in the
block-interleaved format, so that the lanes finish many column tiles ahead of
the combiner and the row tile ends with the longest known stretch without a
job watch event. The case's ``plusargs`` set the memory and ``TIMEOUT``, which
``+run_timeout`` writes before ``ENABLE``. ``+aw_hold=N`` and ``+w_hold=N``
keep every AW and every W beat waiting N cycles after its valid rises, which
makes N the memory's longest response time on the write channels. A run
fails if the job ends with ``TIMEOUT``, and y and the record are checked as
in any run. The cases are not tagged ``watch``.

.. list-table::
   :header-rows: 1

   * - Case
     - Job
     - Memory and ``TIMEOUT``
   * - ``small_watch_floor``
     - 8,192 columns in tiles of 32, one row of 8,192 nonzeros and 127
       empty rows, binary32
     - Latency 1, no backpressure, ``TIMEOUT`` 900
   * - ``small_watch_floor_slow_write``
     - The same row with 1,023 empty rows, so that the row tile ends with
       writes
     - As above with AW and W held 500 cycles, ``TIMEOUT`` 1,900
   * - ``large_watch_floor``
     - 16,384 columns in tiles of 128, one row of 16,384 nonzeros and 1,023
       empty rows, binary32
     - Latency 1, no backpressure, ``TIMEOUT`` 3,000
   * - ``large_watch_floor_slow_write``
     - The same row with 63 empty rows
     - As above with AW and W held 500 cycles, ``TIMEOUT`` 4,000

The figures of the specification come from a reading of the RTL and from
simulations that searched job shapes at a latency of 1 with a bound checker
that is not part of the project. The longest stretches without a job watch
event found were 2,254 cycles in the large build and 588 in the small one,
both by shapes of this kind. Runs of the same cases with a lower
``+run_timeout`` given to ``dv/tb/run_top.py`` fail with ``TIMEOUT`` at 2,200
(``large_watch_floor``), 580 (``small_watch_floor``), 2,700
(``large_watch_floor_slow_write``) and 900
(``small_watch_floor_slow_write``). The reading bounds the backlog by the
storage between the lanes and the combiner (the accumulator's reorder
buffer, the combiner's value FIFO and window, and the lane's output queue)
and by the combiner's time per column tile, 7·``LANES`` − 1 cycles for a row
with a segment in every lane. That no other shape stores less per cycle of
combiner work was argued and not proven, so the cases test the figures at
the worst known shape only.

Power and counters
~~~~~~~~~~~~~~~~~~

Clock gating and bank sleep are not visible at the ports, so their tests
check that results, handshakes and resets are unchanged by them. The tests
wait 200 idle cycles before they act, past the 32 cycles within which every
unit clock enable must be low. That limit counts from the end of the y
buffer's 256-cycle tag sweep, which follows reset and every 255th row tile,
so a wait that begins during a sweep can end with the y buffer's clock still
running. A case tagged ``sleep``,
``sleep_write``, ``power`` or ``counters`` gets the runs below in place of its
plain run. You can also
run any case with ``SLEEP_EN`` set by adding ``+sleep=1`` to a plain run.

.. list-table::
   :header-rows: 1

   * - Feature
     - Run
     - Checked
   * - Bank sleep
     - ``sleep`` (cases tagged ``sleep``): the case with ``CTRL.SLEEP_EN``
       set, then the ring disabled, the image reloaded and the case again
       with ``SLEEP_EN`` clear
     - Every y of both runs bit-identical to the reference model, so
       identical to each other, and the y of the first run against SciPy
       and exact sums. In every top-level test, ``mw_sleep_chk`` samples
       ``SLEEP_EN`` at the job handshake and, from the second cycle after
       it, fails on any x or y macro asleep while the sampled value is clear
   * - ``SLEEP_EN`` written outside a job start
     - ``sleep_write`` (cases tagged ``sleep_write``): 200 idle cycles after
       reset, ``SLEEP_EN`` set and five writes of ``ECC_ENTRY`` 16 cycles
       apart, the case started with ``SLEEP_EN`` clear and the bit set once
       8 read bursts have issued, 200 idle cycles and five more
       ``ECC_ENTRY`` writes, then the image reloaded and the case again with
       ``SLEEP_EN`` set
     - No x or y macro asleep before the first job or after the first run
       (``mw_sleep_chk``), and y of both runs bit-identical to the reference
       model. A change of ``ECC_ENTRY`` opens the clocks of both buffers
       while no job starts, which is when a buffer that sampled ``SLEEP_EN``
       outside the job handshake would put its macros to sleep.
   * - Q-channel while gated
     - ``qidle`` (cases tagged ``power``): the case with ``SLEEP_EN`` set,
       200 idle cycles, a request, an APB write while accepted, the
       request withdrawn, the case again with a request in mid-job, then
       200 idle cycles and a second request
     - ``qactive`` low while idle, the request accepted within 64 cycles,
       no read and no ``pready`` while accepted, the write completed after
       the exit, ``STATUS`` zero outside its fields after it, the mid-job request
       denied, and correct y in both runs
   * - Reset while gated
     - ``reset_idle`` (cases tagged ``power``): the case with ``SLEEP_EN``
       set, 200 idle cycles and a reset, the case again with a reset once
       ``reset_reads`` read bursts of it have issued, then a full run
     - After each reset, an APB access completed in the first cycle, every
       reset value, ``irq``, ``qaccept_n`` and ``qdeny``, and correct y in
       the full runs
   * - Counters
     - ``counters`` (cases tagged ``counters``): one job at a time, with
       every counter read before and after each job while the engine is
       idle, and ``CTRL.CNT_CLEAR`` written before the last job
     - Over each job, ``CNT_RD_BYTES`` and ``CNT_WR_BYTES`` equal 32 times
       the R and W beats of the memory model, ``CNT_JOBS`` counts 1, and
       ``CNT_BUSY`` is at most the cycles of the window. ``CNT_ECC_CORR``
       equals the change of ``ECC_STATUS[15:0]`` and lies within the job's
       ``corrected`` bounds, and ``CNT_ECC_UNCORR`` is 0 without a
       double-bit injection and between 1 and ``reads`` with one. For every
       lane, ``CNT_LANE_BUSY`` equals the sum of the four class counters and
       is at most ``CNT_BUSY``. For a job with status ``OK``,
       ``CNT_LANE_NNZ`` of every lane equals its ``lane_nnz`` and
       ``CNT_NNZ`` equals ``nnz``.
   * - Counters
     - ``counters``: after the first job, and between jobs
     - In the small build, ``CNT_LANE_SEL`` values 4, 5 and 15 read back
       and read zero from every lane counter. No counter moves while the
       engine is idle.
   * - Counters
     - ``counters``: every 701 cycles during the jobs
     - ``CNT_BUSY``, ``CNT_RD_BYTES`` and ``CNT_WR_BYTES``, read low half
       first, never decrease, and the byte counters never exceed 32 times
       the beats seen so far
   * - Counters
     - ``counters``: ``CNT_CLEAR`` before the last job
     - ``CTRL`` reads without ``CNT_CLEAR`` and every counter of the table,
       the lane counters of every lane included, reads zero. The last job
       is then checked from zero.
   * - Counters
     - ``counters``: a reset after the last job
     - Every counter, the lane counters of every lane included, reads zero
   * - Counter registers
     - ``counter registers`` (CI, no case)
     - Every counter resets to 0 and ignores writes without an error,
       ``CNT_LANE_SEL`` holds bits 3:0 with byte strobes, ``CNT_CLEAR``
       reads 0, and 0x0A4 and 0x0FC stay unmapped

Every top-level run that ends without a fatal stop, every regression seed
included, reads ``CNT_BUSY`` (low half first) when it programs the rings and
again once ``STATUS.BUSY`` reads 0 after the last record. The difference
must equal the sum of the cycle fields (byte 0x10) of the run's records,
because ``CNT_BUSY`` advances by exactly the cycles of each record. A
``counters`` run writes ``CNT_CLEAR`` with the engine idle before its last
job, so its reading at the end is compared with that job's cycles alone. A
run that ends in a fatal stop or is cut short by a reset is not judged. The
difference matched in all 1,567 judged runs of ``make test-top-small``,
``make test-top-large`` and ``make regress-small`` and ``regress-large`` with
``SEEDS=40`` on 5a6c662, the commit that added the check.

The ``power_idle`` case is in the row format only, because the runs test
the power and reset handshakes rather than the stream format. No top-level
run comes near 2\ :sup:`32` events, so the wrap of the counters is tested in
the counter bench (see Unit tests). The unit clock enables and the macro
sleep registers are observed by bound checkers in every top-level test:
``mw_pwr_chk`` and ``mw_gate_chk`` check the enables and the gated clocks,
and ``mw_sleep_chk`` checks the x and y sleep registers against the sampled
``SLEEP_EN``. ``make power`` counts the enables with its probes.

Random regression
-----------------

The random regression draws whole cases from a seed. ``dv/packer/mw_regress.py``
turns a build and a seed into a case definition of two to four jobs of one
stream format, packs it with the packer and keeps the definition next to the
packed files. ``dv/tb/run_regress.py`` checks the model on it, runs the
testbench with the harness settings drawn from the same seed and checks the
dumped y. Each job draws the items below, independently.

.. list-table::
   :header-rows: 1

   * - Item
     - Drawn from
   * - Precision, and α and β
     - binary64 or binary32; α and β ordinary, ±0, NaN, ±inf, subnormal or
       near the largest finite value
   * - Tile shape
     - One column tile; two column tiles with W above half the tile
       entries; W of 64 to 512 with two to five column tiles and several
       row tiles, so that the buffer halves alternate; H of 32 to 128 over
       two to five row tiles; W and H of 32 to 128 (narrow, ``SLEEP_EN``
       set)
   * - Rows
     - Runs of the ``mixed`` classes, held under a nonzero budget of
       2,500 (small) or 5,000 (large) per job, with every empty-run policy
       and shuffled stream order
   * - Values
     - Uniform or small integers, with special values in A and x in some
       jobs
   * - Flags
     - ``FENCE``, ``IRQ`` and the reserved bits
   * - Error
     - None in 55% of the jobs. Otherwise one of: a planted structure error
       in a random tile; an invalid descriptor field; SLVERR or DECERR on a
       descriptor, lane table, tile table, value, index, structure, x or
       y_old read at a random element; SLVERR or DECERR on a y write at the
       first, middle, last or a random burst; a single or double SECDED flip
       in x (on either load with buffer halves) or y, in a job of one row
       tile
   * - Harness
     - A completion ring of two to eight slots, ``SLEEP_EN`` (always set
       with a narrow job), latency of 50 to 400 cycles per burst and, in 80%
       of the seeds, backpressure on every ready and valid

A write error on the last y burst is followed, when the next job draws no
error of its own, by a job that expects ``PRIOR_WRITE_ERROR`` or, if it had
not started, ``OK``. A descriptor or lane table read that fails after the
previous job failed may belong to a fetch that the halt discarded, so that
job may also end with ``OK``. A draw that the packer refuses, for example
a column range plant in a tile without nonzeros, is drawn again from a
derived seed, and the log says so. A refusal is a ``ValueError`` of the
packer, and any other error of the packer fails the seed.

In a quarter of the seeds, a job whose read is held past ``TIMEOUT`` is
appended after these jobs, and in half of those a job with no error follows
it. The appended jobs come from a generator of their own (the seed's key with
0x7173 appended), so every other draw of a seed is the same with and without
them. The held job draws its matrix, scalars and flags like the others, a
``TIMEOUT`` of 6,000 to 12,000 cycles and one read to hold: the first, the
last or a random element of its tile table, x, y_old (β is then 0.5), or the
value, index or structure stream of its busiest lane. It gets ``FENCE`` when
the job before it draws a write error, so that it cannot end with
``PRIOR_WRITE_ERROR``. The testbench programs ``TIMEOUT`` before the first
job, so every job of the seed runs with it. The range lies well above the
longest wait of a job without a held read (400 cycles of latency per burst,
error responses held for 3,000 cycles). The appended jobs leave the seed's
``SLEEP_EN`` as drawn.

In a quarter of the other seeds, drawn from a generator keyed with 0x7174,
the appended job holds a transfer as the watchdog cases do instead: the
descriptor's AR or one of its beats, the record's AW, W or B, or the B of the
y burst at the first, last or a random element. ``TIMEOUT`` is drawn from the
same range. In a quarter of those the transfer is released after half of
``TIMEOUT`` and the seed completes as usual, and otherwise it is held until
the fatal stop and checked as in the watchdog cases. The job before it may
then end without a record, and the job after it, drawn in half of the seeds,
gets none. A lane table read is never held, because no watch covers it
before the job starts in the datapath.

Checks
~~~~~~

Every seed is checked in three steps. The model runs first, and its status
for every job must equal the expected status (``OK`` for an injected error),
its y must pass the SciPy and exact checks, and its products must match the
CSR matrix (below). The testbench then runs the case and checks every record,
y bit for bit against the model and every rule of the monitors. Last, the
dumped y goes through the SciPy and exact checks again. A seed passes when
all three pass.

The three job-level invariants are checked as follows.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Check
   * - Every nonzero reaches exactly one y element exactly once
     - For every job that the model completes, the model forms exactly one
       product for every nonzero (i, j, a) of the CSR matrix, in y row i,
       with x entry j and the bits of a, and no other product. For every
       ``OK`` record, the record's nonzero count equals the CSR count, every
       byte of the job's y rows is written exactly once, and y equals the
       model bit for bit.
   * - No y element outside the job's range is written
     - Every AW address must fall in the y rows of a posted job without a
       record, in increasing order within the job, or be the next record's
       completion slot with one beat. Every strobed byte must lie in the
       job's y rows. After an injected error response, ``awvalid`` of the
       job's y bursts (and of the next job's, after a write error) may rise
       only within four cycles of it, and after ``STATUS.HALTED`` reads set
       for a job with a held read, not at all. The testbench cannot see when
       a planted or SECDED error is detected, so those jobs get only the
       range checks.
   * - Every accepted descriptor completes or reports an error within the
       bound
     - The record's write response must come within the bound below,
       counted from the latest of the doorbell write that posted the job,
       the write response of the previous job's record, the last
       ``RESUME`` and, with a short completion ring, the ``CRING_RD`` write
       that freed the job's slot.

The bound of a job with T tiles, R beats (``beats``), P nonzeros on its
busiest lane and M rows is

   8,000 + 1,000·T + 16·R + 2·P + 4·M cycles

plus any delay the testbench adds on purpose (``+bresp_hold``,
``+record_delay``, ``+slow_reader``, slow reads, the cycles its record's
write response was kept back for the interrupt check, and for a job with a
held read ``TIMEOUT`` + 1,000 + 2·P + 4·M). The terms follow from the
specification and the memory model:

* 8,000 covers the dependent reads before the first product (descriptor,
  lane table, tile table and the first stream and x beats, four round trips
  of at most 400 cycles plus backpressure), the 256-cycle y tag sweep and
  the record's write and response.
* 1,000 per tile covers the tile table entry and, without buffer halves,
  the x load at each tile boundary, two round trips that need not overlap
  the previous tile.
* 16 per beat holds even if every beat of the job used one port. A read
  manager keeps at most 32 bursts in flight, so at 400 cycles of latency a
  port still returns a burst every 12.5 cycles, and the memory model's
  backpressure (ready in 70% of the cycles, a gap in 20% of the beats) adds
  less than the rest.
* 2 per nonzero on the busiest lane covers one multiply per cycle at the x
  buffer's lowest lane rate of 0.97, and 4 per row covers the combiner and
  the writeback.

The bound is far below the watchdog that every run keeps, and each run
prints the largest share of its bound that a job used. A seed whose log has
no such line fails, because its bound was never judged.

The first check has one blind spot: a dropped product and a duplicated
product with the same bits in the same row leave both the count and y
unchanged.

Detection and interrupt timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification bounds the time of the events below, and the testbench
checks each in every run that meets it.

.. list-table::
   :header-rows: 1

   * - Event
     - Specification
     - Check
   * - A job with a held read halts the ring
     - The job fails with ``TIMEOUT`` after ``TIMEOUT`` cycles without
       progress, ``STATUS.HALTED`` is set when the error is detected, and no
       write burst of the job is issued after that
     - While the read is held, ``STATUS`` is read every 4 cycles. ``HALTED``
       must not read set earlier than ``TIMEOUT`` − 2 cycles after the last
       R or W beat on any port, whatever it carries (descriptor, table,
       stream, x, y_old, y or record), because each of them restarts the job
       watch. It must read set by ``TIMEOUT`` cycles after that beat plus
       1,000 + 2·P + 4·M, the terms of the completion bound for the work the
       job can do without the bus. The read is released once ``HALTED``
       reads set, and no y burst of the job may issue after that read.
   * - The record of a job with a held read
     - Status ``TIMEOUT``, unit 0 and detail 0, cycles from the job's start
       to its end. Rows written before the abort are undefined.
     - Status, unit and detail as given, at least ``TIMEOUT`` cycles and at
       most the job's nonzeros. y of the job is not compared.
   * - The fatal stop of a ``lost`` run
     - The job fails with ``TIMEOUT`` as above, and the engine stops when
       the drain after it does not finish within ``TIMEOUT`` cycles
     - The ``irq`` of the stop must rise no earlier than twice ``TIMEOUT``
       − 2 cycles after the job's last data beat, and no later than twice
       ``TIMEOUT`` plus 1,000 + 2·P + 4·M + 4 cycles after the last AXI
       handshake.
   * - The fatal stop of a held descriptor read or write
     - ``irq`` rises ``TIMEOUT`` + 3 cycles after the watch count's last
       restart. The count restarts on every AR handshake and R beat of port
       0 (descriptor read) or every AW, W and B handshake (write port), and
       the watch starts no later than the cycle in which its transfer's
       ``arvalid`` or ``awvalid`` first rises.
     - With H the last such event up to two cycles before the rise and E the
       later of H and that first rise, ``irq`` must rise in cycles
       H + ``TIMEOUT`` + 3 to E + ``TIMEOUT`` + 3.
   * - A record's interrupt
     - ``IRQ_STATUS.DONE`` (descriptor ``IRQ`` flag) and ``ERROR`` (status
       not ``OK``) are set on the record's write response. ``CRING_WR``,
       ``STATUS[15:8]`` and these bits read their new values from the second
       cycle after the B handshake, and ``irq`` rises in the third
     - Every record is judged on its own, as described below. ``DONE`` and
       ``ERROR`` must read exactly the bits that the record sets, and clear
       after the testbench writes them back. When the record sets an enabled
       bit, ``irq`` must be low in the first and second cycles after the
       handshake and high in the third. Otherwise it must stay low up to the
       third cycle or the reading, whichever is later. A register read with
       its access phase in the first cycle after the handshake must show the
       old value, and one in the second cycle the new value.

The record interrupt check (``dv/tb/tb_irq.h``) runs in every top-level run
that posts jobs. It reads ``IRQ_STATUS`` with its access phase in the second
cycle after a record's B handshake or later, writes the ``DONE`` and
``ERROR`` bits it found back to clear them and reads the register again.
These transfers take the APB bus ahead of the test's own next transfer, so a
check ends about ten cycles after its response. Until the check of one
record has ended, the memory model keeps the write response of the next
record back. Both bits are therefore clear at every record's response, and
whatever the reading finds was set by that record alone, even for records
close together or a job that ends with an error. The interrupt handler of
the testbench clears only ``FATAL``. After a fatal stop a late response
changes no register, so a reading that also shows ``FATAL``, or that follows
the handler's clear of ``FATAL``, may lack the record's bits but must not
show others, and the pin is then not judged.

An APB read samples ``prdata`` in its access phase, so one read can show
only one side of the change. The check therefore places one more read beside
the cycle in which a record's values appear, and the records that get such a
read take turns. For the first of them and every second one after it, the
memory model presents the response only when a read queued in the handshake
cycle would start its setup phase in the next cycle. The read's access phase
then falls in the second cycle after the handshake, and it must show the new
value. For the others the read is queued first and the response is presented
in the read's setup phase, so the access phase falls in the first cycle after
the handshake and must show the old value. A read that completes before the
handshake, because a backpressure gap held the response back in the read's
setup phase, must also show the old value, and the read is then placed
again. Every placed read is judged by the cycle in which it actually fell,
and the run fails when a record's placed read missed its cycle, unless
``bready`` was low when the response was presented or a fatal stop waived
the record's new values.

The placed register rotates over ``CRING_WR``, ``STATUS`` and
``IRQ_STATUS`` and skips a register whose old and new values are equal, as
``STATUS[15:8]`` is when the record has the status of the record before it
and ``IRQ_STATUS`` when the record sets no bit. ``CRING_WR`` always changes.
``STATUS`` is also skipped for a run's first record, because an earlier run
may have left its old value. The old values are the record's slot index, the
status of the record before and ``DONE`` and ``ERROR`` clear, and the new
values are the next slot index, the record's status and its bits. A response
whose cycle a watchdog case sets, or that passes the memory model's freeze,
is never kept back to place a read, and its placed read, if it has one, need
not fall on its cycle. An error response gets no placed read, because it is
a fatal stop with its own timing (see Fatal stop in the interface
specification). Its ``IRQ_STATUS`` is read from the 4th cycle after the
handshake and ``irq`` may rise within 4 cycles, and the fatal stop cases
judge that response to the cycle. A response kept back for the record
before or to place a read adds its cycles to the job's completion bound.

Each run prints how many records were judged, how many set each bit, for how
many ``irq`` rose in the third cycle, the placed reads that fell on their
cycle by register and by old or new value, the placed reads that came before
the handshake or off their cycle, those waived after a fatal stop, and the
cycles that responses were kept back for the record before and to place a
read. The CI suites of both builds and seeds 1 to 40 of each build's
regression judged 5,139 records. ``irq`` rose in the third cycle for the
5,099 of them that set an enabled bit without a fatal stop, and 5,132 placed
reads fell on their cycle (2,108 old values and 3,024 new ones). None fell
off its cycle, 85 came before the handshake and were placed again, and
placing held responses back 2,266 cycles in all. With the memory latencies
of the suites, a record's write takes more than the check, so no response
has been kept back for the record before in the runs so far. A copy of the
harness that started its reading 500 cycles late, which no make target
builds, kept responses back and passed. Copies of the harness built by hand
with the new value expected from the first or the third cycle, or with
``irq`` expected in the second or the fourth, failed on ``small_ring`` and
``small_resume_after_error``.

The late limit of a held read cannot be tighter than the ports allow. The job
watch also restarts on every product that a lane retires and every tile
that the sequencer hands on or sees finished, and neither shows at the
ports. Such an event can only come after the last beat, so it moves the
earliest legal halt later and never earlier, and the early limit stays
sound. For the late limit, the last restart may come as late as the work
that the job can still do without the bus, so the limit adds that work. A
halt that comes too early after a product or tile that followed the last
beat still passes, as long as it comes ``TIMEOUT`` − 2 cycles after that
beat. The specification bounds no other detection time:
a planted structure error, a SECDED error or an error response may be
detected at any point before the record, so for those only the four-cycle
rule on y bursts after an injected response applies.

Running the regression
~~~~~~~~~~~~~~~~~~~~~~

``make regress SEEDS=N`` runs seeds 1 to N on each build (200 by default,
or the list in ``REGRESS_SEEDS``),
``TB_JOBS`` at a time, and prints ``PASS`` or ``FAIL`` per seed as it
finishes and then the passed and failed count of the build. It runs both
builds and fails at the end when either has a failure. ``regress-large``
and ``regress-small`` run one build. ``make test`` runs seeds 1 to 4 of
each build (``regress-ci-large``, ``regress-ci-small``,
``REGRESS_CI_SEEDS``) without the appended job with a held read or transfer (``--no-timeout`` of both
scripts), because in the large build's seed 3 it added 11 CPU-seconds to
the seed's 1.8 (the harness run alone on the packed seed, without a make
target, on commit ea45a3e). To reproduce a seed or look at what it draws::

   python3 dv/packer/mw_regress.py small 17 --print
   make regress-small REGRESS_SEEDS=17

A seed that fails is kept: ``REGRESS_FLAGS=--save`` adds the failing
definitions to ``dv/tests/cases/regress_<build>.json`` as
``<build>_regress_<seed>``, with the harness settings of the seed in the
case's ``plusargs`` key, which the top-level runner appends to the plain
run. The case is then listed in ``dv/tests/known_issues.txt`` with its
reason until the RTL is fixed. The regression reports a listed seed as
``KNOWN`` and not as a failure, and a listed seed that passes as
``UNEXPECTED PASS``. ``dv/tests/cases/regress_large.json`` holds one kept
seed, ``large_regress_362`` (four block-interleaved jobs, tagged ``regress``),
which is not listed and runs in the large build's CI suite as
``run large_regress_362`` with its seed's harness settings.

Running
-------

The make fragment ``dv/tests/cases.mk`` packs cases and runs the model checks.
Include it from the top-level Makefile, or call it directly from the
repository root::

   make -f dv/tests/cases.mk BUILD=build cases            # pack every case but the throughput ones
   make -f dv/tests/cases.mk BUILD=build build/cases/small_tiles.img
   make -f dv/tests/cases.mk BUILD=build -j2 model-check  # model and checks on every case
   make -f dv/tests/cases.mk BUILD=build model-check-throughput

To pack or check one case by hand::

   python3 dv/packer/mw_pack.py --out build/cases small_specials
   python3 dv/check/mw_check.py build/cases/small_specials.json --run-model build/model/mw_ref_main
   python3 dv/check/mw_check.py build/cases/small_specials.json --y build/sim/small_specials.y.bin

``mw_pack.py --list`` prints the case names, and ``--tag``, ``--skip-tag`` and
``--build`` filter them. The scripts print their progress, and the check
ends with ``PASS`` or ``FAIL`` and exits with status 1 on any failure.

Make packs every case but the throughput ones in one call of the packer,
because Python and NumPy take longer to start than most cases take to pack.
It reads the case lists from ``dv/packer/mw_cases.py``, which imports neither,
since every mutant copy's make reads them again.

The model checks of those cases also run in one call. ``make model-check``
calls ``mw_check.py --stamp .model.ok`` on every case, which touches
``<case>.model.ok`` beside each case whose check passes and goes on past a
case whose check stops with an error. Make then fails on every case without
a stamp that the known issues do not list, and prints a listed one as
``KNOWN``. One call per case spent about a CPU-second loading NumPy and SciPy,
more than most checks take. Note that asking make for the stamp of one such
case (as ``make gate-rtl`` does for its case) runs the whole call, and only a
throughput case is checked alone.

Unit tests
~~~~~~~~~~

``make test`` runs the unit tests below beside the top-level targets. Each
bench binds the unit's checkers and fails on any assertion, and the seeds of
a bench are listed in ``dv/tests/cases/``.

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - Sizes and seeds
   * - ``test-fifo``
     - ``mw_fifo``
     - 8 by 5 and 1 by 1 (registers), 16 by 300 and 64 by 384 (RAM), and
       8 by 5 and 16 by 300 with ``KNOWN_EMPTY``
   * - ``test-fp-add``, ``test-fp-mul``
     - ``mw_fp_add``, ``mw_fp_mul`` against SoftFloat vectors from
       ``dv/unit/fp/gen_vectors.py``
     - ``fp_seeds.txt``
   * - ``test-racc``
     - ``mw_racc``
     - ``racc_seeds.txt``
   * - ``test-comb``
     - ``mw_comb``
     - 16 and 4 lanes (``test-comb-16``, ``test-comb-4``),
       ``comb_seeds.txt``
   * - ``test-decode``
     - ``mw_decode``
     - 16 and 4 lanes (``test-decode-16``, ``test-decode-4``),
       ``decode_seeds.txt``
   * - ``test-fetch``
     - ``mw_fetch`` with its read managers
     - The small build (``test-fetch-small``) runs every test (``rate``,
       ``window``, ``bulk``, ``random``, ``slverr``, ``rlast``, ``reset``)
       and the large build (``test-fetch-large``) ``rate``, ``bulk``,
       ``random`` and ``rlast``, ``fetch_seeds.txt``
   * - ``test-xbuf``
     - ``mw_xbuf``
     -
   * - ``test-ybuf``
     - ``mw_ybuf``
     - The small build, then the large build's update slots
   * - ``test-pwr``
     - ``mw_pwr`` with its clock gates
     -
   * - ``test-cnt``
     - ``mw_cmd_cnt``, then every counter loaded a few events short of
       2\ :sup:`32` and of 2\ :sup:`64` and driven past them, then the
       ``hold`` input
     - Both builds' parameters
   * - ``test-dsc``
     - ``mw_cmd_dsc``, with full reads, reads whose last beat comes early, an
       error response, a request held off for one to three cycles, gaps
       between beats, and a descriptor dropped in its check state and
       another while held, each fetched again after the drop
     - The small build's parameters
   * - ``test-report``
     - The verdicts of ``dv/tb/throughput_report.py``, and the tile shape
       it reads from a packed case
     -

The counter bench loads its start values by writing the counter registers of
``mw_cmd_cnt`` from the bench in the cycle after a reset, because 2\ :sup:`32`
events take far too long to simulate and the block has no preload of its own.
The reset keeps the bound checker from comparing the loaded value with the
cycle before. The byte counters are loaded as the beat counts from which they
read, and the lane counters as their four class counters. The bench writes
the lane counters from its top module, because Verilator 5.052 stops with an
internal fault on a write into a generate scope of the block from a harness
that is built twice with different parameters.

``CNT_JOBS``, ``CNT_ECC_CORR``, ``CNT_ECC_UNCORR`` and every class counter of
every lane start at most 256 events short of 2\ :sup:`32`. ``CNT_NNZ``,
``CNT_BUSY``, ``CNT_RD_BYTES`` and ``CNT_WR_BYTES`` start just short of
2\ :sup:`32` and then just short of 2\ :sup:`64`, so each 64-bit pair
carries into its high half in the first round and wraps in the second.
After 1,000 cycles of random events every counter must equal its reference
modulo its width, ``CNT_LANE_BUSY`` must equal the sum of the four class
counters modulo 2\ :sup:`32`, and the bench fails when a counter did not
pass its boundary. The high halves of ``CNT_BUSY``, ``CNT_RD_BYTES`` and
``CNT_WR_BYTES``, each latched by a read of its low half before the carry,
must still read the old values.

The ``hold`` input is raised while events run, as a fatal stop raises it.
The reference follows the Counters section of the interface specification:
the job, nonzero and busy counters drop the events of the first held cycle
on, and the byte and SECDED counters, which register their events, also
drop those of the cycle before. In that cycle the bench presents a beat on
every read port, a write beat and one SECDED count of each kind, and in the
cycle before it none, because the specification leaves open whether an event
two cycles before the rise is dropped. The lanes are idle in both cycles for
the same reason. After 300 and 600 held cycles of random events every
counter must read as at the rise. A clear while held, with events running,
must leave every counter at zero. Then ``hold`` falls with no event in the
four cycles around it, and after 500 cycles of events every counter must
count from zero again. While ``hold`` is high the bench also takes a high
half that equals the latch of the last low-half read before the hold,
because the specification does not say whether a read loads the latch after
a fatal stop. The bound checker (``mw_cmd_cnt_chk``) fails on any counter
that moves in a held cycle without a clear.

The bench drops ``hold``, which the product never does, and the cycles
around its fall are not checked. No top-level run drives a counter past
2\ :sup:`32`, so the wrap is checked with the bench's events and not with
the product's own event sources.

Top-level suite
~~~~~~~~~~~~~~~

The top-level targets build the testbench for a build, pack the cases they
need and run them through ``dv/tb/run_top.py``. Every run prints ``PASS`` or
``FAIL`` with its test name as it finishes, and the log of a failing run is
named on the same line. The runner's ``--suite`` is ``ci``, ``watch``,
``throughput`` or ``known`` in the targets below. Called by hand it defaults to ``quick``, which
makes only the plain ``run <case>`` of every case of the build that is not
tagged ``throughput``, and ``--case`` limits any suite to the cases named.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Exit status
   * - ``test-top-large``, ``test-top-small``
     - The CI suite of one build, without the known issues
     - 1 on any failure
   * - ``test-watch-large``, ``test-watch-small``
     - The watchdog cases of one build (``--suite watch``), without the
       known issues
     - 1 on any failure
   * - ``test-known``
     - Only the known issues, on both builds
     - 0 whatever the results
   * - ``throughput``
     - The throughput cases of both builds, known issues included, then
       ``dv/tb/throughput_report.py``
     - 1 on any failure and on any missed target, a known one included
   * - ``power``
     - The throughput cases of both builds, then ``dv/tb/power_report.py`` on
       their enable probes (see Enable probes in the microarchitecture guide)
     - 1 on a missed power target, a missing probe kind, a probe line that
       does not parse or a run whose log reports a failure, but not on a
       missed throughput target
   * - ``regress``, ``regress-large``, ``regress-small``, ``regress-ci``,
       ``regress-ci-large``, ``regress-ci-small``
     - Random regression seeds (see Random regression)
     - 1 on any failure that is not a known issue

In the CI suite ``run_top.py`` makes the runs below from each case of the
build, by its tags. Every run but ``qchan`` uses random latency, and the
runs marked below also use random backpressure.

.. list-table::
   :header-rows: 1

   * - Case
     - Runs
   * - Tagged ``reset``
     - ``reset <case>`` (with backpressure) and ``qchan <case>``
   * - Tagged ``power``
     - ``qidle <case>`` and ``reset_idle <case>`` (with backpressure)
   * - Tagged ``sleep_write``, ``sleep`` or ``counters``
     - ``sleep_write <case>``, ``sleep <case>`` or ``counters <case>`` (with
       backpressure), each with a full checked run of the case
   * - Tagged ``attr``
     - ``attr <case>`` (with backpressure), two full checked runs of the
       case, each with one ``AXI_ATTR`` race
   * - Tagged ``enable``
     - ``enable <case>`` and ``enable_fetch <case>`` (with backpressure),
       each a full run of the case with a rewritten descriptor
   * - Tagged ``order``
     - ``order <case>`` (with backpressure), a full checked run of the case
   * - Any other case
     - ``run <case>`` (with backpressure, and then the case's ``plusargs``,
       such as the harness settings of a random regression case's seed)
   * - Tagged ``resume``, not a regression case
     - ``qchan <case>`` as well
   * - Tagged ``stall``, not a regression case
     - ``lost <case>``, ``delay <case>`` and ``rewrite <case>`` (with
       backpressure) as well
   * - No more completion slots than jobs, not a regression case
     - ``run <case> slow reader`` as well
   * - A job with ``FENCE``, not a regression case
     - ``run <case> slow records`` as well

A case tagged ``throughput`` runs only in the throughput suite, and a job
that expects ``PRIOR_WRITE_ERROR`` holds its write responses for 3,000
cycles (``+bresp_hold``). The CI suite of each build also runs
``registers``, ``ecc registers`` and ``counter registers``, which check the
reset values, fields and byte strobes of the register map without a case. ``registers`` also writes all six ring
base and size registers while ``ENABLE`` is set and checks that each keeps
its value.

``make test-report``, one of the unit tests of ``make test``, gives the
throughput report's verdict function figures that lie exactly at, just below
and just above the 80% and 85% targets, and fails unless each verdict and
printed share is right. The report judges a figure from its nonzero, cycle and lane
counts, as described under Throughput in the timing guide.

You can set ``TB_JOBS`` to the number of runs in parallel (4 by default) and
``BUILD`` to your own build folder::

   make tb-small BUILD=build/me
   make test-top-small BUILD=build/me TB_JOBS=6
   make test-known BUILD=build/me

``test-known-large`` and ``test-known-small`` run one build each. The
testbench compiles with one job per core (``TB_COMPILE_JOBS``, from
``nproc``). Only the code that runs every cycle and the harness are
optimized (``TB_OPT``). The slow code that Verilator generates for
constructors, reset and initial blocks runs once and is compiled at -O0.
Verilator splits every generated function at 2,000 statements
(``--output-split-cfuncs``), because gcc's time grows faster than the size of
a function. Without the split, the copy of mutant M64, which ties ``test_en``
of every clock gate high and so merges the clock domains, would hold one
function of about 10,000 lines.
When ccache is installed, every C++ compile goes through it (``OBJCACHE``),
so a rebuild after a small RTL change recompiles only the generated files
that changed. The large testbench is the longest build, so you should
build it once and reuse the folder.

A mutant copy's make gets the tree's own build folder in ``TB_REFERENCE``.
When any header of the copy's verilated model differs from that of the tree's
harness, every file of the copy includes a changed header and misses ccache,
and the copy is then compiled at ``OPT_FAST=-O1`` (``TB_OPT_REBUILD``), which
compiles faster than -O2. -O0 is not used, because its harness simulates
several times slower than at -O1, which costs more than the compile saves in
a row whose suite kills it late.
A copy whose headers match keeps ``TB_OPT`` and its ccache hits.

Gate-level bench
~~~~~~~~~~~~~~~~

``dv/gate/tb_gate_top.v`` is a Verilog-2005 bench for Icarus that runs one job
of a case tagged ``gate`` on the small build, from unknown flops, with its own
AXI subordinates and APB sequence. ``make gate-rtl`` runs it on the RTL and
``make gate UNIT=mw_spmv_top BUILD_KIND=small`` on the synthesized netlist.
Its checks are under Gate-level simulation in the timing guide, and its
results under Gate-level results in the same guide. ``make test``, and so
CI, runs ``make gate-rtl``. The netlist run needs a synthesized netlist, so
it is not part of CI. The netlist run passes on the small build's netlist of
2bb148d, and ``make gate-rtl`` passes in the CI run of 84ced81, whose RTL
is the same.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

Control state is reset, and registers that only carry data keep no reset.
The unit clock enables are high while ``rst_n`` is low, so every unit sees
the reset edge. A data register can still reach a control output in Icarus,
which keeps an unknown condition unknown (or takes the ``else`` arm of an
``if``), even where every value the flop can power up with gives the same
result. A register of this kind is reset where it feeds control logic in
many units, because that is simpler than proving each path safe.

The bench requires every control output to be known after reset, so a few
registers are reset for it alone. ``w_last_q`` of ``mw_wr_mgr`` is reset with
``w_valid_q``, although a subordinate reads WLAST only with WVALID. ``id_reg``,
``prec_reg`` and ``fmt_reg`` of ``mw_seq`` are reset (job id 0, binary64,
row-interleaved), because the burst size of each stream is its credit shifted
by the precision, and Icarus makes the shift of a zero credit by an unknown
precision unknown. ``cmd_port_reg`` of ``mw_ybuf_store`` is reset to port 0
because silicon could fail without it. The tag sweep after reset writes
``word_reg[cmd_port_reg]`` into every bank row, and in the small build, with
one update port, any other value selects no word, so the first job after
power-up could fail its ECC check on an empty row. The x chunk entries of
``mw_fetch`` (``xl_entry_reg`` and ``xo_entry_reg``) reset through the AND
cells of ``mw_reset_gate``, because synthesis folded their reset into logic
that meets the old entry with its inverse, and the bench then kept an entry
bit unknown through reset and every x load.

The x buffer computes ``s_xld_ready`` of a port from the entry and count of
that port's beat, also while the port offers none. The fetch's x beat stage
therefore resets its output word (``KNOWN_EMPTY`` of ``mw_fifo``), so the
ready of a port that never carried an x beat is known as well. In the same
way the burst tracker of ``mw_rd_mgr`` and the descriptor FIFO of
``mw_ybuf_wb`` read zero while they are empty, so the fetch's compare,
``released_reg`` and the y buffer's ``idle`` stay known, and the decoder
records zero for the structure entries past a lane's pop. The burst counters
of ``mw_wr_mgr`` (``busy_cnt_q``) are written as one sum, because synthesis
that expands each counter bit on its own value lets the reset reach the flop
only through the flop itself.

Known issues
~~~~~~~~~~~~

A test that fails stays in the suite and is listed in
``dv/tests/known_issues.txt``. Each line holds one test name exactly as the
runner prints it, then ``#`` and the reason, and lines that begin with ``#``
are comments::

   run <case> # <reason>

The CI suite skips a listed test and prints it with its reason as ``KNOWN
<test>: <reason>``, so every skip appears in the log. The throughput suite
runs every throughput case, and its report prints a missed target that is
listed as ``MISS (known issue)``. The runner
fails if a line has no reason or names a test that exists in neither build.
The gate-level bench's runs are listed as ``gate-rtl <case>`` and ``gate-top
<case>`` for the cases tagged ``gate``. The runner accepts them, but
``make test-known`` does not run them, because only ``make gate-rtl`` and
``make gate`` can.

``make test-known`` runs exactly the listed tests. A listed test that fails is
expected. One that passes is printed as ``UNEXPECTED PASS <test>`` at the end
of the run, and you should then remove its line so that CI runs it again.

Mutants
-------

The mutants are deliberate test bugs. Each row of ``dv/mutants/mutants.tsv``
is a one-line fault with its file, line, class, old text, new text, catching
test and check. The check says what must happen to the row in ``make
mutants``.

.. list-table::
   :header-rows: 1

   * - Check
     - The row passes when
   * - ``test``
     - Its catching test fails on the mutated copy
   * - ``proof``
     - Every line for the row in ``dv/mutants/proofs.tsv`` proves the copy
       equivalent, and there is a line for every build that elaborates the
       mutated line
   * - ``waived``
     - Always, with its reason in the table under Equivalent mutants. Its
       test still runs, and a kill is counted as a kill. At most two rows of
       the table may be waived, and M48 is the only one

``dv/mutants/draw.sh`` draws lines with ``shuf`` from a fixed seed, half of
them from lines that name control state (valid, ready, state, counts and
similar) and half from the rest, and gives each line the first fault of a
fixed list of operator swaps that applies. It picks the catching test from the
file name and marks the row ``test``. The table is committed before any of its
new rows runs. Rows leave it only if they do not build or their line is gone,
and later draws only add rows. A row that leaves is replaced by a draw of one
line from its own class, for example
``dv/mutants/draw.sh 1 mweru-spmv 'rtl/mw_*.v' control``, and the new row gets
the next free number.

.. list-table::
   :header-rows: 1

   * - Rows
     - Lines drawn from
   * - M1 to M30
     - Every ``rtl/mw_*.v``
   * - M31 to M54
     - The combiner, the decoder's order logic, the SECDED leaves and the x
       and y buffers
   * - M55
     - Every ``rtl/mw_*.v``, control lines only, in place of M2
   * - M56 to M69
     - The power manager, the unit clock gate wiring and the enable and
       counter logic
   * - M70 to M89
     - The lines last changed by the stream fetch's single head beat
       (97be8ff), the sequencer's tile entry store (3f47ad6, 4ef05de), the
       decoder split (740cdf0) and the RAM stack and bank sleep (b6db292)
   * - M90 to M93
     - Every ``rtl/mw_*.v``, datapath lines only, in place of M28, M65, M81
       and M87 (``dv/mutants/draw.sh 4 mweru-spmv 'rtl/mw_*.v' datapath``)
   * - M94 to M99
     - Not drawn. Each is one operator swap on a term of the descriptor read
       and write port watches, chosen so that every term is faulted
       once: the write port's outstanding term (M94), the descriptor read's
       (M95), the progress terms of port 0's R beats (M96) and of the write
       responses (M97), the expiry compare (M98) and the record response's
       mask after a fatal stop (M99). Each runs against
       ``make test-watch-small``.
   * - M100
     - Not drawn. One operator removal on the pending resume of the command
       processor: ``resume_apply`` loses its ``!fatal_reg``
       term, so that a resume pending at a fatal stop takes effect once the
       engine may run again. It runs against ``make test-watch-small``, where
       ``small_fatal_resume_qreq`` catches it.

The fifth argument of ``draw.sh`` keeps only the lines that ``git blame``
gives to the named commits. The draw of M70 to M89 was::

   dv/mutants/draw.sh 20 mweru-spmv 'rtl/mw_fetch_stage.v rtl/mw_fetch_stream.v
     rtl/mw_seq_store.v rtl/mw_seq_tbl.v rtl/mw_seq_tiles.v rtl/mw_decode.v
     rtl/mw_decode_item.v rtl/mw_ram_stack.v rtl/mw_ram_sp.v rtl/mw_ram_1r1w.v
     rtl/mw_xbuf*.v rtl/mw_ybuf*.v' both
     '97be8ff 3f47ad6 4ef05de 740cdf0 b6db292'

Redrawn, rewritten and returned rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A row keeps its fault while the RTL changes around it. When its statement
moves to another file or is edited, the row is rewritten onto the line that
now does the same job, with the same operator change. When its catching test
cannot reach the line, the row gets the test that can.

.. list-table::
   :header-rows: 1

   * - Rows
     - Change
     - Commit
   * - M2
     - Left with its line, the fetch delivery counter, and was redrawn as M55
     - 5880ad4
   * - M28, M65, M81, M87
     - Left because slang rejects their copies (see Running a mutant), and
       were redrawn as M90 to M93
     - 8e743d2
   * - M4, M5, M8, M15, M20, M22, M24, M25, M27, M66
     - Rewritten onto ``mw_racc_ctx.v``, ``mw_racc_pool.v`` and
       ``mw_racc_rob.v`` when the row accumulator was split
     - b8f4c44
   * - M6, M50, M77
     - Moved from ``mw_ybuf.v`` to ``mw_ybuf_upd.v`` with the y buffer's
       update path
     - eb6ff64
   * - M41, M43
     - Rewritten onto their edited statements in ``mw_ybuf_store.v`` and
       ``mw_ybuf.v`` in the same y buffer split
     - eb6ff64
   * - M26
     - Moved from ``mw_ram_1r1w.v`` to the RAM include ``mw_ram_macros.vh``
     - c5259fe
   * - M64
     - Rewritten onto ``.test_en(test_en)`` when the clock gates' test enable
       became the top-level port ``test_en``
     - 4f5382a
   * - M6
     - Catching test changed from ``test-top-small`` to ``test-top-large``
     - d4d2aa7
   * - M58
     - Catching test changed from ``test-pwr`` to ``test-top-small``
     - 14657f2
   * - M58
     - Catching test changed back to ``test-pwr``, which kills it in 9
       seconds (``a_reset_run`` of ``mw_pwr_q_chk`` fails in the reset at the
       start of the bench, seen with ``make mutants MUTANT_ONLY=M58``), so
       that CI builds no top-level harness for it
     - 4cdad67
   * - M73, M74, M78, M81, M82, M86
     - Catching test changed from ``test-top-small`` to ``test-top-large``,
       because their lines lie in the RAM branch of ``mw_seq_store``, which
       only the large build elaborates
     - 5bc62dd
   * - M12
     - Catching test changed from ``test-top-small`` to ``test-dsc``, which
       kills it in 7 seconds (the descriptor fetch never returns to idle
       after the first case, and the bench's 20,000-cycle time-out fails it,
       seen with ``dv/mutants/run.sh M12``), so that CI builds no top-level
       harness for it
     - 9e90263

The five rows that left came back under their original ids as extra rows at
the end of the table, each with its original fault on the line that now does
that job: M2 in the stream's delivery credit count, M28 in the x buffer's
replica loop, M65 in the unit clock gate loop, and M81 and M87 in the tile
entry store's reader loops. M55 and M90 to M93 stay in the table. M2 is a
``test`` row, and ``test-fetch`` kills it at cycle 9,682 of the small build's
rate test (``structure burst beyond credit``). Because the credit count also
sizes the stream's read requests, the new M2 disturbs the requests as well,
which the fault on the old delivery counter did not. The other four are
``proof`` rows (see Equivalent mutants).

Running a mutant
~~~~~~~~~~~~~~~~

``dv/mutants/run.sh <id>`` (or ``make mutant-<id>``) applies one row to a copy
of the tree under ``build/mutants/<id>``, elaborates both builds of the copy
with slang and then checks the row as its check column says. The fault goes
on the recorded line while that line still holds the old text. After later
edits the line is followed through the diff from the file as it stood when
the row was committed, and only then by its text, which must be unique, so a
row whose text occurs more than once in its file (M38) still lands on its own
line.

A ``test`` or ``waived`` row runs its catching test in the copy. A failing
test kills the mutant. A build error or a wall-clock time-out (2,400 seconds)
is no kill, while the harness's cycle watchdog is. A top-level suite run for a
mutant stops at its first failure (``--fail-fast``), because one failure kills
the mutant. For the same reason ``run.sh`` sets ``MW_STOP_AT_FAILURE=1``, which
makes the decoder bench stop at its first failed case and the combiner bench at
its first error, and passes ``+stop_at_failure`` to the SystemVerilog benches,
so that the x buffer bench finishes at its first error. Without it, as in
``make test``, these benches run every case.
The copy's make runs without the flags of the make that called it,
so a catching test of several parts (``test-decode`` builds and runs the
decoder at 16 and then at 4 lanes) also stops at the first part that fails,
even under the ``make -k`` of CI. The copy of a killed row is deleted and its
``run.log`` kept.

A ``proof`` row runs ``dv/mutants/equiv.sh`` once for each of its lines in
``dv/mutants/proofs.tsv``, in order, and fails at the first that does not
prove. Each line gives the build, the options of ``equiv.sh`` (a dash for
none), the unit and its parameters (a dash for none), for example::

   M74	large	--passes	mw_seq_store	LANES=16 DEPTH=4

The rows run in the order of their first line in ``proofs.tsv``, which
lists M38's large-build proof first because it is the longest.

Before the proofs, ``run.sh`` reads slang's syntax tree of each build
(``--ast-json`` with source information) and fails the row if a build that
elaborates the mutated line has no line. Each proof runs under ``ulimit -v
7000000`` (``MUTANT_PROOF_MEMORY``) with two eqy jobs (``EQUIV_JOBS``).

A row does not build when slang rejects its copy in either build. Such a
copy fails ``make lint``, ``make elab`` and synthesis, which read the RTL with
slang, so it is not a design that the flow can ship, even where Verilator's
harness build accepts it. ``run.sh`` reports the slang errors and fails the
row. M28, M65, M81 and M87 run a generate loop one pass past its end, and
slang rejects the constant selects of that pass (``-Wrange-oob`` and
``-Windex-oob``). The language gives such a pass a meaning, because a write out
of range is dropped and a read out of range gives x, so these rows are
``proof`` rows whose lines read both copies with those two diagnostics as
warnings (``equiv.sh --out-of-range``), and ``run.sh`` elaborates their copies
the same way. Verilator does not give such a copy the language's meaning.
With M28 applied it lets the replica that the loop places past its end drive
in-range bits (it warns ``MULTIDRIVEN``) instead of dropping the out-of-range
writes, and ``test-xbuf`` then fails, so a test result on such a copy says
nothing about the RTL.

Every run writes the row's outcome to ``build/mutants/outcome/<id>``, and
``run.sh`` exits with 0 for a kill, a proof or a waived survivor, 1 for any
other survivor, a missing proof line or a proof that fails, and 2 for a row
that does not apply or build, a malformed proof line, a check column that is
none of the three, or a time-out.

Running the table
~~~~~~~~~~~~~~~~~

``make mutants`` runs every row of the table and then counts the outcome files
of the rows it ran, in one line of the form::

   mutants: <rows> rows, <killed> killed, <proved> proved, <waived> waived, <failed> failed

It fails if a ``test`` row survives, a proof fails, a row does not apply or
build, a check column holds anything else, a row wrote no outcome, or more
than two rows of the table are waived. Each failure and each waived survivor
is printed above the count. A row's own failure does not stop the others, so
the count is always printed, except when a catching test fails on the RTL,
because a row is never run against a test that failed. To run a few rows the
same way, name them in ``MUTANT_ONLY``::

   make mutants MUTANT_ONLY="M5 M35 M21"

A row that fails after a real effort stays in the table and is listed in
``dv/tests/known_issues.txt`` as ``mutant <id> # <reason>``. The count marks
it as listed, and ``make mutants`` still fails on it.

CI runs the rows in the same make as the tests. A ``test`` or ``waived`` row
waits for its own catching test, or for a top-level row for the harness build
and the packed cases, so that the copies find the objects of the unchanged RTL
in ccache. In that make every other ``test`` or ``waived`` row also waits for
both top-level harnesses. The ``proof`` rows run from one job of the make
(``mutant-proofs``), two at a time through ``xargs -P 2``, because one proof
can take several GB. They need no harness, and ``.ci/run`` names
``mutant-proofs`` as its first goal, so that M38's large-build proof, the
longest single job of CI, starts at once beside the large harness build. A
place that comes free takes the next row at once, so the slowest proof, which
``proofs.tsv`` lists first, runs beside all the others. A chain of make targets
would not do this, because make comes back to the next row of a chain only
after it has walked its goals again.

Make starts every target that is ready in its walk before it comes back to
one that has become ready since, so the order of the walk decides which long
job runs beside which. When one make runs both ``test`` and ``mutants``, as in
CI, only the proofs, the case packing, both harness builds, the small suite and
its seeds start at once. The unit tests, the model checks, lint, elab, formal,
``make gate-rtl``, the large seeds and every row wait for the large harness, so
that the large suite leads the walk as soon as its harness is built and does
not queue behind hundreds of short jobs. The rows are walked with the
top-level rows first and then by the cost of their catching test (``test-xbuf``
first). ``.ci/run`` gives make one job more than the machine has cores, because
the proof job spends most of its time on one single-threaded proof.

Rows killed by a checker
~~~~~~~~~~~~~~~~~~~~~~~~

Rows M62, M73 and M78 change no value that leaves the engine, so they are
killed by a bound checker and not by a wrong result.

M73 and M78 keep the tile entry store's read port turn with one reader,
which then wins whenever both readers want the port. Both readers still
drain, so results and records do not change. ``a_turn`` of the store
checker states the round-robin rule of the port, that a reader refused the
port gets it in the next cycle, and it fails at cycle 1,424 of
``run large_tiles`` in ``test-top-large`` on either mutant (reader 0 for
M73, reader 1 for M78).

M62 widens the x buffer's job start to ``job_valid | job_ready``. The
command processor offers a job only while no job is active, and the
sequencer is ready only while it is idle, so neither signal is high during a
job and a write of ``SLEEP_EN`` in mid-job is sampled by neither design
before the next job start. Between jobs, the mutant samples ``SLEEP_EN``
in any cycle in which the x buffer's clock runs, for example in the cycles
after a change of ``ECC_ENTRY``, and then puts the x macros outside the
extents to sleep although the value sampled at the last job start is clear.
The interface specification forbids that. No write of ``SLEEP_EN`` changes
a job's results, because a sleeping macro keeps its contents, so the
mutant is seen only by ``a_x_awake_when_clear`` of ``mw_sleep_chk``. In
``test-top-small`` it fails first in the ``registers`` test, whose
``ECC_ENTRY`` walk ends while the x buffer's clock is held open for four
idle cycles, and the next transfer writes ``CTRL.SLEEP_EN``.
``sleep_write small_sleep_write`` makes such writes on purpose and fails
on the mutant before the first job. A copy of that test without the step
before the first job, which no make target builds, failed between jobs.

Equivalent mutants
~~~~~~~~~~~~~~~~~~

A survivor that no test can reach is proved with ``dv/mutants/equiv.sh
[--shallow] [--passes | --miter] <id> <module> [PARAM=value ...]``. It reads an
original and a mutated copy of the RTL with ``read_slang``, which flattens the
module with every module below it, so that only the memory macro models are
black boxes, and it compares the two under the parameters given. Without
``--passes`` or ``--miter`` eqy proves every partition. With ``--passes`` one
Yosys run pairs every signal of the same name in both copies
(``equiv_make``), merges logic that is identical in both (``equiv_struct``),
proves each pair from its input cone (``equiv_simple``) and the remainder by
induction (``equiv_induct``), and fails unless every pair is proved
(``equiv_status -assert``). If the merge pairs two signals that differ inside
the mutated logic, the run is repeated without it. Every output and every
register of both copies is a pair, so the proof shows that the two copies,
started in the same state, never differ. It takes minutes on a unit where eqy
does not finish: eqy split ``mw_racc`` into 8,165 partitions and had proved
141 of them after 20 minutes. A proof holds for the parameters it was run
with. ``--shallow`` keeps the hierarchy (``read_slang --keep-hierarchy``) and
boxes every module below the unit, which is sound only when the mutated line
is in the unit's own file, and ``equiv.sh`` refuses it unless that file
holds the unit alone. Note that ``equiv_induct`` has no model of a boxed
module, so a ``--shallow`` run stops on any pair that ``equiv_simple`` leaves.
Such a run fails and proves nothing.

Both eqy and ``--passes`` pair each register with the register of the same
name in the other copy, so they cannot prove a fault in a reset value: that
pair differs after every reset, even when nothing reads the difference.
``--miter`` pairs no register by name. Yosys flattens both copies and cuts
out every macro, so that a macro's inputs become outputs that must agree and
its outputs become inputs that both copies share, matched by instance name.
It then joins the two copies in a miter (``miter -equiv``) whose assertion
fails when any output differs. Both copies start with every register at zero
and take any inputs from there, resets included, and the few x constants
(unused bits of macro words and out-of-range selects) read as zero in both.
SymbiYosys proves the assertion with ABC: ``lcorr`` merges the
registers that induction shows equal in both copies, and ``pdr`` finds an
invariant for the rest. ``pdr`` alone had not finished after 40 minutes on
``mw_xbuf`` with the small build's parameters.

With ``--shallow --miter`` the modules below the unit are cut out like the
macros, except those named by ``--open`` (``--open mw_rd_mgr``), which are
flattened into the unit. The cut is sound because a cut-out module is the same
in both copies, so equal inputs give equal outputs, and its outputs are free
inputs that both copies share. A module that carries the mutated logic's
difference on its inputs, without changing any output, must be opened,
because the cut requires its inputs to agree. The miter writes a
counterexample with the Yosys simulator (``vcd_sim``), because yices broke off
while replaying one on the large build's x buffer.

Every row that no test kills is listed below. All are ``proof`` rows but
M48, which is waived. In the CI run of commit 84ced81 every one of them
proved (M48 survived its test), and ``make mutants`` gave 100 rows, 85
killed, 14 proved, 1 waived and 0 failed. Unless the row says otherwise, the
times are those of each proof line in ``make mutants MUTANT_ONLY="M13 M18
M21 M26 M27 M35 M47 M68 M74"`` on commit bcefb80, run two at a time on a
shared machine. The lines of M28, M65, M81 and M87 and the M21, M38 and M47
lines of ``proofs.tsv`` were timed as ``/usr/bin/time dv/mutants/equiv.sh``
with the line's options, unit and parameters on the RTL of commit 9490dca,
each under ``ulimit -v 7000000``.

.. list-table::
   :header-rows: 1

   * - Row
     - Proof lines
     - Why the fault changes nothing
     - Time (small, large)
   * - M13
     - ``--miter`` on ``mw_cmd_dsc``, both builds
     - The error flag is cleared in ``D_REQ``, the only way into ``D_DATA``
       and ``D_CHECK``, and read only in ``D_CHECK``, so its reset value never
       reaches an output. The same miter fails on M12 with a counterexample at
       step 5
     - 18 s, 15 s
   * - M18
     - ``--shallow --passes`` on ``mw_seq_walk``, both builds
     - The wider zero fill makes a 112-bit concatenation, and the 48-bit
       ``w_bytes`` keeps only its low bits, which are the same zeros,
       ``job_w`` and ``3'b000``
     - 7 s, 26 s
   * - M21
     - ``--shallow --miter --open mw_rd_mgr`` on ``mw_fetch``, both builds
     - The address reaches only the grant multiplexer of the port's read
       manager, which selects the table client only while its request valid
       is set, and that valid is tied low on every port but port 0. The same
       miter fails on M11 with a counterexample
     - 21 s, 77 s
   * - M26
     - ``--passes`` on every width and depth of ``mw_ram_1r1w`` and
       ``mw_ram_sp`` that a build uses, 9 in the small build and 10 in the
       large
     - The extra pass of the loop in ``mw_sel`` takes the default arms, which
       equal those of the last macro kind, so its cost ties and the strict
       comparison never picks it
     - 57 s for all 19 lines
   * - M27
     - ``--shallow --passes`` on ``mw_racc_ctx``, both builds (one parameter
       set)
     - The wider zero fill is cut back to the width of the slot flags, which
       again read ``8'b0000_0001``
     - 15 s, 15 s
   * - M35
     - ``--shallow --passes`` on ``mw_comb_order``, both builds
     - ``free_count >= 2`` and ``free_count > 2`` differ only at 2, where the
       else branch also gives two starts. The run with the merge stops on a
       boxed module, and the run without it proves the row
     - 6 s, 51 s
   * - M28
     - ``--out-of-range --shallow --passes`` on ``mw_xbuf``, both builds
     - The replica that the loop places past its end drives only selects out
       of range, whose writes are dropped, so nothing of it is left after
       cleanup
     - 16 s, 129 s
   * - M38
     - ``--shallow --passes`` on ``mw_comb``, both builds
     - The extra loop pass reads a pick bit past the last adder, which gives
       x, and the pass adds no logic that reaches a paired signal
     - 151 s, 1,403 s
   * - M47
     - ``--shallow --passes`` on ``mw_xbuf``, both builds
     - The loop sets every bit of the default
     - 11 s, 125 s
   * - M48
     - Waived. On the RTL of commit 9490dca, ``dv/mutants/equiv.sh
       --shallow --miter --open mw_xbuf_replica,mw_fifo`` on ``mw_xbuf``
       proved the small build's parameters in 62 s, and the same miter failed
       on M29 with a counterexample. The line is not in ``proofs.tsv``, so
       CI does not run it
     - The register loads in the same edge as the injection mode, and a flip
       uses it only with an armed double injection, so its reset value never
       reaches an output. The large build's miter was stopped after about 16
       minutes without a verdict, because about 2,300 register pairs of the
       banks' write data need PDR to find the load FIFO's invariant, and the
       flattened ``--miter`` run was stopped at 15.2 GB while Yosys built it.
       ``test-xbuf`` runs on the row in CI and it survives
     - 62 s (small, not in CI)
   * - M65
     - ``--out-of-range --shallow --passes`` on ``mw_spmv_top``, both builds
     - The clock gate that the loop places past its end takes an enable out
       of range and drives a gated clock out of range, whose write is
       dropped, so nothing of it is left after cleanup
     - 24 s, 77 s
   * - M68
     - ``--shallow --passes`` on ``mw_racc``, both builds (one parameter set)
     - The extra loop pass writes past the end of each tag vector, and such a
       write is dropped
     - 2 s, 2 s
   * - M74
     - ``--shallow --passes`` on ``mw_seq_store``, large build only
     - Only the large build's store has the RAM branch that holds the line.
       The line changes only ``room``, which drives no logic and is read by
       the bound checkers alone
     - 5 s (large)
   * - M81, M87
     - ``--out-of-range --passes`` on ``mw_seq_store``, the large build for
       M81 (its RAM branch) and the small build for M87 (its register
       branch)
     - The third reader that each loop adds writes only out of range. The
       few wires left of it are read by nothing, and the cell counts of both
       copies are the same
     - 6 s each

Formal proofs
-------------

``make formal`` proves, with SymbiYosys, the properties that simulation
misses most easily: that no word is lost, duplicated or reordered, that no
context is owned twice, and that the handshakes keep their rules. Each
proof has a wrapper in ``dv/formal/`` that instantiates the unit at small
parameters, constrains its inputs with assumptions and states the properties
as immediate assertions, because Yosys takes neither implications nor
sequences. The same properties are written as concurrent SVA in the bound
checkers of ``dv/chk/`` and run in the Verilator tests.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and parameters
     - Properties
     - Engine
   * - ``mw_ecc_x``
     - ``mw_ecc_enc``, a two-row ``mw_xbuf_bank`` and ``mw_ecc_dec``
     - For every 64-bit value, a word with no flip reads back unchanged,
       every single flip in bits 71:0 is corrected and every double flip is
       flagged uncorrectable
     - ``abc bmc3``, depth 8
   * - ``mw_ecc_y-value``
     - The y word as ``mw_ybuf_store`` writes it, in a two-row
       ``mw_ybuf_bank``, flips in bits 71:0
     - For every value and every pair of row tile tags, a word of the
       current row tile reads back right after one flip and is failed after
       two, and a word of an earlier row tile is never used
     - ``abc bmc3``, depth 8
   * - ``mw_ecc_y-word``
     - As ``mw_ecc_y-value``, flips anywhere in bits 79:0
     - The same properties over the whole word, tag included
     - ``abc bmc3``, depth 8
   * - ``mw_fifo-reg``
     - ``mw_fifo``, ``WIDTH`` 4, ``DEPTH`` 4 (register array)
     - Words leave in push order, ``count`` equals pushes minus pops, no
       push when full, no pop when empty, ready whenever there is room,
       nothing moves during a flush, valid within three cycles of a held
       word, and the output held while stalled
     - ``abc pdr``, prove
   * - ``mw_fifo-ram``
     - ``mw_fifo``, ``WIDTH`` 1,025, ``DEPTH`` 4, so that the RAM and output
       stage branch is built on the ``fakeregfile`` models
     - As ``mw_fifo-reg``, with the data compared in bits 3:0
     - ``abc pdr``, prove
   * - ``mw_comb_free-contexts5``
     - ``mw_comb_free``, 5 contexts, 2 retire ports
     - A context handed out is never held already, the two handed out in
       one cycle differ, and the free count plus the held contexts always
       equals the context count
     - ``abc pdr``, prove
   * - ``mw_comb_free-contexts4``
     - ``mw_comb_free``, 4 contexts, 1 retire port
     - As above
     - ``abc pdr``, prove
   * - ``mw_pwr``
     - ``mw_pwr`` with ``LANES`` 4
     - ``qaccept_n`` falls only during a request, from the run state, after a
       deciding cycle with ``quiet`` set and no register write, and rises
       only after the request is withdrawn. ``qdeny`` rises only during a
       request while ``qaccept_n`` is high and falls only after the
       withdrawal. Never accept and deny together, the run state after
       reset, an answer within three cycles of a request and the run state
       within three cycles of a withdrawal, no start allowed unless the
       synchronized request is high and the channel runs, and ``qactive``
       equal to the registered pending work or ``s_apb_psel``
     - ``abc pdr``, prove
   * - ``mw_rd_mgr-axi``
     - ``mw_rd_mgr``, 3 clients, 32 bursts outstanding
     - ``arvalid`` held until ``arready`` with every AR field stable, no AR
       and no ``rready`` in reset, ``rready`` low only while an error beat
       that is not the last is passed on, at most 32 bursts between AR and
       the last R beat, and one granted client at most, a requesting one
     - ``abc pdr``, prove
   * - ``mw_rd_mgr-frame``
     - ``mw_rd_mgr``, 3 clients, 4 bursts outstanding
     - For one burst picked freely: its client receives exactly its length
       in beats, the last one by count, each with the error flag of the
       memory's response or of the early and late ``rlast`` rules of the
       interface specification's Errors section, zero data on a beat the
       manager makes, and ``rready`` high unless the memory ended the burst
       early. The clients end the bursts in the memory's order
     - ``abc pdr``, prove
   * - ``mw_wr_mgr``
     - ``mw_wr_mgr``, 32 writes outstanding
     - ``awvalid`` and ``wvalid`` held until ready with every AW and W field
       stable, no AW, W or ``bready`` in reset, ``bready`` high after it, and
       at most 32 writes between AW and B
     - ``abc pdr``, prove

Every proof passed in the CI run of commit 84ced81 (11 of 11). The times
below were measured with ``make formal -j2`` on commit 7748b77, whose RTL is
that of the release, on 6 cores shared with other jobs, where the whole run
took 2 minutes 1 second.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Time
   * - ``mw_ecc_x``
     - Pass, depth 8
     - 16 s
   * - ``mw_ecc_y-value``
     - Pass, depth 8
     - 18 s
   * - ``mw_ecc_y-word``
     - Pass, depth 8
     - 22 s
   * - ``mw_fifo-reg``
     - Pass
     - 6 s
   * - ``mw_fifo-ram``
     - Pass
     - 14 s
   * - ``mw_comb_free-contexts5``
     - Pass
     - 37 s
   * - ``mw_comb_free-contexts4``
     - Pass
     - 6 s
   * - ``mw_pwr``
     - Pass
     - 2 s
   * - ``mw_rd_mgr-axi``
     - Pass
     - 43 s
   * - ``mw_rd_mgr-frame``
     - Pass
     - 45 s
   * - ``mw_wr_mgr``
     - Pass
     - 20 s

The wrappers assume that reset is asserted in the first cycle and that the
other side keeps its own rules. In the Q-channel proof the controller holds
``qreq_n`` high in reset, lowers it only in the run state and raises it only
once the request is accepted or denied, as the AMBA Low Power Interface
specification's Q-channel section requires. The memory side of ``mw_rd_mgr``
returns data only while a burst is outstanding, counted by its own ``rlast``,
which it sets freely, so bursts that it ends early or late are part of both
read manager proofs. That of ``mw_wr_mgr``
responds only to a write whose address and last beat it has taken. The
combiner takes no more contexts than are free and retires only contexts it
holds, each once.

The Q-channel proof takes ``quiet`` as an input, so it shows that
``qaccept_n`` falls only after a deciding cycle with ``quiet`` set. That
``quiet`` means no pending work and no running job is up to ``mw_cmd``, which
no proof covers.

The FIFO, the free list, the Q-channel and the managers are proved unbounded
by ``abc pdr``. The wrappers of the two managers state the count of their
tracking FIFO as an invariant, by a hierarchical reference. Without it the
read manager proof took from 79 s to over 300 s as the machine load changed,
and the write manager proof did not finish in 300 s. The read manager's
wrapper also states how fills and drops shift that count against the bursts
outstanding, and its frame task states the followed burst's tracker entry and
slot and how its beats at the memory and at the client relate. These
invariants only help the proof and have no bound checker. The frame task uses
a 4-deep tracker, because with 32 entries it did not finish in 600 s. The
framing logic does not depend on the depth, but a fault that shows only with
more than 4 bursts outstanding is left to ``mw_rd_mgr-axi`` and the bound
checkers.

The SECDED proofs are bounded. K-induction with yices did not finish the x
word in 300 s, and ``abc pdr`` did not finish the y word in 300 s and took
28 s on the x word in one run and 169 s in another at a higher load. A
bounded check with ``abc bmc3`` decides either in seconds. The wrapper writes
one word to row 0 of the bank and reads it back in alternate cycles from the
first cycle. Every value, tag and flip position is a constant chosen by the
solver, so from the fourth cycle the state repeats every two cycles, and a
depth of 8 reaches every state the wrapper can reach. The bounded proof is
therefore complete for the wrapper.

The y word holds the value in bits 63:0, the check bits in bits 71:64 and
the row tile tag in bits 79:72, under one Hsiao code over the value and the
tag. The wrapper encodes the word as ``mw_ybuf_store`` does and decodes it
through ``mw_ybuf_bank``. The tag is under the code rather than under a
parity bit of its own, because two flips in the tag leave a good parity (tag
0xFE written and current, flips of bits 73 and 76 read as 0xEC), so a
current word would be dropped or a word of an earlier row tile used.

.. list-table::
   :header-rows: 1

   * - Proof
     - Concurrent SVA
     - Run in
   * - ``mw_ecc_x``, ``mw_ecc_y-value``, ``mw_ecc_y-word``
     - ``mw_ecc_chk`` on ``mw_xbuf_bank`` and ``mw_ybuf_bank``: every written
       word that decodes clean is decoded again with one and two flips at
       random positions of the whole stored word, the y word's tag included
     - ``make test-top-small``, ``make test-top-large``
   * - ``mw_fifo-reg``, ``mw_fifo-ram``
     - ``mw_fifo_chk``: the scoreboard, count, full, empty, flush, valid and
       hold properties
     - ``make test-fifo`` and every test of a unit with a FIFO
   * - ``mw_comb_free-*``
     - ``mw_comb_free_chk``, and the free count and allocation properties of
       ``mw_comb_chk``
     - ``make test-comb``, ``make test-top-small``, ``make test-top-large``
   * - ``mw_pwr``
     - ``mw_pwr_q_chk``, which also checks the controller rules that the
       testbench must keep, and ``mw_pwr_chk``
     - ``make test-pwr`` (no request is made there), ``make test-top-small``,
       ``make test-top-large`` (the ``qchan`` and ``qidle`` runs)
   * - ``mw_rd_mgr``
     - ``mw_rd_mgr_axi_chk`` and ``mw_rd_mgr_chk``
     - ``make test-fetch``, ``make test-top-small``, ``make test-top-large``
   * - ``mw_wr_mgr``
     - ``mw_wr_mgr_chk``
     - ``make test-top-small``, ``make test-top-large``

Every proof has a time-out of 600 s in its ``.sby`` file, several times its
run time on an idle machine, because CI runs the proofs beside the tests.
``dv/formal/run.sh`` prints each proof as it starts and its verdict with the
mode and time as it ends. A proof that fails, errors, times out or ends
without a verdict fails ``make formal``, which runs every proof before it
fails. A proof in ``FORMAL_KNOWN`` of ``dv/formal/formal.mk`` is printed as
``KNOWN`` with its reason and the failing assertions when it fails, and as
``UNEXPECTED PASS`` when it passes, and you should then remove it from the
list. You can run one proof with ``make formal-mw_fifo-ram``, and find its
log and any counterexample trace under ``$(BUILD)/formal/``.

Coverage
--------

``make coverage`` measures Verilator line and branch coverage of ``rtl/`` and
counts the functional bins of the testbench. It builds the unit benches and
both top-level harnesses with ``--coverage-line``, runs the unit tests and the
CI suite of each build on them, merges the data with ``verilator_coverage``
and prints a table of files and a table of bins. It exits with status 1 when
a file of ``rtl/`` is below 90% of its line points or of its branch points,
when a bin has no hit, or when a suite fails or leaves no data, unless the
file or bin is listed as known in ``dv/cov/waivers.txt``::

   make coverage TB_JOBS=3 TB_COMPILE_JOBS=3

The harnesses are built in ``$(BUILD)/tb-cov-large`` and
``$(BUILD)/tb-cov-small`` and the unit benches in ``$(BUILD)/cov/unit``, so
the plain builds are left alone. The harnesses are compiled at ``-O1``
(``COV_TB_OPT``) where the plain ones use ``-O2``, because the coverage
counters make the per-cycle code large enough that its optimization took
most of the large build's time. Verilator places the points before the C++
is compiled, so the level does not change them. ``make cov-top-small``, ``make
cov-top-large``, ``make cov-units`` and ``make cov-test-racc`` (and so on for
each unit test) run one part, and the report then reads whatever data is in
``$(BUILD)/cov/data``.

Line and branch points
~~~~~~~~~~~~~~~~~~~~~~

Verilator places a line point on every block of statements and a branch
point on each arm of every ``if`` and ``case``. A point that occurs in several
instances, parameter sets, builds or benches counts as one point, covered
when any of them covers it. ``dv/cov/cov_report.py`` takes the hierarchy and
module out of each point's key before ``verilator_coverage --write`` merges
the files, then hands each file's points to ``verilator_coverage`` for its
summary. The sources annotated with their counts are written to
``$(BUILD)/cov/annotated``, where an uncovered point is marked ``%000000``.

Each unit bench is built with ``dv/cov/mw_cov_dump.sv`` bound to its top,
and the final block of that module writes the data. The decoder and stream
fetch benches never call the model's ``final()``, so they add no data, and
those units are measured by the top-level suites alone. The harness writes
the data of every simulation when it is destroyed, and only when
``MW_COV_DIR`` names a folder, so the coverage harnesses can also run the
plain suites.

``dv/cov/waivers.txt`` holds the exclusions and known shortfalls, one per
line with a reason after ``#``. The report prints every entry that applies as
``EXCLUDED`` or ``KNOWN`` and fails on an exclusion that matches no point.

.. list-table::
   :header-rows: 1

   * - Line
     - Effect
   * - ``exclude rtl/<file>:<line> line`` or ``branch``
     - Takes the points of that kind on that line out of the count. Only a
       point that cannot be reached by design, such as a default arm, is
       excluded.
   * - ``known rtl/<file>``
     - The file may stay below 90%.
   * - ``known bin <name>``
     - The bin may stay without a hit.

Functional bins
~~~~~~~~~~~~~~~

The bins are counted in ``dv/tb/tb_cover.cpp`` from what the harness sees:
the case image, the APB writes, the AXI traffic of the memory model and the
records. When a case is loaded, the harness reads each job's descriptor, lane
table and tile table from the image, maps every region to its read client,
and replays the dealing rule and the summation order over the streams to
find the job's tile shape, row classes and special values. A job adds these
bins when its record returns ``OK``. A job posted into a ring that has wrapped
adds no bins, because its descriptor is read from the entry of an earlier job. Every harness writes the full list of
bins, so a bin that no run hits still appears with a count of 0.

.. list-table::
   :header-rows: 1

   * - Bins
     - Hit when
   * - ``job <build> <precision> <format>``
     - A job of that kind ends with ``OK``
   * - ``tile one column tile``, ``several column tiles with W above half the
       tile``, ``buffer halves``, ``several row tiles``
     - N ≤ W; N > W and W above half the tile entries; N > W and W at most
       half; M > H
   * - ``tile narrow tile with SLEEP_EN``, ``SLEEP_EN on``, ``SLEEP_EN off``
     - A job with a tile width at most a quarter of the tile entries runs with
       ``SLEEP_EN`` set; any job runs with ``SLEEP_EN`` set or clear when its
       descriptor is read
   * - ``row zero-length``, ``single nonzero``, ``one block``, ``several
       blocks``, ``every lane``, ``several column tiles``, ``empty run``,
       ``back-to-back single nonzero``
     - A row start of LENGTH 0; a row with one nonzero in a tile; a
       block-format row of one block of two to eight, or of a row start and
       continuations; a row dealt to every lane in one tile; a row with
       nonzeros in two or more column tiles; an empty-run entry; at least
       twice ``LANES`` consecutive rows of one nonzero each
   * - ``multiplier NaN``, ``infinity``, ``zero times infinity``,
       ``subnormal``, ``overflow``
     - A product with a NaN operand, an infinite operand, 0 × ∞, a subnormal
       result, or finite operands and an infinite result
   * - ``accumulator`` and ``combiner`` ``NaN``, ``infinity``, ``inf - inf``,
       ``sum to zero``, ``subnormal``, ``overflow``
     - An addition inside a segment (accumulator) or between the segment
       sums of a row in one tile (combiner) with a NaN input, an infinite
       input, infinities of opposite sign, nonzero inputs and a zero sum, a
       subnormal sum, or finite inputs and an infinite sum
   * - ``error <status> <format> <where>``
     - A record with that status, for a job of that format, whose error met
       the job before its first value beat returned, after it and before the
       job's first y write address, or after that (during writeback). The
       error's cycle is that of the injected response, and for any other
       error that of the job's last read or y write address before the
       record, since no burst starts after an error.
   * - ``read <client> SLVERR`` and ``DECERR``, ``write y SLVERR`` and
       ``DECERR``
     - An error response on a read beat in the descriptor, lane table, tile
       table, value, index, structure, x or y region of a job, or on a y write
   * - ``ecc x single`` and ``double`` ``replica <r>``
     - An x flip armed through ``ECC_INJECT`` is taken by the next job (a
       single flip with ``OK``, a double flip with ``ECC_ERROR``) and the
       flipped column is read by a lane of replica ``r`` (lane / 8)
   * - ``ecc y single`` and ``double`` ``partial sum between column tiles``,
       ``word during writeback``
     - The same for a y flip, in a job of several column tiles or of one
   * - ``qchannel accept``, ``deny``, ``request while gated``
     - ``qaccept_n`` falls; ``qdeny`` rises; ``qreq_n`` falls after 64 cycles
       with no AXI transaction outstanding. That is past the 32 cycles
       within which every unit clock must stop, but not past a y tag sweep,
       so the bin can be hit while the y buffer's clock still runs
   * - ``reset in mid-job``, ``reset while idle``
     - ``rst_n`` falls with an AXI transaction outstanding, or with none

Some bins of the status cross cannot be hit by design: a descriptor that
fails validation reads no data, and a write error meets its job only in
writeback. They are listed as known in ``dv/cov/waivers.txt`` with that
reason.

Coverage cases
~~~~~~~~~~~~~~

The cases of ``dv/tests/cases/coverage.json`` fill the bins that the other
cases leave empty. They run in the CI suites like any other case.

.. list-table::
   :header-rows: 1

   * - Case
     - Covers
   * - ``small_cov_read_clients`` and ``_block``
     - SLVERR or DECERR on the value, index, structure, tile table, lane
       table, x and y_old reads and on a y write, one job each, then a good
       job, in both precisions
   * - ``small_cov_stall_block``
     - The recovery runs of ``stall_value`` in the block format
   * - ``small_cov_stall_lane_table`` and ``_block``,
       ``small_cov_stall_y_old`` and ``_block``
     - The recovery runs on a lane table read, which comes before the first
       nonzero, and on the last y_old read, which comes during writeback
   * - ``small_cov_bresp_last_write_block``
     - ``bresp_last_write`` in the block format
   * - ``small_cov_prior_write_error`` and ``_block``
     - A write error on job k's last burst while job k+1, a job of one row
       tile and 3,000 rows, is still multiplying
   * - ``small_cov_prior_write_error_slow``
     - The same while job k+1, one row of 300 nonzeros on lane 0, still
       waits for its first value beat (6,000 more cycles on that lane)
   * - ``small_cov_length_one_row_tile`` and ``_block``
     - A lane count one high and an extra row start in a job of one row
       tile, so the error comes before any y write
   * - ``small_cov_desc_invalid_block``
     - Invalid descriptors of block-format jobs, then a valid one
   * - ``large_cov_secded_replicas``
     - Single-bit and double-bit x flips on columns that only lane 15 and
       only lane 8 read, so that the second replica meets them
   * - ``small_cov_ring_wrap``
     - Seven jobs in a descriptor ring of three entries, so that
       ``DRING_CONS`` wraps twice
   * - ``small_cov_read_descriptor``
     - SLVERR on a descriptor's first beat, so that the record carries tag
       0, and DECERR on the next job's last beat, then a good job
   * - ``small_cov_read_descriptor_later_beats``
     - SLVERR on a descriptor's second beat and DECERR on the next job's
       last beat, then a good job
   * - ``small_cov_column_range_first`` and ``_block``,
       ``small_cov_empty_run_zero_first`` and ``_block``
     - A job of one row of five nonzeros, which lane 0 alone receives, with
       every value burst of lane 0 held back 4,000 cycles and an index at
       the tile width or an empty run of 0 rows, so that the error comes
       before any value beat; then a good job
   * - ``small_cov_prior_write_error_slow_block``
     - The block-format form of ``small_cov_prior_write_error_slow``, with
       job k+1 one row of five nonzeros, one block on lane 0
   * - ``small_cov_continuation_zero_block``
     - A ``continuation_zero`` plant between two good block-format jobs
   * - ``small_cov_ecc_count_saturation``
     - 64 jobs under ``ecc_saturate``, each of 4,096 rows with one nonzero
       in the only column and a single-bit flip of that x entry, so that
       ``ECC_STATUS[15:0]`` saturates. Four lanes that share a read count
       it once, so even if every read were shared the 262,144 reads would
       count 65,536 times, one more than 0xFFFF.

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from one run of ``make coverage TB_JOBS=6
TB_COMPILE_JOBS=6`` on commit 2bb148d, the current RTL, on a machine shared
with other runs. It built both coverage harnesses and the ten unit benches,
ran the unit tests, the small CI suite (252 cases) and the large CI suite
(193 cases), and took 18 minutes. Its report, read with the waivers of
0c59dc8, ends with ``coverage: PASS``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
   * - Files of ``rtl/`` at or above 90% of line and branch points
     - 90% lines and branches in every file
     - 56 of the 57 files with points; all points together 885 of 886 lines (99.9%)
       and 1,671 of 1,674 branches (99.8%); ``mw_fp_lzc.v`` branches 75% (3 of
       4), listed as known
   * - Files without a line or branch point
     -
     - ``mw_comb_scan.v``, ``mw_ecc_dec.v``, ``mw_ecc_enc.v``,
       ``mw_fanout_buf.v``, ``mw_fp_csa.v``, ``mw_reset_gate.v`` and
       ``mw_spmv_top.v``, listed as known
   * - Functional bins
     - Every bin hit
     - 111 of 119 hit, the other 8 listed as known because they cannot be hit by
       design

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``mw_clk_gate.v``
     - 100% (1 of 1)
     - 100% (2 of 2)
   * - ``mw_cmd.v``
     - 100% (19 of 19)
     - 100% (58 of 58)
   * - ``mw_cmd_cnt.v``
     - 100% (35 of 35)
     - 100% (28 of 28)
   * - ``mw_cmd_dsc.v``
     - 100% (24 of 24)
     - 100% (28 of 28)
   * - ``mw_cmd_regs.v``
     - 100% (47 of 47)
     - 100% (60 of 60)
   * - ``mw_cmd_wdog.v``
     - 100% (2 of 2)
     - no point
   * - ``mw_comb.v``
     - 100% (47 of 47)
     - 100% (88 of 88)
   * - ``mw_comb_free.v``
     - 100% (8 of 8)
     - 100% (16 of 16)
   * - ``mw_comb_lane.v``
     - 100% (7 of 7)
     - 100% (12 of 12)
   * - ``mw_comb_order.v``
     - 100% (19 of 19)
     - 100% (44 of 44)
   * - ``mw_comb_pick.v``
     - 100% (6 of 6)
     - 100% (4 of 4)
   * - ``mw_decode.v``
     - 100% (33 of 33)
     - 100% (72 of 72)
   * - ``mw_decode_entry.v``
     - 100% (4 of 4)
     - 100% (28 of 28)
   * - ``mw_decode_item.v``
     - 100% (16 of 16)
     - 100% (30 of 30)
   * - ``mw_decode_order.v``
     - 100% (4 of 4)
     - 100% (14 of 14)
   * - ``mw_decode_out.v``
     - 100% (6 of 6)
     - 100% (6 of 6)
   * - ``mw_decode_scan.v``
     - 100% (3 of 3)
     - 100% (6 of 6)
   * - ``mw_decode_window.v``
     - 100% (12 of 12)
     - 100% (12 of 12)
   * - ``mw_fetch.v``
     - 100% (33 of 33)
     - 100% (52 of 52)
   * - ``mw_fetch_block.v``
     - 100% (8 of 8)
     - 100% (14 of 14)
   * - ``mw_fetch_chunk.v``
     - 100% (5 of 5)
     - 100% (14 of 14)
   * - ``mw_fetch_stage.v``
     - 100% (3 of 3)
     - 100% (22 of 22)
   * - ``mw_fetch_stream.v``
     - 100% (21 of 21)
     - 100% (34 of 34)
   * - ``mw_fifo.v``
     - 100% (15 of 15)
     - 100% (40 of 40)
   * - ``mw_fp_add.v``
     - 100% (12 of 12)
     - 100% (64 of 64)
   * - ``mw_fp_lzc.v``
     - no point
     - 75.0% (3 of 4)
   * - ``mw_fp_mul.v``
     - 100% (12 of 12)
     - 100% (40 of 40)
   * - ``mw_fp_round.v``
     - no point
     - 100% (12 of 12)
   * - ``mw_fp_unpack.v``
     - no point
     - 100% (10 of 10)
   * - ``mw_lane.v``
     - 100% (31 of 31)
     - 100% (44 of 44)
   * - ``mw_pwr.v``
     - 100% (9 of 9)
     - 100% (14 of 14)
   * - ``mw_racc.v``
     - 100% (14 of 14)
     - 100% (32 of 32)
   * - ``mw_racc_ctx.v``
     - 100% (14 of 14)
     - 100% (38 of 38)
   * - ``mw_racc_pool.v``
     - 100% (4 of 4)
     - 100% (10 of 10)
   * - ``mw_racc_rob.v``
     - 100% (2 of 2)
     - 100% (14 of 14)
   * - ``mw_ram_1r1w.v``
     - 100% (1 of 1)
     - 100% (2 of 2)
   * - ``mw_ram_sp.v``
     - 100% (1 of 1)
     - 100% (2 of 2)
   * - ``mw_ram_stack.v``
     - 100% (2 of 2)
     - 100% (4 of 4)
   * - ``mw_rd_mgr.v``
     - 100% (11 of 11)
     - 100% (30 of 30)
   * - ``mw_seq.v``
     - 97.6% (40 of 41)
     - 97.2% (35 of 36)
   * - ``mw_seq_store.v``
     - 100% (13 of 13)
     - 100% (42 of 42)
   * - ``mw_seq_tbl.v``
     - 100% (14 of 14)
     - 100% (24 of 24)
   * - ``mw_seq_tiles.v``
     - 100% (11 of 11)
     - 100% (22 of 22)
   * - ``mw_seq_walk.v``
     - 100% (28 of 28)
     - 100% (42 of 42)
   * - ``mw_seq_xload.v``
     - 100% (32 of 32)
     - 100% (54 of 54)
   * - ``mw_sync.v``
     - 100% (1 of 1)
     - 100% (2 of 2)
   * - ``mw_wr_mgr.v``
     - 100% (13 of 13)
     - 100% (34 of 34)
   * - ``mw_xbuf.v``
     - 100% (36 of 36)
     - 98.5% (65 of 66)
   * - ``mw_xbuf_bank.v``
     - 100% (3 of 3)
     - 100% (6 of 6)
   * - ``mw_xbuf_lane.v``
     - 100% (26 of 26)
     - 100% (30 of 30)
   * - ``mw_xbuf_replica.v``
     - 100% (19 of 19)
     - 100% (22 of 22)
   * - ``mw_ybuf.v``
     - 100% (10 of 10)
     - 100% (26 of 26)
   * - ``mw_ybuf_bank.v``
     - 100% (2 of 2)
     - 100% (4 of 4)
   * - ``mw_ybuf_flags.v``
     - 100% (23 of 23)
     - 100% (38 of 38)
   * - ``mw_ybuf_store.v``
     - 100% (29 of 29)
     - 100% (58 of 58)
   * - ``mw_ybuf_upd.v``
     - 100% (61 of 61)
     - 100% (90 of 90)
   * - ``mw_ybuf_wb.v``
     - 100% (33 of 33)
     - 100% (74 of 74)

The missed line and branch of ``mw_seq.v`` are the table read error arm of
the error priority. A table beat with an error raises the read manager's
registered error flag in the cycle the sequencer can first take it, so the
read manager's arm always wins. The missed branch of ``mw_xbuf.v`` is the arm
for a buffer of one half, which neither build has.

The uncovered branch of ``mw_fp_lzc.v`` is the all-zero arm of the count
(source line 39). The adder and the multiplier append ones below the value
they count, so they cannot present zero. The row accumulator's pool presents
zero only with all 24 of its entries in use, which its space check allows but
no test reaches. A probe of the pool count in a copy of the accumulator bench
that no make target builds, with its eight profiles and five more full-rate
profiles of long and mixed segments, found at most 16 entries in use, so the
file is listed as known.

The two bins of ``ECC_ERROR`` before the first nonzero are hit by the
SECDED cases and are not listed. The moment of an error that is not an
injected response is the job's last read address, and in these jobs every
read address issues before the first value beat returns.
