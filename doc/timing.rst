Timing
======

Every unit of the engine must run at 400 MHz (2,500 ps) at the slow corner of
the ASAP7 PDK. Each unit is synthesized on its own with the OpenROAD flow and
timed with OpenSTA before placement, so that a long path is found while the
RTL can still be changed, and the top level is synthesized whole to time the
paths between units. The figures below come from the synthesized netlist with
ideal clocks and no wire parasitics.

Running synthesis
-----------------

You synthesize and time one unit with the top-level target::

    make synth UNIT=mw_decode

The target runs Yosys through the flow with the slang front end on the files
of the build's file list (``rtl/mw_large.f`` or ``rtl/mw_small.f``, with the
lists they include), then OpenSTA on the netlist with the slow-corner (SS)
RVT libraries and the Liberty views of the fakeram7 and fakeregfile macros.
The macros are black boxes in synthesis, and their timing comes from the
Liberty views. A unit that has the ``LANES``, ``RD_PORTS`` or
``TILE_ENTRIES`` parameter is built with the values of the large build (16, 8
and 16,384) unless you set ``BUILD_KIND=small`` (4, 2 and 4,096). The flow
runs on two cores (``NUM_CORES``). The top level is synthesized like a unit::

    make synth UNIT=mw_spmv_top BUILD_KIND=small

Two more variables help at the top level. ``THROUGH`` names pins or nets,
and the summary then gives the worst path through each of them.
``BLACKBOXES`` names modules that synthesis leaves as black boxes, so the
paths between the remaining units can be timed in less time::

    make synth UNIT=mw_spmv_top BUILD_KIND=small BUILD=build/partial \
      BLACKBOXES="mw_lane mw_racc mw_ybuf mw_xbuf mw_cmd mw_wr_mgr" \
      THROUGH="credit_valid str_pop*"

A run with black boxes is flattened, because the flow's hierarchy pass needs a
cell cost for every module, so you name top-level nets in ``THROUGH`` and get
no breakdown by instance. In a hierarchical run you name instance pins
(``u_fetch/s_credit_valid``). The work folder is
``$(BUILD)/synth-<build>-<unit>``, for example
``build/synth-small-mw_spmv_top``, so use a separate ``BUILD`` for a run with
black boxes. The netlist is
``results/asap7/<unit>/base/1_2_yosys.v``, the cell count of every module is
in ``reports/asap7/<unit>/base/synth_stat.txt`` and the full timing report is
``sta.rpt``. The target prints a summary with the cell and macro counts, WNS,
TNS and the worst path of each path group, given as its start point, end
point, logic depth and slack. The logic depth counts the cells between the
launching and the capturing element, buffers included. The summary ends with
the cell count of every instance in the first two levels of hierarchy that
holds at least 1% of the cells.

The unit clock gates are the library's ``ICGx1_ASAP7_75t_R`` cells in these
runs, and OpenSTA checks the setup of each enable pin (``ENA``) against the
rising clock edge. Those checks are in the ``clk`` group, and the summary
also gives them on their own in a ``gating`` line, with the number of gates,
the number whose enable has no timed path, and the worst slack.
``sta.rpt`` lists the slack of every gate. A unit without gates prints
``gating none``.

The target fails when OpenSTA stops early, when a summary line is missing or
does not parse, when a gate enable is untimed, and when any slack in the
summary is negative. You can time a netlist again without synthesis, for
example after a change to ``syn/sta.tcl``, with ``make -C syn sta`` and the
same ``BUILD``, ``UNIT``, ``BUILD_KIND`` and ``THROUGH``.

Constraints
-----------

``syn/constraint.sdc`` is read by synthesis and by OpenSTA. Times are in
picoseconds.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,500 ps period, 50 ps uncertainty
   * - Input and output delay, maximum
     - 750 ps (30% of the period) on every data port
   * - Input and output delay, minimum
     - 20 ps
   * - ``qreq_n``
     - False path, because it enters through a synchronizer
   * - ``rst_n``
     - False path before placement (``syn/sta.tcl`` only)

The reset is left untimed in these runs because its fanout is buffered only
during placement. After placement it must be timed like any other input. A
flop whose D input is the reset alone shows up as an unconstrained endpoint in
these runs (``bready_q`` in ``mw_wr_mgr``).

Paths are reported in three groups: from an input port (``input``), to an
output port (``output``), and between registers and macros (``clk``). A path
from an input straight to an output belongs to both port groups. At the top
level two units share each port budget, so the input and output delays stand
for the logic of the neighbouring unit.

Results
-------

The units of the large build were synthesized again with ``make synth
UNIT=<unit>`` on the RTL before the area changes described below. Three units
were not run again, because their RTL has not changed since their last runs
(``mw_defs.vh`` has only gained definitions that they do not use), and their
rows, marked as earlier runs, are taken from those runs: ``mw_fp_add``,
``mw_fp_mul`` and ``mw_racc``. ``mw_rd_mgr``, ``mw_pwr``, ``mw_ecc_enc`` and
``mw_ecc_dec`` were timed on their own for the first time. The two SECDED
units have no registers, so their only paths run from an input to an output
through both port budgets. The rows marked as after the area change or the
split were measured on the RTL with the changes below. Every unit that was run
meets 2,500 ps.

Only ``mw_fp_add`` has been timed on its own on commit 651117b, the RTL that
has the clock gates, bank sleep, counters and area changes. It gives the same
5,663 cells and the same slack as its earlier run, and its worst output path
has 1,600.6 ps. ``mw_decode`` was timed again after its replay learned to
skip time while no lane is served and again after it learned to serve two
units of finish time in one cycle, ``mw_seq`` after its walk flag replaced
its row countdown, and ``mw_racc`` after its split (see Area of the row
accumulator). Every other row comes from RTL before 651117b, and
the units must be synthesized again on the current RTL (see Not covered).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - WNS (ps)
     - TNS (ps)
     - Register slack (ps)
     - Port slack (ps)
   * - ``mw_cmd``
     - 15,208
     - 0
     - 0
     - 0
     - 1,241.4
     - 513.0
   * - ``mw_seq``
     - 77,301
     - 0
     - 0
     - 0
     - 1,299.3
     - 859.5
   * - ``mw_seq``, after the area change
     - 35,885
     - 6
     - 0
     - 0
     - 1,255.1
     - 853.1
   * - ``mw_fetch``
     - 429,052
     - 349
     - 0
     - 0
     - 1,159.9
     - 651.8
   * - ``mw_fetch``, after the area change
     - 384,612
     - 349
     - 0
     - 0
     - 1,200.8
     - 609.5
   * - ``mw_rd_mgr``
     - 10,268
     - 0
     - 0
     - 0
     - 1,600.1
     - 560.8
   * - ``mw_decode``
     - 108,523
     - 0
     - 0
     - 0
     - 757.5
     - 81.7
   * - ``mw_decode``, after the split
     - 111,557
     - 0
     - 0
     - 0
     - 757.5
     - 158.8
   * - ``mw_seq``, with the walk flag
     - 36,960
     - 6
     - 0
     - 0
     - 1,250.8
     - 853.1
   * - ``mw_decode``, with the time skip
     - 113,624
     - 0
     - 0
     - 0
     - 819.5
     - 130.9
   * - ``mw_decode``, with the paired replay
     - 136,571
     - 0
     - 0
     - 0
     - 772.2
     - 45.0
   * - ``mw_lane``
     - 46,679
     - 0
     - 0
     - 0
     - 1,062.7
     - 632.2
   * - ``mw_racc`` (earlier run)
     - 62,659
     - 0
     - 0
     - 0
     - 1,333.4
     - 826.7
   * - ``mw_racc``, after the area change
     - 56,494
     - 0
     - 0
     - 0
     - 1,168.1
     - 801.6
   * - ``mw_comb``
     - 281,078
     - 0
     - 0
     - 0
     - 345.1
     - 639.6
   * - ``mw_xbuf``
     - 354,557
     - 384
     - 0
     - 0
     - 931.1
     - 276.4
   * - ``mw_ybuf``
     - 319,967
     - 209
     - 0
     - 0
     - 871.7
     - 50.0
   * - ``mw_wr_mgr``
     - 10,507
     - 0
     - 0
     - 0
     - 1,654.4
     - 698.3
   * - ``mw_pwr``
     - 24
     - 0
     - 0
     - 0
     - 2,232.0
     - 908.0
   * - ``mw_ecc_enc``
     - 138
     - 0
     - 0
     - 0
     - none
     - 704.8
   * - ``mw_ecc_dec``
     - 431
     - 0
     - 0
     - 0
     - none
     - 338.7
   * - ``mw_fp_add`` (651117b)
     - 5,663
     - 0
     - 0
     - 0
     - 1,276.1
     - 1,537.8
   * - ``mw_fp_mul`` (earlier run)
     - 26,542
     - 0
     - 0
     - 0
     - 997.9
     - 1,537.8

The worst paths of the units that were run again are listed below. Register
names are those of the RTL, with the bit index that synthesis gave them. A
flop that synthesis left unnamed is given by the module that contains it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Group
     - Start point
     - End point
     - Depth
     - Slack (ps)
   * - ``mw_cmd``
     - clk
     - ``dp_active_reg``
     - ``dp_cycles_reg[63]``
     - 21
     - 1,241.4
   * - ``mw_cmd``
     - input
     - ``s_apb_paddr[7]``
     - ``s_apb_prdata[4]``
     - 11
     - 513.0
   * - ``mw_seq``
     - clk
     - ``prec_reg`` (``job_prec``)
     - ``u_walk/u_xload/m_xload_addr[45]``
     - 25
     - 1,299.3
   * - ``mw_seq``
     - input
     - ``m_lane_ready``
     - ``s_tbl_rsp_ready``
     - 2
     - 859.5
   * - ``mw_fetch``
     - clk
     - Unnamed flop in ``mw_fetch``
     - ``g_port[6].u_yold.room_reg[4]``
     - 27
     - 1,159.9
   * - ``mw_fetch``
     - input
     - ``abort``
     - ``g_port[6].u_yold.room_reg[4]``
     - 23
     - 651.8
   * - ``mw_rd_mgr``
     - clk
     - ``last_grant_reg[3]``
     - ``u_track`` word 0, bit 16
     - 16
     - 1,600.1
   * - ``mw_rd_mgr``
     - input
     - ``s_req_valid[7]``
     - ``s_req_ready[7]``
     - 9
     - 560.8
   * - ``mw_decode``
     - clk
     - ``rec_nonzero_reg[0]``
     - ``u_scan/g_level[0].sum_reg[58]``
     - 36
     - 757.5
   * - ``mw_decode``
     - input
     - ``s_str_data[47]``
     - ``m_str_pop[40]``
     - 20
     - 81.7
   * - ``mw_lane``
     - clk
     - ``u_mul/in_a_reg[3]``
     - ``u_mul/part_reg[106]``
     - 29
     - 1,062.7
   * - ``mw_lane``
     - input
     - ``abort``
     - ``s_val_ready``
     - 9
     - 632.2
   * - ``mw_comb``
     - clk
     - ``ctx_next_reg[18][0]``
     - ``ctx_next_reg[35][0]``
     - 44
     - 345.1
   * - ``mw_comb``
     - input
     - ``abort``
     - ``idle``
     - 8
     - 639.6
   * - ``mw_xbuf``
     - clk
     - ``g_replica[0].u_replica/g_bank[7].u_load_fifo`` count
     - ``beat_sum_reg[5]``
     - 29
     - 931.1
   * - ``mw_xbuf``
     - input
     - ``s_xld_count[20]``
     - ``beat_sum_reg[5]``
     - 28
     - 276.4
   * - ``mw_ybuf``
     - clk
     - ``u_wb/u_desc_fifo`` count
     - ``u_wb/group_addr_reg[47]``
     - 33
     - 871.7
   * - ``mw_ybuf``
     - input
     - ``job_prec``
     - ``u_wb/group_addr_reg[47]``
     - 35
     - 50.0
   * - ``mw_wr_mgr``
     - clk
     - Unnamed flop in ``u_trk_fifo``
     - ``busy_cnt_q[0][5]``
     - 16
     - 1,654.4
   * - ``mw_wr_mgr``
     - input
     - ``m_axi_wr_wready``
     - ``s_rec_ready``
     - 8
     - 698.3
   * - ``mw_pwr``
     - clk
     - ``q_state_reg[0]``
     - ``q_state_reg[2]``
     - 3
     - 2,232.0
   * - ``mw_pwr``
     - input
     - ``s_apb_psel``
     - ``qactive``
     - 1
     - 908.0
   * - ``mw_ecc_enc``
     - input
     - ``data[8]``
     - ``check[1]``
     - 6
     - 704.8
   * - ``mw_ecc_dec``
     - input
     - ``data[35]``
     - ``uncorrectable``
     - 14
     - 338.7

``mw_wr_mgr`` has grown from 2,740 to 10,507 cells since its last run, because
its tracking FIFO (``u_trk_fifo``, 7,914 cells) now keeps the 43-bit beat
address of every outstanding burst for the write error address. ``mw_comb``
has 345.1 ps of register slack, and its path from ``abort`` into the free
list's context numbers, which had 50.8 ps in the last run, is no longer its
worst port path. ``mw_lane`` and ``mw_xbuf`` give the same figures as in their
last runs. The change to ``mw_ram_1r1w`` since then moved the macro table into
``mw_ram_macros.vh`` without changing the choice.

The tightest port path of the large build is now that of ``mw_ybuf``, from
``job_prec`` through 35 cells of the writeback into
``u_wb/group_addr_reg[47]`` (50.0 ps). It ran from ``job_beta`` with 156.8 ps
in the last run. At the top level ``job_prec`` comes from a register of
``mw_seq``. The next is that of ``mw_decode``, from the structure window
through 20 cells of window and pop logic to ``m_str_pop`` (81.7 ps, 116.0 ps
in the last run). In ``mw_fetch`` the worst path through a stream's credit
counter runs from ``s_credit_valid`` to
``g_port[0].g_lane[0].u_val/credit_reg[34]`` with 831.0 ps, and 629.5 ps after
the area change, where it ends at
``g_port[7].g_lane[0].u_idx/credit_reg[36]``. Both figures were read from the
netlists of these runs with ``syn/sta.tcl`` and the pattern
``*/credit_reg*/D`` in ``MW_THROUGH``, outside the target. The decoder and
credit paths are checked at the top level, where they join the logic of the
neighbouring unit (see Top level).

Some endpoints are unconstrained in these runs, and all of them are expected:
the first flop of the ``qreq_n`` synchronizer in ``mw_cmd``, and the flops and
outputs that follow the reset alone: ``bready_q`` in ``mw_wr_mgr``,
``run_reg`` in ``mw_xbuf`` and ``mw_ybuf``, and ``m_axi_rd_rready`` of every
read port in ``mw_rd_mgr`` and ``mw_fetch``.

Earlier runs found three failures, which were fixed in the RTL. ``mw_xbuf``
failed by 9.8 ps on a path from ``abort`` through the load room and the chain
that adds the eight ``s_xld_count`` fields. The load room now comes from the
FIFO count and the beat count from the acceptance terms alone. ``mw_comb``
failed by 19.5 ps on a path from a picked context through a multiplexer over
every context's position register and an incrementer. Each context now
increments its own position when it is picked. Synthesis of ``mw_ybuf`` did
not finish while its row flags were 16,384-bit vectors of flops in
``mw_ybuf_flags``, and they were replaced by row tile tags in the bank words
and a per-port row progress.

Area of the stream fetch
------------------------

``mw_fetch`` is the largest unit. The table gives its cells by instance in the
large build, summed over the instances of each kind, before and after the
change below. Both columns were measured with ``make synth UNIT=mw_fetch``,
the second in a separate ``BUILD`` folder. The counts come from
``synth_stat.txt``, and the macros are counted among the cells of the
instances that hold them.

.. list-table::
   :header-rows: 1

   * - Instances
     - Count
     - Cells before
     - Cells after
   * - Structure streams (``u_str``) with their buffers
     - 16
     - 94,935
     - 93,537
   * - Value streams (``u_val``) with their buffers
     - 16
     - 78,032
     - 58,766
   * - Index streams (``u_idx``) with their buffers
     - 16
     - 76,096
     - 52,448
   * - Stream RAM wrappers and macros
     - 48
     - 480
     - 480
   * - Burst tracking FIFOs (``u_mgr/u_track``)
     - 8
     - 66,224
     - 66,224
   * - Read managers (``u_mgr``), rest
     - 8
     - 16,335
     - 16,398
   * - x load clients (``u_xld``) with their FIFOs
     - 8
     - 49,024
     - 49,009
   * - y_old clients (``u_yold``) with their FIFOs
     - 8
     - 27,096
     - 27,096
   * - Descriptor client (``u_dsc``)
     - 1
     - 5,455
     - 5,455
   * - Table client (``u_tbl``)
     - 1
     - 4,147
     - 4,147
   * - ``mw_fetch`` itself
     - 1
     - 11,228
     - 11,052
   * - Total
     -  
     - 429,052
     - 384,612

A value or index stream takes one element per cycle, at most 64 bits of a
256-bit beat, but its buffer kept two head beats in 512 flops, as a structure
stream must, because its window of four entries can span a beat boundary. A
value or index stream now keeps one head beat. The next beat is read from the
RAM once the head has two elements or fewer left, and it lands only in a
cycle in which the head is empty or gives up its last element. A read that
cannot land is repeated in the next cycle. The lane's pop thus drives the
head's load enable, as it drove the shift between the two heads before, but
never the RAM read enable.

With the change ``mw_fetch`` has 384,612 cells, 10.4% fewer, and the same 349
macros. Its worst register path has 1,200.8 ps of slack (1,159.9 ps before),
its worst input path 609.5 ps, from ``abort`` to the room counter of an x load
client (651.8 ps before), and its worst output path 641.9 ps (653.5 ps
before). The unit test ``make test-fetch`` measures 1.0000 values per cycle
per lane with the change, as before, and both top-level suites pass. ``make
throughput`` gives 96.3% and 79.7% of peak in the small build, as before, and
87.3% and 72.5% in the large build, where 87.3% and 72.1% were recorded
before. These runs include the change to the sequencer below.

The largest remaining parts are the structure stream buffers and the burst
tracking FIFOs. Each tracking FIFO holds the client and the 43-bit beat
address of 32 bursts (1,504 bits of flops), so that a read error reports the
address of its burst. It is below the 4,096 bits at which ``mw_ram_1r1w``
uses a macro, and it was left as it is.

Area of the sequencer
---------------------

The table gives the cells of ``mw_seq`` in the large build by instance before
and after the change below, from ``make synth UNIT=mw_seq``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells before
     - Cells after
   * - ``u_tbl/u_credit_tiles``, with its entry FIFO
     - 25,490
     - 1,372
   * - ``u_tbl/u_walk_tiles``, with its entry FIFO
     - 25,437
     - 1,372
   * - ``u_tbl/u_store``, with its RAM
     -  
     - 6,838
   * - ``u_tbl/u_tags``
     - 4,853
     - 4,853
   * - ``u_tbl``, rest
     - 1,388
     - 1,331
   * - ``u_walk``, with ``u_xload``
     - 16,601
     - 16,587
   * - ``mw_seq`` itself
     - 3,532
     - 3,532
   * - Total
     - 77,301
     - 35,885
   * - Macros (``fakeregfile_32x46``)
     - 0
     - 6

Both readers of the tile table kept four entries of 1,024 bits in a register
FIFO and assembled each entry from its four beats in a 768-bit register, so
``u_tbl`` held 9,728 bits of tile entries in flops. The beats of both readers
are now written to one RAM of 32 beats (``mw_seq_store``), which
``mw_ram_1r1w`` builds from six ``fakeregfile_32x46`` macros, and each reader
reads its oldest complete entry into its own 1,024-bit register, one beat per
cycle, taking turns with the other reader for the read port. The readers
reserve room for their entries as before, so the table reads and the entries
in flight are unchanged. An entry is offered six cycles after its last beat
arrives at the earliest, five cycles later than from the FIFO. In the small
build an entry is one beat and the store keeps a register FIFO per reader,
because the RAM would hold only 2,048 bits. The worst register path of
``mw_seq`` now has 1,255.1 ps of slack and ends at the RAM's write address,
and its worst port path has 853.1 ps.

Area of the decoder
-------------------

``mw_decode`` has 108,523 cells in ``make synth UNIT=mw_decode``. The module
itself has 30,459 (the front, the replay record and the placement stage),
``u_out`` 28,424, ``u_scan`` 23,884, the queue of ``u_order`` 5,767, and the
16 entry checks 1,101 each. ``u_out`` holds 5,765 flops: every lane's job
FIFO of four 63-bit jobs and its held job, and the row mark FIFO of two
272-bit marks. No array exceeds 4,096 bits, and each lane's FIFO is popped by
its own lane, so the queues cannot share one RAM. A job carries the tile's
width and x base (30 of its 63 bits), which are the same for every job of a
tile. Keeping them once per tile in ``mw_decode_out``, with a tile tag in
every queued job, would save about 2,900 flops, and it was not done.

``mw_decode.v`` had grown past 600 lines, so the row placement and the lane
items moved into ``mw_decode_item``. This is a change of hierarchy only.
``make synth UNIT=mw_decode`` after the split gives 111,557 cells, of which
``u_item`` has 11,930, and the same register slack of 757.5 ps. That is 3,034
cells more for the same logic, because synthesis does not optimize across the
new module boundary. The worst port path now runs from
``abort`` to ``m_str_pop[39]`` with 158.8 ps of slack, so the structure path
to ``m_str_pop`` has at least that much in this netlist.

The time skip of the replay adds 2,067 cells. Its worst port path runs from
``s_str_data[271]`` to ``m_str_pop[39]`` with 130.9 ps of slack, and the
worst register path, from ``rec_popped_reg`` into the scan, has 819.5 ps.

The paired replay brings ``make synth UNIT=mw_decode`` to 136,571 cells, of
which ``u_scan`` has 44,926, because the prefix count now runs over two
positions per lane. A first version decided the pairing from the windows of
the same cycle. It had 136,895 cells and missed the clock by 56.2 ps on the
path from ``s_str_data[474]`` to ``m_str_pop[42]`` (23 cells), because the
structure pops of the phase 1 lanes waited on every lane's window. With the
decision taken from registered bits every path meets. The worst port path runs
from ``s_str_data[49]`` to ``m_str_pop[44]`` through 20 cells with 45.0 ps of
slack, and the worst register path, from ``rec_popped_reg[31]`` into the
scan, has 772.2 ps. On this RTL ``make test-decode`` gives 2.04 steps per
serving cycle with 16 lanes and 2.03 with 4 lanes on full blocks of eight.

Area of the row accumulator
---------------------------

The table gives the cells of ``mw_racc`` by instance in the large build before
and after the change below. The first column is the earlier run in the table
above, in which the module was flat, so only the adders were counted apart.
The second was measured with ``make synth UNIT=mw_racc`` in a separate
``BUILD`` folder.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells before
     - Cells after
     - Flops after
   * - ``u_rob`` (reorder buffer)
     -  
     - 19,649
     - 2,613
   * - ``u_pool`` (value pool and free entry search)
     -  
     - 17,983
     - 1,566
   * - ``u_ctx`` (context table and tree schedule)
     -  
     - 6,400
     - 1,039
   * - ``mw_racc`` itself (input stage and adder tags)
     - 51,162
     - 986
     - 245
   * - ``u_fold_add``
     - 5,636
     - 5,712
     - 662
   * - ``u_tree_add``
     - 5,861
     - 5,764
     - 662
   * - Total
     - 62,659
     - 56,494
     - 6,787

Before the change the pool was read on four ports, the fourth copying a
finished row's sum into the reorder buffer, and the context table was written
through computed part selects of packed vectors, which synthesis builds as
shifters over the whole vector. Now the last tree add of a row writes the
reorder buffer directly, which removes the fourth read port, the search for
a finished context and the copy. Each context's registers are written with
decoded enables, and the fold takes its pool entry from an eight-entry copy
of the open segment's entries.

The 51,162 cells outside the adders are now 45,018, 12% fewer, and the unit
has 9.8% fewer cells. The worst register path has 1,168.1 ps of slack and
runs inside the tree adder (1,333.4 ps before), and the worst port path has
801.6 ps, from ``abort`` to ``m_upd_valid`` (826.7 ps before). ``make
test-racc`` passes with no input stall in every phase in which the output is
always ready, as before.

The rest is storage that the rates need. The reorder buffer holds 32 rows of
79 bits (2,528 flops) and is written at two places per cycle, a one-product
segment at its tail and a finished row at the row's entry. The pool holds 24
sums of 64 bits, written from three sources and read on three ports in every
cycle. Neither array exceeds 4,096 bits, so neither can use a macro, and a
RAM with one read and one write port could not keep those rates.

Area of the combiner
--------------------

``mw_comb`` has 281,078 cells in the earlier run in the table above. That run
gave no count by instance. In the large build every adder operand and every
load selects one of the 64 window entries (16 lanes of four), so four 64-way
selections of 64 bits sit in front of the adders, and every window entry
looks up the sum-ready flag and the next position of its context among 48.

A change was tried and measured with ``make synth UNIT=mw_comb``, and then
taken back, so the RTL is that of the earlier run. Each lane searched its own
window, recorded the slot of the entry it gave up and presented that entry's
value in the next cycle, so that the adders and the loads selected among the
16 presented values. The lanes also compared only the low four bits of a
position, which is below ``LANES`` and never below its row's next position,
and dropped the allocation check of an entry's context, which is always
allocated. ``make test-comb`` gave the same results and rates, cycle for
cycle. Synthesis gave these cells:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Flops
   * - ``g_lane[0..15].u_lane``, each
     - 8,837 to 9,015
     - 1,356
   * - ``mw_comb`` itself, with the adder tags and the allocation queue
     - 74,771
     - 5,192
   * - ``u_order``
     - 9,054
     - 1,107
   * - ``u_free``
     - 3,365
     - 408
   * - ``g_adder[0..1]`` adders
     - 5,508 and 5,876
     - 662 each
   * - ``u_merge_pick``, ``u_load_pick``
     - 317 each
     - 0
   * - Total
     - 241,600
     - 29,727

That is 14% fewer cells, but the worst register path had -171.5 ps of slack.
It ran from the adder tag's valid flag through the sum-ready vector, the
window search inside a lane and the pick to ``ctx_next_reg``, 50 cells deep,
where the earlier run had 345.1 ps on the same loop inside ``mw_comb``.
Synthesis does not optimize across the lane boundary. The change should come
back with the window search left in ``mw_comb`` and only the operand select
moved into the lanes, and it must be synthesized again before it is kept.
``mw_comb.v`` is still 726 lines long and has not been split.

Area of the x buffer
--------------------

``mw_xbuf`` has 364,833 cells and 384 macros in ``make synth UNIT=mw_xbuf``
on the current RTL, which is 10,276 cells more than the run in the table
above. Its STA was stopped before it reported, so this run gives no timing.
The table gives the cells by instance, summed over the instances of each
kind. The macros are counted among the cells of the instances that hold them.

.. list-table::
   :header-rows: 1

   * - Instances
     - Count
     - Cells
     - Flops
   * - Lane queues and reorder buffers (``u_replica/g_lane[*].u_lane``)
     - 16
     - 205,078
     - 21,456
   * - Replica logic (``u_replica`` itself): bank grants, load FIFOs,
       encoders, bank commands and checked words
     - 2
     - 103,629
     - 14,176
   * - Load beat mapping and load state (``mw_xbuf`` itself)
     - 1
     - 41,406
     - 124
   * - SECDED decoders (``g_bank[*].u_dec``)
     - 32
     - 13,952
     - 0
   * - Bank RAM wrappers with their ``fakeram7_256x32`` macros
     - 128
     - 768
     - 0
   * - Total
     -  
     - 364,833
     - 35,756

Each lane has 12,731 to 12,881 cells and 1,341 flops, of which 1,024 are its
16-entry reorder buffer. Every reorder buffer entry can be written from either
of the lane's two read candidates, each of which selects one of the 16 bank
words, and the buffer is read at its head. The 16 reorder buffers of a replica
hold 16,384 bits in flops, but each is written twice per cycle by its own lane,
so they cannot share one RAM wrapper.

The x load path is being changed, and these runs did not change the x buffer.
The following changes would reduce it:

* In ``mw_xbuf`` every pair of load port and bank selects the bank's word from
  the beat twice, as four 64-bit words for binary64 and as eight 32-bit words
  for binary32, and then picks one by the precision. That is about 480
  two-input multiplexers per pair and 61,000 over the 128 pairs. If each port
  first arranges its beat into eight low halves and four high halves in the
  job precision, every pair needs an eight-way choice of 32 bits and a
  four-way choice of 32 bits, about 320 multiplexers, and the arrangement
  costs 384 per port. By that count the selection shrinks by about a quarter,
  which would be of the order of 8,000 cells. This estimate was not
  synthesized.
* Both replicas receive the same load words, and each keeps its own two-entry
  load FIFO of 90 bits per bank (5,760 flops in all) because the replicas
  write their banks in different cycles. One FIFO per bank with a read
  pointer per replica, which frees an entry when both replicas have written
  it, would save 2,880 of those flops and the same write rate. Its encoder
  still has to follow each replica's head, so the 32 encoders stay.

Area of the y buffer
--------------------

``mw_ybuf`` has 319,774 cells and 209 macros in ``make synth UNIT=mw_ybuf``
on the RTL before the changes below, with 972.2 ps of register slack. The
table gives its cells by instance. ``mw_ybuf_bank`` and ``mw_ram_stack`` are
flattened into ``u_store`` by synthesis, and the macros are counted among the
cells of the instances that hold them.

.. list-table::
   :header-rows: 1

   * - Instances
     - Count
     - Cells
   * - Writeback multipliers (``u_wb/g_row[*].u_mul_alpha``, ``u_mul_beta``)
     - 8
     - 216,936
   * - Writeback adders (``u_wb/g_row[*].u_add``)
     - 4
     - 23,393
   * - Update adders (``g_add[*].u_add``)
     - 2
     - 11,273
   * - Banks, commands and SECDED (``u_store``), with 192 macros
     - 1
     - 22,183
   * - Burst descriptor FIFO (``u_wb/u_desc_fifo``)
     - 1
     - 9,383
   * - y_old FIFO (``u_wb/u_yold_fifo``), with 10 macros
     - 1
     - 4,084
   * - Staging FIFO (``u_wb/u_stage_fifo``), with 7 macros
     - 1
     - 3,741
   * - ``u_wb``, rest
     - 1
     - 11,082
   * - Row progress (``u_flags``)
     - 1
     - 6,393
   * - ``mw_ybuf`` itself (update path and row tile state)
     - 1
     - 11,306
   * - Total
     -  
     - 319,774

The multipliers and adders are those that the rate needs: the writeback
scales ``WB_ROWS`` rows per cycle (4 in the large build) by α and β, and the
update path adds two updates per cycle. Outside them the y buffer holds 8,085
flops. The largest array in flops is the burst descriptor FIFO (32 x 53 bits,
1,696 bits), and no array over 4,096 bits is kept in flops. Three changes
were made.

* The bank write words were registered once per bank (8 x 81 bits in the
  large build), although at most ``UPD_RATE`` sums reach the banks in a cycle.
  They are now registered once per update port, and each bank keeps the
  index of its port.
* The y_old rows of a group and the results in the write beat were
  multiplexed over every element of the beat. A row tile starts on a 32-byte
  boundary and groups are ``WB_ROWS`` rows apart, so row ``j`` of a group is
  always element ``j`` of an aligned part of ``WB_ROWS`` elements. Only the
  part is selected now, which removes the multiplexers for binary64 in the
  large build and halves them for binary32.
* The y_old FIFO stored a read error flag with each 256-bit beat, and the
  257th bit took a fifth column of register file macros. The flag is now
  kept apart, and the FIFO uses 8 macros instead of 10.

The changes were measured with the adders and multipliers as black boxes, in
``make synth UNIT=mw_ybuf BLACKBOXES="mw_fp_mul mw_fp_add"``, on the RTL
before the changes and after them. Their RTL did not change, so they keep the
251,602 cells of the table. Such a run is flattened and gives no breakdown by
instance. The figures after include the wider SECDED code of the y word (an
8-bit tag more in every decoder and encoder) and the move of the update path
into ``mw_ybuf_upd``.

.. list-table::
   :header-rows: 1

   * - Black-box run
     - Before
     - After
   * - Cells outside the adders and multipliers
     - 67,365
     - 64,177
   * - Macros
     - 209
     - 207
   * - Register slack
     - 1,206.3 ps
     - 1,210.3 ps
   * - Port path from ``abort`` to ``s_upd_ready``
     - −86.3 ps
     - −76.7 ps

With the unchanged 251,602 cells of the adders and multipliers, the y buffer
has about 315,800 cells after the changes, 4,000 fewer. The full run of
``make synth UNIT=mw_ybuf`` was not repeated after the changes.

In both flattened runs the combinational port path from ``abort`` through
the update selection to ``s_upd_ready`` misses the 950 ps that the port
delays leave it. In the full run before the changes, the worst port path of
the same logic (``s_upd_valid[5]`` to ``s_upd_ready[9]``) had 221.4 ps of
slack, so the miss comes from the flattened mapping. A full run after the
changes is still needed to confirm the port path.

The burst descriptor FIFO keeps the five low address bits of every burst,
which are always zero, and could drop them (about 160 flops). This was not
done.

Top level
---------

Large build with black boxes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The large build's top level was synthesized on commit 651117b with its five
largest kinds of unit left as black boxes::

    make synth UNIT=mw_spmv_top BUILD_KIND=large BUILD=build/partial \
      BLACKBOXES="mw_xbuf mw_ybuf mw_comb mw_lane mw_racc" \
      THROUGH="u_fetch.*credit_reg*/D u_fetch.*u_str.u_stage.head*/D"

The netlist holds ``mw_cmd`` with ``mw_pwr``, ``mw_seq``, ``mw_fetch`` with
its eight read managers, ``mw_decode``, ``mw_wr_mgr`` and the 22 unit clock
gates, so every path among them and to the ports is timed. That covers the
unit enables into the gates, the APB and Q-channel paths, the fetch credit
path from the sequencer and the decoder's structure pop, which runs from the
heads of the structure streams through the decoder and back into the fetch.
Yosys took 1 hour 35 minutes, most of it in one ABC run over the flattened
design, on a machine with a load average near 30. Every path meets 2,500 ps.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (35 of them black boxes)
     - 526,712
   * - Macros
     - 355
   * - WNS, TNS (ps)
     - 0, 0
   * - Worst register path
     - 793.9 ps, ``u_decode.rec_popped_reg[25]`` to
       ``u_decode.u_scan.g_level[0].sum_reg[225]``, 33 cells
   * - Worst input path
     - 404.0 ps, ``s_apb_paddr[10]`` to ``s_apb_pslverr``, 11 cells
   * - Worst output path
     - 329.6 ps, ``u_cmd.u_regs.lane_sel_reg[1]`` to ``s_apb_prdata[1]``, 26
       cells
   * - Worst clock gating check (22 gates)
     - 891.9 ps, ``u_seq.state_reg[1]`` to the enable of the fetch's gate
   * - Fetch credit
     - 796.1 ps, ``u_seq.state_reg[1]`` to
       ``u_fetch.g_port[6].g_lane[1].u_idx.credit_reg[38]``
   * - Into the structure stream heads
     - 840.4 ps, ``u_fetch.g_port[4].g_lane[1].u_str.pos_reg[1]`` to
       ``u_fetch.g_port[7].g_lane[1].u_str.u_stage.head0_reg[100]``

The slack of the gates ranges from 891.9 ps (the fetch, whose wake term ORs
the sequencer's abort, every ``rvalid`` and every structure pop) to 1,948.2
ps (the decoder). The flattened netlist keeps no net named ``str_pop``, so
the pop path is bounded by the endpoints it reaches. It ends either at a
structure head (840.4 ps or more), at the fetch's gate (891.9 ps or more) or
at another register (793.9 ps or more).

Paths into and out of a black box are not timed in this run. They are the
port paths of the unit runs, with 750 ps on each side. Of the 63
unconstrained endpoints, the eight ``m_axi_rd_rready`` outputs, ``bready_q``
in ``mw_wr_mgr`` and the first flop of the ``qreq_n`` synchronizer follow the
reset or an asynchronous input. The counter inputs of ``mw_cmd``
(``class_reg``, ``corr_sum_reg`` and ``uncorr_sum_reg``), ``lanes_idle_reg``
in ``mw_pwr``, ``xld_first_reg`` in ``mw_fetch`` and ``fire_count_reg`` in
``mw_seq`` are fed by the lanes and the buffers, which are black boxes here.

Small build, whole
~~~~~~~~~~~~~~~~~~

The small build was synthesized whole, with no black boxes, on commit
651117b::

    make synth UNIT=mw_spmv_top BUILD_KIND=small \
      THROUGH="u_fetch/s_credit_valid u_decode/m_str_pop*"

Yosys took 2 hours 7 minutes on a shared machine with a load average near
30, most of it in ABC, which maps the modules one after another. Every path
meets 2,500 ps.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 934,527
   * - Macros
     - 207
   * - WNS, TNS (ps)
     - 0, 0
   * - Worst register path
     - 455.8 ps, ``u_seq/state_reg[2]`` to
       ``u_ybuf/u_wb/group_addr_reg[47]``, 28 cells
   * - Worst port path
     - 475.9 ps, ``s_apb_paddr[9]`` to ``s_apb_prdata[13]``, 10 cells
   * - Worst clock gating check (10 gates)
     - 821.7 ps, ``u_seq/state_reg[2]`` to the enable of the fetch's gate
   * - Fetch credit
     - 604.8 ps, ``u_seq/state_reg[2]`` through ``u_fetch/s_credit_valid``
       to ``u_fetch/g_port[1].g_lane[1].u_str/credit_reg[39]``
   * - Structure pop
     - 699.6 ps, ``u_seq/state_reg[2]`` through ``u_decode/m_str_pop`` to
       ``u_fetch/g_port[0].g_lane[1].u_str/u_stage/g_two_regs.head1_reg[105]``

The worst register path runs from the sequencer's job state into the
writeback address of the y buffer. The slack of the gates ranges from
821.7 ps (the fetch, whose wake term ORs the sequencer's abort, every
``rvalid`` and every structure pop) to 1,462.6 ps (the decoder). The only unconstrained endpoints are the two ``m_axi_rd_rready``
outputs, ``run_reg`` in both buffers, ``bready_q`` in ``mw_wr_mgr`` and the
first flop of the ``qreq_n`` synchronizer, which follow the reset or an
asynchronous input.

The cells of the largest instances are given below.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
   * - ``u_ybuf`` (``u_wb`` 141,913)
     - 162,004
   * - ``u_fetch``
     - 110,203
   * - ``u_xbuf``
     - 77,675
   * - ``u_comb``
     - 62,105
   * - ``g_lane[0..3].u_racc``, each
     - 61,598 to 62,709
   * - ``g_lane[0..3].u_lane``, each
     - 45,650 to 46,077
   * - ``u_seq``
     - 31,844
   * - ``u_decode``
     - 25,694
   * - ``u_cmd``
     - 21,187
   * - ``u_wr_mgr``
     - 10,492

On the RTL before the clock gates, bank sleep, counters and area changes the
same target gave 948,836 cells, 414.5 ps of register slack and 485.9 ps of
port slack.

Layout
------

You lay out one unit with the stock OpenROAD flow, from the same
``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis::

    make pnr UNIT=mw_fp_add

The target runs synthesis, floorplan, placement, clock tree synthesis, global
and detailed routing and the finishing step in ``$(BUILD)/pnr-<build>-<unit>``
at 2,500 ps, and times the design at the slow (``WC``) and fast (``BC``)
corners. In layout the reset is timed like any other input, with the port
delays of the table above. The fakeram7 and fakeregfile macros of a unit are
placed by the flow with a halo of 2 um, their LEF and Liberty views are read
as additional views, and the fakeram GDS may be empty. The platform's power
grid connects the macro pins on M4 to the M5 stripes. A unit with macros
(``mw_ybuf_bank``, ``mw_xbuf_bank`` and ``mw_xbuf_replica``) is placed at
30% core utilization, and any other unit at 40%.

Hold repair after clock tree synthesis and global routing may add buffers up
to 60% of the instances (``syn/pnr_hold.tcl``), where the flow's default is
20%. Every input has only the 20 ps minimum input delay, while the clock
reaches the capturing registers through the clock tree, so every input bit
that ends at a register needs a chain of hold buffers. In ``mw_fp_add`` this
took 1,290 buffers for 135 endpoints. At the top level the neighbouring
unit's clock comes through the same tree, so most of these buffers stand for
a margin that a whole-chip layout would not need.

After the finishing step the flow runs ``syn/pnr_corners.tcl``, which writes
the worst setup and hold slack and the TNS of each corner to
``reports/asap7/<unit>/base/6_corners.rpt``. ``syn/pnr_report.py`` then reads
that report and the flow's metrics of the routing and finishing steps and
prints the summary below. It fails when a report is missing, when a line does
not parse, when detailed routing leaves a DRC violation and when any slack is
negative.

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``corner <corner> setup_ps hold_ps setup_tns_ps hold_tns_ps``
     - Worst setup and hold slack and the TNS of the corner, after parasitic
       extraction
   * - ``drc_errors``
     - Violations left by detailed routing
   * - ``core_area_um2``, ``utilization``
     - Core area and the fraction of it that the cells and macros cover
   * - ``cells``, ``macros``
     - Standard cells, as the flow counts them after finishing, and macros
   * - ``power_w <corner>``
     - Total power at the corner from the flow's power report, with its
       default switching activity

Layout results
~~~~~~~~~~~~~~

``make pnr UNIT=mw_fp_add`` on commit 651117b is the only unit routed to the
end. Its first run stopped in clock tree synthesis when hold repair reached
the default buffer budget with 135 input endpoints still short by up to
47 ps. With the larger budget it inserted 1,290 hold buffers and routed with
no DRC violation, and it misses hold at the fast corner by 0.8 ps, so the
target fails. ``syn/pnr_report.py`` read the finished run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Worst setup slack (ps)
     - 1,135.4
     - 1,482.2
   * - Worst hold slack (ps)
     - 49.3
     - -0.8
   * - Total negative slack, setup and hold (ps)
     - 0, 0
     - 0, -0.8
   * - Power (mW)
     - 1.78
     - 2.85

The routed design has 7,182 cells and no macro, in a core of 1,804 um²
with 839.1 um² of cells (46.5% utilization), and the detailed router left 0
DRC violations. The report gives the worst hold slack per corner only, and
the failing fast-corner path has not been traced yet. ``mw_fp_mul``, a y buffer bank store
(``mw_ybuf_bank``, 24 ``fakeram7_256x32`` macros in the large build) and an x
buffer replica have not been laid out.

Throughput
----------

The engine is measured with ``make throughput``, which runs the throughput
cases of both builds and then ``dv/tb/throughput_report.py``. Throughput is
the nonzeros divided by the cycles from the doorbell write to the interrupt
and by the lane count, with a fixed 200-cycle memory latency and no
backpressure. The report fails when a figure misses its target, and it
prints a miss that is listed in ``dv/tests/known_issues.txt`` as a known
issue.

With every figure the report prints a cycle account, which you use to find
where a run loses time. The lane counts come from the engine's own counters
(``CNT_LANE_SEL`` and the lane class counters), read after the job. The
other figures come from ``mw_thru_probe``, which is bound to the top level in
the testbench and prints its records at the end of the simulation.

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - Doorbell to first nonzero
     - Cycles from the doorbell write to the first value taken by a lane
   * - Last nonzero to interrupt
     - Cycles from the last value taken by a lane to the rise of ``irq``
   * - Lane busy cycles
     - Summed over the lanes, split into nonzeros, x stalls, empty-stream
       stalls and y-side stalls
   * - x stall while a load runs
     - x stall cycles of the lanes while an x load is between its request
       and its done pulse, and at other times
   * - Decoder halts
     - Cycles in which the decoder has a tile open, and of those the cycles
       halted on full lane job queues, on the combiner order port and on
       missing structure entries
   * - Per column tile
     - Cycle of the x load request, first and last bank write, load done,
       decoder tile handshake, the first cycle in which a lane had passed
       every earlier tile end while the tile was not yet with the decoder
       (lane wait), and the first and last lane to pass the previous tile's
       end

The block-interleaved benchmark has 8 column tiles and one row tile in the
large build, and 32 column tiles and two row tiles in the small build. The
second row tile of the small build holds 1,243 rows, so each of its column
tiles has about 280 nonzeros per lane.

Cycle account before the change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first account was taken with ``make throughput`` on the RTL before the
changes below. Its per-tile lines were lost to a fault in the probe's print
format, so the table gives the run figures and the lane classes only.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, row
     - Large, block
     - Small, row
     - Small, block
   * - Cycles, doorbell to interrupt
     - 14,317
     - 17,301
     - 51,898
     - 62,712
   * - Share of peak (target)
     - 87.3% (85%)
     - 72.3% (80%)
     - 96.3% (85%)
     - 79.7% (80%)
   * - Doorbell to first nonzero
     - 1,291
     - 1,361
     - 1,299
     - 1,069
   * - Last nonzero to interrupt
     - 494
     - 887
     - 492
     - 896
   * - Lane busy cycles, per lane
     - 13,601
     - 16,209
     - 51,202
     - 61,617
   * - x stall, per lane
     - 18
     - 1,379
     - 40
     - 693
   * - Empty-stream stall, per lane
     - 1,083
     - 2,330
     - 1,163
     - 10,924

No lane stalled on the y side in any run. ``make test-xbuf`` on the same RTL
measured a half-tile load, made while every lane reads the other half at
full rate, at 2,512 and 2,628 cycles in the large build and 1,009 and 1,040
cycles in the small build. A load wrote a bank only in a cycle with no
request for that bank, about a third of the cycles, so in the large build a
load was longer than the tile of about 1,560 cycles it had to hide under.

Changes
~~~~~~~

Two changes were made, each where the account pointed.

1. An x bank now has a read command and a write command register, and each
   of its macro slices takes whichever addresses it. A load write waits only
   while a request of the bank addresses its own slice. The halves lie in
   different slices, so a load into the free half runs at one write per bank
   per cycle and takes no grant from the lanes. ``make test-xbuf`` now
   measures the half-tile load at 520 cycles in the large build and 262 in
   the small one, with a lowest lane rate of 0.996 and 1.000 during it.
2. With the loads fast, the large block run still took 17,123 cycles. Its
   decoder had a tile open for 14,820 cycles and was halted on the combiner
   order port for 2,280 of them, close to the 2,336 cycles by which the span
   from first to last nonzero exceeded the lanes' work. The replay advanced
   one unit of finish time per cycle, the lanes' own rate, so it could never
   regain a halt. It now skips time in a cycle that serves no lane (see the
   decoder in the microarchitecture guide), so that where it can skip it
   runs ahead of the lanes until their job queues are full, and a halt on
   the combiner order is taken out of the queued jobs.

Cycle account after the change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The account below was taken with ``make throughput`` on the RTL with both
changes.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, row
     - Large, block
     - Small, row
     - Small, block
   * - Cycles, doorbell to interrupt
     - 14,317
     - 17,122
     - 51,889
     - 62,555
   * - Share of peak (target)
     - 87.3% (85%)
     - 73.0% (80%)
     - 96.4% (85%)
     - 79.9% (80%)
   * - Doorbell to first nonzero
     - 1,291
     - 1,361
     - 1,299
     - 1,065
   * - Last nonzero to interrupt
     - 494
     - 920
     - 491
     - 896
   * - Lane busy cycles, per lane
     - 13,601
     - 15,998
     - 51,194
     - 61,460
   * - x stall, per lane
     - 18
     - 1,359
     - 34
     - 422
   * - Empty-stream stall, per lane
     - 1,083
     - 2,138
     - 1,160
     - 11,037
   * - Decoder halted on full lane job queues
     - 2,948
     - 0
     - 31,367
     - 8,833
   * - Decoder halted on the combiner order
     - 0
     - 2,284
     - 0
     - 2,775

In the large build every x load of the block run took about 730 cycles
from request to done and was done about 1,050 cycles before the decoder
took its tile, and no lane waited for a tile. The run still took 17,122
cycles. Its decoder had a tile open for 14,793 cycles and was halted on the
combiner order port for 2,284 of them, and the span from the first to the
last nonzero, 14,841 cycles, exceeds the lanes' work of 12,532 cycles by
2,309. The time skip does not act here. With sixteen lanes on blocks of
eight, the lanes reach the ends of their blocks at different times, so
nearly every cycle serves a lane, the replay still advances one unit per
cycle and it is never halted on full lane job queues. Each halt on the
combiner order is therefore lost by every lane. Which of the combiner's
limits halts it (two new rows per cycle, its 48 contexts or a lane's ticket
queue) was not measured. Neither block figure reaches 80% after these two
attempts at the new design, and both misses are listed as known issues.

The column tiles of the large block run, in cycles from the doorbell:

.. list-table::
   :header-rows: 1

   * - Tile
     - Load request
     - First write
     - Last write
     - Load done
     - Decoder tile
     - Last lane past the previous tile
   * - 0
     - 448
     - 673
     - 1,346
     - 1,349
     - 1,350
     - -
   * - 1
     - 1,350
     - 1,556
     - 2,082
     - 2,085
     - 3,123
     - 3,138
   * - 2
     - 3,141
     - 3,347
     - 3,863
     - 3,866
     - 4,947
     - 4,966
   * - 3
     - 4,969
     - 5,176
     - 5,701
     - 5,704
     - 6,804
     - 6,819
   * - 4
     - 6,822
     - 7,028
     - 7,561
     - 7,564
     - 8,660
     - 8,677
   * - 5
     - 8,680
     - 8,886
     - 9,408
     - 9,411
     - 10,484
     - 10,499
   * - 6
     - 10,502
     - 10,708
     - 11,230
     - 11,233
     - 12,309
     - 12,323
   * - 7
     - 12,326
     - 12,534
     - 13,048
     - 13,051
     - 14,158
     - 14,171

In the small build every x load of the first row tile took about 840
cycles from request to done and was done about 400 cycles (326 at least)
before the decoder took its tile, and no lane waited for a tile. In the
second row tile a column tile holds about 280 cycles of work per lane, while
a load takes about 585 cycles, of which about 210 pass before its first
write. The loads run one at a time, each requested when the one before is
done, so the lanes waited for the decoder tile at each of the 30 hand-overs
from tile 34 on, between 257 and 379 cycles and 8,673 cycles in all. That
is most of the 10,666 cycles by which the block run is longer than the row
run, and the run misses 80% by 55 cycles. The decoder's halts on full lane
job queues show that it now runs ahead of the lanes. A second load in flight
into the other half would hide the round trip, and it is left with the
review rows T1 to T3 and T22 of the design review.

Cycle account with the paired replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decoder now serves the lanes due one unit later in the same cycle when
their entries are in view (see the decoder in the microarchitecture guide),
so on blocks of eight its replay advances about two units per cycle. The
large block case was run alone, as ``make throughput`` runs it, with::

    python3 dv/tb/run_top.py --build large --bin build/tb-large/Vmw_spmv_top \
      --out build/thr-large --cases build/cases --suite throughput \
      --case large_throughput_block

The lane job queues kept their four entries and the hold register per lane.
The run was made while the pairing was still decided from the windows of the
same cycle, before it moved to registered bits (see Area of the decoder),
and it was not repeated afterwards. The small build and the row-interleaved
cases were not run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, block, before
     - Large, block, paired replay
   * - Cycles, doorbell to interrupt
     - 17,122
     - 17,056
   * - Share of peak (target)
     - 73.0% (80%)
     - 73.3% (80%)
   * - Doorbell to first nonzero
     - 1,361
     - 1,362
   * - Last nonzero to interrupt
     - 920
     - 1,218
   * - x stall, per lane
     - 1,359
     - 1,149
   * - Empty-stream stall, per lane
     - 2,138
     - 1,985
   * - Decoder tile open
     - 14,793
     - 14,367
   * - Decoder halted on full lane job queues
     - 0
     - 1,778
   * - Decoder halted on the combiner order
     - 2,284
     - 5,999

The replay now runs ahead of the lanes, because it is halted on full lane
job queues for 1,778 cycles where it was never halted there before. The lead
still does not reach the lanes' time. The halts on the combiner order grow
from 2,284 to 5,999 cycles as the replay runs further ahead, and the span
from the first to the last nonzero is 14,476 cycles against 12,500 cycles of
lane work, so the run still misses 80%. A row holds a combiner context from
its order entry to its update, so a longer lead needs more of the 48
contexts. Which of the combiner's limits halts the order was not measured in
this run.


Not covered
-----------

The synthesis figures have no wire delay, clock skew or reset tree, and hold
is checked only in layout. The large build was not synthesized whole, and its
top-level run leaves the ports of five kinds of unit untimed.

On commit 651117b only ``mw_fp_add``, the whole small build and the large
build's top level with black boxes were timed. After that commit the x
buffer's slice ports, the y buffer's wider code and split, the sequencer's
walk flag, the decoder's time skip and the accumulator split went in.
``mw_decode``, ``mw_seq`` and ``mw_racc`` were timed again on them, and
``mw_xbuf``, ``mw_ybuf`` and both top levels were not. A y buffer run with
its adders and multipliers as black boxes missed the path from ``abort`` to
``s_upd_ready`` by 76.7 ps, where the whole unit met the same logic with
221.4 ps before the change. Every other unit of the large build must be run
again on the current RTL with ``make synth UNIT=<unit>``.

Neither top level is laid out, because a layout takes about 18 GB for 60,000
cells on ASAP7 and these machines have 23 GB, shared. The small build's top
level has 934,527 cells in ``make synth`` on commit 651117b, and the large
build is several times larger. A lane with its row accumulator (about 110,000
cells) does not fit either, so layout is run unit by unit.
