"""Transaction-level reference model of the nonlinear unit."""

import sys
from dataclasses import dataclass, field
from fractions import Fraction
from pathlib import Path

import mpmath
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nlu_num as num  # noqa: E402

ADDRESS_LIMIT = 0xFFFF_FFFF
WORD_BYTES = 16
SLOTS = 8
VECTOR_MAX = 262_144

CAUSE_OK = 0
CAUSE_SLVERR = 3
CAUSE_DECERR = 4
CAUSE_ABORTED = 5
CAUSE_CANCELLED = 6

ERR_MALFORMED = 1 << 0
ERR_BIT = {CAUSE_SLVERR: 1 << 3, CAUSE_DECERR: 1 << 4, CAUSE_ABORTED: 1 << 5}
IRQ_DONE = 1 << 0
IRQ_ERROR = 1 << 1

CHECK_ERROR_PENDING = 1
CHECK_NO_SLOT = 2
CHECK_RESERVED = 3
CHECK_FUNCTION = 4
CHECK_SHAPE = 5
CHECK_SCALE = 6
CHECK_ZERO_POINT = 7
CHECK_ADDRESS_WRAP = 8
CHECK_OVERLAP = 9

DIMENSION_MAX = 512
CHANNELS_MAX = 1024
K_MAX = 31
Q_MAX = 15

WORD_NAMES = (
    "in_base",
    "out_base",
    "in_row_pitch",
    "in_ch_pitch",
    "out_row_pitch",
    "out_ch_pitch",
    "shape",
    "channels",
    "func",
    "scale",
    "out_zero",
    "tag",
)

# legal bits of the staging words
SHAPE_MASK = 0x03FF_03FF
CHANNELS_MASK = 0x0000_07FF
FUNC_MASK = 0x00FF_1F17
SCALE_MASK = 0x003F_FFFF
OUT_ZERO_MASK = 0x0000_FFFF
TAG_MASK = 0x0000_FFFF

EXACT_DIGITS = 40


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Descriptor:
    in_base: int = 0
    out_base: int = 0
    in_row_pitch: int = 0
    in_ch_pitch: int = 0
    out_row_pitch: int = 0
    out_ch_pitch: int = 0
    shape: int = 0
    channels: int = 0
    func: int = 0
    scale: int = 0
    out_zero: int = 0
    tag: int = 0

    @classmethod
    def from_words(cls, words):
        return cls(*[int(word) & 0xFFFF_FFFF for word in words])

    def words(self):
        return [getattr(self, name) & 0xFFFF_FFFF for name in WORD_NAMES]

    @classmethod
    def build(cls, function, width, height, channels, out16=False, q=0, zx=0, m=1, k=0, zy=0,
              tag=0):
        desc = cls()
        desc.shape = (height << 16) | width
        desc.channels = channels
        desc.func = ((zx & 0xFF) << 16) | (q << 8) | (int(out16) << 4) | function
        desc.scale = (k << 16) | m
        desc.out_zero = zy & 0xFFFF
        desc.tag = tag
        return desc

    @property
    def width(self):
        return self.shape & 0x3FF

    @property
    def height(self):
        return (self.shape >> 16) & 0x3FF

    @property
    def channel_count(self):
        return self.channels & 0x7FF

    @property
    def function(self):
        return self.func & 0x7

    @property
    def out16(self):
        return bool(self.func >> 4 & 1)

    @property
    def out_bytes(self):
        return 2 if self.out16 else 1

    @property
    def q(self):
        return (self.func >> 8) & 0x1F

    @property
    def zx(self):
        return to_signed(self.func >> 16, 8)

    @property
    def m(self):
        return self.scale & 0xFFFF

    @property
    def k(self):
        return (self.scale >> 16) & 0x3F

    @property
    def zy(self):
        return to_signed(self.out_zero, 16)

    @property
    def tag_value(self):
        return self.tag & 0xFFFF

    def input_range(self):
        last = (self.in_base + (self.channel_count - 1) * self.in_ch_pitch
                + (self.height - 1) * self.in_row_pitch + self.width - 1)
        return self.in_base, last

    def output_range(self):
        last = (self.out_base + (self.channel_count - 1) * self.out_ch_pitch
                + (self.height - 1) * self.out_row_pitch + self.out_bytes * self.width - 1)
        return self.out_base, last

    def exactly_in_place(self):
        return (self.in_base == self.out_base and self.in_row_pitch == self.out_row_pitch
                and self.in_ch_pitch == self.out_ch_pitch and not self.out16)

    def vector_length(self):
        if self.function == num.SOFTMAX_C:
            return self.channel_count
        if self.function == num.SOFTMAX_S:
            return self.height * self.width
        return 1

    def passes(self):
        return 3 if self.function in (num.SOFTMAX_C, num.SOFTMAX_S) else 1


def overlaps(first, second):
    return first[0] <= second[1] and second[0] <= first[1]


def check_push(desc, err_status=0, draining=False, slots_taken=0):
    """Code of the first push check that refuses desc, or 0."""
    if err_status or draining:
        return CHECK_ERROR_PENDING
    if slots_taken >= SLOTS:
        return CHECK_NO_SLOT
    if (desc.shape & ~SHAPE_MASK or desc.channels & ~CHANNELS_MASK or desc.func & ~FUNC_MASK
            or desc.scale & ~SCALE_MASK or desc.out_zero & ~OUT_ZERO_MASK
            or desc.tag & ~TAG_MASK):
        return CHECK_RESERVED
    if desc.function > num.SOFTMAX_S:
        return CHECK_FUNCTION
    if not (1 <= desc.width <= DIMENSION_MAX and 1 <= desc.height <= DIMENSION_MAX
            and 1 <= desc.channel_count <= CHANNELS_MAX):
        return CHECK_SHAPE
    if desc.m == 0 or desc.k > K_MAX or desc.q > Q_MAX:
        return CHECK_SCALE
    if not desc.out16 and not -128 <= desc.zy <= 127:
        return CHECK_ZERO_POINT
    if desc.input_range()[1] > ADDRESS_LIMIT or desc.output_range()[1] > ADDRESS_LIMIT:
        return CHECK_ADDRESS_WRAP
    if overlaps(desc.input_range(), desc.output_range()) and not desc.exactly_in_place():
        return CHECK_OVERLAP
    return 0


# memory


class Memory:
    """Sparse byte memory in 4 KiB pages. Reading a byte that holds no value raises."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def copy(self):
        other = Memory()
        other.pages = {n: (d.copy(), v.copy()) for n, (d, v) in self.pages.items()}
        return other

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = (np.zeros(self.PAGE, dtype=np.uint8), np.zeros(self.PAGE, dtype=bool))
            self.pages[number] = page
        return page

    def write(self, address, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        self.scatter(address + np.arange(data.size, dtype=np.int64), data)

    def read(self, address, length):
        return self.gather(address + np.arange(length, dtype=np.int64))

    def _groups(self, addresses):
        pages = addresses >> 12
        order = np.argsort(pages, kind="stable")
        bounds = np.flatnonzero(np.diff(pages[order])) + 1
        for chunk in np.split(order, bounds):
            if chunk.size:
                yield int(pages[chunk[0]]), chunk

    def gather(self, addresses):
        addresses = np.asarray(addresses, dtype=np.int64)
        flat = addresses.ravel()
        result = np.zeros(flat.size, dtype=np.uint8)
        for number, chunk in self._groups(flat):
            page = self.pages.get(number)
            offsets = flat[chunk] & (self.PAGE - 1)
            if page is None or not page[1][offsets].all():
                missing = flat[chunk][0] if page is None else flat[chunk][~page[1][offsets]][0]
                raise KeyError(f"read of a byte without a value at 0x{int(missing):08x}")
            result[chunk] = page[0][offsets]
        return result.reshape(addresses.shape)

    def scatter(self, addresses, values):
        flat = np.asarray(addresses, dtype=np.int64).ravel()
        values = np.asarray(values, dtype=np.uint8).ravel()
        for number, chunk in self._groups(flat):
            data, valid = self._page(number)
            offsets = flat[chunk] & (self.PAGE - 1)
            data[offsets] = values[chunk]
            valid[offsets] = True

    def forget(self, addresses):
        """Mark bytes as holding no known value."""
        flat = np.asarray(addresses, dtype=np.int64).ravel()
        for number, chunk in self._groups(flat):
            if number in self.pages:
                self.pages[number][1][flat[chunk] & (self.PAGE - 1)] = False

    def known(self, addresses):
        flat = np.asarray(addresses, dtype=np.int64).ravel()
        result = np.zeros(flat.size, dtype=bool)
        for number, chunk in self._groups(flat):
            page = self.pages.get(number)
            if page is not None:
                result[chunk] = page[1][flat[chunk] & (self.PAGE - 1)]
        return result

    def runs(self):
        """(address, bytes) of every run of bytes with a value, ascending."""
        for number in sorted(self.pages):
            data, valid = self.pages[number]
            edges = np.flatnonzero(np.diff(np.concatenate(([0], valid.astype(np.int8), [0]))))
            for start, stop in zip(edges[0::2], edges[1::2]):
                yield number * self.PAGE + int(start), data[start:stop].tobytes()


# tensor addressing


def element_addresses(base, ch_pitch, row_pitch, channels, height, width, step=1):
    return (base
            + np.arange(channels, dtype=np.int64)[:, None, None] * ch_pitch
            + np.arange(height, dtype=np.int64)[None, :, None] * row_pitch
            + np.arange(width, dtype=np.int64)[None, None, :] * step)


def input_addresses(desc):
    return element_addresses(desc.in_base, desc.in_ch_pitch, desc.in_row_pitch,
                             desc.channel_count, desc.height, desc.width)


def output_addresses(desc):
    """Byte addresses of every output element, shape (C, H, W, b)."""
    first = element_addresses(desc.out_base, desc.out_ch_pitch, desc.out_row_pitch,
                              desc.channel_count, desc.height, desc.width, desc.out_bytes)
    return first[..., None] + np.arange(desc.out_bytes, dtype=np.int64)


def row_spans(base, ch_pitch, row_pitch, channels, height, length):
    """Closed byte ranges of every row, merged where they touch, ascending."""
    starts = np.sort((base + np.arange(channels, dtype=np.int64)[:, None] * ch_pitch
                      + np.arange(height, dtype=np.int64)[None, :] * row_pitch).ravel())
    spans = []
    for start in starts.tolist():
        last = start + length - 1
        if spans and start <= spans[-1][1] + 1:
            spans[-1][1] = max(spans[-1][1], last)
        else:
            spans.append([start, last])
    return [tuple(span) for span in spans]


def input_spans(desc):
    return row_spans(desc.in_base, desc.in_ch_pitch, desc.in_row_pitch, desc.channel_count,
                     desc.height, desc.width)


def output_spans(desc):
    return row_spans(desc.out_base, desc.out_ch_pitch, desc.out_row_pitch, desc.channel_count,
                     desc.height, desc.out_bytes * desc.width)


def word_spans(spans):
    words = []
    for low, high in spans:
        low, high = low - low % WORD_BYTES, high - high % WORD_BYTES + WORD_BYTES - 1
        if words and low <= words[-1][1] + 1:
            words[-1] = (words[-1][0], max(words[-1][1], high))
        else:
            words.append((low, high))
    return words


def word_count(spans):
    return sum((high - low + 1) // WORD_BYTES for low, high in word_spans(spans))


def read_input(desc, memory):
    return memory.gather(input_addresses(desc)).view(np.int8).astype(np.int64)


# evaluation


@dataclass
class Result:
    codes: np.ndarray
    flags: np.ndarray
    table: list

    @property
    def saturated(self):
        return int(self.flags.sum())


def evaluate(desc, tensor):
    """Output codes and saturation flags of an input tensor of shape (C, H, W)."""
    tensor = np.asarray(tensor, dtype=np.int64)
    function = desc.function
    table = num.descriptor_table(function, desc.m, desc.k, desc.zx, desc.q, desc.zy, desc.out16)
    if function in (num.SIGMOID, num.TANH):
        codes, flags = num.pointwise_lookup(table, tensor)
    elif function == num.SOFTMAX_C:
        codes, flags, _ = num.softmax_vectors(tensor.transpose(1, 2, 0), desc.m, desc.k, desc.q,
                                              desc.zy, desc.out16, table)
        codes, flags = codes.transpose(2, 0, 1), flags.transpose(2, 0, 1)
    else:
        flat = tensor.reshape(tensor.shape[0], -1)
        codes, flags, _ = num.softmax_vectors(flat, desc.m, desc.k, desc.q, desc.zy, desc.out16,
                                              table)
        codes, flags = codes.reshape(tensor.shape), flags.reshape(tensor.shape)
    return Result(codes, flags, table)


def output_values(desc, codes):
    """Byte values of the output elements, shape (C, H, W, b)."""
    codes = np.asarray(codes, dtype=np.int64) & 0xFFFF
    if desc.out16:
        return np.stack([codes & 0xFF, codes >> 8], axis=-1).astype(np.uint8)
    return (codes & 0xFF).astype(np.uint8)[..., None]


def shared_output_bytes(desc):
    """Addresses of output bytes that two elements share, which the output leaves open."""
    addresses = output_addresses(desc).ravel()
    unique, counts = np.unique(addresses, return_counts=True)
    return unique[counts > 1]


# exact values and the error bound


def epsilon(desc):
    delta = Fraction(25, 32) / (1 << 36)
    rho = Fraction(1, 1 << 23) * (1 + Fraction(1, 1 << 22))
    factor = {num.SIGMOID: 1, num.TANH: 2}.get(desc.function, desc.vector_length())
    return (1 << desc.q) * (factor * delta + rho)


def exact_pointwise(desc, x):
    """f(t)·2^Q + ZY of one input code, as an mpmath value."""
    with mpmath.workdps(EXACT_DIGITS):
        t = mpmath.ldexp(desc.m, -desc.k) * (x - desc.zx)
        if desc.function == num.SIGMOID:
            f = 1 / (1 + mpmath.exp(-t))
        else:
            f = mpmath.tanh(t)
        return mpmath.ldexp(f, desc.q) + desc.zy


def softmax_weights(desc):
    with mpmath.workdps(EXACT_DIGITS):
        s = mpmath.ldexp(desc.m, -desc.k)
        return [mpmath.exp(-s * d) for d in range(256)]


@dataclass
class BoundCheck:
    checked: int = 0
    refined: int = 0
    worst: float = 0.0
    limit: Fraction = Fraction(1, 2)
    failures: list = field(default_factory=list)


def bound_holds(code, saturated, exact, limit, out16):
    """Whether one output code meets the bound for an exact value (mpmath or float)."""
    low, high = num.code_limits(out16)
    if not saturated:
        return abs(code - exact) <= limit
    # the unclamped code lies within the limit of the exact value and beyond the clamp
    if code == high:
        return exact >= high + 1 - limit
    return code == low and exact <= low - 1 + limit


def check_pointwise(desc, result, report):
    limit = mpmath.mpf(report.limit.numerator) / report.limit.denominator
    for pattern in range(256):
        entry = result.table[pattern]
        x = num.pattern_to_code(pattern)
        code, saturated = num.entry_code(entry), bool(entry >> num.SAT_BIT & 1)
        exact = exact_pointwise(desc, x)
        report.checked += 1
        if not saturated:
            report.worst = max(report.worst, float(abs(code - exact)))
        if not bound_holds(code, saturated, exact, limit, desc.out16):
            report.failures.append(f"x = {x}: code {code} saturated {saturated} exact "
                                   f"{mpmath.nstr(exact, 12)}")


def check_softmax(desc, tensor, result, report):
    tensor = np.asarray(tensor, dtype=np.int64)
    if desc.function == num.SOFTMAX_C:
        vectors = tensor.transpose(1, 2, 0).reshape(-1, tensor.shape[0])
        codes = result.codes.transpose(1, 2, 0).reshape(vectors.shape)
        flags = result.flags.transpose(1, 2, 0).reshape(vectors.shape)
    else:
        vectors = tensor.reshape(tensor.shape[0], -1)
        codes = result.codes.reshape(vectors.shape)
        flags = result.flags.reshape(vectors.shape)
    distances = vectors.max(axis=1, keepdims=True) - vectors
    weights = softmax_weights(desc)

    # screen in double precision, with a margin above its rounding error
    length = vectors.shape[1]
    scale = float(1 << desc.q)
    float_weights = np.array([float(w) for w in weights])
    terms = float_weights[distances]
    approx = terms / terms.sum(axis=1, keepdims=True) * scale + desc.zy
    margin = 8.0 * (length + 8) * 2.0 ** -53 * (scale + abs(desc.zy)) + 1e-12
    limit = float(report.limit)
    low, high = num.code_limits(desc.out16)
    plain = ~flags
    distance = np.abs(codes - approx)
    ok = np.where(plain, distance <= limit - margin, False)
    ok |= flags & (codes == high) & (approx >= high + 1 - limit + margin)
    ok |= flags & (codes == low) & (approx <= low - 1 + limit - margin)
    report.checked += codes.size
    if plain.any():
        report.worst = max(report.worst, float(distance[plain].max()))

    # settle the rest at full precision
    exact_limit = mpmath.mpf(report.limit.numerator) / report.limit.denominator
    sums = {}
    for vector, element in zip(*np.nonzero(~ok)):
        report.refined += 1
        if vector not in sums:
            counts = np.bincount(distances[vector], minlength=256)
            sums[vector] = mpmath.fsum(int(counts[d]) * weights[d]
                                       for d in np.flatnonzero(counts).tolist())
        exact = weights[distances[vector, element]] / sums[vector] * (1 << desc.q) + desc.zy
        code, saturated = int(codes[vector, element]), bool(flags[vector, element])
        if not saturated:
            report.worst = max(report.worst, float(abs(code - exact)))
        if not bound_holds(code, saturated, exact, exact_limit, desc.out16):
            report.failures.append(f"vector {vector} element {element}: code {code} saturated "
                                   f"{saturated} exact {mpmath.nstr(exact, 12)}")


def check_bound(desc, tensor, result):
    """Check every expected output of a descriptor against the specification's bound."""
    report = BoundCheck(limit=Fraction(1, 2) + epsilon(desc))
    with mpmath.workdps(EXACT_DIGITS):
        if desc.function in (num.SIGMOID, num.TANH):
            check_pointwise(desc, result, report)
        else:
            check_softmax(desc, tensor, result, report)
    return report


# execution


@dataclass
class ErrorRange:
    lo: int
    hi: int
    kind: str
    resp: str

    @property
    def cause(self):
        return CAUSE_SLVERR if self.resp == "slverr" else CAUSE_DECERR


def touches(spans, error):
    return any(overlaps(span, (error.lo, error.hi)) for span in spans)


def error_causes(desc, errors):
    causes = []
    reads, writes = word_spans(input_spans(desc)), word_spans(output_spans(desc))
    for error in errors:
        hit = error.kind in ("read", "both") and touches(reads, error)
        hit |= error.kind in ("write", "both") and touches(writes, error)
        if hit and error.cause not in causes:
            causes.append(error.cause)
    return causes


@dataclass
class Record:
    tag: int
    cause: int
    saturated: object  # an int, or None where the count is open


@dataclass
class Completion:
    desc: Descriptor
    record: Record
    result: Result = None
    tensor: np.ndarray = None
    causes: tuple = ()


def fill_values(addresses):
    """Stand-in content of bytes that nothing gave a value, a hash of the address."""
    mixed = np.asarray(addresses, dtype=np.uint64) * np.uint64(0x9E37_79B1)
    return ((mixed >> np.uint64(24)) ^ (mixed >> np.uint64(8))).astype(np.uint8)


def inside_spans(addresses, spans):
    """Whether each address lies in one of the closed ranges."""
    merged = merge_spans(spans)
    if not merged:
        return np.zeros(np.shape(addresses), dtype=bool)
    lows = np.array([low for low, _ in merged], dtype=np.int64)
    highs = np.array([high for _, high in merged], dtype=np.int64)
    index = np.searchsorted(lows, addresses, side="right") - 1
    return (index >= 0) & (addresses <= highs[np.maximum(index, 0)])


class Unit:
    """Push checks, queue and in-order effect of accepted descriptors.

    With an initial image, input bytes that no line gave and no descriptor can have written
    get stand-in values in both the memory and the image, so that a descriptor which reads
    the output of a refused one still has exact expectations.
    """

    def __init__(self, memory, open_inputs=False, initial=None):
        self.memory = memory
        self.open_inputs = open_inputs
        self.initial = initial
        self.pending = []
        self.records = []
        self.err_status = 0
        self.err_desc = 0
        # None stands for the address of one failing burst
        self.err_addr = 0
        # causes the logged descriptor can take, two where it met SLVERR and DECERR ranges
        self.err_causes = ()
        self.err_check = 0
        self.irq_status = 0
        # an error drain cancels every later descriptor until ERR_STATUS is cleared
        self.failed = False
        # closed byte ranges whose content the specification leaves open
        self.open_spans = []
        # (low, high, tag) of every output range an OK descriptor wrote
        self.written = []

    def push(self, desc):
        code = check_push(desc, self.err_status, slots_taken=len(self.pending) + len(self.records))
        if code:
            self.err_check = code
            if code >= CHECK_RESERVED:
                self.err_status |= ERR_MALFORMED
                self.irq_status |= IRQ_ERROR
            return code
        self.pending.append(desc)
        return 0

    def clear_errors(self, bits=~0):
        self.err_status &= ~bits
        if not self.err_status:
            self.err_desc = 0
            self.err_addr = 0
            self.err_causes = ()
            self.failed = False

    def pop_records(self):
        records, self.records = self.records, []
        return records

    def forget_output(self, desc):
        self.memory.forget(output_addresses(desc))
        self.open_spans.extend(output_spans(desc))

    def fill_unwritten(self, desc):
        addresses = np.unique(input_addresses(desc).ravel())
        addresses = addresses[~self.memory.known(addresses)]
        addresses = addresses[~inside_spans(addresses, self.open_spans)]
        if addresses.size:
            values = fill_values(addresses)
            self.memory.scatter(addresses, values)
            self.initial.scatter(addresses, values)

    def complete(self, desc):
        if self.initial is not None:
            self.fill_unwritten(desc)
        try:
            tensor = read_input(desc, self.memory)
        except KeyError:
            if not self.open_inputs:
                raise
            # an input byte is open, so only the cause of the record is known
            self.forget_output(desc)
            return Completion(desc, Record(desc.tag_value, CAUSE_OK, None))
        result = evaluate(desc, tensor)
        addresses = output_addresses(desc)
        self.memory.scatter(addresses, output_values(desc, result.codes))
        shared = shared_output_bytes(desc)
        if shared.size:
            self.memory.forget(shared)
            self.open_spans.extend((int(a), int(a)) for a in shared)
        self.written.extend((low, high, desc.tag_value) for low, high in output_spans(desc))
        return Completion(desc, Record(desc.tag_value, CAUSE_OK, result.saturated), result,
                          tensor)

    def run(self, errors=(), count=None):
        """Run the oldest count pending descriptors (all by default) to their records."""
        completions = []
        count = len(self.pending) if count is None else count
        running, self.pending = self.pending[:count], self.pending[count:]
        for desc in running:
            tag = desc.tag_value
            if self.failed:
                self.forget_output(desc)
                completions.append(Completion(desc, Record(tag, CAUSE_CANCELLED, 0)))
                continue
            causes = error_causes(desc, errors)
            if causes:
                # with both responses the cause is the first reported, so either is taken
                self.failed = True
                cause = causes[0]
                self.err_status |= ERR_BIT[cause]
                self.err_desc = tag | (cause << 16)
                self.err_addr = None
                self.err_causes = tuple(causes)
                self.irq_status |= IRQ_ERROR
                self.forget_output(desc)
                completions.append(Completion(desc, Record(tag, cause, None),
                                              causes=tuple(causes)))
                continue
            completions.append(self.complete(desc))
        self.finish(completions)
        return completions

    def run_abort(self, errors=()):
        """Records of descriptors that an abort written at an open time can reach.

        The descriptors ahead of the first one that meets an error range hold their OK
        outcome, which they have when they complete before the abort, and their output is
        open afterwards either way. That descriptor and every later one cannot complete. Each
        holds ABORTED, with the causes of its own ranges, which an error response during the
        drain can give it instead.
        """
        first = next((index for index, desc in enumerate(self.pending)
                      if error_causes(desc, errors)), len(self.pending))
        completions = self.abort_ahead(self.pending[:first])
        for desc in self.pending[first:]:
            self.forget_output(desc)
            completions.append(Completion(desc, Record(desc.tag_value, CAUSE_ABORTED, None),
                                          causes=tuple(error_causes(desc, errors))))
        self.pending = []
        self.finish(completions)
        return completions

    def abort_ahead(self, descs):
        """Full runs of descriptors that an abort can end, whose outputs are open afterwards."""
        kept = len(self.written)
        completions = [self.complete(desc) for desc in descs]
        del self.written[kept:]
        for completion in completions:
            self.forget_output(completion.desc)
        return completions

    def lose_pending(self):
        """A reset drops every pending descriptor without a record."""
        for desc in self.pending:
            self.forget_output(desc)
        self.pending = []
        self.records = []
        self.clear_errors()
        self.irq_status = 0
        self.err_check = 0

    def finish(self, completions):
        if completions:
            self.irq_status |= IRQ_DONE
        self.records.extend(completion.record for completion in completions)


ABORT_RANK = {CAUSE_OK: 0, CAUSE_ABORTED: 1, CAUSE_SLVERR: 2, CAUSE_DECERR: 2,
              CAUSE_CANCELLED: 3}


def abort_group_allows(completions, causes, started=()):
    """Whether the record causes of an abort group are an outcome that the specification gives.

    The records read as OK, ABORTED, at most one failing descriptor with a cause of its own
    ranges, and CANCELLED, in that order. Only a descriptor that run_abort could complete can
    be OK. A descriptor that had started is CANCELLED only behind a failing one.
    """
    if len(causes) != len(completions):
        return False
    rank = 0
    failed = False
    for index, (completion, cause) in enumerate(zip(completions, causes)):
        if cause not in ABORT_RANK or ABORT_RANK[cause] < rank:
            return False
        rank = ABORT_RANK[cause]
        if cause == CAUSE_OK and completion.result is None:
            return False
        if rank == 2:
            if failed or cause not in completion.causes:
                return False
            failed = True
            rank = 3
        if cause == CAUSE_CANCELLED and index in started and not failed:
            return False
    return True


def merge_spans(spans):
    merged = []
    for low, high in sorted(spans):
        if merged and low <= merged[-1][1] + 1:
            merged[-1][1] = max(merged[-1][1], high)
        else:
            merged.append([low, high])
    return [tuple(span) for span in merged]
