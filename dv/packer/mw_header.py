#!/usr/bin/env python3
# Register header reader

import argparse
import re
import sys
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "include" / "mw_spmv_regs.h"

TYPE_BYTES = {"uint8_t": 1, "uint16_t": 2, "uint32_t": 4, "uint64_t": 8}
MASKS = {name: (1 << (8 * size)) - 1 for name, size in TYPE_BYTES.items()}


class HeaderError(Exception):
    pass


def to_python(expression):
    """Rewrite a C constant expression of the header as Python."""
    text = re.sub(r"\b(0[xX][0-9A-Fa-f]+|[0-9]+)(?:[uU][lL]{0,2}|[lL]{1,2}[uU]?)\b", r"\1", expression)
    text = re.sub(r"\((uint(?:8|16|32|64)_t)\)", r"_\1", text)
    if re.search(r"[?:;{}]|&&|\|\||!(?!=)", text):
        raise HeaderError(f"expression outside the reader's subset: {expression}")
    return text


def parse(path=HEADER):
    """Evaluate every #define of the header and lay out its structures."""
    lines = Path(path).read_text().replace("\\\n", " ").splitlines()
    env = {f"_{name}": (lambda mask: lambda value: value & mask)(mask) for name, mask in MASKS.items()}
    defines = {}
    structs = {}
    guard = None
    current = None
    for number, raw in enumerate(lines, 1):
        line = re.sub(r"/\*.*?\*/", "", raw).strip()
        where = f"{path}:{number}"
        if not line:
            continue

        # Guard, include and end
        match = re.fullmatch(r"#ifndef (\w+)", line)
        if match and guard is None:
            guard = match.group(1)
            continue
        if line == f"#define {guard}" or line == "#include <stdint.h>" or line == "#endif":
            continue

        # Structure fields
        if current is not None:
            if line == "};":
                current = None
                continue
            match = re.fullmatch(r"(uint(?:8|16|32|64)_t) (\w+)(?:\[([0-9]+)\])?;", line)
            if not match:
                raise HeaderError(f"{where}: unparsed structure line: {raw}")
            size = TYPE_BYTES[match.group(1)]
            fields, offset = structs[current]
            offset = (offset + size - 1) // size * size
            fields[match.group(2)] = offset
            structs[current] = (fields, offset + size * int(match.group(3) or 1))
            continue
        match = re.fullmatch(r"struct (\w+) \{", line)
        if match:
            current = match.group(1)
            structs[current] = ({}, 0)
            continue

        # Constants and field macros
        match = re.fullmatch(r"#define (\w+)(?:\(([\w, ]*)\))? +(.+)", line)
        if not match:
            raise HeaderError(f"{where}: unparsed line: {raw}")
        name, params, body = match.groups()
        try:
            source = to_python(body)
            if params is None:
                value = eval(source, env)
            else:
                value = eval(f"lambda {params}: {source}", env)
        except HeaderError as error:
            raise HeaderError(f"{where}: {error}") from None
        except Exception as error:
            raise HeaderError(f"{where}: cannot evaluate {name}: {error}") from None
        env[name] = value
        defines[name] = value
    if current is not None:
        raise HeaderError(f"{path}: structure {current} is not closed")
    return defines, {name: {"fields": fields, "bytes": size} for name, (fields, size) in structs.items()}


def write_sv(defines, out):
    """Write the register offsets as SystemVerilog defines for the unit benches."""
    lines = ["// Register offsets of the software header", ""]
    for name, value in defines.items():
        if name.startswith("MW_REG_"):
            lines.append(f"`define MW_SW_{name[3:]} 12'h{value:03X}")
    Path(out).parent.mkdir(parents=True, exist_ok=True)
    Path(out).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Read the register header")
    parser.add_argument("--header", default=str(HEADER))
    parser.add_argument("--sv", metavar="OUT", help="write the register offsets as SystemVerilog defines")
    args = parser.parse_args()
    try:
        defines, structs = parse(args.header)
    except HeaderError as error:
        print(f"[header] FAIL: {error}")
        return 1
    if args.sv:
        write_sv(defines, args.sv)
        print(f"[header] wrote {sum(name.startswith('MW_REG_') for name in defines)} register offsets to {args.sv}")
    else:
        print(f"[header] {len(defines)} defines and {len(structs)} structures read")
    return 0


if __name__ == "__main__":
    sys.exit(main())
