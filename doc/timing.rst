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
and 16,384) unless you set ``BUILD_KIND=small`` (4, 2 and 4,096).
``PARAMS`` sets other parameters of the unit as name and value pairs. The
SECDED units take the x word with their default width and the y word (64 data
bits and the 8-bit row tile tag) with::

    make synth UNIT=mw_ecc_dec PARAMS="DATA_W 72"

The flow runs on two cores (``NUM_CORES``). The top level is synthesized like
a unit::

    make synth UNIT=mw_spmv_top BUILD_KIND=small

Two more variables help at the top level. ``THROUGH`` names pins or nets,
and the summary then gives the worst path through each of them.
``BLACKBOXES`` names modules that synthesis leaves as black boxes, so the
paths between the remaining units can be timed in less time::

    make synth UNIT=mw_spmv_top BUILD_KIND=small BUILD=build/partial \
      BLACKBOXES="mw_lane mw_racc mw_ybuf mw_xbuf mw_cmd mw_wr_mgr" \
      THROUGH="credit_valid str_pop*"

A run without black boxes keeps the hierarchy. The flow keeps every module
that it estimates at 1,000 NAND2 equivalents or more (the ASAP7 platform's
``SYNTH_MINIMUM_KEEP_SIZE``) and dissolves smaller ones into their parent,
which is why the row accumulator's own logic lands in the top level while its
pool, context and reorder buffer stay. ``syn/config.mk`` also turns on
slang's instance caching (``SYNTH_SLANG_ARGS``), so that each distinct module
body is elaborated and mapped once and its instances share it. Without it
slang names a module after every instance path, and each of the 16 lanes,
the row accumulators, the read ports and both x buffer replicas would be
mapped on its own. The breakdown and the path names are still given per
instance. With sharing, ``make synth UNIT=mw_spmv_top BUILD_KIND=large`` on
commit 8ac5387 (the RTL of e44a43f) mapped the whole large build as 70
modules in 2 hours 29 minutes of Yosys with a peak of 1.84 GB, on a machine
with a load average between 20 and 33. Its netlist holds 3,284,917 leaf
cells and 951 macros, of which the 24 multipliers (16 lanes and 8 writeback
rows, 26,716 cells each) take 641,184. ABC of the combiner's own logic took
about 45 minutes of that. OpenSTA on this netlist misses the clock: the
worst register path has -1,677.0 ps, from ``u_seq/state_reg[2]`` to
``u_xbuf/beat_sum_reg[5]``, and all 22 clock gating checks fail, from
-1,166.0 ps (the fetch's gate) to -205.1 ps. Every one of these paths runs
through one buffer of the sequencer's job state decode (``u_seq/_6677_``),
which drives 810 loads with a slew of 3,657 ps and takes 1,673.5 ps before
placement, against 241 loads and 474.5 ps in the small build. The port paths
meet with 495.2 ps, and so do the paths between the decoder and the fetch,
which avoid that net (455.0 ps from the fetch to the decoder, 464.2 ps within
the fetch). The target failed on negative slack after 2 hours 44 minutes,
with a peak of 12.0 GB in OpenSTA on its 3,285,570 cells.

A run with black boxes is flattened, because the flow's hierarchy pass needs a
cell cost for every module, and you get no breakdown by instance. In a
hierarchical run you name instance pins in ``THROUGH``
(``u_fetch/s_credit_valid``). A flattened netlist keeps only some of the nets
between units, and where a net is gone you name the pins of registers instead
(``u_fetch.*credit_reg*/D``, with a dot between the levels).

``BETWEEN`` names pairs of instances as ``from:to``, and the summary then
gives the worst path from the flops and macros of the first instance to those
of the second. In a run with black boxes this times the paths between units
without any net of their ports, and a pair that names one instance twice
(``u_fetch:u_fetch``) gives the worst path inside that instance::

    make synth UNIT=mw_spmv_top BUILD=build/partial \
      BLACKBOXES="mw_xbuf mw_ybuf mw_comb mw_lane mw_racc" \
      BETWEEN="u_seq:u_fetch u_decode:u_fetch u_fetch:u_fetch"

The work folder is ``$(BUILD)/synth-<build>-<unit>``, with the parameters of
``PARAMS`` appended (``build/synth-large-mw_ecc_dec-DATA_W-72``). Use a
separate ``BUILD`` for a run with black boxes, because its folder name is that
of the whole top level. The netlist is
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
does not parse, when a gate enable is untimed, when a pattern of ``THROUGH``
or a pair of ``BETWEEN`` has no timed path, and when any slack in the summary
is negative. You can time a netlist again without synthesis, for example
after a change to ``syn/sta.tcl``, with ``make -C syn sta`` and the same
``BUILD``, ``UNIT``, ``BUILD_KIND``, ``PARAMS``, ``THROUGH`` and ``BETWEEN``.

Constraints
-----------

``syn/constraint.sdc`` is read by synthesis and by OpenSTA. Times are in
picoseconds.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,500 ps period, 50 ps uncertainty, virtual in a unit without a clock
       port
   * - Input and output delay, maximum
     - 750 ps (30% of the period) on every data port
   * - Input and output delay, minimum
     - 20 ps, from the ideal edge of ``clk`` at the top level and in a unit
       without a clock port, and from the clock at a flop of the unit in
       other unit runs (see below)
   * - Virtual clock ``clk_io`` (unit runs with a clock port only)
     - 2,500 ps period, 50 ps uncertainty, the reference of the maximum port
       delays
   * - ``qreq_n``
     - False path, because it enters through a synchronizer
   * - ``rst_n``
     - False path before placement (``syn/sta.tcl`` only)

The reset is left untimed in these runs because its fanout is buffered only
during placement. After placement it must be timed like any other input. A
flop whose D input is the reset alone shows up as an unconstrained endpoint in
these runs (``bready_q`` in ``mw_wr_mgr``).

In a unit run the minimum delays of the data ports are taken from the clock
at the first flop of the unit (``-reference_pin``), so that they model a
neighbouring flop on the same clock tree. Inside the top level every unit
port is driven or captured by such a flop. Taken from the ideal clock edge,
as before, a 20 ps minimum input delay is shorter than the unit's own clock
tree, so after clock tree synthesis every input bit would need a chain of
hold buffers as long as the insertion delay. OpenSTA keeps one reference pin
for the minimum and maximum delay of a port on one clock, so in a unit run
the maximum delays are set on the virtual clock ``clk_io``. It has the period
and uncertainty of ``clk`` and no latency, so every setup check is the same
as on the ideal edge of ``clk``. OpenSTA gives the same setup slack on every
port path of the adder's synthesized netlist with either form. The top level keeps every port delay on the ideal edge of ``clk``.
The SDC stops with an error in a unit that holds a clock gate, because its
first flop might then sit below the gate.

A unit without a clock port (``mw_ecc_enc`` and ``mw_ecc_dec``) has no flop
to take the minimum delays from. It sits between flops of its parent, so the
SDC gives it a virtual ``clk`` with the same period and uncertainty and takes
every port delay from the ideal edge of that clock, as at the top level. Its
only paths run from an input to an output through both port budgets, which
leave 950 ps for its logic. The branch of the SDC for units with a clock port
is unchanged. The canonical SDC of ``mw_fp_add`` (``1_synth.sdc``, written
with ``write_sdc`` by the flow's ``1_synth`` step, run on the netlist of
``make synth UNIT=mw_fp_add``) is the same with the SDC of commit 182533b and
that of commit bc0ec56, and so is the adder's ``sta.rpt``.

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
its row countdown and again after its x loads were let into flight (its
worst register path now runs from ``state_reg`` to
``u_tbl/u_walk_tiles/walk_row_rem_reg[20]`` through 26 cells, and its worst
port path from ``m_lane_ready`` to ``s_tbl_rsp_ready``), and ``mw_racc``
after its split (see Area of the row accumulator). ``mw_xbuf`` was timed on
commit 81b930c, which has its slice ports, and the y buffer on commit b16ecdc
(see Area of the y buffer). Every other row comes from RTL before 651117b.

On commit 37a4229 ``mw_xbuf``, ``mw_ybuf``, ``mw_cmd``, ``mw_pwr``,
``mw_rd_mgr``, ``mw_wr_mgr``, ``mw_fp_mul`` and ``mw_fp_add`` were
synthesized and timed again with ``make synth UNIT=<unit>``, and their rows are marked with that
commit. Every one of them meets 2,500 ps. ``mw_cmd`` and ``mw_pwr`` had
gained the counters, the unit clock gate enables and the idle limit since
their last runs, so ``mw_cmd`` has grown from 15,208 to 31,263 cells (the
counters in ``u_regs/u_cnt`` have 16,811) and ``mw_pwr`` from 24 to 467.
The other four had changed only in ``mw_defs.vh`` or in the simulation
branch of ``mw_ram_1r1w``, and they give the same cells and slack as in
their earlier runs. ``mw_xbuf`` with its waiting load has 765 cells more
than on commit 81b930c and the same 384 macros. ``mw_decode``, ``mw_comb``, ``mw_seq``, ``mw_lane`` and
``mw_racc`` were not run again, because their RTL has not changed since the
runs in the table, apart from a definition in ``mw_defs.vh`` that they do
not use.

``mw_ecc_enc`` and ``mw_ecc_dec`` could not be timed on their own on commit
37a4229, because the SDC stopped on a unit without a flop. With the virtual
clock of a unit without a clock port (see Constraints) they were timed on
commit bc0ec56 at both widths they are built with: the x word with the
default ``DATA_W`` of 64 (``make synth UNIT=<unit>``) and the y word with
``PARAMS="DATA_W 72"``. All four runs meet 2,500 ps. At 64 bits they give the
same cells and slack as their earlier runs.

On commit 9490dca ``mw_ybuf`` and ``mw_fetch`` were synthesized whole and
timed again with ``make synth UNIT=<unit>``, and their rows are marked with
that commit, as were ``mw_seq`` and ``mw_wr_mgr``. All four meet 2,500 ps.
``mw_seq`` and ``mw_wr_mgr`` now reset their job mode and W last flag.
``mw_seq`` has 595 cells fewer than with the x loads in flight, and
``mw_wr_mgr`` 17 fewer than on 37a4229. ``mw_ybuf`` now has the turn of its update
slots, the skids of its update ports and the reset of the bank port select
(``cmd_port_reg`` in ``mw_ybuf_store``). ``mw_fetch`` now has the stream hold
for the first x load, and it has 13 cells fewer than its run before commit
651117b. The rows of ``mw_fetch`` without a commit come from RTL before
651117b. Its flops and macros were also timed inside the large build's top
level with black boxes on the RTL of commit 9490dca (see Top level).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - WNS (ps)
     - TNS (ps)
     - Register slack (ps)
     - Port slack (ps)
   * - ``mw_cmd`` (37a4229)
     - 31,263
     - 0
     - 0
     - 0
     - 1,263.2
     - 507.9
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
   * - ``mw_fetch`` (9490dca)
     - 384,599
     - 349
     - 0
     - 0
     - 1,249.5
     - 462.8
   * - ``mw_rd_mgr`` (37a4229)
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
   * - ``mw_seq``, with the x loads in flight
     - 36,864
     - 6
     - 0
     - 0
     - 1,335.3
     - 847.1
   * - ``mw_seq``, with the job mode reset (9490dca)
     - 36,269
     - 6
     - 0
     - 0
     - 1,280.1
     - 842.7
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
   * - ``mw_comb``, with the phase order, 64 contexts and order queue
     - 309,155
     - 5
     - 0
     - 0
     - 350.7
     - 718.8
   * - ``mw_xbuf`` (81b930c)
     - 370,579
     - 384
     - 0
     - 0
     - 917.5
     - 204.0
   * - ``mw_xbuf`` (37a4229)
     - 371,344
     - 384
     - 0
     - 0
     - 943.4
     - 229.1
   * - ``mw_xbuf`` (593a145), load beats turned once per port
     - 364,882
     - 384
     - 0
     - 0
     - 912.2
     - 234.9
   * - ``mw_ybuf`` (37a4229)
     - 314,947
     - 207
     - 0
     - 0
     - 783.1
     - 30.1
   * - ``mw_ybuf`` (9490dca)
     - 329,909
     - 207
     - 0
     - 0
     - 844.3
     - 134.1
   * - ``mw_wr_mgr`` (37a4229)
     - 10,507
     - 0
     - 0
     - 0
     - 1,654.4
     - 698.3
   * - ``mw_wr_mgr``, with the W last flag reset (9490dca)
     - 10,490
     - 0
     - 0
     - 0
     - 1,626.0
     - 697.9
   * - ``mw_pwr`` (37a4229)
     - 467
     - 0
     - 0
     - 0
     - 2,112.3
     - 785.9
   * - ``mw_ecc_enc``, 64 bits (bc0ec56)
     - 138
     - 0
     - 0
     - 0
     - none
     - 704.8
   * - ``mw_ecc_enc``, 72 bits (bc0ec56)
     - 156
     - 0
     - 0
     - 0
     - none
     - 704.0
   * - ``mw_ecc_dec``, 64 bits (bc0ec56)
     - 431
     - 0
     - 0
     - 0
     - none
     - 338.7
   * - ``mw_ecc_dec``, 72 bits (bc0ec56)
     - 485
     - 0
     - 0
     - 0
     - none
     - 345.2
   * - ``mw_fp_add`` (37a4229)
     - 5,663
     - 0
     - 0
     - 0
     - 1,276.1
     - 1,537.8
   * - ``mw_fp_mul`` (37a4229)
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
   * - ``mw_cmd`` (37a4229)
     - clk
     - ``u_regs/lane_sel_reg[0]``
     - ``u_regs/u_cnt/view_busy_reg[31]``
     - 23
     - 1,263.2
   * - ``mw_cmd`` (37a4229)
     - input
     - ``s_apb_paddr[7]``
     - ``s_apb_prdata[15]``
     - 10
     - 507.9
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
   * - ``mw_fetch`` (9490dca)
     - clk
     - Unnamed flop in ``mw_fetch``
     - ``g_port[0].u_xld/room_reg[7]``
     - 24
     - 1,249.5
   * - ``mw_fetch`` (9490dca)
     - input
     - ``s_credit_valid``
     - ``g_port[0].g_lane[0].u_idx/credit_reg[36]``
     - 17
     - 462.8
   * - ``mw_fetch`` (9490dca)
     - output
     - ``job_prec``
     - ``m_val_valid[14]``
     - 8
     - 614.4
   * - ``mw_rd_mgr`` (37a4229)
     - clk
     - ``last_grant_reg[3]``
     - ``u_track`` word 0, bit 16
     - 16
     - 1,600.1
   * - ``mw_rd_mgr`` (37a4229)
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
   * - ``mw_xbuf`` (81b930c)
     - clk
     - ``g_replica[0].u_replica/g_lane[1].u_lane/queue_count_reg[3]``
     - ``g_replica[0].u_replica/g_lane[6].u_lane/queue_addr_reg[0][10]``
     - 32
     - 917.5
   * - ``mw_xbuf`` (81b930c)
     - input
     - ``abort``
     - ``g_replica[1].u_replica/g_lane[4].u_lane/queue_addr_reg[1][1]``
     - 33
     - 204.0
   * - ``mw_xbuf`` (81b930c)
     - output
     - ``s_xld_entry[16]``
     - ``s_xld_ready[4]``
     - 14
     - 297.2
   * - ``mw_xbuf`` (37a4229)
     - clk
     - ``g_replica[0].u_replica/g_lane[6].u_lane/queue_count_reg[2]``
     - ``g_replica[0].u_replica/g_lane[7].u_lane/queue_addr_reg[0][31]``
     - 32
     - 943.4
   * - ``mw_xbuf`` (37a4229)
     - input
     - ``abort``
     - ``g_replica[1].u_replica/g_lane[4].u_lane/queue_addr_reg[0][31]``
     - 31
     - 229.1
   * - ``mw_xbuf`` (37a4229)
     - output
     - ``s_xld_entry[15]``
     - ``s_xld_ready[6]``
     - 15
     - 262.0
   * - ``mw_xbuf`` (593a145)
     - clk
     - ``g_replica[1].u_replica/g_lane[6].u_lane/queue_count_reg[2]``
     - ``g_replica[1].u_replica/g_lane[7].u_lane/queue_addr_reg[1][11]``
     - 29
     - 912.2
   * - ``mw_xbuf`` (593a145)
     - input
     - ``abort``
     - ``g_replica[1].u_replica/g_lane[7].u_lane/queue_addr_reg[1][11]``
     - 30
     - 234.9
   * - ``mw_xbuf`` (593a145)
     - output
     - ``s_xld_entry[1]``
     - ``s_xld_ready[7]``
     - 16
     - 266.8
   * - ``mw_ybuf`` (37a4229)
     - clk
     - ``u_wb/u_desc_fifo`` count
     - ``u_wb/group_addr_reg[46]``
     - 31
     - 783.1
   * - ``mw_ybuf`` (37a4229)
     - input
     - ``job_beta[0]``
     - ``u_wb/group_addr_reg[46]``
     - 31
     - 30.1
   * - ``mw_ybuf`` (37a4229)
     - output
     - ``s_upd_valid[0]``
     - ``s_upd_ready[4]``
     - 18
     - 207.2
   * - ``mw_ybuf`` (9490dca)
     - clk
     - ``u_flags/mark_row_reg[224]``
     - ``u_flags/marked_row_reg[28]``
     - 32
     - 844.3
   * - ``mw_ybuf`` (9490dca)
     - input
     - ``job_beta[8]``
     - ``u_wb/group_addr_reg[47]``
     - 33
     - 134.1
   * - ``mw_ybuf`` (9490dca)
     - output
     - ``abort``
     - ``idle``
     - 12
     - 455.6
   * - ``mw_wr_mgr`` (37a4229)
     - clk
     - Unnamed flop in ``u_trk_fifo``
     - ``busy_cnt_q[0][5]``
     - 16
     - 1,654.4
   * - ``mw_wr_mgr`` (37a4229)
     - input
     - ``m_axi_wr_wready``
     - ``s_rec_ready``
     - 8
     - 698.3
   * - ``mw_wr_mgr`` (9490dca)
     - clk
     - ``u_trk_fifo/count[4]``
     - A word of ``u_trk_fifo``
     - 18
     - 1,626.0
   * - ``mw_wr_mgr`` (9490dca)
     - input
     - ``m_axi_wr_wready``
     - ``s_rec_ready``
     - 8
     - 697.9
   * - ``mw_seq`` (9490dca)
     - clk
     - ``start``
     - ``u_tbl/u_walk_tiles/walk_row_rem_reg[20]``
     - 25
     - 1,280.1
   * - ``mw_seq`` (9490dca)
     - input
     - ``m_lane_ready``
     - ``s_tbl_rsp_ready``
     - 2
     - 842.7
   * - ``mw_pwr`` (37a4229)
     - clk
     - ``shared_reg[15]``
     - ``g_unit[3].idle_count_reg[1]``
     - 5
     - 2,112.3
   * - ``mw_pwr`` (37a4229)
     - input
     - ``ecc_inject_bit1[0]``
     - ``unit_en[3]``
     - 5
     - 785.9
   * - ``mw_ecc_enc``, 64 bits (bc0ec56)
     - input
     - ``data[8]``
     - ``check[1]``
     - 6
     - 704.8
   * - ``mw_ecc_enc``, 72 bits (bc0ec56)
     - input
     - ``data[45]``
     - ``check[0]``
     - 6
     - 704.0
   * - ``mw_ecc_dec``, 64 bits (bc0ec56)
     - input
     - ``data[35]``
     - ``uncorrectable``
     - 14
     - 338.7
   * - ``mw_ecc_dec``, 72 bits (bc0ec56)
     - input
     - ``data[70]``
     - ``uncorrectable``
     - 14
     - 345.2

``mw_wr_mgr`` has grown from 2,740 to 10,507 cells since its last run, because
its tracking FIFO (``u_trk_fifo``, 7,914 cells) now keeps the 43-bit beat
address of every outstanding burst for the write error address. ``mw_comb``
has 345.1 ps of register slack, and its path from ``abort`` into the free
list's context numbers, which had 50.8 ps in the last run, is no longer its
worst port path. ``mw_lane`` gives the same figures as in its last run. The change to ``mw_ram_1r1w`` since then moved the macro table into
``mw_ram_macros.vh`` without changing the choice.

The tightest port path of the large build is that of ``mw_decode``, from the
structure window through 20 cells of window and pop logic to ``m_str_pop``
(45.0 ps with the paired replay). The next is that of ``mw_ybuf``, from
``job_beta[8]`` through 33 cells of the writeback into
``u_wb/group_addr_reg[47]`` (134.1 ps on commit 9490dca). The same path had
30.1 ps on commit 37a4229, 156.8 ps in the full run before, and it ran from
``job_prec`` with 50.0 ps in the run before that. At the top level
``job_beta`` and ``job_prec`` come from registers of ``mw_seq``
(``beta_reg`` and ``prec_reg``) rather than through the 750 ps input budget.

In ``mw_fetch`` the worst path through a stream's credit counter runs from
``s_credit_valid`` to ``g_port[0].g_lane[0].u_val/credit_reg[34]`` with
831.0 ps, and 629.5 ps after the area change, where it ends at
``g_port[7].g_lane[0].u_idx/credit_reg[36]``. Both figures were read from the
netlists of these runs with ``syn/sta.tcl`` and the pattern
``*/credit_reg*/D`` in ``MW_THROUGH``, outside the target. On commit 9490dca
it is the worst input path of the target, with 462.8 ps into
``g_port[0].g_lane[0].u_idx/credit_reg[36]``. Its first cell, the AND of
``s_credit_valid`` with the reset that forms the accepted credit, drives 183
inputs without a buffer and takes 371.9 ps of the path. The decoder and
credit paths are checked at the top level, where they join the logic of the
neighbouring unit (see Top level).

The ports of ``mw_fetch`` to the x buffer, the lanes and the decoder are
left untimed by the top-level run with black boxes. They were read from the
netlist of commit 9490dca with ``make -C syn sta UNIT=mw_fetch`` and the
``THROUGH`` patterns below, each of which gives the worst path through the
ports it names. Every one meets the clock. The data, entry and count outputs
to the x buffer come straight from the flops of the load FIFOs, and the
worst lane outputs start at ``job_prec``, which at the top level is a
register of ``mw_seq``.

.. list-table::
   :header-rows: 1

   * - ``THROUGH`` pattern
     - Start point
     - End point
     - Depth
     - Slack (ps)
   * - ``m_xld_ready*``
     - ``m_xld_ready[5]``
     - ``g_port[5].u_xld/room_reg[7]``
     - 11
     - 1,224.8
   * - ``m_xld_valid*``
     - ``abort``
     - ``m_xld_valid[5]``
     - 1
     - 930.3
   * - ``m_xld_data*``
     - ``g_port[0].u_xld/u_stage/m_data[0]``
     - ``m_xld_data[0]``
     - 0
     - 1,600.7
   * - ``m_xld_entry*``
     - ``g_port[0].u_xld/u_stage/m_data[256]``
     - ``m_xld_entry[0]``
     - 0
     - 1,600.7
   * - ``m_xld_count*``
     - ``g_port[0].u_xld/u_stage/m_data[271]``
     - ``m_xld_count[0]``
     - 0
     - 1,600.7
   * - ``m_val_ready*``
     - ``m_val_ready[1]``
     - ``g_port[0].g_lane[1].u_val/u_stage.room[6]``
     - 15
     - 1,042.9
   * - ``m_val_valid*``
     - ``job_prec``
     - ``m_val_valid[14]``
     - 8
     - 614.4
   * - ``m_val_data*``
     - ``job_prec``
     - ``m_val_data[105]``
     - 6
     - 660.0
   * - ``m_idx_ready*``
     - ``m_idx_ready[14]``
     - ``g_port[7].g_lane[0].u_idx/u_stage.room[4]``
     - 14
     - 1,174.4
   * - ``m_idx_valid*``
     - ``g_port[7].g_lane[0].u_idx/credit_reg[19]``
     - ``m_idx_valid[14]``
     - 7
     - 1,192.3
   * - ``m_idx_data*``
     - ``g_port[3].g_lane[1].u_idx/pos_reg[1]``
     - ``m_idx_data[113]``
     - 8
     - 1,299.6
   * - ``s_str_pop*``
     - ``s_str_pop[45]``
     - ``g_port[7].g_lane[1].u_str/u_stage/head0_reg[100]``
     - 11
     - 1,229.7
   * - ``m_str_count*``
     - ``g_port[7].g_lane[1].u_str/credit_reg[23]``
     - ``m_str_count[45]``
     - 12
     - 973.4
   * - ``m_str_data*``
     - ``g_port[1].g_lane[0].u_str/pos_reg[0]``
     - ``m_str_data[137]``
     - 9
     - 1,234.5

Some endpoints are unconstrained in these runs, and all of them are expected:
the first flop of the ``qreq_n`` synchronizer in ``mw_cmd``, and the flops and
outputs that follow the reset alone: ``bready_q`` in ``mw_wr_mgr``,
``run_reg`` in ``mw_xbuf`` and ``mw_ybuf``, ``m_axi_rd_rready`` of every
read port in ``mw_rd_mgr`` and ``mw_fetch``, and ``s_credit_ready`` and
``s_lane_ready`` of ``mw_fetch``, which are the reset itself.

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

``make synth UNIT=mw_ybuf BLACKBOXES="mw_fp_mul mw_fp_add"`` on commit
b6d474b missed the clock by 94.6 ps on the port path from ``s_upd_valid[0]``
to ``s_upd_ready[11]``, which ran through the whole update selection in one
cycle. Every update port now ends in a skid of two entries in
``mw_ybuf_upd``, and its ready is a register, gated only by ``run``,
``abort`` and the open term of the column tile, which is itself made from
registers (see the y buffer in the microarchitecture guide). The same target
meets 2,500 ps on commit a51a3d7.

.. list-table::
   :header-rows: 1

   * - Black-box run of ``mw_ybuf``
     - b6d474b
     - a51a3d7
   * - Cells outside the adders and multipliers
     - 63,941
     - 75,385
   * - Macros
     - 207
     - 207
   * - WNS (ps)
     - −94.6
     - 0
   * - TNS (ps)
     - −317.9
     - 0
   * - Register slack (ps)
     - 827.4
     - 845.8
   * - Input slack (ps)
     - Not recorded
     - 236.0 (``job_prec`` to ``u_wb.yreq_addr_reg[33]``, 29 cells)
   * - Output slack (ps)
     - −94.6 (``s_upd_valid[0]`` to ``s_upd_ready[11]``)
     - 735.1 (``abort`` to ``s_ytile_ready``, 5 cells)
   * - Worst path into ``s_upd_ready`` (ps)
     - −94.6
     - 768.4 (from ``abort``, 4 cells)

The skids add 11,444 cells, most of them the 2,320 flops of the skid entries
and their load multiplexers. The selection now starts at the front entries
of the skids, and the worst path from ``u_upd.front_held_reg`` has
1,295.9 ps of slack. The worst path from ``s_upd_valid`` ends in a skid
register with 1,342.9 ps. The last two figures and the path into
``s_upd_ready`` were read from the netlist of this run with OpenSTA, outside
the target.

The whole unit, with its adders and multipliers, was synthesized with ``make
synth UNIT=mw_ybuf`` on commit 9490dca, which also resets the bank port
select. The target took 36 minutes with a maximum resident size of 1.3 GB,
and it meets 2,500 ps with the figures in the tables above. The paths of the
update ports and of the bank port select were then read from its netlist
with ``make -C syn sta UNIT=mw_ybuf`` and the ``THROUGH`` patterns below,
and every one of them meets the clock.

.. list-table::
   :header-rows: 1

   * - ``THROUGH`` pattern
     - Start point
     - End point
     - Depth
     - Slack (ps)
   * - ``s_upd_ready*``
     - ``abort``
     - ``s_upd_ready[12]``
     - 4
     - 803.3
   * - ``u_upd/*port_ready_reg*/D``
     - ``abort``
     - ``u_upd/port_ready_reg[10]``
     - 7
     - 1,443.5
   * - ``s_upd_valid*``
     - ``s_upd_valid[0]``
     - ``u_upd/front_data_reg[63]``
     - 8
     - 1,328.2
   * - ``u_upd/*front_held_reg*/Q``
     - ``u_upd/front_held_reg[6]``
     - ``u_upd/take_row[169]``
     - 16
     - 1,604.0
   * - ``u_store/*cmd_port_reg*/D``
     - ``u_upd/age_valid_reg[0][16]``
     - ``u_store/g_bank[1].cmd_port_reg``
     - 8
     - 2,018.8
   * - ``u_store/*cmd_port_reg*/Q``
     - ``u_store/g_bank[6].cmd_port_reg``
     - Unnamed flop in ``u_store``
     - 3
     - 2,247.2

The worst path into ``s_upd_ready`` now starts at ``abort`` and passes the
final multiplexer only, as in the black-box run. The reset of
``cmd_port_reg`` is a synchronous clear ahead of its load enable, and both
the paths into the register and those out of it keep more than 2,000 ps.

Area of the stream fetch
------------------------

``mw_fetch`` is the largest unit. The table gives its cells by instance in the
large build, summed over the instances of each kind, before and after the
change below, and on commit 9490dca. Every column was measured with ``make
synth UNIT=mw_fetch``, the second in a separate ``BUILD`` folder. The counts
of the first two come from ``synth_stat.txt``. Those of the third were
counted as the leaf cells below each instance of the target's netlist, with a
script outside the make targets, and they add up to the total of
``synth_stat.txt``. The macros are counted among the cells of the instances
that hold them.

.. list-table::
   :header-rows: 1

   * - Instances
     - Count
     - Cells before
     - Cells after
     - Cells on 9490dca
   * - Structure streams (``u_str``) with their buffers
     - 16
     - 94,935
     - 93,537
     - 93,792
   * - Value streams (``u_val``) with their buffers
     - 16
     - 78,032
     - 58,766
     - 58,370
   * - Index streams (``u_idx``) with their buffers
     - 16
     - 76,096
     - 52,448
     - 52,862
   * - Stream RAM wrappers and macros
     - 48
     - 480
     - 480
     - 480
   * - Burst tracking FIFOs (``u_mgr/u_track``)
     - 8
     - 66,224
     - 66,224
     - 66,224
   * - Read managers (``u_mgr``), rest
     - 8
     - 16,335
     - 16,398
     - 15,862
   * - x load clients (``u_xld``) with their FIFOs
     - 8
     - 49,024
     - 49,009
     - 49,192
   * - y_old clients (``u_yold``) with their FIFOs
     - 8
     - 27,096
     - 27,096
     - 27,096
   * - Descriptor client (``u_dsc``)
     - 1
     - 5,455
     - 5,455
     - 5,455
   * - Table client (``u_tbl``)
     - 1
     - 4,147
     - 4,147
     - 4,147
   * - ``mw_fetch`` itself
     - 1
     - 11,228
     - 11,052
     - 11,119
   * - Total
     -  
     - 429,052
     - 384,612
     - 384,599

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

On commit 9490dca, which has the stream hold for the first x load, the same
target gives 384,599 cells and the same 349 macros. Each kind of instance
differs from the second column by at most 536 cells, and the cause of each
difference was not looked into. The worst register path has 1,249.5 ps of
slack and ends at the room counter of an x load client, the worst input path
462.8 ps on the credit path (see Results), and the worst output path
614.4 ps, from ``job_prec`` to ``m_val_valid[14]``. The target took
21 minutes with a maximum resident size of 1.7 GB.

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

``mw_xbuf`` had 364,833 cells and 384 macros in ``make synth UNIT=mw_xbuf``
on the RTL before the slice ports of the x banks. Its STA was stopped before
it reported, so that run gave no timing. The table gives its cells by
instance, summed over the instances of each kind. The macros are counted
among the cells of the instances that hold them.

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

On commit 81b930c, with the slice ports, the same target gives 370,579
cells and 384 macros, and every path meets 2,500 ps (see Results). On commit
37a4229, which adds the second load waiting behind the running one, it gives
371,344 cells and 384 macros, and every path meets 2,500 ps. The 16 lanes
then have 205,335 cells (12,751 to 12,899 each), the two replicas without
their lanes 123,731 and ``mw_xbuf`` itself 42,278. Yosys took 45 minutes on
a machine with a load average near 20. The 16
lanes have 205,438 cells, the two replicas without their lanes 123,735
(118,349 before, decoders and RAM wrappers included) and ``mw_xbuf`` itself
41,406, so the slice ports cost about 5,400 cells in the replicas. Yosys
took 1 hour 31 minutes, of which 26 minutes were its own CPU time, on a
machine with a load average near 40.

Each lane has 12,731 to 12,881 cells and 1,341 flops, of which 1,024 are its
16-entry reorder buffer. Every reorder buffer entry can be written from either
of the lane's two read candidates, each of which selects one of the 16 bank
words, and the buffer is read at its head. The 16 reorder buffers of a replica
hold 16,384 bits in flops, but each is written twice per cycle by its own lane,
so they cannot share one RAM wrapper.

The x load path is being changed, and these runs did not change the x buffer.

The load beat mapping in ``mw_xbuf`` itself was then cut. Before the cut,
every pair of load port and bank chose the bank's word from the beat twice,
as one of four 64-bit words for binary64 and one of eight 32-bit words for
binary32, and then picked one by the precision. Now every port turns its beat
once by its start entry, in steps of one 32-bit position for binary32 and of
two for binary64, and arranges the turned beat into eight words of the job
precision. Bank ``i`` takes word ``i`` mod 8 of every port, so a pair needs
no choice of its own. On commit 593a145 ``make synth UNIT=mw_xbuf`` gives
364,882 cells and 384 macros, 6,462 cells fewer than on 37a4229, and every
path meets 2,500 ps. The target took 1 hour 28 minutes on a machine with a
load average near 20. The table gives the cells by instance from the flow's
``synth_stat`` report of that run, summed over the instances of each kind.

.. list-table::
   :header-rows: 1

   * - Instances
     - Count
     - Cells on 37a4229
     - Cells on 593a145
     - Flops on 593a145
   * - Lane queues and reorder buffers (``u_replica/g_lane[*].u_lane``)
     - 16
     - 205,335
     - 206,609
     - 21,456
   * - Replica logic (``u_replica`` itself)
     - 2
     - 123,731 with the decoders and RAM wrappers
     - 108,950
     - 14,496
   * - SECDED decoders (``g_bank[*].u_dec``)
     - 32
     -  
     - 13,504
     - 0
   * - Bank RAM wrappers with their ``fakeram7_256x32`` macros
     - 128
     -  
     - 768
     - 0
   * - Load beat mapping and load state (``mw_xbuf`` itself)
     - 1
     - 42,278
     - 35,051
     - 155
   * - Total
     -  
     - 371,344
     - 364,882
     - 36,107

``mw_xbuf`` itself lost 7,227 cells, close to the 8,000 that a count of
multiplexers had estimated for a narrower choice per pair. The lanes and
replicas, whose RTL did not change, differ by 765 cells between the two runs.
The register slack is 912.2 ps (943.4 ps on 37a4229), on a path inside the lane
queues from ``g_replica[1].u_replica/g_lane[6].u_lane/queue_count_reg[2]`` to
``g_replica[1].u_replica/g_lane[7].u_lane/queue_addr_reg[1][11]``, which the
cut does not touch. The input slack is 234.9 ps (229.1 ps) from ``abort`` to
the same register, and the output slack 266.8 ps (262.0 ps) from
``s_xld_entry[1]`` to ``s_xld_ready[7]``.

One more change would reduce the x buffer, and it is not made here. Both
replicas receive the same load words, and each keeps its own two-entry load
FIFO of 90 bits per bank (5,760 flops in all) because the replicas write
their banks in different cycles. One FIFO per bank with a read pointer per
replica, which frees an entry when both replicas have written it, would save
2,880 of those flops at the same write rate. Its encoder still has to follow
each replica's head, so the 32 encoders stay.

Area of the y buffer
--------------------

``mw_ybuf`` has 319,774 cells and 209 macros in ``make synth UNIT=mw_ybuf``
on the RTL before the changes below, with 972.2 ps of register slack. On
commit 37a4229, which has the changes below, the abort path change and the
tree that finds a mark's highest row, the same target gives 314,947 cells and
207 macros, and every path meets 2,500 ps (see Results). Yosys took 1 hour 26
minutes on a machine with a load average between 26 and 43. The table gives
the cells by instance of both runs and of the run on commit 9490dca, whose
column comes from the breakdown that the target prints, with the rows that
the breakdown leaves out taken as differences. ``mw_ybuf_bank`` and
``mw_ram_stack`` are flattened into ``u_store`` by synthesis, and the macros
are counted among the cells of the instances that hold them.

.. list-table::
   :header-rows: 1

   * - Instances
     - Count
     - Cells before
     - Cells on 37a4229
     - Cells on 9490dca
   * - Writeback multipliers (``u_wb/g_row[*].u_mul_alpha``, ``u_mul_beta``)
     - 8
     - 216,936
     - 215,794
     - 219,786
   * - Writeback adders (``u_wb/g_row[*].u_add``)
     - 4
     - 23,393
     - 22,830
     - 23,408
   * - Update adders (``g_add[*].u_add``, in ``u_upd`` on 37a4229)
     - 2
     - 11,273
     - 11,414
     - 11,929
   * - Banks, commands and SECDED (``u_store``), with 192 macros
     - 1
     - 22,183
     - 22,164
     - 22,171
   * - Burst descriptor FIFO (``u_wb/u_desc_fifo``)
     - 1
     - 9,383
     - 9,383
     - 9,383
   * - y_old FIFO (``u_wb/u_yold_fifo``), with 10 macros before and 8 after
     - 1
     - 4,084
     - 3,662
     - 3,662
   * - Staging FIFO (``u_wb/u_stage_fifo``), with 7 macros
     - 1
     - 3,741
     - 3,741
     - 3,741
   * - ``u_wb``, rest
     - 1
     - 11,082
     - 7,322
     - 7,350
   * - Row progress (``u_flags``)
     - 1
     - 6,393
     - 7,177
     - 7,265
   * - Update path and row tile state (``mw_ybuf`` itself, and ``u_upd``
       without its adders on 37a4229)
     - 1
     - 11,306
     - 11,460
     - 21,214
   * - Total
     -  
     - 319,774
     - 314,947
     - 329,909

On 37a4229 the update path outside its adders (``u_upd``) has 9,467 cells
and ``mw_ybuf`` itself 1,993. Without the multipliers the y buffer has
99,153 cells, against 102,838 before. The row progress has grown by 784
cells with the tree that finds a mark's highest row.

On commit 9490dca, which has the turn of the update slots, the port skids
and the reset of the bank port select, the same target gives 329,909 cells
and 207 macros (third column). The update path outside its adders has grown
from 9,467 to 19,190 cells with the skids, and ``mw_ybuf`` itself has 2,024.
The multipliers and adders have 5,085 cells more than on 37a4229, although
their RTL has not changed since then, and the cause was not looked into.
Without the multipliers the y buffer has 110,123 cells.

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
has about 315,800 cells after the changes, 4,000 fewer. The full run on
commit 37a4229 gives 314,947.

In both flattened runs the combinational port path from ``abort`` through
the update selection to ``s_upd_ready`` misses the 950 ps that the port
delays leave it. In the full run before the changes, the worst port path of
the same logic (``s_upd_valid[5]`` to ``s_upd_ready[9]``) had 221.4 ps of
slack. ``abort`` entered the selection through the open term of the column
tile, ahead of the lane picks, the room check and the comparison of the two
picks. Two changes in ``mw_ybuf`` and ``mw_ybuf_upd`` take it out, and the
ports behave as before in every cycle:

* The open term no longer includes ``abort``. While ``abort`` is high the
  last multiplexer forces ``s_upd_ready`` high, and every register that the
  selection loads (the queue counts, the rotation pointer, the ended lanes
  and the taken rows) is cleared by ``abort``, so the picks of that cycle
  are dropped.
* ``take`` no longer waits for the check that the last pick differs from the
  first. A single wanted lane is both picks, so taking both gives the same
  ready. The check still guards the push into the second queue.

``make test-ybuf``, ``make test-top-small`` and ``make test-top-large`` pass
with the change. In the full run on commit 37a4229 the worst output path runs
from ``s_upd_valid[0]`` to ``s_upd_ready[4]`` with 207.2 ps, so the path from
``abort`` to ``s_upd_ready``, which belongs to the same group, has at least
that much. The new ``mw_ybuf_upd`` was also compared with the old one
with Yosys's ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` for the
parameters of both builds, outside any make target, and the two are
equivalent.

The burst descriptor FIFO keeps the five low address bits of every burst,
which are always zero, and could drop them (about 160 flops). This was not
done.

Top level
---------

Large build with black boxes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The large build's top level was synthesized from the RTL of commit 9490dca,
and before that of commit 182533b, with its five largest kinds of unit left as
black boxes::

    make synth UNIT=mw_spmv_top BUILD_KIND=large \
      BLACKBOXES="mw_xbuf mw_ybuf mw_comb mw_lane mw_racc" \
      THROUGH="u_fetch/s_credit_valid u_decode/m_str_pop*"

On 182533b Yosys took 1 hour 15 minutes on a machine with a load average
near 20, and on 9490dca the whole target took 51 minutes and at most 2.3 GB.
Both times the target failed after timing, because the flattened netlist has
no pin or net named ``u_fetch/s_credit_valid`` or ``u_decode/m_str_pop*``.
Every other summary line was printed and meets 2,500 ps. Each netlist was then
timed again, the first with the scripts of commit e0943e0, which adds
``BETWEEN``::

    make -C syn sta UNIT=mw_spmv_top BUILD_KIND=large \
      THROUGH="u_fetch.*credit_reg*/D u_fetch.*u_str.u_stage.*head*/D" \
      BETWEEN="u_seq:u_fetch u_decode:u_fetch u_fetch:u_decode u_fetch:u_fetch"

That run passes on both netlists, and its figures are given below next to
those of the run on commit 651117b. The RTL of 9490dca adds the y buffer's
port skids and the x load beat turn inside the black boxes, and the resets of
the job mode in ``mw_seq`` and of the W last flag in ``mw_wr_mgr``, which this
netlist times. The netlist holds ``mw_cmd`` with ``mw_pwr``, ``mw_seq``,
``mw_fetch`` with its eight read managers, ``mw_decode``, ``mw_wr_mgr`` and
the 22 unit clock gates, so every path among them and to the ports is timed.
That covers the unit enables into the gates, the APB and Q-channel paths, the
fetch credit path from the sequencer and the decoder's structure pop, which
runs from the heads of the structure streams through the decoder and back
into the fetch.

.. list-table::
   :header-rows: 1

   * - Figure
     - 9490dca
     - 182533b
     - 651117b
   * - Cells (35 of them black boxes)
     - 543,113
     - 547,183
     - 526,712
   * - Macros
     - 355
     - 355
     - 355
   * - WNS, TNS (ps)
     - 0, 0
     - 0, 0
     - 0, 0
   * - Worst register path
     - 709.3 ps, ``u_cmd.u_regs.u_cnt.rd_beats_reg[6]`` to
       ``u_cmd.u_regs.u_cnt.rd_count_reg[58]``, 31 cells
     - 783.0 ps, ``u_seq.state_reg[2]`` to
       ``u_fetch.g_port[3].g_lane[0].u_idx.credit_reg[38]``, 31 cells
     - 793.9 ps, ``u_decode.rec_popped_reg[25]`` to
       ``u_decode.u_scan.g_level[0].sum_reg[225]``, 33 cells
   * - Worst input path
     - 492.6 ps, ``s_apb_paddr[2]`` to ``s_apb_prdata[13]``, 10 cells
     - 448.5 ps, ``s_apb_paddr[6]`` to ``s_apb_pslverr``, 10 cells
     - 404.0 ps, ``s_apb_paddr[10]`` to ``s_apb_pslverr``, 11 cells
   * - Worst output path
     - 349.7 ps, ``u_cmd.u_regs.lane_sel_reg[1]`` to ``s_apb_prdata[1]``, 24
       cells
     - 448.5 ps, the same path
     - 329.6 ps, ``u_cmd.u_regs.lane_sel_reg[1]`` to ``s_apb_prdata[1]``, 26
       cells
   * - Clock gating checks (22 gates, none unconstrained)
     - 883.4 ps (the fetch) to 1,643.2 ps (the decoder)
     - 896.4 ps (the fetch) to 1,857.5 ps (the decoder)
     - 891.9 ps (the fetch) to 1,948.2 ps (the decoder)
   * - Fetch credit (``u_fetch.*credit_reg*/D``)
     - 729.7 ps, ``u_seq.state_reg[2]`` to
       ``u_fetch.g_port[4].g_lane[1].u_idx.credit_reg[37]``, 37 cells
     - 783.0 ps, the worst register path
     - 796.1 ps, ``u_seq.state_reg[1]`` to
       ``u_fetch.g_port[6].g_lane[1].u_idx.credit_reg[38]``
   * - Into the structure stream heads (``u_fetch.*u_str.u_stage.*head*/D``)
     - 765.7 ps, ``u_fetch.g_port[1].g_lane[0].u_str.pos_reg[1]`` to
       ``u_fetch.g_port[7].g_lane[1].u_str.u_stage.g_two_regs.head1_reg[100]``,
       38 cells
     - 820.5 ps, ``u_fetch.g_port[1].g_lane[1].u_str.pos_reg[1]`` to
       ``u_fetch.g_port[7].g_lane[1].u_str.u_stage.g_two_regs.head1_reg[100]``,
       35 cells
     - 840.4 ps, ``u_fetch.g_port[4].g_lane[1].u_str.pos_reg[1]`` to
       ``u_fetch.g_port[7].g_lane[1].u_str.u_stage.head0_reg[100]``
   * - ``u_seq`` to ``u_fetch``
     - 729.7 ps, the fetch credit path
     - 783.0 ps, the fetch credit path
     - not run
   * - ``u_decode`` to ``u_fetch``
     - 910.8 ps, ``u_decode.g_front[10].left[9]`` to
       ``u_fetch.g_port[7].g_lane[1].u_str.u_stage.head0_reg[100]``, 33 cells
     - 899.2 ps, ``u_decode.g_front[6].left[5]`` to
       ``u_fetch.g_port[4].g_lane[0].u_str.u_stage.g_two_regs.head1_reg[100]``,
       32 cells
     - not run
   * - ``u_fetch`` to ``u_decode``
     - 734.4 ps, ``u_fetch.g_port[1].g_lane[0].u_str.pos_reg[1]`` to
       ``u_decode.g_front[14].left[17]``, 35 cells
     - 823.1 ps, ``u_fetch.g_port[0].g_lane[0].u_str.credit_reg[38]`` to
       ``u_decode.g_front[13].left[15]``, 29 cells
     - not run
   * - ``u_fetch`` to ``u_fetch``
     - 765.7 ps, the path into the structure stream heads
     - 820.5 ps, the path into the structure stream heads
     - not run

The slack of the gates ranges from the fetch, whose wake term ORs the
sequencer's abort, every ``rvalid`` and every structure pop, to the decoder.
The worst gating check runs from a structure stream's position register
(``u_fetch.g_port[0].g_lane[0].u_str.pos_reg[0]`` on 9490dca,
``u_fetch.g_port[1].g_lane[1].u_str.pos_reg[1]`` on 182533b) to the enable of
the fetch's gate (``g_gate[0]``).

The worst path between two flops of ``u_fetch`` starts and ends in structure
streams of different ports. In the RTL a stream's position register reaches
another stream only through its count to the decoder and the pop that comes
back, or through the fetch's own request logic. The flattened netlist names
no cell of that path, so this run cannot tell which, and it does not give the
fetch's own cell count either. It does time ``mw_fetch`` as a whole on this
RTL, apart from its ports to the black boxes, and every path inside it meets
2,500 ps.

Paths into and out of a black box are not timed in this run. They are the
port paths of the unit runs, with 750 ps on each side. The same 63 endpoints
as on 651117b are unconstrained. The eight ``m_axi_rd_rready`` outputs,
``bready_q`` in ``mw_wr_mgr`` and the first flop of the ``qreq_n``
synchronizer follow the reset or an asynchronous input. The counter inputs of
``mw_cmd`` (``class_reg``, ``corr_sum_reg`` and ``uncorr_sum_reg``),
``lanes_idle_reg`` in ``mw_pwr``, ``xld_first_reg`` in ``mw_fetch`` and
``fire_count_reg`` in ``mw_seq`` are fed by the lanes and the buffers, which
are black boxes here.

Small build, whole
~~~~~~~~~~~~~~~~~~

The small build is synthesized whole, with no black boxes::

    make synth UNIT=mw_spmv_top BUILD_KIND=small \
      THROUGH="u_fetch/s_credit_valid u_decode/m_str_pop*"

It was last run on commit d8841a7, whose RTL is that of the release
(dde1fb5). That RTL resets every register that the control logic reads
before a job loads it, in every unit. The run was the first with shared
modules (see Running synthesis), so its netlist holds 65 modules and maps
``mw_fp_mul`` once for the four lanes and the four writeback multipliers of
the y buffer. Yosys took 1 hour 4 minutes with a peak of 0.81 GB and the
whole target 1 hour 11 minutes, with a peak of 3.3 GB in OpenSTA, on two
cores of a machine with a load average between 20 and 33. The earlier runs
were on commits 9490dca, whose RTL is that of af5c871 with the y buffer's
port skids, the x load beat turn and the resets of the job mode, the W last
flag and the y bank port select, and on 37a4229 and 651117b, each module
mapped per instance. On 9490dca Yosys took 1 hour 8 minutes with a peak of
2.0 GB and the whole target 1 hour 11 minutes. On 37a4229 Yosys took 2 hours
34 minutes with a load average between 20 and 43 (2 hours 7 minutes on
651117b). Most of the time goes to ABC, which maps the modules one after
another, and a multiplier takes about 10 minutes of it on a loaded machine.
Every path meets 2,500 ps in all four runs.

.. list-table::
   :header-rows: 1

   * - Figure
     - d8841a7
     - 9490dca
     - 37a4229
   * - Cells
     - 927,528
     - 927,312
     - 923,582
   * - Macros
     - 208
     - 208
     - 208
   * - WNS, TNS (ps)
     - 0, 0
     - 0, 0
     - 0, 0
   * - Worst register path
     - 413.8 ps, ``u_seq/state_reg[2]`` to
       ``u_ybuf/u_wb/group_addr_reg[47]``, 29 cells
     - 385.4 ps, ``u_seq/state_reg[2]`` to
       ``u_xbuf/g_replica[0].u_replica/g_lane[1].u_lane/queue_addr_reg[1][1]``,
       30 cells
     - 355.1 ps, ``u_seq/state_reg[2]`` to
       ``u_xbuf/g_replica[0].u_replica/g_lane[2].u_lane/queue_addr_reg[1][1]``,
       30 cells
   * - Worst port path
     - 453.6 ps, ``s_apb_paddr[2]`` to ``s_apb_prdata[2]``, 11 cells
     - 492.0 ps, ``s_apb_paddr[7]`` to ``s_apb_prdata[11]``, 9 cells
     - The same
   * - Worst clock gating check (10 gates, none unconstrained)
     - 673.5 ps, ``u_seq/state_reg[2]`` to the enable of the fetch's gate
     - 761.5 ps, the same path
     - 735.8 ps, the same path
   * - Fetch credit
     - 495.7 ps, ``u_seq/state_reg[2]`` through ``u_fetch/s_credit_valid``
       to ``u_fetch/g_port[0].g_lane[0].u_val/credit_reg[33]``
     - 612.6 ps, ``u_seq/state_reg[2]`` through ``u_fetch/s_credit_valid``
       to ``u_fetch/g_port[1].g_lane[1].u_str/credit_reg[39]``
     - 587.5 ps, the same path
   * - Structure pop
     - 579.5 ps, the same path
     - 748.9 ps, ``u_seq/state_reg[2]`` through ``u_decode/m_str_pop`` to
       ``u_fetch/g_port[0].g_lane[0].u_str/u_stage/g_two_regs.head1_reg[105]``
     - 722.3 ps, the same path

Every worst path in the table that starts in a flop starts at the
sequencer's job state. On 9490dca its buffered copy drove 241 loads before
placement and took 474.5 ps of each path. The clock gating checks of the
unit gates are as follows, against 735.8 ps (the fetch) to 1,415.9 ps (the
decoder) on 37a4229.

.. list-table::
   :header-rows: 1

   * - Gate
     - Slack on d8841a7 (ps)
     - Slack on 9490dca (ps)
   * - Fetch (``g_gate[0]``)
     - 673.5
     - 761.5
   * - Decoder (``g_gate[1]``)
     - 1,350.3
     - 1,440.8
   * - Combiner (``g_gate[2]``)
     - 1,209.5
     - 1,230.9
   * - x buffer (``g_gate[3]``)
     - 1,065.4
     - 1,131.9
   * - y buffer (``g_gate[4]``)
     - 958.4
     - 1,068.1
   * - Write manager (``g_gate[5]``)
     - 1,067.1
     - 1,142.0
   * - Lanes 0 to 3 (``g_gate[6]`` to ``g_gate[9]``)
     - 1,287.4, 1,241.9, 1,284.4 and 1,284.7
     - 1,234.8, 1,196.1, 1,195.6 and 1,225.6

The fetch's gate has the least slack because its wake term ORs the
sequencer's abort, every ``rvalid`` and every structure pop. In both runs
the only unconstrained endpoints are the two ``m_axi_rd_rready`` outputs,
``run_reg`` in both buffers, ``bready_q`` in ``mw_wr_mgr`` and the first
flop of the ``qreq_n`` synchronizer, which follow the reset or an
asynchronous input.

The flops that commit af5c871 puts under reset were timed on the netlist of
9490dca with ``THROUGH`` set to their pins::

    make -C syn sta UNIT=mw_spmv_top BUILD_KIND=small \
      THROUGH="u_seq/job_id*/D u_seq/job_id*/Q u_seq/job_prec*/D \
      u_seq/job_prec*/Q u_seq/job_fmt*/D u_seq/job_fmt*/Q \
      u_wr_mgr/m_axi_wr_wlast*/D u_wr_mgr/m_axi_wr_wlast*/Q"

The target writes over the ``sta.rpt`` of the synthesis run. Every path
into and out of these flops meets the clock. The y bank port select has no
flop in the small build, because its single update port makes the select a
constant.

.. list-table::
   :header-rows: 1

   * - Register (flop in the netlist)
     - Worst path in
     - Worst path out
   * - ``id_reg`` in ``mw_seq`` (``u_seq/job_id[1:0]``)
     - 2,079.8 ps, from ``u_cmd/job_valid_reg``
     - 2,094.7 ps, to ``u_wr_mgr/busy_cnt_q[0][3]``
   * - ``prec_reg`` in ``mw_seq`` (``u_seq/job_prec``)
     - 2,078.9 ps, from ``u_cmd/job_valid_reg``
     - 860.6 ps, to ``u_ybuf/u_wb/group_addr_reg[47]``
   * - ``fmt_reg`` in ``mw_seq`` (``u_seq/job_fmt``)
     - 2,079.6 ps, from ``u_cmd/job_valid_reg``
     - 1,795.9 ps, to the value count of ``u_comb/g_lane[0].u_lane``
   * - ``w_last_q`` in ``mw_wr_mgr`` (``u_wr_mgr/m_axi_wr_wlast``)
     - 1,115.3 ps, from ``u_seq/state_reg[2]``
     - 1,600.7 ps, to the ``m_axi_wr_wlast`` output

The cells of the largest instances are given below. In every run synthesis
dissolved the row accumulators into the top level, apart from their
``u_ctx``, ``u_pool`` and ``u_rob`` and their adders, so the breakdown gives
no total for them. On d8841a7 the instances of one module have the same
count, because they share its mapping.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells on d8841a7
     - Cells on 9490dca
     - Cells on 37a4229
   * - ``u_ybuf``
     - 164,432 (``u_wb`` 141,216, ``u_upd`` 11,833)
     - 163,423 (``u_wb`` 140,635, ``u_upd`` 11,619)
     - 160,563 (``u_wb`` 140,635)
   * - ``u_fetch``
     - 108,419
     - 110,538
     - 110,538
   * - ``u_xbuf``
     - 77,005 (``g_replica[0].u_replica`` 69,199)
     - 76,887 (``g_replica[0].u_replica`` 69,343)
     - 78,405 (``g_replica[0].u_replica`` 69,328)
   * - ``u_comb``
     - 62,522
     - 62,004
     - 62,062
   * - ``g_lane[0..3].u_racc``, each
     - ``u_pool`` 20,180, ``u_rob`` 19,654
     - ``u_pool`` 20,057 to 20,517, ``u_rob`` 19,665 to 19,677
     - ``u_pool`` 19,367 to 20,174, ``u_rob`` 19,665 to 19,677
   * - ``g_lane[0..3].u_lane``, each
     - 46,401 (``u_mul`` 27,035)
     - 46,257 to 46,615 (``u_mul`` 26,929 to 27,264)
     - 46,257 to 46,280 (``u_mul`` 26,929)
   * - ``u_seq``
     - 31,541
     - 31,584
     - 31,566
   * - ``u_decode``
     - 30,881
     - 30,408
     - 30,408
   * - ``u_cmd``
     - 20,968
     - 21,193
     - 21,193
   * - ``u_wr_mgr``
     - 10,497
     - 10,497
     - 10,492

On 651117b the same target gave 934,527 cells, 207 macros, 455.8 ps of
register slack and 475.9 ps of port slack.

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
delays of the table above. The LEF and Liberty views of the fakeram7 and
fakeregfile macros are read as additional views, and the fakeram GDS may be
empty. Every macro has a halo of 2 um, and the platform's power grid connects
its supply pins on M4 to the M5 stripes that cross it. A unit with macros
(``mw_ybuf_bank``, ``mw_xbuf_bank`` and ``mw_xbuf_replica``) is placed at
30% core utilization, and any other unit at 40%.

The flow's macro placer places the macros of every unit but the two buffer
banks. In the y buffer bank it packed the 24 macros against the core edge
with their clock pins towards the edge, and detailed placement after clock
tree synthesis then failed, because the halos left no row within reach of two
clock buffers. The macros of ``mw_ybuf_bank`` and of ``mw_xbuf_bank``, which
is built the same way of slices of one macro kind with a few flops, are
therefore placed by ``syn/pnr_macros.tcl``, which the flow reads as its
``MACRO_PLACEMENT_TCL``.
In name order each column of the array holds one slice and each row one
word. The columns are paired, and the left column of a pair is mirrored, so
that the pins of both face a 14 um channel between them that holds the read
mux, the SECDED decoder and the clock buffers. Pairs and rows are two halos
apart, and the array is centred on the core. The flow's macro placer then
finds every macro fixed and leaves them in place.

The banks declare none of the build parameters that ``syn/config.mk``
passes to the top, and their defaults are the large build's depths. The
config therefore passes ``ROWS`` to a bank that is the top of a run, the
tile's entries over the banks of its buffer, so that each build's bank is
built as its buffer builds it:

.. list-table::
   :header-rows: 1

   * - Bank
     - Large build
     - Small build
   * - ``mw_ybuf_bank`` (80-bit word, 8-bit tag)
     - 2,048 rows, 24 ``fakeram7_256x32``
     - 1,024 rows, 12 ``fakeram7_256x32``
   * - ``mw_xbuf_bank`` (72-bit word)
     - 1,024 rows, 12 ``fakeram7_256x32``
     - 512 rows, 6 ``fakeram7_256x32``

Both banks are made of slices of 256 rows, one sleep input each. The work
folder names the build, so ``make pnr UNIT=mw_ybuf_bank BUILD_KIND=small``
runs in ``$(BUILD)/pnr-small-mw_ybuf_bank`` beside the large build's bank.
The x buffer bank holds the SECDED code words (64 data and 8 check bits) but
not the encoder and decoder, which sit in ``mw_xbuf_replica``. The y buffer
bank holds its decoder.

The flow runs as it ships, from ``syn/config.mk``, the SDC, the macro
placement above and the hook below, and no flow procedure is replaced. Hold
repair after clock tree synthesis and global routing keeps the flow's default
budget of 20% of the instances. It is enough for a unit of logic because the
minimum port delays of a unit are taken from its own clock tree (see
Constraints), so only the paths that are shorter than a flop's hold time and
the 50 ps uncertainty need buffers. ``HOLD_SLACK_MARGIN`` is 10 ps in layout,
so that the repair leaves every path 10 ps clear of the hold check and the
small shift of routing and extraction cannot take it below zero (see Layout
results).

The margin is 30 ps in the large build's y buffer bank and 20 ps in the x
buffer bank and the small build's y buffer bank. The write data and row ports
of a bank drive the macro pins directly, and the macros ask for 50 ps of hold
time, so close to 500 macro pins start short of the hold check when the bank
is laid out alone, the worst by about 110 ps. In the smaller banks most
instances are tap cells, and at a 30 ps margin the repair reached the flow's
limit of buffers before every pin was clear.

The flow's reports and metrics give the worst slack and the TNS merged over
the corners, and the power of each corner. After the finishing step the flow
therefore runs ``syn/pnr_corners.tcl``, which writes the worst setup and hold
slack and the TNS of each corner to ``reports/asap7/<unit>/base/6_corners.rpt``
and the five worst setup and hold paths of each corner to
``6_corner_paths.rpt`` in the same folder. The same hook runs OpenROAD's
``check_power_grid`` on ``VDD`` and ``VSS``, which fails when a grid shape or
the supply pin of any instance, macros included, is not connected to the
grid, and records the outcome in ``6_corners.rpt``. ``syn/pnr_report.py``
then reads ``6_corners.rpt``, the flow's metrics of the routing and finishing
steps and the power section of the finishing report, and prints the summary
below. It fails when a report or a section is missing, when a line does not
parse, when detailed routing leaves a DRC violation, when any slack is
negative and when an instance is off either grid.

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
   * - ``power_grid <net>``
     - ``connected`` when every shape and every instance's supply pin is on
       the grid of the net, else ``unconnected``

Layout results
~~~~~~~~~~~~~~

``make pnr UNIT=mw_fp_add`` on commit 093b6cd routed with no DRC violation
and no negative slack at either corner, so the target passes.
``syn/pnr_report.py`` read the finished run. Hold repair after clock tree
synthesis found 528 endpoints within the 10 ps margin, the worst 18.6 ps
short, and inserted 874 buffers. Global routing found none.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Worst setup slack (ps)
     - 1,135.6
     - 1,567.3
   * - Worst hold slack (ps)
     - 57.1
     - 7.7
   * - Total negative slack, setup and hold (ps)
     - 0, 0
     - 0, 0
   * - Power (mW)
     - 1.78
     - 2.86

The routed design has 6,766 cells and no macro, in a core of 1,804 um² with
808.8 um² of cells (44.8% utilization).

The run before it, with the same port delays but hold repaired to zero
(no ``HOLD_SLACK_MARGIN``), inserted 243 hold buffers and missed hold at the
fast corner by 0.8 ps, with every other figure met (setup 1,137.1 ps and
1,567.0 ps, slow-corner hold 38.7 ps, 6,135 cells). Its one failing path runs
from bit 2 of ``out_data_reg`` through its own enable mux (an inverter and
an ``OAI22x1``) back to its D input, which holds the value while
``norm_valid_reg`` is low. At the fast corner the clock-to-Q and the mux
take 58.7 ps, and the check needs 59.5 ps, made of the 50 ps clock
uncertainty and 9.5 ps of hold time. Hold repair had left this endpoint at
+0.007 ps, and routing and extraction moved it to -0.8 ps, which the margin
now covers. The first run of the adder, with the minimum port delays taken
from the ideal clock edge, had needed 1,290 hold buffers and a budget of 60%
of the instances.

``make pnr UNIT=mw_fp_add`` was run again on commit a9d1c6a, with the power
grid check, and gave every figure of the table above again: the same hold
repair, 0 DRC violations, the same slack and power at both corners, 6,766
cells and 44.8% utilization. Every instance is on the ``VDD`` and ``VSS``
grids.

``make pnr UNIT=mw_fp_mul`` on commit 182533b routed with no DRC violation
and no negative slack at either corner, so the target passes. Hold repair
after clock tree synthesis found 639 endpoints within the 10 ps margin and
inserted 868 buffers, and the repair after global routing inserted 11 more.
Detailed routing left 5,343, 626, 401 and 3 violations after its first four
iterations and none after the fifth. It took 1 hour 57 minutes of the
2 hours 32 minutes of the run, on three cores of a machine with a load
average between 8 and 27.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Worst setup slack (ps)
     - 546.3
     - 1,504.1
   * - Worst hold slack (ps)
     - 42.9
     - 6.9
   * - Total negative slack, setup and hold (ps)
     - 0, 0
     - 0, 0
   * - Power (mW)
     - 8.0
     - 13.1

The routed multiplier has 27,555 cells and no macro, in a core of 8,055 um²
with 3,304 um² of cells (41.0% utilization). Every instance is on the
``VDD`` and ``VSS`` grids. ``make gate UNIT=mw_fp_mul`` ran its routed
netlist in Icarus from unknown flops: ``out_valid`` was known and low after
4 reset cycles, and 848 of 848 SoftFloat vectors matched at 6 cycles.

``make pnr UNIT=mw_ybuf_bank`` (large build) has been run four times. The
first run, with the macros placed by the flow, stopped in clock tree
synthesis with two clock buffers that detailed placement could not legalize
(see Layout). The second, on commit a9d1c6a with ``syn/pnr_macros.tcl``,
placed the 24 macros in three rows of eight columns and was stopped at 20% of
the first detailed routing iteration when the machine ran out of memory.

The third run, on commit 182533b with the same settings, routed every net
with no DRC violation (648, 48, 28, 11, 11 and 0 violations after the six
iterations) but missed hold at the fast corner, so the target fails. Hold
repair found 557 endpoints within the 10 ps margin after clock tree synthesis
and inserted 763 buffers, and 40 after global routing, with 23 more buffers.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Worst setup slack (ps)
     - 924.4
     - 1,501.2
   * - Worst hold slack (ps)
     - 53.7
     - -4.8
   * - Total negative slack, setup and hold (ps)
     - 0, 0
     - 0, -17.3
   * - Power (mW)
     - 30.5
     - 31.5

The five failing paths run from the row address ports (``row[10]``,
``row[5]``, ``row[1]`` and others) through the bank select and its
``AND2x4`` to the ``ce_in`` pin of a ``fakeram7_256x32`` macro, the worst at
-4.8 ps. Hold repair had left them above the 10 ps margin, and detailed
routing moved them by about 15 ps.

The fourth run, on commit 43647c5, repairs hold to 30 ps above zero in the
units with macros (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), and it
routed with no DRC violation and no negative slack at either corner, so
``make pnr UNIT=mw_ybuf_bank`` passes. Hold repair found 692 endpoints within
the margin after clock tree synthesis and inserted 1,119 buffers, and 4 after
global routing, with 5 more. Detailed routing left 617, 43, 22, 11, 11 and 0
violations after its six iterations and took 1 hour 28 minutes.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Worst setup slack (ps)
     - 899.0
     - 1,466.5
   * - Worst hold slack (ps)
     - 94.1
     - 14.0
   * - Total negative slack, setup and hold (ps)
     - 0, 0
     - 0, 0
   * - Power (mW)
     - 30.6
     - 31.6

The routed bank has 10,491 cells and 24 macros in a core of 28,796 um² with
8,989 um² of cells (31.2% utilization), and every instance is on the
``VDD`` and ``VSS`` grids.

``make pnr UNIT=mw_xbuf_bank`` (large build, 1,024 rows) has been run
twice. The first run, on commit 12e5691 with the 30 ps hold margin of the
y buffer bank, stopped in clock tree synthesis when hold repair reached the
flow's limit of buffers (993 inserted, 4 endpoints still short of the margin,
the worst at -6.0 ps). The second, on commit 34dc8db with a 20 ps margin,
routed with no DRC violation and no negative slack at either corner, so the
target passes. Hold repair after clock tree synthesis found 497 endpoints,
the worst at -111.6 ps on a ``wd_in`` pin, and inserted 980 buffers, and the
repair after global routing found none. Detailed routing left 223, 20, 20
and 0 violations after its four iterations and took 1 hour 10 minutes of the
80-minute run, at most 4.1 GB, on a machine with a load average of 24 to 32.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Worst setup slack (ps)
     - 1,103.8
     - 1,429.2
   * - Worst hold slack (ps)
     - 78.8
     - 14.0
   * - Total negative slack, setup and hold (ps)
     - 0, 0
     - 0, 0
   * - Power (mW)
     - 14.7
     - 14.9

The routed bank has 5,919 cells and 12 ``fakeram7_256x32`` macros in a core
of 14,320 um² with 4,529 um² of cells (31.6% utilization), and every
instance is on the ``VDD`` and ``VSS`` grids. The worst setup path at both
corners runs from ``write_row[8]`` to a macro of the last slice, and the
worst hold path at the fast corner from ``sleep[0]`` to a macro's ``ce_in``.
About 3,800 of the cells are tap cells and 980 are hold buffers.

``make pnr UNIT=mw_ybuf_bank BUILD_KIND=small`` (1,024 rows) has been run
twice, on the same commits and with the same outcome as the x buffer bank.
The first run inserted 1,149 hold buffers and stopped at the limit with every
endpoint 25.4 ps or more clear of the hold check but short of the 30 ps
margin. The second routed with no DRC violation and no negative slack at
either corner, so the target passes. Hold repair after clock tree synthesis
found 463 endpoints, the worst at -110.1 ps, and inserted 998 buffers, and
the repair after global routing found none. Detailed routing left 330, 35,
17, 1, 1 and 0 violations after its six iterations and took 1 hour
17 minutes of the 86-minute run, at most 4.6 GB.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Worst setup slack (ps)
     - 943.6
     - 1,493.3
   * - Worst hold slack (ps)
     - 85.4
     - 11.4
   * - Total negative slack, setup and hold (ps)
     - 0, 0
     - 0, 0
   * - Power (mW)
     - 15.6
     - 16.2

The routed bank has 6,725 cells and 12 ``fakeram7_256x32`` macros in a core
of 14,592 um² with 4,621 um² of cells (31.7% utilization), and every
instance is on the ``VDD`` and ``VSS`` grids. The worst setup path at the
slow corner runs from the read row register through the SECDED decoder to
``out_corrected``, and the worst hold path at the fast corner from ``we`` to
a macro of the last slice.

No x buffer replica and no bank of the small build's x buffer has been laid
out.

The units laid out so far, each with no DRC violation and no negative setup
or hold slack at either corner, are these:

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Commit
     - Cells
     - Macros
   * - ``mw_fp_add``
     - either (no build parameter)
     - a9d1c6a
     - 6,766
     - 0
   * - ``mw_fp_mul``
     - either (no build parameter)
     - 182533b
     - 27,555
     - 0
   * - ``mw_ybuf_bank``
     - large
     - 43647c5
     - 10,491
     - 24
   * - ``mw_ybuf_bank``
     - small
     - 34dc8db
     - 6,725
     - 12
   * - ``mw_xbuf_bank``
     - large
     - 34dc8db
     - 5,919
     - 12

None of these units has changed its RTL since its run, and the release RTL
(merged on commit f63d16e) leaves them as they are. Every other unit of
either build is not laid out. ``mw_cmd`` (31,192 cells with its resets, no
macro and no clock gate) and ``mw_seq`` (37,988 cells and six
``fakeregfile_32x46`` macros) were started on commit f63d16e and stopped in
global routing, so they gave no result. ``mw_racc`` (56,494 cells), ``mw_lane`` (46,679
cells) and every larger unit have not been run, because a layout takes about
18 GB for 60,000 cells on ASAP7, while the layouts here had about 8 GB
between them beside the other work on the machine. The smaller units
``mw_wr_mgr``, ``mw_rd_mgr`` and ``mw_xbuf_lane`` (about 10,000 to 13,000
cells each) and the SECDED encoder and decoder alone have not been run.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

You simulate the routed netlist of the adder or the multiplier with Icarus
Verilog once its layout has finished::

    make gate UNIT=mw_fp_add

The target reads ``results/asap7/<unit>/base/6_final.v`` from the layout's
work folder, with the platform's RVT cell models and ``empty.v``, and runs
the bench ``dv/unit/fp/tb_fp_gate.v`` in zero delay. The flops of the cell
models start unknown. The bench holds ``rst_n`` low for four cycles with
every other input unknown, and fails unless ``out_valid`` is low at the end
of reset and known in every cycle after it. It then issues the vectors that
the unit test's generator (``dv/unit/fp/gen_vectors.py``) writes for the
first seed of ``dv/tests/cases/fp_seeds.txt`` with 100 random operand pairs
per format, 848 vectors in all with the special-value pairs of both formats.
About one cycle in eight is left idle with random data on the inputs, and a
binary32 operation carries random upper halves, as in the unit test. Every
result is compared with SoftFloat's and must come exactly 6 cycles after its
operands. The target fails when the netlist is missing, when Icarus cannot
build the bench, when ``out_valid`` is unknown, when a result differs or
comes late, and when the cycle watchdog ends the run before every vector is
checked. Its work folder is ``$(BUILD)/gate-<build>-<unit>``.

Icarus reports three ``ifnone`` specify paths of the sequential cell models
as not supported while it builds the bench. Those paths have zero delay, and
the bench runs without timing, so they are not needed.

``make gate UNIT=mw_fp_add`` on commit a9d1c6a passed on the routed netlist
of that run. ``out_valid`` was low after the four reset cycles, and all 848
results matched at a latency of 6 cycles. The same bench, built by hand
with no reset cycle, stops at once with ``out_valid`` unknown, so the models do start
from X. The multiplier's layout had not finished, so ``make gate
UNIT=mw_fp_mul`` has not been run on a routed netlist. The target was run
instead, with its ``GATE_NETLIST`` set, on the netlists that OpenROAD's
``write_verilog`` wrote from the globally routed databases of both units,
which hold the clock tree and the hold buffers but not the cells that the
later steps may add. Both passed with 0 errors.

The small build's top level is simulated from its synthesized netlist with
the same cell models and the macro models of ``dv/models``::

    make gate UNIT=mw_spmv_top BUILD_KIND=small

The target reads ``results/asap7/mw_spmv_top/base/1_2_yosys.v`` from the work
folder of ``make synth UNIT=mw_spmv_top BUILD_KIND=small``, or the netlist
that you name in ``GATE_NETLIST``, and runs the bench
``dv/gate/tb_gate_top.v`` in zero delay. The bench holds ``rst_n`` low for
eight cycles, as the top-level testbench does, because the interface
specification names no minimum. ``test_en`` is low, ``qreq_n`` high and every
other input idle, and the flops start unknown. In the first cycle after reset
the bench requires the 17 control output bits below to be known and prints
each one that is not. It also requires that none of ``pready``, ``arvalid``,
``rready``, ``awvalid``, ``wvalid`` and ``bready`` is high in the last reset
cycle.

.. list-table::
   :header-rows: 1

   * - Output
     - Bits
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - 2
   * - ``m_axi_rd_arvalid``, ``m_axi_rd_arlock``, ``m_axi_rd_rready``
     - 2 each
   * - ``m_axi_wr_awvalid``, ``m_axi_wr_awlock``, ``m_axi_wr_wvalid``,
       ``m_axi_wr_wlast``, ``m_axi_wr_bready``
     - 1 each
   * - ``irq``, ``qaccept_n``, ``qdeny``, ``qactive``
     - 1 each

The bench then runs the case ``small_gate_top`` (one 16 by 16 binary64 job
with 43 nonzeros in one tile, α 1.5 and β 0.5). ``dv/gate/gate_case.py``
turns the packed image into ``$readmemh`` files and takes the expected y and
product count from the reference model's dump of ``make model-check``. The
bench reads ``ID`` and ``BUILD``, writes both rings, ``IRQ_ENABLE`` and
``CTRL.ENABLE`` and rings the doorbell as the interface specification
describes. Its read subordinate serves each port in order from the image
after 24 cycles, and its write subordinate stores every byte and answers each
burst after 8 cycles. After the interrupt it reads ``IRQ_STATUS``,
``STATUS``, ``DRING_CONS``, ``CRING_WR``, ``CNT_JOBS`` and ``CNT_NNZ_LO``,
and compares every y word, the record's tag, status, unit, detail and
nonzero count with the model. The record's cycle count must be known and
nonzero. Every burst must follow the burst rules, every written byte must lie
in the y rows or the completion slot and be written once, and the control
outputs must stay known. The run fails on any of these, and the cycle
watchdog stops it at cycle 3,000. The Verilator testbench, with a read
latency of 200 cycles, has the record of this case by cycle 1,182. The last
line is ``gate-top: PASS`` or a line that begins ``gate-top: FAIL``.
``GATE_ARGS=+reset_only`` stops after the reset check, and
``GATE_ARGS=+verbose`` lists every burst.

You trace an unknown value with a waveform. ``GATE_BUILD_ARGS`` passes
arguments to ``iverilog``, and with ``-DMW_GATE_DUMP`` set to the argument
list of ``$dumpvars`` the bench writes ``tb_gate_top.vcd`` to its work
folder between the cycles of ``+dump_from`` and ``+dump_to``::

    make gate UNIT=mw_spmv_top BUILD_KIND=small \
      GATE_BUILD_ARGS="-DMW_GATE_DUMP=2,u_dut" GATE_ARGS="+dump_from=0 +dump_to=450"

``2,u_dut`` takes the top level and the first level of every unit, and
``0,u_dut.u_seq`` every level of one unit. ``make gate-rtl`` takes the same
variables, so you can compare the netlist's waveform with the RTL's. The work folder is
``$(BUILD)/gate-small-mw_spmv_top``.

``make gate-rtl`` runs the same bench and case on the RTL of
``rtl/mw_small.f`` in Icarus. It takes about 35 seconds and is part of
``make test``, so CI runs it. Icarus cannot read the bound checkers of ``dv/chk`` (it stops
on their concurrent assertions), so they are left out of both runs. The
large build is not simulated at gate level.

On commit d8841a7, whose RTL is the release's, ``make gate-rtl`` passes
(interrupt at cycle 382, every y row and the record match at cycle 400), and
``make gate UNIT=mw_spmv_top BUILD_KIND=small`` fails on the netlist of
``make synth UNIT=mw_spmv_top BUILD_KIND=small`` on the same commit. It was
run with the bench of commit 685f76b and a dump of ``2,u_dut`` from cycle 0
to 450. The 17 control output bits are known after reset, the APB setup is
correct with the doorbell at cycle 40, and the reads follow the RTL run to
cycle 250 (18 bursts and 34 beats in both), so the two sources found on
9490dca are gone. ``m_axi_wr_awvalid``, ``m_axi_wr_wvalid`` and
``m_axi_wr_wlast`` are unknown from cycle 166, both ``m_axi_rd_arvalid``
bits from 167 and ``irq`` from 183. The waveform shows the unknown values
below. The first was traced to its source and is pessimism of zero-delay
simulation. The other two were not traced, and they cannot be told apart
from the effects of the first after cycle 160.

.. list-table::
   :header-rows: 1

   * - Unknown value
     - What the waveform shows
   * - ``error_lane``, ``error_any`` of ``mw_decode`` from cycle 159,
       ``err_reg`` and ``m_err_valid`` from 160
     - ``place_end_reg`` bits 32, 53 and 74 and ``place_total_reg[11]``
       load unknown bits at cycle 159. ``place_end_reg[32]`` takes lane 1's
       total from the payload of ``u_scan`` (``scan_payload[96]``), which
       enters as bit 11 of the ``rows_total`` output of
       ``g_entry[1].u_entry``. That bit is unknown from power-up and stays
       unknown when the first tile's entries are computed at cycle 155,
       while the other bits turn 0. Lane 1 has no entry in that record
       (``rec_popped_reg`` and ``rec_nonzero_reg`` are 0), and its window
       (``rec_entries_reg[127:64]``, loaded from the structure stream head,
       which has received no data) is unknown in the RTL run as well. The
       RTL masks the window by the popped count and gives 0, while the
       mapped sum passes the unknown bit. A second dump, of every level of
       ``u_decode`` in cycles 148 to 162, shows why: bit 11 of the sum is
       the inverse of ``(e47 & e43) | !(e47 & e43)`` for window bits 43 and
       47 (cells ``_0948_`` to ``_0953_`` of ``mw_decode_entry``), which is 1
       for every value, but the cell models give unknown. This is pessimism
       of zero-delay simulation, not a missing reset
   * - ``wb_idle`` of ``u_ybuf`` from cycle 9, the first edge after reset
     - The y buffer's idle is unknown in cycles 9 and 10 and then held low
       by the tag sweep. The registers of ``u_wb`` were not dumped
   * - ``s_xld_ready[1]`` of ``u_xbuf`` from cycle 144
     - Not traced

The target took about 4 minutes and 7.3 GB to build the bench, and the run
had passed cycle 250 after 10 minutes. It was stopped at cycle 500, after
its dump had ended, because the unknown control outputs had already failed
it. On commit 9490dca ``make gate-rtl`` passes, and ``make gate
UNIT=mw_spmv_top BUILD_KIND=small`` fails on the netlist of ``make synth
UNIT=mw_spmv_top BUILD_KIND=small`` on the same commit. Both runs leave reset
with the 17 control output bits known and take the same first four read
bursts. The netlist run then loses its control outputs to unknown values and
takes no further burst. The netlist of commit 37a4229, run on commit df1c445
before the resets of af5c871, failed earlier.

.. list-table::
   :header-rows: 1

   * - Step
     - Netlist of 9490dca
     - RTL of 9490dca
     - Netlist of 37a4229
   * - Control outputs after 8 reset cycles
     - All 17 bits known
     - All 17 bits known
     - 16 of 17 bits known, ``m_axi_wr_wlast`` unknown
   * - APB setup, ``ID`` and ``BUILD``
     - Correct, no ``pslverr``, doorbell at cycle 40
     - The same
     - The same
   * - Read bursts
     - The descriptor at cycle 44 and the tables at cycles 82, 84 and 86,
       then none
     - The same four, then 14 bursts at cycles 117 to 123 and one at cycle
       272
     - None
   * - Control outputs in the job
     - ``m_axi_rd_arvalid[0]`` unknown from cycle 88,
       ``m_axi_rd_arvalid[1]`` from 114, ``m_axi_wr_awvalid``,
       ``m_axi_wr_wvalid`` and ``m_axi_wr_wlast`` from 117 and ``irq`` from
       132
     - Known
     - ``m_axi_rd_arvalid[0]`` unknown from cycle 42
   * - Outcome
     - Watchdog at cycle 3,000 after 4 bursts and 10 beats read, nothing
       written
     - Interrupt at cycle 382, the 16 y rows and the record match the model
       at cycle 400
     - Watchdog at cycle 3,000 with no read burst taken

The netlist run was traced with two waveforms, of cycles 36 to 140 and of
the first 20 cycles, taken with the same bench and netlist and a dump module
built by hand outside the make target. The first source found is
pessimism of zero-delay simulation, because the mapped logic combines a
register without reset with its own inverse and the cell models keep the
unknown. The second looks like the same kind, a register without reset
passed where a low valid should mask it, but it was not traced far enough to
show that every power-up value gives the RTL's result. Cycles are counted
as the bench counts them.

.. list-table::
   :header-rows: 1

   * - Unknown value
     - Source
   * - The table walk of the credit tiles, then ``tbl_req_valid`` from
       cycle 85 and ``m_axi_rd_arvalid[0]`` from cycle 88
     - ``walk_col_rem_reg`` and ``walk_row_rem_reg`` in ``mw_seq_tiles``
       have no reset. The job start at cycle 78 loads ``job_n`` and
       ``job_m`` into them, but bits 20 and 30 of the column count and bit
       28 of the row count stay unknown. The load logic of each such bit is
       mapped as the AND of the bit and its inverse (cell ``_2228_`` of
       ``u_seq/u_tbl/u_credit_tiles`` for column bit 20), which is zero for
       either value of the bit. At the first table grant (cycle 80) the
       last-column and last-row compares are unknown, so ``walk_done_reg``
       and ``want`` are unknown from cycle 81
   * - The combiner's ``idle`` and its clock enable (``unit_en[2]``) from the
       first cycle after reset
     - ``s2_load_reg`` and ``s2_merge_reg`` in ``mw_comb`` are reset, but
       in the first cycle after reset they load unknown picks. Every window
       entry is empty (``win_valid`` low), yet the mapped pick logic passes
       the unknown context numbers of the windows (``ctx_reg`` in
       ``mw_comb_lane``, which has no reset). The combiner's gated clock then
       carries unknown edges, and the window count of lane 1 is unknown from
       the next cycle

The release RTL resets both groups of registers, and on its netlist the
table walk and the reads follow the RTL run (see above). The test stays
listed in ``dv/tests/known_issues.txt``.

Building the netlist bench on 9490dca took 1.8 minutes and 9.2 GB of memory.
Loading it and running the 3,000 cycles took 24.5 minutes, about 2 cycles a
second, because the unknown values keep switching, and the whole target took
26 minutes 22 seconds. On 37a4229, with the engine idle, the cycles ran at
about 10 a second and the target took 9 minutes 32 seconds.

Throughput
----------

The engine is measured with ``make throughput``, which runs the throughput
cases of both builds and then ``dv/tb/throughput_report.py``. Throughput is
the nonzeros divided by the cycles from the doorbell write to the interrupt
and by the lane count, with a fixed 200-cycle memory latency and no
backpressure. The report fails when a figure misses its target, and it
prints a miss that is listed in ``dv/tests/known_issues.txt`` as a known
issue.

Both the testbench and the report judge a figure from whole numbers, 100
times the nonzeros against the target times the cycles and the lanes, and
print the share rounded down to hundredths. A run of 62,527 cycles in the
small build is 79.965% of peak and prints as 79.96%, a miss. The report once
judged the one-decimal share that the testbench printed, so it read that run
as 80.0% and met while the testbench called it a miss. ``make test-report``,
part of ``make test``, checks the report's verdicts on figures exactly at,
just below and just above both targets.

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
   * - Combiner (block format only)
     - The decoder's halts on the order port, split by what held the
       combiner's head entry, contexts in use, row residency, the delay from a
       segment's order entry to its sum and the halts per column tile (see
       Combiner account below)
   * - Per column tile
     - Cycle of the x load request, first and last bank write, load done,
       decoder tile handshake, the first cycle in which a lane had passed
       every earlier tile end while the tile was not yet with the decoder
       (lane wait), and the first and last lane to pass the previous tile's
       end
   * - Read ports
     - For the start of the job (job handshake to the first decoder tile)
       and for each row tile (from the decoder handshake of its first column
       tile to that of the next row tile, or to the last read beat of the
       job), the read beats of all ports, their share of the port cycles,
       the share of the busiest port and the part of the beats that were x
       loads. A share near 100% means that the run is bound by read
       bandwidth there.
   * - x loads
     - For each load, its base, the cycle it was first offered to the fetch
       and the cycle the fetch took it, the first and last bank write, the
       done pulse, the cycles from the handshake to the first write, and
       its overlap, the cycles it was outstanding while the load before it
       had not yet finished
   * - Start
     - First cycle, from the doorbell, of the job hand-over, the lane bases,
       the credits, the first read address and read data, the x load
       request and its first beat, the decoder tile, the first lane job, the
       first value offered to a lane and the first nonzero
   * - End
     - Last cycle, after the last nonzero, of the products, row updates,
       combined rows, y_old requests, writeback bursts and beats, the write
       responses, the record and its response and the interrupt, and how many
       updates, y_old requests, bursts and beats are left at the last nonzero
   * - Writeback frontier
     - Cycles in the last column tile of a row tile in which the frontier
       has rows left, the groups it issues, and the cycles without a group by
       what holds it (rows not yet marked, a port that owes a marked row,
       updates in flight, no y_old, no staging room, a bank being written)
   * - x stall causes
     - x stalls seen at the lane's issue point, split by the number of x
       requests in flight, with the count held at the x buffer and the count
       on each lane's worst row, and per x buffer lane queue the cycles in
       which its oldest request found no bank

The start, end and x stall lines come from ``mw_thru_ends``, bound to the top
level, ``mw_thru_xlane``, bound to every lane, and ``mw_thru_xqueue``, bound
to every x buffer lane queue. The first three frontier classes are taken in
order from the frontier judgement and the last three in order from the issue
conditions, so a cycle can count once in each group.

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
job queues show that it now runs ahead of the lanes. The next section hides
part of the round trip.

x loads in flight
~~~~~~~~~~~~~~~~~

Two changes were then made to the x loads (see ``mw_seq`` and ``mw_xbuf`` in
the microarchitecture guide, and design review rows T1 to T3 and T22).

1. The first load of a job is offered in the cycle after the last lane
   table entry has passed its check, instead of after the first tile table
   entry. It cannot go earlier, because a job whose lane table fails must
   read no x, and the first tile table entry arrives two cycles later on the
   same port, so the start gains two cycles. The small row run takes 51,878
   cycles against 51,887, and its first nonzero comes at 1,291 against
   1,299.
2. With halves, a load is offered as soon as its half is free, even while
   the load before it runs, from the job's first decoder tile on. It waits
   in the x buffer with its beats held until that load is done, so its
   memory round trip overlaps the other load's data. Before the first
   decoder tile the lanes are idle and the fetch serves x ahead of the
   streams, so a second load there delayed the first nonzero of the small
   block run by about 250 cycles in a trial, and it is held back.

The table compares the block runs on the RTL before the changes (commit
81b930c) with the RTL after them, each throughput case run as ``make
throughput`` runs it. Cycles are counted from the doorbell. The large build
was measured only on an earlier form of the change (commit 9168515), which
offered the first load three cycles after the job handshake and allowed a
second load before the first decoder tile. Its runs were not repeated on the
final RTL, whose start in the large build is expected to be close to the
one before the change.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, before
     - Large, 9168515
     - Small, before
     - Small, after
   * - Cycles, doorbell to interrupt
     - 17,152
     - 16,815
     - 62,527
     - 58,995
   * - Share of peak (target 80%)
     - 72.9%
     - 74.3%
     - 79.97%
     - 84.8%
   * - First x load requested
     - 448
     - 214
     - 425
     - 423
   * - First x load done
     - 1,349
     - 1,012
     - 1,021
     - 1,015
   * - Doorbell to first nonzero
     - 1,361
     - 1,024
     - 1,065
     - 1,057
   * - Loads requested before the previous one was done
     - 0
     - 1
     - 0
     - 15
   * - Lane waits for a decoder tile (hand-overs, cycles)
     - 0
     - 0
     - 30, 8,673
     - 16, 5,402

The small block run now meets 80%. In its second row tile every load into
the upper half is requested while the load into the lower half runs and
overlaps it by about 272 cycles. A load into the lower half can start only
when every lane has left that half, which is after the load before it is
done, so its 206 cycles to the first write stay exposed, and the lanes wait
346 to 379 cycles at each hand-over to the lower half. The read ports are
busy for 86.4% of that row tile's cycles and x loads take 56.9% of its
beats, so the row tile is now close to bound by read bandwidth. Tiles 34 to
39 of the small block run, before and after:

.. list-table::
   :header-rows: 1

   * - Tile
     - Base
     - Load request
     - First write
     - Load done
     - Decoder tile
     - Lane wait (cycles)
   * - 34, before
     - 0
     - 43,788
     - 43,996
     - 44,436
     - 44,437
     - 379
   * - 35, before
     - 2,048
     - 44,437
     - 44,643
     - 45,005
     - 45,006
     - 290
   * - 36, before
     - 0
     - 45,006
     - 45,212
     - 45,623
     - 45,624
     - 279
   * - 37, before
     - 2,048
     - 45,624
     - 45,830
     - 46,224
     - 46,225
     - 265
   * - 38, before
     - 0
     - 46,225
     - 46,431
     - 46,818
     - 46,819
     - 308
   * - 39, before
     - 2,048
     - 46,819
     - 47,025
     - 47,403
     - 47,404
     - 289
   * - 34, after
     - 0
     - 43,787
     - 43,995
     - 44,435
     - 44,436
     - 379
   * - 35, after
     - 2,048
     - 44,162
     - 44,436
     - 44,694
     - 44,695
     - 0
   * - 36, after
     - 0
     - 44,727
     - 44,934
     - 45,382
     - 45,383
     - 349
   * - 37, after
     - 2,048
     - 45,111
     - 45,383
     - 45,647
     - 45,676
     - 0
   * - 38, after
     - 0
     - 45,726
     - 45,932
     - 46,350
     - 46,351
     - 367
   * - 39, after
     - 2,048
     - 46,079
     - 46,351
     - 46,623
     - 46,624
     - 0

On commit 9168515 the large block run gained 337 cycles, all at the start.
The first load was done 337 cycles earlier, and the first nonzero came 12
cycles after it. The first load still took 798 cycles for 512 cycles of bank
writes, because the ports also carried the stream prefetch. In that window
they were busy for 62.8% of the cycles and x loads took 45.8% of the beats.
Load 1 was offered at 470, taken by the fetch at 706, once it had cut load
0, and waited in the x buffer until 1,012. Every later load was offered when
its half was free and done more than 1,000 cycles before its decoder tile,
as before, so no lane waited for a tile. The final RTL, which offers the
first load only after the lane table check and load 1 only after the first
decoder tile, is expected to give up most of the gain at the start. The run
stays below 80% because of the decoder halts of design review row T23. The
loads of the large block run on commit 9168515:

.. list-table::
   :header-rows: 1

   * - Load
     - Base
     - Offered
     - Taken
     - First write
     - Last write
     - Done
     - Decoder tile
   * - 0
     - 0
     - 214
     - 214
     - 421
     - 1,009
     - 1,012
     - 1,013
   * - 1
     - 8,192
     - 470
     - 706
     - 1,013
     - 1,535
     - 1,538
     - 2,777
   * - 2
     - 0
     - 2,799
     - 2,799
     - 3,005
     - 3,521
     - 3,524
     - 4,591
   * - 3
     - 8,192
     - 4,613
     - 4,613
     - 4,820
     - 5,358
     - 5,361
     - 6,435
   * - 4
     - 0
     - 6,453
     - 6,453
     - 6,659
     - 7,181
     - 7,184
     - 8,293
   * - 5
     - 8,192
     - 8,313
     - 8,313
     - 8,519
     - 9,041
     - 9,044
     - 10,115
   * - 6
     - 0
     - 10,133
     - 10,133
     - 10,339
     - 10,862
     - 10,865
     - 11,944
   * - 7
     - 8,192
     - 11,962
     - 11,962
     - 12,170
     - 12,684
     - 12,687
     - 13,788

Repeated runs
~~~~~~~~~~~~~

A cycle count belongs to the RTL, and repeated runs of one RTL give the same
count. The block cases were run through the harness with the plusargs of
``make throughput`` on the RTL of commit 81b930c, with ``+seed`` from 1 to 5
(small) and 1 to 3 (large) at ``+rand_reset=2`` and with seed 1 at
``+rand_reset=0`` and ``1``. The seed sets Verilator's random initial values
and the memory model's generator, which a fixed latency without
backpressure does not use, and ``+rand_reset`` starts every register and
memory at zero, all ones or random values.

.. list-table::
   :header-rows: 1

   * - Case
     - Runs
     - Cycles
     - Share of peak
   * - ``small_throughput_block``
     - 7
     - 62,527 in every run
     - 79.96%
   * - ``large_throughput_block``
     - 5
     - 17,152 in every run
     - 72.87%

The spread is zero, so neither count depends on the initial state, and one run
gives the figure. The report takes that run and need not take the worst of
several. The counts differ from those of the account above (62,555 and
17,122) because the RTL changed after that account was taken. The harness
built from commit 4eca811, where the account was recorded, gives 62,555
cycles for the small block case again. Built from the integration commits
on either side of the merge of the area branch (d49703a and 5516052), it
gives 62,555 and 62,527 cycles, so the small build's change comes from that
merge, which split the row accumulator and retires a row from its last tree
add, and which also carried the combiner changes. The large build's change
of 30 cycles was not traced to a commit.

Combiner account
~~~~~~~~~~~~~~~~

The combiner lines come from the same probe. In every cycle in which the
decoder is halted on the order port, the probe records what held the
combiner's head entry, taking the first cause that applies:

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - Third tile
     - Two tiles are open between the expander and the output
   * - No free context
     - The entry has starts left and fewer free contexts than the next two
       of them need
   * - Full ticket FIFO
     - A lane with a segment in the entry's next group has a full ticket
       FIFO (the report names the lanes)
   * - Starts beyond two
     - The entry is placed in part because more than two starts are left
   * - Entry placed while the queue was full
     - The head entry is placed in the cycle, but the order queue was full
       at its start, so ``s_order_ready`` was low

Contexts are counted in every cycle in which one is in use or the head
register holds an entry. Row residency runs from the cycle a row's start is
placed to the cycle its update is loaded into an output register, and the
mean residency times the row rate equals the mean number of contexts in use.
The delay of a segment runs from the cycle its order entry is taken to the
cycle its sum is taken, and the report splits it at the lane's job handshake
and at the segment's first and last product. Per column tile, the report
gives the halts, the first and last of them, their mean distance from the
cycle in which the expander passed the tile end, the range of open rows in
them and how many came while the oldest unsent row had a segment in every
lane (the tile's long row).

The table compares the RTL with 48 and 16 contexts and two queued order
entries with the RTL with 64 and 16 contexts and 64 queued entries. Only the
two block cases of ``make throughput`` were run, each with ``run_top.py
--suite throughput --case <case>`` on the harness that ``make throughput``
builds, and the row cases were not run again. The small run before the change
was made with a harness whose probe had no combiner lines.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, before
     - Large, after
     - Small, before
     - Small, after
   * - Cycles, doorbell to interrupt
     - 17,152
     - 16,340
     - 62,527
     - 62,309
   * - Share of peak (target 80%)
     - 72.9%
     - 76.5%
     - 79.97%
     - 80.2%
   * - Decoder halted on the combiner order
     - 2,156
     - 1,104
     - 2,582
     - 0
   * - Of those, no free context
     - 1,465
     - 679
     - -
     - 0
   * - Of those, entry placed while the queue was full
     - 691
     - 425
     - -
     - 0
   * - Of those, full ticket FIFO, third tile or starts beyond two
     - 0
     - 0
     - -
     - 0
   * - Contexts in use, mean and most
     - 36.3 and 48
     - 49.3 and 64
     - -
     - 11.2 and 16
   * - Cycles with no free context
     - 3,117 (20.9%)
     - 2,750 (19.8%)
     - -
     - 15,691 (29.4%)
   * - Finished rows waiting to be sent, mean
     - 8.0
     - 30.9
     - -
     - 0.7
   * - Row residency, mean and longest, cycles
     - 101 and 564
     - 128 and 558
     - -
     - 111 and 1,253
   * - Segment delay, order entry to sum, mean cycles
     - 55.2
     - 63.7
     - -
     - 88.3

Before the change, the large run's halts were spread over every column
tile: 222 to 349 per tile, on average 856 to 958 cycles before the expander
passed the tile end in tiles of about 1,830 cycles, with open rows from the
first hundreds to the last rows of the matrix. Between 25% and 38% of them
came while the tile's long row (row 2,672, one segment per lane) was the
oldest unsent row. The contexts, not the tickets or the two-start rate,
were the limit: no halt was caused by a full ticket FIFO, a third tile or
more than two starts, and the halts counted as an entry placed while the
queue was full are the cycles in which the expander resumed after a context
shortage.

After the change the small run is no longer halted on the order port and
meets its target. The large run's halts fell to 1,104, still on contexts, and
only 2 of them came behind a long row. They fall in tiles 1 to 7, 39 to
281 per tile and on average 437 to 1,167 cycles before the expander passed
the tile end, with open rows from 91 to 4,981. The contexts now hold on
average 30.9 finished rows that wait behind an older unfinished row, against
8.0 before, so the residency that limits the large build is the wait for the
oldest row rather than the fold. The delay of a segment in the large run
splits into 2.9 cycles from the order entry to the lane's job, 19.6 from the
job to the first product, 8.8 to the last product and 32.5 from there to the
segment sum, against 24.9, 22.5, 10.2 and 30.8 in the small run, whose
decoder runs ahead of the lanes. Which lane holds the oldest row back, and
whether the y buffer's ready holds the sends, was not measured. The halt
cycles no longer explain the whole loss of the large run: it spends 13,613
cycles with a decoder tile open against 12,500 cycles of lane work, and its
lanes stall 5.7% of their busy cycles on x and 9.9% on an empty stream.

``make test-comb`` paces its segment sums by these delays (see the
combiner's verification in the microarchitecture guide), and its figure is
compared with the top level's share of cycles in which the decoder was not
halted on the order port. With 48 contexts and two queued entries the unit
test gives 85.8% of the lanes' own time in the large build (built with
``-GCONTEXTS=48 -GORDER_DEPTH=2``), where the large block run lost 2,156 of
17,152 cycles (87.4%). With the new sizes it gives 99.2% in the large build
and 99.9% in the small one, where the top level keeps 93.2% (1,104 of
16,340 cycles) and 100%. The unit test has no lane stalls and no output
backpressure in that profile, so it does not reproduce the top level's wait
for the oldest row, and it overstates the large build by 6 points.

Job start, job end and x stalls
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were taken with ``make throughput`` on the RTL before and
after the change to the stream fetch described here, both with the start, end
and x stall lines of the probe. The large runs before the change were made on
the same RTL as the tables above, and differ from them by 30 cycles (block)
and 1 cycle (row), because the runs start from random register state.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, row
     - Large, block
     - Small, row
     - Small, block
   * - Cycles, doorbell to interrupt, before
     - 14,316
     - 17,152
     - 51,887
     - 62,527
   * - Cycles, doorbell to interrupt, after
     - 14,151
     - 17,002
     - 51,814
     - 62,555
   * - Doorbell to first nonzero, before
     - 1,291
     - 1,361
     - 1,299
     - 1,065
   * - Doorbell to first nonzero, after
     - 1,126
     - 1,196
     - 1,227
     - 1,003
   * - Last nonzero to interrupt, before
     - 493
     - 1,078
     - 490
     - 895
   * - Last nonzero to interrupt, after
     - 493
     - 1,024
     - 490
     - 895
   * - x stall while a load runs and with no load, before
     - 0 and 293
     - 9,420 and 11,217
     - 0 and 135
     - 1,505 and 169
   * - x stall while a load runs and with no load, after
     - 0 and 286
     - 9,469 and 11,842
     - 0 and 150
     - 1,642 and 185

The small runs before the change were made with the harness of the same RTL
without the new probe lines, so only the figures of the earlier account are
given for them.

Start
^^^^^

The first x load of the large block run was requested 237 cycles after the
job hand-over, 29 cycles after the lane bases. The streams had started their
prefetch in between and went on with it, and because a port returns beats in
request order, each stream burst taken between two x bursts delayed the rest
of the load. The load took 901 cycles for 8,192 entries that the x buffer
writes in 512.

The fetch now holds the stream requests of a port while every lane waits for
the job's first tile and the port still has x chunks of the load to issue
(see the stream fetch in the microarchitecture guide). The first load takes
736 cycles, and the first nonzero comes 165 cycles earlier in both large
runs. In the small build it comes 72 cycles (row) and 62 cycles (block)
earlier. The small block run as a whole is 28 cycles longer, which is within
the spread between runs that start from different register state. The
streams still deliver their first values well before the load is done, and
later loads leave them alone, because the lanes then need them. When the first x load is
requested as soon as the descriptor gives the x address, the same hold keeps
that load at the head of every port's queue.

x stalls
^^^^^^^^

In the large block run the lanes stall on x for about 1,330 cycles each. Of
these, 56% come with 5 to 8 x requests in flight and 30% with 2 to 4, the
x buffer holds a lane's request in 9 cycles over all lanes, and only 4.7%
fall on the wide row. The oldest request of each x buffer lane queue finds
no bank in about 3,100 cycles per lane, against about 3,800 in the row run,
where the lanes stall on x for only 18 cycles each. The bank
conflicts are therefore the same in both runs. In the row run the decoder
runs ahead of the lanes (it is halted on full lane job queues for 2,948
cycles), so a lane keeps up to 32 x requests in flight and a conflict is
hidden behind them. In the block run the decoder is never halted on full lane
queues, a lane gets each job just in time, only the x round trip is in
flight, and every cycle in which its oldest request waits for a bank is an x
stall. The fix lies in the x buffer's bank arbitration, which can serve each
lane's oldest request ahead of the second candidates, and in a decoder that
runs ahead of the lanes in the block format. Neither is made here.

End
^^^

After the last nonzero of the large block run, the products and row updates
are done within 45 cycles and the combined rows within 94, but 485 of the
job's 1,337 write beats are still to be written, against 19 beats in the row
run. A row can be written only in the
last column tile of its row tile, and the frontier writes rows in order. In
the block benchmark the wide row sits in the middle of the row tile and
spreads over every lane, so it is finished only late in the last column
tile, and the frontier waits at it while the rows behind it complete. Before
the last nonzero the frontier was open for 1,916 cycles, issued 859 groups
and waited for a row from the combiner ports in 1,057 of those cycles. It
never waited for y_old or staging room, and a bank write stopped it in 42
cycles. After the last nonzero it waits 94 cycles for the last combined rows
and then issues one group per cycle, the rate of the AXI write data channel,
so the last write beat leaves 616 cycles after the last nonzero. The
response of that write and the record's write and response take the same
400 cycles as in the row run, so the write manager, the record and the
interrupt add nothing to the row run's end.

In the small block run the frontier issues 460 of the last row tile's 622
groups after the last nonzero, without a wait. The last column tile of that
row tile holds about 280 cycles of work per lane, while its 1,243 rows take
622 cycles at the small build's two rows per cycle, so most of the writeback
follows the last nonzero whatever the order of the rows.

The end can be shortened only in the y buffer. A frontier that writes every
finished group in the last column tile and returns for a group it passed
would keep the write channel busy behind an unfinished wide row, and a
faster writeback in the small build would need more rows per cycle and a
wider write path. Neither is made here.

Cycle account of the combined changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sections above measured each change on its own. With all of them in the
RTL (the paired replay deciding from registered bits, the combiner's 64
contexts and order queue, the x loads in flight and the stream hold for the
first load), ``make throughput``'s four runs, made with the harnesses that
``.ci/run`` built from the same commit, give the figures below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, row
     - Large, block
     - Small, row
     - Small, block
   * - Cycles, doorbell to interrupt
     - 14,130
     - 15,772
     - 51,816
     - 58,825
   * - Share of peak (target)
     - 88.46% (85%)
     - 79.25% (80%)
     - 96.49% (85%)
     - 84.99% (80%)
   * - Doorbell to first nonzero
     - 1,105
     - 1,171
     - 1,220
     - 994
   * - Last nonzero to interrupt
     - 493
     - 1,381
     - 490
     - 904
   * - x stall, share of lane busy cycles
     - 0.1%
     - 3.2%
     - 0.1%
     - 0.5%
   * - Decoder halted on full lane job queues
     - 5,771
     - 4,334
     - 33,346
     - 22,328
   * - Decoder halted on the combiner order
     - 0
     - 2,193
     - 0
     - 0

The large block run misses 80% by 147 cycles. Its decoder now runs ahead of
the lanes, because it is halted on full lane job queues for 4,334 cycles, and
its 2,193 halts on the combiner order (1,639 of them with no free context)
come mostly out of the queued jobs. The lanes' x stalls fell from 8.1% to
3.2% of their busy cycles with the lead. What is left lies at the two ends of
the job. The first nonzero waits for the first x load, which takes 723
cycles for 512 cycles of bank writes. The interrupt comes 1,381 cycles after
the last nonzero, against 493 in the row run, because the writeback frontier
of the last column tile waits at the wide row (local row 2672, spread over
every lane), and 669 of the job's 1,337 write beats are still to be written
at the last nonzero. A frontier that writes finished groups past an
unfinished row, or a faster drain after it, would take back most of the
difference. An earlier form of the paired replay, which decided the pairing
from the windows of the same cycle and missed timing on the structure pop
path, gave 15,596 cycles (80.14%) with an earlier form of the x loads.

On commit 37a4229 each block case was run three times with the plusargs of
``make throughput`` and ``+seed`` of 1, 2 and 3 at ``+rand_reset=2``, one
case at a time through ``dv/tb/run_top.py --suite throughput``. The large
case took 15,772 cycles and the small case 58,825 cycles in every run, so
the count does not move with the initial state. The harness gives its own
Verilator context the seed from ``+seed`` and the reset mode from
``+rand_reset``. The ``+verilator+seed+N`` and ``+verilator+rand+reset+2``
that the runs also carried set only Verilator's default context and change
nothing, which a one-register model built the same way showed outside any
make target: its start value followed ``+seed`` and ignored
``+verilator+seed``.

Update slots and the writeback frontier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The explanation above, that the frontier waits at the wide row, does not
hold. It was read from the probe's frontier classes, which counted a cycle as
owed whenever any port owed a row, whatever held the group. The large block
case was run alone (``run_top.py --suite throughput --case
large_throughput_block`` on the harness that ``make throughput`` builds) on
commit 37a4229, with a probe of the frontier's hold conditions and of the
combiner's oldest row that was used for this account and not kept. Its
cycles are simulation cycles, in which the job is taken at cycle 243.

.. list-table::
   :header-rows: 1

   * - Event in the last column tile
     - Cycle
   * - The lanes pass the end of column tile 6
     - 12,589 to 12,599
   * - The y buffer enters the last column tile
     - 12,846
   * - First writeback group
     - 12,886
   * - The frontier stops at rows 12 to 15, with the update of row 15 waiting
       in slot 1
     - 12,906
   * - First lane jobs of the wide row (local row 2,672)
     - 13,262 to 13,275
   * - The combiner sends rows 2,663 and 2,671, and then none until the wide
       row is finished
     - 13,538 and 13,539
   * - The frontier moves again, one group per cycle
     - 13,553
   * - Last lane jobs of the wide row
     - 13,656 to 13,664
   * - The wide row's segment sums reach the combiner
     - 13,711 to 13,717
   * - The combiner sends the wide row on port 0 and row 2,679 on port 1,
       with the frontier at row 1,140
     - 13,839
   * - The frontier stops at rows 2,676 to 2,679, with the update of row
       2,679 waiting in slot 1
     - 14,244
   * - Last nonzero
     - 14,423
   * - Last combined row
     - 14,683
   * - The frontier moves again
     - 14,705
   * - Last write beat, interrupt
     - 15,396 and 15,804

The wide row itself never held the frontier. It was finished 122 cycles
after its last segment sum and sent while the frontier was still 1,532 rows
below it. The frontier stood twice at a group whose row was in the y buffer's
update slot 1, for 646 cycles and then 459 cycles. Every row of the last
column tile except the wide row lies in bank 7, because row ``r`` of the
benchmark has its nonzeros in column tile ``r mod 8`` and is stored in bank
``r mod 8``. An update that reads and writes its bank takes two bank cycles,
so bank 7 took at most one update every two cycles. Slot 0 always went
first on a shared bank, and while the combiner kept sending rows it had an
update ready whenever bank 7 was free. Slot 1 issued only when that stream
stopped, behind the wide row and at the end of the job, and the group of its
row waited with it.

The two slots now take turns on a shared bank (see the y buffer in the
microarchitecture guide). ``make test-ybuf`` runs the same pattern in the
large build, 2,048 rows with every update on bank 7 from ports 0 and 1 back
to back: the longest wait of an update in its slot is 12 cycles in both
slots, and the frontier stops for at most 50 cycles, where the RTL of commit
37a4229 gives 10 and 506 cycles and 498. The probe's owed class now counts a
cycle only when an owing port holds the frontier's group, so the frontier
lines of the report name the real cause.

``make throughput`` on commit b6d474b, which has the slot turn, gives the
figures below. Only the large block run changes, because the row runs send
each lane's rows on its own port and the small build has one slot.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, row
     - Large, block
     - Small, row
     - Small, block
   * - Cycles, doorbell to interrupt
     - 14,130
     - 15,374
     - 51,816
     - 58,825
   * - Share of peak (target)
     - 88.46% (85%)
     - 81.30% (80%)
     - 96.49% (85%)
     - 84.99% (80%)
   * - Last nonzero to interrupt
     - 493
     - 867
     - 490
     - 904
   * - Write beats left at the last nonzero
     - 19 of 1,781
     - 309 of 1,337
     - 10 of 1,789
     - 246 of 1,335
   * - Decoder halted on the combiner order
     - 0
     - 2,325
     - 0
     - 0

The large block run is 398 cycles shorter and meets 80% by 251 cycles. Its
interrupt comes 867 cycles after the last nonzero, against 1,381. In the
last column tile the frontier is without a group in 821 cycles: 392 behind
an update of its group, 287 on a bank being written and 142 on an owing
port. Bank 7 is now shared between the updates and the frontier's reads of
every second group, so the updates drain more slowly. The last combined row
leaves 403 cycles after the last nonzero, against 260, and the decoder is
halted on the combiner order for 2,325 cycles, against 2,193. What is left at
the end is the drain of 309 write beats at one per cycle and the 400 cycles
of the last write response and the record, which the row run has as well.

Port skids
~~~~~~~~~~

Every update port of the y buffer now ends in a skid of two entries, so an
update reaches the selection one cycle later than before (see the y buffer in
the microarchitecture guide). ``make throughput`` on commit a51a3d7 gives the
figures below, and every run still meets its target.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, row
     - Large, block
     - Small, row
     - Small, block
   * - Cycles, doorbell to interrupt
     - 14,131
     - 15,380
     - 51,818
     - 58,826
   * - Share of peak (target)
     - 88.45% (85%)
     - 81.27% (80%)
     - 96.49% (85%)
     - 84.99% (80%)
   * - Cycles more than on b6d474b
     - 1
     - 6
     - 2
     - 1
   * - Last nonzero to interrupt
     - 494
     - 876
     - 491
     - 905
   * - Write beats left at the last nonzero
     - 19 of 1,781
     - 311 of 1,337
     - 10 of 1,789
     - 246 of 1,335
   * - Decoder halted on the combiner order
     - 0
     - 2,277
     - 0
     - 0

The large block run meets 80% by 245 cycles, against 251. In its last column
tile the frontier is without a group in 833 cycles, against 821: 406 behind
an update of its group, 278 on a bank being written and 149 on an owing
port. The extra cycles come from the update that waits one cycle longer
before the frontier counts it as taken.

Not covered
-----------

The synthesis figures have no wire delay, clock skew or reset tree, and hold
is checked only in layout. The large build was synthesized whole only on the
RTL of commit e44a43f (see Running synthesis), and that netlist misses the
clock before placement on the fanout of the sequencer's job state. Its
top-level run with black boxes leaves the ports of five kinds of unit
untimed.

On commit d8841a7, whose RTL is the release's, only the whole small build
was synthesized and timed. No unit was timed on its own on that RTL, and
neither was the large build's top level. On commit 9490dca the whole small
build, the large build's top level with black boxes, and ``mw_ybuf``,
``mw_fetch``, ``mw_seq`` and ``mw_wr_mgr`` on their own were synthesized and
timed. ``mw_xbuf`` was timed on commit
593a145, and its RTL has not changed since. ``mw_cmd``, ``mw_pwr``,
``mw_rd_mgr``, ``mw_fp_mul`` and ``mw_fp_add`` were timed on commit 37a4229,
and every other unit has the RTL of its run in Results. ``mw_ecc_enc`` and
``mw_ecc_dec`` were timed on their own on commit bc0ec56 at both widths. The
ports of ``mw_fetch`` to the x buffer and the lanes are timed in the large
build in its unit run only, against the 750 ps port budgets, because the
top-level run leaves the x buffer and the lanes as black boxes.

Neither top level is laid out here, because a layout takes about 18 GB for
60,000 cells on ASAP7 and these machines have 23 GB, shared by several jobs.
The small build's top level has 927,528 cells in ``make synth
UNIT=mw_spmv_top BUILD_KIND=small`` on commit d8841a7, and the large build's
top level has 3,285,570 cells in its whole run on the RTL of commit e44a43f.
A lane with its row accumulator (about 110,000 cells) does not fit either, so
layout is run unit by unit, on the units named under Layout results.
