# Mweru-SpMV

Mweru-SpMV is a sparse matrix-vector multiply engine that computes
y = αAx + βy in IEEE 754 binary64 or binary32. Host software packs the matrix
into one stream of values, column indices and structure entries per lane, and
the engine rebuilds the row of every nonzero by replaying the host's dealing
rule, so no lane ever walks the matrix structure. The RTL is Verilog-2005
with SystemVerilog checkers bound to it, and it ships in two builds.

| Build | Lanes | AXI4 read ports | x and y tile entries |
|---|---|---|---|
| Large (`rtl/mw_large.f`) | 16 | 8 | 16,384 |
| Small (`rtl/mw_small.f`) | 4 | 2 | 4,096 |

```
            APB4        Q-channel   irq
              |             |        ^
        +-----v-------------v--------+------+
        | mw_cmd (registers, rings,  | mw_pwr)
        +-----+----------------------+------+
              | jobs                  ^ records
        +-----v-----+           +-----+------+
        |  mw_seq   |---------->|  mw_wr_mgr |---> AXI4 write
        +--+--+--+--+ row tiles +-----^------+
           |  |  |                    | bursts
 credits   |  |  +-------------+ +----+------+   +---------+   +---------+
        +--v--v-----+ windows  | |  mw_ybuf  |<--| mw_comb |<--| mw_racc | x LANES
AXI4 -->| mw_fetch  |------>+--v-v-+  y_old  |   +----^----+   +----^----+
read    | mw_rd_mgr |       |mw_decode|------+        | order       | products
 x8/x2  +--+---+----+       +--+-+----+ row marks     |        +----+----+
           |   |               | +--------------------+        | mw_lane | x LANES
           |   | values,       | lane jobs                     |  (mul)  |
           |   | indices       +------------------------------>|         |
           |   +---------------------------------------------->+--^---+--+
           | x loads     +---------+   x data                     |   | x requests
           +------------>| mw_xbuf |------------------------------+<--+
                         +---------+
```

## Features

- y = αAx + βy in binary64 or binary32 per job, round to nearest even,
  subnormals in and out, canonical quiet NaN, and a fixed summation order
  that makes the result independent of memory latency and backpressure.
- Row-interleaved and block-interleaved stream formats with zero-length rows
  and empty-run entries. In the block format a cross-lane combiner folds the
  segments of each row in global order, so a row can spread over every lane.
- Descriptor ring and completion ring in memory, with doorbell, fences,
  per-descriptor interrupt, halting on error and resume.
- Eight (large) or two (small) AXI4 read managers with 32 bursts in flight,
  per-lane value, index and structure FIFOs, and one AXI4 write manager.
- Countdown replay of the dealing rule in the structure decoder, serving
  every tied lane in one cycle, serving the lanes due one unit later in the
  same cycle when their entries are in view, and skipping time while no lane
  is served, so that it runs ahead of the lanes.
- Banked, replicated x buffer with per-lane lookahead queues, two grants per
  lane per cycle and same-entry merging, used as two halves so that the next
  column tile's x loads while the lanes compute. A load writes one macro
  slice of a bank while the lanes read another, so it takes no read cycles.
  A banked y buffer with read-modify-write partial sums, α and β scaling and
  whole-burst writeback.
- SECDED on every x word (Hsiao 72,64) and on every y word with its row tile
  tag (Hsiao 80,72), with correction, counting and injection of single and
  double flips through `ECC_INJECT` and `ECC_ENTRY`.
- Errors (invalid descriptor, read and write errors, column range, length
  mismatch, uncorrectable ECC, timeout) abort the job with no write outside
  its y rows and its completion slot, and the record carries the detail.
- AMBA Q-channel with the accept decision taken from the same registered
  state as the start of work.
- A power manager that gates the clock of every datapath unit (the stream
  fetch, the decoder, each lane with its accumulator, the combiner, both
  buffers and the write manager) from the units' idle reports and the
  transfers presented to them, with no wake latency. Datapath register banks
  load only with valid operands, and with `CTRL.SLEEP_EN` set the x and y
  macros outside the tiles in use sleep.
- Counters of jobs, nonzeros, busy cycles, bytes read and written, corrected
  and uncorrectable ECC words, and per lane the busy cycles split into
  multiplies and stalls on x, on an empty stream and on the y side.

The interface specification is `doc/interface.rst`, the unit interfaces are
in `doc/microarchitecture.rst`, the review of the plan is
`doc/design_review.rst` and the test plan is `doc/verification.rst`.

## Running

```
make lint test elab
```

`.ci/run` installs what the flow needs (apt and pip) and runs the same three
targets, `make formal` and `make mutants` in one make. Verilator 5.052, slang and Yosys
with read_slang and Verible must be on PATH. When ccache is installed, every
C++ compile goes through it. Other targets:

| Target | What it does |
|---|---|
| `make lint` | Checks that every file of `rtl/` equals the output of `verible-verilog-format`, then runs Verilator `-Wall` and slang on each build; waivers in `dv/lint/waivers.vlt` |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven and multiply driven nets |
| `make test` | Unit tests, reference model checks, top-level tests, seeds 1 to 4 of the random regression on both builds and `make gate-rtl` |
| `make regress SEEDS=200` | The random regression, seeds 1 to `SEEDS` on each build, with the passed and failed count per build |
| `make test-known` | The tests of `dv/tests/known_issues.txt` on both builds, reporting any that now pass; exits 0 |
| `make throughput` | The throughput measurement of both builds and formats with its cycle account; fails when a target is missed, and prints a miss that is listed as a known issue as such |
| `make power` | The throughput runs of both builds and formats with the power figures from the enable probes; fails when a power target is missed |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` on its own copy of the tree, which slang must elaborate in both builds, checked as the row's check column says: its test must kill a `test` row, its lines of `dv/mutants/proofs.tsv` must prove a `proof` row, and a `waived` row runs its test and may survive. Prints the killed, proved, waived and failed counts and fails on any failed row or on more than two waived rows; `MUTANT_ONLY="M5 M35"` runs only the rows named |
| `make formal` | SymbiYosys proofs of the SECDED code, `mw_fifo`, the combiner's free list, the Q-channel of `mw_pwr` and the AXI channels of the read and write managers (see the test plan); fails on any proof that fails, errors, times out or has no verdict, except the listed known ones |
| `make coverage` | Line and branch coverage of `rtl/` merged over the unit tests and both top-level CI suites, and the functional bins of the testbench; fails when a file is below 90% or a bin is missed, unless `dv/cov/waivers.txt` lists it as known |
| `make synth UNIT=mw_fp_add` | OpenROAD flow synthesis of one unit and slow-corner timing, with the clock gating checks; `BUILD_KIND=small` builds the small parameters, `UNIT=mw_spmv_top` the whole top level and `BLACKBOXES` leaves modules out; fails on a missing summary line or negative slack |
| `make pnr UNIT=mw_fp_add` | OpenROAD flow layout of one unit through routing and finishing at both corners, then `syn/pnr_report.py`; fails on a missing report, a DRC violation, negative slack or an instance off the power grid |
| `make gate UNIT=mw_fp_add` | Icarus simulation of the routed netlist of `mw_fp_add` or `mw_fp_mul` from unknown flops, after `make pnr` of the same unit; fails unless reset makes `out_valid` known and 848 SoftFloat vectors of the unit test's generator match |
| `make gate UNIT=mw_spmv_top BUILD_KIND=small` | Icarus simulation of the small build's synthesized netlist from unknown flops, after `make synth` of the same (or of `GATE_NETLIST`); fails unless every control output is known after reset and one job of `small_gate_top` gives the model's y and record |
| `make gate-rtl` | The same bench and case on the small build's RTL in Icarus, in about 35 seconds |

## Measured results

Every figure below names the make target that measured it. Simulation used
Verilator 5.052 with assertions on and random initial state.

| Check | Target | Result |
|---|---|---|
| Adder, multiplier, softfloat vectors in both precisions | `make test-fp-add`, `make test-fp-mul` | Pass, about 81,000 vectors each, bit exact |
| Row accumulator, random segment mixes | `make test-racc` | Pass, bit exact, no input stall without backpressure |
| Cross-lane combiner, random block tiles in both precisions and builds | `make test-comb` | Pass, bit exact; 1.88 merges per cycle in the large build (peak 2) and 0.92 in the small build (peak 1) on three-segment rows; 99.2% and 99.9% of the lanes' own time when the decoder, the lanes and the segment sums are paced by the top level's delays from `make throughput` (the large build's top level keeps 93.2% of its cycles free of halts on the combiner order; with the previous 48 contexts and two queued entries the unit test gives 85.8% against 87.4% at the top level); one-segment rows reach the peak row rate of 2 and 1 per cycle |
| Structure decoder, both formats | `make test-decode` | Pass; 16 tied lanes take 64 steps in 64 cycles in either format; on full blocks of eight the paired replay takes 2.04 steps per serving cycle with 16 lanes and 2.03 with 4 |
| Stream fetch, 200-cycle latency | `make test-fetch` | Pass; 1.00 values per cycle per lane (need 0.97) |
| x buffer, lowest lane rate (need 0.97) | `make test-xbuf` | Pass; uniform random columns 0.998 (large) and 0.999 (small); hot column, every lane on one entry, 1.000; dense column, half the requests on one entry, 0.994 (large) and 0.999 (small); 0.999 with sleep on and a 1,000-entry extent; single and double flips in both replicas; loads into a sleeping half; a second load waiting behind the first, clean and with an injection, an abort, a reset or bank sleep while it waits |
| x buffer, half-tile load while every lane reads the other half | `make test-xbuf` | Pass; the load takes 520 cycles (large) and 262 (small) against one column tile of the block benchmark, 1,562 cycles; lowest lane rate during it 0.996 (large) and 1.000 (small) |
| y buffer SECDED, row tile tags and bank sleep, small build | `make test-ybuf` | Pass; one corrected word, one uncorrectable word with no burst after it, an untagged row reads +0; 7,926 written words identical with sleep off and on; idle low while a row tile is open and high after 32 quiet cycles |
| y buffer update slots on one bank, large build | `make test-ybuf` | Pass on commits b6d474b and a51a3d7 (with the port skids); 2,048 rows with every update on bank 7 from ports 0 and 1, longest wait in a slot 12 cycles (limit 32), before and after an abort, every row exact; the RTL before the slot turn gives 506 cycles and fails. The bench now holds each port's tile end until that port takes it, because the skids no longer take the tile ends of all ports in one cycle |
| Power manager, 20,000 random cycles | `make test-pwr` | Pass |
| Counters, both builds' parameters | `make test-cnt` | Pass |
| Reference model against SciPy and exact sums | `make model-check` | 229 of 230 cases pass on commit 84f84a4, and `large_regress_362` is printed as KNOWN (see the known issues) |
| Top level, small build | `make test-top-small` | 186 passed, 0 failed, at `TB_JOBS=3` on commit 6eab107 (every block-format, SECDED with the y tag flips, write-error, bank sleep, idle Q-channel and reset, counter and coverage test included, and the cases for the paired replay, many rows in the combiner and two x loads in flight) |
| Top level, large build | `make test-top-large` | 129 passed, 0 failed (the same tests where the large build has them), at `TB_JOBS=3` on commit 6eab107. On commit a51a3d7, with the y buffer's port skids, `make test-top-large TB_JOBS=3` gave 129 passed, 0 failed, and `large_regress_362` reported as KNOWN |
| Random regression, 200 seeds per build | `make regress SEEDS=200` | On commit 9490dca, whose RTL is this release's (with the y buffer's port skids, the x load beat turn and the resets of the job mode, the W last flag and the y bank port select), at `TB_JOBS=2` on a shared machine (load average 6 to 15): large 200 passed, 0 failed (18.9 minutes); small 200 passed, 0 failed (6.3 minutes); the slowest job used 18.5% (large) and 22.5% (small) of its completion bound. On commit b6d2a73, with the turn of the y buffer's update slots and before the skids, at `TB_JOBS=3`: the same counts (small 9.0 and large 23.0 minutes, slowest job 22.3% and 18.2% of its bound). On commit 37a4229, before the turn: the same counts (14.9 and 28.1 minutes on a machine with a load average of 18 to 32). Seeds 201 to 400 through the same runner, two at a time on 37a4229: small 200 passed; large 199 passed and seed 362 failed the result check (see the known issues) |
| Row-interleaved throughput | `make throughput` | Met on commit a51a3d7, with the y buffer's port skids: small 96.49% (51,818 cycles) and large 88.45% (14,131 cycles) of peak (target 85%); before the skids, small 96.49% (51,816 cycles) and large 88.46% (14,130 cycles) |
| Block-interleaved throughput | `make throughput` | Met on commit a51a3d7, with the y buffer's port skids: small 84.99% (58,826 cycles) and large 81.27% (15,380 cycles) of peak (target 80%). Met on commit b6d474b: small 84.99% (58,825 cycles) and large 81.30% (15,374 cycles); the large build's y buffer update slots take turns on a shared bank, which took 398 cycles off the large run; the cycle account of both builds is under Throughput in the timing guide |
| Datapath enable-cycles with no valid operand, throughput runs | `dv/tb/power_report.py` (the report of `make power`) over the `make throughput` runs | On commit b6d474b: large row 0.000% (42 of 9,077,555), large block 0.002% (154 of 9,342,932), small row 0.000% (14 of 9,093,286), small block 0.003% (262 of 9,325,760) (target below 3%), met |
| Last enable after engine idle, throughput runs | `dv/tb/power_report.py` over the `make throughput` runs | 3 cycles in all four runs on commit b6d474b (target at most 32), met |
| Formal proofs | `make formal` | All 10 proofs pass, the SECDED ones bounded at depth 8 (complete for their wrappers) and the rest unbounded; 2 minutes 21 seconds with `-j2` on a loaded machine |
| Line and branch coverage of `rtl/` | `make coverage` (its parts run one by one, then its report; see Coverage results in the test plan) | On commit e96bc79 (the RTL of 37a4229): 55 of the 56 files with points at or above 90% of both (target 90% in every file); 767 of 768 line points (99.9%) and 1,504 of 1,510 branch points (99.6%). Below 100%: `mw_cmd_dsc.v` branches 91.7%, `mw_cmd_regs.v` branches 98.2%, `mw_decode_entry.v` branches 96.4%, `mw_fp_lzc.v` branches 75.0%, `mw_seq.v` lines 96.7% and branches 96.4%; every other file 100% of both. `mw_fp_lzc.v` is listed as known. Runs: the nine unit tests of `cov-units`, the whole small CI suite (183 tests) and the whole large CI suite (129 tests) |
| Functional bins | `make coverage` (the same runs) | On the same commit: 111 of 119 hit, the other 8 listed as known because they cannot be hit by design |
| Mutants | `make mutants` | All 93 rows run in CI. `.ci/run` on commit 8007186 printed `mutants: 93 rows, 78 killed, 14 proved, 1 waived, 0 failed`: every `test` row was killed by its test, every `proof` row was proved by each of its lines of `dv/mutants/proofs.tsv` for every build that elaborates its line, and M48, the one waived row, survived `test-xbuf`. M38's large-build proof took 1,211 s, the longest row. M2, M28, M65, M81 and M87, which had left the table, are back under their original ids, and M13 and M21, waived before, are proved. The rows that were redrawn or rewritten and the outcome of each proved or waived row are in the test plan's Mutants section |
| Large build's top level with `mw_xbuf`, `mw_ybuf`, `mw_comb`, `mw_lane` and `mw_racc` as black boxes, slow corner, before placement | `make synth UNIT=mw_spmv_top BUILD_KIND=large BLACKBOXES="mw_xbuf mw_ybuf mw_comb mw_lane mw_racc" THROUGH="u_fetch/s_credit_valid u_decode/m_str_pop*"`, then `make -C syn sta` on its netlist with `THROUGH="u_fetch.*credit_reg*/D u_fetch.*u_str.u_stage.*head*/D"` and `BETWEEN="u_seq:u_fetch u_decode:u_fetch u_fetch:u_decode u_fetch:u_fetch"` | Met on commit 9490dca: 543,113 cells, 355 macros, WNS 0; register 709.3 ps (a read byte counter of `u_cmd`, 31 cells), input 492.6 ps (`s_apb_paddr[2]` to `s_apb_prdata[13]`), output 349.7 ps (`u_cmd.u_regs.lane_sel_reg[1]` to `s_apb_prdata[1]`); clock gating checks of the 22 unit gates 883.4 ps (the fetch's gate) to 1,643.2 ps (the decoder's), none unconstrained; fetch credit 729.7 ps (`u_seq.state_reg[2]` to a fetch credit register, 37 cells); structure stream heads 765.7 ps; decoder to fetch 910.8 ps, fetch to decoder 734.4 ps, worst path between flops of the fetch 765.7 ps. This RTL has the y buffer's port skids and the x load beat turn (inside the black boxes) and the reset job mode and W last flag of `mw_seq` and `mw_wr_mgr`. Met before on the RTL of commit 182533b (547,183 cells, register 783.0 ps, I/O 448.5 ps, gates from 896.4 ps). The first command fails after timing because the flattened netlist has no pin or net by those `THROUGH` names. No cell count of `u_fetch` alone (see Top level in the timing guide) |
| Whole small build at the slow corner, before placement | `make synth UNIT=mw_spmv_top BUILD_KIND=small THROUGH="u_fetch/s_credit_valid u_decode/m_str_pop*"` | Met on commit 9490dca, whose RTL is that of af5c871: 927,312 cells, 208 macros, WNS 0; register 385.4 ps (`u_seq/state_reg[2]` to a lane queue address of `u_xbuf`, 30 cells), input and output 492.0 ps (`s_apb_paddr[7]` to `s_apb_prdata[11]`); clock gating checks of the 10 unit gates 761.5 ps (the fetch's gate) to 1,440.8 ps (the decoder's), none unconstrained; fetch credit 612.6 ps and structure pop 748.9 ps; `u_ybuf` 163,423 cells (`u_wb` 140,635), `u_xbuf` 76,887, `u_comb` 62,004. The flops reset in af5c871 were timed on the same netlist with `make -C syn sta` and their pins in `THROUGH` (see Small build, whole, in the timing guide): every path into them 1,115.3 ps or more, and out of them 860.6 ps or more (`prec_reg` of `mw_seq` to the writeback address of `u_ybuf`). On commit 37a4229: 923,582 cells and 355.1 ps of register slack |
| Every unit of the large build at the slow corner, before placement | `make synth UNIT=...` | Met on commit 9490dca, WNS 0, `gating none`: `mw_ybuf` with the turn of its update slots, its port skids and the reset of its bank port select (329,909 cells, 207 macros, register 844.3 ps, input 134.1 ps from `job_beta[8]` to `u_wb/group_addr_reg[47]`, output 455.6 ps, 803.3 ps into `s_upd_ready` and 2,018.8 ps into `cmd_port_reg`) and `mw_fetch` with its stream hold (384,599 cells, 349 macros, register 1,249.5 ps, input 462.8 ps from `s_credit_valid` to a credit register, output 614.4 ps, at least 930.3 ps on its ports to the x buffer and 614.4 ps on those to the lanes), `mw_seq` with its job mode reset (36,269 cells, 6 macros, register 1,280.1 ps, port 842.7 ps) and `mw_wr_mgr` with its W last flag reset (10,490 cells, register 1,626.0 ps, port 697.9 ps). Met on commit 593a145, WNS 0, `gating none`: `mw_xbuf` with its load beats turned once per port (364,882 cells, 384 macros, register 912.2 ps, input 234.9 ps, output 266.8 ps; 16 lanes 206,609, the two replicas without their lanes 123,222, `mw_xbuf` itself 35,051; on commit 37a4229, before the turn, 371,344 cells and `mw_xbuf` itself 42,278). Met on commit 37a4229, WNS 0, no clock gate in a unit (`gating none`): `mw_cmd` (31,263 cells, register 1,263.2 ps, port 507.9 ps), `mw_pwr` (467 cells, register 2,112.3 ps, port 785.9 ps), `mw_rd_mgr` (10,268 cells, register 1,600.1 ps, port 560.8 ps), `mw_fp_mul` (26,542 cells, register 997.9 ps, input 1,537.8 ps, output 1,600.6 ps) and `mw_fp_add` (5,663 cells, register 1,276.1 ps, input 1,537.8 ps, output 1,600.6 ps). Met on RTL that these units still have at 37a4229, and not run again: `mw_decode` with its paired replay (136,571 cells, register 772.2 ps, port 45.0 ps), `mw_comb` with its phase order, 64 contexts and order queue in RAM (309,155 cells, 5 macros, register 350.7 ps, input 718.8 ps, output 741.9 ps), `mw_racc` after its split (56,494 cells, register 1,168.1 ps) and `mw_lane` (46,679 cells, register 1,062.7 ps, port 632.2 ps). The flops and macros of `mw_fetch` were also timed inside the top-level run with black boxes on the RTL of 182533b (row above). Met on commit bc0ec56 with `make synth UNIT=mw_ecc_enc` and `make synth UNIT=mw_ecc_dec` (x word, `DATA_W` 64) and the same with `PARAMS="DATA_W 72"` (y word), timed against a virtual clock because they have no clock port: `mw_ecc_enc` 138 and 156 cells, port 704.8 and 704.0 ps; `mw_ecc_dec` 431 and 485 cells, port 338.7 and 345.2 ps (see Results in the timing guide) |
| Area cuts, large build | `make synth UNIT=mw_fetch`, `make synth UNIT=mw_seq`, `make synth UNIT=mw_racc`, `make synth UNIT=mw_ybuf BLACKBOXES="mw_fp_mul mw_fp_add"` | `mw_fetch` 429,052 to 384,612 cells (one head beat in the value and index streams, and 384,599 on commit 9490dca with the stream hold), `mw_seq` 77,301 to 35,885 cells (tile entries in one RAM), `mw_racc` 62,659 to 56,494 cells with WNS 0 and 1,168.1 ps of register slack (the last tree add of a row writes the reorder buffer, which drops a read port of the pool), `mw_ybuf` outside its adders and multipliers 67,365 to 64,177 cells and 209 to 207 macros with the wider y code included |
| Adder layout, slow (WC) and fast (BC) corners at 2,500 ps | `make pnr UNIT=mw_fp_add` | Met on commit 093b6cd and again, with the same figures and the power grid check, on commit a9d1c6a: routed with 0 DRC violations; setup 1,135.6 ps (WC) and 1,567.3 ps (BC), hold 57.1 ps (WC) and 7.7 ps (BC), TNS 0; 6,766 cells, no macro, core 1,804 um² at 44.8% utilization; 1.78 mW (WC) and 2.86 mW (BC); every instance on the VDD and VSS grids (see Layout results in the timing guide) |
| Small build's top level from X in Icarus | `make gate UNIT=mw_spmv_top BUILD_KIND=small` on the netlist of `make synth UNIT=mw_spmv_top BUILD_KIND=small`, both on commit 9490dca | Fails (see the known issues): after 8 reset cycles all 17 control output bits are known, the APB setup completes and the descriptor and table bursts at cycles 44 to 86 are taken as in the RTL run, but `m_axi_rd_arvalid[0]` is unknown from cycle 88 and no further burst is taken before the watchdog at cycle 3,000. The target took 26 minutes 22 seconds (about 2 cycles a second) and at most 9.2 GB, while building. `make gate-rtl` passes on the same commit. The large build is not simulated at gate level |
| Multiplier layout, slow (WC) and fast (BC) corners at 2,500 ps | `make pnr UNIT=mw_fp_mul` | Met on commit 182533b: routed with 0 DRC violations; setup 546.3 ps (WC) and 1,504.1 ps (BC), hold 42.9 ps (WC) and 6.9 ps (BC), TNS 0; 27,555 cells, no macro, core 8,055 um² at 41.0% utilization; 8.0 mW (WC) and 13.1 mW (BC); every instance on the VDD and VSS grids (see Layout results in the timing guide) |
| y buffer bank layout, large build, slow (WC) and fast (BC) corners at 2,500 ps | `make pnr UNIT=mw_ybuf_bank` | Met on commit 43647c5, with hold repaired to a 30 ps margin in units with macros: routed with 0 DRC violations; setup 899.0 ps (WC) and 1,466.5 ps (BC), hold 94.1 ps (WC) and 14.0 ps (BC), TNS 0; 10,491 cells and 24 macros, core 28,796 um² at 31.2% utilization; 30.6 mW (WC) and 31.6 mW (BC); every instance on the VDD and VSS grids. The run before it, on commit 182533b with a 10 ps margin, missed hold at the fast corner by 4.8 ps (see Layout results in the timing guide) |
| Routed adder and multiplier from X in Icarus | `make gate UNIT=mw_fp_add`, `make gate UNIT=mw_fp_mul` | Passed, the adder on commit a9d1c6a and the multiplier on commit 182533b: `out_valid` low after 4 reset cycles with every input unknown, 848 of 848 SoftFloat vectors matched at 6 cycles |

## Known issues

Failing top-level tests are listed with their reason in
`dv/tests/known_issues.txt`, which lists seed 362 of the large build's random
regression. CI skips a listed test and prints it as KNOWN, `make model-check`
prints a listed case's failed check as KNOWN,
`make throughput` runs a listed throughput case, prints its miss as a known
issue and still fails, and `make test-known` runs the listed ones.

| Issue | Reason |
|---|---|
| y buffer port path | `make synth UNIT=mw_ybuf BLACKBOXES="mw_fp_mul mw_fp_add"` on commit b6d474b, which adds the turn of the update slots, missed the clock by 94.6 ps (TNS -317.9 ps) on the path from `s_upd_valid[0]` to `s_upd_ready[11]` through the update selection. Each update port now ends in a two-entry skid whose ready is a register, and the same target meets on commit a51a3d7: 75,385 cells, 207 macros, WNS 0, register 845.8 ps, input 236.0 ps (`job_prec` to `u_wb.yreq_addr_reg[33]`), output 735.1 ps (`abort` to `s_ytile_ready`), and 768.4 ps into `s_upd_ready` (see Results in the timing guide). The whole unit with the turn and the skids meets on commit 9490dca (`make synth UNIT=mw_ybuf`, 36 minutes), with 803.3 ps from `abort` into `s_upd_ready` |
| Units not timed on this release's RTL | The large build's top level has never been synthesized whole. The RTL of commit 9490dca is timed whole in the small build, in the large build's top level with its five largest kinds of unit as black boxes, and in `mw_ybuf`, `mw_fetch`, `mw_seq` and `mw_wr_mgr` alone (the small build's y bank port select is a constant with no flop). `mw_xbuf` was last timed on commit 593a145, whose x buffer RTL is the same. The ports of `mw_fetch` to the x buffer and the lanes are timed in the large build only in its own run, against the 750 ps port budgets, because the top-level run leaves those units as black boxes |
| Whole top level not laid out | A layout takes about 18 GB for 60,000 cells on ASAP7 and the machines have 23 GB, shared. The small build's top level has 927,312 cells in `make synth UNIT=mw_spmv_top BUILD_KIND=small` on commit 9490dca, and the large build's has 543,113 cells on the same commit with five kinds of unit left as black boxes and has never been synthesized whole, so neither is laid out and layout runs unit by unit. A lane with its row accumulator (about 110,000 cells) does not fit either |
| Unit area | `mw_xbuf` 364,882 cells on commit 593a145 (16 lanes 206,609, the two replicas without their lanes 123,222, the load beat mapping 35,051, against 371,344 and 42,278 on commit 37a4229), `mw_ybuf` 329,909 on commit 9490dca (its eight writeback multipliers 219,786, which the writeback rate needs, against 314,947 and 215,794 on commit 37a4229), `mw_comb` about 281,000 and `mw_racc` 56,494 per lane after its split (62,659 before); a per-lane operand select in `mw_comb` saved 14% but missed the clock by 171.5 ps and was taken back, and of the two x buffer cuts in the timing guide the shared load FIFO is not made; the burst-tracking FIFOs of `mw_fetch` (66,000 cells) and the decoder's per-job width and base (about 2,900 flops) are left, with the reasons in the timing guide |
| y tag sweep and the idle limit | The y buffer sweeps its row tile tags for 256 cycles after reset and after every 255th row tile, with its clock on; engine idle waits for the sweep, so the 32-cycle limit counts from its end |
| Counter width | No simulation runs past 2^32 events, so the wrap of the 64-bit counters and their high-half latch above that are not tested |
| Mutants not killed by a test | Every row that no test kills but M48 is marked `proof` and is proved in `make mutants` by its lines of `dv/mutants/proofs.tsv`, one or more for every build that elaborates its line. M48 (the reset value of the x buffer's second injection bit position) is waived, the only waiver of the two the table allows: its miter proves the small build's parameters by hand, but the large build's miter did not give a verdict in about 16 minutes, so `make mutants` runs `test-xbuf` on it and counts it as a waived survivor. M38's large-build proof takes about 20 minutes, the longest row of CI. M28, M65, M81 and M87 are proved with slang's out-of-range selects read as warnings, because slang rejects their copies although the language defines them. The proofs use Yosys's equiv passes and SymbiYosys miters, not eqy or mcy as the requirements name, because eqy did not finish on these units |
| CI takes longer than its half-hour aim | `.ci/run` passed in 28 minutes 22 seconds (1,696 s for the make) in a clean clone of commit 8007186 with an empty HOME and a warm compiler cache on 8 cores, with the whole mutant table (93 rows) and `make gate-rtl` in it and no other heavy job on the machine. Earlier, `.ci/run` passed in 49 minutes 9 seconds (with the installs) in a clean clone of commit 03d2ae5 with an empty HOME and an empty compiler cache on 8 cores, with the 200-seed regression of both builds and a layout running beside it (load average 15 to 23). Lint, elab, every unit test, both top-level suites (small 184 passed and 2 runs KNOWN, large 129 passed), the CI regression seeds, the model checks (one case KNOWN), the 10 proofs and all 77 CI mutants passed. The CI run that landed commit 37a4229 took 1,795 seconds on an 8-core machine. Limited to two cores (`taskset` on two cores, so that `nproc` and the make jobs were 2), `.ci/run` in a clean clone of commit 37a4229 with an empty HOME and compiler cache passed in 126 minutes 42 seconds, over the 120-minute limit of a two-core machine, while the other six cores ran other work at a load average of 20 to 45. It used 222 minutes of CPU time, so on two idle cores it would still take close to the limit. An earlier two-core attempt, on commit 8e743d2, was stopped after 94 minutes. On commit 87f40ea, a clean-clone run beside two layouts and a second CI run (load average up to 36) took 3,524 seconds and failed only because mutant M64's copy did not build its harness and finish `test-top-small` within the 2,400-second limit, which counts as no kill; every test, proof and the other 76 mutants passed or were killed. `dv/mutants/run.sh` now deletes a killed mutant's copy and keeps its log, because an earlier CI run filled the disk with the copies. On commit 14c1c5f, with a warm compiler cache on a quiet machine, `.ci/run` passed in 1,377 seconds with 77 mutants. `make mutants` now also runs every proof line, two at a time, which took 8 minutes for the eleven `proof` rows on a shared machine (see Mutants above), and CI has not been timed with them |
| Bounded and reduced proofs | The SECDED proofs are bounded at depth 8, which reaches every state of their wrappers. The FIFO's RAM branch is compared in 4 of its 1,025 data bits. The Q-channel proof takes the command processor's `quiet` as an input |
| Result check bound on underflowing products | Seed 362 of the large build's random regression (`large_regress_362` in `dv/tests/cases/regress_large.json`) fails the result check in row 38 of job 1, a binary32 row with one subnormal product and α of 2.5. The engine's y equals the model's bit for bit, and both equal the product rounded and then scaled by α and rounded again. The check allows half a subnormal step per operation but does not scale the products' share by the magnitude of α, so the row is 2.42e-45 from the exact value against a bound of 2.10e-45. `make model-check` prints the case as KNOWN while it stays listed. Widening the bound is a change of a check threshold and is not made here |
| Random regression limits | `TIMEOUT` is not drawn, because the cycle in which a job stops making progress depends on the latency draws (the `delay` runs cover it). A dropped product and a duplicated product of equal bits in the same row would leave the count and y unchanged, so the first invariant cannot see that pair. The testbench cannot see when a planted or SECDED error is detected, so for those jobs it checks only that no write leaves the job's y rows and completion slot, not that none issues after the error |
| Coverage not in CI | `make coverage` builds both harnesses again with coverage, and the large one took 49 minutes to compile at `-O1` on a shared machine (85 minutes at `-O2` before), so CI runs the plain suites and the coverage figures come from a separate run |
| Coverage of the decoder and fetch benches | Their unit benches never call the model's `final()`, so they add no coverage data; the two units are measured by the top-level suites, at 100% of their lines |
| Coverage below 90% | `mw_fp_lzc.v` branches 75%, because its all-zero arm is never taken. The adder and the multiplier append ones below the value they count, so they cannot present zero, and the row accumulator's pool presents zero only with all 24 entries in use, which no test reaches (a probe of the pool count over the accumulator bench's profiles, run outside any make target, found at most 16) |
| Layout | `mw_fp_add` (commit a9d1c6a), `mw_fp_mul` (commit 182533b) and the large build's y buffer bank `mw_ybuf_bank` (commit 43647c5, its fourth run) are laid out and meet the target at both corners. No x buffer replica and no lane with its row accumulator has been laid out, and the small build's bank needs 1,024 rows, which `syn/config.mk` does not set |
| Gate-level test of the top level | The release asks that the synthesized netlist pass one top-level test and leave reset from X with every control output known. On the small build's netlist of commit 9490dca (`make gate UNIT=mw_spmv_top BUILD_KIND=small`) every control output is known after reset, but the test fails. After the first four read bursts `m_axi_rd_arvalid[0]` is unknown from cycle 88, and later the write channel and `irq`, so the watchdog stops the run at cycle 3,000. Waveforms taken by hand outside the make target show two sources. The first is pessimism of zero-delay simulation, and the second looks like it but was not shown to be. `walk_col_rem_reg` and `walk_row_rem_reg` in `mw_seq_tiles` have no reset, and three of their bits stay unknown through the load at the job start, because the mapped load logic ANDs each such bit with its own inverse. The table walk of the credit tiles then turns unknown at its first grant. The combiner's idle, and so its clock enable, is unknown from the first cycle after reset because its mapped pick logic reads the unreset context numbers of the empty window entries (`ctx_reg` in `mw_comb_lane`). The RTL is unchanged and no fix has been tried, so whether the run can pass once these registers are reset is not known (see Gate-level simulation in the timing guide). `make gate-rtl` passes on the same commit. Icarus cannot read the bound checkers, so neither Icarus run has them. The large build is not simulated at gate level. The netlist run is listed in `dv/tests/known_issues.txt` |
