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
  every tied lane in one cycle.
- Banked, replicated x buffer with per-lane lookahead queues, two grants per
  lane per cycle and same-entry merging, used as two halves so that the next
  column tile's x loads while the lanes compute. A banked y buffer with
  read-modify-write partial sums, α and β scaling and whole-burst writeback.
- SECDED (Hsiao 72,64) on every x and y word, with correction, counting and
  injection of single and double flips through `ECC_INJECT` and `ECC_ENTRY`.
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
targets and `make mutants` in one make. Verilator 5.052, slang and Yosys
with read_slang and Verible must be on PATH. When ccache is installed, every
C++ compile goes through it. Other targets:

| Target | What it does |
|---|---|
| `make lint` | Checks that every file of `rtl/` equals the output of `verible-verilog-format`, then runs Verilator `-Wall` and slang on each build; waivers in `dv/lint/waivers.vlt` |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven and multiply driven nets |
| `make test` | Unit tests, reference model checks and top-level tests of both builds |
| `make test-known` | The tests of `dv/tests/known_issues.txt` on both builds, reporting any that now pass; exits 0 |
| `make throughput` | The throughput measurement of both builds and formats |
| `make power` | The throughput runs of both builds and formats with the power figures from the enable probes; fails when a power target is missed |
| `make mutants` | The mutants of `dv/mutants/mutants.tsv` whose units have joined CI |
| `make synth UNIT=mw_fp_add` | OpenROAD flow synthesis of one unit and slow-corner timing, with the clock gating checks; `BUILD_KIND=small` builds the small parameters, `UNIT=mw_spmv_top` the whole top level and `BLACKBOXES` leaves modules out; fails on a missing summary line or negative slack |
| `make pnr UNIT=mw_fp_add` | OpenROAD flow layout of one unit through routing and finishing at both corners, then `syn/pnr_report.py`; fails on a missing report, a DRC violation or negative slack |

## Measured results

Every figure below names the make target that measured it. Simulation used
Verilator 5.052 with assertions on and random initial state.

| Check | Target | Result |
|---|---|---|
| Adder, multiplier, softfloat vectors in both precisions | `make test-fp-add`, `make test-fp-mul` | Pass, about 81,000 vectors each, bit exact |
| Row accumulator, random segment mixes | `make test-racc` | Pass, bit exact, no input stall without backpressure |
| Cross-lane combiner, random block tiles in both precisions and builds | `make test-comb` | Pass, bit exact; 1.88 merges per cycle in the large build (peak 2) and 0.92 in the small build (peak 1) on three-segment rows; 98.7% and 99.7% of the lanes' own time when segment sums arrive as the lanes make them; one-segment rows reach the peak row rate of 2 and 1 per cycle |
| Structure decoder, both formats | `make test-decode` | Pass; 16 tied lanes take 64 steps in 64 cycles in either format |
| Stream fetch, 200-cycle latency | `make test-fetch` | Pass; 1.00 values per cycle per lane (need 0.97) |
| x buffer, lowest lane rate (need 0.97) | `make test-xbuf` | Pass; uniform random columns 0.999 (both builds); hot column, every lane on one entry, 1.000; dense column, half the requests on one entry, 0.993 (large) and 0.999 (small); 0.999 with sleep on and a 1,000-entry extent; single and double flips in both replicas; loads into a sleeping half |
| y buffer SECDED, row tile tags and bank sleep, small build | `make test-ybuf` | Pass; one corrected word, one uncorrectable word with no burst after it, an untagged row reads +0; 7,926 written words identical with sleep off and on; idle low while a row tile is open and high after 32 quiet cycles |
| Power manager, 20,000 random cycles | `make test-pwr` | Pass |
| Counters, both builds' parameters | `make test-cnt` | Pass |
| Reference model against SciPy and exact sums | `make model-check` | Pass, 157 cases |
| Top level, small build | `make test-top-small` | 113 passed, 0 failed (every block-format, SECDED, write-error, bank sleep, idle Q-channel and reset, and counter test included) |
| Top level, large build | `make test-top-large` | 110 passed, 0 failed (the same tests) |
| Row-interleaved throughput | `make throughput` | Small 96.3% and large 87.3% of peak (target 85%), met |
| Block-interleaved throughput | `make throughput` | Small 79.7% and large 72.3% of peak (target 80%), missed (see the known issues) |
| Datapath enable-cycles with no valid operand, throughput runs | `make power` | Large row 0.000% (42 of 9,093,099), large block 0.002% (154 of 9,485,739), small row 0.000% (14 of 9,099,132), small block 0.003% (262 of 9,473,539) (target below 3%), met |
| Last enable after engine idle, throughput runs | `make power` | 3 cycles in all four runs (target at most 32), met |
| Mutants | `make mutants` | 56 of the 68 rows are in CI and killed: 25 of the first draw of 30 (whose row M2 left with its line and was replaced by M55), 20 of the 24 rows drawn over the combiner, the decoder's order logic and the x and y buffers, and 11 of the 14 rows drawn over the power manager, the unit clock gate wiring and the new enable and counter logic (M56 to M69); the other twelve are listed in the known issues |
| Large build's top level with `mw_xbuf`, `mw_ybuf`, `mw_comb`, `mw_lane` and `mw_racc` as black boxes, slow corner, before placement | `make synth UNIT=mw_spmv_top BUILD_KIND=large BLACKBOXES="mw_xbuf mw_ybuf mw_comb mw_lane mw_racc"` | Met on commit 651117b: 526,712 cells, 355 macros, WNS 0; register 793.9 ps, input 404.0 ps, output 329.6 ps; clock gating checks of the 22 unit gates 891.9 ps or more; fetch credit 796.1 ps; structure heads 840.4 ps (see `doc/timing.rst`) |
| Whole small build at the slow corner, before placement | `make synth UNIT=mw_spmv_top BUILD_KIND=small` | Met on commit 651117b: 934,527 cells, 207 macros, WNS 0; register 455.8 ps, port 475.9 ps; clock gating checks of the 10 unit gates 821.7 ps or more; fetch credit 604.8 ps and structure pop 699.6 ps (see `doc/timing.rst`) |
| Every unit of the large build at the slow corner, before placement | `make synth UNIT=...` | `mw_fp_add` met on commit 651117b (5,663 cells, register 1,276.1 ps); the other units met on RTL before 651117b and were not run again (see `doc/timing.rst`) |
| Area cuts, large build | `make synth UNIT=mw_fetch`, `make synth UNIT=mw_seq` | `mw_fetch` 429,052 to 384,612 cells (one head beat in the value and index streams), `mw_seq` 77,301 to 35,885 cells (tile entries in one RAM) |

## Known issues

Failing top-level tests are listed with their reason in
`dv/tests/known_issues.txt`, which is empty now. CI skips a listed test and
prints it as KNOWN, and `make test-known` runs the listed ones.

| Issue | Reason |
|---|---|
| Block-interleaved throughput below 80% | Small 79.7% and large 72.3% of peak (target 80%), missed after two attempts; the large build's x loads get only the bank cycles the lanes leave free |
| Units not timed again | Every unit but `mw_fp_add` was last timed on its own on RTL before commit 651117b. The large build's top level was timed with five kinds of unit as black boxes, whose port paths are timed only in the unit runs, and has never been synthesized whole |
| Whole top level not laid out | A layout takes about 18 GB for 60,000 cells on ASAP7 and the machines have 23 GB, shared; the small build's top level has 934,527 cells in `make synth` on commit 651117b and the large build's is larger still, so both are laid out unit by unit. A lane with its row accumulator (about 110,000 cells) does not fit either |
| Unit area | `mw_xbuf` about 355,000 cells, `mw_ybuf` about 320,000 (its eight writeback multipliers about 219,000), `mw_comb` about 281,000 and `mw_racc` about 63,000 per lane; the burst-tracking FIFOs of `mw_fetch` (66,000 cells) and the decoder's per-job width and base (about 2,900 flops) are left, with the reasons in `doc/timing.rst` |
| y tag sweep and the idle limit | The y buffer sweeps its row tile tags for 256 cycles after reset and after every 255th row tile, with its clock on; engine idle waits for the sweep, so the 32-cycle limit counts from its end |
| `STATUS.QACCEPTED` reads 0 | `pready` is held low while the Q-channel is accepted, so the bit cannot be read as 1 (review row P11) |
| Counter width | No simulation runs past 2^32 events, so the wrap of the 64-bit counters and their high-half latch above that are not tested |
| `rtl/mw_ybuf.v` over 600 lines | 707 lines; not split yet |
| Mutants not killed by a test | M18, M26 and M27 are proved equivalent to the RTL with `dv/mutants/equiv.sh` (eqy), and M35 for the small build's parameters only (the large-build proof did not finish in 1,800 s). Two are waived: M13 changes the reset value of the descriptor read's error flag, which is cleared before every descriptor read and never read before that, and M21 changes the address of a table client that is tied off on every port but port 0. Six have no test or proof yet: M38 and M68 run a loop one past the last adder or stage, which Verilator reads as zero and Yosys drops, so no simulation can kill them (M38's text also occurs six times in `mw_comb.v`, so `run.sh` cannot place it); M47 changes a default that the loop overwrites in every bit (eqy did not finish); M48 changes the reset value of an injection bit position, seen only in the first cycle after reset; M62 widens the buffers' job start to `job_valid \| job_ready`, which only moves the cycle where `SLEEP_EN` is sampled; M65 runs the gate loop one past the last unit, which adds a gate that drives nothing |
| CI takes longer than its ten-minute aim | `.ci/run` took 31.4 minutes (1,886 s) in a clean clone on 8 cores with an empty HOME and an empty compiler cache, with its own jobs keeping the load average near 22 to 25; the same flow took 16.8 minutes in an earlier clean run at a lower load. Tests, lint, elab and the 56 mutants now run in one make, each mutant after its own test; the large build's harness compile and suite dominate |
| Coverage and formal | Not run |
| Layout | `make pnr UNIT=mw_fp_add` was still in detailed routing when the figures were recorded, after hold repair at the clock tree step needed 1,290 buffers (the limit was raised from 20% to 60% of the instances); `mw_fp_mul`, a y buffer bank store and an x buffer replica have not been laid out, and the report script has not yet read a finished run |
