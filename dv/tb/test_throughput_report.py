#!/usr/bin/env python3
# Throughput report verdicts near a target

import contextlib
import io
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from throughput_report import judge  # noqa: E402

# Figures around the 80% target on four lanes, with the verdict and printed share each must give
CASES = [
    ("one cycle past the target", 200000, 62501, 4, 80, "MISS", "79.99%"),
    ("measured small block run", 200000, 62527, 4, 80, "MISS", "79.96%"),
    ("exactly the target", 200000, 62500, 4, 80, "met", "80.00%"),
    ("just above the target", 200001, 62500, 4, 80, "met", "80.00%"),
    ("row target on sixteen lanes", 200000, 14706, 16, 85, "MISS", "84.99%"),
    ("row target met on sixteen lanes", 200000, 14705, 16, 85, "met", "85.00%"),
]


def main():
    failed = 0
    for name, nnz, cycles, lanes, target, verdict, printed in CASES:
        output = io.StringIO()
        with contextlib.redirect_stdout(output):
            met = judge("test", "throughput case", target, nnz, cycles, lanes, {})
        first = output.getvalue().splitlines()[0] if output.getvalue() else ""
        expected_met = verdict == "met"
        if met is not expected_met or not first.endswith(f": {verdict}") or f" {printed} " not in first:
            failed += 1
            print(f"report: FAIL {name}: {first}")
        else:
            print(f"report: PASS {name}: {first}")
    print(f"report: {len(CASES) - failed} passed, {failed} failed")
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main())
