#!/usr/bin/env python3
# Throughput report verdicts near a target

import contextlib
import io
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from throughput_report import read_log, report  # noqa: E402

# Figures around the 80% target on four lanes, with the verdict and printed share each must give
CASES = [
    ("one cycle past the target", 200000, 62501, 4, 80, "MISS", "79.99%"),
    ("measured small block run", 200000, 62527, 4, 80, "MISS", "79.96%"),
    ("exactly the target", 200000, 62500, 4, 80, "met", "80.00%"),
    ("just above the target", 200001, 62500, 4, 80, "met", "80.00%"),
    ("row target on sixteen lanes", 200000, 14706, 16, 85, "MISS", "84.99%"),
    ("row target met on sixteen lanes", 200000, 14705, 16, 85, "met", "85.00%"),
]


# Write a log as the testbench prints it, with the one-decimal share that once read as the target
def write_log(path, nnz, cycles, lanes, target):
    share = 100.0 * nnz / (cycles * lanes)
    busy = cycles * lanes
    path.write_text(
        f"throughput case: {nnz} nonzeros in {cycles} cycles on {lanes} lanes, {share:.1f}% of peak, "
        f"target {target}%: MISS\n"
        f"THRU_CYCLES doorbell=100 irq={100 + cycles}\n"
        f"THRU_LANES busy={busy} nonzero={nnz} x=0 stream={busy - nnz} y=0\n"
        f"THRU_PROBE job start=120 nnz_first=400 nnz_last={cycles} loads=1 dtiles=1 x_loading=0 x_other=0 path=top\n"
        f"THRU_PROBE decoder active={cycles} out_stall=0 order_stall=0 window_wait=0\n")


def main():
    failed = 0
    with tempfile.TemporaryDirectory() as folder:
        for name, nnz, cycles, lanes, target, verdict, printed in CASES:
            log = Path(folder) / "case.log"
            write_log(log, nnz, cycles, lanes, target)
            record, problems = read_log(log)
            output = io.StringIO()
            with contextlib.redirect_stdout(output):
                met = report("test", "throughput case", target, record, {}) if not problems else None
            first = output.getvalue().splitlines()[0] if output.getvalue() else ""
            expected_met = verdict == "met"
            if problems or met is not expected_met or not first.endswith(f": {verdict}") or f" {printed} " not in first:
                failed += 1
                print(f"report: FAIL {name}: {problems or first}")
            else:
                print(f"report: PASS {name}: {first}")
    print(f"report: {len(CASES) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
