#!/usr/bin/env python3
# Power figures of the throughput runs

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "packer"))
from mw_pack import load_cases  # noqa: E402

EMPTY_TARGET = 3.0
IDLE_TARGET = 32
KINDS = ("datapath", "clock", "idle")
PROBE = re.compile(r"EN_PROBE kind=(\w+) width=(\d+) en=(\d+) empty=(\d+) "
                   r"last_high=(\d+) last_rise=(\d+) path=(\S+)$")
CASE = re.compile(r"\+case=(\S+)")


# Map each of a build's throughput cases to its format, and each case to its logs
def throughput_logs(definitions, build, folder):
    expected = {name: definition["jobs"][0].get("fmt", "row") for name, definition
                in definitions.items() if definition["build"] == build
                and "throughput" in definition.get("tags", [])}
    logs = defaultdict(list)
    for path in sorted(Path(folder).glob("logs/*.log")):
        command = path.read_text().split("\n", 1)[0]
        found = CASE.search(command)
        if "+mode=throughput" in command and found:
            logs[Path(found.group(1)).name].append(path)
    return expected, logs


# Name a run by its build, format and beta, as in "large row beta 0.5"
def case_label(build, definition):
    job = definition["jobs"][0]
    beta = job.get("beta", 0.0)
    beta_text = f"{beta:g}" if isinstance(beta, (int, float)) else str(beta)
    return f"{build} {job.get('fmt', 'row')} beta {beta_text}"


# Yield the label, format, case and log of every throughput case of each BUILD=FOLDER item
# A build with no throughput cases, two cases of one label, or a case without exactly one log
# is reported as failed and yielded with no log, so that the caller fails the report.
def throughput_runs(definitions, runs, report_name):
    for item in runs:
        build, _, folder = item.partition("=")
        expected, logs = throughput_logs(definitions, build, folder)
        if not expected:
            print(f"{report_name} {build}: FAIL no throughput cases for this build")
            yield build, None, None, None
            continue

        seen = set()
        for name, fmt in sorted(expected.items(), key=lambda item: (item[1], item[0])):
            label = case_label(build, definitions[name])
            if label in seen:
                print(f"{report_name} {label}: FAIL {name} has the label of another case")
                yield label, fmt, name, None
                continue
            seen.add(label)
            if len(logs[name]) != 1:
                print(f"{report_name} {label}: FAIL {len(logs[name])} logs of {name} in {folder}, expected one")
                yield label, fmt, name, None
                continue
            yield label, fmt, name, logs[name][0]


# Read the probe lines of one log, or the reasons it cannot be used
def read_log(path):
    lines = path.read_text().splitlines()
    probes = {}
    problems = []
    for number, line in enumerate(lines, 1):
        if "FAIL" in line:
            problems.append(f"line {number} reports a failure: {line.strip()}")
        if not line.startswith("EN_PROBE"):
            continue
        match = PROBE.match(line.strip())
        if not match:
            problems.append(f"line {number} does not parse: {line.strip()}")
            continue
        kind, width, en, empty, last_high, last_rise, where = match.groups()
        if where in probes:
            problems.append(f"line {number} repeats the probe {where}")
        probes[where] = {"kind": kind, "width": int(width), "en": int(en), "empty": int(empty),
                         "last_high": int(last_high), "last_rise": int(last_rise)}
    return probes, problems


# Name a bank without its lane or instance indices
def bank_name(where):
    return re.sub(r"\[\d+\]", "[*]", where.split(".", 1)[-1])


# Check one run against both targets and print its figures
def report(label, probes, problems):
    failed = bool(problems)
    for problem in problems:
        print(f"power {label}: FAIL {problem}")
    kinds = {probe["kind"] for probe in probes.values()}
    for kind in KINDS:
        if kind not in kinds:
            print(f"power {label}: FAIL no {kind} probe")
            failed = True
    for kind in sorted(kinds - set(KINDS)):
        print(f"power {label}: FAIL unknown probe kind {kind}")
        failed = True

    # Share of datapath enable-cycles with no valid operand
    datapath = [probe for probe in probes.values() if probe["kind"] == "datapath"]
    enabled = sum(probe["en"] for probe in datapath)
    empty = sum(probe["empty"] for probe in datapath)
    if datapath and enabled == 0:
        print(f"power {label}: FAIL no datapath enable-cycles")
        failed = True
    elif datapath:
        share = 100.0 * empty / enabled
        verdict = "met" if share < EMPTY_TARGET else "MISS"
        failed = failed or share >= EMPTY_TARGET
        print(f"power {label}: {len(datapath)} datapath probes, {enabled} enable-cycles, {empty} empty, "
              f"{share:.3f}% (target below {EMPTY_TARGET:g}%): {verdict}")
        banks = defaultdict(lambda: [0, 0])
        for where, probe in probes.items():
            if probe["kind"] == "datapath":
                banks[bank_name(where)][0] += probe["en"]
                banks[bank_name(where)][1] += probe["empty"]
        for name, (bank_en, bank_empty) in sorted(banks.items(), key=lambda item: -item[1][1])[:3]:
            if bank_empty:
                print(f"power {label}:   {name}: {bank_empty} of {bank_en} enable-cycles empty")

    # Time from the last rise of engine idle to the last high enable
    idle = [probe for probe in probes.values() if probe["kind"] == "idle"]
    if len(idle) > 1:
        print(f"power {label}: FAIL {len(idle)} idle probes, expected one")
        failed = True
    elif idle and idle[0]["en"] == 0:
        print(f"power {label}: FAIL the engine never reported idle")
        failed = True
    elif idle:
        rise = idle[0]["last_rise"]
        watched = [(probe["last_high"], where) for where, probe in probes.items()
                   if probe["kind"] in ("datapath", "clock")]
        last, where = max(watched) if watched else (rise, "none")
        delay = max(0, last - rise)
        verdict = "met" if delay <= IDLE_TARGET else "MISS"
        failed = failed or delay > IDLE_TARGET
        print(f"power {label}: last enable {delay} cycles after idle ({bank_name(where)}), "
              f"target at most {IDLE_TARGET}: {verdict}")
    return not failed


def main():
    parser = argparse.ArgumentParser(description="Report the enable figures of the throughput runs")
    parser.add_argument("runs", nargs="+", metavar="BUILD=FOLDER",
                        help="build and the run_top.py output folder of its throughput runs")
    args = parser.parse_args()

    definitions = load_cases()
    passed = True
    for label, _, _, path in throughput_runs(definitions, args.runs, "power"):
        if path is None:
            passed = False
            continue
        print(f"power {label}: reading {path}", flush=True)
        probes, problems = read_log(path)
        passed = report(label, probes, problems) and passed

    print("power: PASS" if passed else "power: FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
