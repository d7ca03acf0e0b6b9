#!/usr/bin/env python3
# Throughput figures and cycle account of the throughput runs

import argparse
import json
import re
import sys
from fractions import Fraction
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "packer"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))
from mw_pack import load_cases  # noqa: E402
from power_report import CASE, throughput_runs  # noqa: E402
from run_top import KNOWN_ISSUES, TARGETS, load_known  # noqa: E402

FIGURE = re.compile(r"throughput (\S+): (\d+) nonzeros in (\d+) cycles on (\d+) lanes, ([\d.]+)% of peak")
CYCLES = re.compile(r"THRU_CYCLES doorbell=(\d+) irq=(\d+)$")
LANES = re.compile(r"THRU_LANES busy=(\d+) nonzero=(\d+) x=(\d+) stream=(\d+) y=(\d+)$")
JOB = re.compile(r"THRU_PROBE job start=(-?\d+) nnz_first=(-?\d+) nnz_last=(-?\d+) loads=(\d+) "
                 r"dtiles=(\d+) x_loading=(\d+) x_other=(\d+) path=\S+$")
DECODER = re.compile(r"THRU_PROBE decoder active=(\d+) out_stall=(\d+) order_stall=(\d+) window_wait=(\d+)$")
TILE_FIELDS = ("req", "write_first", "write_last", "done", "dtile", "end_first", "end_last", "lane_wait")
TILE = re.compile(r"THRU_PROBE tile=(\d+) " + " ".join(f"{field}=(-?\\d+)" for field in TILE_FIELDS) + "$")

# Combiner records: halt causes, contexts, row residency, segment delay and halts per column tile
COMB_CAUSES = ("no_context", "ticket_full", "third_tile", "starts", "other", "no_head")
COMB_CAUSE_NAMES = {"no_context": "no free context", "ticket_full": "full ticket FIFO",
                    "third_tile": "third tile", "starts": "starts beyond two per cycle",
                    "other": "entry placed while the queue was still full", "no_head": "no head entry"}
COMB_BIN_W = 32
COMB_LINES = {
    "comb halts": re.compile(r"THRU_PROBE comb halts " + " ".join(f"{cause}=(\\d+)" for cause in COMB_CAUSES) + "$"),
    "comb contexts": re.compile(r"THRU_PROBE comb contexts cycles=(\d+) in_use_sum=(\d+) in_use_max=(\d+) "
                                r"at_limit=(\d+) below_two=(\d+) waiting_sum=(\d+)$"),
    "comb residency": re.compile(r"THRU_PROBE comb residency rows=(\d+) sum=(\d+) max=(\d+) bins=([\d,]+)$"),
    "comb delay": re.compile(r"THRU_PROBE comb delay segments=(\d+) sum=(-?\d+) min=(-?\d+) max=(-?\d+) "
                             r"bins=([\d,]+)$"),
    "comb delay_parts": re.compile(r"THRU_PROBE comb delay_parts order_to_job=(-?\d+) job_to_first=(-?\d+) "
                                   r"first_to_last=(-?\d+) last_to_sum=(-?\d+)$"),
}
COMB_LANE = re.compile(r"THRU_PROBE comb ticket_full lane=(\d+) halts=(\d+)$")
COMB_TILE_FIELDS = ("halts", "first", "last", "end", "distance_sum", "row_low", "row_high", "wide", "wide_row")
COMB_TILE = re.compile(r"THRU_PROBE comb tile=(\d+) "
                       + " ".join(f"{field}=(-?\\d+)" for field in COMB_TILE_FIELDS) + "$")


# Store the fields of a line that a log must hold once
def store_once(record, key, pattern, text, number, problems):
    match = pattern.match(text)
    if not match:
        problems.append(f"line {number} does not parse: {text}")
    elif key in record:
        problems.append(f"line {number} repeats the {key} line")
    else:
        record[key] = match.groups()


# Read the combiner lines of one log into the record
def read_comb_line(record, text, number, problems):
    if not text.startswith("THRU_PROBE comb "):
        return
    comb = record.setdefault("comb", {"lanes": {}, "tiles": {}})
    for key, pattern in COMB_LINES.items():
        if text.startswith(f"THRU_PROBE {key} "):
            store_once(comb, key, pattern, text, number, problems)
            return
    for pattern, table in ((COMB_LANE, "lanes"), (COMB_TILE, "tiles")):
        match = pattern.match(text)
        if match:
            values = [int(value) for value in match.groups()]
            comb[table][values[0]] = values[1:]
            return
    problems.append(f"line {number} does not parse: {text}")


def comb_missing(record):
    comb = record.get("comb", {})
    return [f"no {key} line" for key in COMB_LINES if key not in comb]


# Share of a total as a percentage, or a dash for an empty total
def percent_of(value, total):
    return f"{100.0 * value / total:.1f}%" if total else "-"


# Print the combiner account of one block-format run
def report_comb(label, record, doorbell):
    comb = record["comb"]
    causes = dict(zip(COMB_CAUSES, (int(value) for value in comb["comb halts"])))
    halts = sum(causes.values())
    print(f"throughput {label}:   combiner order halts {halts}, by what held the head entry: "
          + ", ".join(f"{COMB_CAUSE_NAMES[cause]} {causes[cause]}" for cause in COMB_CAUSES))
    full = {lane: values[0] for lane, values in sorted(comb["lanes"].items()) if values[0]}
    if full:
        print(f"throughput {label}:   full ticket FIFOs in the halts, per lane: "
              + ", ".join(f"lane {lane} {count}" for lane, count in full.items()))

    cycles, in_use_sum, in_use_max, at_limit, below_two, waiting_sum = (int(v) for v in comb["comb contexts"])
    rows, residency_sum, residency_max, bins = comb["comb residency"]
    rows, residency_sum, residency_max = int(rows), int(residency_sum), int(residency_max)
    print(f"throughput {label}:   contexts over {cycles} busy cycles: mean {in_use_sum / max(cycles, 1):.1f} "
          f"in use, {in_use_max} at most; none free in {at_limit} cycles ({percent_of(at_limit, cycles)}), "
          f"fewer than two free in {below_two} ({percent_of(below_two, cycles)}); finished rows waiting to be "
          f"sent {waiting_sum / max(cycles, 1):.1f} on average")
    print(f"throughput {label}:   row residency, allocation to send, over {rows} rows: mean "
          f"{residency_sum / max(rows, 1):.1f}, max {residency_max} cycles; rows per {COMB_BIN_W} cycles: "
          + " ".join(bins.split(",")))
    segments, delay_sum, delay_min, delay_max, delay_bins = comb["comb delay"]
    segments, delay_sum = int(segments), int(delay_sum)
    print(f"throughput {label}:   segment delay, order entry taken to segment sum, over {segments} segments: "
          f"mean {delay_sum / max(segments, 1):.1f}, min {delay_min}, max {delay_max} cycles; segments per "
          f"{COMB_BIN_W} cycles: " + " ".join(delay_bins.split(",")))
    to_job, to_first, to_last, to_sum = (int(value) / max(segments, 1) for value in comb["comb delay_parts"])
    print(f"throughput {label}:   of which order entry to the lane's job {to_job:.1f}, job to first product "
          f"{to_first:.1f}, first to last product {to_last:.1f}, last product to segment sum {to_sum:.1f} cycles "
          f"on average")

    # Halts per column tile, with the rows being expanded and the oldest unsent row
    tiles = comb["tiles"]
    if not any(values[0] for values in tiles.values()):
        return
    print(f"throughput {label}:   combiner order halts per column tile (cycles from the doorbell, rows of the "
          f"open row, halts behind a row of one segment per lane):")
    print(f"throughput {label}:   {'tile':>4} {'halts':>6} {'first':>6} {'last':>6} {'tile end':>8} "
          f"{'to end':>6} {'rows':>11} {'wide':>6} {'wide row':>8}")
    for tile in sorted(tiles):
        count, first, last, end, distance_sum, row_low, row_high, wide, wide_row = tiles[tile]
        to_end = f"{distance_sum / count:.0f}" if count and end >= 0 else "-"
        rows_text = f"{row_low}-{row_high}" if count else "-"
        print(f"throughput {label}:   {tile:>4} {count:>6} {since(first, doorbell):>6} {since(last, doorbell):>6} "
              f"{since(end, doorbell):>8} {to_end:>6} {rows_text:>11} {wide:>6} "
              f"{wide_row if wide_row >= 0 else '-':>8}")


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
            if text.startswith(prefix) and (key != "figure" or "of peak" in text):
                store_once(record, key, pattern, text, number, problems)
        read_comb_line(record, text, number, problems)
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
    problems += comb_missing(record)
    return record, problems


# Judge a figure exactly from its counts, never from a rounded percentage
def share_of_peak(nnz, cycles, lanes):
    return Fraction(100 * nnz, cycles * lanes)


def meets(nnz, cycles, lanes, target):
    return share_of_peak(nnz, cycles, lanes) >= Fraction(str(target))


# Print a share rounded down to two decimals, so that a miss never reads as its target
def percent_text(share):
    hundredths = share.numerator * 100 // share.denominator
    return f"{hundredths // 100}.{hundredths % 100:02d}%"


# Give a cycle relative to the doorbell, or a dash when the event did not happen
def since(cycle, base):
    return "-" if cycle < 0 else str(cycle - base)


# Print the figure and the account of one run, and judge the figure
# Print the figure of one run with its verdict, or None when the counts cannot give one
def judge(label, test, target, nnz, cycles, lanes, known):
    if cycles == 0 or lanes == 0:
        print(f"throughput {label}: FAIL {cycles} cycles on {lanes} lanes")
        return None
    met = meets(nnz, cycles, lanes, target)
    verdict = "met" if met else ("MISS (known issue)" if test in known else "MISS")
    print(f"throughput {label}: {nnz} nonzeros in {cycles} cycles on {lanes} lanes, "
          f"{percent_text(share_of_peak(nnz, cycles, lanes))} of peak, target {target:g}%: {verdict}")
    return met


# Read M, N, H and W of the first job from the packed case named on the log's command line
def read_shape(path):
    command = path.read_text().split("\n", 1)[0]
    found = CASE.search(command)
    if not found:
        return None, ["the command line names no case"]
    setup_path = Path(found.group(1) + ".json")
    if not setup_path.is_file():
        return None, [f"no packed case {setup_path}"]
    jobs = json.loads(setup_path.read_text()).get("jobs", [])
    if not jobs:
        return None, [f"no job in {setup_path}"]
    missing = [key for key in ("m", "n", "h", "w") if key not in jobs[0]]
    if missing:
        return None, [f"no {', '.join(missing)} in the first job of {setup_path}"]
    return {key: int(jobs[0][key]) for key in ("m", "n", "h", "w")}, []


# Describe the tiles of a job, as in "M 7123, N 16384, W 16384, H 16384 (1 row x 1 column tiles)"
def shape_text(shape):
    row_tiles = -(-shape["m"] // shape["h"])
    column_tiles = -(-shape["n"] // shape["w"])
    return (f"M {shape['m']}, N {shape['n']}, W {shape['w']}, H {shape['h']} "
            f"({row_tiles} row x {column_tiles} column tiles)")


def report(label, fmt, test, target, record, known):
    _, nnz, cycles, lanes, _ = record["figure"]
    nnz, cycles, lanes = int(nnz), int(cycles), int(lanes)
    print(f"throughput {label}:   {shape_text(record['shape'])}, x tile {record['shape']['w']} entries")
    met = judge(label, test, target, nnz, cycles, lanes, known)
    if met is None:
        return False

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
    if fmt == "block":
        report_comb(label, record, doorbell)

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


# x load and read port account
XLOAD_JOB = re.compile(r"THRU_XLOAD job start=(-?\d+) loads=(\d+) windows=(\d+) ports=(\d+) last_beat=(-?\d+) "
                       r"path=\S+$")
XLOAD_FIELDS = ("base", "offer", "req", "write_first", "write_last", "done", "overlap")
XLOAD = re.compile(r"THRU_XLOAD load=(\d+) " + " ".join(f"{field}=(-?\\d+)" for field in XLOAD_FIELDS) + "$")
PORTS_FIELDS = ("open", "beats", "busiest", "x_beats")
PORTS = re.compile(r"THRU_PORTS window=(\d+) " + " ".join(f"{field}=(-?\\d+)" for field in PORTS_FIELDS) + "$")


# Read the x load and read port lines of one log
def read_xload(path):
    record = {"loads": {}, "windows": {}}
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        for prefix, pattern, key, fields in (("THRU_XLOAD job ", XLOAD_JOB, None, None),
                                             ("THRU_XLOAD load=", XLOAD, "loads", XLOAD_FIELDS),
                                             ("THRU_PORTS ", PORTS, "windows", PORTS_FIELDS)):
            if not text.startswith(prefix):
                continue
            match = pattern.match(text)
            if not match:
                problems.append(f"line {number} does not parse: {text}")
            elif key is None:
                if "job" in record:
                    problems.append(f"line {number} repeats the x load job line")
                record["job"] = [int(value) for value in match.groups()]
            else:
                values = [int(value) for value in match.groups()]
                record[key][values[0]] = dict(zip(fields, values[1:]))
    if "job" not in record:
        problems.append("no x load job line")
        return record, problems
    _, loads, windows, _, _ = record["job"]
    if sorted(record["loads"]) != list(range(loads)):
        problems.append(f"{len(record['loads'])} x load lines for {loads} loads")
    if sorted(record["windows"]) != list(range(windows)):
        problems.append(f"{len(record['windows'])} read port lines for {windows} windows")
    return record, problems


# Print the read ports' busy share per row tile and the overlap of the x loads
def report_xload(label, record, doorbell):
    _, loads, windows, ports, last_beat = record["job"]
    print(f"throughput {label}:   read ports, busy share = beats / ({ports} ports x cycles); window 0 runs "
          f"from the job start to the first decoder tile, and row tile r from its first decoder tile:")
    print(f"throughput {label}:   {'window':>10} {'open':>6} {'cycles':>6} {'beats':>7} {'share':>6} "
          f"{'busiest':>7} {'x share':>7}")
    for window in range(windows):
        entry = record["windows"][window]
        close = record["windows"][window + 1]["open"] if window + 1 < windows else last_beat + 1
        cycles = max(close - entry["open"], 1)
        share = 100.0 * entry["beats"] / (ports * cycles)
        busiest = 100.0 * entry["busiest"] / cycles
        x_share = 100.0 * entry["x_beats"] / entry["beats"] if entry["beats"] else 0.0
        name = "start" if window == 0 else f"row {window - 1}"
        print(f"throughput {label}:   {name:>10} {since(entry['open'], doorbell):>6} {cycles:>6} "
              f"{entry['beats']:>7} {share:>5.1f}% {busiest:>6.1f}% {x_share:>6.1f}%")

    # Loads, with the cycles each spent outstanding beside the one before
    overlapped = sum(1 for entry in record["loads"].values() if entry["overlap"] > 0)
    print(f"throughput {label}:   {loads} x loads, {overlapped} requested before the previous one was done; "
          f"cycles from the doorbell:")
    print(f"throughput {label}:   {'load':>4} {'base':>6} {'offer':>6} {'taken':>6} {'write 1st':>9} "
          f"{'write last':>10} {'done':>6} {'length':>6} {'to write':>8} {'overlap':>7}")
    for load in range(loads):
        entry = record["loads"][load]
        length = entry["done"] - entry["req"] if entry["done"] >= 0 and entry["req"] >= 0 else -1
        first = entry["write_first"] - entry["req"] if entry["write_first"] >= 0 and entry["req"] >= 0 else -1
        print(f"throughput {label}:   {load:>4} {entry['base']:>6} {since(entry['offer'], doorbell):>6} "
              f"{since(entry['req'], doorbell):>6} "
              f"{since(entry['write_first'], doorbell):>9} {since(entry['write_last'], doorbell):>10} "
              f"{since(entry['done'], doorbell):>6} {length if length >= 0 else '-':>6} "
              f"{first if first >= 0 else '-':>8} {entry['overlap']:>7}")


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

    # Give a last cycle relative to the last nonzero, or a dash for an event that never happened
    def after_nnz(name):
        return since(events[name][1], nnz_last)

    after = {name: events[name][3] for name in events}
    print(f"throughput {label}:   end, last cycle after the last nonzero: product "
          f"{after_nnz('prod')}, row update {after_nnz('upd')}, combiner "
          f"{after_nnz('comb')}, y_old request {after_nnz('yold_req')}, writeback burst "
          f"{after_nnz('wb')}, write beat {after_nnz('wbd')}, write response "
          f"{after_nnz('b')}, record {after_nnz('rec')}, record response "
          f"{after_nnz('rec_b')}, interrupt {irq - nnz_last}")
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
    summary = []
    for label, fmt, name, path in throughput_runs(definitions, args.runs, "throughput"):
        if path is None:
            passed = False
            summary.append(f"{label}: FAIL, no log")
            continue
        target = definitions[name].get("target", TARGETS[fmt])
        print(f"throughput {label}: reading {path}", flush=True)
        record, problems = read_log(path)
        record["path"] = path
        record["shape"], shape_problems = read_shape(path)
        problems += shape_problems
        xload, xload_problems = read_xload(path)
        problems += xload_problems
        for problem in problems:
            print(f"throughput {label}: FAIL {problem}")
        if problems:
            passed = False
            summary.append(f"{label}: FAIL, {len(problems)} problems in the log")
            continue
        good = report(label, fmt, f"throughput {name}", target, record, known)
        passed = good and passed
        report_xload(label, xload, int(record["cycles"][0]))

        # Keep one line per run for the summary
        nnz, cycles, lanes = (int(value) for value in record["figure"][1:4])
        if cycles == 0 or lanes == 0:
            summary.append(f"{label}: FAIL, {cycles} cycles on {lanes} lanes")
            continue
        if meets(nnz, cycles, lanes, target):
            verdict = "met" if good else "met, FAIL in the cycle account"
        else:
            verdict = "MISS (known issue)" if f"throughput {name}" in known else "MISS"
        summary.append(f"{label}: {cycles} cycles, {percent_text(share_of_peak(nnz, cycles, lanes))} of peak, "
                       f"target {target:g}%: {verdict}; {shape_text(record['shape'])}")

    # Print every run once more, with its tile shape
    print("throughput: summary")
    for line in summary:
        print(f"throughput:   {line}")
    print("throughput: PASS" if passed else "throughput: FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
