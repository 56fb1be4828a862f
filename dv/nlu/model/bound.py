#!/usr/bin/env python3
"""Enumerations behind the nonlinear unit's error bound."""

import sys
from fractions import Fraction
from pathlib import Path

import mpmath
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nlu_num as num  # noqa: E402

# figures as the specification states them
DOC_TABLE_ENTRIES = 928
DOC_DELTA = Fraction(25, 32)
DOC_RHO = Fraction(1, 1 << 23) * (1 + Fraction(1, 1 << 22))
DOC_EPSILON_Q15 = {"SIGMOID": "0.00391", "TANH": "0.00391", "SOFTMAX": "0.1016"}
DOC_VECTOR_MAX = 262_144
DOC_R_RANGE = ((1 << 24) + 1, 1 << 25)

EXP_SAMPLES_PER_CHUNK = 1 << 18
EXACT_SAMPLES = 4000
RATIO_SAMPLES = 20000


class Report:
    def __init__(self):
        self.failures = []

    def check(self, ok, message):
        status = "ok  " if ok else "FAIL"
        print(f"{status} {message}")
        if not ok:
            self.failures.append(message)


def check_tables(report):
    count = 0
    worst = mpmath.mpf(0)
    closest_tie = mpmath.mpf(1)
    bad = []
    with mpmath.workdps(num.DIGITS):
        half = mpmath.mpf(1) / 2
        for table, values in enumerate(num.TABLES):
            for index, entry in enumerate(values):
                count += 1
                exact = num.exact_factor(table, index)
                error = abs(entry - exact)
                worst = max(worst, error)
                closest_tie = min(closest_tie, abs(error - half))
                if error > half or error == half or entry > 1 << num.FACTOR_BITS:
                    bad.append((table, index))
            if values[0] != 1 << num.FACTOR_BITS:
                bad.append((table, 0))
    report.check(not bad, f"tables: {count} entries within 1/2 of 2^40 times the exact factor, "
                          f"none above 2^40, entry 0 exactly 2^40 (bad: {bad[:5]})")
    print(f"     largest table error {mpmath.nstr(worst, 12)}, "
          f"closest to a tie by {mpmath.nstr(closest_tie, 6)} units of 2^-40")
    report.check(count == DOC_TABLE_ENTRIES,
                 f"table entry count {count} against the documented {DOC_TABLE_ENTRIES}")


def derive_delta():
    # p_0 = b_0 is off by at most 1/2, and each of four products adds at most 1
    error = Fraction(1, 2)
    for _ in range(4):
        error = error + Fraction(1, 2) + Fraction(1, 2)
    return error / 16 + Fraction(1, 2)


def epsilon(function, q, n=1):
    delta = derive_delta() / (1 << 36)
    factor = {"SIGMOID": 1, "TANH": 2, "SOFTMAX": n}[function]
    return (1 << q) * (factor * delta + DOC_RHO)


def check_constants(report):
    delta = derive_delta()
    report.check(delta == DOC_DELTA, f"delta recomputed as {delta}, documented {DOC_DELTA}")

    # ratio stage, the two sides of the derivation
    above = Fraction(1, 1 << 23) / (1 - Fraction(1, 1 << 23))
    below = Fraction(1, 1 << 24) + Fraction(1, 1 << 25)
    report.check(above <= DOC_RHO and below <= DOC_RHO,
                 f"rho covers 2^-23/(1-2^-23) = {float(above):.12e} and "
                 f"2^-24+2^-25 = {float(below):.12e}, rho = {float(DOC_RHO):.12e}")

    tail = mpmath.ldexp(mpmath.exp(-32), 36)
    report.check(tail < mpmath.mpf("0.001") and tail < float(delta),
                 f"exp error for u >= 32 is {mpmath.nstr(tail, 6)}")

    for name, documented in DOC_EPSILON_Q15.items():
        n = DOC_VECTOR_MAX if name == "SOFTMAX" else 1
        value = epsilon(name, 15, n)
        digits = len(documented.split(".")[1])
        shown = f"{float(value):.{digits}f}"
        report.check(shown == documented,
                     f"epsilon {name} at Q = 15 is {float(value):.7f}, documented {documented}")
    largest = epsilon("SOFTMAX", 15, DOC_VECTOR_MAX)
    report.check(largest < Fraction(1, 2), f"largest epsilon {float(largest):.6f} below 1/2")
    report.check(DOC_VECTOR_MAX * (1 << 36) < 1 << 55, "largest softmax sum below 2^55")


def multiply_round(p, b):
    """(p * b + 2^39) >> 40 for p, b <= 2^40 in int64 pieces."""
    high = b >> 20
    low = b & ((1 << 20) - 1)
    return (p * high + ((p * low + (1 << 39)) >> 20)) >> 20


def exp_array(u):
    tables = [np.asarray(t, dtype=np.int64) for t in num.TABLES]
    fields = [(u >> 31) & 0x1F, (u >> 23) & 0xFF, (u >> 15) & 0xFF, (u >> 7) & 0xFF, u & 0x7F]
    product = tables[0][fields[0]]
    for table, field in zip(tables[1:], fields[1:]):
        product = multiply_round(product, table[field])
    return (product + 8) >> 4


def check_exp(report):
    rng = np.random.default_rng(1)
    delta = float(DOC_DELTA)
    worst, worst_u, total = 0.0, 0, 0
    scale = np.longdouble(2) ** 36
    for chunk in range(32):
        base = np.int64(chunk) << 31
        low = rng.integers(0, 1 << 31, EXP_SAMPLES_PER_CHUNK, dtype=np.int64)
        corners = np.array([0, 1, (1 << 31) - 1, 1 << 30, (1 << 23) - 1, (1 << 15) - 1,
                            (1 << 7) - 1, 0x7F7F7F7F & ((1 << 31) - 1)], dtype=np.int64)
        for field_shift, field_bits in ((23, 8), (15, 8), (7, 8), (0, 7)):
            # every value of one field, the others all ones
            values = np.arange(1 << field_bits, dtype=np.int64) << field_shift
            rest = ((1 << 31) - 1) & ~(((1 << field_bits) - 1) << field_shift)
            corners = np.concatenate([corners, values, values | rest])
        u = base + np.concatenate([low, corners])
        got = exp_array(u)
        reference = scale * np.exp(-u.astype(np.longdouble) / np.longdouble(2) ** 31)
        error = np.abs(got.astype(np.longdouble) - reference)
        at = int(np.argmax(error))
        total += u.size
        if float(error[at]) > worst:
            worst, worst_u = float(error[at]), int(u[at])

    # the vector path must agree with the integer stage functions
    spot = rng.integers(0, 1 << 36, EXACT_SAMPLES, dtype=np.int64)
    mismatches = sum(int(e) != num.exp(int(s)) for s, e in zip(spot, exp_array(spot)))
    report.check(mismatches == 0, f"vector exp matches nlu_num.exp on {EXACT_SAMPLES} arguments")

    # the extended-precision reference against 60 digits
    slack = 0.0
    with mpmath.workdps(num.DIGITS):
        for value in spot[:EXACT_SAMPLES // 4].tolist():
            exact = mpmath.ldexp(mpmath.exp(-mpmath.ldexp(value, -31)), 36)
            approx = scale * np.exp(-np.longdouble(value) / np.longdouble(2) ** 31)
            slack = max(slack, abs(float(exact - mpmath.mpf(str(approx)))))
    report.check(slack < 1e-4, f"extended-precision reference within {slack:.2e} of 60 digits")
    report.check(worst + slack <= delta,
                 f"exp: {total} arguments, largest |E - 2^36 e^-u| = {worst:.6f} "
                 f"at U = {worst_u:#x}, delta = {delta}")
    report.check(num.exp(1 << 36) == 0 and num.exp((1 << 36) - 1) >= 0, "exp is 0 from U = 2^36")
    report.check(num.exp(0) == 1 << 36, "exp(0) is exactly 2^36")


def check_reciprocal(report):
    mantissa = np.arange(1 << 23, 1 << 24, dtype=np.int64)
    reciprocal = (1 << 48) // mantissa
    low_ok = reciprocal * mantissa <= 1 << 48
    high_ok = (reciprocal + 1) * mantissa > 1 << 48
    ok = bool(low_ok.all() and high_ok.all())
    report.check(ok, f"reciprocal: R = floor(2^48/Mn) for all {mantissa.size} Mn in [2^23, 2^24)")
    lowest, highest = int(reciprocal.min()), int(reciprocal.max())
    report.check((lowest, highest) == DOC_R_RANGE,
                 f"R ranges over {lowest:#x}..{highest:#x}, documented "
                 f"{DOC_R_RANGE[0]:#x}..{DOC_R_RANGE[1]:#x}")
    remainder = (1 << 48) - reciprocal * mantissa
    worst = float((remainder / mantissa).max())
    print(f"     largest 2^48/Mn - R = {worst:.9f}")
    samples = np.random.default_rng(2).integers(1 << 23, 1 << 24, 2000)
    report.check(all(num.recip(int(m) << 13)[2] == (1 << 48) // int(m) for m in samples),
                 "nlu_num.recip agrees with the enumeration")


def check_ratio(report):
    rng = np.random.default_rng(3)
    worst = Fraction(0)
    bad = 0
    for _ in range(RATIO_SAMPLES):
        bits = int(rng.integers(37, 56))
        s = int(rng.integers(1 << (bits - 1), 1 << min(bits, 55))) if bits > 37 else \
            int(rng.integers(1 << 36, 1 << 37))
        n = int(rng.integers(0, s + 1)) if rng.random() < 0.9 else s
        e, mantissa, reciprocal = num.recip(s)
        a = n >> (e - 2)
        if not (13 <= e <= 31 and a < 1 << 26 and a * reciprocal < 1 << 51):
            bad += 1
        error = abs(Fraction(a * reciprocal, 1 << 50) - Fraction(n, s))
        worst = max(worst, error)
    report.check(bad == 0 and worst <= DOC_RHO,
                 f"ratio: {RATIO_SAMPLES} sampled (N, S), stage ranges hold, largest |v - N/S| "
                 f"= {float(worst):.6e} <= rho")


def main():
    report = Report()
    check_tables(report)
    check_constants(report)
    check_reciprocal(report)
    check_exp(report)
    check_ratio(report)
    if report.failures:
        print(f"nlu-bound: {len(report.failures)} check(s) failed")
        return 1
    print("nlu-bound: every check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
