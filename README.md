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
| `make test` | Unit tests, reference model checks, top-level tests and seeds 1 to 4 of the random regression on both builds |
| `make regress SEEDS=200` | The random regression, seeds 1 to `SEEDS` on each build, with the passed and failed count per build |
| `make test-known` | The tests of `dv/tests/known_issues.txt` on both builds, reporting any that now pass; exits 0 |
| `make throughput` | The throughput measurement of both builds and formats with its cycle account; fails when a target is missed, and prints a miss that is listed as a known issue as such |
| `make power` | The throughput runs of both builds and formats with the power figures from the enable probes; fails when a power target is missed |
| `make mutants` | The mutants of `dv/mutants/mutants.tsv` whose units have joined CI, each on a copy of the tree that slang must elaborate in both builds before its test runs |
| `make formal` | SymbiYosys proofs of the SECDED code, `mw_fifo`, the combiner's free list, the Q-channel of `mw_pwr` and the AXI channels of the read and write managers (see `doc/verification.rst`); fails on any proof that fails, errors, times out or has no verdict, except the listed known ones |
| `make coverage` | Line and branch coverage of `rtl/` merged over the unit tests and both top-level CI suites, and the functional bins of the testbench; fails when a file is below 90% or a bin is missed, unless `dv/cov/waivers.txt` lists it as known |
| `make synth UNIT=mw_fp_add` | OpenROAD flow synthesis of one unit and slow-corner timing, with the clock gating checks; `BUILD_KIND=small` builds the small parameters, `UNIT=mw_spmv_top` the whole top level and `BLACKBOXES` leaves modules out; fails on a missing summary line or negative slack |
| `make pnr UNIT=mw_fp_add` | OpenROAD flow layout of one unit through routing and finishing at both corners, then `syn/pnr_report.py`; fails on a missing report, a DRC violation, negative slack or an instance off the power grid |
| `make gate UNIT=mw_fp_add` | Icarus simulation of the routed netlist of `mw_fp_add` or `mw_fp_mul` from unknown flops, after `make pnr` of the same unit; fails unless reset makes `out_valid` known and 848 SoftFloat vectors of the unit test's generator match |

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
| Power manager, 20,000 random cycles | `make test-pwr` | Pass |
| Counters, both builds' parameters | `make test-cnt` | Pass |
| Reference model against SciPy and exact sums | `make model-check` | Pass, 177 cases |
| Top level, small build | `make test-top-small` | 171 passed, 0 failed in `.ci/run` on commit 00c8763 (every block-format, SECDED with the y tag flips, write-error, bank sleep, idle Q-channel and reset, counter and coverage test included, and the cases for the paired replay, many rows in the combiner and two x loads in flight) |
| Top level, large build | `make test-top-large` | 129 passed, 0 failed (the same tests where the large build has them), in `.ci/run` on commit 00c8763 |
| Random regression, 200 seeds per build | `make regress SEEDS=200` | On the RTL before this release's decoder, combiner and x load changes: small 200 passed, 0 failed (20.0 minutes at `TB_JOBS=3`); large 200 passed, 0 failed (26.6 minutes); the slowest job used 26.3% (small) and 22.9% (large) of its completion bound. On this release's RTL only the four CI seeds of each build were run, and passed (see the known issues) |
| Row-interleaved throughput | `make throughput` | Small 96.49% (51,816 cycles) and large 88.46% (14,130 cycles) of peak (target 85%), met |
| Block-interleaved throughput | `make throughput` | Small 84.99% (58,825 cycles) of peak (target 80%), met; large 79.25% (15,772 cycles), missed by 147 cycles (see the known issues); the cycle account of both builds is under Throughput in the timing guide |
| Datapath enable-cycles with no valid operand, throughput runs | `dv/tb/power_report.py` (the report of `make power`) over the `make throughput` runs | Large row 0.000% (42 of 9,077,542), large block 0.002% (154 of 9,338,153), small row 0.000% (14 of 9,093,286), small block 0.003% (262 of 9,325,760) (target below 3%), met |
| Last enable after engine idle, throughput runs | `dv/tb/power_report.py` over the `make throughput` runs | 3 cycles in all four runs (target at most 32), met |
| Formal proofs | `make formal` | All 10 proofs pass, the SECDED ones bounded at depth 8 (complete for their wrappers) and the rest unbounded; 2 minutes 21 seconds with `-j2` on a loaded machine |
| Line and branch coverage of `rtl/` | `make coverage` (`cov-units`, `cov-top-small` and seven cases of the large suite) | On the RTL before this release's decoder, combiner and x load changes: 50 of the 52 files with points at or above 90% of both (target 90% in every file); 718 of 719 line points and 1,418 of 1,430 branch points; `mw_cmd_regs.v` branches 89.3% and `mw_fp_lzc.v` branches 75%, both listed as known |
| Functional bins | `make coverage` (the same runs) | On the same RTL: 104 of 119 hit, the other 15 listed as known with their reasons |
| Mutants | `make mutants` | 74 of the 88 rows are in CI and killed: 24 of the first draw of 30 (whose row M2 left with its line and was replaced by M55, and whose row M28 does not build), 20 of the 24 rows drawn over the combiner, the decoder's order logic and the x and y buffers, 11 of the 13 rows left of those drawn over the power manager, the unit clock gate wiring and the new enable and counter logic (M56 to M69), 15 of the 18 rows left of those drawn over the lines of the stream fetch's single head beat, the tile entry store, the decoder split, the RAM stack and the bank sleep (M70 to M89), and the 4 rows drawn in place of M28, M65, M81 and M87 (M90 to M93). Six more are proved equivalent for every build that elaborates their line and two for the small build's parameters only, two are waived and four are open (see the known issues) |
| Large build's top level with `mw_xbuf`, `mw_ybuf`, `mw_comb`, `mw_lane` and `mw_racc` as black boxes, slow corner, before placement | `make synth UNIT=mw_spmv_top BUILD_KIND=large BLACKBOXES="mw_xbuf mw_ybuf mw_comb mw_lane mw_racc"` | Met on commit 651117b: 526,712 cells, 355 macros, WNS 0; register 793.9 ps, input 404.0 ps, output 329.6 ps; clock gating checks of the 22 unit gates 891.9 ps or more; fetch credit 796.1 ps; structure heads 840.4 ps (see `doc/timing.rst`) |
| Whole small build at the slow corner, before placement | `make synth UNIT=mw_spmv_top BUILD_KIND=small` | Met on commit 651117b: 934,527 cells, 207 macros, WNS 0; register 455.8 ps, port 475.9 ps; clock gating checks of the 10 unit gates 821.7 ps or more; fetch credit 604.8 ps and structure pop 699.6 ps (see `doc/timing.rst`) |
| Every unit of the large build at the slow corner, before placement | `make synth UNIT=...` | Met on this release's RTL: `mw_decode` with its paired replay (136,571 cells, register 772.2 ps, port 45.0 ps), `mw_comb` with its phase order, 64 contexts and order queue in RAM (309,155 cells, 5 macros, register 350.7 ps, input 718.8 ps, output 741.9 ps) and `mw_seq` with its x loads in flight (36,864 cells, register 1,335.3 ps, port 847.1 ps); met on earlier RTL and not run again since their last change: `mw_xbuf` on commit 81b930c, before its waiting load (370,579 cells, 384 macros, register 917.5 ps, input 204.0 ps, output 297.2 ps), `mw_racc` after its split (56,494 cells, register 1,168.1 ps), `mw_fp_add` on commit 651117b (5,663 cells, register 1,276.1 ps) and the other units on RTL before 651117b; `mw_ybuf` with its abort path change is in the known issues (see Results in the timing guide) |
| Area cuts, large build | `make synth UNIT=mw_fetch`, `make synth UNIT=mw_seq`, `make synth UNIT=mw_racc`, `make synth UNIT=mw_ybuf BLACKBOXES="mw_fp_mul mw_fp_add"` | `mw_fetch` 429,052 to 384,612 cells (one head beat in the value and index streams), `mw_seq` 77,301 to 35,885 cells (tile entries in one RAM), `mw_racc` 62,659 to 56,494 cells with WNS 0 and 1,168.1 ps of register slack (the last tree add of a row writes the reorder buffer, which drops a read port of the pool), `mw_ybuf` outside its adders and multipliers 67,365 to 64,177 cells and 209 to 207 macros with the wider y code included |
| Adder layout, slow (WC) and fast (BC) corners at 2,500 ps | `make pnr UNIT=mw_fp_add` | Met on commit 093b6cd and again, with the same figures and the power grid check, on commit a9d1c6a: routed with 0 DRC violations; setup 1,135.6 ps (WC) and 1,567.3 ps (BC), hold 57.1 ps (WC) and 7.7 ps (BC), TNS 0; 6,766 cells, no macro, core 1,804 um² at 44.8% utilization; 1.78 mW (WC) and 2.86 mW (BC); every instance on the VDD and VSS grids (see `doc/timing.rst`) |
| Multiplier and y buffer bank layout | `make pnr UNIT=mw_fp_mul`, `make pnr UNIT=mw_ybuf_bank` | Not finished, so no routed figures (see the known issues) |
| Routed adder from X in Icarus | `make gate UNIT=mw_fp_add` | Passed on commit a9d1c6a: `out_valid` low after 4 reset cycles with every input unknown, 848 of 848 SoftFloat vectors matched at 6 cycles. The multiplier's routed netlist does not exist yet; its netlist after global routing passed the same bench with `GATE_NETLIST` set, as did the adder's |

## Known issues

Failing top-level tests are listed with their reason in
`dv/tests/known_issues.txt`, which lists the block-interleaved throughput
run of the large build. CI skips a listed test and prints it as KNOWN,
`make throughput` runs a listed throughput case, prints its miss as a known
issue and still fails, and `make test-known` runs the listed ones.

| Issue | Reason |
|---|---|
| Block-interleaved throughput below 80% in the large build | 79.25% of peak (15,772 cycles against 15,625 for 80%) after the paired replay, the combiner's 64 contexts and 64-entry order queue, the x loads in flight and the stream hold for the first x load. The lanes now lose little to the decoder (halted 2,193 cycles on the combiner order, but 4,334 on full lane job queues, so it runs ahead), and the miss is at the job's ends. The first nonzero comes 1,171 cycles after the doorbell, behind the first x load (723 cycles for 512 cycles of bank writes), and the interrupt 1,381 cycles after the last nonzero, against 493 in the row run: the writeback frontier of the last column tile waits at the wide row, and 669 of the 1,337 write beats remain at the last nonzero. An earlier form of the paired replay, which decided the pairing from the windows of the same cycle and missed timing on the structure pop path, took 15,596 cycles (80.14%) together with an earlier form of the x loads, whose first load did not wait for the lane table check (cycle account under Throughput in the timing guide; design review rows T23 and T26) |
| Units not timed on this release's RTL | `mw_ybuf` with its abort path change and the tree that finds a mark's highest row was not synthesized (a run of the abort change alone was stopped unfinished; equivalence of the abort change was shown with Yosys's equivalence passes by hand, outside any make target). `mw_xbuf` with its waiting load and `mw_fetch` with its stream hold were not synthesized since their last runs (370,579 cells on commit 81b930c and 384,612 cells before 651117b). Neither top level was synthesized on this RTL: the whole small build and the large build's top level with black boxes were last timed on commit 651117b, and the large build's top level has never been synthesized whole |
| Whole top level not laid out | A layout takes about 18 GB for 60,000 cells on ASAP7 and the machines have 23 GB, shared. The small build's top level has 934,527 cells in `make synth UNIT=mw_spmv_top BUILD_KIND=small` on commit 651117b, and the large build's has 526,712 cells with five kinds of unit left as black boxes and has never been synthesized whole, so neither is laid out and layout runs unit by unit. A lane with its row accumulator (about 110,000 cells) does not fit either |
| Unit area | `mw_xbuf` 370,579 cells with its slice ports (16 lanes 205,438, the two replicas without their lanes 123,735, the load beat mapping 41,406), `mw_ybuf` about 316,000 (its eight writeback multipliers about 217,000, which the writeback rate needs), `mw_comb` about 281,000 and `mw_racc` 56,494 per lane after its split (62,659 before); a per-lane operand select in `mw_comb` saved 14% but missed the clock by 171.5 ps and was taken back, and the two x buffer cuts in `doc/timing.rst` are not made; the burst-tracking FIFOs of `mw_fetch` (66,000 cells) and the decoder's per-job width and base (about 2,900 flops) are left, with the reasons in `doc/timing.rst` |
| y tag sweep and the idle limit | The y buffer sweeps its row tile tags for 256 cycles after reset and after every 255th row tile, with its clock on; engine idle waits for the sweep, so the 32-cycle limit counts from its end |
| Counter width | No simulation runs past 2^32 events, so the wrap of the 64-bit counters and their high-half latch above that are not tested |
| Mutants not killed by a test | Proved equivalent with `dv/mutants/equiv.sh`: M18 and M26 with eqy, M27 with eqy and again with `--passes` after the accumulator split, M35 with eqy for the small build's parameters and with `--passes` for the large build's, M68 with `--passes` before and after the split (`mw_racc` has one parameter set) and M74 with `--passes` for the large build's parameters, the only build that elaborates its line. M38 and M47 are proved with `--passes` for the small build's parameters only; the large-build run of M38 did not finish in the time given and M47's was not run. `--passes` proves with Yosys's equiv passes, not with eqy or mcy as the requirements name, because eqy did not finish on these units. Two are waived: M13 changes the reset value of the descriptor read's error flag, which is cleared before every descriptor read and never read before that, and M21 changes the address of a table client that is tied off on every port but port 0. Open: M48 changes the reset value of an injection bit position, which by reading the RTL never reaches an output, and is not proved because both methods pair that register, and the load FIFO words that carry it, by name; M62 samples `SLEEP_EN` in any cycle with the x buffer's clock on and `job_ready` high, and a trial run found no such cycle outside a job start; M73 and M78 keep the large build's tile entry store read turn with one reader, which the store checker's round-robin assertion now fails on, but their runs of the large build's suite had not finished. M28, M65, M81 and M87 ran a generate loop one past its end, which slang rejects, so they do not build and left the table; `dv/mutants/run.sh` now elaborates both builds of every copy with slang first. The test plan's Mutants section gives each row's outcome |
| CI takes longer than its half-hour aim | `.ci/run` took 44 minutes 57 seconds (with the installs) in a clean clone of commit 00c8763 with an empty HOME and an empty compiler cache on 8 cores, with a layout on two cores, a unit synthesis and four throughput simulations running beside it. Lint, elab, every unit test, both top-level suites (small 171 passed, large 129 passed), the CI regression seeds and the 10 proofs passed, and 73 of the 74 CI mutants were killed; M70 survived `test-decode`, and the next commit adds the decoder bench case that kills it, run through `dv/mutants/run.sh`. That commit and the documents after it were not run through `.ci/run` again. The same run limited to two jobs on two cores was tried on commit 8e743d2 on a machine with a load average between 27 and 55 and stopped after 94 minutes with both harnesses verilated and neither compiled, so a two-core machine with a 120-minute limit is not shown to pass. Commit 37a1091 compiles each harness in the job that verilates it, and commit ef19272 holds the unit-test mutants until both harnesses are built when the tests run in the same make; their effect on an idle machine has not been timed |
| Bounded and reduced proofs | The SECDED proofs are bounded at depth 8, which reaches every state of their wrappers. The FIFO's RAM branch is compared in 4 of its 1,025 data bits. The Q-channel proof takes the command processor's `quiet` as an input |
| Random regression after this release's changes | `make regress SEEDS=200` was not run on this release's RTL (the paired replay, the combiner's sizes and the x loads in flight); only the four CI seeds of each build and both top-level suites ran on it |
| Coverage after this release's changes | `make coverage` was not run on this release's RTL; its figures are those of the RTL before the paired replay, the combiner's sizes and the x loads in flight |
| Random regression limits | `TIMEOUT` is not drawn, because the cycle in which a job stops making progress depends on the latency draws (the `delay` runs cover it). A dropped product and a duplicated product of equal bits in the same row would leave the count and y unchanged, so the first invariant cannot see that pair. The testbench cannot see when a planted or SECDED error is detected, so for those jobs it checks only that no write leaves the job's y rows and completion slot, not that none issues after the error |
| Coverage of the large build | The large build's coverage harness took 85 minutes to compile on a shared machine, so only seven cases of its CI suite (ten tests) were run with coverage, and `make coverage` has not been run whole |
| Coverage not in CI | `make coverage` builds both harnesses again with coverage, and the large one took 85 minutes to compile, so CI runs the plain suites and the coverage figures come from a separate run |
| Coverage of the decoder and fetch benches | Their unit benches never call the model's `final()`, so they add no coverage data; the two units are measured by the top-level suites, at 100% of their lines |
| Coverage below 90% | `mw_cmd_regs.v` branches 89.3%, because no test writes the ring registers while `ENABLE` is set or wraps `DRING_CONS`; `mw_fp_lzc.v` branches 75%, because no test presents an all-zero input to the count, and whether the adder can is not decided |
| Layout | Only `mw_fp_add` is laid out, and it meets the target. `make pnr UNIT=mw_fp_mul` (commit 37a4229) had completed placement, clock tree synthesis and global routing with no setup violation (868 hold buffers) and was in the first iteration of detailed routing when these results were recorded. `make pnr UNIT=mw_ybuf_bank` failed once in clock tree synthesis with the flow's macro placement (two clock buffers could not be legalized between the halos); the second run (commit a9d1c6a), with the macros placed by `syn/pnr_macros.tcl`, completed global routing with 834.5 ps of setup and 10.1 ps of hold slack in the flow's estimate, 24 macros and a power grid that reaches every macro, and was stopped at 20% of the first detailed routing iteration because the machine ran out of memory. No x buffer replica has been laid out, and the small build's bank needs 1,024 rows, which `syn/config.mk` does not set |
| Gate-level test of the top level | The release asks that the synthesized netlist pass one top-level test and leave reset from X with every control output known. `make gate` runs only the routed adder and multiplier, and no top-level or other unit netlist has been simulated |
