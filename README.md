# Mweru-SpMV

Mweru-SpMV is a sparse matrix-vector multiply engine that computes
y = αAx + βy in IEEE 754 binary64 or binary32. Host software packs the matrix
into one stream of values, column indices and structure entries per lane, and
the engine rebuilds the row of every nonzero by replaying the host's dealing
rule, so no lane walks the matrix structure. The RTL is Verilog-2005 with
SystemVerilog checkers bound to it.

Both builds are made from one RTL, and each build carries every feature
below. The `ID` register reads 0x4D570101 in both builds: block 0x4D57,
major revision 1 and minor revision 1. Minor revision 1 adds the
descriptor read and write port watches under `TIMEOUT`, `FATAL_STATUS.SOURCE`,
and the stop of every port and register after a fatal stop, to release 1.0
(minor revision 0). The `BUILD` register gives the lanes, read ports and tile
size.

| Build | File list | Lanes | AXI4 read ports | x and y tile entries | SRAM macros |
|---|---|---|---|---|---|
| Large | `rtl/mw_large.f` | 16 | 8 | 16,384 | 951 |
| Small | `rtl/mw_small.f` | 4 | 2 | 4,096 | 208 |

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
  per-lane value, index and structure FIFOs, and one AXI4 write manager that
  tracks write responses.
- A structure decoder that replays the dealing rule by countdown. It serves
  every tied lane in one cycle, serves the lanes due one unit later in the
  same cycle when their entries are in view, and skips time while no lane is
  served, so it runs ahead of the lanes.
- A banked, replicated x buffer with per-lane lookahead queues, two grants per
  lane per cycle and same-entry merging. It is used as two halves, so the
  next column tile's x loads while the lanes compute, and a load writes one
  macro slice of a bank while the lanes read another. A load that spans both
  halves writes a word into each half of every bank in the same cycle.
- A banked y buffer with read-modify-write of partial sums, α and β scaling
  and whole-burst writeback.
- SECDED on every x word (Hsiao 72,64) and on every y word with its row tile
  tag (Hsiao 80,72), with correction, counting and injection of single and
  double flips through `ECC_INJECT` and `ECC_ENTRY`.
- Errors (invalid descriptor, read and write errors, column range, length
  mismatch, uncorrectable ECC, timeout) abort the job with no write outside
  its y rows and its completion slot, and the record carries the detail.
- A `TIMEOUT` watchdog on every transfer: the job in the datapath, the
  descriptor read (also when fetched ahead) and every write of the write
  port (also a record written while the next job runs). A transfer that
  makes no progress ends in a fatal stop that names its cause, issues no
  further address, takes and drops late beats and responses, and holds every
  register for software to read.
- AMBA Q-channel, with the accept decision taken from the same registered
  state as the start of work.
- A power manager that gates the clock of every datapath unit from the units'
  idle reports and the transfers presented to them, with no wake latency.
  Datapath register banks load only with valid operands, and with
  `CTRL.SLEEP_EN` set the x and y macros outside the tiles in use sleep.
- Counters of jobs, nonzeros, busy cycles, bytes read and written, corrected
  and uncorrectable ECC words, and per lane the busy cycles split into
  multiplies and stalls on x, on an empty stream and on the y side.

The interface specification is the guide for integration and software. The
microarchitecture guide describes the units, the design review keeps the
faults found in the plan, the test plan is the verification guide, and the
timing guide holds the synthesis, layout and throughput detail. All five are
in `doc/`, and the register header is `sw/include/mw_spmv_regs.h`.

## Running

```
make lint test elab
```

Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible and Icarus
Verilog must be on PATH, with the Python packages of `dv/requirements.txt`.
When ccache is installed, every C++ compile goes through it. `.ci/run`
installs make, g++, Python, ccache and the Python packages, fails unless the
tools above are on PATH, and runs `make mutant-proofs test lint elab formal
mutants` in one make. The synthesis, layout and gate-level targets need the
OpenROAD flow with the ASAP7 platform.

| Target | What it does |
|---|---|
| `make lint` | Verible format check of `rtl/`, then Verilator `-Wall` and slang on each build, with the waivers of `dv/lint/waivers.vlt` |
| `make elab` | Yosys reads each build and fails on a latch other than the clock gates, a loop, or an undriven or multiply driven net |
| `make test` | Unit tests, reference model checks, both top-level suites, seeds 1 to 4 of the random regression on both builds and `make gate-rtl` |
| `make regress SEEDS=200` | The random regression, seeds 1 to `SEEDS` on each build |
| `make test-known` | The listed known issues on both builds, reported without failing |
| `make throughput` | Throughput of both builds and formats with the cycle account, failing on a missed target |
| `make power` | The throughput runs with the figures of the enable probes, failing on a missed power target |
| `make formal` | The SymbiYosys proofs of the test plan |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` on its own copy of the tree, failing on a survivor that is not waived or on more than two waived rows (`MUTANT_ONLY="M5 M35"` runs only the rows named) |
| `make coverage` | Line, branch and functional coverage, failing on a file below 90% or a missed bin that `dv/cov/waivers.txt` does not list |
| `make synth UNIT=mw_fp_add` | Synthesis of one unit and slow-corner timing (`BUILD_KIND=small` for the small build, `UNIT=mw_spmv_top` for the top level, `BLACKBOXES` to leave modules out) |
| `make pnr UNIT=mw_fp_add` | Layout of one unit through routing and timing at both corners, failing on a DRC violation, negative slack or an instance off the power grid |
| `make gate UNIT=mw_fp_add` | Icarus run of the routed adder or multiplier from unknown flops against SoftFloat vectors |
| `make gate UNIT=mw_spmv_top BUILD_KIND=small` | Icarus run of the small build's synthesized netlist from unknown flops, with one job checked against the model |
| `make gate-rtl` | The same bench and job on the small build's RTL |

## Measured results

Every figure names the make target that measured it and the commit it was
measured on. Simulation used Verilator 5.052 with assertions on and random
initial state. The current RTL is `rtl/` of commit 2bb148d, and later
commits change only the testbench, its cases and the documents. It differs from minor revision 1's first
RTL (360e838) in four places: `mw_cmd` masks a pending resume after a fatal
stop (9b383a8), `mw_lane` and `mw_seq` name the tile of a column fault from
tile ends counted at the column check (985f0c0), `mw_xbuf` and `mw_fetch`
write a whole-tile x load into both halves of the buffer at once (32db535),
and `mw_fetch` resets its x chunk entries through AND cells of their own so
that the gate-level run stays known (3696210 and 0c59dc8, merged in
2bb148d). 6143cf0 and 94e420d hold the RTL before the last change,
which alters no behaviour. Figures on earlier commits are of the RTL before
those changes and say so where they stand.

| Target | Requirement | Measured | Make target | Commit |
|---|---|---|---|---|
| Row-interleaved throughput, large | At least 85% of peak | 85.80% (14,568 cycles) with β = 0.5 and the same with β = 0, x tile of 16,384 columns (N = W = H = 16,384) | `make throughput` | 2bb148d |
| Row-interleaved throughput, small | At least 85% of peak | 96.49% (51,818 cycles) with β = 0.5 and 96.60% (51,759) with β = 0, x tile of 4,096 columns (N = W = H = 4,096) | `make throughput` | 2bb148d |
| Block-interleaved throughput, large | At least 80% of peak | 81.27% (15,380 cycles), column tiles of 8,192 | `make throughput` | 2bb148d |
| Block-interleaved throughput, small | At least 80% of peak | 84.99% (58,826 cycles), column tiles of 2,048 | `make throughput` | 2bb148d |
| Datapath enable-cycles with no valid operand | Below 3% | At most 0.003% in the six throughput runs (262 of 9,336,765, small block) | `make power` | 2bb148d |
| Last enable after engine idle | Within 32 cycles | 3 cycles in the six throughput runs | `make power` | 2bb148d |
| y bit-identical to the reference model, large | Every test | 198 passed, 0 failed, and the 52 watchdog and fatal stop cases | `make test-top-large` in `.ci/run` | 84ced81 |
| y bit-identical to the reference model, small | Every test | 257 passed, 0 failed, and the 52 watchdog and fatal stop cases | `make test-top-small` in `.ci/run` | 84ced81 |
| Error bound γ_n Σ\|a_ij x_j\| against SciPy and exact sums | Every element | 362 of 362 cases, under the bound with the underflow term of the test plan's result checks | `make model-check` in `.ci/run` | 84ced81 |
| Random regression, large | 200 seeds pass | 200 passed, 0 failed, 10.2 minutes at `TB_JOBS=2` beside CI and synthesis runs, with a held data read in a quarter of the seeds and a held descriptor, record or y write transfer in 3 of 16 | `make regress-large SEEDS=200` | 2bb148d |
| Random regression, small | 200 seeds pass | 200 passed, 0 failed, 7.7 minutes at `TB_JOBS=2` beside CI and synthesis runs, with a held data read in a quarter of the seeds and a held descriptor, record or y write transfer in 3 of 16 | `make regress-small SEEDS=200` | 2bb148d |
| Line coverage of `rtl/` | 90% in every file | 885 of 886 points (99.9%), every file at 90% or more | `make coverage`, report with the waivers of 0c59dc8 | 2bb148d |
| Branch coverage of `rtl/` | 90% in every file | 1,671 of 1,674 points (99.8%), every file but `mw_fp_lzc.v` (75.0%, known issue) | `make coverage`, report with the waivers of 0c59dc8 | 2bb148d |
| Functional bins | Every cover point of the test plan | 111 of 119 hit, the other 8 unreachable by design and listed | `make coverage` | 2bb148d |
| Formal proofs | Every proof passes | 11 of 11, the SECDED proofs bounded at depth 8 | `make formal` in `.ci/run` | 84ced81 |
| Mutants | At least 30, every one killed or proved, at most two waived | 100 rows, 85 killed, 14 proved, 1 waived, 0 failed | `make mutants` in `.ci/run` | 84ced81 |
| Synthesis, whole small build | No negative slack at 2,500 ps | 947,624 cells, 208 macros, WNS 0, register 705.7 ps (a clock gate enable), port 449.8 ps, `rst_n` 473.0 ps, clock gates 705.7 ps, worst path between units 774.8 ps (`u_fetch` to `u_decode`) | `make synth UNIT=mw_spmv_top BUILD_KIND=small`, then `make -C syn sta` with the timing guide's patterns | 2bb148d |
| Synthesis, whole large build | No negative slack at 2,500 ps | 3,347,749 cells, 951 macros, WNS 0, register 294.2 ps, port 483.9 ps, `rst_n` 337.4 ps, clock gates 640.1 ps, worst path between units 536.4 ps (`u_fetch` to `u_decode`) | `make synth UNIT=mw_spmv_top` with the timing guide's patterns | 2bb148d |
| Synthesis, large build's units | No negative slack at 2,500 ps | Every unit meets (table below) | `make synth UNIT=<unit>` | Per unit |
| Layout | Routed, no DRC violation, no negative setup or hold slack at both corners | Every layout in the table meets, each on its unit's current RTL. The units of the table that are not laid out are past the machine's memory or, for the small build's `mw_comb`, not run (see Layout and Known issues) | `make pnr UNIT=<unit>` | Per unit |
| Gate-level run, small build | One top-level test passes and every control output is known after reset | Pass on the whole small netlist of 2bb148d: every control output known after reset, interrupt at cycle 382, the 16 rows and the record match the model at cycle 400, 3 minutes 26 seconds at 8.1 GiB | `make synth UNIT=mw_spmv_top BUILD_KIND=small`, then `make gate UNIT=mw_spmv_top BUILD_KIND=small` | 2bb148d |
| Gate-level run, routed adder and multiplier | Every vector matches | 848 of 848 SoftFloat vectors each | `make gate UNIT=mw_fp_add`, `make gate UNIT=mw_fp_mul` | a9d1c6a, 182533b |
| CI on eight cores | About half an hour | Passed in 19 minutes 37 seconds in a clean clone with an empty HOME and so a cold compiler cache: small 257/0, large 198/0 (each with its 52 watchdog and fatal stop cases), `test-watch-small` 52/52, model check 362/362, 11 of 11 proofs, 100 mutant rows (85 killed, 14 proved, 1 waived, 0 failed) | `.ci/run` | 84ced81 |
| CI on two cores | About half an hour | Not met: 74 minutes 50 seconds in a clean clone pinned with `taskset` to two cores, with an empty HOME and so a cold compiler cache, with nothing else running. Every suite, proof and mutant row passed (small 257/0, large 198/0, `test-watch-small` 52/52, 11 of 11 proofs, 100 mutant rows with 85 killed, 14 proved, 1 waived, 0 failed). The mutant rows took 3,727 CPU-seconds of the 8,951 summed | `.ci/run` | 84ced81 |

Every unit is also synthesized alone in the large build and timed at the
slow corner at 2,500 ps, with its ports against the SDC's 750 ps budgets and
`rst_n` timed with its network ideal. These budgets bound a unit's own port
paths only, and the paths between units are bounded by the whole-build runs
above (timing guide, Constraints).

| Unit | Cells | Macros | WNS (ps) | Register slack (ps) | `rst_n` slack (ps) | Commit |
|---|---|---|---|---|---|---|
| `mw_cmd` | 32,238 | 0 | 0 | 1,242.0 | 836.1 | 9871bc7 |
| `mw_pwr` | 467 | 0 | 0 | 2,112.3 | 836.1 | 9871bc7 |
| `mw_seq` | 40,131 | 6 | 0 | 1,338.0 | 817.7 | 6143cf0 |
| `mw_fetch` | 391,741 | 349 | 0 | 1,143.4 | 500.9 | 2bb148d |
| `mw_rd_mgr` | 10,763 | 0 | 0 | 1,502.0 | 676.3 | 9871bc7 |
| `mw_decode` | 137,679 | 0 | 0 | 772.2 | 463.6 | 9871bc7 |
| `mw_lane` | 46,375 | 0 | 0 | 1,045.9 | 702.1 | 6143cf0 |
| `mw_fp_mul` | 26,542 | 0 | 0 | 997.9 | 1,658.3 | 9871bc7 |
| `mw_racc` | 57,645 | 0 | 0 | 1,336.3 | 826.9 | 9871bc7 |
| `mw_fp_add` | 5,663 | 0 | 0 | 1,276.1 | 1,658.3 | 9871bc7 |
| `mw_comb` | 309,348 | 5 | 0 | 246.6 | 870.1 | 9871bc7 |
| `mw_xbuf` | 435,203 | 384 | 0 | 869.3 | 483.0 | 6143cf0 |
| `mw_ybuf` | 326,965 | 207 | 0 | 775.9 | 326.6 | 9871bc7 |
| `mw_wr_mgr` | 10,442 | 0 | 0 | 1,609.7 | 926.6 | 9871bc7 |
| `mw_ecc_enc`, x and y word | 138 and 156 | 0 | 0 | Port 704.8 and 704.0 | No `rst_n` | 9871bc7 |
| `mw_ecc_dec`, x and y word | 431 and 485 | 0 | 0 | Port 338.7 and 345.2 | No `rst_n` | 9871bc7 |

The rows on 9871bc7 and 6143cf0 are of units whose `rtl/` there is the current one. The
tightest port paths are those of `mw_decode` (50.5 ps, `s_str_data` to
`m_str_pop`) and `mw_ybuf` (84.8 ps, `job_beta` to the writeback's burst
address), both against the 750 ps budgets at each end.

## Layout

A layout takes about 18 GB for 60,000 cells on ASAP7, so the flow runs unit
by unit from one `syn/config.mk` and `syn/constraint.sdc` at 2,500 ps. A unit
that is met routed with no DRC violation, no negative setup or hold slack at
the slow (WC) and fast (BC) corners, and every instance on the power grid.
Each run is `make pnr UNIT=<unit>`, with `BUILD_KIND=small` for the small
build. Slack and power are given as WC, BC. Peak memory is the largest
resident size of the run where it was recorded. The cell counts of the units
not laid out come from `make synth`, of the unit alone or of the whole top
level, on the commit given with each. The timing guide gives every run's
notes and hold repair.

| Unit | Build | Status | Cells, macros | Setup slack (ps) | Hold slack (ps) | TNS, DRC | Core (um²), utilization | Power (mW) | Peak memory | Commit |
|---|---|---|---|---|---|---|---|---|---|---|
| `mw_fp_add` | Both | Met | 6,766, 0 | 1,135.6, 1,567.3 | 57.1, 7.7 | 0, 0 | 1,804, 44.8% | 1.78, 2.86 | Not recorded | a9d1c6a |
| `mw_fp_mul` | Both | Met | 27,555, 0 | 546.3, 1,504.1 | 42.9, 6.9 | 0, 0 | 8,055, 41.0% | 8.0, 13.1 | Not recorded | 182533b |
| `mw_ybuf_bank` | Large | Met | 10,491, 24 | 899.0, 1,466.5 | 94.1, 14.0 | 0, 0 | 28,796, 31.2% | 30.6, 31.6 | Not recorded | 43647c5 |
| `mw_ybuf_bank` | Small | Met | 6,725, 12 | 943.6, 1,493.3 | 85.4, 11.4 | 0, 0 | 14,592, 31.7% | 15.6, 16.2 | Not recorded | 34dc8db |
| `mw_xbuf_bank` | Large | Met | 6,805, 12 | 1,175.4, 1,462.0 | 69.9, 6.6 | 0, 0 | 14,320, 32.1% | 14.7, 14.9 | 3.4 GB | 0f4ca9a |
| `mw_xbuf_bank` | Small | Met | 4,518, 6 | 1,342.7, 1,542.9 | 75.0, 11.5 | 0, 0 | 10,879, 21.8% | 7.42, 7.52 | 2.4 GB | 0f4ca9a |
| `mw_cmd` | Large | Met | 37,254, 0 | 156.9, 588.5 | 57.8, 7.3 | 0, 0 | 11,440, 44.0% | 4.42, 6.97 | 10.8 GB | f33e452 |
| `mw_cmd` | Small | Met | 26,365, 0 | 153.1, 565.4 | 49.8, 4.4 | 0, 0 | 7,848, 44.7% | 3.06, 4.82 | 8.5 GB | f33e452 |
| `mw_pwr` | Both | Laid out inside `mw_cmd` | 467 cells alone (37a4229). A run of it alone stopped in hold repair at the flow's limit of 137 buffers and was not repeated | | | | | | | f33e452 |
| `mw_seq` | Large | Met | 55,504, 6 | 473.4, 720.4 | 51.5, 5.6 | 0, 0 | 16,455, 47.4% | 24.3, 30.6 | 15.3 GB | ac8866f |
| `mw_seq` | Small | Met | 45,020, 0 | 513.1, 710.6 | 36.8, 10.5 | 0, 0 | 11,210, 49.3% | 6.08, 9.65 | 11.4 GB | 19dca87 |
| `mw_rd_mgr` | Both | Met | 14,399, 0 | 404.8, 699.3 | 57.2, 12.0 | 0, 0 | 3,766, 47.7% | 1.73, 2.73 | 4.9 GB | ca97306 |
| `mw_wr_mgr` | Both | Met | 14,406, 0 | 662.6, 813.6 | 44.1, 4.3 | 0, 0 | 3,661, 48.2% | 2.21, 3.51 | 4.8 GB | 3d4318c (small), a6c4c05 (large) |
| `mw_decode` | Large | Not laid out | 137,552 cells in the whole large build (2bb148d), past the memory of the machine | | | | | | | |
| `mw_decode` | Small | Met | 35,786, 0 | 33.3, 539.6 | 63.5, 6.2 | 0, 0 | 10,430, 44.5% | 3.97, 6.27 | 10.1 GB | 3d4318c |
| `mw_lane` | Both | Met | 51,119, 0 | 401.9, 670.5 | 55.5, 7.0 | 0, 0 | 15,059, 42.7% | 4.01, 6.26 | 13.8 and 13.9 GB | 0bf9cbf (large), 94e420d (small) |
| `mw_racc` | Large | Met | 59,542, 0 | 440.8, 780.7 | 42.9, 3.4 | 0, 0 | 17,733, 41.6% | 5.84, 9.19 | 17.5 GB | c24d1ca |
| `mw_racc` | Small | Met | 59,542, 0 | 440.8, 780.7 | 42.9, 3.4 | 0, 0 | 17,733, 41.6% | 5.84, 9.19 | 17.3 GB | a6c4c05 |
| `mw_comb` | Large | Not laid out | 307,347 cells in the whole large build (2bb148d), past the memory of the machine | | | | | | | |
| `mw_comb` | Small | Not laid out | 62,572 cells in the whole small build (2bb148d), above the 59,542 of `mw_racc`, whose layout peaked at 17.5 GB of the machine's 24 GB, and not run because the machine's memory went to the layouts above | | | | | | | |
| `mw_xbuf_replica` | Large, small | Not laid out | 194,592 and 83,168 cells in the whole builds (2bb148d), past the memory of the machine | | | | | | | |
| `mw_xbuf` | Large, small | Not laid out | 432,835 and 91,979 cells in the whole builds (2bb148d), past the memory of the machine | | | | | | | |
| `mw_ybuf` | Large, small | Not laid out | 326,948 and 163,978 cells in the whole builds (2bb148d), past the memory of the machine | | | | | | | |
| `mw_fetch` | Large, small | Not laid out | 391,741 cells alone (2bb148d) and 112,022 in the whole small build (2bb148d), past the memory of the machine | | | | | | | |
| `mw_spmv_top` | Large, small | Not laid out | 3,347,749 and 947,624 cells (2bb148d), past the memory of the machine | | | | | | | |

c24d1ca is the release tree with the small x buffer bank's utilization and
the write manager's hold margin added to `syn/config.mk`. ca97306, cc888e7,
3d4318c and a6c4c05 hold minor revision 1's RTL (360e838), and the last three
add the hold repair settings of `mw_seq` and `mw_wr_mgr`. f33e452 adds the
pending resume mask of `mw_cmd` (9b383a8). 0bf9cbf, ac8866f and 19dca87
hold the current `rtl/` of `mw_seq` and `mw_lane` with their column check
counters (985f0c0), and 19dca87 adds the small sequencer's hold repair to
20 ps after global routing. 0f4ca9a holds the x buffer bank's write path
per half (32db535) and its budget of hold buffers. The unit of each of
these rows has the same `rtl/` in the current tree.

## Known issues

Failing top-level tests are listed with their reason in
`dv/tests/known_issues.txt`. CI skips a listed test and prints it as KNOWN,
`make model-check` prints a listed case's failed check as KNOWN, and
`make test-known` runs the listed tests. The list holds no test in this
release.

| Issue | Reason |
|---|---|
| Layout incomplete | The large build's `mw_decode`, `mw_comb`, `mw_xbuf` with its replicas, `mw_ybuf`, `mw_fetch` and both whole top levels, and the small build's `mw_xbuf_replica`, `mw_xbuf`, `mw_ybuf` and `mw_fetch`, are past the machine's memory, so their paths are timed in synthesis only, without wires or clock skew. The small build's `mw_comb` (62,522 cells) was not run: it is larger than `mw_racc`, whose layout peaked at 17.5 GB of the machine's 24 GB, and the machine's memory went to the other layouts. `mw_pwr` alone stopped at the flow's limit of hold buffers and is laid out inside `mw_cmd`. Four layouts meet only with a flow setting of their own in `syn/config.mk` (timing guide, Hold margins): the large `mw_seq` with 90 ps of hold uncertainty at its macro clock pins for the repair after global routing, the small `mw_seq` with its hold repaired to 20 ps after global routing, `mw_wr_mgr` with a hold buffer budget of 30% and `mw_xbuf_bank` with one of 50%. The thinnest hold slacks are 5.6 ps (large `mw_seq`) and 6.6 ps (large `mw_xbuf_bank`) at the fast corner. |
| Coverage not in CI | `make coverage` builds both harnesses again with coverage and runs both suites on them a second time. It took 29 minutes on two cores on e12406f, and `.ci/run` already takes 75 minutes on two cores (Measured results), so coverage is left out of `.ci/run` and run on its own. |
| CI above half an hour on two cores | The requirements aim CI at half an hour. It takes about 20 minutes on eight cores and 75 minutes on two, most of it in the 100 mutant rows (3,727 of 8,951 CPU-seconds) and the mutant proofs (1,560). |
| `mw_fp_lzc.v` branches at 75% | Its all-zero arm is never taken, because the adder and the multiplier cannot present zero and no test fills all 24 entries of the accumulator's pool. |
| Decoder and fetch unit benches add no coverage | They never call the model's `final()`, so both units are measured by the top-level suites only. |
| Mutant M48 waived | The large build's miter of the x buffer gives no verdict in about 16 minutes, so `test-xbuf` runs on it and it survives. |
| Mutant proofs use Yosys and SymbiYosys | eqy did not finish on these units, so the proofs use Yosys's equiv passes and SymbiYosys miters instead of eqy or mcy. |
| Bounded and reduced proofs | The SECDED proofs are bounded at depth 8, the FIFO's RAM branch is compared in 4 of its 1,025 data bits, the Q-channel proof takes the command processor's `quiet` as an input, and the read manager's framing proof (`mw_rd_mgr-frame`) uses a 4-deep burst tracker, because with 32 entries it did not finish in 600 s. |
| Random regression limits | A dropped and a duplicated product of equal bits in one row cannot be seen. `TIMEOUT` is drawn only in `make regress` (not in the CI seeds, for its cost), and only for held data reads and held descriptor, record and y write transfers, not for a held lane table read. The halt after a held read is bounded by the last R or W beat on any port, but retired products and tiles also restart the job watch and do not show at the ports, so a halt that comes early after such an event still passes, and the late limit adds the job's own work after that beat. The specification bounds the detection time of no other error, so the time at which a planted structure or SECDED error is detected is not checked. |
| Counter wrap and hold tested in the counter bench only | The counter bench loads every counter, `CNT_RD_BYTES`, `CNT_WR_BYTES` and the lane counters included, short of 2^32 and the 64-bit ones short of 2^64, and drives them past it. It also raises `hold` with events running, clears while held and drops it again. No top-level simulation drives a counter past 2^32, the cycles around the fall of `hold` are not checked (the product never drops it), and an event two cycles before its rise is not judged, since the specification leaves it open. |
| Figures of earlier RTL | The CI suites, the model check, the proofs, the mutants, coverage, the throughput and power runs, the 200-seed regressions, both whole builds' synthesis, the small build's gate-level run and the unit synthesis of `mw_fetch` ran on the current RTL. The unit synthesis rows and layouts of other units are of commits whose `rtl/` of that unit is the current one. |
| Reset folded into next-state logic | Synthesis may fold a synchronous reset into next-state logic in which a flop's old value meets its own inverse. Silicon then resets correctly, but a gate-level run from unknown flops keeps the flop unknown. The fetch's x chunk entries did this, and they now reset through AND cells of their own (`mw_reset_gate`). Only the small build's gate-level run of the whole netlist finds such a flop, and it is not part of CI because it needs a whole synthesis first. |
| Branches missed in files above 90% | `make coverage` on 2bb148d misses 3 of 1,674 branch points and 1 of 886 line points. One is the all-zero arm of `mw_fp_lzc.v` (row above). The `HALVES` of 1 arm of the beat half in `mw_xbuf.v` is never built, because both builds use two halves. The table read error arm of the error priority in `mw_seq.v` (its line and its branch) cannot be reached: a table beat with an error raises the read manager's registered error flag in the cycle the sequencer can first take it, so the read manager's arm always wins. |
| Column fault cases depend on timing | `column_range_second_tile` and `column_range_row_tile` reach the state in which the lane's previous tile end still waits for x only at their seeds and shapes, and nothing checks that a run reaches it. As the first job after reset the small case does not reach it, so each planted job follows an OK job. The unit and detail of a `LENGTH_MISMATCH` record are not modelled. |
| Attribute race checks | The bound checkers hold each manager to the attributes of the cycle before a burst's valid rises, stricter than the specification's rule, which the memory model applies (old or new values in the cycle after an `AXI_ATTR` write). Record writes are checked by the memory model only, and the directed read race covers the last read port only. |
| Back-to-back row tile cases depend on the packer | `issued_back_to_back` writes each row tile as one burst only because its seeds place y at offset 0 or 128 in a 256-byte window. The case fails, not passes, if that changes, because it requires at least one pair of issued pulses in consecutive cycles. |
| `ENABLE` cleared at a job's hand-off | The `enable` and `enable_fetch` runs clear `ENABLE` at least 1,000 cycles away from the hand-off of the datapath to the fetched job, so the case in which a descriptor already offered to the datapath still starts is not tested. The `order` runs check only the first job boundary of their case. |
| Job watch without events in a row tile's drain | The row accumulators, the combiner and the y buffer raise no job watch event, so at the end of a row tile whose column tiles the lanes finished ahead of the combiner the job watch can count 2,254 cycles (large) or 588 (small) while the job makes progress. The specification therefore asks for a `TIMEOUT` of at least 3,000 (large) or 900 (small) plus twice the memory's longest response time. These figures rest on a reading that argues, without proof, that the `watch_floor` shape is the worst, and the cases check them at that shape only. |
| Idle limit after a y tag sweep | The y buffer sweeps its row tile tags for 256 cycles after reset and after every 255th row tile, so the 32-cycle limit counts from the end of the sweep. |
