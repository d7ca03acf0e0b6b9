Timing
======

The engine runs on one clock, ``clk``, and every path must meet 400 MHz
(2,500 ps) at the slow corner of the ASAP7 PDK. Each unit is synthesized
with the OpenROAD flow and timed with OpenSTA before placement, and the top
level is synthesized to time the paths between units. Layout runs unit by
unit and is timed at the slow and the fast corner. Synthesis, layout and the
gate-level runs read one configuration, ``syn/config.mk``, and one set of
constraints, ``syn/constraint.sdc``.

Constraints
-----------

``syn/constraint.sdc`` is read by synthesis, by OpenSTA and by every step of
layout. Times are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,500 ps period and 50 ps uncertainty. A unit without a clock port
       gets a virtual ``clk`` of the same period and uncertainty.
   * - Maximum input and output delay
     - 750 ps (30% of the period) on every data port
   * - Minimum input and output delay
     - 20 ps on every data port
   * - Virtual clock ``clk_io``
     - 2,500 ps period and 50 ps uncertainty, in a unit run with a clock
       port only, as the reference of the maximum port delays
   * - ``qreq_n``
     - False path
   * - ``rst_n``
     - Timed from its input delay like every other data port. Synthesis
       timing (``syn/sta.tcl``) takes its buffers and inverters as ideal,
       and layout times its buffered tree.

At the top level every port delay is taken from the ideal edge of ``clk``,
and the 750 ps budgets stand for the logic outside the engine. In a unit run
the budgets bound the unit's own port paths and nothing more. A path from a
flop to an output may take up to 1,700 ps (the period less the uncertainty
and the 750 ps budget), and the neighbouring unit's path from that input to
a flop may take as much again. Two units that each meet their budgets can
therefore still miss the clock on the path that joins them. A path from an
input straight to an output passes both budgets and has 950 ps for its
logic.

The paths between units are bounded only by the runs that synthesize a whole
build (Small build, whole and Large build, whole, under Results), which have
ideal clocks and no wire delay. The run with black boxes bounds the paths
among the units that it keeps. Layout runs unit by unit against the same
budgets, so a layout bounds only the paths inside its own unit.

In a unit run with a clock port the minimum delays are taken from the clock
at the unit's first flop (``-reference_pin``), because inside the top level
every unit port is driven or captured by a flop on the same clock tree. A
minimum delay taken from the ideal edge would be shorter than the unit's own
clock tree after clock tree synthesis, and hold repair would then add a
buffer chain as long as the insertion delay to every input bit. OpenSTA
keeps one reference pin per port and clock edge, so the maximum delays of a
unit run move to the virtual clock ``clk_io``. It has the period and
uncertainty of ``clk`` and no latency, so every setup check is the same as
on the ideal edge of ``clk``. The SDC stops with an error in a unit that
holds a clock gate, because its first flop could then sit below the gate.
No unit holds one, as the gates are instantiated at the top level.

``mw_ecc_enc`` and ``mw_ecc_dec`` have no clock port and no flop. They sit
between flops of their parent, so the SDC gives them a virtual ``clk`` and
takes every port delay from its ideal edge, as at the top level.

``qreq_n`` is asynchronous to ``clk`` and reaches only the first flop of the
two-flop synchronizer in ``mw_pwr``. A setup or hold check on it has no
meaning, and hold repair would only pad it, so every path from it is false.

``rst_n`` is synchronous and is timed like any other input, from its
750 ps input delay. Its fanout is buffered only in placement, so synthesis
timing treats its network as ideal. OpenSTA accepts ``set_ideal_network``
but ignores it, so ``syn/sta.tcl`` walks the network from the port through
every cell whose inputs all lie on it (the buffers and inverters that
synthesis inserts) and gives those cells zero delay and zero output
transition (``set_assigned_delay`` and ``set_assigned_transition``). Every
gate that combines ``rst_n`` with other logic, and every flop and output
that it reaches, is then timed from the port's input delay with no fanout
delay. Among those gates are the unit clock gate enables of ``mw_pwr``
(``unit_en``), the decoder's advance, the fetch's lane and credit takes and
the combiner's order ready. ``sta.rpt`` gives the number of cells taken as
the network.

The delay of the buffered reset tree is timed only in layout, which runs
unit by unit. No run times the tree inside the units that are not laid out
(see Layout results) or across the top level, so the reset paths there, the
paths from ``rst_n`` to the clock gate enables among them, are timed only
with the network ideal. Every path from ``qreq_n`` is false, as above, so
the first flop of its synchronizer is timed on its reset term alone. No
other endpoint of a unit run is expected to be unconstrained.

Paths are reported in four groups: from a data input other than ``rst_n``
(``input``), from ``rst_n`` (``rst_n``), to an output port (``output``), and
between flops and macros (``clk``). A path from an input to an output
belongs to its input group and to ``output``.

Running synthesis
-----------------

You synthesize and time one unit with::

    make synth UNIT=mw_decode

The target runs Yosys through the flow with the slang front end on the files
of the build's file list (``rtl/mw_large.f`` or ``rtl/mw_small.f``, with the
lists they include), then OpenSTA on the netlist with the slow-corner (SS)
RVT libraries and the Liberty views of the fakeram7 and fakeregfile macros.
The macros are black boxes in synthesis, and their timing comes from the
Liberty views. A unit that has the ``LANES``, ``RD_PORTS`` or
``TILE_ENTRIES`` parameter is built with the large build's values (16, 8
and 16,384) unless you set ``BUILD_KIND=small`` (4, 2 and 4,096). slang
ignores a parameter that the top module does not declare, so one set serves
every unit. ``PARAMS`` sets other parameters of the unit as name and value
pairs. The SECDED units take the x word at their default width, and you
build them for the y word (64 data bits and the 8-bit row tile tag) with::

    make synth UNIT=mw_ecc_dec PARAMS="DATA_W 72"

The top level is synthesized like a unit, and the flow runs on two cores
(``NUM_CORES``)::

    make synth UNIT=mw_spmv_top BUILD_KIND=small

The work folder is ``$(BUILD)/synth-<build>-<unit>``, with the parameters of
``PARAMS`` appended (``build/synth-large-mw_ecc_dec-DATA_W-72``). The netlist
is ``results/asap7/<unit>/base/1_2_yosys.v``, the cells of every module are
in ``reports/asap7/<unit>/base/synth_stat.txt`` and the full timing report
is ``sta.rpt``. The target prints a summary with the cell and macro counts,
WNS, TNS, the clock gating checks and the worst path of each group, given as
its start point, end point, logic depth and slack. A unit without an
``rst_n`` port prints ``path rst_n none``. The depth counts the cells
between the launching and the capturing element, buffers included.
The summary ends with the cells of every instance in the first two levels of
hierarchy that holds at least 1% of them.

The target fails when OpenSTA stops early, when a summary line is missing or
does not parse, when a unit with ``rst_n`` has no timed path from it
(``path rst_n untimed``), when a gate enable is untimed, when a pattern of
``THROUGH`` or a pair of ``BETWEEN`` (below) has no timed path, and when any
slack in the summary is negative. You can time a netlist again without synthesis, for
example after a change to ``syn/sta.tcl``, with ``make -C syn sta`` and the
same ``BUILD``, ``UNIT``, ``BUILD_KIND``, ``PARAMS``, ``THROUGH`` and
``BETWEEN``. It writes over the ``sta.rpt`` of the synthesis run.

Hierarchy and shared modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A run without black boxes is hierarchical (``SYNTH_HIERARCHICAL``). The flow
keeps every module that it estimates at 1,000 NAND2 equivalents or more (the
platform's ``SYNTH_MINIMUM_KEEP_SIZE``) and dissolves smaller ones into their
parent. The row accumulator's own logic therefore lands in the top level of
a whole build, while its pool (``u_pool``), context table (``u_ctx``),
reorder buffer (``u_rob``) and adders stay as modules, and the breakdown of
a whole build gives no total for the row accumulators.

``syn/config.mk`` turns on slang's instance caching (``SYNTH_SLANG_ARGS``),
so that each distinct module body is elaborated and mapped once and every
instance of it shares that one mapping. Without it slang names a module
after every instance path, and each of the 16 lanes, the row accumulators,
the read ports and both x buffer replicas would be mapped on its own. The
breakdown and the path names are still given per instance, and the instances
of one module have the same cell count.

Black-box runs
~~~~~~~~~~~~~~

``BLACKBOXES`` names modules that synthesis leaves as black boxes, so that
the paths among the other units of the top level can be timed in far less
time than a whole build takes::

    make synth UNIT=mw_spmv_top BUILD=build/partial \
      BLACKBOXES="mw_xbuf mw_ybuf mw_comb mw_lane mw_racc"

Use a separate ``BUILD`` for such a run, because its work folder has the
name of the whole top level. A run with black boxes is flattened, because
the flow's hierarchy pass needs a cell cost for every module, so it gives no
breakdown by instance.

A black box leaves out every path that enters or leaves it. Those paths are
the port paths of the unit runs, each timed against its 750 ps budget, and
they are joined with the logic of the neighbouring unit only in a whole
build. An endpoint fed only by a black box is unconstrained in such a run.

Two more variables name paths to report. ``THROUGH`` names pins or nets, and
the summary gives the worst path through each. In a hierarchical run you
name instance pins (``u_fetch/s_credit_valid``). A flattened netlist keeps
only some of the nets between units and joins the levels of a name with a
dot, so there you name the pins of registers (``u_fetch.*credit_reg*/D``).
A hierarchical pattern has no match in a flattened netlist, and the target
then fails after printing every other summary line.

``BETWEEN`` names pairs of instances as ``from:to``, and the summary gives
the worst path from the flops and macros of the first to those of the
second. In a flattened run this times the paths between units without any
net of their ports, and a pair that names one instance twice
(``u_fetch:u_fetch``) gives the worst path inside it. The commands for the
large build are under Large build with black boxes.

Clock gating checks
-------------------

``mw_pwr`` gates the clock of every datapath unit through ``mw_clk_gate``,
one gate per unit in ``g_gate`` of the top level: the fetch, the decoder,
the combiner, the x buffer, the y buffer, the write manager and one per
lane, 22 gates in the large build and 10 in the small build. With
``MW_ASAP7_CELLS`` defined, as ``syn/config.mk`` does, each gate is the
platform's ``ICGx1_ASAP7_75t_R`` cell, so synthesis infers no latch and
OpenSTA checks the setup of every enable pin (``ENA``) against the rising
clock edge. Simulation, lint and elaboration use the behavioural latch of
``mw_clk_gate`` instead.

The gating checks belong to the ``clk`` group, and the summary also gives
them on their own in a ``gating`` line, with the number of gates, the number
whose enable has no timed path and the worst slack. A gate whose enable has
no timed path fails the target, because its check was not made. ``sta.rpt``
lists the slack of every gate, and a unit without gates prints
``gating none``.

The fetch's gate has the least slack in every run, because its wake term
ORs many transfers, among them the sequencer's abort, every read data valid
and every structure pop.

Layout
------

You lay out one unit with the stock OpenROAD flow, from the same
``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis::

    make pnr UNIT=mw_fp_add
    make pnr UNIT=mw_ybuf_bank BUILD_KIND=small

The target runs synthesis, floorplan, placement, clock tree synthesis,
global and detailed routing and the finishing step in
``$(BUILD)/pnr-<build>-<unit>`` at 2,500 ps, and times the design at the
slow (``WC``) and the fast (``BC``) corner. The flow runs as it ships,
except for the macro placement scripts and hold repair hooks that
``syn/config.mk`` names for single units (Utilization and macro placement,
Hold margins). The LEF and Liberty views of the fakeram7 and
fakeregfile macros are read as additional views, and their GDS may be empty.
Every macro has a halo of 2 um, and the platform's power grid connects its
supply pins on M4 to the M5 stripes that cross it.

The target passes when every net is routed with no DRC violation, no setup
or hold slack is negative at either corner, and every instance, macros
included, is on the ``VDD`` and ``VSS`` grids.

Utilization and macro placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two buffer banks and the x buffer replica (``mw_ybuf_bank``,
``mw_xbuf_bank`` and ``mw_xbuf_replica``) are placed at 30% core utilization
and a placement density of 0.50, so that the macros, their halos and the
channels between them fit the core with room for the cells. Every other unit
is placed at 40% and 0.55, the large build's ``mw_seq`` with its six
register file macros included.

In the large build the table store of ``mw_seq`` holds its beats in six ``fakeregfile_32x46``
macros (6.08 by 16.8 um, pins on one long edge), whose write data come
straight from the ports. The flow's macro placer put two of
them with their pin edges to the core edge, where the ports also enter.
``syn/pnr_seq_macros.tcl`` therefore places them in two columns of three at
the centre of the core, the left column mirrored so that both pin edges face
a 20 um channel that carries the 256-bit beat bus. Rows are two halos apart.
Every core edge is left to the 3,778 ports. A first version backed the
columns onto the left and right core edges and kept the ports off the edge
beside them, but the pin placer then found 3,594 positions for the 3,778
ports (``PPL-0024``).

The small build's x buffer bank is placed at 20% instead. At 30% its core is
85 um square, which holds one row of its six 42 um macros, while six columns
with their channels need 100 um, and ``syn/pnr_macros.tcl`` stops with an
error. At 20% the core is about 104 um square and holds two rows.

The flow's macro placer packed the y buffer bank's macros against the core
edge with their clock pins facing it, where the halos left no row for the
clock buffers, and detailed placement after clock tree synthesis failed. The
macros of both buffer banks are therefore placed by ``syn/pnr_macros.tcl``
(the flow's ``MACRO_PLACEMENT_TCL``). In name order each column of the array
holds one slice and each row one word. The columns are paired, and the left
column of a pair is mirrored, so that the pins of both face a 14 um channel
that holds the read multiplexer, the SECDED decoder and the clock buffers.
Pairs and rows are two halos apart, and the array is centred on the core.
The flow's macro placer then finds every macro fixed and leaves it in place.

The banks declare no build parameter, and their defaults are the large
build's depths. ``syn/config.mk`` therefore passes ``ROWS`` to a bank that
is the top of a run, the tile's entries over the banks of its buffer, so
that each build's bank is built as its buffer builds it. Both banks are made
of slices of 256 rows of ``fakeram7_256x32`` macros, with one sleep input
per slice. The y buffer bank (80-bit word with the 8-bit tag) has 2,048 rows
and 24 macros in the large build and 1,024 rows and 12 macros in the small
build. The x buffer bank (72-bit word) has 1,024 rows and 12 macros in the
large build and 512 rows and 6 macros in the small build. The x buffer bank
holds the SECDED code words but not their encoder and decoder, which sit in
``mw_xbuf_replica``, while the y buffer bank holds its decoder. The work
folder names the build, so the two builds' banks are laid out side by side.

Hold margins
~~~~~~~~~~~~

Hold is repaired after clock tree synthesis and after global routing, within
the flow's default budget of buffers (20% of the instances) unless a unit's
row below gives another. Detailed
routing and extraction still move the slack of a repaired path by a few
picoseconds, so ``HOLD_SLACK_MARGIN`` makes the repair leave every path that
much clear of the check.

.. list-table::
   :header-rows: 1

   * - Units
     - Margin
     - Reason
   * - Every other unit
     - 10 ps
     - Repaired to zero, the adder's ``out_data_reg`` ended 0.8 ps short at
       the fast corner on the path through its own enable multiplexer,
       after routing had moved it.
   * - ``mw_seq`` (small build)
     - 10 ps after clock tree synthesis, 20 ps after global routing
     - Repaired to 10 ps, the input-to-flop path from ``s_job_ttaddr[8]`` to
       ``ttaddr_reg[8]`` ended 1.9 ps short at the fast corner, because
       detailed routing moved the clock skew between that flop and the
       reference flop of the port delays. With 13 ps or 20 ps for both
       repairs, the repair after clock tree synthesis stopped at the flow's
       limit of buffers (6,827) with paths such as ``s_job_beta[12]`` to
       ``job_beta[12]`` still 6.4 ps below zero. The larger margin therefore
       applies after global routing only (``syn/pnr_grt_hold_margin.tcl``).
   * - ``mw_ybuf_bank`` (large build), ``mw_xbuf_replica``
     - 30 ps
     - Repaired to 10 ps, the large y buffer bank ended 4.8 ps short at the
       fast corner on a path from the row ports through the bank select to a
       macro's ``ce_in``, after detailed routing had moved its wires.
   * - ``mw_xbuf_bank`` (both builds)
     - 20 ps
     - The write data and row ports drive the macro pins directly against a
       macro hold time of 50 ps. With a write path per half, 292 endpoints
       of the small build and 500 of the large one start short, the worst
       70 ps and 113 ps below zero, and the repair after clock tree synthesis
       inserts 1,260 and 1,787 buffers (39% and 36% of the instances). That
       repair may therefore insert buffers up to 50% of the instances
       (``MW_MAX_BUFFER_PERCENT`` through ``syn/pnr_buffer_limit.tcl``),
       because it stopped at the flow's 20% and at 30%.
   * - ``mw_ybuf_bank`` (small build)
     - 20 ps
     - The write data and row ports drive the macro pins directly against a
       macro hold time of 50 ps. In this small core most instances are tap
       cells, and at 30 ps the repair stopped at the flow's limit of buffers.
   * - ``mw_wr_mgr``
     - 5 ps
     - About 1,900 endpoints on the flops of the AXI write channel and the
       track FIFO start up to 24.4 ps short. At 10 ps the repair stopped at
       the flow's limit of buffers with every endpoint 4.5 ps or more above
       zero.

Four units need more than a margin, each through a hook of the flow that
``syn/config.mk`` names for that unit alone:

* The small build's ``mw_seq`` raises ``HOLD_SLACK_MARGIN`` to
  ``MW_GRT_HOLD_MARGIN`` (20 ps) for the repair after global routing.
  ``syn/pnr_grt_hold_margin.tcl`` runs before that step
  (``PRE_GLOBAL_ROUTE_TCL``), so the repair after clock tree synthesis keeps
  the default 10 ps.

* The x buffer bank repairs hold after clock tree synthesis with a budget
  of 50% of the instances, for the reason in its row above, through the
  same hook as the write manager.
* The write manager repairs hold after clock tree synthesis with a budget
  of 30% of the instances (``MW_MAX_BUFFER_PERCENT``).
  ``syn/pnr_buffer_limit.tcl`` (``PRE_CTS_TCL``) wraps the flow's
  ``repair_timing`` to pass ``-max_buffer_percent``, for which the flow has
  no setting. With the stop input, at 20% the repair stopped after 2,359
  buffers in both builds with every endpoint 1.1 ps or more above zero,
  short of the 5 ps margin, and at 30% it inserted 2,617.
* The large build's ``mw_seq`` repairs hold after global routing with 90 ps
  of hold uncertainty at the clock pins of its six macros
  (``MW_MACRO_HOLD_UNCERTAINTY``), 40 ps above the clock's.
  ``syn/pnr_macro_hold.tcl`` runs before global routing
  (``PRE_GLOBAL_ROUTE_TCL``) to set it and again after the repair
  (``POST_GLOBAL_ROUTE_TCL``) to remove it, before the step writes its
  constraints, so detailed routing and every report see the SDC unchanged.
  The table store's write data reach the macros from the unit's ports
  through buffers alone, and after a repair to 10 ps detailed routing took
  25 ps from them. A margin of 35 ps for the whole unit instead found 8,510
  endpoints short after global routing and would have passed the flow's
  limit of buffers.

The default budget is enough for most units of logic, because the minimum
port delays are taken from the unit's own clock tree (see Constraints), so
only paths shorter than a flop's hold time and the 50 ps uncertainty need
buffers. The write manager is the exception, because its write data and
track FIFO inputs reach their flops through little or no logic. Note that
its 5 ps margin leaves little room. After routing its worst hold slack is
4.3 ps at the fast corner, on a track FIFO flop that holds its own value
through its enable.

Corner reports
~~~~~~~~~~~~~~

The flow's own reports merge the worst slack and TNS over the corners. After
the finishing step it runs ``syn/pnr_corners.tcl``
(``POST_FINAL_REPORT_TCL``), which writes the worst setup and hold slack
and the TNS of each corner to ``reports/asap7/<unit>/base/6_corners.rpt``
and the five worst setup and hold paths of each corner to
``6_corner_paths.rpt`` in the same folder. The same hook runs
``check_power_grid`` on ``VDD`` and ``VSS``, which fails when a grid shape
or the supply pin of any instance is not connected, and records the outcome.
``syn/pnr_report.py`` then reads ``6_corners.rpt``, the flow's metrics of
the routing and finishing steps and the power section of the finishing
report, and prints a summary. Its ``corner`` lines give the worst setup and
hold slack and the TNS of each corner after parasitic extraction, and the
other lines give the DRC violations left by detailed routing, the core area
and the fraction of it that cells and macros cover, the standard cells as
the flow counts them after finishing, the macros, the total power of each
corner with the flow's default switching activity, and ``connected`` or
``unconnected`` for each supply grid. It fails when a report or a section is
missing, when a line does not parse, when detailed routing leaves a DRC
violation, when any slack is negative and when an instance is off either
grid. ``make -C syn pnr-report UNIT=<unit>`` prints the summary of a
finished run again.

Gate-level simulation
---------------------

Floating-point units
~~~~~~~~~~~~~~~~~~~~

You simulate the routed netlist of the adder or the multiplier with Icarus
Verilog once its layout has finished::

    make gate UNIT=mw_fp_add

The target reads ``results/asap7/<unit>/base/6_final.v`` from the layout's
work folder, with the platform's RVT cell models and ``empty.v``, and runs
``dv/unit/fp/tb_fp_gate.v`` in zero delay. The flops of the cell models
start unknown. The bench holds ``rst_n`` low for four cycles with every other
input unknown, and fails unless ``out_valid`` is low at the end of reset and
known in every cycle after it. It then issues the vectors that the unit
test's generator (``dv/unit/fp/gen_vectors.py``) writes for the first seed
of ``dv/tests/cases/fp_seeds.txt``, 100 random operand pairs per format
(``GATE_COUNT``) and the special-value pairs of both formats, 848 vectors in
all. About one cycle in eight is left idle with random data on the inputs,
and a binary32 operation carries random upper halves, as in the unit test.
Every result is compared with SoftFloat's and must come exactly 6 cycles
after its operands. The target fails when the netlist is missing, when
Icarus cannot build the bench, when ``out_valid`` is unknown, when a result
differs or comes late, and when the cycle watchdog ends the run before every
vector is checked. Its work folder is ``$(BUILD)/gate-<build>-<unit>``.

Icarus reports three ``ifnone`` specify paths of the sequential cell models
as not supported while it builds the bench. Those paths have zero delay and
the bench runs without timing, so they are not needed.

Small build's top level
~~~~~~~~~~~~~~~~~~~~~~~

The small build's top level is simulated from its synthesized netlist, with
the same cell models and the macro models of ``dv/models``::

    make synth UNIT=mw_spmv_top BUILD_KIND=small
    make gate UNIT=mw_spmv_top BUILD_KIND=small

The target reads ``results/asap7/mw_spmv_top/base/1_2_yosys.v`` from the
work folder of the synthesis run, or the netlist that you name in
``GATE_NETLIST``, and runs ``dv/gate/tb_gate_top.v`` in zero delay. Its work
folder is ``$(BUILD)/gate-small-mw_spmv_top``. The bench holds ``rst_n`` low
for eight cycles, the longest reset of the top-level testbench and twice the
interface specification's minimum. ``test_en`` is low, ``qreq_n`` high and
every other input idle, and the flops start unknown. In the first cycle
after reset the bench requires 17 control output bits to be known and
prints each one that is not: ``s_apb_pready``, ``s_apb_pslverr``, the
``arvalid``, ``arlock`` and ``rready`` of both read ports, the ``awvalid``,
``awlock``, ``wvalid``, ``wlast`` and ``bready`` of the write port, ``irq``,
``qaccept_n``, ``qdeny`` and ``qactive``. None of ``pready``, ``arvalid``,
``rready``, ``awvalid``, ``wvalid`` and ``bready`` may be high in the last
reset cycle.

The bench then runs the case ``small_gate_top``, one 16 by 16 binary64 job
with 43 nonzeros in one tile, α 1.5 and β 0.5. ``dv/gate/gate_case.py``
turns the packed image into ``$readmemh`` files and takes the expected y and
product count from the reference model's dump of ``make model-check``. The
bench reads ``ID`` and ``BUILD``, writes both rings, ``IRQ_ENABLE`` and
``CTRL.ENABLE`` and rings the doorbell as the interface specification
describes. Its read subordinate serves each port in order from the image
after 24 cycles, and its write subordinate stores every byte and answers each
burst after 8 cycles. After the interrupt it reads ``IRQ_STATUS``,
``STATUS``, ``DRING_CONS``, ``CRING_WR``, ``CNT_JOBS`` and ``CNT_NNZ_LO``,
and compares every y word and the record's tag, status, unit, detail and
nonzero count with the model. The record's cycle count must be known and
nonzero. Every burst must follow the burst rules, every written byte must
lie in the y rows or the completion slot and be written once, and the
control outputs must stay known. The run fails on any of these, and the
cycle watchdog stops it at cycle 3,000. The last line is
``gate-top: PASS`` or a line that begins ``gate-top: FAIL``.
``GATE_ARGS=+reset_only`` stops after the reset check, and
``GATE_ARGS=+verbose`` lists every burst.

``make gate-rtl`` runs the same bench and case on the RTL of
``rtl/mw_small.f``. It takes about 35 seconds and is part of ``make test``.
Icarus cannot read the bound checkers of ``dv/chk`` (it stops on their
concurrent assertions), so both runs leave them out. The run time and peak
memory of the netlist run are given under Gate-level results.

You trace an unknown value with a waveform. ``GATE_BUILD_ARGS`` passes
arguments to ``iverilog``, and with ``-DMW_GATE_DUMP`` set to the argument
list of ``$dumpvars`` the bench writes ``tb_gate_top.vcd`` to its work folder
between the cycles of ``+dump_from`` and ``+dump_to``::

    make gate UNIT=mw_spmv_top BUILD_KIND=small \
      GATE_BUILD_ARGS="-DMW_GATE_DUMP=2,u_dut" GATE_ARGS="+dump_from=0 +dump_to=450"

``2,u_dut`` takes the top level and the first level of every unit, and
``0,u_dut.u_seq`` every level of one unit. ``make gate-rtl`` takes the same
variables, so you can compare the netlist's waveform with the RTL's.

A netlist simulated in zero delay from unknown flops is more pessimistic
than the RTL. Where the mapped logic combines an unknown bit with its own
inverse, as in ``(a & b) | !(a & b)``, the result is 1 for every value of
the bit, but the cell models give unknown. An unknown that the RTL masks can
therefore reach a control output in the netlist run, and a waveform is
needed to tell such a case from a register without reset. The RTL keeps the
operands of such logic known where it matters, and the microarchitecture
guide's Reset section lists the registers concerned. To check a fix in one
unit without synthesizing the top level again, you can synthesize the unit
alone and put its modules in place of the unit's modules in a copy of the
top-level netlist.

Results
-------

Every figure below names the make target that measured it and the commit.
Synthesis figures are at the slow corner at 2,500 ps, with ideal clocks and
no wire parasitics. A WNS of 0 means that no path has negative slack. The commits of the unit runs and of the whole
builds hold the RTL below.

.. list-table::
   :header-rows: 1

   * - Commit
     - RTL
   * - 3f31e02
     - The release RTL
   * - 02b2e02
     - The release RTL, with the ``rtl/`` and ``syn/`` of 3f31e02
   * - caf3bb2
     - The release RTL with the transfer watchdog, with the ``rtl/`` and
       ``syn/`` of 360e838
   * - 9871bc7
     - Minor revision 1 with the pending resume mask, and ``rst_n`` timed in
       synthesis. The units timed on it have their current ``rtl/`` there
   * - 6143cf0, 94e420d
     - The same with the column check counters and the x load into both
       halves
   * - 2bb148d
     - The current RTL, with the fetch's x chunk entries reset through AND
       cells of their own

Units
~~~~~

Every unit of the large build is synthesized alone with ``make -C syn synth
UNIT=<unit>`` and timed with ``make -C syn sta UNIT=<unit>`` (the SECDED
units of the y word with ``PARAMS="DATA_W 72"``). The input and output
slack are those of the worst path from a data input other than ``rst_n``
and to an output, each through a 750 ps port budget. The ``rst_n`` slack is
that of the worst path from the reset, with its network ideal (see
Constraints). The SECDED units have no flop and no reset, so their only
paths run from an input to an output.

The rows of ``mw_seq``, ``mw_fetch``, ``mw_lane`` and ``mw_xbuf`` come from
runs on 6143cf0, each with a TNS of 0. The other rows come from runs on
9871bc7, which hold the RTL of f33e452. No run reported an unconstrained
endpoint.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - WNS (ps)
     - Register slack (ps)
     - Input slack (ps)
     - Output slack (ps)
     - ``rst_n`` slack (ps)
     - Commit
   * - ``mw_cmd``
     - 32,238
     - 0
     - 0
     - 1,242.0
     - 460.0
     - 460.0
     - 836.1
     - 9871bc7
   * - ``mw_pwr``
     - 467
     - 0
     - 0
     - 2,112.3
     - 785.9
     - 785.9
     - 836.1
     - 9871bc7
   * - ``mw_seq``
     - 40,131
     - 6
     - 0
     - 1,338.0
     - 877.7
     - 817.7
     - 817.7
     - 6143cf0
   * - ``mw_rd_mgr``
     - 10,763
     - 0
     - 0
     - 1,502.0
     - 569.6
     - 569.6
     - 676.3
     - 9871bc7
   * - ``mw_fetch``
     - 391,526
     - 349
     - 0
     - 1,143.8
     - 501.4
     - 664.3
     - 500.9
     - 6143cf0
   * - ``mw_decode``
     - 137,679
     - 0
     - 0
     - 772.2
     - 50.5
     - 50.5
     - 463.6
     - 9871bc7
   * - ``mw_lane``
     - 46,375
     - 0
     - 0
     - 1,045.9
     - 555.3
     - 555.3
     - 702.1
     - 6143cf0
   * - ``mw_fp_mul``
     - 26,542
     - 0
     - 0
     - 997.9
     - 1,537.8
     - 1,600.6
     - 1,658.3
     - 9871bc7
   * - ``mw_racc``
     - 57,645
     - 0
     - 0
     - 1,336.3
     - 801.6
     - 801.6
     - 826.9
     - 9871bc7
   * - ``mw_fp_add``
     - 5,663
     - 0
     - 0
     - 1,276.1
     - 1,537.8
     - 1,600.6
     - 1,658.3
     - 9871bc7
   * - ``mw_comb``
     - 309,348
     - 5
     - 0
     - 246.6
     - 741.9
     - 741.9
     - 870.1
     - 9871bc7
   * - ``mw_xbuf``
     - 435,203
     - 384
     - 0
     - 869.3
     - 216.5
     - 250.5
     - 483.0
     - 6143cf0
   * - ``mw_ybuf``
     - 326,965
     - 207
     - 0
     - 775.9
     - 84.8
     - 529.6
     - 326.6
     - 9871bc7
   * - ``mw_wr_mgr``
     - 10,442
     - 0
     - 0
     - 1,609.7
     - 719.7
     - 719.7
     - 926.6
     - 9871bc7
   * - ``mw_ecc_enc``, x and y word
     - 138 and 156
     - 0
     - 0
     - No flop
     - 704.8 and 704.0
     - 704.8 and 704.0
     - No reset
     - 9871bc7
   * - ``mw_ecc_dec``, x and y word
     - 431 and 485
     - 0
     - 0
     - No flop
     - 338.7 and 345.2
     - 338.7 and 345.2
     - No reset
     - 9871bc7

In ``mw_cmd`` the watchdog (``u_wdog``) takes 544 cells, the worst register
path runs from ``u_regs/u_cnt/rd_beats_reg[7]`` through 20 cells into
``rd_count_reg[58]``, and the worst port path runs from ``s_apb_paddr[9]``
to ``s_apb_prdata[28]`` through 10 cells. The worst port path of
``mw_wr_mgr`` runs from ``m_axi_wr_wready`` to ``s_rec_ready`` through 6
cells.

Most of the worst ``rst_n`` paths end at handshake and enable terms. In
``mw_pwr`` the reset reaches the clock gate enable ``unit_en[3]`` through 5
cells, and the same path ends at ``m_unit_en[3]`` of ``mw_cmd``. In
``mw_decode`` it reaches ``m_str_pop[4]`` through the stream pop logic (12
cells), in ``mw_rd_mgr`` it reaches ``s_req_ready[3]``, and in
``mw_wr_mgr`` it reaches ``m_axi_wr_bready``. The tightest is that of
``mw_ybuf``, which runs from ``rst_n`` through 29 cells of the writeback's
group issue and address increment into ``u_wb/group_addr_reg[47]``.

The worst path of each group in the runs on 6143cf0 is listed below. A
group that shares its worst path with another is given on one row.

.. list-table::
   :header-rows: 1

   * - Unit
     - Group
     - Start
     - End
     - Cells
   * - ``mw_seq``
     - Register
     - ``start_reg``
     - ``u_tbl/u_walk_tiles/want_addr[33]``
     - 23
   * - ``mw_seq``
     - Input
     - ``m_lane_ready``
     - ``s_tbl_rsp_ready``
     - 3
   * - ``mw_seq``
     - Output and ``rst_n``
     - ``rst_n``
     - ``m_xload_valid``
     - 3
   * - ``mw_fetch``
     - Register
     - A flop of the burst tracking FIFO (``g_port[6].u_mgr/u_track``)
     - ``err_addr_reg[28]``, which drives ``m_rd_err_addr[28]``
     - 27
   * - ``mw_fetch``
     - Input
     - ``s_credit_valid``
     - ``g_port[0].g_lane[0].u_idx/credit_reg[35]``
     - 15
   * - ``mw_fetch``
     - Output
     - ``job_prec``
     - ``m_val_valid[0]``
     - 7
   * - ``mw_fetch``
     - ``rst_n``
     - ``rst_n``
     - ``g_port[0].g_lane[0].u_idx/credit_reg[35]``
     - 19
   * - ``mw_lane``
     - Register
     - ``u_mul/in_prec_reg``
     - ``u_mul/part_reg[137]``
     - 30
   * - ``mw_lane``
     - Input and output
     - ``abort``
     - ``s_val_ready``
     - 10
   * - ``mw_lane``
     - ``rst_n``
     - ``rst_n``
     - ``s_val_ready``
     - 6
   * - ``mw_xbuf``
     - Register
     - The fill count of a load FIFO
       (``g_replica[1].u_replica/g_bank[9].g_path[1].u_load_fifo``)
     - ``beat_sum_reg[6]``
     - 32
   * - ``mw_xbuf``
     - Input
     - ``s_xld_entry[1]``
     - ``beat_sum_reg[6]``
     - 31
   * - ``mw_xbuf``
     - Output
     - ``s_xld_entry[107]``
     - ``s_xld_ready[7]``
     - 15
   * - ``mw_xbuf``
     - ``rst_n``
     - ``rst_n``
     - ``m_xrsp_data[1000]``
     - 9

In ``mw_xbuf`` the worst input and register paths both end at
``beat_sum_reg[6]``, the count of load beats taken in the cycle. They pass
the acceptance of each read port's beat, which checks the room in the
write FIFOs of the beat's banks in its half and the beats of the ports
ranked above it, and then the sum of the accepted counts over the eight
ports. The worst output path runs through the same acceptance into
``s_xld_ready[7]``.

The small build's ``mw_cmd`` is synthesized alone with ``make -C syn synth
UNIT=mw_cmd BUILD_KIND=small``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - WNS (ps)
     - Register slack (ps)
     - Input slack (ps)
     - Output slack (ps)
     - ``rst_n`` slack (ps)
     - Commit
   * - ``mw_cmd``
     - Small
     - 22,026
     - 0
     - 1,259.5
     - 492.3
     - 492.3
     - 775.5
     - 9871bc7

The run times and peak memory of the units whose synthesis took more than a
minute are listed below, each on the commit of its row above. Each
synthesis ran on two flow cores, on a machine shared with layouts. On
6143cf0 the figures are those of the whole ``make -C syn synth`` and ``make
-C syn sta`` targets, measured with GNU ``time -v``. Every other unit took
under a minute in synthesis and under 10 seconds in timing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis
     - Timing
   * - ``mw_cmd``
     - 1 min 15 s, 237 MiB
     - 8 s, 261 MiB
   * - ``mw_seq``
     - 1 min 13 s, 297 MiB
     - 7 s, 306 MiB
   * - ``mw_fetch``
     - 1 min 24 s, 219 MiB
     - 58 s, 1.7 GiB
   * - ``mw_decode``
     - 3 min 45 s, 406 MiB
     - 36 s, 680 MiB
   * - ``mw_lane``
     - 1 min 58 s, 242 MiB
     - 6 s, 289 MiB
   * - ``mw_fp_mul``
     - 1 min 59 s, 230 MiB
     - 8 s, 217 MiB
   * - ``mw_racc``
     - 1 min 27 s, 203 MiB
     - 11 s, 328 MiB
   * - ``mw_comb``
     - 16 min 17 s, 636 MiB
     - 33 s, 1.2 GiB
   * - ``mw_xbuf``
     - 8 min 35 s, 587 MiB
     - 52 s, 1.7 GiB
   * - ``mw_ybuf``
     - 3 min 9 s, 362 MiB
     - 34 s, 1.2 GiB

The tightest port paths are those of ``mw_decode`` and ``mw_ybuf``. In
``mw_decode`` the path runs from ``s_str_data[55]`` through 20 cells of
window and pop logic to ``m_str_pop[32]``, and in ``mw_ybuf`` from
``job_beta[8]`` through 32 cells of the writeback into
``u_wb/group_addr_reg[47]``. At the top level ``job_beta`` and ``job_prec``
come from registers of ``mw_seq`` rather than through the 750 ps budget,
and the structure pop is timed with the fetch in the black-box run below.

In ``mw_fetch`` the first cell of the worst input path, the AND of
``s_credit_valid`` with the reset that forms the accepted credit, drives
208 inputs without a buffer before placement and takes 381.8 ps of the
path. The worst ``rst_n`` path reaches the same AND through four buffers of
the reset network, which are taken as ideal, and ends at the same flop.

The fetch's ports to the x buffer and the lanes face black boxes in the
top-level run with black boxes, so its port paths were read from the
netlist of the unit run on 6143cf0 with ``make -C syn sta UNIT=mw_fetch``
and the ``THROUGH`` patterns below. That run took 1 minute 14 seconds at
1.7 GiB and gave the same summary as the run without patterns. Every path
meets the clock. The worst lane outputs start at ``job_prec``, and the
data, entry and count outputs to the x buffer come straight from the flops
of the load FIFOs.

.. list-table::
   :header-rows: 1

   * - ``THROUGH`` pattern
     - Worst path
     - Slack (ps)
   * - ``m_val_valid*``, ``m_val_data*``
     - ``job_prec`` to ``m_val_valid[0]``, 7 cells
     - 664.3 and 689.7
   * - ``m_xld_valid*``
     - ``abort`` to ``m_xld_valid[0]``, 2 cells
     - 891.3
   * - ``m_str_count*``
     - ``g_port[0].g_lane[0].u_str/credit_reg[22]`` to ``m_str_count[0]``,
       10 cells
     - 1,055.5
   * - ``m_val_ready*``, ``m_idx_ready*``, ``m_xld_ready*``, ``s_str_pop*``
     - ``m_val_ready[0]`` into the room count of its value stream, 13 cells
     - 1,114.7, 1,194.9, 1,262.2 and 1,229.7
   * - ``m_idx_valid*``, ``m_str_data*``, ``m_idx_data*``
     - From a credit or position register of the stream to the port, 7 to
       8 cells
     - 1,249.6, 1,233.2 and 1,299.6
   * - ``m_xld_data*``, ``m_xld_entry*``, ``m_xld_count*``
     - From the load FIFO's output stage to the port, no cell
     - 1,600.6

Every update port of ``mw_ybuf`` ends in a two-entry skid whose ready is a
register. In the unit run on 9490dca the worst path into ``s_upd_ready``
starts at ``abort`` and passes only the final multiplexer (4 cells,
803.3 ps), read with ``THROUGH="s_upd_ready*"``.

Most of the large units' area is storage and arithmetic that their rates
need. ``mw_ram_1r1w`` uses a macro from 4,096 bits, so smaller arrays are
flops: the burst tracking FIFO of each read manager (32 bursts with their
client, 43-bit beat address and length, 1,600 bits), the row accumulator's
reorder buffer (32 rows of 79 bits, written at two places per cycle) and
value pool, the decoder's lane job FIFOs, and the 16-entry reorder buffer of
each x buffer lane, which is written twice per cycle by its own lane and so
cannot share a RAM. In the y buffer's unit run on 9490dca the eight
writeback multipliers and four writeback adders take about three quarters
of its cells.

Top level
~~~~~~~~~

The top level is timed in three runs: the small build whole, the large build
with its five largest kinds of unit as black boxes, and the large build
whole.

Large build with black boxes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The large build's top level is synthesized with ``mw_xbuf``, ``mw_ybuf``,
``mw_comb``, ``mw_lane`` and ``mw_racc`` left as black boxes, and then timed
again with the ``THROUGH`` and ``BETWEEN`` patterns of Black-box runs::

    make synth UNIT=mw_spmv_top BUILD=build/partial \
      BLACKBOXES="mw_xbuf mw_ybuf mw_comb mw_lane mw_racc"
    make -C syn sta UNIT=mw_spmv_top BUILD=$(pwd)/build/partial \
      THROUGH="u_fetch.*credit_reg*/D u_fetch.*u_str.u_stage.*head*/D" \
      BETWEEN="u_seq:u_fetch u_decode:u_fetch u_fetch:u_decode u_fetch:u_fetch"

The netlist holds ``mw_cmd`` with ``mw_pwr``, ``mw_seq``, ``mw_fetch`` with
its eight read managers, ``mw_decode``, ``mw_wr_mgr`` and the 22 unit clock
gates, so every path among them and to the ports is timed. That covers the
unit enables into the gates, the APB and Q-channel paths, the fetch credit
path from the sequencer and the decoder's structure pop, which runs from the
heads of the structure streams through the decoder and back into the fetch.
The flattened netlist names no cell of a path inside ``mw_fetch``, so the
``u_fetch:u_fetch`` pair gives the worst path inside the fetch without
telling whether it passes through the decoder.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Make target
     - ``make synth UNIT=mw_spmv_top BLACKBOXES="mw_xbuf mw_ybuf mw_comb
       mw_lane mw_racc"``, then ``make -C syn sta`` as above
   * - Commit
     - ed34d55, the release RTL apart from ``mw_rd_mgr.v`` and ``mw_wr_mgr.v``
   * - Cells (35 of them black boxes)
     - 539,890
   * - Macros
     - 355
   * - WNS, TNS (ps)
     - 0, 0
   * - Worst register path
     - 595.3 ps, ``u_seq.abort`` to
       ``u_fetch.g_port[0].g_lane[0].u_idx.credit_reg[39]``, 37 cells
   * - Worst input path
     - 519.3 ps, ``s_apb_paddr[6]`` to ``s_apb_prdata[3]``, 10 cells
   * - Worst output path
     - 236.2 ps, ``u_cmd.u_regs.lane_sel_reg[1]`` to ``s_apb_prdata[1]``, 28
       cells
   * - Clock gating checks (22 gates, none unconstrained)
     - 902.3 ps (the fetch) to 1,971.2 ps (the decoder)
   * - Fetch credit (``u_fetch.*credit_reg*/D``)
     - 595.3 ps, ``u_seq.abort`` to
       ``u_fetch.g_port[0].g_lane[0].u_idx.credit_reg[39]``
   * - Into the structure stream heads (``u_fetch.*u_str.u_stage.*head*/D``)
     - 776.6 ps, ``u_fetch.g_port[0].g_lane[1].u_str.pos_reg[1]`` to
       ``u_fetch.g_port[6].g_lane[1].u_str.u_stage.head0_reg[100]``
   * - ``u_seq`` to ``u_fetch``
     - 595.3 ps, the fetch credit path
   * - ``u_decode`` to ``u_fetch``
     - 956.7 ps, ``u_decode.g_front[2].left[13]`` to
       ``u_fetch.g_port[7].g_lane[0].u_str.u_stage.head0_reg[100]``, 31 cells
   * - ``u_fetch`` to ``u_decode``
     - 694.1 ps, ``u_fetch.g_port[0].g_lane[1].u_str.pos_reg[1]`` to
       ``u_decode.g_front[12].left[21]``, 34 cells
   * - ``u_fetch`` to ``u_fetch``
     - 776.6 ps, the path into the structure stream heads

The worst gating check runs from a structure stream's position register
(``u_fetch.g_port[2].g_lane[1].u_str.pos_reg[1]``) to the enable of the
fetch's gate (``g_gate[0]``). Besides the expected endpoints of Constraints,
the counter inputs of ``mw_cmd`` (``class_reg``, ``corr_sum_reg`` and
``uncorr_sum_reg``), ``lanes_idle_reg`` in ``mw_pwr``, ``xld_first_reg`` in
``mw_fetch`` and ``fire_count_reg`` in ``mw_seq`` are unconstrained in this
run, because the lanes and the buffers that feed them are black boxes.

Small build, whole
^^^^^^^^^^^^^^^^^^

The small build is synthesized whole, with no black boxes, and timed again
with the ``THROUGH`` and ``BETWEEN`` patterns below::

    make synth UNIT=mw_spmv_top BUILD_KIND=small
    make -C syn sta UNIT=mw_spmv_top BUILD_KIND=small \
      THROUGH="u_fetch/s_credit_valid u_decode/m_str_pop*" \
      BETWEEN="u_cmd:u_seq u_seq:u_cmd u_seq:u_fetch u_fetch:u_seq \
        u_decode:u_fetch u_fetch:u_decode u_seq:u_decode u_fetch:g_lane[0] \
        u_decode:g_lane[0] g_lane[0]:u_xbuf u_xbuf:g_lane[0] g_lane[0]:u_comb \
        u_comb:u_ybuf u_decode:u_ybuf u_seq:u_ybuf u_ybuf:u_seq u_ybuf:u_fetch \
        u_fetch:u_ybuf u_fetch:u_xbuf u_ybuf:u_wr_mgr u_wr_mgr:u_cmd \
        u_cmd:u_fetch u_cmd:u_wr_mgr"

The netlist maps ``mw_fp_mul`` once for the four lanes and the four
writeback multipliers of the y buffer. On 2bb148d Yosys took 23 minutes 11
seconds at 831 MiB and OpenSTA 4 minutes 12 seconds at 3.6 GiB, on cores
shared with CI and synthesis runs.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Make target
     - ``make synth UNIT=mw_spmv_top BUILD_KIND=small``, then ``make -C syn
       sta`` as above
   * - Commit
     - 2bb148d
   * - Cells
     - 947,624
   * - Macros
     - 208
   * - WNS, TNS (ps)
     - 0, 0
   * - Worst register path
     - 705.7 ps, the clock gating check below, 35 cells
   * - Worst path from ``rst_n``
     - 473.0 ps, to ``u_ybuf/u_wb/group_addr_reg[47]``, 26 cells
   * - Worst clock gating check (10 gates, none unconstrained)
     - 705.7 ps, ``u_fetch/g_port[0].g_lane[1].u_str/credit_reg[1]``
       through ``u_decode/m_str_pop`` to the enable of the fetch's gate
       (``g_gate[0]``)
   * - Worst port path
     - 449.8 ps, ``s_apb_paddr[8]`` to ``s_apb_prdata[10]``, 11 cells
   * - Fetch credit
     - 852.9 ps, from ``rst_n`` through ``u_fetch/s_credit_valid`` to
       ``u_fetch/g_port[0].g_lane[0].u_val/credit_reg[37]``
   * - Structure pop
     - 705.7 ps, through ``u_decode/m_str_pop``, the clock gating check
   * - Between units, worst five
     - ``u_fetch`` to ``u_decode`` 774.8 ps,
       ``u_seq`` to ``u_ybuf`` 961.0 ps, ``u_seq`` to ``u_fetch``
       1,030.5 ps, ``u_decode`` to ``u_fetch`` 1,158.3 ps, ``u_seq`` to
       ``u_cmd`` 1,236.8 ps. The other 18 pairs of the list end 1,256.3 ps
       or more clear.

The worst path between units runs from
``u_fetch/g_port[1].g_lane[0].u_str/credit_reg[1]`` to
``u_decode/g_front[1].count[14]`` through 35 cells.

``check_setup`` reports no unconstrained endpoint, and the reset network
that the run takes as ideal holds 750 cells. The largest instances of the
same run are listed below, with no total for the row accumulators (see
Hierarchy and shared modules).

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
   * - ``u_ybuf``
     - 163,978 (``u_wb`` 140,946, ``u_upd`` 11,820)
   * - ``u_fetch``
     - 112,022 (each of its two ``u_mgr`` 10,921)
   * - ``u_xbuf``
     - 91,979 (``g_replica[0].u_replica`` 83,168)
   * - ``u_comb``
     - 62,572
   * - ``g_lane[0..3].u_racc``, each
     - ``u_pool`` 20,279, ``u_rob`` 19,654
   * - ``g_lane[0..3].u_lane``, each
     - 46,419 (``u_mul`` 26,968, ``u_tag_fifo`` 14,267)
   * - ``u_seq``
     - 31,885 (``u_tbl`` 19,869)
   * - ``u_decode``
     - 30,532
   * - ``u_cmd``
     - 22,327
   * - ``u_wr_mgr``
     - 10,441

Large build, whole
^^^^^^^^^^^^^^^^^^

The large build is synthesized whole, with no black boxes, and timed again
with the same ``THROUGH`` and ``BETWEEN`` patterns as the small build,
given to ``make synth`` so that its own timing step reports them::

    make synth UNIT=mw_spmv_top \
      THROUGH="u_fetch/s_credit_valid u_decode/m_str_pop*" \
      BETWEEN="u_cmd:u_seq u_seq:u_cmd u_seq:u_fetch u_fetch:u_seq \
        u_decode:u_fetch u_fetch:u_decode u_seq:u_decode u_fetch:g_lane[0] \
        u_decode:g_lane[0] g_lane[0]:u_xbuf u_xbuf:g_lane[0] g_lane[0]:u_comb \
        u_comb:u_ybuf u_decode:u_ybuf u_seq:u_ybuf u_ybuf:u_seq u_ybuf:u_fetch \
        u_fetch:u_ybuf u_fetch:u_xbuf u_ybuf:u_wr_mgr u_wr_mgr:u_cmd \
        u_cmd:u_fetch u_cmd:u_wr_mgr"

With shared modules Yosys maps each distinct module once. The 24
multipliers (16 lanes and 8 writeback multipliers of the y buffer) take
about a fifth of the cells. The sequencer's ``abort`` leaves a flop and
reaches each unit through its own ``mw_fanout_buf``, because hierarchical
synthesis inserts no buffer on a net that crosses a module boundary (see the
microarchitecture guide). The run is of a checkout whose ``rtl/`` and
``syn/`` are those of 2bb148d.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Make target
     - ``make synth UNIT=mw_spmv_top`` with the patterns above
   * - Commit
     - 2bb148d
   * - Cells
     - 3,347,749
   * - Macros
     - 951
   * - WNS, TNS (ps)
     - 0, 0
   * - Worst register path
     - 294.2 ps, ``u_comb/g_adder[0].tag_ctx_reg[33]`` to
       ``u_comb/ctx_next_reg[42][4]``, 48 cells
   * - Worst path from ``rst_n``
     - 337.4 ps, to ``u_ybuf/u_wb/group_addr_reg[47]``, 28 cells
   * - Worst clock gating check (22 gates, none unconstrained)
     - 640.1 ps, ``u_fetch/g_port[0].g_lane[1].u_str/credit_reg[1]`` to
       the enable of the fetch's gate (``g_gate[0]``)
   * - Worst port path
     - 483.9 ps, ``s_apb_paddr[9]`` to ``s_apb_prdata[9]``, 11 cells
   * - Fetch credit
     - 685.9 ps, from ``rst_n`` through ``u_fetch/s_credit_valid`` to
       ``u_fetch/g_port[0].g_lane[0].u_str/credit_reg[36]``
   * - Structure pop
     - 592.7 ps, through ``u_decode/m_str_pop``, from
       ``u_fetch/g_port[0].g_lane[1].u_str/credit_reg[1]`` to
       ``u_fetch/g_port[7].g_lane[1].u_str/u_stage/g_two_regs.head1_reg[100]``
   * - Between units, worst five
     - ``u_fetch`` to ``u_decode`` 536.4 ps, ``u_seq`` to ``u_ybuf``
       668.3 ps, ``u_seq`` to ``u_fetch`` 869.3 ps, ``u_fetch`` to
       ``u_xbuf`` 890.5 ps, ``u_seq`` to ``u_cmd`` 936.8 ps. The other 18
       pairs of the list end 1,001.6 ps or more clear.
   * - Run time and peak memory
     - Yosys 29 minutes 51 seconds at 1.9 GiB, OpenSTA 14 minutes at
       12.4 GiB, beside simulation runs

The worst path between units runs from
``u_fetch/g_port[0].g_lane[1].u_str/credit_reg[1]`` to
``u_decode/g_front[3].count[14]`` through 38 cells, and the structure pop
path starts at the same register, passes through the decoder and ends in the
stage of a structure stream of the fetch. The worst path from ``u_seq`` to
``u_ybuf`` runs from ``u_seq/job_prec`` to the register that ends the worst
``rst_n`` path, through 30 cells, and the worst path from ``u_fetch`` to
``u_xbuf`` runs from ``u_fetch/g_port[2].u_xld/u_stage/g_ram.ob_cnt[1]`` to
``u_xbuf/beat_sum_reg[6]`` through 31 cells. The ``abort`` of ``u_seq``
starts the worst paths into ``u_fetch``, ``u_cmd`` and ``u_decode``. The
reset network that the run takes as ideal holds 2,271 cells.

The largest instances of the same run are listed below.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
   * - ``u_xbuf``
     - 432,835 (each ``g_replica[i].u_replica`` 194,592)
   * - ``u_fetch``
     - 395,290
   * - ``u_ybuf``
     - 326,948 (``u_wb`` 263,320)
   * - ``u_comb``
     - 307,347
   * - ``u_decode``
     - 137,552 (``u_scan`` 44,926)
   * - ``g_lane[0..15].u_lane``, each
     - 46,445
   * - ``u_seq``
     - 40,000

Because of OpenSTA's peak memory, you must not run the timing beside another
job of similar size.

Layout results
~~~~~~~~~~~~~~

A unit that is met routed every net with no DRC violation, no negative setup
or hold slack at either corner and every instance on the ``VDD`` and
``VSS`` grids, with ``make pnr UNIT=<unit>`` (and ``BUILD_KIND=small`` for
the small build). Slack and power are given as slow corner (WC) and fast
corner (BC). Cells are counted by the flow after finishing, hold buffers
and tap cells included. In every met run the TNS of both corners is 0 ps
and detailed routing left no DRC violation.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Status
     - Cells
     - Macros
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
     - Core area (um²), utilization
     - Power WC, BC (mW)
     - Commit
   * - ``mw_fp_add``
     - Both
     - Met
     - 6,766
     - 0
     - 1,135.6, 1,567.3
     - 57.1, 7.7
     - 1,804, 44.8%
     - 1.78, 2.86
     - a9d1c6a
   * - ``mw_fp_mul``
     - Both
     - Met
     - 27,555
     - 0
     - 546.3, 1,504.1
     - 42.9, 6.9
     - 8,055, 41.0%
     - 8.0, 13.1
     - 182533b
   * - ``mw_ybuf_bank``
     - Large
     - Met
     - 10,491
     - 24
     - 899.0, 1,466.5
     - 94.1, 14.0
     - 28,796, 31.2%
     - 30.6, 31.6
     - 43647c5
   * - ``mw_ybuf_bank``
     - Small
     - Met
     - 6,725
     - 12
     - 943.6, 1,493.3
     - 85.4, 11.4
     - 14,592, 31.7%
     - 15.6, 16.2
     - 34dc8db
   * - ``mw_xbuf_bank``
     - Large
     - Met
     - 6,805
     - 12
     - 1,175.4, 1,462.0
     - 69.9, 6.6
     - 14,320, 32.1%
     - 14.7, 14.9
     - 0f4ca9a
   * - ``mw_xbuf_bank``
     - Small
     - Met
     - 4,518
     - 6
     - 1,342.7, 1,542.9
     - 75.0, 11.5
     - 10,879, 21.8%
     - 7.42, 7.52
     - 0f4ca9a
   * - ``mw_cmd``
     - Large
     - Met
     - 37,254
     - 0
     - 156.9, 588.5
     - 57.8, 7.3
     - 11,440, 44.0%
     - 4.42, 6.97
     - f33e452
   * - ``mw_cmd``
     - Small
     - Met
     - 26,365
     - 0
     - 153.1, 565.4
     - 49.8, 4.4
     - 7,848, 44.7%
     - 3.06, 4.82
     - f33e452
   * - ``mw_seq``
     - Large
     - Met
     - 55,504
     - 6
     - 473.4, 720.4
     - 51.5, 5.6
     - 16,455, 47.4%
     - 24.3, 30.6
     - ac8866f
   * - ``mw_rd_mgr``
     - Both
     - Met
     - 14,399
     - 0
     - 404.8, 699.3
     - 57.2, 12.0
     - 3,766, 47.7%
     - 1.73, 2.73
     - ca97306
   * - ``mw_wr_mgr``
     - Both
     - Met
     - 14,406
     - 0
     - 662.6, 813.6
     - 44.1, 4.3
     - 3,661, 48.2%
     - 2.21, 3.51
     - 3d4318c (small), a6c4c05 (large)
   * - ``mw_decode``
     - Small
     - Met
     - 35,786
     - 0
     - 33.3, 539.6
     - 63.5, 6.2
     - 10,430, 44.5%
     - 3.97, 6.27
     - 3d4318c
   * - ``mw_lane``
     - Both
     - Met
     - 51,119
     - 0
     - 401.9, 670.5
     - 55.5, 7.0
     - 15,059, 42.7%
     - 4.01, 6.26
     - 0bf9cbf (large), 94e420d (small)
   * - ``mw_seq``
     - Small
     - Met
     - 45,020
     - 0
     - 513.1, 710.6
     - 36.8, 10.5
     - 11,210, 49.3%
     - 6.08, 9.65
     - 19dca87
   * - ``mw_racc``
     - Large
     - Met
     - 59,542
     - 0
     - 440.8, 780.7
     - 42.9, 3.4
     - 17,733, 41.6%
     - 5.84, 9.19
     - c24d1ca
   * - ``mw_racc``
     - Small
     - Met
     - 59,542
     - 0
     - 440.8, 780.7
     - 42.9, 3.4
     - 17,733, 41.6%
     - 5.84, 9.19
     - a6c4c05

The commits hold the following trees. c24d1ca is the release tree 02b2e02
with two settings of ``syn/config.mk`` added, the small x buffer bank's 20%
utilization and the write manager's 5 ps hold margin, so its ``rtl/`` is the
release's. ca97306 holds the transfer watchdog of ``mw_cmd`` and the stop
input of ``mw_wr_mgr`` (360e838). cc888e7, 3d4318c and a6c4c05 have the same
``rtl/`` and add the hold settings of ``mw_seq`` and ``mw_wr_mgr`` described
under Hold margins. f33e452 adds the mask of a pending resume after a fatal
stop in ``mw_cmd`` (9b383a8), and ``mw_cmd`` is the only unit laid out on
it. 0bf9cbf adds the column check counters of ``mw_lane`` and ``mw_seq``
(985f0c0) and gives the sequencer's macro settings to the large build only,
and ac8866f has the same ``rtl/`` and layout settings for ``mw_seq``.
0f4ca9a holds the x buffer bank's write path per half (32db535) and its hold
buffer budget. The write manager, the read manager, the lane and the row accumulator gave
the same figures in both builds' runs.

The runs of this table that record their time and memory are below, with
the hold buffers that the repair after clock tree synthesis and the repair
after global routing inserted. Each run had ``NUM_CORES=4``. Several ran two
or three at a time on the machine's eight cores and 24 GB, with a swap file
taking the excess in detailed routing, so their times are longer than those
of a run alone. Peak memory is the largest resident size of the run, and
each peak above 4 GB was reached in detailed routing. A run that was partly
swapped out at its peak reads lower than its full size.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Run time (min)
     - Peak memory (GB)
     - Hold buffers after clock tree synthesis, after global routing
   * - ``mw_xbuf_bank``
     - Small, large
     - 10 and 15, side by side
     - 2.4 and 3.4
     - 1,260 and 1,787, 34 and 6
   * - ``mw_racc``
     - Large
     - 73, alone
     - 17.5
     - not recorded
   * - ``mw_rd_mgr``
     - Both
     - 15, alone
     - 4.9
     - 2,377, none
   * - ``mw_seq``
     - Large
     - 55 in detailed routing, beside ``mw_seq`` small and the two-core CI
     - 15.3
     - 8,648, 1,431
   * - ``mw_wr_mgr``
     - Small, large
     - 17 and 15
     - 4.7 and 4.8
     - 2,617, none
   * - ``mw_decode``
     - Small
     - 43, beside ``mw_seq``
     - 10.1
     - 4,513, 48
   * - ``mw_lane``
     - Large
     - 104, beside ``mw_seq`` of both builds and the testbench suites
     - 13.8
     - not recorded
   * - ``mw_lane``
     - Small
     - 77, beside ``mw_seq`` small, synthesis runs and OpenSTA
     - 13.9
     - 4,729, 5
   * - ``mw_seq``
     - Small
     - 57 in detailed routing, beside ``mw_lane`` small and synthesis runs
     - 11.4
     - 6,047, 4,846
   * - ``mw_cmd``
     - Large
     - 48, beside ``mw_lane``
     - 10.8
     - 2,723, 10
   * - ``mw_cmd``
     - Small
     - 31, beside ``mw_racc``
     - 8.5
     - 2,351, 13
   * - ``mw_racc``
     - Small
     - 85, beside ``mw_cmd`` and CI
     - 17.3
     - 3,263, 4

``mw_seq`` holds the table store's six ``fakeregfile_32x46`` macros, which
``syn/pnr_seq_macros.tcl`` places (see Utilization and macro placement).
Hold repair after clock tree synthesis found 6,334 endpoints short and
inserted 8,648 buffers, and the repair after global routing, with the macro
clock pins at 90 ps of hold uncertainty (see Hold margins), found 394
endpoints short of their margin and inserted 1,431 buffers. Detailed routing
left no DRC violation. The worst hold path at the fast corner, 5.6 ps, runs
between two flops of the walk, from ``a_yaddr_reg[38]`` to
``m_ytile_addr[38]``, and every write data pin of the macros ends above it.
The run on ac8866f, whose ``mw_seq`` RTL and layout settings are the current
ones, ran its detailed routing again from the global routing result of an
earlier run in the same folder and tree, which the machine's memory had
stopped in detailed routing.

The small build's ``mw_seq`` keeps its table in flops, has no macro and
takes neither the macro placement nor the macro hold hook. It repairs hold
to 10 ps after clock tree synthesis and to 20 ps after global routing (see
Hold margins), where 4,477 endpoints were short of the larger margin. Its
worst hold path at the fast corner, 10.5 ps, runs from ``rst_n`` to
``u_walk/walk_col_rem_reg[14]``. The run on 19dca87 took its steps up to
clock tree synthesis from a run of 0bf9cbf in the same folder, whose
``mw_seq`` RTL and settings for those steps are the same.

The worst setup path of the small build's ``mw_decode`` runs from
``s_str_data[138]`` to ``m_str_pop[9]``, an input to output path through the
stream pop logic that takes both 750 ps port budgets, and ends 33.3 ps clear
at the slow corner.

``mw_cmd`` is laid out with ``mw_pwr`` and the Q-channel synchronizer and
no clock gate. Its worst setup path runs from ``s_apb_paddr[9]`` to
``s_apb_prdata[25]`` and passes both port budgets. ``mw_lane`` holds its
multiplier, and its worst setup path runs from ``rst_n`` to
``s_ljob_ready``. The lane and its multiplier take no build parameter, so
both builds' runs lay out the same netlist.

``mw_pwr`` is laid out inside ``mw_cmd`` in both builds. A run of it alone
on f33e452 stopped in hold repair after clock tree synthesis at the flow's
limit of 137 buffers (``RSZ-0060``), 20% of its few hundred instances, and
was not repeated. Hold repair after clock tree synthesis inserted 874
buffers in the adder, 868 in the multiplier, 1,119 in the large y buffer
bank and 998 in the small one, and the repair after global routing at most
11 more.

Gate-level results
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Make target
     - Commit
     - Result
   * - Routed adder
     - ``make gate UNIT=mw_fp_add``
     - a9d1c6a
     - Pass. ``out_valid`` low after the four reset cycles, 848 of 848
       SoftFloat vectors matched at 6 cycles.
   * - Routed multiplier
     - ``make gate UNIT=mw_fp_mul``
     - 182533b
     - Pass. ``out_valid`` low after the four reset cycles, 848 of 848
       SoftFloat vectors matched at 6 cycles.
   * - Small build's synthesized top level
     - ``make gate UNIT=mw_spmv_top BUILD_KIND=small``
     - 2bb148d
     - Pass. The 17 control output bits are known after reset, the doorbell
       comes at cycle 40, the interrupt at cycle 382, the record gives 278
       cycles in the datapath, and every y row and the record match the
       model at cycle 400, as in the RTL run. The whole run takes 3 minutes
       26 seconds and peaks at 8.1 GiB.
   * - Small build's RTL
     - ``make gate-rtl``
     - 2bb148d
     - Pass. Interrupt at cycle 382, the record gives 278 cycles in the
       datapath, and every y row and the record match the model at
       cycle 400.

Throughput
----------

``make throughput`` runs the throughput cases of both builds and formats and
then ``dv/tb/throughput_report.py``. Throughput is the nonzeros divided by
the cycles from the doorbell write to the interrupt and by the lane count,
with a fixed 200-cycle memory latency and no backpressure. The report names
each run by build, format and β (``large row beta 0.5``), prints M, N, W and
H of its case with the figure, and ends with one summary line per run. It
fails when a figure misses its target, and it prints a miss that is listed
in ``dv/tests/known_issues.txt`` as a known issue.

The testbench and the report judge a figure from whole numbers, 100 times
the nonzeros against the target times the cycles and the lanes, and print
the share rounded down to hundredths. A run of 62,527 cycles in the small
build is 79.965% of peak and prints as 79.96%, a miss. ``make test-report``,
part of ``make test``, checks the report's verdicts on figures exactly at,
just below and just above both targets.

Both benchmarks are binary64 jobs of 200,000 nonzeros with α = 1.5, packed
by the ``throughput_row`` and ``throughput_block`` recipes. The row
benchmark runs with β = 0.5 and with β = 0 on the same matrix, and the block
benchmark with β = 0.5.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Row benchmark
     - Block benchmark
   * - Row lengths
     - 8 to 48 nonzeros
     - 8 to 48 nonzeros, and one row of 50,000
   * - Columns
     - Distinct, uniform over the x tile
     - Distinct, uniform over column tile ``r mod 8`` (large) or ``r mod
       32`` (small) for row ``r``, and over N for the wide row
   * - M, large and small
     - 7,123 and 7,156
     - 5,346 and 5,339
   * - N
     - ``TILE_ENTRIES`` (16,384 and 4,096)
     - 65,536
   * - W
     - ``TILE_ENTRIES`` (16,384 and 4,096)
     - ``TILE_ENTRIES / 2`` (8,192 and 2,048)
   * - H
     - ``TILE_ENTRIES`` (16,384 and 4,096)
     - ``TILE_ENTRIES`` (16,384 and 4,096)
   * - Tiles, large
     - 1 row tile, 1 column tile
     - 1 row tile, 8 column tiles
   * - Tiles, small
     - 2 row tiles, 1 column tile
     - 2 row tiles, 32 column tiles
   * - β
     - 0.5 and 0
     - 0.5
   * - Seeds, large and small
     - 401 and 402
     - 403 and 404

In every run the memory returns the first beat of a read burst 200 cycles
after its AR handshake and the write response 200 cycles after the burst's
address and last beat are both in, and it applies no backpressure.

The block-interleaved benchmark has 8 column tiles and one row tile in the
large build, and 32 column tiles and two row tiles in the small build. Row
``r`` of the large benchmark has its nonzeros in column tile ``r mod 8`` and
is stored in y bank ``r mod 8``, and one wide row (local row 2,672) is spread
over every lane. The second row tile of the small build holds 1,243 rows,
so each of its column tiles has about 280 nonzeros per lane.

A cycle count belongs to the RTL. The harness gives its own Verilator
context the seed of ``+seed`` and the reset mode of ``+rand_reset``, and
``+verilator+seed+N`` and ``+verilator+rand+reset+2`` set only Verilator's
default context and change nothing. Each block case on commit 37a4229, and
both large row cases on e2993bb, whose x load wrote one half at a time,
took the same number of cycles in three runs with ``+seed`` 1, 2 and 3 at
``+rand_reset=2``, so one run gives the figure.

Measured throughput
~~~~~~~~~~~~~~~~~~~

Every row comes from ``make throughput TB_JOBS=3`` on 6143cf0, the RTL in
which a whole-tile x load writes both halves of the buffer at once. Every run
meets its target, and the large row runs, at 14,568 cycles, are 137 cycles
inside the 14,705 that 85% allows. The y of every run matched the reference
check.

.. list-table::
   :header-rows: 1

   * - Run
     - Cycles, doorbell to interrupt
     - Share of peak, with the target
     - Doorbell to first nonzero
     - Last nonzero to interrupt
     - Write beats left at the last nonzero
     - Decoder halted on the combiner order
   * - Large, row, β = 0.5
     - 14,568
     - 85.80% (85%)
     - 1,509
     - 493
     - 19 of 1,781
     - 0
   * - Large, row, β = 0
     - 14,568
     - 85.80% (85%)
     - 1,509
     - 493
     - 19 of 1,781
     - 0
   * - Large, block, β = 0.5
     - 15,380
     - 81.27% (80%)
     - 1,171
     - 876
     - 311 of 1,337
     - 2,277
   * - Small, row, β = 0.5
     - 51,818
     - 96.49% (85%)
     - 1,220
     - 491
     - 10 of 1,789
     - 0
   * - Small, row, β = 0
     - 51,759
     - 96.60% (85%)
     - 1,161
     - 491
     - 10 of 1,789
     - 0
   * - Small, block, β = 0.5
     - 58,826
     - 84.99% (80%)
     - 994
     - 905
     - 246 of 1,335
     - 0

Cycle account
~~~~~~~~~~~~~

With every figure the report prints a cycle account, which you use to find
where a run loses time. The lane counts come from the engine's own counters
(``CNT_LANE_SEL`` and the lane class counters), read after the job. The
other figures come from ``mw_thru_probe``, which is bound to the top level
in the testbench and prints its records at the end of the simulation, and
from ``mw_thru_ends`` (top level), ``mw_thru_xlane`` (every lane) and
``mw_thru_xqueue`` (every x buffer lane queue).

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - Doorbell to first nonzero, last nonzero to interrupt
     - Cycles from the doorbell write to the first value taken by a lane,
       and from the last value taken by a lane to the rise of ``irq``
   * - Lane busy cycles
     - Nonzeros, x stalls, empty-stream stalls and y-side stalls, summed
       over the lanes
   * - x stall while a load runs
     - x stalls while an x load is outstanding, and at other times
   * - Decoder halts
     - Cycles with a tile open, and of those the halts on full lane job
       queues, on the combiner order port and on missing structure entries
   * - Combiner (block format only)
     - The decoder's halts on the order port by cause, contexts in use, row
       residency and segment delays (see Combiner account)
   * - Per column tile
     - The x load's request, bank writes and done pulse, the decoder's tile
       handshake, and the first cycle in which a lane waited for the tile
   * - Read ports
     - Read beats, share of port cycles, share of the busiest port and share
       of x load beats, at the job's start and in each row tile. A share
       near 100% means that the run is bound by read bandwidth there.
   * - x loads
     - Per load, its base, offer, acceptance by the fetch, bank writes, done
       pulse and overlap with the load before it
   * - Start, End
     - The first cycle of each step from the doorbell to the first nonzero,
       the last cycle of each step from the last nonzero to ``irq``, and the
       updates, y_old requests, bursts and beats left at the last nonzero
   * - Writeback frontier
     - Cycles in the last column tile with rows left, groups issued, and
       cycles without a group by what holds it (unmarked rows, a port that
       owes the group, updates in flight, no y_old, no staging room, a bank
       being written)
   * - x stall causes
     - x stalls by the number of x requests in flight, and per x buffer lane
       queue the cycles in which its oldest request found no bank

The first three frontier classes are taken in order from the frontier's
judgement and the last three in order from the issue conditions, so a cycle
can count once in each group.

Where the row runs spend time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once the first nonzero is taken, the row runs are bound by the lanes' own
work. In the large run every lane takes its 12,500 nonzeros in the cycles
from the first nonzero (cycle 1,509 from the doorbell) to the last, so the
1,509 cycles before that span and the 493 after it decide the figure. The
lane counters count the wait for the first tile as empty-stream stalls.

The large run's single column tile holds all 16,384 x entries, and the
decoder opens it only when the whole load is done. The job starts at cycle
211 and the load is requested at 435, once the lane table has passed its
check. The load spans both halves of the buffer, so the fetch deals its
chunks to both halves in turn and every bank takes a write into each half in
the same cycle. Its bank writes run from cycle 641 to 1,483, 19.5 entries per
cycle, and the load is done at 1,487. The read ports are 46% busy before the
first tile, and the load is now bound by the x staging of each port (128
beats against a 200-cycle round trip) rather than by the bank writes. The
first decoder tile opens at cycle 1,488 and the first nonzero follows at
1,509. After the last nonzero, 19 write beats drain and the last write
response, the record and its response take about 400 cycles.

β makes no difference to the large run. Its 224 y_old reads (1,781 beats)
are served while the ports are 65% busy in the row tile, and they do not
delay the x load, which is held by the x staging. In the small run the
first load of 4,096 entries shares the two ports with the first y_old reads,
so with β = 0 it is done 64 cycles earlier and the run takes 59 fewer
cycles. Both row tiles of the small run use the one x load.

Where the block runs spend time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the block format the start of the job, the hand-over of column tiles, the
combiner and the end of the job each cost time, and the design meets 80%
through the measures below.

The decoder's replay serves every tied lane and the lanes due one unit later
in the same cycle, so on blocks of eight it advances about two units of
finish time per cycle and runs ahead of the lanes until their job queues are
full. A halt on the combiner order port is then taken out of the queued jobs
rather than lost by every lane, and the combiner holds the lead in a
64-entry order queue with 64 contexts in the large build. The lead also
hides the x buffer's bank conflicts, because a lane with queued jobs keeps
many x requests in flight. A lane that gets each job just in time stalls in
every cycle in which its oldest x request waits for a bank.

The first x load of a job is offered in the cycle after the last lane table
entry has passed its check, because a job whose lane table fails must read
no x. A port returns beats in request order, so while every lane waits for
the first tile and the port still has x chunks of that load to issue, the
fetch holds the port's stream requests. Each later load is offered as soon
as its half of the x buffer is free, from the first decoder tile on, and
waits in the x buffer with its beats held until the load before it is done,
so its memory round trip overlaps that load's data. A load into the lower
half can start only when every lane has left that half, so in the small
build's second row tile, where a column tile holds less work than a load
takes, the lanes wait at each hand-over to the lower half.

A row can be written only in the last column tile of its row tile, and the
writeback frontier writes rows in order. In the large benchmark every row of
the last column tile but the wide row lies in bank 7, and an update that
reads and writes its bank takes two bank cycles. The y buffer's two update
slots take turns on a shared bank, so a stream of updates in one slot cannot
hold the other slot's row, and the frontier's group with it. After the last
nonzero the remaining write beats drain at one per cycle, followed by about
400 cycles of the last write response, the record and its response, as in
the row runs. In the small block run the last column tile holds about 280
cycles of work per lane, while its 1,243 rows take 622 cycles at two rows per
cycle, so most of the writeback follows the last nonzero.

Combiner account
~~~~~~~~~~~~~~~~

In every cycle in which the decoder is halted on the order port, the probe
records what held the combiner's head entry, taking the first cause that
applies:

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

The halts of the large block run come from the contexts. They are counted
as no free context, or as an entry placed while the queue was full in the
cycles in which the expander resumes after a shortage. A context stays in
use until its row is sent, and finished rows wait behind the oldest
unfinished one, so that wait limits the large build. ``make test-comb``
paces its segment sums by the top level's delays but has no lane stalls and
no output backpressure, so it overstates the large build's share of cycles
free of halts.

Limits
------

The synthesis figures have no wire delay, clock skew or reset tree, and hold
is checked only in layout.

The paths between units are timed only by the whole-build runs (Small build,
whole and Large build, whole), with ideal clocks and no wires, because
neither top level fits the machine for layout. The top level with
black boxes ran on ed34d55, which lacks the read burst framing of
``mw_rd_mgr``, the write counters of ``mw_wr_mgr`` stepped as one sum and
the watchdog.

A layout takes about 18 GB for 60,000 cells on ASAP7, so layout runs unit by
unit on a machine of 24 GB shared with other work. Layout results lists the
units laid out and their status. ``mw_decode``, ``mw_comb``, ``mw_xbuf``,
``mw_ybuf``, ``mw_fetch`` and both top levels of the large build, and the x
buffer replica, ``mw_xbuf``, ``mw_ybuf`` and ``mw_fetch`` of the small
build, do not fit the machine. ``mw_pwr`` alone, the x buffer's lane and the
SECDED units alone were not run to the end, and the small build's
``mw_comb`` was not run.

The large build is not simulated at gate level.

The following savings were found and not taken:

* A decoder job carries the tile's width and x base, 30 of its 63 bits,
  which are the same for every job of a tile. Keeping them once per tile
  with a tile tag in every queued job would save about 2,900 flops.
* Both x buffer replicas keep their own two-entry load FIFO per bank (5,760
  flops in all). One FIFO per bank with a read pointer per replica would
  save 2,880 of them at the same write rate.
* The y buffer's burst descriptor FIFO keeps the five low address bits of
  every burst, which are always zero (about 160 flops).
