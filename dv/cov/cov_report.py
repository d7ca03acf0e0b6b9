#!/usr/bin/env python3
# Coverage report

import argparse
import re
import subprocess
import sys
from pathlib import Path

TARGET = 90.0
HEADER = "# SystemC::Coverage-3\n"
POINT = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)")


def fields(key):
    return dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)


def rebuild(values):
    return "".join(f"\x01{name}\x02{value}" for name, value in values.items())


# Read the waivers: exclusions of points and known shortfalls of files and bins
def load_waivers(path):
    excluded, known = {}, {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        entry, separator, reason = text.partition(" # ")
        words = entry.split(None, 1)
        if not separator or not reason.strip() or len(words) != 2 or words[0] not in ("exclude", "known"):
            sys.exit(f"{path.name}:{number}: expected 'exclude <file>:<line>[-<line>] <line|branch>' or "
                     f"'known <file or bin>' followed by ' # <reason>'")
        table = excluded if words[0] == "exclude" else known
        table[words[1].strip()] = reason.strip()
    return excluded, known


# Merge every data file with verilator_coverage, points of all instances and builds together
def merge(data, out, suites):
    failed = []
    files = []
    for suite in suites:
        folder = data / suite
        status = folder / "status"
        found = sorted(folder.glob("*.dat"))
        if not status.exists():
            failed.append(f"{suite}: did not finish")
        elif status.read_text().strip() != "0":
            failed.append(f"{suite}: exit status {status.read_text().strip()}")
        if not found:
            failed.append(f"{suite}: no coverage data")
        print(f"coverage: {suite}, {len(found)} data files", flush=True)
        files += found

    # Drop the hierarchy and module from every key, so that the same point in any instance, parameter
    # set or build is one point
    flat = out / "flat"
    flat.mkdir(parents=True, exist_ok=True)
    for stale in flat.glob("*.dat"):
        stale.unlink()
    inputs = []
    for index, path in enumerate(files):
        lines = [HEADER]
        for line in path.read_text().splitlines():
            match = POINT.match(line)
            if match:
                values = fields(match.group(1))
                values["h"] = "*"
                values["page"] = values.get("page", "").split("/")[0]
                lines.append(f"C '{rebuild(values)}' {match.group(2)}\n")
        target = flat / f"{index}.dat"
        target.write_text("".join(lines))
        inputs.append(str(target))
    merged = out / "merged.dat"
    if inputs:
        subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs, check=True,
                       stdout=subprocess.DEVNULL)
    return merged, failed


# Ask verilator_coverage for the line and branch figures of one file's points
def summarize(lines, path):
    path.write_text(HEADER + "".join(lines))
    result = subprocess.run(["verilator_coverage", str(path)], check=True, capture_output=True, text=True)
    figures = {}
    for line in result.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if set(figures) != {"line", "branch"}:
        sys.exit(f"coverage: no summary from verilator_coverage for {path}")
    return figures


# An exclusion names one line or a range of lines of a file, for one kind of point
def covers(exclusion, name, line, kind):
    place, _, wanted = exclusion.partition(" ")
    where, _, lines = place.rpartition(":")
    first, _, last = lines.partition("-")
    return where == name and wanted == kind and int(first) <= line <= int(last or first)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--waivers", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--suites", required=True)
    parser.add_argument("--rtl", type=Path, default=Path("rtl"))
    args = parser.parse_args()

    excluded, known = load_waivers(args.waivers)
    merged, problems = merge(args.data, args.out, args.suites.split())
    if not merged.exists():
        print("coverage: FAIL, no data to report")
        return 1

    # Sort the merged points by RTL file, taking out the listed exclusions
    by_file, bins, used = {}, [], set()
    for line in merged.read_text().splitlines():
        match = POINT.match(line)
        if not match:
            continue
        values = fields(match.group(1))
        name, kind = values.get("f", ""), values.get("t", "")
        if values.get("f") == "mw_bins":
            bins.append((int(values["l"]), values["o"], int(match.group(2))))
            continue
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        exclusion = next((item for item in excluded if covers(item, name, int(values.get("l", 0)), kind)), None)
        if exclusion is not None:
            used.add(exclusion)
            continue
        by_file.setdefault(name, []).append(line + "\n")

    # Line and branch table
    print()
    print(f"{'RTL file':28} {'lines':>16} {'branches':>16}  verdict")
    split = args.out / "files"
    split.mkdir(parents=True, exist_ok=True)
    sources = sorted(str(path) for path in args.rtl.glob("*.v"))
    for name in sorted(set(sources) | set(by_file)):
        if name not in by_file:
            verdict = f"KNOWN ({known[name]})" if name in known else "FAIL, no coverage points"
            if name not in known:
                problems.append(f"{name}: no coverage points")
            print(f"{name:28} {'-':>16} {'-':>16}  {verdict}")
            continue
        figures = summarize(by_file[name], split / (Path(name).stem + ".dat"))
        line_pct = percent(*figures["line"])
        branch_pct = percent(*figures["branch"])
        verdict = "ok"
        if line_pct < TARGET or branch_pct < TARGET:
            if name in known:
                verdict = f"KNOWN ({known[name]})"
            else:
                verdict = "BELOW 90%"
                problems.append(f"{name}: below {TARGET:.0f}% lines or branches")
        elif name in known:
            verdict = "ok, listed as known but met"
        print(f"{name:28} {figures['line'][0]:6}/{figures['line'][1]:<5} {line_pct:5.1f}% "
              f"{figures['branch'][0]:6}/{figures['branch'][1]:<5} {branch_pct:5.1f}%  {verdict}")

    # Exclusions in use, and any that match nothing
    print()
    for exclusion, reason in sorted(excluded.items()):
        if exclusion in used:
            print(f"EXCLUDED {exclusion}: {reason}")
        else:
            print(f"FAIL stale exclusion {exclusion}: no such point")
            problems.append(f"stale exclusion {exclusion}")

    # Functional bins
    print()
    print(f"{'functional bin':70} {'hits':>8}  verdict")
    if not bins:
        problems.append("no functional bins in the data")
    for _, name, count in sorted(bins):
        verdict = "hit"
        if count == 0:
            if f"bin {name}" in known:
                verdict = f"KNOWN ({known[f'bin {name}']})"
            else:
                verdict = "MISSED"
                problems.append(f"bin {name}: missed")
        print(f"{name:70} {count:8}  {verdict}")
    hit = sum(1 for _, _, count in bins if count)
    print(f"\ncoverage: {hit} of {len(bins)} functional bins hit")

    rtl = args.out / "rtl.dat"
    rtl.write_text(HEADER + "".join(line for lines in by_file.values() for line in lines))
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"), "--annotate-min", "1",
                    str(rtl)], check=True, stdout=subprocess.DEVNULL)
    print(f"coverage: annotated sources in {args.out / 'annotated'}")
    for problem in problems:
        print(f"FAIL {problem}")
    print("coverage: FAIL" if problems else "coverage: PASS")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
