#!/usr/bin/env python3
# Mweru-SpMV test case lists

import copy
import json
from pathlib import Path

CASE_DIR = Path(__file__).resolve().parents[2] / "dv" / "tests" / "cases"


# Write out a job with repeat as that many copies, each with its own seed
def expand_jobs(jobs):
    expanded = []
    for job in jobs:
        copies = job.get("repeat", 1)
        if not isinstance(copies, int) or copies < 1:
            raise SystemExit(f"repeat must be a positive count, not {copies!r}")
        plain = {key: value for key, value in job.items() if key != "repeat"}
        expanded.extend(copy.deepcopy(plain) for _ in range(copies))
    return expanded


def load_cases():
    cases = {}
    for path in sorted(CASE_DIR.glob("*.json")):
        with open(path) as handle:
            group = json.load(handle)
        for name, definition in group["cases"].items():
            if name in cases:
                raise SystemExit(f"case {name} defined twice")
            definition["jobs"] = expand_jobs(definition["jobs"])
            cases[name] = definition
    return cases


# Print every case as build:name, or throughput:name for a throughput case
# Make reads these lists at every start, in every mutant copy, so this file imports
# neither NumPy nor the recipes, which would add about a second to each start.
def main():
    for name, definition in load_cases().items():
        if "throughput" in definition.get("tags", []):
            print(f"throughput:{name}")
        else:
            print(f"{definition['build']}:{name}")


if __name__ == "__main__":
    main()
