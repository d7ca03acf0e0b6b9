#!/usr/bin/env python3
# Top-level test runner

import argparse
import concurrent.futures
import contextlib
import io
import json
import multiprocessing
import subprocess
import sys
import traceback
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PACKER = ROOT / "dv" / "packer" / "mw_pack.py"
CHECKER = ROOT / "dv" / "check" / "mw_check.py"
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
sys.path.insert(0, str(PACKER.parent))
sys.path.insert(0, str(CHECKER.parent))
from mw_cases import load_cases  # noqa: E402

TARGETS = {"row": 85.0, "block": 80.0}
SKIP_IN_CI = {"throughput", "long"}


class Run:
    def __init__(self, label, case, plusargs, check):
        self.label = label
        self.case = case
        self.plusargs = plusargs
        self.check = check


# Pack the cases that are missing or older than their definitions
def pack(python, cases, out_dir):
    sources = list((ROOT / "dv" / "tests" / "cases").glob("*.json")) + list(PACKER.parent.glob("*.py"))
    newest = max(path.stat().st_mtime for path in sources)
    stale = [name for name in cases
             if not (out_dir / f"{name}.json").exists() or (out_dir / f"{name}.json").stat().st_mtime < newest]
    if not stale:
        return True
    print(f"[top] packing {len(stale)} cases", flush=True)
    result = subprocess.run([python, str(PACKER), "--out", str(out_dir)] + stale,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode:
        print(result.stdout)
        print("[top] FAIL packing")
        return False
    return True


# Read the known issues as {test: reason}
def load_known(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        test, separator, reason = text.partition(" # ")
        test = test.strip()
        reason = reason.strip()
        if not separator or not test or not reason:
            raise SystemExit(f"{path.name}:{number}: expected '<test> # <reason>'")
        if test in known:
            raise SystemExit(f"{path.name}:{number}: {test} is listed twice")
        known[test] = reason
    return known


def has_fence(definition):
    return any(job.get("fence") for job in definition["jobs"])


def small_cring(definition):
    jobs = len(definition["jobs"])
    return definition.get("cring_size", max(8, jobs + 1)) <= jobs


# Build the list of runs for a suite
def plan(suite, build, definitions, chosen, seed):
    if suite == "known":
        return [run for part in ("ci", "throughput") for run in plan(part, build, definitions, chosen, seed)]
    names = chosen or [name for name, definition in definitions.items()
                       if definition["build"] == build
                       and (suite != "watch" or "watch" in definition.get("tags", []))
                       and (suite == "throughput") == ("throughput" in definition.get("tags", []))
                       and (suite == "throughput" or not SKIP_IN_CI.intersection(definition.get("tags", [])))]
    runs = []
    if suite == "throughput":
        for name in names:
            fmt = definitions[name]["jobs"][0].get("fmt", "row")
            target = definitions[name].get("target", TARGETS[fmt])
            runs.append(Run(f"throughput {name}", name, ["+mode=throughput", f"+target={target:g}"], True))
        return runs

    if suite == "ci":
        runs.append(Run("registers", None, ["+mode=regs"], False))
        runs.append(Run("ecc registers", None, ["+mode=ecc_regs"], False))
        runs.append(Run("counter registers", None, ["+mode=cnt_regs"], False))
    for name in names:
        definition = definitions[name]
        tags = definition.get("tags", [])
        extra = []
        if any(job.get("expect_status") == 8 for job in definition["jobs"]):
            extra.append("+bresp_hold=3000")
        if suite == "ci" and "reset" in tags:
            depth = [f"+reset_reads={definition['reset_reads']}"] if "reset_reads" in definition else []
            runs.append(Run(f"reset {name}", name, ["+mode=reset", "+latency=random", "+bp=1",
                                                    f"+seed={seed}"] + depth, False))
            runs.append(Run(f"qchan {name}", name, ["+mode=qchan", f"+seed={seed}"], False))
            continue
        if suite == "ci" and "power" in tags:
            depth = [f"+reset_reads={definition['reset_reads']}"] if "reset_reads" in definition else []
            runs.append(Run(f"qidle {name}", name, ["+mode=qidle", "+latency=random", f"+seed={seed}"], False))
            runs.append(Run(f"reset_idle {name}", name, ["+mode=reset_idle", "+latency=random", "+bp=1",
                                                         f"+seed={seed}"] + depth, False))
            continue

        # The enable runs rewrite a descriptor, so only the testbench's reference model checks y
        if "enable" in tags:
            for mode in ("enable", "enable_fetch"):
                runs.append(Run(f"{mode} {name}", name, [f"+mode={mode}", "+latency=random", "+bp=1",
                                                         f"+seed={seed}"] + extra, False))
            continue
        if "order" in tags:
            runs.append(Run(f"order {name}", name, ["+mode=order", "+latency=random", "+bp=1", f"+seed={seed}"]
                            + extra, True))
            continue

        # The sleep and counter modes include a full checked run of the case
        if "sleep_write" in tags:
            runs.append(Run(f"sleep_write {name}", name, ["+mode=sleep_write", "+latency=random", "+bp=1",
                                                          f"+seed={seed}"] + extra, True))
            continue
        if "sleep" in tags:
            runs.append(Run(f"sleep {name}", name, ["+mode=sleep", "+latency=random", "+bp=1", f"+seed={seed}"]
                            + extra, True))
            continue
        if "attr" in tags:
            runs.append(Run(f"attr {name}", name, ["+mode=attr", "+latency=random", "+bp=1", f"+seed={seed}"]
                            + extra, True))
            continue
        if "counters" in tags:
            runs.append(Run(f"counters {name}", name, ["+mode=counters", "+latency=random", "+bp=1",
                                                       f"+seed={seed}"] + extra, True))
            continue
        # A random regression case carries the harness settings of its seed
        runs.append(Run(f"run {name}", name, ["+latency=random", "+bp=1", f"+seed={seed}"] + extra
                        + definition.get("plusargs", []), True))
        if suite != "ci" or "regress" in tags:
            continue
        if "resume" in tags:
            runs.append(Run(f"qchan {name}", name, ["+mode=qchan", f"+seed={seed}"] + extra, False))
        if "stall" in tags:
            runs.append(Run(f"lost {name}", name, ["+mode=lost", "+latency=random", f"+seed={seed}"], False))
            runs.append(Run(f"delay {name}", name, ["+mode=delay", "+latency=random", f"+seed={seed}"], False))
            runs.append(Run(f"rewrite {name}", name, ["+mode=rewrite", "+latency=random", "+bp=1",
                                                      f"+seed={seed}"], False))
        if small_cring(definition):
            runs.append(Run(f"run {name} slow reader", name,
                            ["+slow_reader=3000", "+latency=random", f"+seed={seed + 2}"] + extra, True))
        if has_fence(definition):
            runs.append(Run(f"run {name} slow records", name,
                            ["+record_delay=1500", "+latency=random", f"+seed={seed + 3}"] + extra, True))
    return runs


# Run the checker's main on one dump in a worker, as the command line would
def check_dump(setup, dump):
    import mw_check
    output = io.StringIO()
    sys.argv = [str(CHECKER), str(setup), "--y", str(dump)]
    with contextlib.redirect_stdout(output), contextlib.redirect_stderr(output):
        try:
            status = mw_check.main()
        except SystemExit as stop:
            status = stop.code if isinstance(stop.code, int) else 1
        except Exception:
            traceback.print_exc()
            status = 1
    return status, output.getvalue()


def execute(run, index, args, case_dir, checks):
    log_dir = args.out / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    dump_dir = args.out / "dumps" / str(index)
    dump_dir.mkdir(parents=True, exist_ok=True)
    log_path = log_dir / f"{index:03d}.log"
    command = [str(args.bin)] + run.plusargs + args.plusarg
    if run.case:
        command += [f"+case={case_dir / run.case}", f"+dump={dump_dir}"]

    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    lines = log_path.read_text().splitlines()
    failure = next((line for line in lines if "FAIL" in line), None)
    passed = result.returncode == 0 and failure is None
    summary = [line for line in lines if line.startswith("throughput ")]

    # Check y against SciPy and exact sums
    if passed and run.check:
        status, text = checks.submit(check_dump, case_dir / f"{run.case}.json",
                                     dump_dir / f"{run.case}.y.bin").result()
        with open(log_path, "a") as log:
            log.write(text)
        if status:
            passed = False
            failure = next((line for line in text.splitlines() if "FAIL" in line), "check failed")
    if failure is None and result.returncode != 0:
        failure = f"exit code {result.returncode}"

    # A throughput run that misses its target fails, so that a listed miss stays a known failure
    if passed:
        failure = next((f"target missed ({line})" for line in summary if line.endswith(": MISS")), None)
        passed = failure is None
    return passed, failure, summary, log_path


def main():
    parser = argparse.ArgumentParser(description="Run Mweru-SpMV top-level tests")
    parser.add_argument("--build", choices=["large", "small"], required=True)
    parser.add_argument("--bin", type=Path, required=True, help="harness executable")
    parser.add_argument("--out", type=Path, required=True, help="folder for logs and dumps")
    parser.add_argument("--cases", type=Path, help="folder of packed cases (default OUT/cases)")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--suite", choices=["ci", "throughput", "known", "quick", "watch"], default="quick")
    parser.add_argument("--case", action="append", default=[], help="run only these cases")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--known", type=Path, default=KNOWN_ISSUES, help="known-issues list")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--fail-fast", action="store_true", help="stop starting tests after the first failure")
    parser.add_argument("--plusarg", action="append", default=[], help="extra harness plusarg, such as +seed=5")
    args = parser.parse_args()

    definitions = load_cases()
    for name in args.case:
        if name not in definitions:
            raise SystemExit(f"unknown case {name}")
    if not args.bin.exists():
        print(f"[top] FAIL: {args.bin} is missing")
        return 1
    runs = plan(args.suite, args.build, definitions, args.case, args.seed)
    if not any(run.case for run in runs) and args.suite not in ("ci", "known"):
        print(f"[top] FAIL: no {args.suite} cases for the {args.build} build")
        return 1

    # Check that every known issue still names a test of some build
    known = load_known(args.known)
    every_label = {run.label for build in ("large", "small") for run in plan("known", build, definitions, [], args.seed)}

    # Accept the gate-level bench's runs, which its own make targets start
    every_label |= {f"{target} {name}" for name, definition in definitions.items()
                    if "gate" in definition.get("tags", []) for target in ("gate-rtl", "gate-top")}

    # Accept the rows of the mutant table, which make mutants runs
    mutants = ROOT / "dv" / "mutants" / "mutants.tsv"
    every_label |= {"mutant " + line.split("\t")[0] for line in mutants.read_text().splitlines() if line.startswith("M")}

    stale = sorted(set(known) - every_label)
    for label in stale:
        print(f"[top] FAIL: {args.known.name} lists {label}, which is no test of any build")
    if stale:
        return 1

    # Skip the known issues in the regression suite, and run only them in the known suite
    # A throughput run that misses its target still runs, and the throughput report marks it known.
    if args.suite in ("ci", "watch"):
        for run in runs:
            if run.label in known:
                print(f"[top] KNOWN {run.label}: {known[run.label]}", flush=True)
        runs = [run for run in runs if run.label not in known]
    elif args.suite == "known":
        runs = [run for run in runs if run.label in known]

    case_dir = args.cases or args.out / "cases"
    if not pack(args.python, sorted({run.case for run in runs if run.case}), case_dir):
        return 1

    # Run in parallel and report as each finishes
    print(f"[top] {args.build}: {len(runs)} tests, {args.jobs} at a time", flush=True)
    passed = 0
    failed = 0
    unexpected = []
    # Check y in worker processes that load NumPy and SciPy once
    # A new Python per check spent most of its CPU time on those imports. The workers are
    # spawned, because forking this threaded process is unsafe, and a fork server would
    # leave their CPU time out of the times that CI reports.
    context = multiprocessing.get_context("spawn")
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs, mp_context=context) as checks, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(execute, run, index, args, case_dir, checks): run for index, run in enumerate(runs)}
        for future in concurrent.futures.as_completed(futures):
            run = futures[future]
            ok, failure, summary, log_path = future.result()
            for line in summary:
                print(f"[top] {line}", flush=True)
            if ok:
                passed += 1
                print(f"[top] PASS {run.label}", flush=True)
            else:
                failed += 1
                print(f"[top] FAIL {run.label}: {failure} (log {log_path})", flush=True)
                if args.fail_fast and args.suite != "known":
                    print("[top] stopping after the first failure", flush=True)
                    pool.shutdown(wait=True, cancel_futures=True)
                    break
            if ok and args.suite == "known":
                unexpected.append(run.label)

    # A known issue that fails is expected, and one that passes should leave the list
    if args.suite == "known":
        for label in sorted(unexpected):
            print(f"UNEXPECTED PASS {label}")
        print(f"{args.build}: {len(runs)} known issues, {failed} still fail, {passed} pass unexpectedly")
        return 0
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
