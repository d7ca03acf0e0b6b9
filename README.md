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
 credits   |  |  +-------------+ +----+------+      +---------+
        +--v--v-----+ windows  | |  mw_ybuf  |<-----| mw_racc | x LANES
AXI4 -->| mw_fetch  |------>+--v-v-+  y_old  |      +----^----+
read    | mw_rd_mgr |       |mw_decode|------+           | products
 x8/x2  +--+---+----+       +----+----+ row marks   +----+----+
           |   | values,         | lane jobs        | mw_lane | x LANES
           |   | indices         +----------------->|  (mul)  |
           |   +----------------------------------->+--^---+--+
           | x loads     +---------+   x data          |   | x requests
           +------------>| mw_xbuf |-------------------+<--+
                         +---------+
```

## Features

- y = αAx + βy in binary64 or binary32 per job, round to nearest even,
  subnormals in and out, canonical quiet NaN, and a fixed summation order
  that makes the result independent of memory latency and backpressure.
- Row-interleaved stream format with zero-length rows and empty-run entries.
- Descriptor ring and completion ring in memory, with doorbell, fences,
  per-descriptor interrupt, halting on error and resume.
- Eight (large) or two (small) AXI4 read managers with 32 bursts in flight,
  per-lane value, index and structure FIFOs, and one AXI4 write manager.
- Countdown replay of the dealing rule in the structure decoder, serving
  every tied lane in one cycle.
- Banked, replicated x buffer with per-lane lookahead queues and two grants
  per lane per cycle, and a banked y buffer with read-modify-write partial
  sums, α and β scaling and whole-burst writeback.
- Errors (invalid descriptor, read and write errors, column range, length
  mismatch, timeout) abort the job with no write outside its y rows and its
  completion slot.
- AMBA Q-channel with the accept decision taken from the same registered
  state as the start of work.

The interface specification is `doc/interface.rst`, the unit interfaces are
in `doc/microarchitecture.rst`, the review of the plan is
`doc/design_review.rst` and the test plan is `doc/verification.rst`.

## Running

```
make lint test elab
```

`.ci/run` installs what the flow needs (apt and pip) and runs the same three
targets in one make and then `make mutants`. Verilator 5.052, slang and Yosys
with read_slang and Verible must be on PATH. When ccache is installed, every
C++ compile goes through it. Other targets:

| Target | What it does |
|---|---|
| `make lint` | Checks that every file of `rtl/` equals the output of `verible-verilog-format`, then runs Verilator `-Wall` and slang on each build; waivers in `dv/lint/waivers.vlt` |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven and multiply driven nets |
| `make test` | Unit tests, reference model checks and top-level tests of both builds |
| `make test-known` | The tests of `dv/tests/known_issues.txt` on both builds, reporting any that now pass; exits 0 |
| `make throughput` | The throughput measurement of both builds and formats |
| `make mutants` | The mutants of `dv/mutants/mutants.tsv` whose units have joined CI |
| `make synth UNIT=mw_fp_add` | OpenROAD flow synthesis of one unit and slow-corner timing; `BUILD_KIND=small` builds the small parameters, and `UNIT=mw_spmv_top` the whole top level |

## Measured results

Every figure below names the make target that measured it. Simulation used
Verilator 5.052 with assertions on and random initial state.

| Check | Target | Result |
|---|---|---|
| Adder, multiplier, softfloat vectors in both precisions | `make test-fp-add`, `make test-fp-mul` | Pass, about 81,000 vectors each, bit exact |
| Row accumulator, random segment mixes | `make test-racc` | Pass, bit exact, no input stall without backpressure |
| Cross-lane combiner, random block tiles in both precisions and builds | `make test-comb` | Pass, bit exact; 1.91 merges per cycle in the large build (peak 2) and 0.94 in the small build (peak 1) on three-segment rows; 98.6% and 99.8% of the lanes' own time when segment sums arrive as the lanes make them |
| Structure decoder, both formats | `make test-decode` | Pass; 16 tied lanes take 64 steps in 64 cycles in either format |
| Stream fetch, 200-cycle latency | `make test-fetch` | Pass; 1.00 values per cycle per lane (need 0.97) |
| x buffer grant rate, uniform random columns | `make test-xbuf` | Pass; lowest lane 0.999 requests per cycle (need 0.97) |
| y buffer SECDED and row tile tags, small build | `make test-ybuf` | Pass; one corrected word, one uncorrectable word with no burst after it, an untagged row reads +0 |
| Reference model against SciPy and exact sums | `make model-check` | Pass, 119 cases |
| Top level, small build | `make test-top-small` | 63 passed, 0 failed; 16 known issues skipped |
| Top level, large build | `make test-top-large` | 61 passed, 2 failed, 13 known issues skipped; the two failures are block-format jobs and are now listed as known issues |
| Row-interleaved throughput, small build | `make throughput` | 95.6% of peak (target 85%), met |
| Row-interleaved throughput, large build | `make throughput` | 87.0% of peak (target 85%), met; 81.0% before the table reads were pipelined |
| Block-interleaved throughput | `make throughput` | Not run (known issue) |
| Mutants | `make mutants` | 25 of the 30 are in CI and killed; the other five are listed in the known issues |
| Unit timing at the slow corner, before placement | `make synth UNIT=...` | See `doc/timing.rst` |
| Paths between `mw_seq`, `mw_fetch` and `mw_decode`, small build, before placement | `make synth UNIT=mw_spmv_top BUILD_KIND=small BLACKBOXES=...` | Met; fetch credit 892.2 ps and structure pop 973.3 ps of slack (see `doc/timing.rst`) |
| Power targets | none | Not measured |

## Known issues

Failing top-level tests are listed with their reason in
`dv/tests/known_issues.txt`. CI skips them and prints each one as KNOWN, and
`make test-known` runs them.

| Issue | Reason |
|---|---|
| Power manager beyond the Q-channel | No unit clock gates or idle enables yet, so the power targets are not measured |
| `mw_ybuf` synthesis did not finish | ABC ran past 55 minutes on the 16,384-row written and pending flag vectors of `mw_ybuf_flags`; a RAM or queue-based form is needed. The whole small build (`make synth UNIT=mw_spmv_top BUILD_KIND=small`) stopped in the same module after 105 minutes, with every other unit mapped |
| Unit area | `mw_racc` is about 63,000 cells per lane and `mw_fetch` (large build) about 432,000 cells, mostly stream head registers, burst tracking FIFOs and read multiplexers |
| Record detail of a write error is 0 | The write manager passes no burst address to the command processor |
| The elaboration check skips the clock gate exception | `mw_clk_gate` is not instantiated yet, so any latch fails `make elab` |
| Five of the 30 mutants are not killed by a test | M18, M26 and M27 are proved equivalent to the RTL with `dv/mutants/equiv.sh` (eqy): each changes a replication or a constant function so that the elaborated logic is the same. Two are waived: M13 changes the reset value of the descriptor read's error flag, which is cleared before every descriptor read and never read before that, and M21 changes the address of a table client that is tied off on every port but port 0; its eqy run on `mw_fetch` had not finished |
| CI takes longer than its ten-minute aim | `.ci/run` took 37 minutes in a clean clone on 8 cores that other builds shared (load average 15 to 26). Lint, elab and test took 21 minutes, against 55 minutes for the same three targets on the same loaded machine before the harness builds were started first and their slow code compiled at -O0. The 25 mutants took 16 minutes. The large build dominates. Its harness took about 20 minutes to verilate, compile and run, and its elaboration took 17 minutes under that load (2.4 minutes on a lightly loaded machine) |
| Coverage, formal and `make pnr` | Not run; they join once every unit runs at the top level |
