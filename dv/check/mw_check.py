#!/usr/bin/env python3
# Mweru-SpMV result checks

import argparse
import json
import subprocess
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import scipy.sparse as sp

ST_OK = 0x00
ST_READ_ERROR = 0x02
ST_WRITE_ERROR = 0x03
ST_COLUMN_RANGE = 0x04
ST_ECC_ERROR = 0x06
ST_TIMEOUT = 0x07
ST_PRIOR_WRITE_ERROR = 0x08
NO_RECORD = 0xFF
INJECTED = (ST_READ_ERROR, ST_WRITE_ERROR, ST_ECC_ERROR, ST_TIMEOUT, ST_PRIOR_WRITE_ERROR, NO_RECORD)

HEADER_BYTES = 32
PRECISION = {
    "b64": {"dtype": np.float64, "u": Fraction(1, 2 ** 53), "eta_exponent": -1075},
    "b32": {"dtype": np.float32, "u": Fraction(1, 2 ** 24), "eta_exponent": -150},
}
U64 = Fraction(1, 2 ** 53)


def gamma(count, unit):
    return count * unit / (1 - count * unit)


def underflow_steps(length, alpha, use_old):
    """Count the roundings that can lose up to η each, scaled by what follows them.

    The products are scaled by |α| at writeback, and α ⊗ S and β ⊗ y_old by nothing.
    Every addition is exact when its result is subnormal, so none is counted.
    """
    return length * abs(alpha) + 1 + (1 if use_old else 0)


def above(value):
    """Round a float bound up by one step, so that its own rounding never tightens it."""
    return np.nextafter(value, np.inf)


def read_dump(path):
    data = Path(path).read_bytes()
    records = []
    offset = 0
    while offset < len(data):
        header = data[offset:offset + HEADER_BYTES]
        if header[:4] != b"MWY1":
            raise SystemExit(f"{path}: bad record header at byte {offset}")
        job = int.from_bytes(header[4:8], "little")
        status = header[8]
        b32 = header[9]
        count = int.from_bytes(header[12:16], "little")
        nnz = int.from_bytes(header[24:32], "little")
        size = 4 if b32 else 8
        body = data[offset + HEADER_BYTES:offset + HEADER_BYTES + count * size]
        values = np.frombuffer(body, dtype=np.float32 if b32 else np.float64)
        records.append({"job": job, "status": status, "nnz": nnz, "y": values})
        offset += HEADER_BYTES + count * size
    return records


def load_job(npz, index):
    key = f"j{index}_"
    shape = tuple(int(value) for value in npz[key + "shape"])
    matrix = sp.csr_matrix((npz[key + "data"], npz[key + "indices"], npz[key + "indptr"]), shape=shape)
    return (matrix, npz[key + "x"], npz[key + "y0"], npz[key + "alpha"][()], npz[key + "beta"][()])


# Extended-real evaluation of rows with infinite or NaN inputs

def ext_product(a, b):
    if np.isnan(a) or np.isnan(b):
        return "nan"
    if np.isinf(a) or np.isinf(b):
        if a == 0 or b == 0:
            return "nan"
        return "+inf" if (np.signbit(a) == np.signbit(b)) else "-inf"
    return Fraction(float(a)) * Fraction(float(b))


def ext_scale(factor, value):
    """Scale a class or a Fraction by a float."""
    factor = float(factor)
    if np.isnan(factor) or value == "nan":
        return "nan"
    if isinstance(value, Fraction):
        if not np.isinf(factor):
            return Fraction(factor) * value
        if value == 0:
            return "nan"
        return "+inf" if (factor > 0) == (value > 0) else "-inf"
    if factor == 0:
        return "nan"
    return "+inf" if (value == "+inf") == (factor > 0) else "-inf"


def ext_value(value):
    if np.isfinite(value):
        return Fraction(float(value))
    return value_class(value)


def ext_sum(terms):
    classes = {term for term in terms if not isinstance(term, Fraction)}
    if "nan" in classes or {"+inf", "-inf"} <= classes:
        return "nan"
    if classes:
        return classes.pop()
    return sum(terms, Fraction(0))


def value_class(value):
    if np.isnan(value):
        return "nan"
    if np.isinf(value):
        return "+inf" if value > 0 else "-inf"
    return "finite"


# Row checks

class JobCheck:
    def __init__(self, matrix, x, y0, alpha, beta, prec, y):
        self.matrix = matrix
        self.x = x
        self.y0 = y0
        self.alpha = alpha
        self.beta = beta
        self.prec = prec
        self.y = y
        self.dtype = PRECISION[prec]["dtype"]
        self.unit = PRECISION[prec]["u"]
        self.eta_exponent = PRECISION[prec]["eta_exponent"]
        self.eta = Fraction(1, 2 ** -self.eta_exponent)
        self.largest = float(np.finfo(self.dtype).max)
        self.use_old = beta != 0
        self.lengths = np.diff(matrix.indptr)
        self.failures = []
        self.counts = {"bound": 0, "exact": 0, "special": 0, "zero": 0, "overflow": 0, "exempt": 0}
        self.worst = 0.0
        self.worst_exact = 0.0

    def fail(self, row, text):
        if len(self.failures) < 10:
            self.failures.append(f"row {row}: {text}")
        else:
            self.failures.append(None)

    def row_terms(self, row):
        begin, end = self.matrix.indptr[row], self.matrix.indptr[row + 1]
        return self.matrix.data[begin:end], self.x[self.matrix.indices[begin:end]]

    def classify(self):
        with np.errstate(invalid="ignore"):
            return self.classify_rows()

    def classify_rows(self):
        data = self.matrix.data.astype(np.float64)
        columns = self.matrix.indices
        rows = np.repeat(np.arange(self.matrix.shape[0]), self.lengths)
        bad = ~np.isfinite(data) | ~np.isfinite(self.x.astype(np.float64)[columns])
        special = np.bincount(rows, weights=bad, minlength=self.matrix.shape[0]) > 0
        if not np.isfinite(self.alpha):
            special[:] = True
        if self.use_old:
            special |= ~np.isfinite(self.y0) | (not np.isfinite(self.beta))
        return special

    def nonzero_products(self):
        columns = self.matrix.indices
        rows = np.repeat(np.arange(self.matrix.shape[0]), self.lengths)
        with np.errstate(invalid="ignore"):
            nonzero = (self.matrix.data != 0) & (self.x[columns] != 0)
        return np.bincount(rows, weights=nonzero, minlength=self.matrix.shape[0]).astype(np.int64)

    def float_terms(self):
        with np.errstate(all="ignore"):
            a = self.matrix.astype(np.float64)
            x = self.x.astype(np.float64)
            product = a @ x
            magnitude = abs(a) @ abs(x)
            alpha = float(self.alpha)
            reference = alpha * product
            total = abs(alpha) * magnitude
            if self.use_old:
                old = float(self.beta) * self.y0.astype(np.float64)
                reference = reference + old
                total = total + abs(old)
        return reference, total, magnitude

    def check_special(self, row):
        a, x = self.row_terms(row)
        products = [ext_product(a_value, x_value) for a_value, x_value in zip(a, x)]
        total = ext_sum(products) if products else Fraction(0)
        result = ext_scale(self.alpha, total)
        if self.use_old:
            result = ext_sum([result, ext_scale(self.beta, ext_value(self.y0[row]))])
        expected = result if not isinstance(result, Fraction) else "finite"
        got = value_class(self.y[row])

        # A finite part that can overflow meets the infinities in an order the exact evaluation ignores
        if expected != got and got != "finite" and self.finite_part_overflows(row, a, x):
            self.counts["exempt"] += 1
            return
        self.counts["special"] += 1
        if expected != got:
            self.fail(row, f"expected {expected}, got {float(self.y[row])!r}")

    def finite_part_overflows(self, row, a, x):
        with np.errstate(all="ignore"):
            a = a.astype(np.float64)
            x = x.astype(np.float64)
            finite = np.isfinite(a) & np.isfinite(x)
            part = float(np.sum(np.abs(a[finite] * x[finite])))
            sizes = [part]
            if np.isfinite(self.alpha):
                sizes.append(abs(float(self.alpha)) * part)
            if self.use_old and np.isfinite(self.beta) and np.isfinite(self.y0[row]):
                sizes.append(abs(float(self.beta) * float(self.y0[row])))
        return max(sizes) > self.largest

    def exact_terms(self, row):
        a, x = self.row_terms(row)
        alpha = Fraction(float(self.alpha))
        terms = [alpha * Fraction(float(a_value)) * Fraction(float(x_value)) for a_value, x_value in zip(a, x)]
        if self.use_old:
            terms.append(Fraction(float(self.beta)) * Fraction(float(self.y0[row])))
        return terms

    def check_overflow(self, row):
        terms = [term for term in self.exact_terms(row) if term]
        exact = sum(terms, Fraction(0))
        count = int(self.lengths[row]) + 2
        same_sign = all(term > 0 for term in terms) or all(term < 0 for term in terms)
        if same_sign and abs(exact) * (1 - gamma(count, self.unit)) > Fraction(self.largest):
            self.counts["overflow"] += 1
            expected = "+inf" if exact > 0 else "-inf"
            if value_class(self.y[row]) != expected:
                self.fail(row, f"expected {expected}, got {float(self.y[row])!r}")
        else:
            self.counts["exempt"] += 1

    def check_zero(self, row, nonzero):
        self.counts["zero"] += 1
        if self.y[row] != 0:
            self.fail(row, f"expected a zero, got {float(self.y[row])!r}")
            return
        if nonzero[row] != 0:
            return

        # Every product is a signed zero, so the sign follows from IEEE 754 alone
        a, x = self.row_terms(row)
        negative = len(a) > 0 and bool(np.all(np.signbit(a) != np.signbit(x)))
        negative = bool(np.signbit(self.alpha)) != negative
        if self.use_old:
            old_negative = bool(np.signbit(self.beta)) != bool(np.signbit(self.y0[row]))
            negative = negative and old_negative
        if bool(np.signbit(self.y[row])) != negative:
            self.fail(row, f"zero has the wrong sign ({float(self.y[row])!r})")

    def run(self, exact):
        special = self.classify()
        reference, total, magnitude = self.float_terms()
        nonzero = self.nonzero_products()
        lengths = self.lengths + 2
        with np.errstate(invalid="ignore"):
            y = self.y.astype(np.float64)

        # Bound against SciPy, allowing for its own binary64 rounding
        # The underflow parts are formed with ldexp and rounded up, because 2^-1075 is below
        # the smallest binary64 subnormal and would round to zero on its own.
        with np.errstate(all="ignore"):
            scale = lengths * float(self.unit) / (1 - lengths * float(self.unit))
            scale64 = (lengths + 1) * float(U64) / (1 - (lengths + 1) * float(U64))
            steps = underflow_steps(self.lengths.astype(np.float64), float(self.alpha), self.use_old)
            underflow = (1 + scale) * above(np.ldexp(steps, self.eta_exponent)) \
                + (1 + scale64) * above(np.ldexp(steps, -1075))
            bound = above((scale + scale64) * total + underflow)
            error = abs(y - reference)

        # S is formed before α is applied, so a row whose products alone exceed the range can overflow
        # even when α brings the terms back into it
        overflow = ~special & ~((total <= self.largest) & (magnitude <= self.largest))

        # Take a row as zero only when every term is exactly zero, because a binary64 total of tiny terms
        # can underflow to zero
        zero_terms = (nonzero == 0) | (float(self.alpha) == 0)
        if self.use_old:
            zero_terms &= self.y0 == 0
        zero = ~special & ~overflow & zero_terms
        normal = ~special & ~overflow & ~zero
        bad = normal & ~(error <= bound)
        for row in np.flatnonzero(bad):
            self.fail(int(row), f"{float(y[row])!r} is {error[row]:.3g} from SciPy's {float(reference[row])!r}, "
                                f"bound {bound[row]:.3g}")
        self.counts["bound"] += int(normal.sum())
        with np.errstate(all="ignore"):
            ratio = np.where(normal & (bound > 0), error / np.where(bound > 0, bound, 1), 0)
        self.worst = float(ratio.max()) if ratio.size else 0.0
        for row in np.flatnonzero(special):
            self.check_special(int(row))
        for row in np.flatnonzero(overflow):
            self.check_overflow(int(row))
        for row in np.flatnonzero(zero):
            self.check_zero(int(row), nonzero)

        # Exact rational check
        if exact:
            for row in np.flatnonzero(normal):
                terms = self.exact_terms(int(row))
                exact_value = sum(terms, Fraction(0))
                size = sum(abs(term) for term in terms)
                count = int(self.lengths[row]) + 2
                relative = gamma(count, self.unit)
                steps = underflow_steps(int(self.lengths[row]), Fraction(float(self.alpha)), self.use_old)
                limit = relative * size + (1 + relative) * steps * self.eta
                self.counts["exact"] += 1
                if not np.isfinite(self.y[row]):
                    self.fail(int(row), f"{float(self.y[row])!r} is outside the exact bound of {float(exact_value)!r}")
                    continue
                distance = abs(Fraction(float(self.y[row])) - exact_value)
                self.worst_exact = max(self.worst_exact, float(distance / limit))
                if distance > limit:
                    self.fail(int(row), f"{float(self.y[row])!r} is {float(distance):.3g} from the exact "
                                        f"{float(exact_value)!r}, bound {float(limit):.3g}")
        return [failure for failure in self.failures if failure is not None], len(self.failures)


def check_case(setup_path, dump_path, model_run, exact_limit):
    setup = json.loads(Path(setup_path).read_text())
    npz = np.load(Path(setup_path).parent / setup["npz"])
    records = read_dump(dump_path)
    name = Path(setup_path).stem
    if len(records) != len(setup["jobs"]):
        print(f"[check] {name}: FAIL, {len(records)} dump records for {len(setup['jobs'])} jobs")
        return False
    passed = True
    previous = None
    for index, (job, record) in enumerate(zip(setup["jobs"], records)):
        expect = job["expect_status"]
        status = record["status"]

        # The model knows nothing of injected responses, held reads or SECDED errors, only of planted errors
        if model_run and expect in INJECTED:
            expect = job.get("model_status", ST_OK)

        # Accept the outcomes the specification allows after a write error
        discarded = job.get("or_discarded", False) and status == ST_OK
        prior = status == ST_PRIOR_WRITE_ERROR and previous == ST_WRITE_ERROR
        stopped = job.get("or_no_record", False) and status == NO_RECORD
        previous = status
        if status != expect and not discarded and not prior and not stopped:
            print(f"[check] {name} job {index}: FAIL, status 0x{status:02x}, expected 0x{expect:02x}")
            passed = False
            continue
        if status == NO_RECORD:
            print(f"[check] {name} job {index}: no record, the engine stopped first")
            continue
        if status != ST_OK:
            reason = "as expected" if status == expect else "after the write error of the job before"
            print(f"[check] {name} job {index}: status 0x{status:02x} {reason}")
            continue
        if discarded and expect != ST_OK:
            print(f"[check] {name} job {index}: discarded before it started and run after the resume")
        if record["nnz"] != job["nnz"]:
            print(f"[check] {name} job {index}: FAIL, {record['nnz']} products, expected {job['nnz']}")
            passed = False
        if len(record["y"]) != job["m"]:
            print(f"[check] {name} job {index}: FAIL, {len(record['y'])} rows of y, expected {job['m']}")
            passed = False
            continue
        matrix, x, y0, alpha, beta = load_job(npz, index)
        exact = matrix.nnz <= exact_limit
        check = JobCheck(matrix, x, y0, alpha, beta, job["prec"], record["y"])
        failures, count = check.run(exact)
        summary = ", ".join(f"{value} {key}" for key, value in check.counts.items() if value)
        if failures:
            passed = False
            print(f"[check] {name} job {index}: FAIL, {count} rows wrong ({summary})")
            for failure in failures:
                print(f"[check]   {failure}")
        else:
            worst = f"worst error {check.worst:.3f} of the SciPy bound"
            if exact:
                worst += f", {check.worst_exact:.3f} of the exact bound"
            print(f"[check] {name} job {index}: pass ({summary}; {worst})")
    return passed


# Unit and detail of the model's column range errors

def check_model_records(setup_path, records_path):
    """Hold the lane and walk-order tile that the model names to the packer's planted index."""
    setup = json.loads(Path(setup_path).read_text())
    name = Path(setup_path).stem
    lines = Path(records_path).read_text().splitlines()
    if len(lines) != len(setup["jobs"]):
        print(f"[check] {name}: FAIL, {len(lines)} model records for {len(setup['jobs'])} jobs")
        return False
    passed = True
    for index, (job, line) in enumerate(zip(setup["jobs"], lines)):
        fields = line.split()
        if len(fields) != 4 or not all(field.isdigit() for field in fields) or int(fields[0]) != index:
            print(f"[check] {name} job {index}: FAIL, unparsed model record '{line}'")
            passed = False
            continue
        status, unit, detail = (int(field) for field in fields[1:])
        if status != ST_COLUMN_RANGE or job["expect_status"] != ST_COLUMN_RANGE:
            continue
        if "expect_unit" not in job or "expect_detail" not in job:
            print(f"[check] {name} job {index}: FAIL, COLUMN_RANGE with no planted lane and tile to check")
            passed = False
            continue
        if (unit, detail) != (job["expect_unit"], job["expect_detail"]):
            print(f"[check] {name} job {index}: FAIL, the model names lane {unit} and tile {detail}, "
                  f"the plant lane {job['expect_unit']} and tile {job['expect_detail']}")
            passed = False
            continue
        print(f"[check] {name} job {index}: COLUMN_RANGE on lane {unit} in tile {detail}, as planted")
    return passed


# Per-nonzero accounting of the model

def check_accounting(setup_path, products_path):
    """Every nonzero of A is formed by the model exactly once, in its own row and column, with its own value."""
    setup = json.loads(Path(setup_path).read_text())
    npz = np.load(Path(setup_path).parent / setup["npz"])
    records = read_dump(setup_path.with_suffix(".model.y.bin"))
    formed = {}
    for line in Path(products_path).read_text().splitlines():
        job, row, column, bits = line.split()
        formed.setdefault(int(job), []).append((int(row), int(column), int(bits, 16)))
    name = Path(setup_path).stem
    passed = True
    for index, record in enumerate(records):
        if record["status"] != ST_OK:
            continue
        matrix = load_job(npz, index)[0]
        rows = np.repeat(np.arange(matrix.shape[0]), np.diff(matrix.indptr))
        unsigned = np.uint64 if matrix.dtype == np.float64 else np.uint32
        bits = matrix.data.view(unsigned).astype(np.uint64)
        expected = sorted(zip(rows.tolist(), matrix.indices.tolist(), bits.tolist()))
        got = sorted(formed.get(index, []))
        if got == expected:
            print(f"[check] {name} job {index}: each of {len(expected)} nonzeros formed once in its row")
            continue
        passed = False
        missing = sorted(set(expected) - set(got))
        extra = sorted(set(got) - set(expected))
        first = (missing or extra or [None])[0]
        print(f"[check] {name} job {index}: FAIL, the model formed {len(got)} products for {len(expected)} nonzeros "
              f"({len(missing)} missing, {len(extra)} unknown, first {first})")
    return passed


def check_setup(setup_path, args):
    name = setup_path.stem
    dump = args.y
    passed = True
    if args.run_model:
        setup = json.loads(setup_path.read_text())
        dump = setup_path.with_suffix(".model.y.bin")
        command = [str(args.run_model), "--build", setup["build"], "--img", str(setup_path.with_suffix(".img")),
                   "--out", str(dump)] + [str(job["desc_addr"]) for job in setup["jobs"]]
        products = setup_path.with_suffix(".products.txt")
        records = setup_path.with_suffix(".model.records.txt")
        command[1:1] = ["--records", str(records)]
        if args.accounting:
            command[1:1] = ["--products", str(products)]
        print(f"[check] {name}: running the reference model", flush=True)
        run = subprocess.run(command)
        if run.returncode:
            print(f"[check] {name}: FAIL, the model exited with {run.returncode}")
            return False
        passed &= check_model_records(setup_path, records)
        if args.accounting:
            passed &= check_accounting(setup_path, products)
    passed &= check_case(setup_path, dump, bool(args.run_model), args.exact_limit)
    return passed


def main():
    parser = argparse.ArgumentParser(description="Check Mweru-SpMV y results against SciPy and exact sums")
    parser.add_argument("setup", nargs="+", type=Path, help="case setup files (<case>.json)")
    parser.add_argument("--y", type=Path, help="y dump to check (one setup only)")
    parser.add_argument("--run-model", type=Path, metavar="BIN", help="run the reference model driver first")
    parser.add_argument("--exact-limit", type=int, default=5000, help="largest job checked with fractions")
    parser.add_argument("--accounting", action="store_true",
                        help="with --run-model, check that the model forms every nonzero once in its row")
    parser.add_argument("--stamp", metavar="SUFFIX",
                        help="touch <case>SUFFIX beside each setup whose check passes, and go on past a crash")
    args = parser.parse_args()
    if args.y and len(args.setup) != 1:
        parser.error("--y takes one setup")
    if not args.y and not args.run_model:
        parser.error("give --y or --run-model")

    passed = True
    for setup_path in args.setup:
        if not args.stamp:
            passed &= check_setup(setup_path, args)
            continue

        # Stamp each case that passes, so that one call checks many cases
        stamp = setup_path.with_suffix(args.stamp)
        stamp.unlink(missing_ok=True)
        try:
            case_passed = check_setup(setup_path, args)
        except (Exception, SystemExit) as error:
            print(f"[check] {setup_path.stem}: FAIL, the check stopped: {error}", flush=True)
            case_passed = False
        if case_passed:
            stamp.touch()
        passed &= case_passed
    print("[check] PASS" if passed else "[check] FAIL", flush=True)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
