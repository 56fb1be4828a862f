#!/usr/bin/env python3
"""Expected values of the evaluator's unit tests, from the model's stage functions.

The tables and the reciprocal mantissas are enumerated in full. The exponential,
the ratio and the table fills take arguments from domains far too wide to
enumerate (2^36 exponential arguments, and numerators, denominators and output
formats for the ratio), so they get corner arguments and random draws only.
"""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "nlu" / "model"))

import nlu_num as num  # noqa: E402

MANT_LOW = 1 << 23
MANT_HIGH = 1 << 24
SUM_LIMIT = 1 << 55
EXP_LIMIT = 1 << 36
FUNC_CODES = (num.SIGMOID, num.TANH, num.SOFTMAX_C, num.SOFTMAX_S)


def write_tables(out):
    lines = []
    for table, values in enumerate(num.TABLES):
        for index, value in enumerate(values):
            lines.append(f"{table:x} {index:x} {value:x}")
    (out / "tables.txt").write_text("\n".join(lines) + "\n")
    return len(lines)


def exp_arguments(rng, count):
    args = []
    # each table entry alone, the other fields at index 0
    for shift, bits in ((31, 5), (23, 8), (15, 8), (7, 8), (0, 7)):
        args += [i << shift for i in range(1 << bits)]
    # every field at its largest index, and the edges of the domain
    args += [EXP_LIMIT - 1, EXP_LIMIT, EXP_LIMIT + 1, (1 << 37) - 1, 1, 0x7FFFFFFF, 0x80000000]
    for _ in range(count):
        bits = rng.randint(1, 37)
        args.append(rng.randrange(0, 1 << bits))
    return args


def write_exp(out, rng, count):
    args = exp_arguments(rng, count)
    lines = [f"{u:x} {num.exp(u):x}" for u in args]
    (out / "exp.txt").write_text("\n".join(lines) + "\n")
    return len(lines)


def write_mantissas(out):
    values = [num.recip(m << 13)[2] for m in range(MANT_LOW, MANT_HIGH)]
    (out / "recip_mn.hex").write_text("\n".join(f"{r:07x}" for r in values) + "\n")
    return len(values)


def random_sum(rng):
    bits = rng.randint(37, 55)
    low = 1 << 36 if bits == 37 else 1 << (bits - 1)
    return rng.randrange(low, 1 << bits)


def write_sums(out, rng, count):
    sums = [1 << 36, (1 << 37) - 1, 1 << 37, SUM_LIMIT - 1, (1 << 54), (1 << 38) + 1]
    sums += [(m << 13) | rng.randrange(0, 1 << 13) for m in (MANT_LOW, MANT_HIGH - 1)]
    sums += [random_sum(rng) for _ in range(count)]
    lines = []
    for s in sums:
        e, _, r = num.recip(s)
        lines.append(f"{s:x} {e:x} {r:x}")
    (out / "recip.txt").write_text("\n".join(lines) + "\n")
    return len(lines)


def ratio_cases(rng, count):
    cases = []
    for s in (1 << 36, (1 << 37) - 1, 1 << 37, SUM_LIMIT - 1, 1 << 54):
        for n in (0, 1, min(s, 1 << 36), s if s <= 1 << 36 else 1 << 36):
            for q in (0, 7, 15):
                for neg in (0, 1):
                    for out16, zy in ((0, 0), (0, 127), (0, -128), (1, 0), (1, 32767), (1, -32768)):
                        cases.append((n, s, neg, q, zy, out16))
    for _ in range(count):
        s = random_sum(rng)
        n = rng.randint(0, min(s, 1 << 36))
        if rng.random() < 0.1:
            n = min(s, 1 << 36)
        out16 = rng.randint(0, 1)
        low, high = num.code_limits(out16)
        zy = 0 if rng.random() < 0.3 else rng.randint(low, high)
        cases.append((n, s, rng.randint(0, 1), rng.randint(0, 15), zy, out16))
    return cases


def write_ratio(out, rng, count):
    lines = []
    for n, s, neg, q, zy, out16 in ratio_cases(rng, count):
        e, _, r = num.recip(s)
        code, sat = num.ratio(n, s, bool(neg), q, zy, out16)
        lines.append(f"{n:x} {neg} {e:x} {r:x} {q:x} {zy & 0xFFFF:x} {out16} "
                     f"{code & 0xFFFF:x} {int(sat)}")
    (out / "ratio.txt").write_text("\n".join(lines) + "\n")
    return len(lines)


def fill_requests(rng, count):
    reqs = []
    # corners of the scale, zero points and format
    for func in FUNC_CODES:
        for m, k in ((1, 31), (65535, 0), (1, 0), (65535, 31), (23170, 12)):
            zx = rng.choice((-128, 127, 0))
            out16 = rng.randint(0, 1)
            low, high = num.code_limits(out16)
            reqs.append((func, out16, rng.choice((0, 15)), zx, rng.choice((low, high, 0)), m, k))
    for _ in range(count):
        out16 = rng.randint(0, 1)
        low, high = num.code_limits(out16)
        zy = 0 if rng.random() < 0.3 else rng.randint(low, high)
        reqs.append((rng.choice(FUNC_CODES), out16, rng.randint(0, 15), rng.randint(-128, 127), zy,
                     rng.randint(1, 65535), rng.randint(0, 31)))
    return reqs


def write_fills(out, rng, count):
    reqs = fill_requests(rng, count)
    req_lines = []
    entry_lines = []
    for func, out16, q, zx, zy, m, k in reqs:
        req_lines.append(f"{func} {out16} {q:x} {zx & 0xFF:x} {zy & 0xFFFF:x} {m:x} {k:x}")
        entry_lines += [f"{v:x}" for v in num.descriptor_table(func, m, k, zx, q, zy, out16)]
    (out / "fill_req.txt").write_text("\n".join(req_lines) + "\n")
    (out / "fill_entries.hex").write_text("\n".join(entry_lines) + "\n")
    return len(reqs)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--exp-draws", type=int, default=200000)
    parser.add_argument("--sum-draws", type=int, default=100000)
    parser.add_argument("--ratio-draws", type=int, default=200000)
    parser.add_argument("--fill-draws", type=int, default=60)
    parser.add_argument("--skip-mantissas", action="store_true")
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    print(f"tables: {write_tables(args.out)} entries")
    print(f"exp: {write_exp(args.out, rng, args.exp_draws)} arguments")
    if not args.skip_mantissas:
        print(f"recip: {write_mantissas(args.out)} mantissas")
    print(f"recip: {write_sums(args.out, rng, args.sum_draws)} sums")
    print(f"ratio: {write_ratio(args.out, rng, args.ratio_draws)} cases")
    print(f"fill: {write_fills(args.out, rng, args.fill_draws)} requests")
    return 0


if __name__ == "__main__":
    sys.exit(main())
