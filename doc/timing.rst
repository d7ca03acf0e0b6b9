Timing
======

Every unit of the engine must run at 400 MHz (2,500 ps) at the slow corner of
the ASAP7 PDK. Each unit is synthesized on its own with the OpenROAD flow and
timed with OpenSTA before placement, so that a long path is found while the RTL
can still be changed, and the top level is synthesized whole to time the paths
between units. The figures below come from the synthesized netlist with ideal
clocks and no wire parasitics.

Running synthesis
-----------------

You synthesize and time one unit with the top-level target::

    make synth UNIT=mw_decode

The target runs Yosys through the flow with the slang front end on the files
of ``rtl/mw_rtl.f``, then OpenSTA on the netlist with the slow-corner (SS)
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

The first table gives the cell and macro counts, WNS and TNS of every unit,
and the slack of its worst register path and of its worst path through a
port. Every unit that finished meets 2,500 ps. ``mw_xbuf`` first failed by
9.8 ps on a path from the ``abort`` input and met timing after the change
described below. Its figures are from the run on the RTL with SECDED and
same-entry merging. The second run, without them, had 291,914 cells, 993.2 ps
of register slack and 271.9 ps of port slack. ``mw_comb`` first failed by
19.5 ps on a path from a picked context through its position register and
incrementer. Each context now advances its own position, and its figures are
from the second run. Synthesis of ``mw_ybuf`` first did not finish after 55
minutes, when ABC was still mapping 16,384-bit vectors of row flags in
``mw_ybuf_flags``. Those flags were replaced by row tile tags in the bank words
and a per-port row progress, and the run below finished in 55 minutes on a
shared machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - WNS (ps)
     - TNS (ps)
     - Register slack (ps)
     - Port slack (ps)
   * - ``mw_wr_mgr``
     - 2,740
     - 0
     - 0
     - 0
     - 1,887.4
     - 701.0
   * - ``mw_fp_add``
     - 5,663
     - 0
     - 0
     - 0
     - 1,276.1
     - 1,537.8
   * - ``mw_fp_mul``
     - 26,542
     - 0
     - 0
     - 0
     - 997.9
     - 1,537.8
   * - ``mw_racc``
     - 62,659
     - 0
     - 0
     - 0
     - 1,333.4
     - 826.7
   * - ``mw_decode``
     - 100,221
     - 0
     - 0
     - 0
     - 812.7
     - 116.0
   * - ``mw_lane``
     - 46,679
     - 0
     - 0
     - 0
     - 1,062.7
     - 632.2
   * - ``mw_xbuf``
     - 354,557
     - 384
     - 0
     - 0
     - 931.1
     - 276.4
   * - ``mw_fetch``
     - 431,548
     - 349
     - 0
     - 0
     - 1,166.4
     - 452.3
   * - ``mw_seq``
     - 75,231
     - 0
     - 0
     - 0
     - 1,330.8
     - 859.5
   * - ``mw_cmd``
     - 14,586
     - 0
     - 0
     - 0
     - 1,286.3
     - 566.4
   * - ``mw_comb``
     - 278,486
     - 0
     - 0
     - 0
     - 333.6
     - 50.8
   * - ``mw_ybuf``
     - 313,394
     - 204
     - 0
     - 0
     - 897.8
     - 156.8

Each figure was measured with ``make synth UNIT=<unit>`` for the unit in the
first column. The worst paths are listed below. Register names are those of
the RTL, with the bit index that synthesis gave them. A flop that synthesis
left unnamed is given by the module that contains it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Group
     - Start point
     - End point
     - Depth
     - Slack (ps)
   * - ``mw_wr_mgr``
     - clk
     - Unnamed flop
     - Unnamed flop
     - 11
     - 1,887.4
   * - ``mw_wr_mgr``
     - input
     - ``m_axi_wr_wready``
     - ``s_rec_ready``
     - 8
     - 701.0
   * - ``mw_fp_add``
     - clk
     - ``align_y_reg[7]``
     - ``sum_reg[54]``
     - 22
     - 1,276.1
   * - ``mw_fp_add``
     - input
     - ``in_valid``
     - ``in_a_reg[53]``
     - 4
     - 1,537.8
   * - ``mw_fp_mul``
     - clk
     - ``in_b_reg[3]``
     - ``part_reg[250]``
     - 30
     - 997.9
   * - ``mw_fp_mul``
     - input
     - ``in_valid``
     - ``in_a_reg[53]``
     - 4
     - 1,537.8
   * - ``mw_racc``
     - clk
     - ``u_tree_add/align_y_reg[9]``
     - ``u_tree_add/sum_reg[55]``
     - 22
     - 1,333.4
   * - ``mw_racc``
     - input
     - ``abort``
     - ``m_upd_valid``
     - 4
     - 826.7
   * - ``mw_decode``
     - clk
     - ``rec_entries_reg[31]``
     - ``u_scan/g_level[0].sum_reg[58]``
     - 32
     - 812.7
   * - ``mw_decode``
     - input
     - ``s_str_data[527]``
     - ``m_str_pop[39]``
     - 20
     - 116.0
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
   * - ``mw_xbuf``
     - clk
     - ``g_replica[0].u_replica/g_bank[7].u_load_fifo.count[1]``
     - ``beat_sum_reg[5]``
     - 29
     - 931.1
   * - ``mw_xbuf``
     - input
     - ``s_xld_count[20]``
     - ``beat_sum_reg[5]``
     - 28
     - 276.4
   * - ``mw_fetch``
     - clk
     - Unnamed flop in ``mw_fetch``
     - ``g_port[3].u_xld/room_reg[7]``
     - 27
     - 1,166.4
   * - ``mw_fetch``
     - input
     - ``s_credit_valid``
     - ``g_port[0].g_lane[0].u_str/credit_reg[34]``
     - 17
     - 452.3
   * - ``mw_seq``
     - clk
     - ``start``
     - ``u_tbl/u_credit_tiles/walk_row_rem_reg[21]``
     - 24
     - 1,330.8
   * - ``mw_seq``
     - input
     - ``m_lane_ready``
     - ``s_tbl_rsp_ready``
     - 2
     - 859.5
   * - ``mw_ybuf``
     - clk
     - ``u_wb/u_desc_fifo/count[0]``
     - ``u_wb/group_addr_reg[47]``
     - 30
     - 897.8
   * - ``mw_ybuf``
     - input
     - ``job_beta[0]``
     - ``u_wb/group_addr_reg[47]``
     - 30
     - 156.8
   * - ``mw_cmd``
     - clk
     - ``dp_active_reg``
     - ``dp_cycles_reg[50]``
     - 20
     - 1,286.3
   * - ``mw_cmd``
     - input
     - ``s_apb_paddr[7]``
     - ``s_apb_prdata[0]``
     - 9
     - 566.4
   * - ``mw_comb``
     - clk
     - ``ctx_next_reg[7][4]``
     - ``ctx_next_reg[5][3]``
     - 44
     - 333.6
   * - ``mw_comb``
     - input
     - ``abort``
     - ``u_free/id_reg[38][2]``
     - 37
     - 50.8

In the first run of ``mw_xbuf`` the worst path started at ``abort``, which
flushed every load FIFO and so cleared its ``s_ready``, and ran through the
load room, the bank check and the chain that adds the eight ``s_xld_count``
fields into ``beat_sum_reg``. The load room now comes from the FIFO count and
the beat count from the acceptance terms alone, which removed ``abort`` from
that path.

With SECDED and merging, the worst port path of ``mw_xbuf`` is again the
beat count. The path from ``abort``, which withdraws every lane's candidates,
through the bank arbiters and the same-entry merge into the lane queues has
350.1 ps. An earlier run on the same logic, with two selects written in another
form, gave 230.9 ps on that path, so you should expect it to move by about
100 ps between runs. The check of a bank read has a register stage of its own. In the same
netlist the worst path into that stage (``check_data_reg``) has 1,751.5 ps of
slack, the crossbar from it into the reorder buffers (``rob_data_reg``) has
1,878.6 ps, and the load path through the encoder into ``cmd_wdata_reg`` has
899.1 ps, from ``abort``. These four figures were read from the netlist with
OpenSTA and the same libraries and constraints, outside the target.

In the first run of ``mw_comb`` the worst path started at a context of the
second stage, ran through the readiness of the window entries and the merge
pick, and then through a multiplexer over every context's position register
and an incrementer. Each context now increments its own position when it is
picked, which removed that multiplexer.

The ``mw_ybuf`` figures were measured before the banks and SECDED logic
moved from ``mw_ybuf`` into ``mw_ybuf_store``, a change of hierarchy only,
and before the bank sweep wrote every slice at once, which adds one OR gate
to each slice enable. The ``mw_cmd`` and ``mw_wr_mgr`` figures were measured
before the ECC registers and the write error address were added, and those
two units have not been timed again. The worst port path of ``mw_ybuf`` runs
from ``job_beta`` through the zero test of β, the
writeback's room check and the frontier issue into the group address. At
the top level ``job_beta`` comes from a register of ``mw_seq``. Its worst
output path, from ``abort`` to ``s_upd_ready``, has 222.7 ps of slack.

Three more port paths had little slack. In ``mw_comb`` the ``abort`` input
resets the free list's context numbers through 37 cells (50.8 ps). In
``mw_decode`` the pop of a structure
FIFO depends through 20 cells of ``g_front[8].u_window`` and the pop logic on
the head data of the FIFO (116.0 ps). In ``mw_fetch`` the credit counters of
the value streams took 16 cells from ``s_credit_valid`` (258.3 ps), and after
the area changes below the worst credit path has 452.3 ps. At the top level
these paths join the logic of the neighbouring unit, so they are checked there
(see Top level).

Area of the stream fetch
------------------------

``mw_fetch`` was the largest unit. The table gives its cells by instance in
the large build, summed over the instances of each kind, before and after
three changes. Every figure was measured with ``make synth UNIT=mw_fetch``,
and the counts come from ``synth_stat.txt``. Both runs have 349 macros, which
are counted among the cells. In the second run synthesis kept the y_old and
descriptor clients inside ``mw_fetch`` itself. The unit table gave 492,007
cells before, from an earlier run on older RTL.

.. list-table::
   :header-rows: 1

   * - Instances
     - Count
     - Cells before
     - Cells after
   * - Structure streams (``u_str``), logic
     - 16
     - 69,291
     - 58,795
   * - Value streams (``u_val``), logic
     - 16
     - 53,424
     - 38,960
   * - Index streams (``u_idx``), logic
     - 16
     - 51,426
     - 35,200
   * - Stream beat buffers (``u_stage`` of the streams)
     - 48
     - 119,280
     - 119,280
   * - Burst tracking FIFOs (``u_mgr/u_track``)
     - 8
     - 66,224
     - 66,224
   * - Read managers (``u_mgr``), rest
     - 8
     - 16,812
     - 16,234
   * - x load clients (``u_xld``) and their stages
     - 8
     - 51,516
     - 49,024
   * - y_old stages (``u_yold/u_stage``)
     - 8
     - 27,096
     - 27,096
   * - Descriptor return buffer (``u_dsc/u_rsp``)
     - 1
     - 10,999
     - 5,455
   * - Table client (``u_tbl``)
     - 1
     - 4,432
     - 4,164
   * - ``mw_fetch`` itself, y_old clients and descriptor client
     - 1
     - 14,245
     - 11,116
   * - Total
     - 
     - 484,745
     - 431,548

The changes are these:

- A read beat that returned an error is zeroed once in ``mw_rd_mgr`` as it is
  registered. Every client of the port did it before, with 256 gates each.
- A stream counted the elements still to deliver in a second 40-bit counter
  beside its 40-bit credit. It now counts only the elements requested and not
  yet delivered, which the beat buffer bounds to 10 or 11 bits, and forms the
  delivery test from the low bits of both counters. This also took the credit
  input off the delivery counter.
- The descriptor return buffer held eight beats, but a descriptor is four.

With the changes the worst register path has 1,166.4 ps (1,282.5 ps before)
and the worst input path 452.3 ps (258.3 ps before). The largest remaining
parts are the two 256-bit head registers of every stream buffer, which keep a
stream at one element per cycle across the one-cycle read of its RAM, and the
tracking FIFO of each read manager, which holds the client and the 43-bit beat
address of 32 bursts so that a read error reports its address. A value or
index stream takes at most 64 bits of its head per cycle. Keeping one head
register in those 32 streams would need the RAM read issued in the cycle in
which the head empties, which puts the consumer's ready on the RAM read
enable, so it was not done.

Area of the row accumulator
---------------------------

``mw_racc`` has 62,659 cells in ``make synth UNIT=mw_racc``, the same as
before, because its RTL was not changed. The two adders (``u_fold_add`` and
``u_tree_add``) have 5,636 and 5,861 cells, and ``mw_racc`` itself has the
other 51,162, of which 5,408 are flops. The flops hold the value pool
(24 x 64 bits), the reorder buffer (32 x 64 data and 32 x 15 row bits) and the
context table, and no array exceeds 4,096 bits. No counter in the module is
wider than six bits. Most of the logic is the multiplexing around the pool,
which is read on four ports (fold operand, both tree operands and the retire
copy) and written from three sources, the two write ports of the reorder
buffer, and the updates of the context table at a computed context and slot.
The module is flat, so synthesis gives no finer breakdown.

Top level
---------

The small build was synthesized whole with::

    make synth UNIT=mw_spmv_top BUILD_KIND=small

on the RTL before the area changes above. The run had not finished after 90
minutes and was stopped after 105 minutes, so there is no whole-design cell
count or timing yet. By then ABC had mapped 157 modules, among them every
module of the lanes, accumulators, x buffer, decoder, sequencer, fetch and
command units, and had spent the last 24 minutes on ``u_ybuf/u_flags``
(``mw_ybuf_flags``), whose written and pending flags are 4,096-bit vectors of
flops in this build. A RAM or queue-based form of those flags is needed
before the whole top level can be synthesized.

The paths between units were timed in a second run of the small build with
the area changes. It left ``mw_lane``, ``mw_racc``, ``mw_ybuf``, ``mw_xbuf``,
``mw_cmd`` and ``mw_wr_mgr`` as black boxes, so it covers ``mw_seq``,
``mw_fetch`` and ``mw_decode`` and the paths between them::

    make synth UNIT=mw_spmv_top BUILD_KIND=small BUILD=build/partial \
      BLACKBOXES="mw_lane mw_racc mw_ybuf mw_xbuf mw_cmd mw_wr_mgr" \
      THROUGH="*credit_reg*/D *u_str.u_stage.head*/D"

That run has 156,104 cells and 89 macros, and every path meets 2,500 ps. The
worst register path has 884.3 ps of slack and lies inside ``mw_decode``, from
``rec_popped_reg[3]`` to ``u_scan/g_level[0].sum_reg[79]`` through 30 cells.
The two port paths that were short of slack in their own units have this much
slack at the top level:

.. list-table::
   :header-rows: 1

   * - Path
     - Start point
     - End point
     - Slack (ps)
   * - Fetch credit
     - ``u_seq/u_tbl/u_credit_tiles/u_entries`` count
     - ``u_fetch/g_port[1].g_lane[0].u_idx/credit_reg[39]``
     - 892.2
   * - Structure window pop
     - ``u_fetch/g_port[0].g_lane[1].u_str/pos_reg[0]``
     - ``u_fetch/g_port[1].g_lane[0].u_str/u_stage/head0_reg[100]``
     - 973.3

The pop path starts at the window position of one lane and ends at the head
register of another, so it runs from the fetch FIFO head through the
decoder's window and pop logic and back into the fetch buffer. Neither path
is close to the limit, because the neighbouring unit drives it from a
register through less logic than the 750 ps that the unit runs assume. The
run is flattened, so a cell of the path is named only where it is a register,
and synthesis could optimize across the unit boundaries.

Not covered
-----------

These runs stop at synthesis. Placement, clock tree, routing and parasitic
extraction were not run, so wire delay, clock skew and the reset tree are not
in the figures, and hold was not checked because it needs the fast corner and
a clock tree. ``mw_rd_mgr`` and ``mw_pwr`` were timed only inside
``mw_fetch`` and ``mw_cmd``.
