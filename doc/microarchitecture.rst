Microarchitecture
=================

``mw_spmv_top`` is built from a command processor, a job sequencer, a stream
fetch with its AXI4 read managers, a structure decoder, one multiply lane and
one row accumulator per lane, a cross-lane combiner, an x buffer, a y buffer
with its writeback, an AXI4 write manager and a power manager. What is visible
at the ports and registers is given in the interface specification, and the
units below are described as a designer of one unit needs to know its
neighbours.

All widths, field positions and codes come from ``rtl/mw_defs.vh``. Per-lane
and per-port buses are flattened, lane ``l`` in bits ``[l*W +: W]``. Every
handshake is valid and ready: a transfer happens in a cycle where both are
high, valid never depends combinationally on ready, and data is held while
valid is high and ready is low. All units share one clock, gated per unit as
described under mw_pwr, and the synchronous active-low reset.

Build parameters
----------------

Every unit that depends on the build takes the parameters below from the top.
Derived values are computed inside each unit from these three.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``LANES``
     - 16
     - 4
     - Multiply lanes
   * - ``RD_PORTS``
     - 8
     - 2
     - AXI4 read managers, two lanes each
   * - ``TILE_ENTRIES``
     - 16384
     - 4096
     - x and y tile entries
   * - ``X_REPLICAS``
     - 2
     - 1
     - ``LANES / 8`` rounded up
   * - ``X_BANKS``
     - 16
     - 8
     - Banks per x replica
   * - ``Y_BANKS``
     - 8
     - 4
     - y banks
   * - ``UPD_RATE``
     - 2
     - 1
     - y updates per cycle
   * - ``WB_ROWS``
     - 4
     - 2
     - Writeback rows per cycle

Job flow
--------

``mw_cmd`` fetches and validates descriptors and hands one job at a time to
``mw_seq``. The sequencer reads the lane table and programs the stream bases
into ``mw_fetch``, then reads the tile table ahead of use. Each tile entry is
split three ways: the per-lane nonzero and structure counts become fetch
credits, the same counts with the tile geometry go to ``mw_decode``, and each
new row tile goes to ``mw_ybuf``. x tiles are loaded through ``mw_fetch`` into
``mw_xbuf``, and the decoder is given the tiles of a column only after its x
load is complete.

``mw_decode`` replays the dealing rule from the heads of the structure FIFOs
and sends each ``mw_lane`` its jobs. A lane pops one value and one index per
nonzero, requests x, multiplies and passes products to its ``mw_racc``, which
sums each segment in the fixed order and passes tile sums to ``mw_ybuf``.
``mw_ybuf`` applies the tile sums, writes back the finished rows of the last
column tile through ``mw_wr_mgr``, and tells the sequencer when the last burst
of a row tile has been issued.

Tokens
------

Three token streams carry a tile-end marker so that each unit knows where a
tile ends without counting.

.. list-table::
   :header-rows: 1

   * - Stream
     - Fields
   * - Lane job, decoder to lane
     - ``tile_end``, ``seg_first``, ``seg_last``, ``row``, ``len``,
       ``width`` (columns in the tile), ``xbase`` (x buffer entry of the
       tile's first column); see ``MW_LJOB_*``
   * - Product, lane to accumulator
     - ``data``, ``row``, ``first``, ``last``, ``tile_end``
   * - Update, accumulator to y buffer
     - ``data``, ``row``, ``tile_end``

A token with ``tile_end`` set carries no work. Rows are relative to the row
tile. In the row-interleaved format ``seg_first`` and ``seg_last`` are both set
on every lane job.

Unit interfaces
---------------

The lists below give every port of every unit. Clock and reset
(``clk``, ``rst_n``) are omitted. ``abort`` from the sequencer is a level: while
it is high a unit drops queued work and incoming data of the job, issues no new
request, and raises ``idle`` once it holds nothing of the job. An outstanding
AXI transaction is never dropped; its responses are consumed and discarded.

mw_cmd
~~~~~~

.. code-block:: none

   APB4:      s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_paddr[11:0],
              s_apb_pwdata[31:0], s_apb_pstrb[3:0], s_apb_pprot[2:0],
              s_apb_prdata[31:0], s_apb_pready, s_apb_pslverr
   irq
   Q-channel: qreq_n (raw, synchronized inside), qaccept_n, qdeny, qactive
   descriptor read (to mw_fetch, port 0, always 4 beats):
              m_dsc_req_valid, m_dsc_req_ready, m_dsc_req_addr[47:0]
              s_dsc_rsp_valid, s_dsc_rsp_ready, s_dsc_rsp_data[255:0],
              s_dsc_rsp_err, s_dsc_rsp_last
   job (to mw_seq): m_job_valid, m_job_ready, m_job_id[1:0], m_job_tag[31:0],
              m_job_prec, m_job_fmt, m_job_m[31:0], m_job_n[31:0],
              m_job_h[31:0], m_job_w[31:0], m_job_alpha[63:0],
              m_job_beta[63:0], m_job_xaddr[47:0], m_job_yaddr[47:0],
              m_job_ltaddr[47:0], m_job_ttaddr[47:0]
   job end (from mw_seq): s_end_valid, s_end_ready, s_end_id[1:0],
              s_end_status[7:0], s_end_unit[7:0], s_end_detail[63:0],
              s_end_nnz[63:0]
   abort request (to mw_seq): m_abort_req, m_abort_status[7:0]
   fatal (from mw_seq): s_fatal (drain time limit expired)
   abort (from mw_seq): s_abort (the ring halts as soon as an abort starts)
   record write (to mw_wr_mgr): m_rec_valid, m_rec_ready, m_rec_addr[47:0],
              m_rec_data[255:0]
              s_rec_bvalid, s_rec_berr   (response of the record write)
   write tracking (from mw_wr_mgr): s_wr_busy[1:0], s_wr_error[1:0],
              s_wr_err_addr[2*48], m_wr_clear[1:0]   (per job slot = job id bit 0)
              s_wr_head_record, s_wr_head_slot   (oldest write of the port)
   SECDED (see SECDED below): s_xecc_corr[5:0], s_yecc_corr[5:0],
              s_xecc_uncorr[5:0], s_yecc_uncorr[5:0],
              s_xecc_err, s_yecc_err, s_xinject_done, s_yinject_done,
              m_xecc_inject[1:0], m_yecc_inject[1:0], m_ecc_inject_bit0[6:0],
              m_ecc_inject_bit1[6:0], m_ecc_inject_entry[14:0]
   settings:  axi_attr[31:0], timeout[31:0], sleep_en
   activity:  s_rd_idle, s_wr_idle (no AXI transaction outstanding)
   transfer watches: s_dsc_port_step (AR or R handshake of port 0),
              s_wr_port_step (AW, W or B handshake), m_stop (to mw_fetch
              and mw_wr_mgr, high from the fatal stop on)
   counter events: s_rd_beats[RD_PORTS] (R handshakes), s_wr_beat (W handshake),
              s_lane_busy[LANES] (from mw_seq), s_lane_class[LANES*2] (from mw_lane)
   clock enables (see mw_pwr): s_unit_idle[UNITS], s_unit_wake[UNITS],
              s_lanes_idle, m_unit_en[UNITS]

The job is offered only when ``mw_seq`` is ready, which it is when it is idle
or when the current job's writeback has issued its last burst. The record of a
job is written once ``s_end`` has been received for it and ``s_wr_busy`` of
its slot is low; its status is the end status, or ``WRITE_ERROR`` if that was
``OK`` and ``s_wr_error`` of its slot is set. A ``WRITE_ERROR`` record whose
slot has ``s_wr_error`` set carries that slot's ``s_wr_err_addr`` as its
detail. ``ECC_INJECT`` bits 1:0 drive ``m_xecc_inject`` and bits 3:2
``m_yecc_inject``. Each pair is cleared by its buffer's done pulse unless
software writes the register in the same cycle. ``ECC_STATUS`` adds both
correction counts every cycle. If ``s_wr_error`` rises for a job
whose end has been reported while a later job runs, ``m_abort_req`` is raised
with ``PRIOR_WRITE_ERROR``. The power manager (``mw_pwr``), with the
Q-channel logic and the unit clock enables, sits inside the command
processor's hierarchy.

The descriptor read and write port watches are in ``mw_cmd_wdog``, one
32-bit count each. A count is cleared while its watch is off and in every
cycle with a step, adds one otherwise, and stops at all ones. A watch
expires while it is on and its count is at or above a non-zero ``timeout``,
which is a plain compare, so a ``TIMEOUT`` write takes effect at once. The
descriptor watch is on while ``mw_cmd_dsc`` is in its request or data state,
and the write port watch while ``s_wr_idle`` is low. An expiry sets
``fatal_reg`` in the next edge, in the same way as ``s_fatal`` from the
sequencer and an error on the record's response, and the first cause in that
order loads ``FATAL_TAG`` and ``FATAL_STATUS``. For the write port the tag
comes from the head of the write manager's tracking FIFO: the head record's
``rq_tag`` for a record, or for a y burst ``slot_tag_reg`` of its slot, which
is loaded when a job enters the datapath and cannot be reloaded while a burst
of that slot is outstanding, because a slot is reused only after its record.
For the descriptor read the tag is ``DRING_CONS``, which moves only when the
held descriptor is taken.

``fatal_reg`` is ``m_stop``. ``mw_fetch`` masks every client request of every
read manager with it, and ``mw_wr_mgr`` takes no new write with it, so no
address is loaded in the cycle after the stop, while an address or beat
already presented is held until it is accepted. The same flop raises the
abort request of a job in the datapath, masks the record response, every
halt event and a pending resume (so ``HALTED`` holds after the stop),
holds the counters (``hold`` of ``mw_cmd_cnt``), the SECDED
status and the injection bits, keeps ``STATUS.BUSY`` set, takes the engine
out of ``quiet`` for the Q-channel and keeps ``work_pending`` high. Both
ports are combinational, because the fetch and the write manager are clock
gated and a registered copy inside them would miss the stop while their
gate is closed.

The counters are in ``mw_cmd_cnt``, under the register file. The read and
write beats, the SECDED counts and the lane classes are registered once
before they are counted, so those counters trail their events by two cycles.
The job, nonzero and busy counters take their inputs directly. The byte
counters count beats and read as bytes with five zero bits below. Every
64-bit pair has its own high-half latch, so you can interleave the reads of
two pairs. A write of ``CTRL.CNT_CLEAR`` zeroes every counter and latch at
the end of the access phase, and a registered event of that cycle is
counted after the clear.

A lane keeps four 32-bit counters, one per cycle class. ``CNT_LANE_BUSY`` is
their sum, because every busy cycle is in exactly one class. The counts of
the lane that ``CNT_LANE_SEL`` names, and their sum, are registered every
cycle, so a read returns the counts of the cycle before and a new selection
is seen by the next access. The lane takes the class at its multiplier issue
point, the head of its tag queue, and registers it on ``m_cycle_class``.

.. list-table::
   :header-rows: 1

   * - Class
     - Condition at the issue point
   * - ``MW_LCYC_NNZ``
     - ``issue_nonzero``: a nonzero is issued to the multiplier
   * - ``MW_LCYC_Y``
     - A nonzero is at the head and the multiplier and product queue hold
       ``MUL_LAT + 2`` entries
   * - ``MW_LCYC_X``
     - A nonzero is at the head with room and its x has not returned
   * - ``MW_LCYC_STREAM``
     - No nonzero is at the head, including a tile end that passes and a
       nonzero whose x request the x buffer has not taken

``mw_seq`` drives ``m_lane_busy`` two cycles late, in step with the class.
It opens every lane's window in the job's first datapath cycle. Once the
walk has handed the decoder the last tile of the job (``walk_over`` from
``mw_seq_walk``), it closes a lane's window when the lane's tile count
reaches the number of decoder tiles, which is the lane's last
``m_tile_done``. The y
buffer can finish the job before the decoder has given every lane its last
tile end, so a window can close after the job end is reported, but it must
close before the next job enters the datapath. An abort closes every window,
so a lane's counts of an aborted job end at the abort.
``mw_spmv_cnt_chk`` checks the windows and the traffic and SECDED counts
against the top-level signals in every top-level test.

mw_seq
~~~~~~

.. code-block:: none

   job from mw_cmd, job end to mw_cmd, abort request and fatal (as above)
   table read (to mw_fetch, port 0, 1 to 8 beats, no 256-byte crossing):
              m_tbl_req_valid, m_tbl_req_ready, m_tbl_req_addr[47:0],
              m_tbl_req_beats[3:0]
              s_tbl_rsp_valid, s_tbl_rsp_ready, s_tbl_rsp_data[255:0],
              s_tbl_rsp_err, s_tbl_rsp_last
   stream bases (to mw_fetch, one lane at a time):
              m_lane_valid, m_lane_ready, m_lane_index[3:0],
              m_lane_val_addr[47:0], m_lane_idx_addr[47:0],
              m_lane_str_addr[47:0]
   fetch credits (to mw_fetch, one tile at a time in walk order):
              m_credit_valid, m_credit_ready, m_credit_nnz[LANES*32],
              m_credit_str[LANES*32], m_credit_last
   x load (to mw_fetch; mw_xbuf samples count and base on the same
   handshake and has no ready, because it can hold every load that the
   sequencer lets out, one running and one waiting):
              m_xload_valid, m_xload_ready, m_xload_addr[47:0],
              m_xload_count[14:0], m_xload_base[14:0]
              s_xload_done (pulse from mw_xbuf, load complete)
   x extents (for bank sleep): m_xext_lo[14:0], m_xext_hi[14:0]
   decoder tiles (to mw_decode, one per tile in walk order):
              m_dtile_valid, m_dtile_ready, m_dtile_nnz[LANES*32],
              m_dtile_str[LANES*32], m_dtile_rows[14:0],
              m_dtile_width[14:0], m_dtile_xbase[14:0],
              m_dtile_first_col, m_dtile_last_col
   row tiles (to mw_ybuf, one per row tile):
              m_ytile_valid, m_ytile_ready, m_ytile_rows[14:0],
              m_ytile_addr[47:0], m_ytile_cols[31:0], m_ytile_last_job
              s_ytile_issued (pulse from mw_ybuf, last burst of a row tile issued)
   lane progress: s_lane_tile_checked[LANES] (pulse per lane, tile end past the column check)
                  s_lane_tile_done[LANES] (pulse per lane, all x of a tile read)
                  s_lane_fire[LANES] (one per product retired)
                  m_lane_busy[LANES] (busy window per lane, for the counters)
   errors:    s_rd_err_valid, s_rd_err_port[3:0], s_rd_err_addr[47:0]
              s_dec_err_valid, s_dec_err_lane[3:0]
              s_lane_err[LANES]
              s_xecc_err_valid, s_xecc_err_entry[14:0]   (from mw_xbuf)
              s_yecc_err_valid, s_yecc_err_entry[14:0]   (from mw_ybuf)
   job settings out: job_prec, job_fmt, job_alpha[63:0], job_beta[63:0],
                     job_id[1:0]
   abort, and s_<unit>_idle from every unit (fetch, decode, lanes, accumulators,
   x buffer, y buffer, write manager)

The watchdog inputs are ``timeout[31:0]`` and the progress pulses
``s_rd_beat`` and ``s_wr_beat`` (any read or write beat at the ports), besides
the lane fires and the tile handshakes. While ``abort`` is high the sequencer
drops the valid of any request it offers.

``abort`` comes from a flop (``drop_reg``) that is loaded from the next
state, so it is high exactly while the state is abort or fatal. The top level
feeds each unit, each lane and its accumulator, and the wake terms of the
clock gates from their own ``mw_fanout_buf``, and ``mw_fetch`` adds one per
read port. In the ASAP7 flow ``mw_fanout_buf`` is a ``BUFx12f`` cell and
elsewhere a wire. The buffers are there because hierarchical synthesis maps
each module alone and buffers no net across a module boundary, so a single
driver would otherwise carry every unit's loads (810 in the large build). While ``s_fatal`` is high,
``s_end_id`` and ``s_end_status`` carry the stuck job and its status.

The tile table is read twice, once for the fetch credits (``mw_seq_tiles``)
and once for the decoder tiles, so the credits reach the job's last tile
however long the decoder waits; ``mw_fetch`` reads a stream's last partial
beat only after the last credit. ``mw_fetch`` reads no stream before its
first credit, which the lane-table check relies on. ``mw_lane`` pulses
``m_tile_checked`` and ``m_tile_done`` for every tile, including one in which
the lane has no entries.

Both readers of the tile table keep their entries in ``mw_seq_store``. Each
reader holds at most ``TILE_DEPTH`` (4) entries, counted from the burst that
opens an entry until its consumer takes it. In the large build the beats of
both readers are written to one RAM of 32 beats, and each reader reads its
oldest complete entry into an output register one beat per cycle, taking
turns with the other reader for the read port. An entry is offered six
cycles after its last beat arrives at the earliest, and the next one six
cycles after it is taken. In the small build an entry is one beat, and each
reader keeps its entries in a register FIFO.

The detail field of a lane or decoder error is the tile number in walk order.
For a decoder error it is the count of decoder tiles sent, less one. For a
column fault it is the number of ``s_lane_tile_checked`` pulses of the
faulting lane since the job start, which are the tile ends that passed the
column check ahead of the faulting nonzero. The count of ``s_lane_tile_done``
pulses lags behind by the tile ends still waiting for x in the lane, so it is
used only for the busy windows and the release of the x buffer halves. An uncorrectable ECC error is
reported with the entry in detail bits 14:0 and, for the y buffer, bit
``MW_ECC_DETAIL_Y`` set. Its unit field is 0.

x loads are issued by ``mw_seq_xload``, which walks the column tiles on its
own. No load is offered before every lane table entry has passed its check
and gone to ``mw_fetch``, so a job whose lane table fails reads no x. Load 0
needs nothing from the tile table, so it is offered in the cycle after the
last lane entry is sent, while the tile table is being read. Every later
load ``k`` is offered once the tile table entry of its tile has been taken,
fewer loads than the job allows are outstanding and the half it writes is
free. A load is outstanding from its handshake until its ``s_xload_done``
pulse, and the pulses come back in request order. ``m_dtile`` of a tile is
held until the load of its tile is done, and it carries that load's base in
``m_dtile_xbase``. The job uses the x buffer in one of three ways.

.. list-table::
   :header-rows: 1

   * - Job
     - Loads
     - Base of load ``k``
     - Outstanding at most
     - Load ``k`` also waits until
   * - One column tile (N ≤ W)
     - One per job, which stays resident across row tiles
     - 0
     - 1
     - (there is only load 0)
   * - Several column tiles, W > ``TILE_ENTRIES/2``
     - One per tile
     - 0
     - 1
     - Load ``k-1`` is done and every lane has finished tile ``k-1``
   * - Several column tiles, W ≤ ``TILE_ENTRIES/2``
     - One per tile
     - ``(k mod 2)·TILE_ENTRIES/2``
     - 2
     - Every lane has finished tile ``k-2``, the last reader of that half

In the last case the load of the next tile runs while the lanes still read
the current one, and it can be offered while the load before it is still
running, so that its memory round trip overlaps the data of that load. Two
outstanding loads always write different halves, because the second one
writes the half of tile ``k-2`` and the first one the half of tile ``k-1``.
A second load is held until the job's first decoder tile has been taken.
Until then every lane is idle, so the fetch serves x chunks ahead of the
streams, and load 1 would delay the streams of tile 0.
Lanes flow from one tile into the next without a barrier, so each half keeps
the number of the last tile that reads it, and it is freed when every lane's
tile count has passed that number. The counts and the comparison are
registered, so a load into a freed half is offered three cycles after the
last lane's ``s_lane_tile_done`` pulse at the earliest.

``m_xext_lo`` and ``m_xext_hi`` give the entries in use in each half, that
is the count of the load into it. Without halves the whole buffer is
reported as half 0 and ``m_xext_hi`` is 0. An extent is set in the cycle
its load is accepted, well before the first beat can be written, and
returns to 0 when the half is freed, when the job aborts and when the next
job starts.

mw_fetch and mw_rd_mgr
~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: none

   AXI4 read managers: m_axi_rd_* flattened per port (see the top level)
   descriptor and table clients (as above), port 0 only
   stream bases, fetch credits, x load request (as above)
   stop (from mw_cmd): masks every client request of every read manager
   x load beats (to mw_xbuf, per port):
              m_xld_valid[RD_PORTS], m_xld_ready[RD_PORTS],
              m_xld_data[RD_PORTS*256], m_xld_entry[RD_PORTS*15],
              m_xld_count[RD_PORTS*4]   (entries in the beat, 1 to 8)
   y_old (from mw_ybuf, returned in request order):
              s_yold_req_valid, s_yold_req_ready, s_yold_req_addr[47:0],
              s_yold_req_beats[3:0]
              m_yold_rsp_valid, m_yold_rsp_ready, m_yold_rsp_data[255:0],
              m_yold_rsp_err
   values (to lanes):  m_val_valid[LANES], m_val_ready[LANES],
                       m_val_data[LANES*64]
   indices (to lanes): m_idx_valid[LANES], m_idx_ready[LANES],
                       m_idx_data[LANES*16]
   structure window (to mw_decode):
              m_str_count[LANES*3]  (entries visible, 0 to 4)
              m_str_data[LANES*64]  (entry 0 in bits 15:0)
              s_str_pop[LANES*3]    (entries taken this cycle, at most count)
   read error: m_rd_err_valid, m_rd_err_port[3:0], m_rd_err_addr[47:0]
   lanes_idle (every lane's idle, from the top level)
   job_prec, axi_attr, abort, idle (no read outstanding, FIFOs empty)

The table client keeps up to eight bursts in flight, each with its return
room reserved, so the lane table and the first tile entries arrive in about
one memory round trip; the descriptor client keeps one. Lane ``l`` is served
by port ``l / 2``. Port 0 also carries descriptors and
tables. x loads and y_old reads are cut into 256-byte chunks dealt round robin
over all ports. Binary32 values are delivered in the low 32 bits. An x load
from entry 0 of more than ``TILE_ENTRIES/2`` entries is cut as two parts, the
entries below ``TILE_ENTRIES/2`` and those from it up, and the dealer takes a
chunk of each part in turn until one is used up. Neighbouring ports then
return beats of different halves, which the x buffer writes in the same
cycle. The part not being cut waits in its own registers (``xo_addr_reg``,
``xo_left_reg``, ``xo_entry_reg``) and is swapped with the current part on
every chunk, so the chunk size is computed from the current part's registers
alone.

Each read manager serves the descriptor and table clients first and the
others round robin. In the cycle after ``lanes_idle`` is high, the x load
client is also served ahead of the streams, because idle lanes wait for the
next tile's x and the streams have room to spare. From the lane bases of a
job until the lanes first leave idle, while the job's first x load still has
chunks to issue, either in the dealer or in a port's chunk queue, the port
also holds its stream requests. Beats return in request order, so every
stream burst issued between two x bursts would delay the rest of the load by
its length, and the streams would otherwise fill the 32 outstanding bursts
of every port ahead of the first tile's x. Later loads leave the streams
alone, because the lanes need them across a tile change. The x
staging of a port holds 256 beats in the small build and 128 in the large
one, so a half-tile load of the small build is issued in one memory round
trip.

Each read manager frames every burst by the length it requested. Its burst
tracker (``u_track``, 32 entries) holds the client, beat address and length of
every issued burst in issue order, and a beat counter (``count_reg``) marks the
beat at the length as the client's last beat and pops the tracker on it. With
a memory that keeps the AXI rules ``rlast`` falls on that same beat, so every
beat, ``rready`` and the tracker behave exactly as if ``rlast`` framed the
burst, and no beat waits an extra cycle. The R beat is registered before the
count is compared, so each case below is handled one cycle after the beat
arrives.

.. list-table:: Read burst framing
   :header-rows: 1
   :widths: 22 78

   * - Case at the registered beat
     - Read manager action
   * - ``rlast`` on the beat at the length
     - The beat is passed on as the last one with the memory's response
   * - ``rlast`` before the length
     - The beat is passed on as an error. ``fill_reg`` then makes the missing
       beats, one per cycle, with zero data and the error flag, the final one
       as the last beat. ``rready`` is low from the cycle in which the
       ``rlast`` beat is passed on to the cycle before the final made beat,
       one cycle per missing beat
   * - No ``rlast`` on the beat at the length
     - The beat is passed on as an error and as the last beat, and the tracker
       pops. ``drop_reg`` then takes the memory's beats without passing them
       on, up to and including the one with ``rlast``, and no burst is taken
       into the tracker meanwhile

A dropped burst is still outstanding at the memory after it has left the
tracker, so the port takes no burst during a drop and never has more than 32
bursts outstanding. ``rready`` is decoded from registers (``fill_reg``,
``drop_reg``, the registered beat's valid and ``rlast``, ``count_reg`` and the
tracker's head length) and not from the R channel inputs. The clients in
``mw_fetch`` and its read error report take the error beats like any SLVERR
beat.

A tracker entry holds 50 bits, 3 of them the length, so the tracker of a port
holds 1,600 bits and is built from flops, below the 4,096 bits at which
``mw_fifo`` uses a RAM.

.. list-table:: Read manager framing registers
   :header-rows: 1

   * - Registers
     - Per port (bits)
     - Small build, 2 ports (bits)
     - Large build, 8 ports (bits)
   * - Tracker entry lengths (``u_track``)
     - 96
     - 192
     - 768
   * - ``count_reg``, ``fill_reg``, ``drop_reg``
     - 5
     - 10
     - 40

Every stream buffers its beats in a RAM (``mw_fetch_stage``) and reads the
head beat into a register. A structure stream keeps two head beats, because
its window of four entries can span a beat boundary. A value or index stream
takes one element per cycle and keeps one head beat. It reads the next beat
once the head has two elements or fewer left, and the read data lands only
in a cycle in which the head is empty or gives up its last element. A read
that cannot land is repeated in the next cycle, so the lane's pop drives the
head register's load enable but not the RAM read enable.

mw_decode
~~~~~~~~~

.. code-block:: none

   decoder tiles (from mw_seq), structure window (from mw_fetch)
   lane jobs: m_ljob_valid[LANES], m_ljob_ready[LANES],
              m_ljob_data[LANES*MW_LJOB_W]
   row marks (to mw_ybuf, last column tile only):
              m_rmark_valid, m_rmark_ready, m_rmark_upto[14:0],
              m_rmark_set[LANES], m_rmark_row[LANES*15], m_rmark_final
   combiner order (block format): m_order_valid, m_order_ready,
              m_order_mask[LANES], m_order_start[LANES],
              m_order_phase[LANES], m_order_row[LANES*15],
              m_order_tile_end
   error: m_err_valid, m_err_lane[3:0]
   job_fmt, abort, idle

The decoder runs in four stages: the replay front over the structure
windows, the per-lane entry checks (``mw_decode_entry``), the global-order
prefix of the rows started (``mw_decode_scan``), and the row placement with
the lane items (``mw_decode_item``). The items wait in ``mw_decode_out``
until the lanes take them, and the combiner order is queued in
``mw_decode_order``.

The front replays finish time with one count per lane. A lane whose count is
0 is due now (phase 0), and a lane whose count is 1 is due one unit later
(phase 1). A cycle that serves the phase 0 lanes also serves the phase 1
lanes, and advances finish time by two units, when all of the following
hold:

* every lane of either phase showed its next nonzero-length entry, or the
  end of its entries in the tile, in the window of the replay cycle before,
  after that cycle's pops,
* no phase 0 lane loads a LENGTH of 1, which would make it due again in the
  same cycle,
* no lane was dealt in an earlier cycle of the same step (a step whose
  window ran short for a lane above it).

The decision is made from two registered bits per lane (``ready_reg`` and
``one_reg``), so that the structure pops of the phase 1 lanes depend on no
other lane's window. The bits are computed from each window with the
cycle's pops taken off, and they hold while the replay is halted. They are
cleared when a tile is taken, so the first cycle of a tile never pairs, and a
lane that popped only zero-type entries is not ready, so a step whose window
ran short never pairs either. A pair is missed when the entries arrive in the
cycle itself. This is safe only because the structure window never takes
back an entry it has shown until the entry is popped, which the bound
checker asserts on every lane.

In such a paired cycle a phase 0 lane loads LENGTH − 2, a phase 1 lane
loads LENGTH − 1 and every other active count drops by 2. Otherwise the
cycle serves phase 0 alone, a served lane loads LENGTH − 1 and every other
count drops by 1. A phase 0 lane whose window does not show its next entry
holds the step: the lanes above it in lane order wait, the lanes below it
that are served load their LENGTH unreduced, and no other count drops until
a later cycle completes the step. In a cycle that serves no lane, every active count drops
by the largest of 8, 4 and 2 that no active count is below, or by 1. A lane
is served at most once per cycle, so it gets at most one item per cycle.

The dealing rule deals the phase 0 lanes first, because their finish time
is earlier, and each of them leaves with a finish time at least two units
later. The global order of a paired cycle's entries is therefore the phase 0
lanes in lane order followed by the phase 1 lanes in lane order. The prefix
count runs over ``2 × LANES`` positions, the phase 0 lanes in the lower half
and the phase 1 lanes in the upper half, so the row of every entry, the row
marks, the combiner order and the close rule of a full block all follow
global order. A length error inside a paired cycle reports the first lane in
error in global order, and no item of that cycle is sent.

With sixteen lanes on blocks of eight nearly every unit of finish time
serves a lane, and the replay advances about two units per cycle, twice the
lanes' rate. It then runs ahead of the lanes until their job queues are full
or the combiner order halts it, and a halt is taken out of the queued jobs
rather than the lanes' time. ``make test-decode`` measures the rate on full
blocks whose finish times cover every residue modulo eight. The testbench's
model applies the same pairing rule, and with starved windows it accepts any
record that pairs fewer steps. The table gives its figures on commit
38881b7, whose RTL is that of the release.

.. list-table::
   :header-rows: 1

   * - Lanes
     - Steps
     - Serving cycles
     - Steps per cycle
   * - 16
     - 393
     - 193
     - 2.04
   * - 4
     - 197
     - 97
     - 2.03

Steps per cycle can exceed 2 because the last steps of a tile, in which
lanes leave with no entry left, pop nothing.

A row mark says that every row below ``upto`` has been dealt and that the
rows named by ``set`` have a nonzero entry in the tile. ``final`` marks the
last mark of the row tile, with ``upto`` equal to its row count.

mw_lane
~~~~~~~

.. code-block:: none

   lane job (from mw_decode), value and index (from mw_fetch)
   x request: m_xreq_valid, m_xreq_ready, m_xreq_addr[14:0]
   x return:  s_xrsp_valid, s_xrsp_ready, s_xrsp_data[63:0]
   product:   m_prod_valid, m_prod_ready, m_prod_data[63:0],
              m_prod_row[14:0], m_prod_first, m_prod_last, m_prod_tile_end
   m_tile_checked (pulse), m_tile_done (pulse), m_fire (pulse per product),
   m_err (pulse)
   m_cycle_class[1:0] (class of the previous cycle, MW_LCYC_*)
   job_prec, abort, idle

The lane checks the column index of every nonzero in its pick stage, ahead of
the x request stage and the tag FIFO. An index at or beyond the width of the
tile raises ``m_err`` and stops the lane's x requests until the abort. A tile
end passes through the same stages and raises ``m_tile_checked`` as it leaves
the pick stage. It raises ``m_tile_done`` only when it reaches the head of the
tag FIFO and issues at the multiplier, after every x read of the tile has
returned. All three pulses are registered, and ``m_err`` comes at least one
cycle after the ``m_tile_checked`` of every tile end ahead of the faulting
nonzero.

mw_racc
~~~~~~~

.. code-block:: none

   product (from mw_lane)
   update:    m_upd_valid, m_upd_ready, m_upd_data[63:0], m_upd_row[14:0],
              m_upd_tile_end
   job_prec, abort, idle

The accumulator folds the slots through one adder and schedules the tree
nodes of every open segment, oldest first, through a second adder. Its
parameters ``CONTEXTS`` (12), ``POOL_DEPTH`` (24) and ``ROB_DEPTH`` (32) size
the open segments, the partial sums and the reorder buffer that keeps updates
and tile-end tokens in stream order.

The accumulator is built from three blocks around the input stage and the two
adders:

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Contents
   * - ``u_ctx``
     - ``mw_racc_ctx``
     - Context table, open segment, tree node readiness and the grant of the
       tree adder to the oldest requesting context
   * - ``u_pool``
     - ``mw_racc_pool``
     - Partial sums (``POOL_DEPTH`` × 64 bits), used map and free entry
       search, read by the fold and by both tree operands
   * - ``u_rob``
     - ``mw_racc_rob``
     - Reorder buffer (``ROB_DEPTH`` entries of value, row, done and tile end)

The slots of a segment fill from slot 0, so the highest tree node with two
present inputs is the last add of the row. That add is marked when it is
issued. Its result is written straight into the row's reorder buffer entry
instead of the pool, and the context and both pool entries are released, the
pool entries at issue and the context when the result lands. The pool is
therefore read on three ports (the fold operand and both tree operands) and
written from three sources (a product, a fold result and a tree result).

The context table keeps each context's slot flags, node flags and pool
entries in registers of its own, written with decoded enables. The fold reads
its pool entry from a copy of the open segment's eight entries, which is
loaded with the context table.

Every datapath register of the accumulator loads only with valid data, as
listed below. A tile-end token carries no value and no row, so it leaves the
value and row of the input stage and the row of its reorder buffer entry
unwritten, and ``m_upd_row`` and ``m_upd_data`` carry no meaning with
``m_upd_tile_end`` set.

.. list-table::
   :header-rows: 1

   * - Bank
     - Loads when
   * - Input value and row
     - A product is accepted (not a tile-end token)
   * - Input flags (first, last, tile end)
     - A product or token is accepted
   * - Fold and tree adder tags, stage 0
     - The adder is issued an operation
   * - Fold and tree adder tags, stage ``n``
     - Stage ``n`` − 1 holds an operation
   * - Pool entry
     - A product is stored in it, or a fold or tree result lands in it
   * - Reorder buffer row
     - A segment opens or a one-product segment arrives
   * - Reorder buffer value
     - A one-product segment arrives, or the last add of its row lands
   * - Context entries and open segment copy
     - A segment opens, or a product below slot 8 is stored

mw_comb
~~~~~~~

.. code-block:: none

   updates from the accumulators, per lane:
              s_upd_valid[LANES], s_upd_ready[LANES], s_upd_data[LANES*64],
              s_upd_row[LANES*15], s_upd_tile_end[LANES]
   combiner order (from mw_decode):
              s_order_valid, s_order_ready, s_order_mask[LANES],
              s_order_start[LANES], s_order_phase[LANES],
              s_order_row[LANES*15], s_order_tile_end
   updates to the y buffer, per lane:
              m_upd_valid[LANES], m_upd_ready[LANES], m_upd_data[LANES*64],
              m_upd_row[LANES*15], m_upd_tile_end[LANES]
   job_fmt, job_prec, abort, idle

In the row-interleaved format each update port is connected straight
through, with valid, data, row and tile end passing forward and ready passing
back without a register. The rest of this section covers the
block-interleaved format.

The combiner folds the segment sums of each row in the order given by the
combiner order port and sends one update per row on output ports 0 to
``UPD_RATE`` − 1. The rows of a tile leave in increasing row order, which is
their global order, and the rows alternate over those ports: row ``k`` of the
tile in that order goes to port ``k mod UPD_RATE``. When every row of a tile
has been sent and every lane's tile-end token of that tile has been taken, it
offers a tile-end token on all ``LANES`` output ports at once, and no row of
the next tile is sent until all of those tokens have been accepted. The fold
uses ``mw_fp_add`` in the job precision, so a row's update is bit-identical to
((s0 ⊕ s1) ⊕ s2) ⊕ … whatever the latency and backpressure. A row with one
segment is sent as that segment's sum, unchanged.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``CONTEXTS``
     - 64
     - 16
     - Row contexts, one per row between its first order entry and its update
   * - ``VALUE_DEPTH``
     - 8
     - 8
     - Value FIFO entries per lane (segment sums and tile-end tokens)
   * - ``TICKET_DEPTH``
     - 32
     - 16
     - Ticket FIFO entries per lane
   * - ``WINDOW``
     - 4
     - 8
     - Lane window entries, segment sums paired with their tickets
   * - ``ORDER_DEPTH``
     - 64
     - 64
     - Order entries queued ahead of the head entry

The defaults follow ``LANES``, so the top level sets ``LANES`` only. Two
localparams follow from it: ``UPD_RATE`` (2 or 1) and ``ADDERS``, the number
of ``mw_fp_add`` instances, which equals ``UPD_RATE``.

Operation
^^^^^^^^^

An order entry waits in the order queue (``mw_comb_order``) and is then
loaded into the head register together with values computed from its masks: for each segment, the
ordinal of the start at or before it in global order and its position
counted from that start, and for the entry the number of starts and the
segments before the first start and after the last. The counts come from a
prefix count of each phase, with the phase 0 total added to every phase 1
lane. The expander places the head entry's segments in global order. A
start takes a new row context from a free list, and a continuation joins the
row of the start before it in the entry or, with none, the open row (the row
allocated last). Up to two starts
are placed per cycle, with every continuation between them, so an entry with
more starts takes several cycles. Each placed segment pushes a ticket, its
context and its position in the row, into its lane's ticket FIFO. A start or a
tile-end entry closes the open row, which fixes its segment count. Every
context records the tile's parity.

Each lane pairs the head of its value FIFO with the head of its ticket FIFO
and moves both into its window. A window entry is ready when its context
expects its position next and the context's sum is free or lands in this
cycle. Every cycle the oldest ready entry of each lane is found, and up to
``ADDERS`` merges (position 1 or more) and ``ADDERS`` loads (position 0) are
picked over the lanes in rotating order. A pick advances the context's next
position and marks its sum busy. In the next cycle the entry is read and
removed, and either its value is written as the row's sum (a load) or the sum
and the value enter an adder, whose result is written back after
``MW_FP_ADD_LAT`` cycles. A lane picked in one cycle is not picked in the next,
because its window is being changed. Successive merges of one row therefore
start ``MW_FP_ADD_LAT`` + 1 cycles apart, and other rows use the adders in
between.

The registers of this path load only with valid data. The second stage's
lane, context and slot registers of a merge or load slot load only when that
slot is picked, so the adders' operand reads hold between merges. A stage of
an adder's context tag loads only when the stage before it holds a merge.
When a window entry is removed, only the occupied entries above it move down.

.. list-table::
   :header-rows: 1

   * - Bank
     - Loads when
   * - Order head entry
     - An order entry is taken from the order queue
   * - Window entry ``e``
     - A paired segment is appended at ``e``, or the occupied entry ``e`` + 1
       moves down
   * - Second-stage merge or load slot
     - The slot is picked
   * - Adder tag, stage 0
     - The slot's merge enters the adder
   * - Adder tag, stage ``n``
     - Stage ``n`` − 1 holds a merge
   * - Context sum
     - A load is read, or a merge result lands
   * - Context row
     - The context is opened
   * - Output data and row
     - A finished row is sent on the port

A context is finished when it is closed, its next position equals its segment
count, its sum is not busy and its parity is that of the tile being output.
Every allocated context is also queued in allocation order, up to two per
cycle, and only the head of that queue and the context behind it can be sent. A turn register names the port of the next row.
The head goes to that port when it is finished and the port's output register
has room, and in the same cycle the context behind it goes to the other port
if it is finished too and that port has room. A sent context leaves the queue
and returns to the free list. The turn is set to port 0 when the end tokens
are launched, so every tile starts on port 0. A finished row behind an
unfinished one waits and keeps its context (see Rates and storage).

The order is required by the y buffer. Its frontier records, for each update
port, the last row taken from it, and it does not pass a row group above the
last row taken from a port that still owes rows. A row sent out of order would
let the frontier pass a row whose update has not arrived, and a port that
stopped taking rows would hold the frontier back.

The end tokens are launched when the expander has passed that tile's tile-end
entry, no context of the tile is left, every lane's value FIFO head is a
tile-end token and every output register is empty. The tokens are popped from
the value FIFOs in that cycle.

.. list-table::
   :header-rows: 1

   * - Context field
     - Width
     - Meaning
   * - ``alloc``
     - 1
     - The context holds a row
   * - ``closed``
     - 1
     - The segment count is final
   * - ``busy``
     - 1
     - The sum is being loaded or is in an adder
   * - ``parity``
     - 1
     - Tile of the row, counted modulo 2
   * - ``row``
     - 15
     - Row relative to the row tile
   * - ``count``
     - ⌈log2(LANES + 1)⌉
     - Segments of the row
   * - ``next``
     - ⌈log2(LANES + 1)⌉
     - Position of the segment to fold next
   * - ``sum``
     - 64
     - Left-to-right sum of the segments folded so far

A row has at most one segment per lane in a tile, because a lane's blocks of
one row are consecutive in its own order, so positions and counts never
exceed ``LANES``.

Rates and storage
^^^^^^^^^^^^^^^^^

Per cycle the combiner takes one order entry with up to two new rows and all
of their continuations, pairs one segment per lane, issues ``ADDERS`` merges
and ``ADDERS`` loads and sends ``UPD_RATE`` rows.

The combiner holds at most ``CONTEXTS`` rows, ``VALUE_DEPTH`` + ``WINDOW``
segment sums and tile-end tokens per lane, ``TICKET_DEPTH`` + ``WINDOW``
tickets per lane and ``ORDER_DEPTH`` + 1 order entries, and it spans at most
two tiles: the tile being output and the tile being expanded. The expander
does not take a third tile's entries until the older tile's end tokens have
gone.

A row holds its context from the cycle its start is placed until its update
is sent. That residency covers the decoder's lead over the lanes, the lane
and accumulator pipelines, the fold and the wait behind older rows. A row
with a segment in every lane adds about ``LANES`` × (``MW_FP_ADD_LAT`` + 1)
cycles of fold after its last segment sum, and every row dealt in that time
keeps its context until the long row has been sent. When every context is in
use, the expander halts, the order queue fills and the decoder halts on the
order port, which costs every lane those cycles once its queued jobs run out.

The sizes put the slack in the order queue, because an order entry is
``LANES`` × 18 + 1 bits in a RAM, while a context is about 100 flops and a
term in the ready, done and tile logic. The queue is a ``mw_fifo`` of 64
entries (18,496 bits in the large build and 4,672 in the small one), held in
``mw_ram_1r1w`` macros. The large build has 64 contexts, the most that 6-bit
context numbers address, and the small build has 16. The expander places an
entry as soon as contexts and tickets allow, so a queued entry costs no
latency, and a lane whose next segment sum belongs to a queued row holds that
sum at the head of its value FIFO until the row is placed. A lane stalls only
once its value FIFO and its accumulator's reorder buffer are full. The halts
of the block runs of ``make throughput`` are counted under Combiner account
in the timing guide.

A decoder that runs further ahead of the lanes lengthens the residency of
the rows placed while contexts are free. The rows it deals beyond them wait
in the queue, and once the queue is full the decoder halts with its lead in
the lane job queues, which costs the lanes nothing while that lead lasts.

The allocation queue has a power-of-two number of entries of one context
number each (64 × 6 bits in the large build, 16 × 4 bits in the small one)
and is held in flops.

.. list-table::
   :header-rows: 1

   * - Held at most
     - Large
     - Small
   * - Rows (contexts)
     - 64
     - 16
   * - Segment sums and tile-end tokens
     - 192 (12 per lane)
     - 64 (16 per lane)
   * - Tickets
     - 576 (36 per lane)
     - 96 (24 per lane)
   * - Order entries
     - 65
     - 65

When a lane's value FIFO is full, its ``s_upd_ready`` is low and the
accumulator holds its update in its reorder buffer. When the expander cannot
place the head entry, because no context is free for a start, a ticket FIFO
in the entry's next group of segments is full or a third tile would begin,
the head entry stays, the queue fills and ``s_order_ready`` falls, so the
decoder halts its replay step.

Deadlock freedom
^^^^^^^^^^^^^^^^

Take R, the first row in global order of the tile being output that has not
been sent. Every earlier row has been sent, so in every lane each segment
before R's segment has left the combiner, and R's segment is the next one
that lane pairs. Its value FIFO holds nothing older, so there is room for the
value, and the accumulator delivers it because the decoder dealt every entry
of R by the step that ended the row. A full window cannot keep it out,
because entries enter the window in lane order.

If R has not been placed yet, its entry is in the order queue or the head
register. The expander places rows in global order, so every placed row of
the tile has been sent, no context is in use, every ticket FIFO is empty and
no third tile is open, and the expander places R. Segment sums of rows that
are still queued wait at the heads of their value FIFOs, behind R's.

Once R is placed, it is the head of the allocation queue, because contexts
are queued in global order and every older one has been sent. If R is closed, all of its tickets
have been pushed, so R folds position by position and is sent without any help
from the expander. The finished rows behind R wait, but nothing that R needs
waits on them. If R is still open, it is the newest row, and it is then the
only context in use because any later row would have closed it. Every ticket
FIFO then holds at most R's one ticket, so none of them is full and a context
is free, and the expander can go on until a start or the tile end closes R.
The tile's end tokens follow once its last row has gone, because each lane's
token is the next item in that lane.

The expander therefore waits only on conditions that the oldest row clears,
which needs ``CONTEXTS`` and ``TICKET_DEPTH`` to be at least 2. The checker
asserts that no ticket is pushed into a full FIFO, that a context is taken
only from the free list, that the free count and the allocated contexts always
add up to ``CONTEXTS``, and that every consumed segment sum carries the row of
its context. It also asserts that the rows of a tile are loaded into the ports
in increasing row order and in turn starting at port 0, that each port
delivers its rows in increasing order, and that at the tile end port 0 has
taken the same number of rows as every other row port or one more.

Abort and idle
^^^^^^^^^^^^^^

While ``abort`` is high the combiner takes and drops every update and order
entry, offers nothing, and clears its FIFOs, windows, contexts, free list and
adder tags. ``idle`` is high when no order entry, ticket, segment sum, context,
tile or output is held.

Verification
^^^^^^^^^^^^

``make test-comb`` builds the combiner with ``mw_comb_chk`` bound for 16 and 4
lanes and runs the seeds of ``dv/tests/cases/comb_seeds.txt``. The testbench
deals random tiles by the dealing rule, with rows of 0 to 100 nonzeros, empty
rows, single-block rows, rows spanning every lane and tiles with no segment,
gives every segment a random sum in the job precision (NaN with payloads,
infinities, signed zeros, subnormals and values near overflow included), cuts
the global order into entries with lanes rising inside each phase (most
profiles use both phases, with phase 0 or phase 1 left empty in some
entries and random phase bits on lanes outside the mask), and feeds the
lanes with random gaps against random output backpressure. Every row is
checked bit for bit against a left-to-right fold on the host, every tile's
rows must arrive before its end tokens, and row ``k`` of a tile in increasing
row order must arrive on port ``k mod UPD_RATE`` as that port's row
``k div UPD_RATE``. It also checks the row-format pass-through, an abort in
mid tile followed by a clean job, the merge rate on rows of three segments with
everything ready, and the time taken on tiles of 670 rows where one row holds
a quarter of the nonzeros and the others have 8 to 48.

In that paced profile the testbench replays the top level's timing. A
decoder model deals the entries at its replay time and halts while four of
them wait, and it runs at most 32 units of finish time (four lane jobs) ahead
of the lanes. The lanes advance one unit per cycle while the decoder has
dealt their work and no lane has more than 32 sums waiting to be taken. A
segment sum is offered 52 cycles (large) or 53 cycles (small) after the
lanes pass the segment's end, the lane's job to its first product plus its
last product to the sum as measured by ``make throughput``. The decoder
replays one unit per cycle in the large build, as the top level's does on
that matrix, and two in the small one. The profile runs again with a
decoder of two units per cycle and 16 jobs per lane, whose entries hold the
later unit in phase 1.

.. list-table::
   :header-rows: 1

   * - Measurement (seed 1)
     - Large
     - Small
   * - Merges per cycle, three-segment rows, 10% to 90% of the rows
     - 1.88 (peak 2)
     - 0.92 (peak 1)
   * - Paced arrival, top level's decoder, cycles against the lanes' own time
     - 4,795 against 4,755 (99.2%)
     - 18,864 against 18,839 (99.9%)
   * - Paced arrival, decoder of two units per cycle and 16 jobs per lane
     - 4,784 against 4,745 (99.2%)
     - 18,736 against 18,713 (99.9%)

mw_xbuf
~~~~~~~

.. code-block:: none

   x requests and returns, per lane (as in mw_lane, flattened)
   x load request (the handshake between mw_seq and mw_fetch):
              s_xload_fire, s_xload_count[14:0], s_xload_base[14:0]
   x load beats (from mw_fetch)
   m_xload_done (to mw_seq)
   bank sleep: sleep_en (CTRL.SLEEP_EN), job_start (job handshake into
              mw_seq), s_xext_lo[14:0], s_xext_hi[14:0] (from mw_seq)
   SECDED (see SECDED below): ecc_inject, ecc_inject_bit0, ecc_inject_bit1,
              ecc_inject_entry, m_inject_done, m_ecc_corr, m_ecc_uncorr,
              m_ecc_err_valid, m_ecc_err_entry
   job_prec, abort, idle

``m_xld_entry`` is the buffer entry of the beat's first entry, with the load's
base already added. The x buffer takes load beats only while a load runs.

A load request that arrives while a load runs waits in a register until the
running load is done. Its beats are held at the ports (``s_xld_ready`` low)
meanwhile. A load can only wait when the job uses halves, and then it writes
the other half, so a beat is the waiting load's exactly when the top bit of
its entry equals that of the waiting load's base.

Beats of several ports are accepted in one cycle when they write different
banks or different halves. The half of a beat is the top bit of its entry. A
beat is accepted when every bank it writes has room in that half's write
FIFO in every replica and no beat of the same half offered by a port ranked
above it writes one of those banks. The ranking rotates by one port in every
cycle in which a beat is offered, so every port's beats get their turn. A held beat takes no
part in the ranking, so it never holds back a beat of the running load on
another port. The running load is done when every entry is counted, no
beat is in the accept register and the write FIFOs and write command
registers of every bank are empty. ``m_xload_done`` pulses in the next cycle,
and on that edge the waiting load starts with its count cleared, so its
first write reaches a bank four cycles after the last write of the load
before it. Each port returns its beats in load order, so a held beat blocks
only later beats of the same load.

Each replica serves eight lanes (``mw_xbuf_replica``) and has ``X_BANKS``
single-port banks of 72-bit words. Entry ``e`` is in bank ``e mod X_BANKS``.
Every lane keeps eight unserved requests and offers the two oldest to the
banks, so it can take two grants in a cycle (``mw_xbuf_lane``). A bank grants
one entry per cycle, rotating its priority over the requests, and every other
request of the replica for the same entry in that cycle is granted with it.
The read data goes to each of those requests, so a column that every lane
reads costs one bank read per cycle and does not serialize the lanes. A
16-slot reorder buffer per lane returns the data in request order.

A bank has one write path per half, each with a two-word FIFO, an
``mw_ecc_enc`` encoder and a write command register, and every replica has
its own copy of them. The two halves of the buffer lie in different slices,
so a bank takes one write into each half in the same cycle. A bank also has
a read command register, and each of its 256-row macro slices takes the read
or the write of its own half, whichever addresses it (``mw_xbuf_bank``). A
write is issued in any cycle in which no request of the bank, granted or
not, addresses the slice of its FIFO's head word, so the lanes lose no grant
to it. A load into one half therefore goes on at one write per bank per
cycle while the lanes read the other half, and a load into both halves is
written at up to two words per bank per cycle. The test is taken over the
requests rather than the grant, to keep the arbiter out of the FIFO's pop
path. In a build whose banks have one slice the buffer has a single write
path per bank.

A read granted in cycle 0 is returned in cycle 5 at the earliest.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - Bank grant, requests for the same entry merged
   * - 1
     - Bank command register, RAM access
   * - 2
     - RAM output
   * - 3
     - Registered bank output, checked by ``mw_ecc_dec``
   * - 4
     - Checked word and flags registered per bank, crossbar to the reorder
       buffer
   * - 5
     - Return offered to the lane; ``m_ecc_corr`` and ``m_ecc_err_valid``

The check has a stage of its own so that the decoder and the crossbar are not
in one path. ``make test-xbuf`` measures the lane rate with this latency.

An injection request (``ecc_inject`` non-zero) is registered and applies to
the next load write of ``ecc_inject_entry`` whose beat is accepted. The flip
positions travel with the word through the load FIFO, so the request can be
cleared as soon as ``m_inject_done`` pulses. After a pulse the x buffer
ignores the request until it sees it cleared, because its registered copy
lags the command processor by a cycle.

``m_ecc_corr`` is the number of corrected words among the bank reads of one
cycle over both replicas, so a merged read counts once. ``m_ecc_uncorr``
counts the uncorrectable words of the same reads in the same way.
``m_ecc_err_valid`` pulses for the first uncorrectable read after ``abort``
was last high, with the entry in ``m_ecc_err_entry``. The word is not written
into the reorder buffer, so the lane waits until the sequencer aborts the job.

Every bank is a stack of 256-row macro slices. Slice ``s``
of every bank holds the entries from ``s·256·X_BANKS`` up, so a slice covers
4,096 entries in the large build and 2,048 in the small one, and the slices
of the same number sleep together in every bank and replica. ``sleep_en`` is
sampled on ``job_start``, so the unit clock gates of both buffers must be
open in that cycle. While it is set, a slice sleeps when none of its
entries lies in either half's extent, which is ``[0, s_xext_lo)`` and
``[TILE_ENTRIES/2, TILE_ENTRIES/2 + s_xext_hi)``, or in the entries of a load
that is being requested, is waiting or is running.

The sleep register is loaded every cycle from these terms. The load terms
come from the request itself (``s_xload_base`` and ``s_xload_count`` on the
handshake) and then from the waiting and running load registers, so a slice
wakes in the cycle after the request whatever the extents show by then, and
stays awake while its load waits. The first beat of a load is accepted a cycle after the
request at the earliest and written to its bank two cycles later, so the
slice is awake two cycles ahead. This holds for a load into a half that has
slept while the lanes read the other half. The lanes read only columns of a
loaded tile, and the sequencer frees a half only after every lane has taken
all x of its last tile, so no read is pending when an extent shrinks. After
an abort the extents clear a cycle after ``abort`` rises and the sleep
register a cycle after that, by which time the last bank command of the job
has been executed.

Every datapath register loads only with a valid operand: a queue entry only
when it holds a request after the update, a bank command, write word or
checked word only with its request, and a reorder slot only with its read.
While no return is offered, ``m_xrsp_data`` holds the last word taken, so the
lane's multiplier operand does not follow the reorder buffer's stale slots.
The injection entry and bits are copied only while an injection is requested.

``make test-xbuf`` runs every case on one replica of the large build and on
both builds. Besides the lane rates, SECDED, loads under reads and bank sleep
above, it requests a second load into the upper half a few cycles after a
load into the lower half and checks that the second waits, that both finish
in order and that every lane then reads both halves correctly. It does so
with full and partial halves, in binary64 and binary32 and with gaps in the
beats, and then with each of these while the second load waits: a single
flip injected into an entry of the waiting load, which must land with that
load's write and be corrected once; an abort, after which neither load may
report done and the buffer must be idle; a reset, followed by a load in the
first cycle after it; and ``sleep_en`` set with no extents, where the
waiting load's slice must be awake and the other slice of its half asleep.
``mw_xbuf_chk`` models the outstanding loads as a queue of two and asserts
that a second load writes the other half, that a beat of the waiting load is
never accepted and that a slice of a waiting or running load never sleeps.
Its replica and bank checkers assert that a write FIFO is never pushed while
full and takes only words of its own half, that a slice gets at most one
command in a cycle, that every write path stays in the slices of its half
and that no write reaches a sleeping slice.

mw_ybuf
~~~~~~~

.. code-block:: none

   row tiles (from mw_seq), updates per lane (from mw_racc, flattened)
   row marks (from mw_decode)
   y_old request and return (to and from mw_fetch)
   write bursts (to mw_wr_mgr):
              m_wb_valid, m_wb_ready, m_wb_addr[47:0], m_wb_len[2:0],
              m_wb_last_of_job
              m_wbd_valid, m_wbd_ready, m_wbd_data[255:0], m_wbd_strb[31:0],
              m_wbd_last
   m_ytile_issued (to mw_seq)
   bank sleep: sleep_en, job_start (as in mw_xbuf)
   SECDED: ecc_inject[1:0], ecc_inject_bit0[6:0], ecc_inject_bit1[6:0],
           ecc_inject_entry[14:0], m_inject_done, m_ecc_corr[5:0],
           m_ecc_uncorr[5:0], m_ecc_err_valid, m_ecc_err_entry[14:0]
   job_prec, job_fmt, job_alpha, job_beta, job_id, abort, idle

The address and length of a burst are offered only when all of its beats are
in the staging buffer. A writeback group of ``WB_ROWS`` rows fills an aligned
part of its 32-byte beat, because a row tile starts on a 32-byte boundary, so
row ``j`` of a group always takes element ``j`` of that part of the y_old beat
and lands in element ``j`` of that part of the write beat. A y_old beat
returned with an error stops group issue from the next cycle, before the beat
can reach the head of the y_old FIFO, so no group is scaled with it.

Row ``r`` of the row tile is stored in bank ``r mod Y_BANKS``. Every bank
word holds the sum in bits 63:0, its check bits in bits 71:64 and the tag of
the row tile that wrote it in bits 79:72. The check bits cover the sum and the
tag together, as the 72 data bits of a Hsiao (80,72) code
(``mw_ecc_enc`` and ``mw_ecc_dec`` with ``DATA_W`` = 72, the tag in data bits
71:64), so the 80-bit word fits three 32-bit macro columns. The tag
counts row tiles, so a row was written in the current row tile exactly when
its stored tag equals the current one, and no flags need clearing between
row tiles. After reset, and after the row tile that uses the last tag (255),
the y buffer writes a zero word with tag 0 into every bank row before it
takes the next row tile. The sweep writes the same row of every 256-row
macro slice of a bank at once, so it takes 256 cycles in both builds.

Each update port ends in a skid buffer of two entries, a front and a back
entry. ``s_upd_ready`` comes from a register that is set while the back entry
is free and the port has not taken its tile end in the open column tile. It
is low while no row tile is open for updates, and ``abort`` forces it high. A
port therefore takes one update per cycle while the selection empties its
front entry every cycle, and two more once the selection stops. The
selection offers the first port with a front update in rotated lane order
and, in the large build, the last one, and the slot queues of two entries
each take as many of the two as they have room for. The rotation moves by
one lane in every cycle in which a front entry holds an update. A tile end passes
through the skid like an update, so it leaves after every earlier update of
its port, and the port counts as ended only then. After its tile end a port
takes nothing until the column tile ends, so no skid holds an entry of the
next column tile and the barrier finds every skid empty. The row taken from
a port, which the frontier watches, is recorded when the entry leaves the
skid, so an update in a skid still holds the frontier. The skids are cleared
by reset and abort.

Updates of the first column tile are written without a read. An update of a
later column tile reads its row and adds its tile sum to the stored sum when
the tag matches, or to -0 otherwise. This relies on at most one update per
row and tile, which the row-interleaved format gives and the combiner gives
in the block-interleaved format. An update waits while an update of the same
row is between issue and write, or while its bank is taken.

In the large build the two update slots can need the same bank in the same
cycle. They then take turns: a turn register names the slot that issues, and
it passes to the other slot after every such cycle, so an update waits in its
slot for at most a few bank cycles. A fixed order would let a stream of
updates in slot 0 hold slot 1 for as long as the stream lasts, with the
frontier standing at the group of the held row. The block benchmark makes
such streams, because
the rows of one column tile all fall in one bank (see Throughput in the
timing guide). The turn register is cleared by reset and abort.

The writeback reads every row of the frontier group, and a row whose tag
does not match sums to +0. The frontier passes a group of the last column
tile when every row of the group is below the dealt row count of the row
marks, no update of the group is queued or in the pipeline, and no update
port still owes a row at or below the group. For each port the y buffer
keeps the last row marked for it and the last row taken from it in the last
column tile. A port owes a row while it has not ended the tile and has taken
no row yet or a row below its last marked row, and the frontier then waits
for every group above its last taken row. This state does not grow with the
tile. In the row-interleaved format the marked rows of port ``l`` are those
of lane ``l``. In the block-interleaved format every marked row is owed by
ports 0 to ``UPD_RATE - 1``, so the combiner must send its rows in increasing
row order on each of those ports, and the last row marked for them is the
highest row of the mark. The marked rows are compared to find it, because a
mark of a paired decoder cycle can carry a higher row on a lower lane. Without the combiner a block job's rows
arrive on every port and the frontier can pass a row too early.

Every word read is checked and corrected, and the tag is compared after
correction. A corrected word counts only when its tag matches, because the
sum of an earlier row tile is not used. An uncorrectable word fails whatever
its tag reads, since the tag may hold the flipped bits. It pulses
``m_ecc_err_valid`` with the row in ``m_ecc_err_entry``, and from then on
until the abort no burst address is offered, so a burst that holds the row is
never issued. The failed word stays in its bank, so the y buffer also runs the
tag sweep before it takes the next row tile, which rewrites every word and
keeps the stale word from failing a later job. ``m_ecc_corr`` counts the
corrected words of each cycle and ``m_ecc_uncorr`` the failed ones. An
injection flips its bits (0 to 79) in the next write of a sum to row
``ecc_inject_entry``, the sweep excepted, and ``m_inject_done`` pulses in the
cycle after.

The port skids, update selection, slot queues, issue and the read-add-write
pipeline with its adders are in ``mw_ybuf_upd``. The banks, tags, sweep and SECDED logic
are in ``mw_ybuf_store`` and ``mw_ybuf_bank``, the row progress is in
``mw_ybuf_flags`` and the scaling and burst assembly are in ``mw_ybuf_wb``.

Every bank is a stack of 256-row macro slices, and slice ``s`` of every bank
holds the rows from ``s·256·Y_BANKS`` up (2,048 rows in the large build, 1,024
in the small one). With ``sleep_en`` sampled set, a slice sleeps when none of
its rows is below the row count of the row tile. The sleep register takes the
row count from ``s_ytile_rows`` in the cycle the row tile is taken, so a slice
wakes in the next cycle, at least three cycles before the first write or
writeback read of the row tile can reach it. A writeback group is aligned to
``WB_ROWS`` rows and never crosses a slice, so the rows past the row count
that a group or a burst covers never lie in a sleeping slice, and those rows
are masked from the bank reads as well. Between row tiles the slices of the
last row tile stay awake.

Every slice wakes in the cycle the sweep starts, a cycle before the first
sweep write, and stays awake until the cycle after the last. A slice goes to
sleep only in a cycle with no update in the pipeline and no bank command,
because after an abort the update pipeline keeps writing for up to
``3 + MW_FP_ADD_LAT`` cycles while the next row tile can already be offered.

The queue entries, slots and update pipeline registers load only with an
update, and the stored sum and y_old operands of the adders and multipliers
are taken into their operand registers only with a valid input. y_old is
carried through the group pipeline only when ``β`` is nonzero, and the
injection row and bits are copied only while an injection is requested.

mw_wr_mgr
~~~~~~~~~

.. code-block:: none

   AXI4 write manager: m_axi_wr_*
   write bursts (from mw_ybuf), record write (from mw_cmd)
   write tracking (to mw_cmd): wr_busy[1:0], wr_error[1:0],
              wr_err_addr[2*48], wr_clear[1:0]
   oldest write (to mw_cmd): head_record, head_slot
   job_id, axi_attr, stop (from mw_cmd), idle

``wr_err_addr`` of a slot holds the address of the slot's first burst whose
response was SLVERR or DECERR since its last ``wr_clear``. It is valid while
``wr_error`` of the slot is set.

mw_pwr
~~~~~~

.. code-block:: none

   Q-channel: qreq_n, qaccept_n, qdeny, qactive, s_apb_psel, s_apb_pwrite,
              quiet, work_pending, run_allowed, accepted
   clock enables: unit_idle[UNITS], unit_wake[UNITS], unit_en[UNITS]
   engine idle: datapath_idle (from mw_cmd)
   watched levels: lanes_idle, ecc_inject[3:0], ecc_inject_bit0[6:0],
              ecc_inject_bit1[6:0], ecc_inject_entry[14:0]

The power manager sits inside ``mw_cmd`` and runs on ``clk``. It holds the
Q-channel logic and one clock enable per gated unit. The command processor,
the sequencer, the power manager itself and the APB port stay on ``clk``.
``mw_spmv_top`` places one ``mw_clk_gate`` per unit, with ``test_en`` driven
from the top-level port of that name, and clocks the unit from the gate's
``gclk``. There are
``UNITS = LANES + 6`` gates, 22 in the large build and 10 in the small one.

.. list-table::
   :header-rows: 1

   * - Index
     - Gated unit
     - Wake inputs
     - Idle terms besides ``idle``
   * - 0
     - ``mw_fetch`` with its ``mw_rd_mgr``
     - descriptor, table, lane base, credit, x load and y_old requests,
       ``m_axi_rd_rvalid``, a non-zero ``str_pop``, a change of
       ``lanes_idle``
     - no ``arvalid``, no response or x load beat, no value, index or
       structure entry offered, no read error
   * - 1
     - ``mw_decode``
     - ``s_dtile_valid``
     - no lane job, row mark, order entry or error, no pop
   * - 2
     - ``mw_comb``
     - any ``s_upd_valid``, ``s_order_valid``
     - no update offered
   * - 3
     - ``mw_xbuf``
     - a job start, any x request, an accepted x load, any load beat, a
       change of its injection inputs
     - no return, no ``m_xload_done``, ``m_inject_done`` or
       ``m_ecc_err_valid``, ``m_ecc_corr`` and ``m_ecc_uncorr`` zero
   * - 4
     - ``mw_ybuf``
     - a job start, row tile, any update, row mark, y_old return, a change
       of its injection inputs
     - ``s_ytile_ready`` high, no y_old request, burst or beat, no
       ``m_ytile_issued``, ``m_inject_done`` or ``m_ecc_err_valid``,
       ``m_ecc_corr`` and ``m_ecc_uncorr`` zero
   * - 5
     - ``mw_wr_mgr``
     - burst, beat and record write, ``bvalid``, ``wr_clear``
     - no ``awvalid`` or ``wvalid``, no record response
   * - 6 + l
     - ``mw_lane`` and ``mw_racc`` of lane l
     - lane job, value, index, x return
     - the accumulator's ``idle``, no x request, product or update, no
       ``m_fire``, ``m_tile_checked``, ``m_tile_done`` or ``m_err``

Every unit with an ``abort`` input also wakes while ``abort`` is high. The
top level builds ``unit_wake`` and ``unit_idle`` from the port signals in
the table, so ``unit_idle`` is high only when the unit reports ``idle`` and
drives no valid and no pulse. The enable of a unit is

.. code-block:: none

   unit_en = !rst_n || wake || idle_count < MW_PWR_HOLD

where ``wake`` is ``unit_wake`` or a change of a watched level, and
``idle_count`` counts the cycles in a row with ``unit_idle`` high and no
wake, up to ``MW_PWR_HOLD`` (4). The gate is therefore open in every reset
cycle, opens in the cycle a transfer is offered, stays open while the unit is
busy and closes after four idle cycles. The latch of the gate samples the
enable while ``clk`` is low, so a wake that is valid before the rising edge
clocks the unit at that edge and no transfer waits.

The fetch copies ``lanes_idle`` into a register on every edge, and the x and
y buffers copy their injection inputs. The power manager keeps its own copy
of these levels on ``clk`` and wakes the unit in any cycle in which a level
differs from the copy, so the register inside a stopped unit always holds the
current value. The y buffer's ``s_ytile_ready`` is low during its tag sweep,
which its ``idle`` does not show, so the ready term holds the clock through
the 256-cycle sweep after reset and at every tag wrap.

A unit designer must keep to the gating contract below. The top-level
checker ``mw_gate_chk`` checks, for every closed gate, that no transfer or
abort is offered to the unit, that it drives no valid and that it reports
``idle``.

- A unit that reports ``idle`` holds no job state, drives no valid and no
  pulse, and runs no sweep, timer or free-running counter.
- A register that samples an input on every edge must either sample a valid
  or a pulse that wakes the unit, or be listed among the watched levels.
- A new input with a valid, or a new output that must be seen while the unit
  sleeps, needs its term in the top level's ``unit_wake`` or ``unit_idle``.

The engine is idle when ``datapath_idle`` from the command processor is high,
which is when no job is offered or in the datapath, no record is queued,
written or awaiting its response, no descriptor fetch is in flight, and
neither AXI manager has a transaction outstanding, and the y buffer reports
idle. Apart from the y buffer, this does not wait for the units' own idle
reports, so a unit's drain after the job counts against the limit. The y
buffer is the exception because it sweeps its tags for 256 cycles after reset
and after the row tile that uses the last tag, with nothing at its ports. With no wake, every enable is
low four cycles after its unit reports idle, inside the 32-cycle limit (``MW_PWR_IDLE_LIMIT``) that
``mw_pwr_chk`` checks. Two ``mw_en_probe`` instances are bound to the power
manager: kind ``clock`` watches ``unit_en`` on ``clk``, with a cycle counted
as empty when the gate is open for the hold alone, and kind ``idle`` watches
engine idle.

With ``MW_ASAP7_CELLS`` defined, ``mw_clk_gate`` is the library's
``ICGx1_ASAP7_75t_R`` cell. Otherwise it is a latch and an AND gate, and
``make elab`` accepts exactly the latches from ``mw_clk_gate.v`` whose output
is ``g_lat.en_lat``. In Verilator 5.052, flops on ``gclk`` and on ``clk``
sample the same values at an edge, provided that the testbench changes the
inputs before it evaluates the low phase of ``clk``, as the top-level
testbench does. An input changed between the low-phase and the high-phase
evaluation is not seen by the latch.

Reset
-----

Every unit takes the synchronous active-low ``rst_n``, and every unit clock
gate is open while it is low, so a gated unit is reset on the same edge as
the rest of the engine. Control state is reset, registers that only carry
data with a valid keep no reset, and the macros keep their contents. The AXI
valid and ready outputs and ``pready`` are ANDed with ``rst_n``, so they are
low in every reset cycle. The x and y buffers also refuse every transfer in
the first cycle after reset, and the y buffer then runs its tag sweep before
it takes a row tile.

Control units
~~~~~~~~~~~~~

Every register of the control units that steers a handshake, a state, a
counter, a compare or the size of a request has a synchronous reset, so
each of them is known once ``rst_n`` has been low for a cycle. The table below lists every register of these units that has
no reset, and the payload-like registers that have one because control logic
reads them. A row that names a valid bit holds payload, which is read only
while that bit, itself reset, says the register holds data. The bit counts
are those of the elaborated design, summed over every instance of the unit,
and a RAM macro's contents are not counted.

.. list-table:: Reset of the control units' registers
   :header-rows: 1
   :widths: 14 44 8 8 26

   * - Unit
     - Registers
     - Small build (bits)
     - Large build (bits)
     - Reset or qualifying valid bit
   * - ``mw_cmd``
     - record queue status (``rq_status``)
     - 32
     - 32
     - reset
   * - ``mw_cmd``
     - write slot tags (``slot_tag_reg``)
     - 64
     - 64
     - ``s_wr_head_slot`` of a y burst, whose slot was loaded when its job started
   * - ``mw_cmd``
     - record address and data (``rec_addr_reg``, ``rec_data_reg``)
     - 288
     - 288
     - ``rec_valid_reg``
   * - ``mw_cmd``
     - record queue fields (``rq_tag``, ``rq_unit``, ``rq_detail``, ``rq_cycles``, ``rq_nnz``)
     - 928
     - 928
     - ``rq_count_reg``
   * - ``mw_cmd_dsc``
     - control word (``ctrl_reg``)
     - 24
     - 24
     - reset
   * - ``mw_cmd_dsc``
     - verdict status (``status_reg``)
     - 8
     - 8
     - reset
   * - ``mw_cmd_dsc``
     - descriptor fields (``tag_reg``, ``m_reg``, ``n_reg``, ``h_reg``, ``w_reg``, ``alpha_reg``, ``beta_reg``, ``xaddr_reg``, ``yaddr_reg``, ``ltaddr_reg``, ``ttaddr_reg``, ``addr_high_reg``, ``addr_low_reg``)
     - 488
     - 488
     - ``state_reg`` (``D_CHECK``, ``D_HOLD``)
   * - ``mw_cmd_dsc``
     - ring read address (``req_addr_reg``)
     - 48
     - 48
     - ``state_reg`` (``D_REQ``)
   * - ``mw_cmd_dsc``
     - verdict detail (``detail_reg``)
     - 64
     - 64
     - ``state_reg`` (``D_HOLD``)
   * - ``mw_seq``
     - job geometry and beta (``m_reg``, ``n_reg``, ``h_reg``, ``w_reg``, ``beta_reg``)
     - 192
     - 192
     - reset
   * - ``mw_seq``
     - job operands (``alpha_reg``, ``xaddr_reg``, ``yaddr_reg``, ``ltaddr_reg``, ``ttaddr_reg``)
     - 256
     - 256
     - ``start_reg`` (addresses), ``in_valid`` of the alpha multiplier in ``mw_ybuf_wb`` (``alpha_reg``)
   * - ``mw_seq_walk``
     - dispatch stage flags (``b_first_col_reg``, ``b_last_col_reg``, ``b_last_row_reg``)
     - 3
     - 3
     - reset
   * - ``mw_seq_walk``
     - divider quotient (``div_quot_reg``)
     - 32
     - 32
     - reset
   * - ``mw_seq_walk``
     - geometry stage flags (``a_first_col_reg``, ``a_last_col_reg``, ``a_last_row_reg``)
     - 3
     - 3
     - reset
   * - ``mw_seq_walk``
     - walk counters and first-column flag (``walk_row_rem_reg``, ``walk_col_rem_reg``, ``walk_first_col_reg``)
     - 65
     - 65
     - reset
   * - ``mw_seq_walk``
     - column tile count (``cols_reg``)
     - 32
     - 32
     - ``cols_valid_reg``
   * - ``mw_seq_walk``
     - dispatch stage entry (``b_nnz_reg``, ``b_str_reg``, ``b_rows_reg``, ``b_width_reg``, ``b_yaddr_reg``)
     - 334
     - 1102
     - ``b_valid_reg``
   * - ``mw_seq_walk``
     - divider operands (``div_num_reg``, ``div_rem_reg``)
     - 64
     - 64
     - ``div_steps_reg``
   * - ``mw_seq_walk``
     - walk y address (``walk_yaddr_reg``)
     - 48
     - 48
     - reset
   * - ``mw_seq_walk``
     - geometry stage entry (``a_nnz_reg``, ``a_str_reg``, ``a_rows_reg``, ``a_width_reg``, ``a_yaddr_reg``)
     - 334
     - 1102
     - ``a_valid_reg``
   * - ``mw_seq_xload``
     - half end counts (``end_reg``)
     - 64
     - 64
     - reset
   * - ``mw_seq_xload``
     - load column count (``col_rem_reg``)
     - 32
     - 32
     - reset
   * - ``mw_seq_xload``
     - load address (``xaddr_reg``)
     - 48
     - 48
     - ``m_xload_valid``
   * - ``mw_seq_xload``
     - load count (``count_reg``)
     - 15
     - 15
     - ``m_xload_valid``
   * - ``mw_seq_tbl``
     - lane table pointer (``lane_ptr_reg``)
     - 48
     - 48
     - reset
   * - ``mw_seq_tbl``
     - lane entry (``lane_index_reg``, ``lane_val_reg``, ``lane_idx_reg``, ``lane_str_reg``)
     - 148
     - 148
     - ``lane_valid_reg``
   * - ``mw_seq_tbl``
     - table request (``req_addr_reg``, ``req_beats_reg``)
     - 52
     - 52
     - ``req_valid_reg``
   * - ``mw_seq_store``
     - landing reader and beat (``land_reader_reg``, ``land_beat_reg``)
     - --
     - 3
     - reset
   * - ``mw_seq_store``
     - output last flags (``out_last_reg``)
     - --
     - 1
     - reset
   * - ``mw_seq_store``
     - last flags of stored entries (``last_flags_reg``)
     - --
     - 4
     - ``complete_reg``
   * - ``mw_seq_store``
     - output entries (``out_data_reg``)
     - --
     - 2048
     - ``out_valid_reg``
   * - ``mw_fetch``
     - x chunk address and count (``xl_addr_reg``, ``xl_left_reg``)
     - 58
     - 58
     - reset
   * - ``mw_fetch``
     - y_old chunk address and count (``yl_addr_reg``, ``yl_left_reg``)
     - 47
     - 47
     - reset
   * - ``mw_fetch``
     - x chunk entry (``xl_entry_reg``)
     - 15
     - 15
     - reset
   * - ``mw_fetch``
     - x part waiting to be cut, address and count (``xo_addr_reg``, ``xo_left_reg``)
     - 58
     - 58
     - reset
   * - ``mw_fetch``
     - x part waiting to be cut, entry (``xo_entry_reg``)
     - 15
     - 15
     - reset
   * - ``mw_fetch_stream``
     - request size (``req_beats_reg``, ``req_part_reg``)
     - 60
     - 240
     - reset
   * - ``mw_fetch_stream``
     - request address (``req_addr_reg``)
     - 516
     - 2064
     - ``req_valid_reg``
   * - ``mw_fetch_stage``
     - head beats (``head0_reg``, ``head1_reg``)
     - 4096
     - 16384
     - ``head_count_reg``
   * - ``mw_rd_mgr``
     - R beat flags (``r_err_reg``, ``r_last_reg``)
     - 4
     - 16
     - reset
   * - ``mw_rd_mgr``
     - AR payload (``ar_addr_reg``, ``ar_len_reg``, ``ar_cache_reg``, ``ar_prot_reg``, ``ar_qos_reg``)
     - 114
     - 456
     - ``ar_valid_reg``
   * - ``mw_rd_mgr``
     - R beat data (``r_data_reg``)
     - 512
     - 2048
     - ``r_valid_reg``
   * - ``mw_wr_mgr``
     - AW payload (``aw_addr_q``, ``aw_len_q``, ``aw_cache_q``, ``aw_prot_q``, ``aw_qos_q``)
     - 62
     - 62
     - ``aw_valid_q``
   * - ``mw_wr_mgr``
     - W payload (``w_data_q``, ``w_strb_q``)
     - 288
     - 288
     - ``w_valid_q``
   * - ``mw_wr_mgr``
     - error address (``err_addr_q``)
     - 96
     - 96
     - ``err_q``
   * - ``mw_fifo``
     - output word of the x beat stage of ``mw_fetch_chunk`` (``ob0``)
     - 550
     - 2200
     - reset
   * - ``mw_fifo``
     - output stage of every other RAM FIFO (``ob0``, ``ob1``), and ``ob1`` of the x beat stage
     - 3334
     - 8512
     - ``ob_cnt``
   * - ``mw_fifo``
     - entries of a register FIFO, every instance (``mem``)
     - 31132
     - 102000
     - ``cnt``
   * - ``mw_ram_1r1w``
     - read slice select (``rd_slice_q``)
     - 2
     - 1
     - ``pend`` of the enclosing ``mw_fifo``
   * - ``mw_ram_stack``
     - read row (``read_row_reg``)
     - 40
     - 88
     - ``read_valid_reg``

The geometry, beta, walk counters and column flags of the sequencer are reset
because the walk, the x load and the write-back compare them in every cycle
and mask the result with a valid bit only afterwards. The same holds for the
burst sizing registers (``lane_ptr_reg``, ``xl_addr_reg``, ``xl_left_reg``,
``xo_addr_reg``, ``xo_left_reg``, ``yl_addr_reg``, ``yl_left_reg``, ``req_beats_reg``, ``req_part_reg``), whose
values enter the next state of a busy flag or a credit counter. The x chunk
entries (``xl_entry_reg``, ``xo_entry_reg``) are reset because the x buffer
decodes the half of a beat's entry into ``s_xld_ready``. The synthesized next
entry combines the old entry with its inverse, and synthesis can fold the
reset into that logic, where a gate-level run from unknown flops keeps the
entry unknown through reset and every load. Their next value therefore passes
through ``mw_reset_gate``, which is an AND cell per bit in the ASAP7 flow and
clears the flop's input whatever the old value is. The divider
quotient is reset because ``cols_valid_reg`` sets itself after reset, before
the first job, and ``cols_reg`` then holds a known value. The status of
every record queue entry and the held descriptor's control word and status
are reset, because the halt logic and the job offer compare them before the
queue count or the hold state masks the result. The R beat flags of
``mw_rd_mgr`` are reset because ``r_last_reg`` starts a fill and ends a drop.

The entries of a FIFO are never reset, so an empty FIFO's ``m_data`` can
show an unwritten entry. A FIFO whose reader decodes ``m_data`` before it
checks ``m_valid`` is built with ``KNOWN_EMPTY`` set. A register FIFO then
reads zero while it is empty, and a RAM FIFO resets its output word
``ob0``, which afterwards loads only written words. Three FIFOs are built
this way:

* ``u_track`` in ``mw_rd_mgr``, whose client ``mw_fetch`` compares before
  ``m_rsp_valid`` masks the result, and whose burst length the read manager
  compares with ``count_reg`` on the way to ``rready``.
* ``u_desc_fifo`` in ``mw_ybuf_wb``, whose burst length enters the released
  beat count before the AW handshake masks it.
* ``u_stage`` of the x beats in ``mw_fetch_chunk``, whose entry and count
  the x buffer decodes into ``s_xld_ready`` before the valid masks it.

Two readers compare an unwritten entry and mask the result with a valid
bit afterwards: the beat count of ``u_tags`` in ``mw_seq_tbl`` and the
burst length of ``u_wo_fifo`` in ``mw_wr_mgr``. In a gate-level simulation
from unknown flops that AND masks the unknown value only as long as the
synthesized logic keeps it as the last gate. The zero of a ``KNOWN_EMPTY``
register FIFO is itself such a mask, but it lies inside ``mw_fifo``, which
the hierarchical synthesis of either build keeps as a module of its own at
these sizes, so the reader's logic cannot absorb it.

Datapath units
~~~~~~~~~~~~~~

Control state in the datapath units is reset synchronously while ``rst_n`` is
low, and no unit relies on the initial value of a flop. A register is left
without a reset only when it holds payload, such as a value, a row, an address
or a field that travels with its entry. Such a register reaches only data
outputs, data multiplexers and the data and address inputs of a write whose
enable is reset, and a valid bit that is itself reset qualifies every read.

A register is reset whenever it feeds an array index, a multiplexer select, a
compare or a valid, ready, idle, error or clock-gate term, even where the RTL
ANDs a reset valid bit into the same expression. Synthesis can restructure that
logic so that the valid bit no longer masks an unknown operand, and a netlist
simulated from unknown flops would then carry X into control state. The RAM
macros and the FIFO payload arrays hold no reset.

The decoder has exceptions to this rule. Its place stage (``place_first_reg``,
``place_len_reg`` and the placement flags), its output hold (``hold_data_reg``
and ``hold_known_reg``) and its order fields reach compares and selects whose
result is ANDed with their reset valid bit in the same expression. They are
left without a reset to keep it off those wide fields, so you should check them
first if a netlist simulated from unknown flops fails in the decoder. The replay
record (``rec_entries_reg``) has no reset either, but every window slot at or
past the lane's pop is loaded as zero. An idle lane's window shows stream data
that was never written, and the row sums of ``mw_decode_entry`` would pass its
unknown bits although they only add the slots below the pop.

The table lists the payload registers of the datapath units and the tags and
fields that are reset for the reason above, with their width in flop bits in
each build. A row that names a valid bit is left without a reset, and that bit
qualifies every read. The floating-point units carry the valid of each stage
(``in_valid_reg``, ``swap_valid_reg`` and so on) beside the stage data.

.. list-table:: Reset of the datapath registers
   :header-rows: 1
   :widths: 14 46 8 8 24

   * - Unit
     - Registers
     - Small
     - Large
     - Reset or qualifying valid bit
   * - ``mw_decode``
     - ``str_left_reg``, ``nnz_left_reg``
     - 256
     - 1024
     - reset
   * - ``mw_decode``
     - ``rows_reg``, ``width_reg``, ``last_col_reg``
     - 31
     - 31
     - reset
   * - ``mw_decode``
     - ``xbase_reg``
     - 15
     - 15
     - ``place_valid_reg``
   * - ``mw_decode``
     - ``rec_entries_reg``, ``rec_popped_reg`` and the record flags
     - 286
     - 1138
     - ``rec_valid_reg``
   * - ``mw_decode``
     - ``place_end_reg``, ``place_total_reg``, ``place_error_reg``, ``place_tile_end_reg``
     - 110
     - 374
     - reset
   * - ``mw_decode``
     - ``place_first_reg``, ``place_len_reg`` and the other placement flags
     - 161
     - 641
     - ``place_valid_reg``
   * - ``mw_decode_scan``
     - ``sum_reg``, ``has_reg``, ``full_reg``, ``payload_reg`` of each level
     - 1303
     - 8787
     - ``valid_reg`` of the level
   * - ``mw_decode_item``
     - ``item_data_reg``, ``item_known_reg``
     - 256
     - 1024
     - ``item_valid_reg``
   * - ``mw_decode_item``
     - ``mark_upto_reg``, ``mark_set_reg``, ``mark_row_reg``, ``mark_final_reg``
     - 80
     - 272
     - ``mark_valid_reg``
   * - ``mw_decode_item``
     - ``close_last_reg``
     - 15
     - 15
     - ``close_valid_reg``
   * - ``mw_decode_item``
     - ``last_row_reg``
     - 60
     - 240
     - ``last_row_valid_reg``
   * - ``mw_decode_order``
     - ``mask_reg``, ``start_reg``, ``phase_reg``, ``row_reg``, ``tile_end_reg``
     - 73
     - 289
     - ``valid_reg`` and ``open_reg``
   * - ``mw_decode_out``
     - ``hold_data_reg``, ``hold_known_reg``
     - 256
     - 1024
     - ``hold_valid_reg``
   * - ``mw_comb``
     - ``s2_merge_lane_reg``, ``s2_merge_ctx_reg``, ``s2_merge_slot_reg`` and the s2_load set
     - 18
     - 48
     - reset
   * - ``mw_comb``
     - ``tag_ctx_reg`` of each adder
     - 24
     - 72
     - reset
   * - ``mw_comb``
     - ``age_ctx_reg``
     - 64
     - 384
     - reset
   * - ``mw_comb``
     - ``out_data_reg``, ``out_row_reg``
     - 79
     - 158
     - ``out_valid_reg``
   * - ``mw_comb``
     - ``ctx_row_reg``, ``ctx_sum_reg``
     - 1264
     - 5056
     - ``ctx_alloc_reg``
   * - ``mw_comb_lane``
     - ``row_reg``, ``data_reg`` of the window
     - 2048
     - 4096
     - ``count_reg``, entries below the count
   * - ``mw_comb_order``
     - ``head_row_reg``
     - 60
     - 240
     - ``head_valid_reg``
   * - ``mw_comb_order``
     - ``head_mask_reg``, ``head_ordinal_reg`` and the other head fields
     - 58
     - 304
     - reset
   * - ``mw_lane``
     - ``job_end_reg``, ``job_left_reg``
     - 64
     - 256
     - reset
   * - ``mw_lane``
     - ``job_row_reg``, ``job_first_reg``, ``job_seg_last_reg``, ``job_width_reg``, ``job_xbase_reg``
     - 188
     - 752
     - ``job_valid_reg``
   * - ``mw_lane``
     - ``pick_index_reg``, ``pick_width_reg``, ``pick_end_reg``
     - 128
     - 512
     - reset
   * - ``mw_lane``
     - ``pick_value_reg``, ``pick_row_reg``, ``pick_first_reg``, ``pick_last_reg``, ``pick_xbase_reg``
     - 384
     - 1536
     - ``pick_valid_reg``
   * - ``mw_lane``
     - ``req_end_reg``
     - 4
     - 16
     - reset
   * - ``mw_lane``
     - ``req_addr_reg``, ``req_value_reg``, ``req_row_reg``, ``req_first_reg``, ``req_last_reg``
     - 384
     - 1536
     - ``req_valid_reg``
   * - ``mw_lane``
     - ``delay_end_reg``, ``delay_first_reg``, ``delay_last_reg``, ``delay_row_reg``
     - 432
     - 1728
     - ``delay_valid_reg``
   * - ``mw_racc``
     - ``in_first_reg``, ``in_last_reg``, ``in_tile_end_reg``
     - 12
     - 48
     - reset
   * - ``mw_racc``
     - ``in_data_reg``, ``in_row_reg``
     - 316
     - 1264
     - ``in_valid_reg``
   * - ``mw_racc``
     - ``fold_tag_ctx_reg``, ``fold_tag_slot_reg``, ``tree_tag_ctx_reg``, ``tree_tag_slot_reg``, ``tree_tag_final_reg``
     - 360
     - 1440
     - reset
   * - ``mw_racc``
     - ``fold_tag_entry_reg``
     - 120
     - 480
     - ``fold_tag_valid_reg``
   * - ``mw_racc``
     - ``tree_tag_entry_reg``
     - 120
     - 480
     - ``tree_tag_valid_reg``
   * - ``mw_racc_pool``
     - ``value_reg``
     - 6144
     - 24576
     - ``used_reg``
   * - ``mw_racc_rob``
     - ``data_reg``, ``row_reg``
     - 10112
     - 40448
     - ``done_reg`` of the head entry
   * - ``mw_xbuf``
     - ``load_count_reg``, ``load_base_reg``, ``wait_count_reg``, ``wait_base_reg``
     - 60
     - 60
     - reset
   * - ``mw_xbuf``
     - ``m_ecc_err_entry``
     - 12
     - 14
     - ``m_ecc_err_valid``
   * - ``mw_xbuf_replica``
     - ``read_row_reg``
     - 72
     - 320
     - ``read_en_reg``
   * - ``mw_xbuf_replica``
     - ``write_row_reg``, ``write_data_reg``
     - 1296
     - 5248
     - ``write_en_reg``
   * - ``mw_xbuf_replica``
     - ``check_data_reg``, ``check_row_reg``
     - 584
     - 2368
     - ``read_valid_reg``, then ``pipe_valid_reg`` of the lane
   * - ``mw_xbuf_bank``
     - ``read_row_reg``, ``rdata_reg``, ``rrow_reg``
     - 720
     - 2944
     - ``read_valid_reg``
   * - ``mw_xbuf_lane``
     - ``queue_addr_reg``, ``queue_slot_reg``
     - 512
     - 2304
     - reset
   * - ``mw_xbuf_lane``
     - ``pipe_bank_reg``, ``pipe_slot_reg``
     - 224
     - 1024
     - reset
   * - ``mw_xbuf_lane``
     - ``rob_data_reg``
     - 4096
     - 16384
     - ``rob_valid_reg``
   * - ``mw_xbuf_lane``
     - ``rsp_hold_reg``
     - 256
     - 1024
     - ``rob_valid_reg``, shown while it is clear
   * - ``mw_ybuf``
     - ``tile_addr_reg``
     - 48
     - 48
     - ``tile_active_reg``
   * - ``mw_ybuf``
     - ``group_read_reg``, ``group_row_reg``
     - 9
     - 15
     - ``group_valid_reg``
   * - ``mw_ybuf_flags``
     - ``mark_set_reg``, ``mark_final_reg``
     - 5
     - 17
     - reset
   * - ``mw_ybuf_flags``
     - ``mark_row_reg``, ``mark_upto_reg``
     - 75
     - 255
     - ``mark_valid_reg``
   * - ``mw_ybuf_flags``
     - ``marked_row_reg``, ``taken_row_reg``
     - 120
     - 480
     - reset
   * - ``mw_ybuf_flags``
     - ``frontier_mask``, ``frontier_banks``
     - 6
     - 12
     - reset
   * - ``mw_ybuf_upd``
     - ``front_end_reg``, ``back_end_reg``
     - 8
     - 32
     - reset
   * - ``mw_ybuf_upd``
     - ``front_row_reg``, ``front_data_reg``
     - 316
     - 1264
     - ``front_held_reg``
   * - ``mw_ybuf_upd``
     - ``back_row_reg``, ``back_data_reg``
     - 316
     - 1264
     - ``back_held_reg``
   * - ``mw_ybuf_upd``
     - ``queue_row_reg``, ``slot_row_reg``, ``slot_rmw_reg``
     - 46
     - 92
     - reset
   * - ``mw_ybuf_upd``
     - ``queue_data_reg``
     - 128
     - 256
     - ``queue_count_reg``
   * - ``mw_ybuf_upd``
     - ``slot_data_reg``
     - 64
     - 128
     - ``slot_valid_reg``
   * - ``mw_ybuf_upd``
     - ``age_row_reg``
     - 135
     - 270
     - reset
   * - ``mw_ybuf_upd``
     - ``age_rmw_reg``, ``age_data_reg``
     - 195
     - 390
     - ``age_valid_reg``
   * - ``mw_ybuf_store``
     - ``inject_entry_reg``
     - 15
     - 15
     - reset
   * - ``mw_ybuf_store``
     - ``inject_mask_reg``
     - 80
     - 80
     - ``inject_armed_reg``, through ``inject_hit``
   * - ``mw_ybuf_store``
     - ``word_reg``
     - 80
     - 160
     - ``cmd_we_reg``
   * - ``mw_ybuf_store``
     - ``cmd_row_reg`` of each bank
     - 40
     - 88
     - ``cmd_en_reg``
   * - ``mw_ybuf_store``
     - ``m_ecc_err_entry``
     - 12
     - 14
     - ``m_ecc_err_valid``
   * - ``mw_ybuf_bank``
     - ``out_row``, ``out_data``, ``out_used``, ``out_corrected``, ``out_failed``
     - 308
     - 624
     - ``out_valid``
   * - ``mw_ybuf_wb``
     - ``yreq_addr_reg``, ``group_addr_reg``
     - 96
     - 96
     - reset
   * - ``mw_ybuf_wb``
     - ``m_yold_req_addr``, ``m_yold_req_beats``
     - 52
     - 52
     - ``m_yold_req_valid``
   * - ``mw_ybuf_wb``
     - ``ctrl_reg``, ``scale_ctrl_reg``
     - 90
     - 105
     - reset
   * - ``mw_ybuf_wb``
     - ``yold_reg``
     - 384
     - 768
     - ``ctrl_valid_reg``
   * - ``mw_ybuf_wb``
     - ``beat_data_reg``
     - 256
     - 256
     - ``scale_valid_reg``
   * - ``mw_fp_add``
     - pipeline data of the stages (in, swap, align, sum, norm, out)
     - 7908
     - 26360
     - ``valid_reg`` of the stage
   * - ``mw_fp_mul``
     - pipeline data of the stages (in, part, tree, prod, norm, out)
     - 10400
     - 31200
     - ``valid_reg`` of the stage

Leaf modules
------------

.. code-block:: none

   mw_fifo #(WIDTH, DEPTH, KNOWN_EMPTY)
      s_valid, s_ready, s_data[WIDTH], m_valid, m_ready, m_data[WIDTH],
      count[$clog2(DEPTH+1)], flush
   mw_ram_sp #(WIDTH, DEPTH)          read data one cycle after en & !we
      en, we, addr, wdata[WIDTH], rdata[WIDTH], sleep
   mw_ram_1r1w #(WIDTH, DEPTH)        read data one cycle after ren
      wen, waddr, wdata[WIDTH], ren, raddr, rdata[WIDTH], sleep
   mw_ram_stack #(WIDTH, ROWS, SLICE_ROWS)
                                      mw_ram_sp slices stacked in depth;
                                      read data one cycle after en & !we
      en, we, all (write every slice), row, wdata[WIDTH], sleep[SLICES],
      read_valid, read_row, rdata[WIDTH]
   mw_clk_gate                        en, test_en, gclk
   mw_reset_gate #(WIDTH)             q = d & rst_n, one AND cell per bit
      rst_n, d[WIDTH], q[WIDTH]       with MW_ASAP7_CELLS
   mw_sync #(WIDTH, RESET_VALUE)      d[WIDTH], q[WIDTH]
   mw_fp_add                          in_valid, prec, a[64], b[64],
                                      out_valid, out_data[64]
   mw_fp_mul                          in_valid, prec, a[64], b[64],
                                      out_valid, out_data[64]

The floating-point units have fixed latencies ``MW_FP_ADD_LAT`` and
``MW_FP_MUL_LAT`` and no stall. Binary32 operands and results use the low 32
bits, and the high 32 bits of a binary32 result are zero.

The operand registers of both units load ``prec``, ``a`` and ``b`` only with
``in_valid``, and every later stage loads only when the stage before it holds
a valid operation, so no arithmetic sees a new value in a cycle without one.
Only the valid bits are reset and load every cycle. You can therefore drive
``a`` and ``b`` from a read mux that changes while ``in_valid`` is low.

Enable probes
~~~~~~~~~~~~~

``mw_en_probe`` is bound to the register enables of the floating-point units,
``mw_racc``, ``mw_comb`` and ``mw_lane`` with kind ``datapath``. Each probe
counts the cycles in which an enable is high and those in which it is high
with no valid operand, and prints one ``EN_PROBE`` line at the end of the
simulation. Each floating-point unit has one probe with one enable per stage,
and because the probes are bound to modules, the units of the y buffer are
counted as well. A register array (pool, reorder buffer, context sums) is
counted once per write. In ``mw_lane`` the pick, request and tag banks are each counted twice, once
for the token fields, which every nonzero and tile-end token loads, and once
for the value field, which holds an operand only for a nonzero. The
multiplier tag stages of the lane count as empty when an abort has dropped
the result they carry.

``make power`` runs the throughput cases of both builds, reads the probe lines
of each run with ``dv/tb/power_report.py`` and prints, per run (named by
build, format and β), the share of datapath enable-cycles with no valid
operand (target below 3%) and the number of cycles from the last rise of the
engine idle probe to the last high cycle of any datapath or unit clock
enable, which the interface
specification limits in its section Power. It also names the three banks
with the most empty cycles. The report fails when a target is missed, a probe
kind (``datapath``, ``clock`` or ``idle``) is missing, a probe line does not
parse, or a run's log reports a failure. A throughput miss does not fail it,
because the throughput lines report that.

Combiner order
--------------

In the block-interleaved format the decoder tells ``mw_comb`` the global
order of the segments of every tile. It sends one order entry for each
replay step that starts at least one segment, and one entry with
``tile_end`` set after the last step of each tile. Nothing is sent in the
row-interleaved format.

.. code-block:: none

   m_order_valid, m_order_ready
   m_order_mask[LANES]         lanes whose entry in this step starts a segment
   m_order_start[LANES]        of those, the segments whose first entry is a
                               row start; the others continue the row of the
                               segment before them in global order
   m_order_phase[LANES]        1 where the segment belongs to phase 1 of the
                               entry (lanes outside the mask carry no meaning)
   m_order_row[LANES*15]       row of each segment, relative to the row tile
                               (lanes outside the mask carry no meaning)
   m_order_tile_end            the tile has no further segments (mask is 0)

An entry carries at most one segment per lane, in two phases. Its segments
in global order are those of phase 0 in lane order followed by those of
phase 1 in lane order, and entries are in step order, so the concatenation
of the entries is the global order. Either phase can be empty. The port is flow
controlled: while ``m_order_ready`` is low the step that would push an entry
halts. A full block leaves its lane's ``seg_last`` open until it is known.
The decoder closes it when the lane's next item arrives or when a step shows
that the block's row has ended (a later row start or empty run in global
order, or the end of the tile), whichever comes first, so every segment of
a row is closed by the step that ends the row.

The decoder sends one entry per replay cycle that deals a segment, so a
paired cycle sends the segments of two steps in one entry, with the later
step's segments in phase 1. Which steps pair depends on when the structure
entries arrive, so you must not rely on how the global order is cut into
entries. The decoder queues up to four entries and offers one per cycle, so
16 tied lanes take 64 steps in 64 cycles when ``m_order_ready`` stays high.
An entry is offered ``log2(LANES) + 5`` cycles after its step takes its
structure entries (9 in the large build, 7 in the small one), one cycle
before the lane jobs of the same step. A step whose structure window runs
short is replayed over several cycles, and its segments leave as one
entry.
The close rule acts when the step that ends the row reaches the decoder's
output stage, including a step that halts there on a full queue, and a
full block that a later lane of its own step ends is sent closed.

``mw_comb`` sits between the accumulators and the y buffer with one update
port per lane on each side (fields as in the update token). In the
row-interleaved format it passes every port straight through. In the
block-interleaved format it folds the segment sums of each row in global
order, sends one update per row that has a nonzero entry in the tile in
increasing row order, and then sends a tile-end token on every output port.

SECDED
------

Every x word is stored as 72 bits, the value in bits 63:0 and the Hsiao
(72,64) check bits from ``mw_ecc_enc`` in bits 71:64. A y word is stored as
80 bits, with the row tile tag in bits 79:72 and check bits of the Hsiao
(80,72) code over the tag and the value. Both codes come from the same two
modules, whose parameter ``DATA_W`` (64 for x, 72 for y) sets the data width.
The data columns are the 56 weight-3 bytes in increasing order followed by the
weight-5 bytes in increasing order, so the x code is the first 64 columns of
the y code. ``mw_ecc_dec`` corrects a single-bit error and flags any even
number of flipped bits and odd syndromes that name no bit.

.. code-block:: none

   mw_ecc_enc #(DATA_W)   data[DATA_W], check[8]
   mw_ecc_dec #(DATA_W)   data[DATA_W], check[8], data_out[DATA_W],
                          corrected, uncorrectable

   from mw_cmd to mw_xbuf and mw_ybuf:
              ecc_inject[1:0] (bit 0 single, bit 1 double: the buffer's bits
              of ECC_INJECT), ecc_inject_bit0[6:0], ecc_inject_bit1[6:0],
              ecc_inject_entry[14:0]
   from mw_xbuf and mw_ybuf to mw_cmd:
              m_inject_done (pulse: the injection was applied, clear the bits)
              m_ecc_corr[5:0] (corrected words read in this cycle)
   from mw_xbuf and mw_ybuf to mw_seq:
              m_ecc_err_valid (pulse), m_ecc_err_entry[14:0]
