# Matrix recipes for the packer

import numpy as np
import scipy.sparse as sp

BUILDS = {
    "large": {"lanes": 16, "tile_entries": 16384},
    "small": {"lanes": 4, "tile_entries": 4096},
}

FLOAT_TYPES = {"b64": np.float64, "b32": np.float32}

# Raw bit patterns of the special values
SPECIAL_BITS = {
    "b64": {
        "snan": 0x7FF0000000000123,
        "qnan_payload": 0xFFF8000000000ABC,
    },
    "b32": {
        "snan": 0x7F800123,
        "qnan_payload": 0xFFC00ABC,
    },
}


def round_up(value, step):
    return (value + step - 1) // step * step


def from_bits(bits, prec):
    if prec == "b64":
        return np.array([bits], dtype=np.uint64).view(np.float64)[0]
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


def scalar(value, prec):
    """Turn a case scalar (number, name or raw hex bits) into the job precision."""
    dtype = FLOAT_TYPES[prec]
    if isinstance(value, str):
        text = value.strip().lower()
        if text.startswith("0x"):
            return from_bits(int(text, 16), prec)
        names = {"nan": np.nan, "inf": np.inf, "+inf": np.inf, "-inf": -np.inf,
                 "-0": -0.0, "+0": 0.0, "0": 0.0}
        if text in names:
            return dtype(names[text])
        return dtype(float(text))
    return dtype(value)


def draw_values(rng, count, kind, prec):
    dtype = FLOAT_TYPES[prec]
    if kind == "integer":
        magnitude = rng.integers(1, 9, size=count)
        sign = rng.choice([-1, 1], size=count)
        return (magnitude * sign).astype(dtype)
    return rng.uniform(-1.0, 1.0, size=count).astype(dtype)


def draw_columns(rng, length, n, low=0, high=None):
    high = n if high is None else min(high, n)
    width = high - low
    length = min(length, width)
    if length * 4 < width:
        picked = set()
        while len(picked) < length:
            picked.update(rng.integers(low, high, size=length - len(picked)).tolist())
        return np.sort(np.fromiter(picked, dtype=np.int64))
    return np.sort(rng.choice(width, size=length, replace=False) + low)


def csr_from_rows(rows, m, n, dtype):
    indptr = np.zeros(m + 1, dtype=np.int64)
    lengths = [len(columns) for columns, _ in rows]
    indptr[1:] = np.cumsum(lengths)
    if indptr[-1]:
        indices = np.concatenate([columns for columns, _ in rows]).astype(np.int32)
        data = np.concatenate([values for _, values in rows]).astype(dtype)
    else:
        indices = np.zeros(0, dtype=np.int32)
        data = np.zeros(0, dtype=dtype)
    return sp.csr_matrix((data, indices, indptr), shape=(m, n))


# Row-length recipes

def lengths_random(rng, recipe):
    low, high = recipe.get("row_nnz", [8, 48])
    return rng.integers(low, high + 1, size=recipe["m"]).tolist()


def lengths_pattern(rng, recipe):
    lengths = []
    for group in recipe["groups"]:
        count, low, high = group
        lengths.extend(rng.integers(low, high + 1, size=count).tolist())
    return lengths


def build_structured(rng, recipe, prec):
    n = recipe["n"]
    if recipe["recipe"] == "random":
        lengths = lengths_random(rng, recipe)
    else:
        lengths = lengths_pattern(rng, recipe)
    m = len(lengths)
    tile_local = recipe.get("cols") == "tile_local"
    width = recipe.get("w", n)
    tiles = (n + width - 1) // width
    rows = []
    for row, length in enumerate(lengths):
        if tile_local:
            low = (row % tiles) * width
            columns = draw_columns(rng, length, n, low, low + width)
        else:
            columns = draw_columns(rng, length, n, *recipe.get("col_range", [0, n]))
        values = draw_values(rng, len(columns), recipe.get("values", "uniform"), prec)
        rows.append((columns, values))
    return csr_from_rows(rows, m, n, FLOAT_TYPES[prec])


# Throughput matrices

def build_throughput_row(rng, recipe, prec, build):
    tile_entries = BUILDS[build]["tile_entries"]
    total = recipe.get("nnz", 200000)
    lengths = []
    while sum(lengths) < total:
        lengths.append(int(rng.integers(8, 49)))
    lengths[-1] -= sum(lengths) - total
    if lengths[-1] < 8:
        tail = lengths.pop()
        lengths[-1] += tail
    m = len(lengths)

    # Spread the columns over one whole x tile
    n = tile_entries
    rows = []
    for length in lengths:
        columns = draw_columns(rng, length, n)
        rows.append((columns, draw_values(rng, len(columns), "uniform", prec)))
    shape = {"h": tile_entries, "w": tile_entries}
    return csr_from_rows(rows, m, n, FLOAT_TYPES[prec]), shape


def build_throughput_block(rng, recipe, prec, build):
    tile_entries = BUILDS[build]["tile_entries"]
    total = recipe.get("nnz", 200000)
    n = 65536
    width = tile_entries // 2
    tiles = n // width
    wide = total // 4
    lengths = []
    while sum(lengths) < total - wide:
        lengths.append(int(rng.integers(8, 49)))
    lengths[-1] -= sum(lengths) - (total - wide)
    if lengths[-1] < 8:
        tail = lengths.pop()
        lengths[-1] += tail
    wide_row = len(lengths) // 2
    lengths.insert(wide_row, wide)
    m = len(lengths)
    rows = []
    for row, length in enumerate(lengths):
        if row == wide_row:
            columns = draw_columns(rng, length, n)
        else:
            low = (row % tiles) * width
            columns = draw_columns(rng, length, n, low, low + width)
        rows.append((columns, draw_values(rng, len(columns), "uniform", prec)))
    shape = {"h": tile_entries, "w": width}
    return csr_from_rows(rows, m, n, FLOAT_TYPES[prec]), shape


# Special values

def build_specials(rng, recipe, prec):
    """Rows that each carry one special value through one step of the summation order.

    Columns 0 to 7 hold special x values and every other column holds an
    ordinary value, so that a row picks its special operand by column.
    """
    dtype = FLOAT_TYPES[prec]
    info = np.finfo(dtype)
    big = dtype(info.max) * dtype(0.75)
    tiny_exp = -1060 if prec == "b64" else -140
    n = recipe.get("n", 200)
    x = rng.uniform(0.5, 1.0, size=n).astype(dtype)
    x_special = [np.nan, np.inf, -np.inf, -0.0, 0.0, 2.0 ** (info.maxexp // 2 + 4),
                 2.0 ** (tiny_exp // 2), 0.0]
    x[:8] = np.array(x_special).astype(dtype)

    # Assign the signalling NaN in its own type, because a conversion would quiet it
    x[7] = from_bits(SPECIAL_BITS[prec]["snan"], prec)
    x[8] = dtype(1.0)
    special_columns = {"nan": 0, "inf": 1, "ninf": 2, "nzero": 3, "pzero": 4,
                       "huge": 5, "tinyish": 6, "snan": 7, "one": 8}

    def ordinary(count, low=-1.0):
        columns = draw_columns(rng, count, n, 9, n - 1)
        return columns, rng.uniform(low, 1.0, size=len(columns)).astype(dtype)

    def row_with(specials, filler, low=-1.0):
        columns, values = ordinary(filler, low)
        columns = list(columns)
        values = list(values)
        for position, (column, value) in enumerate(specials):
            slot = min(position * 3, len(columns))
            columns.insert(slot, column)
            values.insert(slot, dtype(value))
        return np.array(columns), np.array(values, dtype=dtype)

    one = special_columns["one"]
    kinds = {
        "nan_a": lambda: row_with([(one, from_bits(SPECIAL_BITS[prec]["qnan_payload"], prec))], 11),
        "snan_a": lambda: row_with([(one, from_bits(SPECIAL_BITS[prec]["snan"], prec))], 3),
        "nan_x": lambda: row_with([(special_columns["nan"], 0.5)], 9),
        "snan_x": lambda: row_with([(special_columns["snan"], 0.5)], 0),
        "inf_a": lambda: row_with([(one, np.inf)], 10),
        "nan_late": lambda: row_with([(n - 1, np.nan)], 20),
        "ninf_late": lambda: row_with([(n - 1, -np.inf)], 20),
        "ninf_a": lambda: row_with([(one, -np.inf)], 17),
        "inf_x": lambda: row_with([(special_columns["inf"], -2.0)], 5),
        "inf_minus_inf": lambda: row_with([(special_columns["inf"], 1.0),
                                           (special_columns["ninf"], 1.0)], 12),
        "zero_times_inf": lambda: row_with([(special_columns["inf"], 0.0)], 6),
        "nzero_products": lambda: row_with([(special_columns["nzero"], 3.0),
                                            (special_columns["pzero"], -1.0),
                                            (one, -0.0)], 0),
        "mixed_zero_products": lambda: row_with([(special_columns["nzero"], 3.0),
                                                 (special_columns["pzero"], 1.0)], 0),
        "subnormal_products": lambda: (
            np.array([special_columns["tinyish"]] + list(range(9, 9 + 15))),
            np.concatenate([[dtype(2.0 ** (tiny_exp // 2 + 1))],
                            (rng.uniform(-1.0, 1.0, 15) * 2.0 ** tiny_exp)]).astype(dtype)),
        "overflow_product": lambda: row_with([(special_columns["huge"],
                                               2.0 ** (info.maxexp // 2 + 4))], 4, 0.25),
        "overflow_slot": lambda: (np.array([one] + list(range(9, 16)) + [16]),
                                  np.array([big] + [1.0] * 7 + [big], dtype=dtype)),
        "overflow_tree": lambda: (np.array([one, 9, 10]), np.array([big, big, 1.0], dtype=dtype)),
        "overflow_negative": lambda: (np.array([one, 9, 10, 11]),
                                      np.array([-big, -1.0, -big, -big], dtype=dtype)),
        "overflow_tiles": lambda: (np.array([one, n - 1]),
                                   np.array([big, big], dtype=dtype)),
        "overflow_blocks": lambda: (np.array([one] + list(range(9, 24)) + [24]),
                                    np.array([big] + [0.5] * 15 + [big], dtype=dtype)),
        "empty": lambda: (np.zeros(0, dtype=np.int64), np.zeros(0, dtype=dtype)),
        "ordinary": lambda: ordinary(int(rng.integers(1, 20))),
        "big_sum": lambda: (np.array([one]), np.array([big], dtype=dtype)),
    }
    rows = []
    for kind in recipe["rows"]:
        columns, values = kinds[kind]()
        order = np.argsort(columns, kind="stable")
        rows.append((np.asarray(columns)[order], np.asarray(values, dtype=dtype)[order]))
    matrix = csr_from_rows(rows, len(rows), n, dtype)
    return matrix, x


# Special values meeting in the cross-lane combiner

def build_combiner_specials(rng, recipe, prec):
    """Rows of several blocks with each special at the start of its own block.

    Columns 0-63 of x are +0, 64-127 are -0, 128-191 are tiny, 192 is NaN,
    193 +inf, 194 -inf and 195-199 are 1. Stream order is left unsorted so
    that a special stays where it was put.
    """
    dtype = FLOAT_TYPES[prec]
    info = np.finfo(dtype)
    big = dtype(info.max) * dtype(0.75)
    n = recipe.get("n", 512)
    blocks = recipe.get("blocks", 4)
    length = 8 * blocks
    tiny_x = dtype(2.0 ** (-540 if prec == "b64" else -70))
    tiny_a = 2.0 ** (-530 if prec == "b64" else -75)
    near_normal_a = 2.0 ** (-482 if prec == "b64" else -56)
    x = rng.uniform(0.5, 1.0, size=n).astype(dtype)
    x[0:64] = dtype(0.0)
    x[64:128] = dtype(-0.0)
    x[128:192] = tiny_x
    x[192:195] = np.array([np.nan, np.inf, -np.inf]).astype(dtype)
    x[195:200] = dtype(1.0)
    nan_column, inf_column, ninf_column, one_column = 192, 193, 194, 195

    def columns_in(low, high, count):
        return rng.choice(np.arange(low, high), size=count, replace=False)

    def ordinary_row(count=length, low=-1.0):
        return columns_in(256, n, count), rng.uniform(low, 1.0, size=count)

    # Put (column, value) pairs at the first position of the given blocks
    def with_specials(specials, low=-1.0):
        columns, values = ordinary_row(length - len(specials), low)
        columns, values = list(columns), list(values)
        for block, column, value in sorted(specials):
            columns.insert(8 * block, column)
            values.insert(8 * block, value)
        return columns, values

    # Products of one sign per block: a positive value times +0 or -0
    def zero_row(signs):
        negative = list(columns_in(64, 128, 8 * signs.count(-1)))
        positive = list(columns_in(0, 64, 8 * signs.count(1)))
        columns = []
        for sign in signs:
            source = negative if sign < 0 else positive
            columns.extend(source[:8])
            del source[:8]
        return columns, rng.uniform(0.5, 1.0, size=len(columns))

    kinds = {
        "nan_segment": lambda: with_specials([(1, nan_column, 0.5)]),
        "inf_segment": lambda: with_specials([(2, inf_column, 2.0)]),
        "inf_minus_inf_segments": lambda: with_specials([(0, inf_column, 1.0), (2, ninf_column, 1.0)]),
        "ninf_segments": lambda: with_specials([(1, ninf_column, 1.0), (3, inf_column, -3.0)]),
        "nan_inf_segments": lambda: with_specials([(0, nan_column, -1.0), (1, inf_column, 1.0)]),
        "nzero_segments": lambda: zero_row([-1] * blocks),
        "mixed_zero_segments": lambda: zero_row([-1] + [1] * (blocks - 1)),
        "nzero_then_pzero": lambda: zero_row([1] * (blocks - 1) + [-1]),
        "subnormal_segments": lambda: (columns_in(128, 192, length),
                                       rng.uniform(-1.0, 1.0, size=length) * tiny_a),
        "subnormal_to_normal": lambda: (columns_in(128, 192, length),
                                        rng.uniform(0.5, 1.0, size=length) * near_normal_a),
        "overflow_segments": lambda: with_specials([(0, one_column, big), (2, one_column + 1, big)], 0.25),
        "big_cancel_segments": lambda: with_specials([(1, one_column, big / 2), (3, one_column + 1, -big / 2)]),
        "ordinary": lambda: ordinary_row(),
        "single": lambda: ordinary_row(1),
        "empty": lambda: ([], []),
    }
    rows = []
    for kind in recipe["rows"]:
        columns, values = kinds[kind]()
        rows.append((np.asarray(columns, dtype=np.int64), np.asarray(values, dtype=dtype)))
    return csr_from_rows(rows, len(rows), n, dtype), x


# Products near and below the smallest normal

def build_underflow(rng, recipe, prec):
    """Runs of rows whose products fall in the subnormal range.

    Every x entry is about the square root of the smallest normal, and A picks each
    product's exponent. Classes: subnormal (1 to 24 products from two binades below
    the smallest subnormal up to the smallest normal), wide (9 to 40 of them), single
    (one), straddle (2 to 24 products on both sides of the smallest normal, of either
    sign), ordinary (1 to 24 products near 1) and empty.
    """
    dtype = FLOAT_TYPES[prec]
    info = np.finfo(dtype)
    normal_exp = int(np.log2(info.tiny))
    subnormal_exp = normal_exp - info.nmant
    x_exp = normal_exp // 2
    n = recipe.get("n", 256)
    x = (rng.uniform(0.5, 1.0, size=n) * rng.choice([-1.0, 1.0], size=n) * 2.0 ** x_exp).astype(dtype)

    # Draw product exponents and solve for the values of A
    def row_of(length, low, high):
        columns = draw_columns(rng, length, n)
        exponents = rng.integers(low, high + 1, size=len(columns))
        signs = rng.choice([-1.0, 1.0], size=len(columns))
        mantissas = rng.uniform(1.0, 2.0, size=len(columns))
        values = signs * mantissas * np.exp2((exponents - x_exp).astype(np.float64))
        return columns, values.astype(dtype)

    kinds = {
        "subnormal": lambda: row_of(int(rng.integers(1, 25)), subnormal_exp - 2, normal_exp - 1),
        "wide": lambda: row_of(int(rng.integers(9, 41)), subnormal_exp - 2, normal_exp - 1),
        "single": lambda: row_of(1, subnormal_exp - 2, normal_exp - 1),
        "straddle": lambda: row_of(int(rng.integers(2, 25)), normal_exp - 8, normal_exp + 2),
        "ordinary": lambda: row_of(int(rng.integers(1, 25)), -1, 0),
        "empty": lambda: (np.zeros(0, dtype=np.int64), np.zeros(0, dtype=dtype)),
    }
    rows = []
    for kind, count in recipe["rows"]:
        for _ in range(count):
            rows.append(kinds[kind]())
    return csr_from_rows(rows, len(rows), n, dtype), x


# Random row classes with special values, for the random regression

def special_value(rng, dtype, kind):
    info = np.finfo(dtype)
    tiny = 2.0 ** (-1030 if dtype == np.float64 else -130)
    values = {
        "nan": np.nan, "inf": np.inf, "ninf": -np.inf, "pzero": 0.0, "nzero": -0.0,
        "big": float(info.max) * 0.75, "nbig": -float(info.max) * 0.75,
        "huge": 2.0 ** (info.maxexp // 2 + 4), "tiny": tiny * float(rng.uniform(0.5, 1.0)),
    }
    return dtype(values[kind])


SPECIAL_KINDS = ["nan", "inf", "ninf", "pzero", "nzero", "big", "nbig", "huge", "tiny"]


def build_mixed(rng, recipe, prec, build):
    """Runs of row classes over a tile grid, with special values sprinkled into A and x.

    Each run is [class, rows]. A row of class lanes fills more blocks than there are
    lanes inside one column tile, and a row of class span has a nonzero in every column tile.
    With weights instead of runs, each of the m rows draws its class, so that rows of every
    block length start and end next to each other.
    """
    dtype = FLOAT_TYPES[prec]
    lanes = BUILDS[build]["lanes"]
    n = recipe["n"]
    width = recipe.get("w", n)
    tiles = (n + width - 1) // width
    values_kind = recipe.get("values", "uniform")
    rows = []

    def tile_span(tile):
        low = tile * width
        return low, min(n, low + width)

    def in_one_tile(length):
        low, high = tile_span(int(rng.integers(0, tiles)))
        return draw_columns(rng, length, n, low, high)

    # Draw every row's class at random from the weights, or take the runs as given
    if "weights" in recipe:
        kinds = sorted(recipe["weights"])
        weights = np.array([recipe["weights"][kind] for kind in kinds], dtype=float)
        drawn = rng.choice(len(kinds), size=recipe["m"], p=weights / weights.sum())
        runs = [(kinds[index], 1) for index in drawn.tolist()]
    else:
        runs = recipe["rows"]

    for kind, count in runs:
        for _ in range(count):
            if kind in ("zero", "empty_run"):
                columns = np.zeros(0, dtype=np.int64)
            elif kind in ("single", "singles"):
                columns = draw_columns(rng, 1, n)
            elif kind == "block":
                columns = in_one_tile(int(rng.integers(2, 9)))
            elif kind == "pair":
                columns = in_one_tile(int(rng.integers(9, 17)))
            elif kind == "blocks":
                columns = draw_columns(rng, int(rng.integers(9, 41)), n)
            elif kind == "lanes":
                columns = in_one_tile(int(rng.integers(8 * lanes + 1, 8 * lanes + 25)))
            elif kind == "span":
                picks = [int(rng.integers(*tile_span(tile))) for tile in range(tiles)]
                extra = draw_columns(rng, int(rng.integers(0, 24)), n)
                columns = np.unique(np.concatenate([np.array(picks, dtype=np.int64), extra]))
            elif kind == "zeros":
                columns = draw_columns(rng, int(rng.integers(1, 20)), n)
            else:
                raise ValueError(f"unknown row class {kind}")
            values = draw_values(rng, len(columns), values_kind, prec)
            if kind == "zeros":
                values = np.where(rng.integers(0, 2, size=len(columns)) == 1, -0.0, 0.0).astype(dtype)
            rows.append((columns, values))

    # Sprinkle special values into A and x
    special = recipe.get("specials", 0.0)
    if special:
        for columns, values in rows:
            for position in np.flatnonzero(rng.random(len(values)) < special).tolist():
                values[position] = special_value(rng, dtype, SPECIAL_KINDS[int(rng.integers(0, len(SPECIAL_KINDS)))])
    x = draw_values(rng, n, values_kind, prec)
    for column in rng.integers(0, n, size=recipe.get("x_specials", 0)).tolist():
        x[column] = special_value(rng, dtype, SPECIAL_KINDS[int(rng.integers(0, len(SPECIAL_KINDS)))])
    return csr_from_rows(rows, len(rows), n, dtype), x


def build_matrix(rng, recipe, prec, build):
    """Return (A, x or None, shape overrides) for one job."""
    kind = recipe["recipe"]
    if kind in ("random", "pattern"):
        return build_structured(rng, recipe, prec), None, {}
    if kind == "throughput_row":
        matrix, shape = build_throughput_row(rng, recipe, prec, build)
        return matrix, None, shape
    if kind == "throughput_block":
        matrix, shape = build_throughput_block(rng, recipe, prec, build)
        return matrix, None, shape
    if kind == "specials":
        matrix, x = build_specials(rng, recipe, prec)
        return matrix, x, {}
    if kind == "combiner_specials":
        matrix, x = build_combiner_specials(rng, recipe, prec)
        return matrix, x, {}
    if kind == "mixed":
        matrix, x = build_mixed(rng, recipe, prec, build)
        return matrix, x, {}
    if kind == "underflow":
        matrix, x = build_underflow(rng, recipe, prec)
        return matrix, x, {}
    raise ValueError(f"unknown recipe {kind}")
