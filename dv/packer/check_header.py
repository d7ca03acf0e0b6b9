#!/usr/bin/env python3
# Packer formats against the register header

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mw_pack  # noqa: E402
import mw_regress  # noqa: E402
from mw_header import HEADER, HeaderError, parse  # noqa: E402

# Structure fields and the offsets that name them
STRUCT_OFFSETS = {
    "mw_desc": ("MW_DESC_BYTES", {
        "ctrl": "MW_DESC_CTRL", "tag": "MW_DESC_TAG", "m": "MW_DESC_M", "n": "MW_DESC_N",
        "h": "MW_DESC_H", "w": "MW_DESC_W", "alpha": "MW_DESC_ALPHA", "beta": "MW_DESC_BETA",
        "x_addr": "MW_DESC_X_ADDR", "y_addr": "MW_DESC_Y_ADDR", "lane_table": "MW_DESC_LANE_TABLE",
        "tile_table": "MW_DESC_TILE_TABLE"}),
    "mw_lane_entry": ("MW_LT_ENTRY_BYTES", {
        "values": "MW_LT_VALUES", "indices": "MW_LT_INDICES", "structure": "MW_LT_STRUCTURE"}),
    "mw_record": ("MW_RECORD_BYTES", {
        "tag": "MW_REC_TAG", "status": "MW_REC_STATUS", "unit": "MW_REC_UNIT", "flags": "MW_REC_FLAGS",
        "detail": "MW_REC_DETAIL", "cycles": "MW_REC_CYCLES", "nonzeros": "MW_REC_NONZEROS"}),
}

# Packer constants that the header gives under another name
RENAMED = {
    "LANE_ENTRY_BYTES": "MW_LT_ENTRY_BYTES",
    "RUN_MAX": "MW_SE_MAX_RUN",
    "BLOCK": "MW_SE_BLOCK_MAX",
    "ECC_DETAIL_Y": "MW_ECC_DETAIL_Y",
}
SAME_NAME = [
    "OPCODE_SPMV", "DESC_PREC_B32", "DESC_FMT_BLOCK", "DESC_FENCE", "DESC_IRQ", "DESC_LANES_MASK",
    "DESC_BYTES", "DESC_CTRL", "DESC_TAG", "DESC_M", "DESC_N", "DESC_H", "DESC_W", "DESC_ALPHA", "DESC_BETA",
    "DESC_X_ADDR", "DESC_Y_ADDR", "DESC_LANE_TABLE", "DESC_TILE_TABLE",
    "LT_VALUES", "LT_INDICES", "LT_STRUCTURE", "TT_WORD_BYTES", "SE_CONT", "RECORD_BYTES",
]


class Checker:
    def __init__(self):
        self.count = 0
        self.failures = []

    def equal(self, what, packer, header):
        self.count += 1
        if packer != header:
            self.failures.append(f"{what}: packer {packer:#x}, header {header:#x}")


def check(defines, structs):
    checker = Checker()

    def header(name):
        if name not in defines:
            raise HeaderError(f"the header has no {name}")
        return defines[name]

    # Structures against the offsets
    for struct_name, (size_name, fields) in STRUCT_OFFSETS.items():
        if struct_name not in structs:
            raise HeaderError(f"the header has no struct {struct_name}")
        layout = structs[struct_name]
        checker.equal(f"sizeof(struct {struct_name}) against {size_name}", layout["bytes"], header(size_name))
        for field, offset_name in fields.items():
            if field not in layout["fields"]:
                raise HeaderError(f"struct {struct_name} has no field {field}")
            checker.equal(f"struct {struct_name} field {field} against {offset_name}",
                          layout["fields"][field], header(offset_name))

    # Status codes
    for module in (mw_pack, mw_regress):
        for name in dir(module):
            if name.startswith("ST_"):
                checker.equal(f"{module.__name__}.{name}", getattr(module, name), header("MW_" + name))

    # Descriptor, lane table and structure entry constants
    for name in SAME_NAME:
        checker.equal(f"mw_pack.{name}", getattr(mw_pack, name), header("MW_" + name))
    for name, header_name in RENAMED.items():
        checker.equal(f"mw_pack.{name} against {header_name}", getattr(mw_pack, name), header(header_name))
    for lanes in (1, 4, 16, 0xFF):
        checker.equal(f"lane count {lanes} in the control word",
                      (lanes << mw_pack.DESC_LANES_SHIFT) & mw_pack.DESC_LANES_MASK, header("MW_DESC_LANES")(lanes))
    checker.equal("mw_pack.SE_EMPTY against MW_SE_EMPTY_RUN(0)", mw_pack.SE_EMPTY, header("MW_SE_EMPTY_RUN")(0))

    # Every structure entry word
    is_run = header("MW_SE_IS_RUN")
    length = header("MW_SE_LENGTH")
    rows = header("MW_SE_RUN_ROWS")
    for word in range(1 << 16):
        checker.equal(f"empty run test of {word:#06x}", int(mw_pack.is_run(word)), int(is_run(word)))
        checker.equal(f"LENGTH of {word:#06x}", mw_pack.entry_length(word), 0 if is_run(word) else length(word))
        if is_run(word):
            checker.equal(f"run of {word:#06x}", header("MW_SE_EMPTY_RUN")(rows(word)), word)
        elif word & mw_pack.SE_CONT:
            checker.equal(f"continuation test of {word:#06x}", 1, int(header("MW_SE_IS_CONT")(word)))

    # Tile table words
    for nonzeros, entries in ((0, 0), (1, 0), (0, 1), (0x12345678, 0x9ABCDEF0), (0xFFFFFFFF, 0xFFFFFFFF)):
        word = mw_pack.tt_word(nonzeros, entries)
        checker.equal(f"tile table word of {nonzeros:#x} nonzeros and {entries:#x} entries", word,
                      header("MW_TT_WORD")(nonzeros, entries))
        checker.equal(f"nonzeros of {word:#x}", word & mw_pack.TT_NNZ_MASK, header("MW_TT_NNZ")(word))
        checker.equal(f"entries of {word:#x}", word >> mw_pack.TT_ENTRIES_SHIFT, header("MW_TT_ENTRIES")(word))

    # SECDED injection and detail
    for (buffer, double), bit in mw_pack.ECC_INJECT_BIT.items():
        name = f"MW_INJ_{buffer.upper()}_{'DOUBLE' if double else 'SINGLE'}"
        checker.equal(f"ECC_INJECT bit of {name}", 1 << bit, header(name))
    for position in range(128):
        checker.equal(f"BIT0 of {position}", position << mw_pack.INJ_BIT0_SHIFT, header("MW_INJ_BIT0")(position))
        checker.equal(f"BIT1 of {position}", position << mw_pack.INJ_BIT1_SHIFT, header("MW_INJ_BIT1")(position))
    return checker


def main():
    parser = argparse.ArgumentParser(description="Compare the packer's formats with the register header")
    parser.add_argument("--header", default=str(HEADER))
    args = parser.parse_args()
    print(f"[header] reading {Path(args.header).name}", flush=True)
    try:
        defines, structs = parse(args.header)
        checker = check(defines, structs)
    except HeaderError as error:
        print(f"[header] FAIL: {error}")
        return 1
    for failure in checker.failures[:20]:
        print(f"[header] mismatch: {failure}")
    if checker.failures:
        print(f"[header] FAIL: {len(checker.failures)} of {checker.count} comparisons differ")
        return 1
    print(f"[header] PASS: {checker.count} comparisons of the packer with the header")
    return 0


if __name__ == "__main__":
    sys.exit(main())
