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
has 1,600.6 ps. Every other row comes from RTL before 651117b, and the units
must be synthesized again on the current RTL (see Not covered).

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

Area of the row accumulator
---------------------------

``mw_racc`` has 62,659 cells in ``make synth UNIT=mw_racc``. The two adders
(``u_fold_add`` and ``u_tree_add``) have 5,636 and 5,861 cells, and
``mw_racc`` itself has the other 51,162, of which 5,408 are flops. The flops
hold the value pool (24 x 64 bits), the reorder buffer (32 x 64 data and 32 x
15 row bits) and the context table, and no array exceeds 4,096 bits. No
counter in the module is wider than six bits. Most of the logic is the
multiplexing around the pool, which is read on four ports (fold operand, both
tree operands and the retire copy) and written from three sources, the two
write ports of the reorder buffer, and the updates of the context table at a
computed context and slot. The module is flat, so synthesis gives no finer
breakdown.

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

No unit has been routed to the end yet. The first run, ``make pnr
UNIT=mw_fp_add`` on commit 651117b, stopped in clock tree synthesis when hold
repair reached the default buffer budget with 135 input endpoints still short
by up to 47 ps. With the larger budget it inserted 1,290 hold buffers and met
hold, and after global routing it was still in detailed routing when these
figures were recorded. ``syn/pnr_corners.tcl`` and ``syn/pnr_report.py`` have
therefore not yet read the reports of a finished run. ``mw_fp_mul``, a y
buffer bank store (``mw_ybuf_bank``, 24 ``fakeram7_256x32`` macros in the
large build) and an x buffer replica have not been laid out.

Not covered
-----------

The synthesis figures have no wire delay, clock skew or reset tree, and hold
is checked only in layout. The large build was not synthesized whole, and its
top-level run leaves the ports of five kinds of unit untimed.

On commit 651117b only ``mw_fp_add``, the whole small build and the large
build's top level with black boxes were timed. Every other unit of
the large build must be run again on the current RTL with ``make synth
UNIT=<unit>``, and ``mw_xbuf``, ``mw_seq``, ``mw_ybuf``, ``mw_comb``,
``mw_racc`` and the top level again after the changes to them that are under
way.

Neither top level is laid out, because a layout takes about 18 GB for 60,000
cells on ASAP7 and these machines have 23 GB, shared. The small build's top
level has 934,527 cells in ``make synth`` on commit 651117b, and the large
build is several times larger. A lane with its row accumulator (about 110,000
cells) does not fit either, so layout is run unit by unit.
