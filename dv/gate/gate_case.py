#!/usr/bin/env python3
# Gate-level bench inputs from a packed case

import argparse
import json
import sys
from pathlib import Path

BEAT = 32
HEADER_BYTES = 32
RECORD_VALID = 1 << 63

# Word positions of the setup file, read by the bench with $readmemh
SETUP_FIELDS = ("beats", "dring_base", "dring_size", "cring_base", "cring_size", "y_addr", "rows",
                "element_bytes", "tag", "status", "nnz", "record_word0")


def fail(text):
    print(f"[gate] FAIL, {text}", flush=True)
    sys.exit(1)


# Read the memory image as 32-byte beats
def read_image(path):
    beats = {}
    address = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        if text.startswith("@"):
            address = int(text[1:], 16)
            continue
        if address is None or len(text) % 2:
            fail(f"{path.name}:{number} is not an image line")
        for offset, value in enumerate(bytes.fromhex(text)):
            where = address + offset
            beats.setdefault(where - where % BEAT, bytearray(BEAT))[where % BEAT] = value
        address += len(text) // 2
    return beats


# Read the first job of the model's y dump
def read_model(path):
    data = path.read_bytes()
    header = data[:HEADER_BYTES]
    if len(header) < HEADER_BYTES or header[:4] != b"MWY1":
        fail(f"{path.name} has no model record")
    status = header[8]
    element_bytes = 4 if header[9] else 8
    rows = int.from_bytes(header[12:16], "little")
    y_addr = int.from_bytes(header[16:24], "little")
    nnz = int.from_bytes(header[24:32], "little")
    body = data[HEADER_BYTES:HEADER_BYTES + rows * element_bytes]
    if len(body) != rows * element_bytes:
        fail(f"{path.name} holds fewer than {rows} rows")
    words = [int.from_bytes(body[row * element_bytes:(row + 1) * element_bytes], "little") for row in range(rows)]
    return status, element_bytes, y_addr, nnz, words


def main():
    parser = argparse.ArgumentParser(description="Write the memory, setup and expected y of one packed case")
    parser.add_argument("case", type=Path, help="packed case without suffix, such as build/cases/small_gate_top")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    setup = json.loads(args.case.with_suffix(".json").read_text())
    if len(setup["jobs"]) != 1:
        fail(f"{args.case.name} has {len(setup['jobs'])} jobs, the bench runs one")
    job = setup["jobs"][0]
    if job["expect_status"] != 0 or job["inject"] or "ecc" in job:
        fail(f"{args.case.name} expects an error or injects one, the bench checks a clean job")
    if job["desc_addr"] != setup["dring_base"]:
        fail("the descriptor is not in entry 0 of the ring")

    # Take y and the product count from the reference model
    status, element_bytes, y_addr, nnz, y_words = read_model(Path(str(args.case) + ".model.y.bin"))
    if status != 0 or y_addr != job["y_addr"] or len(y_words) != job["m"]:
        fail(f"the model dump does not match {args.case.name}.json (status {status})")
    if nnz != job["nnz"]:
        fail(f"the model formed {nnz} products for {job['nnz']} nonzeros")

    # Write the beats in address order for the bench's search
    beats = read_image(args.case.with_suffix(".img"))
    args.out.mkdir(parents=True, exist_ok=True)
    addresses = sorted(beats)
    with open(args.out / "mem_addr.hex", "w") as handle:
        handle.writelines(f"{address:012x}\n" for address in addresses)
    with open(args.out / "mem_data.hex", "w") as handle:
        handle.writelines(bytes(reversed(beats[address])).hex() + "\n" for address in addresses)
    with open(args.out / "y_expect.hex", "w") as handle:
        handle.writelines(f"{word:016x}\n" for word in y_words)

    # Record word 0 holds the tag, status OK, unit 0 and the valid bit
    values = {"beats": len(addresses), "dring_base": setup["dring_base"], "dring_size": setup["dring_size"],
              "cring_base": setup["cring_base"], "cring_size": setup["cring_size"], "y_addr": y_addr,
              "rows": len(y_words), "element_bytes": element_bytes, "tag": job["tag"], "status": status,
              "nnz": nnz, "record_word0": job["tag"] | RECORD_VALID}
    with open(args.out / "setup.hex", "w") as handle:
        handle.writelines(f"{values[field]:016x}\n" for field in SETUP_FIELDS)
    print(f"[gate] {args.case.name}: {len(addresses)} beats, {len(y_words)} rows of {element_bytes} bytes, "
          f"{nnz} nonzeros, tag 0x{job['tag']:08x}, written to {args.out}", flush=True)


if __name__ == "__main__":
    main()
