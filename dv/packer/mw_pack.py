#!/usr/bin/env python3
# Mweru-SpMV test case packer

import argparse
import json
import struct
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mw_cases import load_cases  # noqa: E402
from mw_recipes import BUILDS, FLOAT_TYPES, build_matrix, draw_values, round_up, scalar  # noqa: E402


ST_OK = 0x00
ST_DESC_INVALID = 0x01
ST_READ_ERROR = 0x02
ST_WRITE_ERROR = 0x03
ST_COLUMN_RANGE = 0x04
ST_LENGTH_MISMATCH = 0x05
ST_ECC_ERROR = 0x06
ST_TIMEOUT = 0x07
# Status of a job that gets no record, because a fatal stop ends the case first
NO_RECORD = 0xFF

BEAT = 32

# Memory formats, compared with the register header by make model-check
OPCODE_SPMV = 0x01
DESC_PREC_B32 = 1 << 8
DESC_FMT_BLOCK = 1 << 9
DESC_FENCE = 1 << 10
DESC_IRQ = 1 << 11
DESC_LANES_SHIFT = 16
DESC_LANES_MASK = 0xFF << DESC_LANES_SHIFT

DESC_BYTES = 128
RECORD_BYTES = 32
DESC_CTRL = 0x00
DESC_TAG = 0x04
DESC_M = 0x08
DESC_N = 0x0C
DESC_H = 0x10
DESC_W = 0x14
DESC_ALPHA = 0x20
DESC_BETA = 0x28
DESC_X_ADDR = 0x30
DESC_Y_ADDR = 0x38
DESC_LANE_TABLE = 0x40
DESC_TILE_TABLE = 0x48

LANE_ENTRY_BYTES = 32
LT_VALUES = 0x00
LT_INDICES = 0x08
LT_STRUCTURE = 0x10

TT_WORD_BYTES = 8
TT_NNZ_MASK = 0xFFFFFFFF
TT_ENTRIES_SHIFT = 32

SE_CONT = 0x8000
SE_EMPTY = 0xC000
SE_LENGTH_MASK = 0x7FFF
RUN_MAX = 16383
BLOCK = 8

INJ_BIT0_SHIFT = 8
INJ_BIT1_SHIFT = 16
ECC_DETAIL_Y = 1 << 16

PLANT_STATUS = {
    "column_range": ST_COLUMN_RANGE,
    "tile_nnz": ST_LENGTH_MISMATCH,
    "rows_extra": ST_LENGTH_MISMATCH,
    "rows_missing": ST_LENGTH_MISMATCH,
    "length_over_width": ST_LENGTH_MISMATCH,
    "empty_run_zero": ST_LENGTH_MISMATCH,
    "continuation_row_format": ST_LENGTH_MISMATCH,
    "continuation_first": ST_LENGTH_MISMATCH,
    "continuation_pair": ST_LENGTH_MISMATCH,
    "continuation_zero": ST_LENGTH_MISMATCH,
    "desc": ST_DESC_INVALID,
}


# Tile cutting

def row_tile_pieces(matrix, row_start, row_end, width, tiles_across, shuffle_rng):
    """For every row of the row tile, its nonzeros per column tile in stream order."""
    pieces = []
    for row in range(row_start, row_end):
        begin, end = matrix.indptr[row], matrix.indptr[row + 1]
        columns = matrix.indices[begin:end].astype(np.int64)
        values = matrix.data[begin:end]
        if shuffle_rng is not None and len(columns) > 1:
            order = shuffle_rng.permutation(len(columns))
            columns = columns[order]
            values = values[order]
        tile_of = columns // width
        order = np.argsort(tile_of, kind="stable")
        columns = columns[order]
        values = values[order]
        bounds = np.searchsorted(tile_of[order], np.arange(tiles_across + 1))
        per_tile = []
        for column_tile in range(tiles_across):
            first, last = bounds[column_tile], bounds[column_tile + 1]
            per_tile.append((columns[first:last] - column_tile * width, values[first:last]))
        pieces.append(per_tile)
    return pieces


def tile_entries(pieces, column_tile, fmt):
    """Structure entries of one tile in row order, as (word, indices, values)."""
    entries = []
    for per_tile in pieces:
        indices, values = per_tile[column_tile]
        count = len(indices)
        if fmt == "row" or count == 0:
            entries.append((count, indices, values))
            continue
        for first in range(0, count, BLOCK):
            last = min(count, first + BLOCK)
            word = (last - first) | (SE_CONT if first else 0)
            entries.append((word, indices[first:last], values[first:last]))
    return entries


def is_zero_length(entry):
    return entry[0] == 0


def merge_empty(entries, policy, rng):
    """Write consecutive zero-length entries as empty runs according to the policy."""
    if policy == "none":
        return entries
    merged = []
    position = 0
    while position < len(entries):
        if not is_zero_length(entries[position]):
            merged.append(entries[position])
            position += 1
            continue
        end = position
        while end < len(entries) and is_zero_length(entries[end]):
            end += 1
        remaining = end - position
        while remaining:
            if policy == "max":
                take, as_run = min(remaining, RUN_MAX), True
            elif policy == "ones":
                take, as_run = 1, True
            else:
                take = int(rng.integers(1, min(remaining, RUN_MAX) + 1))
                as_run = bool(rng.integers(0, 4))
            if as_run:
                merged.append((SE_EMPTY | take, None, None))
            else:
                merged.extend(entries[position:position + take])
            position += take
            remaining -= take
        position = end
    return merged


def is_run(word):
    return word & SE_EMPTY == SE_EMPTY


def entry_length(word):
    if is_run(word):
        return 0
    return word & SE_LENGTH_MASK


def tt_word(nonzeros, entries):
    return nonzeros | (entries << TT_ENTRIES_SHIFT)


def dealt_lanes(entries, lanes):
    """Lane of every entry under the dealing rule, in global order."""
    finish = [0] * lanes
    order = range(lanes)
    chosen = []
    for entry in entries:
        lane = min(order, key=finish.__getitem__)
        chosen.append(lane)
        finish[lane] += entry_length(entry[0])
    return chosen


def deal(entries, lanes):
    dealt = [[] for _ in range(lanes)]
    for entry, lane in zip(entries, dealt_lanes(entries, lanes)):
        dealt[lane].append(entry)
    return dealt


# Replay with two finish times per cycle

DOUBLE_STEP_EVENTS = ("double", "serves", "swaps", "continuations", "marks", "zero_phase1", "leaves", "tile_ends")


def double_step_events(entries, lanes, events):
    """Count what a replay serving finish times t and t+1 in one cycle would meet in one tile.

    A cycle serves time t and also t+1 when some lane is due at t+1 and no lane due at t
    takes a LENGTH of 1 (it would be due again at t+1). The counts show which of the cases
    of the double step a tile exercises: a phase-1 lane numbered below a phase-0 lane, a
    phase-1 continuation, a phase-1 nonzero row below a phase-0 lane (the marks), zero-length
    or empty-run entries in phase 1, lanes leaving and the tile end inside a double step.
    """
    finish = [0] * lanes
    served = {}
    last = [None] * lanes
    for position, entry in enumerate(entries):
        lane = min(range(lanes), key=finish.__getitem__)
        served.setdefault(finish[lane], {}).setdefault(lane, []).append(entry[0])
        last[lane] = finish[lane]
        finish[lane] += entry_length(entry[0])
    if not served:
        return
    times = sorted(served)
    end = max(times)
    leaving = {}
    for lane, time in enumerate(last):
        if time is not None:
            leaving.setdefault(time, set()).add(lane)
    index = 0
    while index < len(times):
        time = times[index]
        events["serves"] += 1
        phase0 = served[time]
        phase1 = served.get(time + 1, {})
        takes_one = any(entry_length(word) == 1 for words in phase0.values() for word in words)
        if not phase1 or takes_one:
            index += 1
            continue
        events["double"] += 1
        top0 = max(phase0)
        nonzero0 = [lane for lane, words in phase0.items() if any(entry_length(word) for word in words)]
        for lane, words in phase1.items():
            if lane < top0:
                events["swaps"] += 1
            if any(word & SE_CONT and not is_run(word) for word in words):
                events["continuations"] += 1
            if nonzero0 and lane < max(nonzero0) and any(entry_length(word) for word in words):
                events["marks"] += 1
            if any(entry_length(word) == 0 for word in words):
                events["zero_phase1"] += 1
        events["leaves"] += len(leaving.get(time, ())) + len(leaving.get(time + 1, ()))
        if end in (time, time + 1):
            events["tile_ends"] += 1
        index += 2 if index + 1 < len(times) and times[index + 1] == time + 1 else 1


# Planted structure errors

NONZERO_PLANTS = ("column_range", "length_over_width", "continuation_row_format", "continuation_first",
                  "continuation_zero")


def plant_entries(entries, plant, tile, width, tile_width, fmt, value_dtype, lanes):
    """Plant one error in a tile's entries. Returns the entries and the lane of a planted column index."""
    kind = plant["kind"]
    entries = list(entries)
    with_values = [position for position, entry in enumerate(entries) if entry[1] is not None and len(entry[1])]

    # Refuse a nonzero plant in a tile without nonzeros
    if kind in NONZERO_PLANTS and not with_values:
        raise ValueError(f"plant {kind} needs a nonzero in tile {tile}, which has none")

    planted_lane = None
    if kind == "column_range":
        lane_of = dealt_lanes(entries, lanes)
        if "lane" in plant:
            # Count the lane's nonzeros in its own stream order
            lane = plant["lane"]
            nonzero = plant.get("nonzero", 0)
            choices = [(position, offset) for position in with_values if lane_of[position] == lane
                       for offset in range(len(entries[position][1]))]
            if not 0 <= nonzero < len(choices):
                raise ValueError(f"plant column_range needs nonzero {nonzero} of lane {lane} in tile {tile}, "
                                 f"which has {len(choices)}")
            position, offset = choices[nonzero]
        else:
            position = with_values[len(with_values) // 2]
            offset = len(entries[position][1]) // 2
        word, indices, values = entries[position]
        indices = indices.copy()
        at = plant.get("at", "width")
        bad = {"width": width, "last": 0xFFFF}.get(at, at)
        if not width <= bad <= 0xFFFF:
            raise ValueError(f"plant column_range index {bad} is not at or beyond the tile width {width}")
        indices[offset] = bad
        entries[position] = (word, indices, values)
        planted_lane = lane_of[position]
        print(f"[pack]   column index {bad} on lane {planted_lane}, tile {tile}, entry {position} of the tile",
              flush=True)
    elif kind == "length_over_width":
        position = with_values[0]
        word, indices, values = entries[position]
        limit = tile_width if fmt == "row" else BLOCK
        extra = limit + 1 - len(indices)
        indices = np.concatenate([indices, np.zeros(extra, dtype=indices.dtype)])
        values = np.concatenate([values, np.full(extra, 0.5, dtype=values.dtype)])
        entries[position] = ((word & SE_CONT) | (limit + 1), indices, values)
    elif kind == "rows_extra":
        entries.append((0, np.zeros(0, dtype=np.int64), np.zeros(0, dtype=value_dtype)))
    elif kind == "rows_missing":
        while entries and entries[-1][0] & SE_CONT and not is_run(entries[-1][0]):
            entries.pop()
        entries.pop()
    elif kind == "empty_run_zero":
        entries.insert(0, (SE_EMPTY, None, None))
    elif kind == "continuation_row_format":
        position = with_values[0]
        word, indices, values = entries[position]
        entries.insert(position + 1, (SE_CONT | 1, indices[:1].copy(), values[:1].copy()))
    elif kind == "continuation_first":
        word, indices, values = entries[with_values[0]]
        entries.insert(0, (SE_CONT | 1, indices[:1].copy(), values[:1].copy()))
    elif kind == "continuation_zero":
        # Follow a row start shorter than a block, so that only the LENGTH breaks the continuation rule
        if fmt != "block":
            raise ValueError("plant continuation_zero needs a block-format job")
        starts = [position for position in with_values
                  if not entries[position][0] & SE_CONT and len(entries[position][1]) < BLOCK]
        if not starts:
            raise ValueError(f"plant continuation_zero needs a row start of fewer than {BLOCK} nonzeros "
                             f"in tile {tile}")
        position = starts[len(starts) // 2]
        word, indices, values = entries[position]
        entries.insert(position + 1, (SE_CONT, indices[:0].copy(), values[:0].copy()))
    return entries, planted_lane


def plant_continuation_pair(entries, lanes):
    """Break the continuation rule twice in one double step, phase 1 on a lower lane than phase 0.

    Two row starts shorter than a block, each after an entry that is not a full block, become
    continuations. Their LENGTHs stay, so the dealing is unchanged. The first in global order
    is served at finish time t on lane a, the second at t+1 on a lane below a, and no lane
    takes a LENGTH of 1 at t. Returns the entries and lane a, which the record must name.
    """
    finish = [0] * lanes
    timed = []
    for entry in entries:
        lane = min(range(lanes), key=finish.__getitem__)
        timed.append((lane, finish[lane]))
        finish[lane] += entry_length(entry[0])
    ones_at = {time for (lane, time), entry in zip(timed, entries) if entry_length(entry[0]) == 1}

    def breakable(position):
        word = entries[position][0]
        before = entries[position - 1][0] if position else None
        return (not word & SE_CONT and 0 < word < BLOCK and before is not None
                and entry_length(before) != BLOCK)

    for first in range(len(entries)):
        lane, time = timed[first]
        if time in ones_at or not breakable(first):
            continue
        for second in range(first + 1, len(entries)):
            other, later = timed[second]
            if later > time + 1:
                break
            if later == time + 1 and other < lane and breakable(second) and second - 1 != first:
                entries = list(entries)
                for position in (first, second):
                    word, indices, values = entries[position]
                    entries[position] = (word | SE_CONT, indices, values)
                return entries, lane
    raise ValueError("no pair of row starts fits a double step in this tile")


# Memory image

# Raise layout faults as RuntimeError, because the regression draws again after a ValueError
class Image:
    def __init__(self):
        self.regions = []

    def put(self, address, data, label):
        if address % BEAT:
            raise RuntimeError(f"{label} at 0x{address:x} is not 32-byte aligned")
        self.regions.append((address, bytes(data), label))

    def check_overlap(self):
        ordered = sorted(self.regions)
        for (first, data, label), (second, _, other) in zip(ordered, ordered[1:]):
            if first + len(data) > second:
                raise RuntimeError(f"{label} overlaps {other}")

    def write(self, path):
        self.check_overlap()
        with open(path, "w") as handle:
            handle.write("# Mweru-SpMV memory image\n")
            for address, data, label in sorted(self.regions):
                handle.write(f"# {label}\n@{address:x}\n")
                text = data.hex().upper()
                for offset in range(0, len(text), 2 * BEAT):
                    handle.write(text[offset:offset + 2 * BEAT] + "\n")


class Allocator:
    def __init__(self, base, rng):
        self.cursor = base
        self.rng = rng

    def take(self, size):
        # Vary the offset inside a 256-byte window so that bursts split differently
        start = round_up(self.cursor + 256, 256) + BEAT * int(self.rng.integers(0, 8))
        self.cursor = start + max(size, 1)
        return start


def element_bytes(prec):
    return 8 if prec == "b64" else 4


def scalar_bytes(value, prec):
    if prec == "b64":
        return np.array([value], dtype=np.float64).tobytes()
    return np.array([value], dtype=np.float32).tobytes() + bytes(4)


# Job packing

def beats_of(address, size):
    if size <= 0:
        return 0
    return (address + size - 1) // BEAT - address // BEAT + 1


def job_beats(lanes, stream_addr, lane_table_addr, tile_table_addr, tile_count, x_addr, y_addr,
              size, m, n, h, w, beta):
    """Beats a job moves over the bus: descriptor, tables, streams, x per row tile, y_old, y and record."""
    beats = DESC_BYTES // BEAT + beats_of(lane_table_addr, LANE_ENTRY_BYTES * lanes)
    beats += beats_of(tile_table_addr, 8 * lanes * tile_count)
    for lane in range(lanes):
        for kind, count in zip(("value", "index", "structure"), stream_addr[lane]["counts"]):
            beats += beats_of(stream_addr[lane][kind], count * (size if kind == "value" else 2))
    for row_start in range(0, m, h):
        rows = min(m, row_start + h) - row_start
        for column_start in range(0, n, w):
            beats += beats_of(x_addr + size * column_start, size * (min(n, column_start + w) - column_start))
        y_beats = beats_of(y_addr + size * row_start, size * rows)
        beats += y_beats * (2 if beta != 0 else 1)
    return beats + 1


def pack_job(job, job_index, image, allocator, build, rng_seed, desc_addr=None):
    lanes = BUILDS[build]["lanes"]
    tile_limit = BUILDS[build]["tile_entries"]
    prec = job.get("prec", "b64")
    fmt = job.get("fmt", "row")
    dtype = FLOAT_TYPES[prec]
    rng = np.random.default_rng([rng_seed, job_index])

    # Build A, x and y0
    matrix, x_given, shape = build_matrix(rng, job["matrix"], prec, build)
    m, n = matrix.shape
    h = job.get("h", shape.get("h", min(tile_limit, round_up(m, 32))))
    w = job.get("w", shape.get("w", min(tile_limit, round_up(n, 32))))
    x = x_given if x_given is not None else draw_values(rng, n, job.get("values", "uniform"), prec)
    y0_kind = job.get("y0", "uniform")
    if y0_kind == "nan":
        y0 = np.full(m, np.nan, dtype=dtype)
    elif y0_kind == "big":
        y0 = np.full(m, np.finfo(dtype).max * 0.75, dtype=dtype)
    elif y0_kind == "positive":
        y0 = rng.uniform(0.5, 1.0, size=m).astype(dtype)
    elif y0_kind == "tiny":
        exponents = rng.integers(-24, 25, size=m) + int(np.log2(np.finfo(dtype).tiny))
        y0 = (rng.uniform(-1.0, 1.0, size=m) * np.exp2(exponents.astype(np.float64))).astype(dtype)
    else:
        y0 = draw_values(rng, m, job.get("values", "uniform"), prec)
    alpha = scalar(job.get("alpha", 1.0), prec)
    beta = scalar(job.get("beta", 0.0), prec)

    # Cut tiles and deal their entries
    plant = job.get("plant")
    row_tiles = (m + h - 1) // h
    column_tiles = (n + w - 1) // w
    tile_count = row_tiles * column_tiles
    plant_tile = None
    if plant and plant["kind"] != "desc":
        plant_tile = plant.get("tile", tile_count - 1)
        if plant_tile < 0:
            plant_tile += tile_count
    expect_unit = None
    planted_lane = None
    shuffle_rng = rng if job.get("order") == "shuffled" else None
    policy = job.get("empty_runs", "max")
    lane_words = [[] for _ in range(lanes)]
    lane_indices = [[] for _ in range(lanes)]
    lane_values = [[] for _ in range(lanes)]
    tile_table = np.zeros((tile_count, lanes), dtype=np.uint64)
    lane_nnz = [0] * lanes
    column_readers = []
    events = dict.fromkeys(DOUBLE_STEP_EVENTS, 0)
    tile = 0
    for row_tile in range(row_tiles):
        row_start = row_tile * h
        row_end = min(m, row_start + h)
        pieces = row_tile_pieces(matrix, row_start, row_end, w, column_tiles, shuffle_rng)
        for column_tile in range(column_tiles):
            width = min(n, (column_tile + 1) * w) - column_tile * w
            entries = merge_empty(tile_entries(pieces, column_tile, fmt), policy, rng)
            if tile == plant_tile and plant["kind"] == "continuation_pair":
                entries, expect_unit = plant_continuation_pair(entries, lanes)
            elif tile == plant_tile and plant["kind"] != "tile_nnz":
                entries, planted_lane = plant_entries(entries, plant, tile, width, w, fmt, dtype, lanes)
            dealt = deal(entries, lanes)
            double_step_events(entries, lanes, events)
            readers = {}
            for lane in range(lanes):
                nonzeros = 0
                for word, indices, values in dealt[lane]:
                    lane_words[lane].append(word)
                    if indices is not None and len(indices):
                        lane_indices[lane].append(indices)
                        lane_values[lane].append(values)
                        nonzeros += len(indices)
                        for column in indices.tolist():
                            readers.setdefault(column, []).append(lane)
                tile_table[tile, lane] = tt_word(nonzeros, len(dealt[lane]))
                lane_nnz[lane] += nonzeros
            column_readers.append(readers)
            if tile == plant_tile and plant["kind"] == "tile_nnz":
                lane = plant.get("lane", 0)
                delta = plant.get("delta", 1)
                word = int(tile_table[tile, lane])
                count = (word & TT_NNZ_MASK) + delta
                if count < 0:
                    raise ValueError(f"lane {lane} has {word & TT_NNZ_MASK} nonzeros in tile {tile}, "
                                     f"too few for a change of {delta}")
                tile_table[tile, lane] = (word & ~TT_NNZ_MASK) | count
            tile += 1

    # Report the cases of a replay that serves two finish times per cycle
    if job.get("report_double_steps"):
        print(f"[pack]   double steps {events['double']} of {events['serves']} serve cycles: "
              f"phase-1 lane below a phase-0 lane {events['swaps']}, phase-1 continuations "
              f"{events['continuations']}, phase-1 rows on a lane below a phase-0 row {events['marks']}, "
              f"zero-length in phase 1 {events['zero_phase1']}, lanes leaving {events['leaves']}, "
              f"tile ends {events['tile_ends']}", flush=True)

    # Place the tables and streams
    size = element_bytes(prec)
    lane_table_addr = allocator.take(LANE_ENTRY_BYTES * lanes)
    tile_table_addr = allocator.take(TT_WORD_BYTES * lanes * tile_count)
    lane_table = bytearray(LANE_ENTRY_BYTES * lanes)
    stream_addr = {}
    for lane in range(lanes):
        words = np.array(lane_words[lane], dtype=np.uint16)
        indices = (np.concatenate(lane_indices[lane]) if lane_indices[lane] else np.zeros(0)).astype(np.uint16)
        values = (np.concatenate(lane_values[lane]) if lane_values[lane] else np.zeros(0)).astype(dtype)
        value_addr = allocator.take(values.nbytes)
        index_addr = allocator.take(indices.nbytes)
        structure_addr = allocator.take(words.nbytes)
        stream_addr[lane] = {"value": value_addr, "index": index_addr, "structure": structure_addr,
                             "counts": (len(values), len(indices), len(words))}
        image.put(value_addr, values.tobytes(), f"job {job_index} lane {lane} values")
        image.put(index_addr, indices.tobytes(), f"job {job_index} lane {lane} indices")
        image.put(structure_addr, words.tobytes(), f"job {job_index} lane {lane} structure")
        entry = LANE_ENTRY_BYTES * lane
        struct.pack_into("<Q", lane_table, entry + LT_VALUES, value_addr)
        struct.pack_into("<Q", lane_table, entry + LT_INDICES, index_addr)
        struct.pack_into("<Q", lane_table, entry + LT_STRUCTURE, structure_addr)
    x_addr = allocator.take(size * n)
    y_addr = allocator.take(size * m)
    image.put(lane_table_addr, lane_table, f"job {job_index} lane table")
    image.put(tile_table_addr, tile_table.astype("<u8").tobytes(), f"job {job_index} tile table")
    image.put(x_addr, np.asarray(x, dtype=dtype).tobytes(), f"job {job_index} x")
    image.put(y_addr, np.asarray(y0, dtype=dtype).tobytes(), f"job {job_index} y")

    # Descriptor fields
    fields = {
        "opcode": OPCODE_SPMV, "lanes": lanes, "m": m, "n": n, "h": h, "w": w,
        "x_addr": x_addr, "y_addr": y_addr, "lane_table": lane_table_addr, "tile_table": tile_table_addr,
    }
    if plant and plant["kind"] == "desc":
        corrupt_descriptor(fields, plant, lane_table, lane_table_addr, image, job_index)
    control = (fields["opcode"] | (DESC_PREC_B32 if prec == "b32" else 0) | (DESC_FMT_BLOCK if fmt == "block" else 0)
               | (DESC_FENCE if job.get("fence", False) else 0) | (DESC_IRQ if job.get("irq", True) else 0)
               | ((fields["lanes"] << DESC_LANES_SHIFT) & DESC_LANES_MASK))
    reserved = job.get("reserved_bits", False)
    if reserved:
        control |= 0xFF00F000
    tag = job.get("tag", 0x5A000000 | (job_index << 8) | (rng_seed & 0xFF))
    descriptor = bytearray(DESC_BYTES)
    for offset, value in ((DESC_CTRL, control), (DESC_TAG, tag), (DESC_M, fields["m"]), (DESC_N, fields["n"]),
                          (DESC_H, fields["h"]), (DESC_W, fields["w"])):
        struct.pack_into("<I", descriptor, offset, value)
    descriptor[DESC_ALPHA:DESC_ALPHA + 8] = scalar_bytes(alpha, prec)
    descriptor[DESC_BETA:DESC_BETA + 8] = scalar_bytes(beta, prec)
    for offset, value in ((DESC_X_ADDR, fields["x_addr"]), (DESC_Y_ADDR, fields["y_addr"]),
                          (DESC_LANE_TABLE, fields["lane_table"]), (DESC_TILE_TABLE, fields["tile_table"])):
        struct.pack_into("<Q", descriptor, offset, value)
    if reserved:
        descriptor[0x18:0x20] = bytes(range(0xA0, 0xA8))
        descriptor[0x50:0x80] = bytes((0x3C + offset) & 0xFF for offset in range(48))

    # Expected status and injected responses
    if "expect_status" in job:
        expect = job["expect_status"]
    elif plant:
        expect = PLANT_STATUS[plant["kind"]]
    else:
        expect = ST_OK
    regions = {"lane_table": lane_table_addr, "tile_table": tile_table_addr,
               "x": x_addr, "y": y_addr, "descriptor": desc_addr}
    inject = []
    for item in job.get("inject", []):
        address = inject_address(item, regions, stream_addr, lanes, size, m, n, tile_count)
        resp = 0 if item["kind"] == "rlast" else item.get("resp", 2)
        inject.append({"kind": item["kind"], "addr": address, "resp": resp})
        if "expect_status" not in job and not plant:
            expect = ST_WRITE_ERROR if item["kind"] == "bresp" else ST_READ_ERROR

    setup = {"tag": tag, "prec": prec, "fmt": fmt, "m": m, "y_addr": y_addr,
             "expect_status": expect, "inject": inject, "n": n, "h": h, "w": w,
             "nnz": int(matrix.nnz), "tiles": tile_count, "lane_nnz": lane_nnz,
             "beats": job_beats(lanes, stream_addr, lane_table_addr, tile_table_addr, tile_count, x_addr, y_addr,
                                size, m, n, h, w, beta)}
    if expect_unit is not None:
        setup["expect_unit"] = expect_unit
    # The model sees a planted error but no injected response or held transfer
    if plant:
        setup["model_status"] = PLANT_STATUS[plant["kind"]]
    if job.get("or_discarded"):
        setup["or_discarded"] = True
    if job.get("write_detail"):
        setup["write_detail"] = True
    if "ecc" in job:
        ecc = resolve_ecc(job["ecc"], matrix, h, w, tile_limit, column_readers)
        setup["ecc"] = ecc
        if ecc["uncorrectable"] and "expect_status" not in job:
            setup["expect_status"] = ST_ECC_ERROR
            setup["expect_detail"] = ecc["detail"]
    if "hold" in job:
        setup["hold"] = hold_read(job["hold"], regions, stream_addr, lanes, size, m, n, tile_count)
        setup["expect_status"] = job.get("expect_status", ST_TIMEOUT)
        setup["expect_detail"] = 0
        setup["expect_unit"] = 0
    if job.get("or_no_record"):
        setup["or_no_record"] = True
    if "watch" in job and job["watch"]["transfer"] in ("y_response", "y_address"):
        item = {"kind": "bresp", "target": "y", "element": job["watch"].get("element", 0)}
        setup["watch_addr"] = inject_address(item, regions, stream_addr, lanes, size, m, n, tile_count)
    if "slow_lane" in job:
        slow = job["slow_lane"]
        lane = slow["lane"]
        base = stream_addr[lane]["value"]
        setup["slow_reads"] = [{"addr": base, "bytes": stream_addr[lane]["index"] - base,
                                "extra": slow.get("extra", 4000)}]

    # A column index error names its lane and its tile in walk order
    if planted_lane is not None and setup["expect_status"] == ST_COLUMN_RANGE:
        setup["expect_unit"] = planted_lane
        setup["expect_detail"] = plant_tile

    arrays = {"data": matrix.data, "indices": matrix.indices, "indptr": matrix.indptr,
              "shape": np.array(matrix.shape), "x": np.asarray(x, dtype=dtype),
              "y0": np.asarray(y0, dtype=dtype), "alpha": np.array(alpha, dtype=dtype),
              "beta": np.array(beta, dtype=dtype)}
    return descriptor, setup, arrays


# SECDED injection

ECC_INJECT_BIT = {("x", False): 0, ("x", True): 1, ("y", False): 2, ("y", True): 3}


def resolve_ecc(spec, matrix, h, w, tile_limit, column_readers):
    """Pick the buffer entry to corrupt and predict what the engine must report."""
    m, n = matrix.shape
    if m > h:
        raise ValueError("SECDED injection needs a job of one row tile")
    buffer = spec["buffer"]
    double = bool(spec.get("double", False))
    bit0 = spec.get("bit0", 3)
    bit1 = spec.get("bit1", bit0 + 1 if bit0 < 71 else 0)
    column_tiles = (n + w - 1) // w
    pick = spec.get("pick")

    if buffer == "x":
        # Load k is column tile k, placed in a buffer half when the job has halves
        load = spec.get("load", 0)
        halves = column_tiles > 1 and w <= tile_limit // 2
        base = (load % 2) * (tile_limit // 2) if halves else 0
        if not halves and load != 0:
            raise ValueError("without buffer halves only the first x load is the next write of an entry")
        if halves and load > 1:
            raise ValueError("an earlier load of the same half writes the entry first")
        readers = column_readers[load]
        if pick == "one_read":
            wanted = spec.get("lane")
            choices = sorted(column for column, lanes in readers.items()
                             if len(lanes) == 1 and (wanted is None or lanes[0] == wanted))
        else:
            choices = sorted(readers, key=lambda column: (-len(set(readers[column])), column))
        if not choices:
            raise ValueError(f"no x column of load {load} fits pick {pick}")
        column = choices[0]
        entry = base + column
        reads = len(readers[column])
        described = f"column {load * w + column}, read {reads} times by lanes {sorted(set(readers[column]))}"
    else:
        counts = []
        for row in range(m):
            columns = matrix.indices[matrix.indptr[row]:matrix.indptr[row + 1]]
            counts.append(np.bincount(columns // w, minlength=column_tiles))
        if pick == "two_tiles":
            choices = [row for row in range(m) if (counts[row] > 0).sum() >= 2 and counts[row].max() <= 8]
        else:
            if column_tiles != 1:
                raise ValueError("pick one_tile needs a job of one column tile")
            choices = [row for row in range(m) if 1 <= counts[row].sum() <= 8]
        if not choices:
            raise ValueError(f"no y row fits pick {pick}")
        entry = choices[spec.get("index", 0)]
        reads = 1
        described = f"row {entry}, nonzeros per column tile {counts[entry].tolist()}"

    # Every corrupted read counts once, except that requests of one replica in one cycle share a read
    corrected = [0, 0] if double else [1, reads]
    inject = ((1 << ECC_INJECT_BIT[(buffer, double)]) | (bit0 << INJ_BIT0_SHIFT)
              | ((bit1 if double else 0) << INJ_BIT1_SHIFT))
    detail = entry | (ECC_DETAIL_Y if buffer == "y" else 0)
    print(f"[pack]   {'double' if double else 'single'}-bit {buffer} error in entry {entry} ({described})",
          flush=True)
    return {"buffer": buffer, "entry": entry, "inject": inject, "corrected": corrected,
            "uncorrectable": double, "detail": detail, "reads": reads}


def corrupt_descriptor(fields, plant, lane_table, lane_table_addr, image, job_index):
    field = plant["field"]
    if field == "opcode":
        fields["opcode"] = 0x02
    elif field == "lanes":
        fields["lanes"] = fields["lanes"] // 2
    elif field == "m_zero":
        fields["m"] = 0
    elif field == "n_big":
        fields["n"] = 1 << 31
    elif field == "h_not_32":
        fields["h"] = fields["h"] - 16
    elif field == "w_over_tile":
        fields["w"] = 2 * 16384
    elif field == "w_zero":
        fields["w"] = 0
    elif field == "x_align":
        fields["x_addr"] += 16
    elif field == "tile_table_align":
        fields["tile_table"] += 8
    elif field == "y_high":
        fields["y_addr"] |= 1 << 48
    elif field == "y_end":
        fields["y_addr"] = (1 << 48) - BEAT
    elif field in ("lane_table_align", "lane_table_high"):
        address = struct.unpack_from("<Q", lane_table, LT_INDICES)[0]
        address = address + 16 if field == "lane_table_align" else address | (1 << 52)
        struct.pack_into("<Q", lane_table, LT_INDICES, address)
        image.regions = [region for region in image.regions if region[0] != lane_table_addr]
        image.put(lane_table_addr, lane_table, f"job {job_index} lane table")
    else:
        raise ValueError(f"unknown descriptor field {field}")


def inject_address(item, regions, stream_addr, lanes, size, m, n, tile_count):
    target = item["target"]
    element = item.get("element", 0)
    if item["kind"] not in ("rresp", "bresp", "rlast"):
        raise ValueError(f"unknown injection kind {item['kind']}")
    if item["kind"] == "rlast" and target != "descriptor":
        raise ValueError(f"an early RLAST needs the descriptor target, not {target}")
    if target in ("value", "index", "structure"):
        lane = item.get("lane", 0)
        counts = dict(zip(("value", "index", "structure"), stream_addr[lane]["counts"]))
        step = {"value": size, "index": 2, "structure": 2}[target]
        limit = counts[target]
        base = stream_addr[lane][target]
    elif target == "tile_table":
        step, limit, base = TT_WORD_BYTES * lanes, tile_count, regions[target]
    elif target == "lane_table":
        step, limit, base = LANE_ENTRY_BYTES, lanes, regions[target]
    elif target == "descriptor":
        step, limit, base = BEAT, DESC_BYTES // BEAT, regions[target]
    else:
        step, limit, base = size, (n if target == "x" else m), regions[target]
    if element == "last":
        element = limit - 1
    elif element == "middle":
        element = limit // 2
    elif isinstance(element, float):
        element = int(element * limit)
    if not 0 <= element < limit:
        raise ValueError(f"injection element {element} outside {target}")
    if item["kind"] == "rlast" and element == limit - 1:
        raise ValueError("an early RLAST on the descriptor's final beat ends nothing early")
    address = base + element * step
    return address - address % BEAT


def hold_read(spec, regions, stream_addr, lanes, size, m, n, tile_count):
    """Address of the read burst to hold and the TIMEOUT to program."""
    item = {"kind": "rresp", "target": spec["target"], "element": spec.get("element", 0)}
    if spec["target"] not in ("tile_table", "x", "y", "value", "index", "structure"):
        raise ValueError(f"a held read needs a data target, not {spec['target']}")
    if spec["target"] in ("value", "index", "structure"):
        lane = spec.get("lane", 0)
        if lane == "busiest":
            position = ("value", "index", "structure").index(spec["target"])
            lane = max(range(lanes), key=lambda number: stream_addr[number]["counts"][position])
        item["lane"] = lane
    address = inject_address(item, regions, stream_addr, lanes, size, m, n, tile_count)
    return {"addr": address, "timeout": int(spec["timeout"])}


WATCH_TRANSFERS = ("descriptor_address", "descriptor_data", "record_address", "record_data", "record_response",
                   "y_response", "y_address", "record_error")


def watch_transfer(spec, index, setup, dring_base, dring_size, cring_base, cring_size):
    """Transfer to hold for a watchdog case: its kind, an address it covers and how many such transfers pass first."""
    transfer = spec["transfer"]
    if transfer not in WATCH_TRANSFERS:
        raise ValueError(f"unknown held transfer {transfer}")
    if transfer.startswith("descriptor"):
        beat = spec.get("beat", 0) if transfer == "descriptor_data" else 0
        if not 0 <= beat < DESC_BYTES // BEAT:
            raise ValueError(f"descriptor beat {beat} outside the descriptor")
        address = dring_base + DESC_BYTES * (index % dring_size) + BEAT * beat
        skip = index // dring_size
    elif transfer.startswith("record"):
        address = cring_base + RECORD_BYTES * (index % cring_size)
        skip = index // cring_size
    else:
        address = setup.pop("watch_addr")
        skip = 0
    timeout = int(spec.get("timeout", 0))
    release = int(spec.get("release", 0))
    edge = bool(spec.get("edge", False))
    late = bool(spec.get("late_event", False))
    # A record error stops the engine whether or not its response is held
    watch = {"transfer": transfer, "addr": address, "skip": skip, "timeout": timeout, "release": release,
             "fatal": transfer == "record_error" or (release == 0 and not edge)}
    if release == 0 and timeout == 0 and transfer != "record_error":
        raise ValueError("a transfer held until the fatal stop needs a TIMEOUT")
    # A y burst accepted after the stop would count as a write after it
    if transfer == "y_address" and release == 0:
        raise ValueError("a held y burst address needs a release time")
    if edge and (release != 0 or not transfer.startswith(("descriptor_data", "record_response"))):
        raise ValueError("a release at the TIMEOUT edge takes no release time and needs a held data beat or response")
    if late and (release != 0 or transfer not in ("descriptor_data", "y_response")):
        raise ValueError("a release as the watch reaches TIMEOUT takes no release time and needs a held descriptor "
                         "beat or y response")
    for key in ("records", "consumed"):
        if key in spec:
            watch[key] = int(spec[key])
    for key in ("edge", "after_stop", "reset", "post_after_y", "late_event", "resume_halted", "ring_sizes",
                "record_error_exact", "error_cycle", "resume_qreq"):
        if spec.get(key):
            watch[key] = True
    if "qreq" in spec:
        watch["qreq"] = int(spec["qreq"])
    if "record_error_at" in spec:
        watch["record_error_at"] = int(spec["record_error_at"])
    if "meet_at" in spec:
        watch["meet_at"] = int(spec["meet_at"])
    if "timeout_write" in spec:
        write = spec["timeout_write"]
        watch["timeout_write"] = {"after": int(write["after"]), "value": int(write.get("value", 0))}
        if "below_count" in write:
            watch["timeout_write"]["below_count"] = int(write["below_count"])
        elif "value" not in write:
            raise ValueError("a TIMEOUT write needs a value or a distance below the running count")
    return watch


def pack_case(name, definition, out_dir):
    build = definition["build"]
    seed = definition.get("seed", 1)
    jobs = definition["jobs"]
    dring_size = definition.get("dring_size", max(8, len(jobs) + 1))
    cring_size = definition.get("cring_size", max(8, len(jobs) + 1))
    # A ring smaller than the job list wraps, and the testbench copies each descriptor into its entry
    if dring_size < 2:
        raise SystemExit(f"{name}: descriptor ring needs at least two entries")
    dring_base = int(str(definition.get("dring_base", "0x10000")), 0)
    cring_base = int(str(definition.get("cring_base", "0x20000")), 0)
    job_base = int(str(definition.get("job_base", "0x1000000")), 0)
    job_stride = int(str(definition.get("job_stride", "0x1000000")), 0)

    image = Image()
    setup_jobs = []
    arrays = {}
    for index, job in enumerate(jobs):
        print(f"[pack] {name}: job {index} ({job['matrix']['recipe']}, {job.get('prec', 'b64')}, "
              f"{job.get('fmt', 'row')})", flush=True)
        allocator = Allocator(job_base + index * job_stride, np.random.default_rng([seed, index, 7]))
        desc_addr = dring_base + DESC_BYTES * index
        descriptor, setup, job_arrays = pack_job(job, index, image, allocator, build, seed, desc_addr)
        image.put(desc_addr, descriptor, f"descriptor {index}")
        setup = {"desc_addr": desc_addr, **setup}
        if "watch" in job:
            if any("watch" in other for other in setup_jobs):
                raise SystemExit(f"{name}: only one job of a case may hold a transfer")
            setup["watch"] = watch_transfer(job["watch"], index, setup, dring_base, dring_size, cring_base,
                                            cring_size)
        setup_jobs.append(setup)
        for key, value in job_arrays.items():
            arrays[f"j{index}_{key}"] = value
        if allocator.cursor > job_base + (index + 1) * job_stride:
            raise SystemExit(f"{name}: job {index} does not fit in its stride")

    # Expect no record from the held job on when the watch stops the engine
    for index, job in enumerate(jobs):
        if setup_jobs[index].get("watch", {}).get("fatal"):
            for later in range(index, len(jobs)):
                if "expect_status" not in jobs[later]:
                    setup_jobs[later]["expect_status"] = NO_RECORD

    out_dir.mkdir(parents=True, exist_ok=True)
    image.write(out_dir / f"{name}.img")
    np.savez(out_dir / f"{name}.npz", **arrays)
    setup = {"build": build, "dring_base": dring_base, "dring_size": dring_size,
             "cring_base": cring_base, "cring_size": cring_size,
             "jobs": setup_jobs, "npz": f"{name}.npz"}
    if definition.get("ecc_saturate"):
        if not all("ecc" in job for job in jobs):
            raise SystemExit(f"{name}: ecc_saturate needs an ecc injection in every job")
        setup["ecc_saturate"] = True
    with open(out_dir / f"{name}.json", "w") as handle:
        json.dump(setup, handle, indent=1)
    total = sum(job["nnz"] for job in setup_jobs)
    print(f"[pack] {name}: {len(jobs)} jobs, {total} nonzeros, written to {out_dir}", flush=True)


def main():
    parser = argparse.ArgumentParser(description="Pack Mweru-SpMV test cases")
    parser.add_argument("cases", nargs="*", help="case names")
    parser.add_argument("--out", type=Path, default=Path("build/cases"))
    parser.add_argument("--list", action="store_true", help="print the case names")
    parser.add_argument("--tag", action="append", default=[], help="list only cases with this tag")
    parser.add_argument("--skip-tag", action="append", default=[], help="leave out cases with this tag")
    parser.add_argument("--build", help="list only cases of this build")
    args = parser.parse_args()

    cases = load_cases()
    if args.list:
        for name, definition in cases.items():
            tags = set(definition.get("tags", []))
            if args.tag and not tags.intersection(args.tag):
                continue
            if tags.intersection(args.skip_tag):
                continue
            if args.build and definition["build"] != args.build:
                continue
            print(name)
        return
    for name in args.cases:
        if name not in cases:
            raise SystemExit(f"unknown case {name}")
        pack_case(name, cases[name], args.out)


if __name__ == "__main__":
    main()
