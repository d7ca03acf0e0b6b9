#!/usr/bin/env python3
# Random regression runner

import argparse
import concurrent.futures
import json
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
GENERATOR = ROOT / "dv" / "packer" / "mw_regress.py"
CHECKER = ROOT / "dv" / "check" / "mw_check.py"
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
CASE_DIR = ROOT / "dv" / "tests" / "cases"

# Wall-clock limit of one step, far above the slowest seed, so that a hung run fails
STEP_SECONDS = 1800
sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_top import load_known  # noqa: E402


def parse_seeds(text):
    seeds = []
    for part in text.replace(",", " ").split():
        first, _, last = part.partition("-")
        seeds.extend(range(int(first), int(last or first) + 1))
    return seeds


# Run one step of a seed, appending its output to the seed's log
def step(log_path, command, limit=STEP_SECONDS):
    with open(log_path, "a") as log:
        log.write("$ " + " ".join(str(part) for part in command) + "\n")
        log.flush()
        try:
            result = subprocess.run([str(part) for part in command], stdout=log, stderr=subprocess.STDOUT,
                                    timeout=limit)
        except subprocess.TimeoutExpired:
            log.write(f"FAIL: step timed out after {limit} s\n")
            return 1
    return result.returncode


def first_failure(log_path):
    for line in log_path.read_text().splitlines():
        if "FAIL" in line or "Error" in line or "Traceback" in line:
            return line.strip()
    return None


# Draw, pack, model-check, simulate and check one seed
def run_seed(seed, args):
    name = f"{args.build}_regress_{seed}"
    case_dir = args.out / "cases"
    dump_dir = args.out / "dumps" / str(seed)
    log_path = args.out / "logs" / f"{name}.log"
    dump_dir.mkdir(parents=True, exist_ok=True)
    log_path.parent.mkdir(parents=True, exist_ok=True)
    log_path.write_text("")
    start = time.monotonic()

    draw = [args.python, GENERATOR, args.build, seed, "--out", case_dir] + (["--no-timeout"] if args.no_timeout else [])
    if step(log_path, draw):
        return False, "packing failed", log_path, time.monotonic() - start
    if step(log_path, [args.python, CHECKER, case_dir / f"{name}.json", "--run-model", args.model, "--accounting"]):
        return False, first_failure(log_path) or "model check failed", log_path, time.monotonic() - start
    definition = json.loads((case_dir / f"{name}.definition.json").read_text())["definition"]
    command = [args.bin] + definition["plusargs"] + [f"+case={case_dir / name}", f"+dump={dump_dir}"]
    code = step(log_path, command)
    if code == 0:
        code = step(log_path, [args.python, CHECKER, case_dir / f"{name}.json", "--y", dump_dir / f"{name}.y.bin"])
    failure = first_failure(log_path)
    passed = code == 0 and failure is None
    if not passed and failure is None:
        failure = f"exit code {code}"

    # Fail a run that printed no completion bound, because its bound was then never judged
    if passed and bound_share(log_path) is None:
        passed, failure = False, "no completion bound line in the log"
    return passed, failure, log_path, time.monotonic() - start


# Keep the definition of a failing seed as a case of its own
def save_case(build, seed, out):
    name = f"{build}_regress_{seed}"
    definition = json.loads((out / "cases" / f"{name}.definition.json").read_text())["definition"]
    path = CASE_DIR / f"regress_{build}.json"
    group = json.loads(path.read_text()) if path.exists() else {"cases": {}}
    group["cases"][name] = definition
    path.write_text(json.dumps(group, indent=1) + "\n")
    print(f"[regress] {name} saved in {path.relative_to(ROOT)}", flush=True)


def bound_share(log_path):
    for line in log_path.read_text().splitlines():
        if "completion bound:" in line:
            return line.split("took ")[1].split("%")[0] + "%"
    return None


def main():
    parser = argparse.ArgumentParser(description="Run Mweru-SpMV random regression seeds")
    parser.add_argument("--build", choices=["large", "small"], required=True)
    parser.add_argument("--bin", type=Path, required=True, help="harness executable")
    parser.add_argument("--model", type=Path, required=True, help="reference model driver")
    parser.add_argument("--out", type=Path, required=True, help="folder for cases, logs and dumps")
    parser.add_argument("--seeds", required=True, help="seeds, such as 1-200 or 3,8,21")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--known", type=Path, default=KNOWN_ISSUES, help="known-issues list")
    parser.add_argument("--save", action="store_true", help="save failing seeds as cases in dv/tests/cases")
    parser.add_argument("--no-timeout", action="store_true",
                        help="draw no job with a read held past TIMEOUT, which costs seconds of the large build")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()
    for path in (args.bin, args.model):
        if not path.exists():
            print(f"[regress] FAIL: {path} is missing")
            return 1

    seeds = parse_seeds(args.seeds)
    known = load_known(args.known)
    print(f"[regress] {args.build}: {len(seeds)} seeds, {args.jobs} at a time", flush=True)
    passed = []
    failed = []
    known_failed = []
    unexpected = []
    began = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_seed, seed, args): seed for seed in seeds}
        for future in concurrent.futures.as_completed(futures):
            seed = futures[future]
            try:
                ok, failure, log_path, seconds = future.result()
            except Exception as error:  # noqa: BLE001
                ok, failure, log_path, seconds = False, f"runner error {error!r}", args.out / "logs", 0.0
            label = f"run {args.build}_regress_{seed}"
            if label in known:
                if ok:
                    unexpected.append(seed)
                    print(f"[regress] UNEXPECTED PASS seed {seed} ({seconds:.0f} s), listed as known", flush=True)
                else:
                    known_failed.append(seed)
                    print(f"[regress] KNOWN seed {seed}: {known[label]}", flush=True)
            elif ok:
                passed.append(seed)
                print(f"[regress] PASS seed {seed} ({seconds:.0f} s, slowest job at {bound_share(log_path)} "
                      f"of its bound)", flush=True)
            else:
                failed.append(seed)
                print(f"[regress] FAIL seed {seed}: {failure} (log {log_path})", flush=True)
                if args.save:
                    save_case(args.build, seed, args.out)

    minutes = (time.monotonic() - began) / 60
    print(f"[regress] {args.build}: {len(passed)} passed, {len(failed)} failed, {len(known_failed)} known issues "
          f"still fail, {len(unexpected)} pass unexpectedly, in {minutes:.1f} minutes", flush=True)
    if failed:
        print(f"[regress] {args.build}: failing seeds {' '.join(str(seed) for seed in sorted(failed))}")
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
