Timing
======

Every unit of the engine must run at 400 MHz (2,500 ps) at the slow corner of
the ASAP7 PDK. Each unit is synthesized on its own with the OpenROAD flow and
timed with OpenSTA before placement, so that a long path is found while the RTL
can still be changed. The figures below come from the synthesized netlist
with ideal clocks and no wire parasitics.

Running a unit
--------------

You synthesize and time one unit with the top-level target::

    make synth UNIT=mw_decode

The target runs Yosys through the flow with the slang front end on the files
of ``rtl/mw_rtl.f``, then OpenSTA on the netlist with the slow-corner (SS)
RVT libraries and the Liberty views of the fakeram7 and fakeregfile macros.
The macros are black boxes in synthesis, and their timing comes from the
Liberty views. A unit that has the ``LANES``, ``RD_PORTS`` or
``TILE_ENTRIES`` parameter is built with the values of the large build (16, 8
and 16,384). The flow runs on two cores (``NUM_CORES``).

The work folder is ``$(BUILD)/synth-<unit>``. The netlist is
``results/asap7/<unit>/base/1_2_yosys.v`` and the full timing report is
``sta.rpt``. The target prints a summary with the cell and macro counts, WNS,
TNS and the worst path of each path group, given as its start point, end
point, logic depth and slack. The logic depth counts the cells between the
launching and the capturing element, buffers included.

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
<<<<<<< HEAD
9.8 ps on a path from the ``abort`` input and met timing after the change
described below. Its figures are from the run on the RTL with SECDED and
same-entry merging. The second run, without them, had 291,914 cells, 993.2 ps
of register slack and 271.9 ps of port slack. ``mw_comb`` first failed by
19.5 ps on a path from a picked context through its position register and
incrementer; each context now advances its own position, and its figures are
from the second run. Synthesis of ``mw_ybuf`` had
not finished after 55 minutes, when ABC was still mapping ``u_flags``
(``mw_ybuf_flags``). That module keeps ``written_reg`` and ``pending_reg`` as
16,384-bit vectors of flops that are read and written at a row index.
=======
9.8 ps on a path from the ``abort`` input; the RTL was changed and the figures
below are from the second run. Synthesis of ``mw_ybuf`` first did not
finish after 55 minutes, when ABC was still mapping 16,384-bit vectors of
row flags in ``mw_ybuf_flags``. Those flags were replaced by row tile tags in
the bank words and a per-port row progress, and the run below finished in 55
minutes on a shared machine.
>>>>>>> ybuf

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
     - 492,007
     - 344
     - 0
     - 0
     - 1,241.1
     - 258.3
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
     - Unnamed flop in ``g_port[3].u_yold``
     - ``g_port[3].u_xld/room_reg[5]``
     - 26
     - 1,241.1
   * - ``mw_fetch``
     - input
     - ``s_credit_valid``
     - ``g_port[0].g_lane[0].u_val/credit_reg[34]``
     - 16
     - 258.3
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

<<<<<<< HEAD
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

Three more port paths have little slack. In ``mw_comb`` the ``abort`` input
resets the free list's context numbers through 37 cells (50.8 ps). In ``mw_decode`` the pop of a structure
=======
The ``mw_ybuf`` figures were measured before the banks and SECDED logic
moved from ``mw_ybuf`` into ``mw_ybuf_store``, a change of hierarchy only,
and before the bank sweep wrote every slice at once, which adds one OR gate
to each slice enable. The ``mw_cmd`` and ``mw_wr_mgr`` figures were measured
before the ECC registers and the write error address were added, and those
two units have not been timed again.
Its worst port path runs from ``job_beta`` through the zero test of β, the
writeback's room check and the frontier issue into the group address. At
the top level ``job_beta`` comes from a register of ``mw_seq``. Its worst
output path, from ``abort`` to ``s_upd_ready``, has 222.7 ps of slack.

Two more port paths have little slack. In ``mw_decode`` the pop of a structure
>>>>>>> ybuf
FIFO depends through 20 cells of ``g_front[8].u_window`` and the pop logic on
the head data of the FIFO (116.0 ps). In ``mw_fetch`` the credit counters of
the value streams take 16 cells from ``s_credit_valid`` (258.3 ps). At the top
level these paths join the logic of the neighbouring unit, so you should check
them there first.

Not covered
-----------

These runs stop at synthesis. Placement, clock tree, routing and parasitic
extraction were not run, so wire delay, clock skew and the reset tree are not
in the figures, and hold was not checked because it needs the fast corner and
a clock tree. The top level ``mw_spmv_top`` and the small build were not
synthesized. ``mw_rd_mgr`` and ``mw_pwr`` were timed only inside ``mw_fetch``
and ``mw_cmd``.
