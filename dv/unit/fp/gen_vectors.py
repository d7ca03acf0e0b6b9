#!/usr/bin/env python3
"""Write floating-point unit test vectors from Berkeley SoftFloat."""

import argparse
import collections
import random
import sys
from fractions import Fraction

import softfloatpy as sf

FORMATS = {
    # precision code, exponent width, fraction width, canonical NaN
    "b64": (0, 11, 52, 0x7FF8000000000000),
    "b32": (1, 8, 23, 0x7FC00000),
}


class Format:
    def __init__(self, name):
        self.name = name
        self.prec, self.exp_w, self.frac_w, self.nan = FORMATS[name]
        self.width = 1 + self.exp_w + self.frac_w
        self.bias = (1 << (self.exp_w - 1)) - 1
        self.exp_max = (1 << self.exp_w) - 1
        self.frac_mask = (1 << self.frac_w) - 1
        self.cls = sf.Float64 if name == "b64" else sf.Float32

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | (frac & self.frac_mask)

    def fields(self, bits):
        return bits >> (self.width - 1), (bits >> self.frac_w) & self.exp_max, bits & self.frac_mask

    def is_nan(self, bits):
        _, exp, frac = self.fields(bits)
        return exp == self.exp_max and frac != 0

    def value(self, bits):
        sign, exp, frac = self.fields(bits)
        if exp == 0:
            magnitude = Fraction(frac, 1 << self.frac_w) * Fraction(2) ** (1 - self.bias)
        else:
            magnitude = Fraction(frac + (1 << self.frac_w), 1 << self.frac_w) * Fraction(2) ** (exp - self.bias)
        return -magnitude if sign else magnitude

    def ulp(self, magnitude):
        exponent = max(magnitude.numerator.bit_length() - magnitude.denominator.bit_length(), 1 - self.bias)
        while Fraction(2) ** exponent > magnitude and exponent > 1 - self.bias:
            exponent -= 1
        while Fraction(2) ** (exponent + 1) <= magnitude:
            exponent += 1
        return Fraction(2) ** (exponent - self.frac_w)

    def classify(self, op, a, b, result):
        """Name the hard cases a vector exercises."""
        names = []
        _, exp_r, frac_r = self.fields(result)
        _, exp_a, _ = self.fields(a)
        _, exp_b, _ = self.fields(b)
        if exp_r == self.exp_max:
            names.append("nan" if frac_r else "infinity")
        elif exp_r == 0:
            names.append("zero" if frac_r == 0 else "subnormal result")
            if frac_r == 1:
                names.append("smallest subnormal")
            if frac_r == 0 and result >> (self.width - 1):
                names.append("negative zero")
        if exp_a == 0 or exp_b == 0:
            names.append("subnormal operand")
        if exp_a == self.exp_max or exp_b == self.exp_max:
            return names
        exact = self.value(a) + self.value(b) if op == "add" else self.value(a) * self.value(b)
        if exp_r == self.exp_max:
            names.append("overflow")
            return names
        rounded = self.value(result)
        if exact != 0 and rounded == 0:
            names.append("underflow to zero")
        if exact == 0 and self.value(a) != 0:
            names.append("exact cancellation")
        if exact != rounded:
            error = abs(exact - rounded)
            if error * 2 == self.ulp(abs(exact)):
                names.append("tie")
            if frac_r == 0 and abs(rounded) > abs(exact):
                names.append("carry into exponent")
        return names

    def compute(self, op, a, b):
        x = self.cls.from_bytes(a.to_bytes(self.width // 8, "big"))
        y = self.cls.from_bytes(b.to_bytes(self.width // 8, "big"))
        r = self.cls.add(x, y) if op == "add" else self.cls.mul(x, y)
        bits = int.from_bytes(r.to_bytes(), "big")
        return self.nan if self.is_nan(bits) else bits


def random_frac(rng, fmt):
    # Sparse fractions make exact ties and long carries common
    kind = rng.randrange(4)
    if kind == 0:
        return rng.getrandbits(fmt.frac_w)
    if kind == 1:
        return fmt.frac_mask ^ rng.getrandbits(rng.randrange(1, 6))
    if kind == 2:
        return rng.getrandbits(4) << (fmt.frac_w - 4)
    return rng.getrandbits(3) << (fmt.frac_w - 3) | rng.getrandbits(2)


def specials(fmt):
    m = fmt.frac_mask
    values = [
        fmt.pack(0, 0, 0),
        fmt.pack(1, 0, 0),
        fmt.pack(0, fmt.exp_max, 0),
        fmt.pack(1, fmt.exp_max, 0),
        fmt.pack(0, fmt.exp_max, 1 << (fmt.frac_w - 1)),
        fmt.pack(1, fmt.exp_max, 1),
        fmt.pack(0, fmt.exp_max, m),
        fmt.pack(0, 0, 1),
        fmt.pack(1, 0, 1),
        fmt.pack(0, 0, m),
        fmt.pack(0, 1, 0),
        fmt.pack(1, 1, 1),
        fmt.pack(0, fmt.exp_max - 1, m),
        fmt.pack(1, fmt.exp_max - 1, m),
        fmt.pack(0, fmt.bias, 0),
        fmt.pack(1, fmt.bias, 0),
        fmt.pack(0, fmt.bias, 1),
        fmt.pack(0, fmt.bias - 1, m),
    ]
    return values


def operand_pair(rng, fmt, op):
    kind = rng.randrange(10)
    sign = rng.getrandbits(1)
    if kind == 0:
        # Uniform bit patterns
        return rng.getrandbits(fmt.width), rng.getrandbits(fmt.width)
    if kind == 1:
        # Subnormal and tiny normal operands
        a = fmt.pack(rng.getrandbits(1), rng.choice([0, 0, 1, 2]), random_frac(rng, fmt))
        b = fmt.pack(rng.getrandbits(1), rng.choice([0, 1, rng.randrange(fmt.exp_max)]),
                     random_frac(rng, fmt))
        return a, b
    if kind == 2:
        # Special operands against anything
        a = rng.choice(specials(fmt))
        b = rng.choice(specials(fmt)) if rng.getrandbits(1) else rng.getrandbits(fmt.width)
        return (a, b) if rng.getrandbits(1) else (b, a)
    if op == "add":
        exp = rng.randrange(1, fmt.exp_max)
        if kind == 3:
            # Cancellation
            frac = random_frac(rng, fmt)
            a = fmt.pack(sign, exp, frac)
            delta = rng.randrange(-3, 4)
            frac_b = max(0, min(fmt.frac_mask, frac + delta))
            exp_b = max(0, min(fmt.exp_max - 1, exp + rng.choice([0, 0, -1, 1])))
            return a, fmt.pack(sign ^ 1, exp_b, frac_b)
        if kind == 4:
            # Half-ulp and near-half-ulp addends give ties and carries
            a = fmt.pack(sign, exp, random_frac(rng, fmt))
            shift = fmt.frac_w + rng.choice([0, 1, 1, 2, 3])
            exp_b = max(0, exp - shift)
            b = fmt.pack(rng.choice([sign, sign, sign ^ 1]), exp_b, random_frac(rng, fmt))
            return a, b
        if kind == 5:
            # Overflow region
            a = fmt.pack(sign, fmt.exp_max - 1, random_frac(rng, fmt))
            b = fmt.pack(sign, fmt.exp_max - 1 - rng.randrange(fmt.frac_w + 3), random_frac(rng, fmt))
            return a, b
        if kind == 6:
            # x + (-x)
            a = rng.getrandbits(fmt.width)
            return a, a ^ (1 << (fmt.width - 1))
        # Nearby exponents
        a = fmt.pack(rng.getrandbits(1), exp, random_frac(rng, fmt))
        exp_b = max(0, min(fmt.exp_max - 1, exp + rng.randrange(-60, 61)))
        return a, fmt.pack(rng.getrandbits(1), exp_b, random_frac(rng, fmt))
    if kind == 3 or kind == 4:
        # Products near the subnormal boundary and the smallest subnormal
        target = -fmt.bias - fmt.frac_w + rng.randrange(-3, fmt.frac_w + 3)
        exp_a = rng.randrange(1, fmt.exp_max)
        exp_b = target + 2 * fmt.bias - exp_a + 1 + rng.randrange(-1, 2)
        if exp_b < 0 or exp_b >= fmt.exp_max:
            exp_b = rng.randrange(0, 3)
        return (fmt.pack(sign, exp_a, random_frac(rng, fmt)),
                fmt.pack(rng.getrandbits(1), exp_b, random_frac(rng, fmt)))
    if kind == 5:
        # Overflow region
        exp_a = rng.randrange(fmt.bias, fmt.exp_max)
        exp_b = fmt.exp_max + fmt.bias - exp_a - rng.randrange(0, 3)
        exp_b = max(1, min(fmt.exp_max - 1, exp_b))
        return (fmt.pack(sign, exp_a, random_frac(rng, fmt)),
                fmt.pack(rng.getrandbits(1), exp_b, random_frac(rng, fmt)))
    # Moderate exponents with sparse fractions
    exp_a = rng.randrange(fmt.bias - 40, fmt.bias + 40)
    exp_b = rng.randrange(fmt.bias - 40, fmt.bias + 40)
    return (fmt.pack(sign, exp_a, random_frac(rng, fmt)),
            fmt.pack(rng.getrandbits(1), exp_b, random_frac(rng, fmt)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("op", choices=["add", "mul"])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(args.seed)
    lines = []
    missing = []
    for name in ("b64", "b32"):
        fmt = Format(name)
        pairs = [(x, y) for x in specials(fmt) for y in specials(fmt)]
        pairs += [operand_pair(rng, fmt, args.op) for _ in range(args.count)]
        cases = collections.Counter()
        for a, b in pairs:
            result = fmt.compute(args.op, a, b)
            cases.update(fmt.classify(args.op, a, b, result))
            lines.append(f"{fmt.prec} {a:016x} {b:016x} {result:016x}\n")
        print(f"gen_vectors: {args.op} {name} seed {args.seed}: {len(pairs)} vectors")
        print("gen_vectors:   " + ", ".join(f"{key} {cases[key]}" for key in sorted(cases)))

        # Every hard case must appear in every run
        wanted = ["tie", "carry into exponent", "overflow", "subnormal result",
                  "smallest subnormal", "subnormal operand", "nan", "infinity", "negative zero"]
        wanted.append("underflow to zero" if args.op == "mul" else "exact cancellation")
        missing += [f"{name} {key}" for key in wanted if cases[key] == 0]
    if missing:
        print("gen_vectors: FAIL, no vectors for " + ", ".join(missing))
        return 1
    rng.shuffle(lines)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.writelines(lines)
    return 0


if __name__ == "__main__":
    sys.exit(main())
