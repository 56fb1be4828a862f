"""Bit-exact arithmetic of the nonlinear unit's evaluation stages."""

import mpmath
import numpy as np

SIGMOID = 0
TANH = 1
SOFTMAX_C = 2
SOFTMAX_S = 3
FUNCTION_NAMES = {"sigmoid": SIGMOID, "tanh": TANH, "softmax_c": SOFTMAX_C, "softmax_s": SOFTMAX_S}

DIGITS = 60
FACTOR_BITS = 40
EXP_BITS = 36
ARG_BITS = 31
ONE = 1 << EXP_BITS
EXP_LIMIT = 1 << 36
SAT_BIT = 16

# (index bits, index weight as a power of two in units of 2^-31)
TABLE_LAYOUT = ((5, 31), (8, 23), (8, 15), (8, 7), (7, 0))


def exact_factor(table, index):
    """2^40 * e^-(index * weight) as an mpmath value at 60 digits."""
    _, shift = TABLE_LAYOUT[table]
    with mpmath.workdps(DIGITS):
        return mpmath.ldexp(mpmath.exp(-mpmath.ldexp(index, shift - ARG_BITS)), FACTOR_BITS)


def _round_nearest(value):
    with mpmath.workdps(DIGITS):
        return int(mpmath.floor(value + mpmath.mpf(1) / 2))


def _build_tables():
    tables = []
    for table, (bits, _) in enumerate(TABLE_LAYOUT):
        tables.append(tuple(_round_nearest(exact_factor(table, i)) for i in range(1 << bits)))
    return tuple(tables)


TABLES = _build_tables()
T0, T1, T2, T3, T4 = TABLES


def exp_fields(u):
    return (u >> 31) & 0x1F, (u >> 23) & 0xFF, (u >> 15) & 0xFF, (u >> 7) & 0xFF, u & 0x7F


def exp_stages(u):
    """(p1, p2, p3, p4, E) of exp(U); all zero when U >= 2^36."""
    if u < 0:
        raise ValueError("exp argument is negative")
    if u >= EXP_LIMIT:
        return 0, 0, 0, 0, 0
    i, c1, c2, c3, c4 = exp_fields(u)
    half = 1 << (FACTOR_BITS - 1)
    p1 = (T0[i] * T1[c1] + half) >> FACTOR_BITS
    p2 = (p1 * T2[c2] + half) >> FACTOR_BITS
    p3 = (p2 * T3[c3] + half) >> FACTOR_BITS
    p4 = (p3 * T4[c4] + half) >> FACTOR_BITS
    return p1, p2, p3, p4, (p4 + 8) >> 4


def exp(u):
    return exp_stages(u)[4]


def recip(s):
    """(e, Mn, R) of the normalized denominator S."""
    if not ONE <= s < (1 << 55):
        raise ValueError(f"denominator {s:#x} out of range")
    e = max(s.bit_length(), 37) - 24
    mantissa = s >> e
    return e, mantissa, (1 << 48) // mantissa


def ratio_stages(n, s, q):
    """(A, P, r) of ratio(N, S) at Q fraction bits, before sign and zero point."""
    if not 0 <= n <= s:
        raise ValueError("numerator out of range")
    e, _, reciprocal = recip(s)
    a = n >> (e - 2)
    p = a * reciprocal
    return a, p, (p + (1 << (49 - q))) >> (50 - q)


def code_limits(out16):
    return (-32768, 32767) if out16 else (-128, 127)


def saturate(value, out16):
    low, high = code_limits(out16)
    if value < low:
        return low, True
    if value > high:
        return high, True
    return value, False


def ratio(n, s, neg, q, zy, out16):
    """(code, saturated) of ratio(N, S, neg)."""
    r = ratio_stages(n, s, q)[2]
    return saturate((-r if neg else r) + zy, out16)


def sigmoid_argument(x, m, k, zx):
    d = x - zx
    return d, (m * abs(d)) << (31 - k)


def tanh_argument(x, m, k, zx):
    d = x - zx
    return d, (m * abs(d)) << (32 - k)


def sigmoid_code(x, m, k, zx, q, zy, out16):
    d, u = sigmoid_argument(x, m, k, zx)
    e = exp(u)
    return ratio(ONE if d >= 0 else e, ONE + e, False, q, zy, out16)


def tanh_code(x, m, k, zx, q, zy, out16):
    d, u = tanh_argument(x, m, k, zx)
    e = exp(u)
    return ratio(ONE - e, ONE + e, d < 0, q, zy, out16)


def pointwise_code(func, x, m, k, zx, q, zy, out16):
    if func == SIGMOID:
        return sigmoid_code(x, m, k, zx, q, zy, out16)
    if func == TANH:
        return tanh_code(x, m, k, zx, q, zy, out16)
    raise ValueError("not a pointwise function")


def softmax_argument(d, m, k):
    return (m * d) << (31 - k)


def softmax_exp_table(m, k):
    """E[d] for d = 0..255."""
    return [exp(softmax_argument(d, m, k)) for d in range(256)]


def pattern_to_code(pattern):
    return pattern - 256 if pattern & 0x80 else pattern


def table_entry(code, saturated):
    return (int(saturated) << SAT_BIT) | (code & 0xFFFF)


def entry_code(entry):
    code = entry & 0xFFFF
    return code - 0x10000 if code & 0x8000 else code


def descriptor_table(func, m, k, zx, q, zy, out16):
    """The 256 table entries as the hardware stores them."""
    if func in (SOFTMAX_C, SOFTMAX_S):
        return softmax_exp_table(m, k)
    return [table_entry(*pointwise_code(func, pattern_to_code(p), m, k, zx, q, zy, out16))
            for p in range(256)]


def pointwise_lookup(table, x):
    """Codes and saturation flags of an int8 array through a pointwise table."""
    entries = np.asarray(table, dtype=np.int64)[np.asarray(x).astype(np.uint8)]
    codes = entries & 0xFFFF
    codes = np.where(codes >= 0x8000, codes - 0x10000, codes)
    return codes, (entries >> SAT_BIT) & 1 == 1


def bitlen_array(values):
    values = np.asarray(values, dtype=np.int64)
    length = np.zeros(values.shape, dtype=np.int64)
    rest = values.copy()
    for shift in (32, 16, 8, 4, 2, 1):
        over = (rest >> shift) > 0
        length += np.where(over, shift, 0)
        rest = np.where(over, rest >> shift, rest)
    return length + (rest > 0)


def ratio_array(n, s, q, zy, out16):
    """Vectorized ratio(N, S, 0): codes and saturation flags."""
    n = np.asarray(n, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    e = np.maximum(bitlen_array(s), 37) - 24
    reciprocal = (1 << 48) // (s >> e)
    r = ((n >> (e - 2)) * reciprocal + (1 << (49 - q))) >> (50 - q)
    low, high = code_limits(out16)
    value = r + zy
    return np.clip(value, low, high), (value < low) | (value > high)


def softmax_vectors(x, m, k, q, zy, out16, exp_table=None):
    """Softmax of int8 vectors along the last axis: codes, flags and the sums S."""
    x = np.asarray(x, dtype=np.int64)
    if exp_table is None:
        exp_table = softmax_exp_table(m, k)
    terms = np.asarray(exp_table, dtype=np.int64)[x.max(axis=-1, keepdims=True) - x]
    sums = terms.sum(axis=-1, keepdims=True)
    codes, flags = ratio_array(terms, np.broadcast_to(sums, terms.shape), q, zy, out16)
    return codes, flags, sums[..., 0]


def softmax_vector(x, m, k, q, zy, out16):
    """Codes and saturation flags of one vector, with Python integers throughout."""
    xmax = max(x)
    terms = [exp(softmax_argument(xmax - v, m, k)) for v in x]
    total = sum(terms)
    return [ratio(t, total, False, q, zy, out16) for t in terms]
