Design review
=============

The architecture plan was reviewed before design work by working concrete
cases through it: operations that meet on one piece of state, full queues,
errors and resets in mid-operation, and the rate and latency budgets. Each row
below is a fault that the review could show with a failing case. The plan
was changed for each one, and the last column names the test or run that
covers it in this repository. Rows R1 to R13 come from the first review of the
plan, S1 to S5 from a second one, and P1 to P12 from a review of the power,
counter and Q-channel specification before the power manager was built.
Rows T1 to T21 come from a review of the changes made for the
block-interleaved throughput (the x bank slice ports, a second x load in
flight, the end-of-walk flag and the decoder's time skip), done by reading
the RTL, the checkers and the testbench, with no simulation. A row of
severity *Holds* records a case that the review worked through and found
correct, and its fix column says why. Rows T22 and T23 are
weaknesses shown by the cycle account of ``make throughput``. Rows T24 to T43 come from a
review of three later changes, made before their RTL was read: the decoder's
double step (a cycle that serves the lanes due at finish time t also serves
those due at t+1, with deeper lane job queues), the combiner's storage
resized for the decoder's lead, and a second x load in flight with the
first load requested from the descriptor. That review worked from the
specifications alone.
Rows T44 to T47 come from working through the turn that the y buffer's two
update slots take on a shared bank, made after the cycle account showed the
writeback frontier held by an update that waited in slot 1.
Rows W1 to W6 come from working the transfers that the job watchdog did not
cover through concrete cases, before the descriptor read and write port
watches were written.
Row W7 comes from reading the command processor against the Fatal stop
rules after those watches were in place.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Writeback waited for the decoder to check the whole tile. In the large
       row-interleaved benchmark (one tile of 7,143 rows) writeback then ran
       after the lanes, giving about 74% of peak against 85%.
     - High
     - Writeback follows the completion frontier without waiting for the
       length check. "No stray write" means no write outside the job's y rows
       and completion slot and none after detection, and the decoder refuses
       a row beyond the row tile before dealing it.
     - ``make throughput`` (row-interleaved: 96.49% of peak on the small
       build and 85.80% on the large build); the length-mismatch cases
       ``nnz_count_high``, ``rows_extra``, ``length_over_width`` and
       ``empty_run_zero`` of ``make test-top-small`` and ``test-top-large``,
       whose write monitor fails on any write outside the job's y rows or
       after the error
   * - R2
     - A 256-entry index FIFO holds two 128-index bursts. With whole-burst
       reservation and 200 cycles of latency a lane got 256 indices per about
       340 cycles, 0.75 nonzeros per cycle.
     - High
     - Lane FIFOs hold 200 cycles of latency plus 64 of queueing plus one
       burst: at least 384 values, 512 indices and 512 structure entries.
     - ``make test-fetch`` (1.00 values per cycle per lane at 200 cycles of
       latency); ``make throughput``
   * - R3
     - In the small build's block benchmark about 4,000 zero-length entries
       per column tile swamp a 128-entry structure FIFO.
     - High
     - Empty-run structure entry and a 512-entry structure FIFO.
     - ``make test-decode`` (runs of 1 and 16,383 rows at tile and lane
       edges); top-level ``empty_runs``; block throughput in ``make
       throughput``
   * - R4
     - The completion frontier could not tell a row that gets no update in
       the last column tile from one still in flight, giving an early write
       or a hang.
     - High
     - The decoder sends the y buffer, in row order, whether each row has a
       nonzero entry in the last column tile.
     - ``make test-decode`` (row marks); top-level ``tile_local_rows``,
       ``zero_single_rows`` and ``long_row_empty_tile``
   * - R5
     - The row benchmark set W = N = 7,143, not a multiple of 32, so its
       descriptor would be refused.
     - Medium
     - W is N rounded up to a multiple of 32.
     - ``make throughput`` (the row matrix has N = W = ``TILE_ENTRIES``)
   * - R6
     - Job k+1 read while job k wrote back, so an error in either left the
       owning job unclear and job k's rows could be lost.
     - High
     - Every transfer and error belongs to one job. Job k+1 reads only after
       job k has issued its last burst, records are written in job order,
       and a late write error of job k aborts job k+1 with its own record.
     - Top-level ``rresp_next_job`` (a read error in the second of two
       jobs) and ``bresp_last_write`` (error on job k's last write, job k+1
       gets ``PRIOR_WRITE_ERROR``)
   * - R7
     - A y read with an uncorrectable error, or a y_old beat with SLVERR,
       inside a burst whose address was already issued: a corrupt row is
       written or the W channel waits forever.
     - High
     - A burst is assembled whole and checked before its address is issued.
     - Top-level ``rresp_y_old``; ``make test-ybuf`` (a double-bit word in
       a row of a burst under assembly: one report of its row, no burst
       offered); top-level ``secded_y`` and ``secded_y_block`` (double-bit
       flips read by the read-modify-write and by the writeback)
   * - R8
     - A doorbell in the cycle the quiescence request is seen, or a resume
       after acceptance, starts a descriptor fetch in the stopped state.
     - High
     - Acceptance and any fetch or resume start come from one registered
       state, and a doorbell then only raises QACTIVE.
     - Top-level ``qchan`` runs, which sweep the request from 8 cycles before
       to 4 after the doorbell and the resume write; the harness fails on any
       AXI valid while accepted
   * - R9
     - In ping-pong mode the sleep rule put the second x half to sleep, so
       the next tile's load was lost.
     - High
     - The sleep extent covers the used part of both halves, and a macro
       wakes before its load.
     - Top-level ``sleep`` runs of ``sleep_halves`` and
       ``sleep_halves_block``; ``make test-xbuf`` loads into a sleeping half;
       the RAM wrapper checker fails on any access to a sleeping macro
   * - R10
     - Six descriptors with a four-slot completion ring: records 5 and 6
       overwrite unread records 1 and 2.
     - Medium
     - Software owns a completion read index, and a descriptor is fetched
       only when a completion slot is free for it.
     - Top-level ``ring slow reader`` (three-slot ring, more jobs than
       slots)
   * - R11
     - The decoder loop as first written (minimum of 16 finish times, tie
       mask, add) needs about 5 ns, two cycles a step.
     - High
     - Countdown replay: the loop is a zero test and a load.
     - ``make test-decode`` (16 tied lanes, 64 steps in 64 cycles);
       ``make synth UNIT=mw_decode`` (meets 2,500 ps before placement)
   * - R12
     - With one x grant per lane per cycle a separable allocator grants about
       90% of cycles, giving about 82% in the large row benchmark.
     - High
     - Each lane presents its two oldest unserved requests and can receive
       two grants per cycle.
     - ``make test-xbuf`` (lowest lane 0.999 requests per cycle, 8 lanes,
       uniform random columns); ``make throughput``
   * - R13
     - Block benchmark, large build: writeback at 2 rows per cycle with
       y_old on one port needs about 2,700 cycles, mostly after the lanes.
     - High
     - Writeback at 4 rows per cycle (large) and 2 (small), y_old spread
       over all ports.
     - Block throughput in ``make throughput``. The y_old staging holds 256
       beats (large) and 128 (small), and on 6143cf0 the large block run
       takes 876 cycles from its last nonzero to the interrupt
   * - S1
     - Two column tiles; a long row is its lane's last entry of tile 0 and
       tile 1 is empty. Tile 0 ends at the decoder while the lane still works
       on the row, tile 1 marks no row as pending, and writeback writes
       α·0 + β·y_old for the row with good status.
     - High
     - The writeback of a row tile starts, and its frontier moves, only
       after every update of the earlier column tiles has been written.
     - Top-level ``long_row_empty_tile``
   * - S2
     - After the Q-channel is accepted the clock may stop, so a doorbell
       write can be lost (PREADY high) or hang the bus (PREADY low) with
       nothing asking for the clock.
     - High
     - QACTIVE is the registered pending-work signal ORed with PSEL, and
       PREADY is held low while accepted, so the waiting write completes
       after the engine leaves quiescence.
     - Top-level ``qchan`` runs, with an APB write waiting while accepted
       and QACTIVE checked against PSEL every cycle
   * - S3
     - A read response that never arrives: the watchdog fires but the abort
       waits forever for the drain, so no record or interrupt is ever seen.
     - High
     - The drain has a time limit. When it expires the engine latches a
       fatal status and the job's tag in registers, raises the error
       interrupt without a memory record and takes no work until reset.
     - Top-level ``lost stall_value`` (a read burst that never returns) and
       ``delay stall_value`` (one that returns after the watchdog)
   * - S4
     - A reset in mid-traffic clears the record of outstanding bursts while
       the fabric still returns their data, which the next job then takes
       as its descriptor.
     - High
     - AXI4 requires both sides of an interface to share a reset. The
       interface specification requires the interconnect ports to be reset
       with the engine, or the reset to be applied only while quiescent.
     - Top-level ``reset reset_traffic``, with the memory model reset
       alongside and an APB access in the first cycle after reset
   * - S5
     - After an error halt the engine could run a stale prefetched copy of a
       descriptor that software rewrote during the halt.
     - Medium
     - A prefetched descriptor that has not started is discarded on halt and
       fetched again after resume; software may edit unstarted entries while
       halted.
     - Top-level ``rewrite stall_value``
   * - P1
     - Large build, ``SLEEP_EN`` set, M = 16,484 with H = 16,384. While row
       tile 0 is still being written back, row tile 1 (100 rows) is
       programmed and its extent is applied, so the macro that holds row
       4,000 sleeps before writeback reads it.
     - High
     - The y extent covers both the row tile being updated and the row tile
       being written back, up to the end of each one's last burst, and is
       dropped only after writeback has read its last row.
     - Top-level ``sleep`` runs of ``sleep_narrow`` and ``sleep_halves``
       (several row tiles, set and clear, bit-identical); the RAM wrapper
       checker's assertion that no access reaches a sleeping macro
   * - P2
     - The Q-channel left reset with ``qaccept_n`` high while the
       specification also suggested resetting the engine while accepted, so
       ``qaccept_n`` could rise while ``qreq_n`` was low.
     - High
     - ``qreq_n`` must be high while ``rst_n`` is low, and a reset without a
       shared interconnect reset is applied after a request was accepted and
       released with the ring disabled.
     - Top-level ``reset_idle power_idle`` and ``qchan`` runs; the harness
       checks every Q-channel transition
   * - P3
     - A job aborts while a lane still holds tiles, so the end of its last
       tile never passes the multiplier and its busy window never closes; its
       nonzero count is also below the nonzeros dealt.
     - High
     - A lane's busy window also ends when an aborted job leaves the
       datapath, and the nonzero equality is promised only for jobs that end
       with ``OK``.
     - Counter checker assertion that every busy window is closed when the
       next job starts; top-level ``counters`` runs (jobs with ``OK``)
   * - P4
     - A doorbell written in the cycle the Q-channel decides could not be
       denied from registered state alone.
     - Medium
     - Any register write in the deciding cycle gets a deny, which the
       decision logic decodes from the APB write.
     - Top-level ``qchan`` runs
   * - P5
     - Read literally, no AXI request may issue while a request is pending,
       so a denied request held low would starve a running job into
       ``TIMEOUT``.
     - Medium
     - Only descriptor fetches and resumes wait; a running job keeps its
       traffic and the request is denied.
     - Top-level ``qidle power_idle`` (request in mid-job, denied, y correct)
   * - P6
     - The accept condition did not say whether a held descriptor or a
       pending record blocks an accept.
     - Medium
     - An accept needs no job active, no descriptor held and no record
       pending, besides the earlier conditions.
     - Top-level ``qchan`` and ``qidle`` runs
   * - P7
     - The high-half latch of the 64-bit counters and the order of a clear
       against an increment were not defined.
     - Medium
     - Each 64-bit counter has its own latch, loaded by a read of its low
       half; a clear wins over an increment and clears the latches.
     - Top-level ``counter registers`` and ``counters`` runs, and
       ``make test-cnt``, which loads every counter short of 2\ :sup:`32`
       and the 64-bit ones short of 2\ :sup:`64` and drives them past it.
       No top-level run drives a counter past 2\ :sup:`32`
   * - P8
     - A ``CNT_CLEAR`` written while a lane's clock is gated would miss a
       counter kept inside the lane.
     - Medium
     - Every counter sits in the command processor, which is never gated.
     - Top-level ``counters`` runs (clear before the last job)
   * - P9
     - Writeback reads y words past M inside a burst; if such a word slept or
       was never written, a good job could report ``ECC_ERROR``.
     - Medium
     - The y extent reaches the end of the last burst, and the y tags are
       swept after reset so every read checks a valid code word.
     - Top-level ``sleep`` runs with M not a multiple of the burst
   * - P10
     - The end of a job in the datapath, which bounds ``CNT_BUSY`` and a
       lane's busy window, was not stated for a record that overlaps the next
       job.
     - Medium
     - No change to ``CNT_BUSY``. The lane counters are checked against
       ``CNT_BUSY`` only as an upper bound.
     - Top-level ``counters`` runs
   * - P11
     - ``STATUS.QACCEPTED`` can never be read as 1, because ``pready`` is
       held low while accepted.
     - Low
     - The bit is removed from ``STATUS``.
     - Not covered
   * - P12
     - An injection that never meets a write of its entry stayed armed
       without a stated end, and bit positions above the top bit of a word
       were undefined.
     - Low
     - An injection stays armed until applied, written 0 or reset. A position
       above the top bit of the word (71 for x, 79 for y) flips nothing.
     - Not covered by a dedicated test
   * - T1
     - A second x load requested while the first runs into the other half
       fails the sequencer checker: its model keeps one outstanding load and
       one loading half, so ``a_xload_one`` fails on the offer and
       ``a_dtile_after_load`` fails on the first tile of every halves job.
     - Medium
     - ``mw_seq_chk`` keeps the outstanding loads as an ordered queue of
       their halves. It allows one load without halves and two with halves,
       the second into the other half, and a done pulse fills the half at
       the head of the queue. ``mw_xbuf_chk`` keeps the same queue with each
       load's range.
     - Top-level ``small_ping_pong``, the halves cases of both suites and
       both block throughput runs; ``make test-xbuf``
   * - T2
     - The sleep paragraph of the x buffer named only a requested or running
       load among the terms that keep a slice awake, while the RTL with a
       waiting load also wakes that load's slices.
     - Low
     - The waiting load's range is a sleep term of its own, the x buffer
       section says so, and ``mw_xbuf_chk`` asserts that no slice of a
       waiting or running load sleeps.
     - ``make test-xbuf``, bank sleep on with a second load waiting and no
       extents set
   * - T3
     - The unit test of two loads in flight covered only a clean pair, with no
       abort, injection, bank sleep or reset while the second load waits.
     - Low
     - The unit test runs the pair clean in both precisions and with beat
       gaps, then with a single flip injected into the waiting load, an
       abort, a reset followed by a load in the first cycle after it, and
       bank sleep, each while the second load waits.
     - ``make test-xbuf``
   * - T4
     - A lane request and the head of one of a bank's load FIFOs address the
       same slice in one cycle.
     - Holds
     - A bank has one write path per half, and each path's FIFO pops only
       when no request of the bank, granted or not, addresses its head's
       slice. Read and write commands are registered from the same cycle.
       ``mw_xbuf_bank_chk`` asserts that no slice is read and written in one
       cycle.
     - ``make test-xbuf``, in every run
   * - T5
     - A load into one half of the large build under full-rate reads of the
       other half.
     - Holds
     - Entry e is row e/16 of bank e mod 16, so half 0 is slices 0 and 1 and
       half 1 is slices 2 and 3; in the small build each half is one slice.
       The slice test never holds back a load into the free half.
     - ``make test-xbuf``, half-tile loads into each half
   * - T6
     - A lane reads an entry of the half being loaded.
     - Holds
     - A half is loaded only after every lane's tile count has passed its last
       tile, and a lane's tile end issues only after every earlier x return.
     - Top-level ``small_ping_pong``
   * - T7
     - A job without halves, or with one column tile, where a load and reads
       could share a slice.
     - Holds
     - Without halves the load waits for every lane to finish the previous
       tile, a one-column job loads once before its first tile, and the slice
       test would serialize a same-slice case.
     - Top-level ``small_column_range_w``
   * - T8
     - The load done pulse against the last bank write of the load.
     - Holds
     - Done needs both write command registers of every bank of every
       replica empty, so the pulse comes two cycles after the last write
       reaches its macro, and the tile that reads the half is offered to the
       decoder only after it.
     - ``make test-xbuf``, reads of the loaded entries after each load
   * - T9
     - A waiting load starts when the running one is done.
     - Holds
     - The waiting load starts on the done edge with its count cleared, and
       its beats were held until then. ``mw_xbuf_chk`` asserts that no beat
       of the waiting load is accepted before.
     - ``make test-xbuf``; top-level halves cases and the block throughput
       runs
   * - T10
     - A beat of the second load arrives on one port before the last beat of
       the first load on another.
     - Holds
     - The fetch cuts the second load only after every chunk of the first, and
       each port returns in order, so a held beat blocks only its own port.
       A held beat also takes no part in the port arbitration of the x
       buffer, so it holds back no beat of the first load.
     - ``make test-xbuf``; top-level halves cases and the block throughput
       runs
   * - T11
     - In-order return per lane and same-entry merging with a load write in
       the same cycle.
     - Holds
     - The grant, merge and rotation logic are unchanged, and the read
       pipeline follows the read command alone.
     - ``make test-xbuf``, rate and dense-column cases
   * - T12
     - An uncorrectable x read while a write goes to another slice of the same
       bank.
     - Holds
     - The reported row and the slice multiplexer both come from the bank's
       read row register, loaded only with a read.
     - ``make test-xbuf``, SECDED checks
   * - T13
     - ``ECC_ENTRY`` names an entry whose beat is accepted while its bank's
       FIFO head waits on the slice test.
     - Holds
     - The flip bits travel with the FIFO word and are registered with the
       write row on the same pop, so they land in that entry in every replica.
     - ``make test-xbuf``, SECDED checks; top-level ``small_secded_x_halves``
   * - T14
     - ``SLEEP_EN`` set, a load into a sleeping half while the lanes read the
       other.
     - Holds
     - The request wakes the load's slices in the next cycle and the running
       load keeps them awake, ahead of the first write, and the extents clear
       only after every lane has passed the half.
     - ``make test-xbuf``, bank sleep on; top-level ``small_sleep_halves``
   * - T15
     - Abort in mid-load, with a pop in the cycle before the abort.
     - Holds
     - Pops and pushes are gated by ``abort`` and the FIFOs flush, and a write
       popped before the abort lands in the job's own half.
     - ``make test-xbuf``, abort in mid-traffic; top-level abort cases
   * - T16
     - Reset in mid-load.
     - Holds
     - Both command enables, the read pipeline, the FIFOs, the load state and
       the sleep register reset; the row and data registers load only with
       their enables.
     - ``make test-xbuf``, reset in mid-load; top-level
       ``small_reset_long_rows``
   * - T17
     - The first load of a job while reads of the previous job could still
       drain.
     - Holds
     - A job ends only after every y row is written, and an aborted job only
       when every unit is idle.
     - Top-level ``small_ring`` and the abort cases
   * - T18
     - The end-of-walk flag in a job with several row and column tiles.
     - Holds
     - The flag is set on the handshake of the decoder tile in the last column
       of the last row tile, the edge on which the old row count reached zero,
       and clears on job start, a cycle before the lane windows open.
     - Top-level ``counters`` runs
   * - T19
     - Decoder time skip with active counts 3 and 5 and no lane served.
     - Holds
     - The step is 2, then 1 and 1, so both lanes are served at the finish
       times they had with unit steps. No count crosses zero, tied lanes are
       served together and a cycle that serves a lane steps by one.
     - ``make test-decode``; block throughput runs
   * - T20
     - Decoder time skip with a zero-length or empty-run entry, a missing
       structure entry, a length error or an abort.
     - Holds
     - Zero-length and empty-run entries are popped in the serve cycle, a
       missing entry freezes every count, an error stops the replay, and abort
       and a new tile clear the counts.
     - ``make test-decode``; top-level ``small_empty_runs_block`` and
       ``small_long_rows_error_block``
   * - T21
     - The decoder's lead after the time skip, against the row marks, the
       combiner order and the lane job queues.
     - Holds
     - The lead is bounded by full lane job or row mark queues and by the
       combiner order port, so the combiner keeps its storage bound, and the y
       buffer still waits for every marked row's update.
     - Top-level block cases, ``small_tile_local_rows_block``
   * - T22
     - The cycle account of the small build's block run on 4eca811 shows the
       x loads running one at a time. Each pays a memory round trip before
       its first write, about 570 cycles in all, while a column tile of the second row
       tile (1,243 rows) holds about 280 cycles of work per lane, so the lanes
       wait about 290 cycles at each of its 30 hand-overs. The run reaches
       79.9% of peak against 80%.
     - High
     - A load into the other half is offered as soon as that half is free,
       while the load before it runs, and it waits in the x buffer with its
       beats held until that load is done. In the second row tile the load
       into the upper half overlaps the one before, and the lanes wait at the
       hand-overs to a tile in the lower half, whose load can start only
       when the lanes leave that half. On 6143cf0 the run takes 58,826
       cycles, 84.99% of peak.
     - ``make throughput`` (small block)
   * - T23
     - The cycle account of the large build's block run on 4eca811 shows the
       decoder halted on the combiner order port for 2,284 cycles, while the
       x loads are hidden. The replay advances one unit of finish time per cycle, and
       with sixteen lanes on blocks of eight nearly every cycle serves a lane,
       so the time skip never acts, the replay never runs ahead and every lane
       loses each halt. The run reaches 73.0% of peak against 80%.
     - High
     - The replay serves the lanes due one unit later in the same cycle
       when their entries are in view, so it advances about two units per
       cycle on blocks of eight and runs ahead of the lanes, and the
       combiner holds its lead in a 64-entry order queue with 64 contexts.
       The halts that remain, and the changes at the job's start and end
       that the run also needed to meet 80%, are under Throughput in the
       timing guide.
     - ``make throughput`` (large block)
   * - T24
     - Small build, block format, last column tile. At finish time t lane 3
       is served in phase 0 with the row start of row 40 and lane 0 in
       phase 1 with the row start of row 41. The row mark sets lanes 0 and 3
       with rows 41 and 40 and carries no phase. While every lane of a mark
       had one finish time, the highest set lane held the highest row, so a
       y buffer that takes the last marked row from the highest set lane
       records 40. Port 0 takes row 40 and owes nothing, and the frontier
       passes rows 40 and 41 while lane 0's segment of row 41 is still in its
       accumulator. Row 41 is written as α·0 + β·y_old with status ``OK``.
       The large build fails the same way with two phase-1 rows.
     - High
     - The y buffer takes the highest row of a mark by comparing the rows
       of its set lanes, so the lane order inside the mark does not
       matter.
     - Top-level ``small_double_step_block``, ``small_double_step_slow_block``
       (lane 0, the lane most often served in phase 1, slowed by 6,000
       cycles per beat) and the large-build pair, checked against the model
   * - T25
     - The ``lane_table_align`` job of ``small_desc_invalid``, whose lane 1
       index stream address is 16 bytes off. With the first x load requested
       beside the lane and tile table reads, its bursts reach the bus about a
       round trip before the lane table check fails, and the job ends with
       ``DESC_INVALID``. The interface specification says that a descriptor
       that fails validation issues no data read, and ``DESC_INVALID``
       covers lane table fields.
     - Medium
     - The specification stands. The first load is offered in the cycle
       after the last lane table entry has passed its check, beside the tile
       table read, so a job whose lane table fails reads no x. The start
       gains little from the earlier request, and the stream fetch holds
       stream prefetch while the first load still has chunks to issue.
     - The testbench fails any read of the x or y region of a job that ends
       with ``DESC_INVALID``: top-level ``small_desc_invalid`` and
       ``large_desc_invalid``; the sequencer checker's assertion
       ``a_xload_after_lanes``
   * - T26
     - ``make synth UNIT=mw_decode`` gave the path from ``s_str_data`` to
       ``m_str_pop`` 130.9 ps of slack, and an earlier run 81.7 ps. The
       double step is decided on that path: for every lane due at t, the
       LENGTH of its first nonzero entry behind up to three zero-length
       entries compared with 1, for every lane due at t+1 whether its entries
       are in the window, an AND over the lanes, and then the pops of the
       lanes due at t+1. At the slow corner a 32-bit add stage takes about
       1.1 ns, so each added gate level costs tens of picoseconds, and this
       adds several.
     - High
     - The double step is decided from two registered bits per lane (its
       next serve is in view, and that entry has a LENGTH of 1), computed
       from the window left after the cycle's pops, so a phase-1 pop depends
       only on those bits, its own window and the blocked chain. The decision
       is conservative: the first cycle of a tile and a split step never
       pair. On 9871bc7 ``make synth UNIT=mw_decode`` meets with 50.5 ps of
       port slack (``s_str_data`` to ``m_str_pop``) and 772.2 ps of register
       slack.
     - ``make synth UNIT=mw_decode``; the decoder checker's assertions that
       a structure window never takes back an entry it has shown
       (``a_window_kept``, ``a_entry_kept``) and that the bits are exact
       (``a_ready_found``); the whole small build on 6143cf0, which times
       the path through ``u_decode/m_str_pop*`` at 717.7 ps of slack (timing
       guide, Small build, whole). No run times that path in the large build
       on the current RTL
   * - T27
     - The decoder's lead against the combiner's storage, large block
       benchmark. A column tile holds about 670 short rows with nonzeros in
       about 1,560 cycles of lane work, so rows open in the combiner at about
       0.43 per cycle. A lead of 16 jobs of about 7 nonzeros is about 112
       cycles, and with about 40 cycles in the lanes and accumulators about
       65 rows are open, against 48 contexts. The small build's second row
       tile opens about 0.14 rows per cycle and needs about 22 against 16.
       With the present sizes the contexts halt the decoder after about 10
       of the 16 jobs in the large build.
     - Medium
     - The lead is held in the combiner's order queue, 64 entries in RAM in
       both builds, and the large build has 64 contexts, the most that its
       context numbers address. The measured residency of a row was 100 to
       128 cycles. ``TICKET_DEPTH`` and ``VALUE_DEPTH`` are unchanged,
       because no halt came from a full ticket FIFO. The free-list proof
       keeps its 5 and 4 contexts, which cover the odd and the power-of-two
       wrap.
     - ``make throughput`` (the decoder's halts on the combiner order);
       top-level ``small_many_rows_block`` and ``large_many_rows_block``
       for the deadlock side
   * - T28
     - Small build, block format. At finish time t lane 3 is served in
       phase 0 with a continuation after a short block and lane 0 in phase 1
       with a LENGTH of 9. Both are length mismatches, the first in global
       order is lane 3's, and the record's unit byte must name lane 3. A pick
       of the lowest erring lane in the cycle names lane 0.
     - Low
     - The record names the first erring lane in global order, phase 0
       first, and no phase-1 entry is dealt after a phase-0 error.
     - Top-level ``small_double_step_errors_block`` and
       ``large_double_step_errors_block``, whose packer turns two row starts
       of one double step into broken continuations, the phase-1 one on a
       lower lane, and whose record unit byte the testbench checks
   * - T29
     - The decoder section of the microarchitecture guide says that the time
       skip runs the replay at up to twice the lanes' rate on blocks of eight
       and takes a combiner halt out of the queued jobs. The large block run
       on 4eca811 was halted 0 cycles on full lane job queues and 2,284 on
       the combiner order.
     - Low
     - The paragraph describes the paired replay.
     - ``make throughput`` (cycle account)
   * - T30
     - The small block run's second row tile with two loads in flight. A
       column tile holds about 1,088 nonzeros, 272 cycles per lane, whose
       streams take about 360 beats, and its x load takes 512 beats. On two
       ports that is at least about 436 cycles per column tile, so the lanes
       still wait about 160 cycles at each hand-over. The hand-over drops from
       about 585 to about 440 cycles, which gains about 4,000 cycles over 30
       hand-overs where 28 are needed for 80%, but the loads are not hidden.
     - Low
     - None needed for the target. The cycle account should be read as port
       occupancy in that row tile.
     - ``make throughput`` (small block)
   * - T31
     - A lane served in phase 1 continues a row that a higher-numbered lane
       started in phase 0 of the same cycle.
     - Holds
     - The order entry's phase bits place the phase-1 segment after every
       phase-0 segment, and the expander takes its start ordinals and row
       positions in that order, as the row prefix does in the decoder.
     - Top-level ``small_double_step_block`` and ``large_double_step_block``,
       whose packer report counts such cases in every job
   * - T32
     - Zero-length and empty-run entries of a lane served in phase 1, and the
       continuation check of the first phase-1 entry.
     - Holds
     - They are counted by the row prefix after every phase-0 entry and make
       no job or order segment. The entry before the first phase-1 entry in
       global order is the last entry of the last phase-0 lane, zero-length
       included, and the continuation check uses it.
     - Top-level ``small_double_step_block`` (empty runs mixed, one per row
       and as long as possible)
   * - T33
     - A lane that leaves in phase 0 or phase 1, and the tile end inside a
       double step.
     - Holds
     - A lane that has left has no count and counts as served. The tile ends
       when every lane has left, its last order entry carries the tile end
       with both phases, and the next tile starts with every count at zero.
     - Top-level double step cases (lanes leaving and tile ends inside double
       steps in every job)
   * - T34
     - A lane due at t or t+1 whose structure window runs short.
     - Holds
     - The step falls back to one unit, as before.
     - Top-level double step cases under random latency and backpressure
   * - T35
     - A lane served in phase 0 that takes a LENGTH of 1, and a lane served
       in phase 1 that takes a LENGTH of 1.
     - Holds
     - The first is due again at t+1, so the cycle steps one unit. The second
       loads a count of 0 and is served at t+2 with the lanes that reach t+2
       there, in lane order, which is the dealing rule's tie order.
     - Top-level double step cases (single-nonzero rows)
   * - T36
     - The length checks and an abort inside a double step.
     - Holds
     - The lane nonzero count, LENGTH over the width or 8 and an empty run of
       0 are checked per entry or per lane whatever the order. The row count
       uses the global prefix with phase 1 after phase 0. An abort flushes
       every queue, so nothing of the cycle survives.
     - Top-level length mismatch cases of ``make test-top-small`` and
       ``test-top-large``
   * - T37
     - Larger combiner storage against the deadlock argument, the tile
       parity, the row order per port and the abort.
     - Holds
     - The argument needs ``CONTEXTS`` and ``TICKET_DEPTH`` of at least 2 and
       no more. The parity names one of two tiles, because the expander
       takes no third tile. Rows leave in allocation order,
       and the abort clears pointers and flags.
     - Top-level ``small_many_rows_block`` and ``large_many_rows_block``
       (short rows at a high rate, one with a slow lane); ``make test-comb``
   * - T38
     - The second load in flight and the halves.
     - Holds
     - Load k+1 waits until every lane has passed tile k-1, which needs load
       k-1 done, so at most two loads are in flight and neither writes a
       half that a lane still reads.
     - Top-level ``small_narrow_tiles_sleep`` and
       ``large_narrow_tiles_sleep`` with their block versions (column tiles
       of 32 to 96 entries, several row tiles, bank sleep on and off)
   * - T39
     - The first load requested from the descriptor while the previous job
       ends.
     - Holds
     - The load comes from the job that ``mw_seq`` has taken, which is offered
       only after the previous job's last burst, and for a FENCE job after
       every earlier record's response, so it never writes x under a running
       job. Its extent is set after the job start that clears the extents and
       samples ``SLEEP_EN``.
     - Top-level ring and fence cases; ``sleep`` runs of the narrow tile
       cases
   * - T40
     - A load drained by an abort and the next job's first load.
     - Holds
     - The sequencer's record of outstanding loads must clear with the abort,
       so that a done pulse of a drained load cannot release the next job's
       first tile.
     - Top-level ``small_xload_rresp`` and ``large_xload_rresp`` with their
       block versions (SLVERR and DECERR on the second and the fourth load,
       each followed by a clean job with halves after the resume)
   * - T41
     - An ECC injection into an entry of the second load while the first is
       in flight.
     - Holds
     - The second load's beats are held until the first is done, so the
       writes of an entry come in load order and ``ECC_ENTRY``, a buffer
       entry, meets the first write of it.
     - Top-level ``small_xload_secded`` and ``large_xload_secded`` with
       their block versions (a double flip in the second load, then a
       single flip read once)
   * - T42
     - A read error on either load, and a reset while the second load waits.
     - Holds
     - A read error is reported on its R beat at the port whether or not the
       beat is held. The waiting load's valid is control state and resets.
     - Top-level ``xload_rresp`` cases; ``reset`` and ``qchan`` runs of
       ``small_narrow_tiles_reset`` and ``large_narrow_tiles_reset`` with
       their block versions
   * - T43
     - One column tile, or a single row tile.
     - Holds
     - A job of one column tile loads once, so no second load exists, and a
       single row tile changes nothing in the load order.
     - Top-level double step cases (one job of one column tile each) and the
       ``xload_secded`` cases (one row tile)
   * - T44
     - Both update slots of the large build hold updates of one bank. In the
       last column tile of the large block benchmark every update but the
       wide row's falls in bank 7. With slot 0 always first, an update in
       slot 1 waited 646 cycles and later another 459, and the frontier
       stood at the group of the waiting row both times.
     - High
     - The slots take turns on a shared bank, and the turn passes to the
       other slot after every cycle in which both could issue to it.
     - ``make test-ybuf`` (``tb_ybuf_bank``: 2,048 rows in the large build,
       every update on bank 7 from ports 0 and 1 back to back, longest slot
       wait at most 32 cycles and every row exact); ``make throughput``
   * - T45
     - An abort while both slots wait on one bank.
     - Holds
     - Abort clears the turn register with the slots and queues, and the
       turn only decides which slot goes first, never what is written.
     - ``make test-ybuf`` (``tb_ybuf_bank`` aborts with both slots holding
       bank 7 updates, checks the turn and runs the tile again exactly)
   * - T46
     - Two updates of the first column tile, which write without a read, in
       one bank in the same cycle.
     - Holds
     - The shared-bank check does not depend on the read, as the fixed
       order's did not, so two writes never reach one bank in one cycle.
     - ``make test-ybuf`` (``tb_ybuf_bank``'s first column tile sends every
       update to bank 7 from both slots and its sums are checked)
   * - T47
     - The small build, and a row tile or column tile that ends while the
       turn is set.
     - Holds
     - The small build has one slot, so no bank is shared and its issue is
       unchanged. The turn is not tied to a tile, and every update of a
       column tile is written before the barrier whatever the turn.
     - ``make test-ybuf`` (small build bench), ``make test-top-small`` and
       ``make test-top-large``, ``make throughput``
   * - W1
     - A descriptor read whose address memory never accepts, or whose first
       or a later beat never returns, with no job in the datapath or with a
       job running ahead of it. The job watchdog runs only for the job in the
       datapath, so the ring holds until reset with no record, no fatal stop
       and no interrupt, and software cannot see it.
     - High
     - A descriptor read watch, on while the fetch is in its request or data
       state, restarted by every AR handshake and R beat of port 0. Expiry is
       a fatal stop with ``FATAL_STATUS.SOURCE`` 1 and the ring index in
       ``FATAL_TAG``.
     - ``make test-watch-small`` and ``make test-watch-large``
       (``*_watch_desc_address``, ``_first_beat`` and ``_later_beat``, each
       also ``_ahead`` of a running job), and the held descriptor reads that
       ``make regress`` draws
   * - W2
     - A record write whose address or data is never accepted, or whose
       response never returns, and a y response of job k that never returns
       after job k has left the datapath. Nothing is watched, so job k's
       record never issues, two jobs stay open and the ring stops.
     - High
     - A write port watch, on while the write manager is not idle, restarted
       by every AW, W and B handshake. Expiry is a fatal stop with ``SOURCE``
       2 and the tag of the oldest write of the port.
     - ``*_watch_record_address``, ``_data``, ``_response`` and
       ``*_watch_y_response``, each also ``_next`` while the next job runs,
       in ``make test-watch-small`` and ``make test-watch-large``
   * - W3
     - A descriptor fetched ahead while the running job has 32 bursts
       outstanding on port 0 at 400 cycles of latency. A watch restarted only
       by the descriptor's own beats could expire while memory still answers
       every burst in order ahead of it.
     - Medium
     - The descriptor read watch restarts on every handshake of port 0,
       because port 0 returns in order and a beat of an earlier burst is
       progress toward the descriptor.
     - ``*_watch_desc_slow`` and the random latency and backpressure of
       every top-level test and regression seed, none of which may stop
   * - W4
     - A watch expires in the cycle a read manager grants a request, or while
       the y buffer offers a burst that the write manager takes a cycle
       later. An address issued after the stop is a new transfer of a
       stopped engine.
     - High
     - ``fatal_reg`` masks every client request of every read manager and
       every new write of the write manager combinationally. A registered
       copy inside those units would miss the stop while their clock gate is
       closed.
     - ``mw_stop_chk`` in every top-level test, which fails on an
       ``arvalid`` or ``awvalid`` that rises in any cycle after one with
       ``fatal_reg`` set, and every watchdog case that ends in a fatal stop,
       which fails on a rise at or after the ``irq`` rise
   * - W5
     - A response that memory releases after the stop: a record's OKAY would
       advance ``CRING_WR`` and set ``IRQ_STATUS.DONE``, a y burst's SLVERR
       would set ``STATUS.HALTED``, and late R beats would add to
       ``CNT_RD_BYTES``.
     - Medium
     - ``fatal_reg`` masks the record response and every halt event, and
       holds the counters, the SECDED status and the injection bits, so no
       register changes after the stop except by an APB write.
     - Every watchdog case releases its held transfer after the stop and
       reads the registers again, and ``a_fatal_frozen``,
       ``a_fatal_dring_frozen``, ``a_fatal_cring_frozen`` and ``a_hold_all``
       in the command processor's checkers
   * - W6
     - A record of job k and a y burst of job k+1 outstanding together when
       the write port stops. The cause could be named by either tag.
     - Low
     - The tag is that of the oldest write, the head of the write manager's
       tracking FIFO, whose response is due first. A slot's tag cannot be
       reloaded while a burst of the slot is outstanding, because a slot is
       reused only after its record.
     - ``*_watch_record_response_next`` and ``*_watch_y_response_next``
   * - W7
     - The engine has halted on an error, software writes ``CTRL.RESUME``
       while a quiescence request holds the ring (so the resume waits), and
       a held descriptor read then takes a fatal stop. When the request is
       withdrawn after the stop, the waiting resume clears ``HALTED``, a
       register change after the stop. A resume waiting on a running job
       does not show it, because the aborted job stays open.
     - Low
     - ``fatal_reg`` masks the pending resume as it masks every halt event.
       The checker's hold assertion on ``halted_reg`` after the stop covers
       it in every run.
     - ``*_fatal_resume_qreq``, ``*_fatal_resume_halted`` and
       ``*_fatal_resume_ahead``; mutant M100
