#!/usr/bin/env python3
# Throughput report verdicts near a target

import contextlib
import io
import json
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from throughput_report import judge, read_shape, shape_text  # noqa: E402

# Figures around the 80% target on four lanes, with the verdict and printed share each must give
CASES = [
    ("one cycle past the target", 200000, 62501, 4, 80, "MISS", "79.99%"),
    ("measured small block run", 200000, 62527, 4, 80, "MISS", "79.96%"),
    ("exactly the target", 200000, 62500, 4, 80, "met", "80.00%"),
    ("just above the target", 200001, 62500, 4, 80, "met", "80.00%"),
    ("row target on sixteen lanes", 200000, 14706, 16, 85, "MISS", "84.99%"),
    ("row target met on sixteen lanes", 200000, 14705, 16, 85, "met", "85.00%"),
]


# Packed first jobs and the shape line each must give, or None where the shape must fail
SHAPES = [
    ("large row benchmark", {"m": 7123, "n": 16384, "h": 16384, "w": 16384},
     "M 7123, N 16384, W 16384, H 16384 (1 row x 1 column tiles)"),
    ("small row benchmark", {"m": 7156, "n": 4096, "h": 4096, "w": 4096},
     "M 7156, N 4096, W 4096, H 4096 (2 row x 1 column tiles)"),
    ("small block benchmark", {"m": 5357, "n": 65536, "h": 4096, "w": 2048},
     "M 5357, N 65536, W 2048, H 4096 (2 row x 32 column tiles)"),
    ("first job without W", {"m": 7123, "n": 16384, "h": 16384}, None),
]


# Check the figure verdicts, and return the failures
def check_figures():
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
    return failed


# Check the shape read from a packed case, and that a log without one fails
def check_shapes(folder):
    failed = 0
    for index, (name, job, expected) in enumerate(SHAPES):
        case = folder / f"case{index}"
        case.with_suffix(".json").write_text(json.dumps({"jobs": [job]}))
        log = folder / f"case{index}.log"
        log.write_text(f"Vmw_spmv_top +mode=throughput +case={case} +dump={folder}\n")
        shape, problems = read_shape(log)
        text = shape_text(shape) if shape else "; ".join(problems)
        if (expected is None) != bool(problems) or (expected is not None and text != expected):
            failed += 1
            print(f"report: FAIL {name}: {text}")
        else:
            print(f"report: PASS {name}: {text}")

    # Run logs that name no packed case
    for name, command in (("packed case missing", f"Vmw_spmv_top +mode=throughput +case={folder / 'absent'}"),
                          ("no case on the command line", "Vmw_spmv_top +mode=throughput")):
        log = folder / "absent.log"
        log.write_text(command + "\n")
        shape, problems = read_shape(log)
        if shape is not None or not problems:
            failed += 1
            print(f"report: FAIL {name}: read {shape}")
        else:
            print(f"report: PASS {name}: {problems[0]}")
    return failed


def main():
    with tempfile.TemporaryDirectory() as folder:
        failed = check_figures() + check_shapes(Path(folder))
    total = len(CASES) + len(SHAPES) + 2
    print(f"report: {total - failed} passed, {failed} failed")
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main())
