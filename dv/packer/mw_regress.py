#!/usr/bin/env python3
# Random regression case generator

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mw_pack import pack_case  # noqa: E402
from mw_recipes import BUILDS, round_up  # noqa: E402

ST_PRIOR_WRITE_ERROR = 0x08

SHAPES = ["one_tile", "wide", "halves", "row_tiles", "narrow"]
ROW_CLASSES = {"zero": 6, "single": 8, "block": 10, "blocks": 8, "lanes": 2, "span": 2, "empty_run": 2,
               "singles": 2, "zeros": 1}
READ_TARGETS = ["descriptor", "lane_table", "tile_table", "value", "index", "structure", "x", "y"]
PLANTS = ["column_range", "tile_nnz", "rows_extra", "rows_missing", "length_over_width", "empty_run_zero",
          "continuation_row_format", "continuation_first"]
DESC_FIELDS = ["opcode", "lanes", "m_zero", "n_big", "h_not_32", "w_over_tile", "w_zero", "x_align",
               "tile_table_align", "y_high", "y_end", "lane_table_align", "lane_table_high"]
SCALARS = ["nan", "inf", "-inf", "-0", "0", "1e-310", "3e38"]

# Nonzero budget of one job, so that a seed simulates in seconds
NNZ_BUDGET = {"small": 2500, "large": 5000}

# Timeout draw: share of seeds, TIMEOUT register values and the reads that can be held
# TIMEOUT stays well above the longest wait of a job without a held read (400 cycles of latency per
# burst with backpressure, and write error responses held for 3,000 cycles).
TIMEOUT_SHARE = 0.25
TIMEOUT_RANGE = (6000, 12000)
TIMEOUT_STREAM = 0x7173
HOLD_TARGETS = ["tile_table", "x", "value", "index", "structure", "y"]

# Held transfers of the descriptor read and the write port, drawn in the seeds without a held data read
WATCH_STREAM = 0x7174
WATCH_TRANSFERS = ["descriptor_address", "descriptor_data", "record_address", "record_data", "record_response",
                   "y_response"]
WATCH_SLOW_SHARE = 0.25


def pick(rng, items, weights=None):
    if weights is None:
        return items[int(rng.integers(0, len(items)))]
    total = float(sum(weights))
    return items[int(rng.choice(len(items), p=[weight / total for weight in weights]))]


def draw_shape(rng, build):
    """Tile shape: M, N, H and W of one job."""
    tile = BUILDS[build]["tile_entries"]
    lanes = BUILDS[build]["lanes"]
    shape = pick(rng, SHAPES)
    if shape == "one_tile":
        n = int(rng.integers(8 * lanes + 40, min(tile, 3000) + 1))
        m = int(rng.integers(16, 500))
        h, w = round_up(m, 32), round_up(n, 32)
    elif shape == "wide":
        w = 32 * int(rng.integers(tile // 64 + 1, 3 * tile // 128 + 1))
        n = w + int(rng.integers(32, w))
        m = int(rng.integers(32, 300))
        h = round_up(m, 32)
    elif shape == "halves":
        w = 32 * int(rng.integers(2, 17))
        n = w * int(rng.integers(2, 6)) + int(rng.integers(1, w))
        h = 32 * int(rng.integers(2, 9))
        m = int(rng.integers(32, 3 * h))
    elif shape == "row_tiles":
        h = 32 * int(rng.integers(1, 5))
        m = h * int(rng.integers(2, 5)) + int(rng.integers(0, h))
        w = 32 * int(rng.integers(4, 40))
        n = w * int(rng.integers(1, 3)) - int(rng.integers(0, 32))
    else:
        h = 32 * int(rng.integers(1, 4))
        w = 32 * int(rng.integers(1, 5))
        m = h * int(rng.integers(2, 5)) - int(rng.integers(0, 16))
        n = w * int(rng.integers(2, 5)) - int(rng.integers(0, 16))
    return shape, m, n, h, w


def draw_rows(rng, m, n, w, build):
    """Runs of row classes that add up to M rows and stay near the nonzero budget."""
    lanes = BUILDS[build]["lanes"]
    classes = list(ROW_CLASSES)
    weights = [ROW_CLASSES[kind] for kind in classes]
    if min(w, n) < 8 * lanes + 25:
        weights[classes.index("lanes")] = 0
    tiles = (n + w - 1) // w
    budget = NNZ_BUDGET[build]
    cost = {"zero": 0, "single": 1, "block": 5, "blocks": 25, "lanes": 8 * lanes + 12, "span": tiles + 12,
            "empty_run": 0, "singles": 1, "zeros": 10}
    runs = []
    rows = 0
    spent = 0
    while rows < m:
        kind = pick(rng, classes, weights)
        if kind in ("empty_run", "singles"):
            count = int(rng.integers(5, 120))
        else:
            count = int(rng.integers(1, 12))
        count = min(count, m - rows)
        if spent + cost[kind] * count > budget and cost[kind] > 1:
            kind = pick(rng, ["zero", "single"])
        runs.append([kind, count])
        rows += count
        spent += cost[kind] * count
    return runs


def draw_error(rng, job, shape_info, fmt, build, previous_error):
    """One error for the job, or none, and where it meets the job."""
    m, n, h, w = shape_info
    row_tiles = (m + h - 1) // h
    column_tiles = (n + w - 1) // w
    tiles = row_tiles * column_tiles
    if rng.random() >= 0.45:
        return None
    kind = pick(rng, ["plant", "desc", "rresp", "bresp", "ecc"], [5, 2, 6, 3, 3])
    if kind == "ecc" and row_tiles != 1:
        kind = "rresp"
    if kind == "plant":
        plants = [plant for plant in PLANTS if not (plant == "continuation_row_format" and fmt == "block")]
        plant = {"kind": pick(rng, plants), "tile": int(rng.integers(0, tiles))}
        if plant["kind"] == "column_range":
            plant["at"] = pick(rng, ["width", "last", int(rng.integers(w, 0x10000))])
        if plant["kind"] == "tile_nnz":
            plant["lane"] = int(rng.integers(0, BUILDS[build]["lanes"]))
            plant["delta"] = pick(rng, [-2, -1, 1, 2])
        job["plant"] = plant
        return f"plant {plant['kind']} in tile {plant['tile']} of {tiles}"
    if kind == "desc":
        field = pick(rng, DESC_FIELDS)
        job["plant"] = {"kind": "desc", "field": field}
        return f"invalid descriptor ({field})"
    resp = pick(rng, [2, 3])
    if kind == "rresp":
        target = pick(rng, READ_TARGETS)
        if target == "y":
            job["beta"] = 0.5
        item = {"kind": "rresp", "target": target, "resp": resp}
        if target == "descriptor":
            item["element"] = int(rng.integers(1, 4))
        elif target in ("value", "index", "structure"):
            item["lane"] = int(rng.integers(0, BUILDS[build]["lanes"]))
            item["element"] = float(rng.random())
        else:
            item["element"] = pick(rng, [0, "last", float(rng.random())])
        job["inject"] = [item]

        # A descriptor or lane table read before the previous job fails is discarded and read again
        if target in ("descriptor", "lane_table") and previous_error:
            job["or_discarded"] = True
        return f"{'SLVERR' if resp == 2 else 'DECERR'} on a {target} read at {item['element']}"
    if kind == "bresp":
        element = pick(rng, [0, "middle", "last", float(rng.random())])
        job["inject"] = [{"kind": "bresp", "target": "y", "element": element, "resp": resp}]
        job["write_detail"] = True
        return f"{'SLVERR' if resp == 2 else 'DECERR'} on the y write at {element}"
    buffer = pick(rng, ["x", "y"])
    double = bool(rng.integers(0, 2))
    bit0 = int(rng.integers(0, 72))
    ecc = {"buffer": buffer, "double": double, "bit0": bit0, "bit1": (bit0 + int(rng.integers(1, 72))) % 72}
    if buffer == "x":
        ecc["pick"] = "one_read" if double or rng.random() < 0.5 else "read"
        if column_tiles > 1 and w <= BUILDS[build]["tile_entries"] // 2 and rng.random() < 0.5:
            ecc["load"] = 1
    else:
        ecc["pick"] = "two_tiles" if column_tiles > 1 else "one_tile"
    job["ecc"] = ecc
    return f"{'double' if double else 'single'}-bit {buffer} flip ({ecc['pick']}, bit {bit0})"


def draw_body(rng, fmt, build):
    """Matrix, scalars and flags of one job, with no error."""
    shape, m, n, h, w = draw_shape(rng, build)
    runs = draw_rows(rng, m, n, w, build)
    specials = pick(rng, [0.0, 0.0, 0.002, 0.01, 0.05])
    matrix = {"recipe": "mixed", "m": m, "n": n, "w": w, "rows": runs, "specials": specials,
              "x_specials": int(rng.integers(0, 4)) if specials else 0,
              "values": pick(rng, ["uniform", "uniform", "integer"])}
    job = {"matrix": matrix, "h": h, "w": w, "prec": pick(rng, ["b64", "b32"]), "fmt": fmt,
           "alpha": pick(rng, [1.0, -0.75, 2.5, pick(rng, SCALARS)], [4, 2, 2, 1]),
           "beta": pick(rng, [0.0, "-0", 0.5, -1.25, pick(rng, SCALARS)], [3, 1, 3, 2, 1]),
           "empty_runs": pick(rng, ["max", "none", "ones", "mixed"]),
           "fence": bool(rng.random() < 0.2), "irq": bool(rng.random() < 0.8)}
    if rng.random() < 0.3:
        job["order"] = "shuffled"
    if rng.random() < 0.1:
        job["reserved_bits"] = True
    classes = ", ".join(sorted({kind for kind, _ in runs}))
    summary = f"{shape} M {m} N {n} H {h} W {w}, {job['prec']}, rows {classes}"
    if specials:
        summary += f", specials {specials}"
    return job, shape, (m, n, h, w), summary


def draw_job(rng, fmt, build, previous_error):
    job, shape, shape_info, summary = draw_body(rng, fmt, build)
    error = draw_error(rng, job, shape_info, fmt, build, previous_error)
    return job, shape, summary, error


def draw_timeout(build, seed, fmt, jobs, notes):
    """Append a job whose read is held past TIMEOUT, and in half of those seeds a clean job after it."""
    # Draw from a generator of its own, so that every other draw of the seed stays as it was
    rng = np.random.default_rng([0x5EED, ["large", "small"].index(build), seed, TIMEOUT_STREAM])
    if rng.random() >= TIMEOUT_SHARE:
        draw_watch(build, seed, fmt, jobs, notes)
        return
    timeout = int(rng.integers(TIMEOUT_RANGE[0], TIMEOUT_RANGE[1] + 1))
    job, shape, _, summary = draw_body(rng, fmt, build)

    # Give the job nonzeros, so that every stream target is read
    runs = job["matrix"]["rows"]
    if all(kind in ("zero", "empty_run") for kind, _ in runs):
        runs[0][0] = "block"
    target = pick(rng, HOLD_TARGETS)
    hold = {"target": target, "element": pick(rng, [0, "last", float(rng.random())]), "timeout": timeout}
    if target in ("value", "index", "structure"):
        hold["lane"] = "busiest"
    if target == "y":
        job["beta"] = 0.5
    job["hold"] = hold

    # A FENCE keeps a write error of the job before from aborting this one with PRIOR_WRITE_ERROR
    if jobs and any(item["kind"] == "bresp" for item in jobs[-1].get("inject", [])):
        job["fence"] = True
    notes.append(f"job {len(jobs)}: {summary}; {target} read at {hold['element']} held past TIMEOUT {timeout}")
    jobs.append(job)

    if rng.random() < 0.5:
        job, shape, _, summary = draw_body(rng, fmt, build)
        notes.append(f"job {len(jobs)}: {summary}; no error, after the timeout")
        jobs.append(job)


def draw_watch(build, seed, fmt, jobs, notes):
    """Append a job with a descriptor read or a write held until the fatal stop or for half of TIMEOUT."""
    rng = np.random.default_rng([0x5EED, ["large", "small"].index(build), seed, WATCH_STREAM])
    if rng.random() >= TIMEOUT_SHARE:
        return
    timeout = int(rng.integers(TIMEOUT_RANGE[0], TIMEOUT_RANGE[1] + 1))
    job, shape, _, summary = draw_body(rng, fmt, build)
    transfer = pick(rng, WATCH_TRANSFERS)
    watch = {"transfer": transfer, "timeout": timeout}
    where = transfer.replace("_", " ")
    if transfer == "descriptor_data":
        watch["beat"] = int(rng.integers(0, 4))
        where += f" beat {watch['beat']}"
    if transfer == "y_response":
        watch["element"] = pick(rng, [0, "last", float(rng.random())])
        where += f" at {watch['element']}"
    slow = rng.random() < WATCH_SLOW_SHARE
    if slow:
        watch["release"] = timeout // 2
    job["watch"] = watch

    # A FENCE keeps a write error of the job before from aborting this one with PRIOR_WRITE_ERROR
    if jobs and any(item["kind"] == "bresp" for item in jobs[-1].get("inject", [])):
        job["fence"] = True

    # The job before may still run or wait for its record when the engine stops
    if jobs and not slow:
        jobs[-1]["or_no_record"] = True
    outcome = f"released after {timeout // 2} cycles" if slow else "held until the fatal stop"
    notes.append(f"job {len(jobs)}: {summary}; {where} {outcome}, TIMEOUT {timeout}")
    jobs.append(job)

    if rng.random() < 0.5:
        job, shape, _, summary = draw_body(rng, fmt, build)
        notes.append(f"job {len(jobs)}: {summary}; no error, " + ("after the slow transfer" if slow else
                                                                    "no record after the fatal stop"))
        jobs.append(job)


def draw_case(build, seed, timeout=True):
    """One random case: a few jobs of one format, with the harness settings drawn from the same seed."""
    rng = np.random.default_rng([0x5EED, ["large", "small"].index(build), seed])
    fmt = pick(rng, ["row", "block"])
    job_count = int(rng.integers(2, 5))
    jobs = []
    notes = []
    sleep = rng.random() < 0.5
    previous_error = False
    for index in range(job_count):
        job, shape, summary, error = draw_job(rng, fmt, build, previous_error)
        if shape == "narrow":
            sleep = True

        # A write error on the last burst may abort the next job with PRIOR_WRITE_ERROR
        if index > 0 and jobs[-1].get("inject", [{}])[0].get("element") == "last" and \
                jobs[-1]["inject"][0]["kind"] == "bresp" and error is None:
            job["expect_status"] = ST_PRIOR_WRITE_ERROR
            job["or_discarded"] = True
            error = "after a write error on the last y burst of the job before"
        jobs.append(job)
        notes.append(f"job {index}: {summary}; " + (error or "no error"))
        previous_error = error is not None
    definition = {"build": build, "seed": seed, "tags": ["regress"] + (["block"] if fmt == "block" else []),
                  "cring_size": int(rng.integers(2, 9)), "jobs": jobs}
    plusargs = ["+latency=random", f"+bp={int(rng.random() < 0.8)}", f"+seed={seed}", "+bound=1",
                f"+sleep={int(sleep)}"]
    if any(job.get("expect_status") == ST_PRIOR_WRITE_ERROR for job in jobs):
        plusargs.append("+bresp_hold=3000")
    if timeout:
        draw_timeout(build, seed, fmt, jobs, notes)
    definition["plusargs"] = plusargs
    return definition, notes


def case_name(build, seed):
    return f"{build}_regress_{seed}"


def pack_seed(build, seed, out_dir, timeout=True):
    """Draw and pack one seed, drawing the error again when it does not fit the dealt streams."""
    definition, notes = draw_case(build, seed, timeout)
    name = case_name(build, seed)
    for attempt in range(8):
        try:
            pack_case(name, definition, out_dir)
            with open(out_dir / f"{name}.definition.json", "w") as handle:
                json.dump({"definition": definition, "notes": notes}, handle, indent=1)
            for note in notes:
                print(f"[regress] {name}: {note}", flush=True)
            return definition, notes
        except ValueError as error:
            print(f"[regress] {name}: redrawing after the packer refused the draw ({error})", flush=True)
            definition, notes = draw_case(build, seed * 1000 + attempt + 1, timeout)
            definition["seed"] = seed
    raise SystemExit(f"{name}: no packable draw")


def main():
    parser = argparse.ArgumentParser(description="Draw and pack random regression cases")
    parser.add_argument("build", choices=["large", "small"])
    parser.add_argument("seeds", nargs="+", type=int)
    parser.add_argument("--out", type=Path, default=Path("build/regress/cases"))
    parser.add_argument("--print", action="store_true", help="print the drawn definitions instead of packing")
    parser.add_argument("--no-timeout", action="store_true",
                        help="leave out the job with a read or another transfer held past TIMEOUT")
    args = parser.parse_args()
    for seed in args.seeds:
        if args.print:
            definition, notes = draw_case(args.build, seed, not args.no_timeout)
            print(json.dumps({case_name(args.build, seed): definition}, indent=1))
            for note in notes:
                print(f"# {note}")
            continue
        pack_seed(args.build, seed, args.out, not args.no_timeout)


if __name__ == "__main__":
    main()
