#!/usr/bin/env python3
# Throughput figures and cycle account of the throughput runs

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "packer"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))
from mw_pack import load_cases  # noqa: E402
from power_report import throughput_logs  # noqa: E402
from run_top import KNOWN_ISSUES, TARGETS, load_known  # noqa: E402

FIGURE = re.compile(r"throughput (\S+): (\d+) nonzeros in (\d+) cycles on (\d+) lanes, ([\d.]+)% of peak")
CYCLES = re.compile(r"THRU_CYCLES doorbell=(\d+) irq=(\d+)$")
LANES = re.compile(r"THRU_LANES busy=(\d+) nonzero=(\d+) x=(\d+) stream=(\d+) y=(\d+)$")
JOB = re.compile(r"THRU_PROBE job start=(-?\d+) nnz_first=(-?\d+) nnz_last=(-?\d+) loads=(\d+) "
                 r"dtiles=(\d+) x_loading=(\d+) x_other=(\d+) path=\S+$")
DECODER = re.compile(r"THRU_PROBE decoder active=(\d+) out_stall=(\d+) order_stall=(\d+) window_wait=(\d+)$")
TILE_FIELDS = ("req", "write_first", "write_last", "done", "dtile", "end_first", "end_last", "lane_wait")
TILE = re.compile(r"THRU_PROBE tile=(\d+) " + " ".join(f"{field}=(-?\\d+)" for field in TILE_FIELDS) + "$")


# Read the figure, the counters and the probe lines of one log
def read_log(path):
    record = {"tiles": {}}
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if "FAIL" in text:
            problems.append(f"line {number} reports a failure: {text}")
        for key, prefix, pattern in (("figure", "throughput ", FIGURE), ("cycles", "THRU_CYCLES ", CYCLES),
                                     ("lanes", "THRU_LANES ", LANES), ("job", "THRU_PROBE job ", JOB),
                                     ("decoder", "THRU_PROBE decoder ", DECODER)):
            if not text.startswith(prefix) or (key == "figure" and "of peak" not in text):
                continue
            match = pattern.match(text)
            if not match:
                problems.append(f"line {number} does not parse: {text}")
            elif key in record:
                problems.append(f"line {number} repeats the {key} line")
            else:
                record[key] = match.groups()
        if text.startswith("THRU_PROBE tile="):
            match = TILE.match(text)
            if not match:
                problems.append(f"line {number} does not parse: {text}")
                continue
            values = [int(value) for value in match.groups()]
            record["tiles"][values[0]] = dict(zip(TILE_FIELDS, values[1:]))
    for key in ("figure", "cycles", "lanes", "job", "decoder"):
        if key not in record:
            problems.append(f"no {key} line")
    return record, problems


# Give a cycle relative to the doorbell, or a dash when the event did not happen
def since(cycle, base):
    return "-" if cycle < 0 else str(cycle - base)


# Print the figure and the account of one run, and judge the figure
def report(label, test, target, record, known):
    _, nnz, cycles, lanes, percent = record["figure"]
    nnz, cycles, lanes, percent = int(nnz), int(cycles), int(lanes), float(percent)
    met = percent >= target
    verdict = "met" if met else ("MISS (known issue)" if test in known else "MISS")
    print(f"throughput {label}: {nnz} nonzeros in {cycles} cycles on {lanes} lanes, {percent:.1f}% of peak, "
          f"target {target:g}%: {verdict}")

    # Job ends
    doorbell, irq = (int(value) for value in record["cycles"])
    start, nnz_first, nnz_last, loads, dtiles, x_loading, x_other = (int(value) for value in record["job"])
    print(f"throughput {label}:   doorbell to job start {since(start, doorbell)}, to first nonzero "
          f"{since(nnz_first, doorbell)}; last nonzero to interrupt {irq - nnz_last if nnz_last >= 0 else '-'}")

    # Lane cycle classes
    busy, nonzero, stall_x, stall_stream, stall_y = (int(value) for value in record["lanes"])
    if busy == 0 or busy != nonzero + stall_x + stall_stream + stall_y:
        print(f"throughput {label}: FAIL lane classes {nonzero} + {stall_x} + {stall_stream} + {stall_y} "
              f"do not add up to {busy} busy cycles")
        return False
    share = {name: 100.0 * value / busy for name, value in
             (("nonzero", nonzero), ("x", stall_x), ("stream", stall_stream), ("y", stall_y))}
    print(f"throughput {label}:   lane busy cycles {busy} ({busy / lanes:.0f} per lane): nonzeros {nonzero} "
          f"({share['nonzero']:.1f}%), x stall {stall_x} ({share['x']:.1f}%), empty stream {stall_stream} "
          f"({share['stream']:.1f}%), y side {stall_y} ({share['y']:.1f}%)")
    print(f"throughput {label}:   x stall cycles while an x load runs {x_loading}, with no load {x_other} "
          f"(from the probe, which sees the lane classes two cycles late)")
    active, out_stall, order_stall, window_wait = (int(value) for value in record["decoder"])
    print(f"throughput {label}:   decoder tile active {active} cycles: halted on full lane queues {out_stall}, "
          f"on the combiner order {order_stall}, waiting for structure entries {window_wait}")

    # Column tiles, cycles from the doorbell
    tiles = record["tiles"]
    if loads > 1:
        print(f"throughput {label}:   {loads} x loads, {dtiles} decoder tiles; cycles from the doorbell:")
        print(f"throughput {label}:   {'tile':>4} {'load req':>8} {'write 1st':>9} {'write last':>10} "
              f"{'done':>6} {'decoder':>7} {'lane wait':>9} {'prev end 1st':>12} {'prev end last':>13} "
              f"{'load':>5} {'bubble':>6}")
        for tile in sorted(tiles):
            entry = tiles[tile]
            previous = tiles.get(tile - 1)
            first_end = previous["end_first"] if previous else -1
            last_end = previous["end_last"] if previous else -1
            length = entry["done"] - entry["req"] if entry["done"] >= 0 and entry["req"] >= 0 else -1
            bubble = entry["dtile"] - first_end if entry["dtile"] >= 0 and first_end >= 0 else -1
            print(f"throughput {label}:   {tile:>4} {since(entry['req'], doorbell):>8} "
                  f"{since(entry['write_first'], doorbell):>9} {since(entry['write_last'], doorbell):>10} "
                  f"{since(entry['done'], doorbell):>6} {since(entry['dtile'], doorbell):>7} "
                  f"{since(entry['lane_wait'], doorbell):>9} {since(first_end, doorbell):>12} "
                  f"{since(last_end, doorbell):>13} {length if length >= 0 else '-':>5} "
                  f"{max(bubble, 0) if bubble >= 0 else '-':>6}")
    ends, problems = read_ends(record["path"], lanes)
    for problem in problems:
        print(f"throughput {label}: FAIL {problem}")
    if problems:
        return False
    report_ends(label, ends, doorbell, irq)
    return met


# Job start, job end and x stall causes
ENDS = re.compile(r"THRU_ENDS event=(\w+) first=(-?\d+) last=(-?\d+) count=(\d+) after=(\d+)$")
ENDS_EVENTS = ("job", "dsc", "lane_base", "credit", "ar", "r", "xload", "xld_beat", "dtile", "ljob", "val", "nnz",
               "prod", "upd", "comb", "ytile", "yold_req", "yold_rsp", "wb", "wbd", "aw", "b", "rec", "rec_b", "end",
               "irq", "wb_open", "wb_issue", "wb_unmarked", "wb_owed", "wb_held", "wb_no_yold", "wb_no_room", "wb_bank")
WB_CAUSES = (("wb_unmarked", "rows not yet marked"), ("wb_owed", "a port owes a marked row"),
             ("wb_held", "row updates in flight"), ("wb_no_yold", "no y_old"),
             ("wb_no_room", "no staging room"), ("wb_bank", "bank written"))
XLANE = re.compile(r"THRU_XLANE x=(\d+) blocked=(\d+) depth1=(\d+) depth4=(\d+) depth8=(\d+) deeper=(\d+) "
                   r"top_row=(-?\d+) top=(\d+) path=\S+$")
XQUEUE = re.compile(r"THRU_XQUEUE head_wait=(\d+) both_wait=(\d+) full=(\d+) path=\S+$")


# Read the job end and x stall lines of one log
def read_ends(path, lanes):
    record = {"events": {}, "lanes": [], "queues": []}
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        for prefix, pattern in (("THRU_ENDS ", ENDS), ("THRU_XLANE ", XLANE), ("THRU_XQUEUE ", XQUEUE)):
            if not text.startswith(prefix):
                continue
            match = pattern.match(text)
            if not match:
                problems.append(f"line {number} does not parse: {text}")
            elif prefix == "THRU_ENDS ":
                name = match.group(1)
                if name in record["events"]:
                    problems.append(f"line {number} repeats the {name} event")
                record["events"][name] = [int(value) for value in match.groups()[1:]]
            else:
                record["lanes" if prefix == "THRU_XLANE " else "queues"].append(
                    [int(value) for value in match.groups()])
    missing = [name for name in ENDS_EVENTS if name not in record["events"]]
    if missing:
        problems.append("no end line for " + ", ".join(missing))
    if len(record["lanes"]) != lanes or len(record["queues"]) != lanes:
        problems.append(f"{len(record['lanes'])} lane and {len(record['queues'])} x queue stall lines "
                        f"for {lanes} lanes")
    return record, problems


# Print the start and end of the job, and where the x stalls wait
def report_ends(label, record, doorbell, irq):
    events = record["events"]

    def first(name):
        return since(events[name][0], doorbell)

    def last(name):
        return since(events[name][1], doorbell)

    print(f"throughput {label}:   start, first cycle from the doorbell: job {first('job')}, descriptor "
          f"{first('dsc')}, lane bases {first('lane_base')}, credits {first('credit')}, read address "
          f"{first('ar')}, read data {first('r')}, x load request {first('xload')}, x beat {first('xld_beat')}, "
          f"decoder tile {first('dtile')}, lane job {first('ljob')}, lane value {first('val')}, "
          f"nonzero {first('nnz')}")
    nnz_last = events["nnz"][1]
    after = {name: events[name][3] for name in events}
    print(f"throughput {label}:   end, last cycle after the last nonzero: product "
          f"{events['prod'][1] - nnz_last}, row update {events['upd'][1] - nnz_last}, combiner "
          f"{events['comb'][1] - nnz_last}, y_old request {events['yold_req'][1] - nnz_last}, writeback burst "
          f"{events['wb'][1] - nnz_last}, write beat {events['wbd'][1] - nnz_last}, write response "
          f"{events['b'][1] - nnz_last}, record {events['rec'][1] - nnz_last}, record response "
          f"{events['rec_b'][1] - nnz_last}, interrupt {irq - nnz_last}")
    print(f"throughput {label}:   end, work after the last nonzero: {after['upd']} row updates, "
          f"{after['comb']} combined rows, {after['yold_req']} y_old requests, {after['wb']} of "
          f"{events['wb'][2]} writeback bursts, {after['wbd']} of {events['wbd'][2]} write beats; first "
          f"writeback burst at {first('wb')}, last at {last('wb')}")

    print(f"throughput {label}:   writeback frontier in the last column tile: open {events['wb_open'][2]} "
          f"cycles ({events['wb_open'][3]} after the last nonzero), {events['wb_issue'][2]} groups issued "
          f"({events['wb_issue'][3]} after); cycles without a group, in total and after the last nonzero: "
          + ", ".join(f"{text} {events[name][2]} and {events[name][3]}" for name, text in WB_CAUSES))

    lanes = record["lanes"]
    stall = sum(lane[0] for lane in lanes)
    blocked = sum(lane[1] for lane in lanes)
    depth = [sum(lane[2 + d] for lane in lanes) for d in range(4)]
    top = sum(lane[7] for lane in lanes)
    rows = sorted({lane[6] for lane in lanes if lane[7]})
    print(f"throughput {label}:   x stall cycles at the lanes' issue point {stall}: request held at the x "
          f"buffer {blocked}; by x requests in flight 1: {depth[0]}, 2-4: {depth[1]}, 5-8: {depth[2]}, "
          f"more: {depth[3]}; on each lane's worst row {top} ({stall_share(top, stall)}), rows "
          + ",".join(str(row) for row in rows[:4]))
    queues = record["queues"]
    print(f"throughput {label}:   x buffer lane queues: oldest request without a bank "
          f"{sum(queue[0] for queue in queues)} cycles, neither candidate granted "
          f"{sum(queue[1] for queue in queues)}, queue or reorder buffer full {sum(queue[2] for queue in queues)}")


# Share of a total as a percentage, or a dash for an empty total
def stall_share(value, total):
    return f"{100.0 * value / total:.1f}%" if total else "-"


def main():
    parser = argparse.ArgumentParser(description="Report the throughput figures and cycle account")
    parser.add_argument("runs", nargs="+", metavar="BUILD=FOLDER",
                        help="build and the run_top.py output folder of its throughput runs")
    args = parser.parse_args()

    definitions = load_cases()
    known = load_known(KNOWN_ISSUES)
    passed = True
    for item in args.runs:
        build, _, folder = item.partition("=")
        expected, logs = throughput_logs(definitions, build, folder)
        if not expected:
            print(f"throughput {build}: FAIL no throughput cases for this build")
            passed = False
            continue

        for fmt, name in sorted(expected.items()):
            label = f"{build} {fmt}"
            target = definitions[name].get("target", TARGETS[fmt])
            if len(logs[name]) != 1:
                print(f"throughput {label}: FAIL {len(logs[name])} logs of {name} in {folder}, expected one")
                passed = False
                continue
            print(f"throughput {label}: reading {logs[name][0]}", flush=True)
            record, problems = read_log(logs[name][0])
            record["path"] = logs[name][0]
            for problem in problems:
                print(f"throughput {label}: FAIL {problem}")
            if problems:
                passed = False
                continue
            passed = report(label, f"throughput {name}", target, record, known) and passed

    print("throughput: PASS" if passed else "throughput: FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
