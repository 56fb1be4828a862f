"""Transaction-level reference model of Grasswren-CNN."""

from dataclasses import dataclass, field

import numpy as np

ADDRESS_LIMIT = 0xFFFF_FFFF
WORD_BYTES = 16

KERNEL_3X3 = 0
KERNEL_1X1 = 1
KERNEL_DEPTHWISE = 2
KERNEL_NAMES = {"3x3": KERNEL_3X3, "1x1": KERNEL_1X1, "dw": KERNEL_DEPTHWISE}

CAUSE_OK = 0
CAUSE_WEIGHT_CODE = 1
CAUSE_PARAM = 2
CAUSE_SLVERR = 3
CAUSE_DECERR = 4
CAUSE_ABORT = 5
CAUSE_CANCELLED = 6

ERR_MALFORMED = 1 << 0
ERR_BIT = {
    CAUSE_WEIGHT_CODE: 1 << 1,
    CAUSE_PARAM: 1 << 2,
    CAUSE_SLVERR: 1 << 3,
    CAUSE_DECERR: 1 << 4,
    CAUSE_ABORT: 1 << 5,
}

CHECK_ERROR_PENDING = 1
CHECK_NO_SLOT = 2
CHECK_RESERVED = 3
CHECK_SIZE = 4
CHECK_OUT_CHANNELS = 5
CHECK_PAD_1X1 = 6
CHECK_EMPTY_OUTPUT = 7
CHECK_ADDRESS_WRAP = 8
CHECK_OVERLAP = 9

SLOTS = 8
GROUP_LANES = 16
RECORD_BYTES = 16
GROUPS_MAX = 64
LANE_BLOCK_BYTES = 72
LANE_BLOCK_BYTES_DEPTHWISE = 18

# legal bits of the staging words
SHAPE_MASK = 0x03FF_03FF
CHANNELS_MASK = 0x07FF_07FF
MODE_MASK = 0x00FF_0F33
TAG_MASK = 0x0000_FFFF

LEGAL_MAGNITUDES = (0, 1, 3, 5, 7)
MAX_EXPONENT = 4
MAX_SCALE_EXPONENT = 23


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# descriptor


@dataclass
class Descriptor:
    in_base: int = 0
    out_base: int = 0
    wgt_base: int = 0
    param_base: int = 0
    in_row_pitch: int = 0
    in_ch_pitch: int = 0
    out_row_pitch: int = 0
    out_ch_pitch: int = 0
    shape: int = 0
    channels: int = 0
    mode: int = 0
    tag: int = 0
    # lanes of the build, so the output channels of one group
    lanes: int = GROUP_LANES

    @classmethod
    def from_words(cls, words, lanes=GROUP_LANES):
        return cls(*[int(word) & 0xFFFF_FFFF for word in words], lanes=lanes)

    def words(self):
        return [
            self.in_base,
            self.out_base,
            self.wgt_base,
            self.param_base,
            self.in_row_pitch,
            self.in_ch_pitch,
            self.out_row_pitch,
            self.out_ch_pitch,
            self.shape,
            self.channels,
            self.mode,
            self.tag,
        ]

    @classmethod
    def build(
        cls,
        kernel,
        width,
        height,
        in_channels,
        out_channels,
        stride=1,
        pool=False,
        pad=(0, 0, 0, 0),
        zx=0,
        tag=0,
        in_base=0,
        out_base=0,
        wgt_base=0,
        param_base=0,
        in_pitch=None,
        out_pitch=None,
        lanes=GROUP_LANES,
    ):
        """Pack named fields. Pitches are (row, channel) pairs."""
        mode = kernel & 3
        mode |= (1 << 4) if stride == 2 else 0
        mode |= (1 << 5) if pool else 0
        for bit, flag in enumerate(pad):
            mode |= (1 << (8 + bit)) if flag else 0
        mode |= (zx & 0xFF) << 16
        desc = cls(
            in_base=in_base,
            out_base=out_base,
            wgt_base=wgt_base,
            param_base=param_base,
            shape=(width & 0x3FF) | ((height & 0x3FF) << 16),
            channels=(in_channels & 0x7FF) | ((out_channels & 0x7FF) << 16),
            mode=mode,
            tag=tag & 0xFFFF,
            lanes=lanes,
        )
        if in_pitch is None:
            in_pitch = (width, width * height)
        desc.in_row_pitch, desc.in_ch_pitch = in_pitch
        if out_pitch is None:
            out_height, out_width = desc.output_shape()
            out_height, out_width = max(out_height, 0), max(out_width, 0)
            out_pitch = (out_width, out_width * out_height)
        desc.out_row_pitch, desc.out_ch_pitch = out_pitch
        return desc

    # fields

    @property
    def width(self):
        return self.shape & 0x3FF

    @property
    def height(self):
        return (self.shape >> 16) & 0x3FF

    @property
    def in_channels(self):
        return self.channels & 0x7FF

    @property
    def out_channels(self):
        return (self.channels >> 16) & 0x7FF

    @property
    def kernel(self):
        return self.mode & 3

    @property
    def stride(self):
        return 2 if (self.mode >> 4) & 1 else 1

    @property
    def pool(self):
        return bool((self.mode >> 5) & 1)

    @property
    def pad(self):
        """Padding as (top, bottom, left, right)."""
        return tuple((self.mode >> bit) & 1 for bit in (8, 9, 10, 11))

    @property
    def zx(self):
        return to_signed(self.mode >> 16, 8)

    @property
    def tag_value(self):
        return self.tag & 0xFFFF

    # derived shape

    def kernel_size(self):
        return 1 if self.kernel == KERNEL_1X1 else 3

    def conv_shape(self):
        size = self.kernel_size()
        top, bottom, left, right = self.pad
        conv_height = (self.height + top + bottom - size) // self.stride + 1
        conv_width = (self.width + left + right - size) // self.stride + 1
        return conv_height, conv_width

    def output_shape(self):
        conv_height, conv_width = self.conv_shape()
        if self.pool:
            return conv_height // 2, conv_width // 2
        return conv_height, conv_width

    def groups(self):
        if self.kernel == KERNEL_DEPTHWISE:
            return -(-self.in_channels // self.lanes)
        return self.out_channels // self.lanes

    def chunks(self):
        if self.kernel == KERNEL_3X3:
            return -(-self.in_channels // 4)
        if self.kernel == KERNEL_1X1:
            return -(-self.in_channels // 36)
        return 1

    def block_bytes(self):
        if self.kernel == KERNEL_DEPTHWISE:
            return self.lanes * LANE_BLOCK_BYTES_DEPTHWISE
        return self.lanes * LANE_BLOCK_BYTES

    def weight_bytes(self):
        return self.groups() * self.chunks() * self.block_bytes()

    def param_bytes(self):
        return self.groups() * self.lanes * RECORD_BYTES

    # byte ranges, closed

    def input_range(self):
        last = (
            (self.in_channels - 1) * self.in_ch_pitch
            + (self.height - 1) * self.in_row_pitch
            + self.width
            - 1
        )
        return self.in_base, self.in_base + last

    def output_range(self):
        out_height, out_width = self.output_shape()
        last = (
            (self.out_channels - 1) * self.out_ch_pitch
            + (out_height - 1) * self.out_row_pitch
            + out_width
            - 1
        )
        return self.out_base, self.out_base + last

    def weight_range(self):
        return self.wgt_base, self.wgt_base + self.weight_bytes() - 1

    def param_range(self):
        return self.param_base, self.param_base + self.param_bytes() - 1


def overlaps(first, second):
    return first[0] <= second[1] and second[0] <= first[1]


def check_push(desc, err_status=0, draining=False, slots_taken=0):
    """Return the code of the first refusing push check, or 0."""
    if err_status or draining:
        return CHECK_ERROR_PENDING
    if slots_taken >= SLOTS:
        return CHECK_NO_SLOT

    if (
        desc.shape & ~SHAPE_MASK
        or desc.channels & ~CHANNELS_MASK
        or desc.mode & ~MODE_MASK
        or desc.tag & ~TAG_MASK
        or desc.kernel == 3
    ):
        return CHECK_RESERVED

    if not (1 <= desc.width <= 512 and 1 <= desc.height <= 512):
        return CHECK_SIZE
    if not (1 <= desc.in_channels <= 1024 and 1 <= desc.out_channels <= 1024):
        return CHECK_SIZE
    if desc.out_channels > GROUPS_MAX * desc.lanes:
        return CHECK_SIZE

    if desc.kernel == KERNEL_DEPTHWISE:
        if desc.out_channels != desc.in_channels:
            return CHECK_OUT_CHANNELS
    elif desc.out_channels % desc.lanes:
        return CHECK_OUT_CHANNELS

    if desc.kernel == KERNEL_1X1 and any(desc.pad):
        return CHECK_PAD_1X1

    conv_height, conv_width = desc.conv_shape()
    out_height, out_width = desc.output_shape()
    if min(conv_height, conv_width, out_height, out_width) <= 0:
        return CHECK_EMPTY_OUTPUT

    ranges = [
        desc.input_range(),
        desc.output_range(),
        desc.weight_range(),
        desc.param_range(),
    ]
    if any(last > ADDRESS_LIMIT for _, last in ranges):
        return CHECK_ADDRESS_WRAP

    if any(overlaps(ranges[1], other) for other in (ranges[0], ranges[2], ranges[3])):
        return CHECK_OVERLAP
    return 0


# memory


class Memory:
    """Sparse byte memory in 4 KiB pages. Reading a byte never written raises."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def copy(self):
        other = Memory()
        other.pages = {
            number: (data.copy(), valid.copy())
            for number, (data, valid) in self.pages.items()
        }
        return other

    def _page(self, number, create):
        page = self.pages.get(number)
        if page is None and create:
            page = (
                np.zeros(self.PAGE, dtype=np.uint8),
                np.zeros(self.PAGE, dtype=bool),
            )
            self.pages[number] = page
        return page

    def write(self, address, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        done = 0
        while done < len(data):
            number, offset = divmod(address + done, self.PAGE)
            length = min(self.PAGE - offset, len(data) - done)
            page_data, page_valid = self._page(number, True)
            page_data[offset : offset + length] = data[done : done + length]
            page_valid[offset : offset + length] = True
            done += length

    def read(self, address, length):
        result = np.zeros(length, dtype=np.uint8)
        done = 0
        while done < length:
            number, offset = divmod(address + done, self.PAGE)
            size = min(self.PAGE - offset, length - done)
            page = self._page(number, False)
            if page is None or not page[1][offset : offset + size].all():
                raise KeyError(f"read of unset memory near 0x{address + done:08x}")
            result[done : done + size] = page[0][offset : offset + size]
            done += size
        return result

    def written(self, address, length):
        """Flags of the bytes that hold a value."""
        result = np.zeros(length, dtype=bool)
        done = 0
        while done < length:
            number, offset = divmod(address + done, self.PAGE)
            size = min(self.PAGE - offset, length - done)
            page = self._page(number, False)
            if page is not None:
                result[done : done + size] = page[1][offset : offset + size]
            done += size
        return result

    def runs(self):
        """Yield (address, bytes) for every run of set bytes, ascending."""
        for number in sorted(self.pages):
            data, valid = self.pages[number]
            edges = np.flatnonzero(np.diff(np.concatenate(([0], valid.astype(np.int8), [0]))))
            for start, stop in zip(edges[0::2], edges[1::2]):
                yield number * self.PAGE + int(start), data[start:stop].tobytes()


def tensor_rows(base, ch_pitch, row_pitch, channels, height):
    """Start addresses of every row, shape (channels, height)."""
    return (
        base
        + np.arange(channels, dtype=np.int64)[:, None] * ch_pitch
        + np.arange(height, dtype=np.int64)[None, :] * row_pitch
    )


def read_tensor(memory, base, ch_pitch, row_pitch, channels, height, width):
    tensor = np.zeros((channels, height, width), dtype=np.int8)
    starts = tensor_rows(base, ch_pitch, row_pitch, channels, height)
    for c in range(channels):
        for y in range(height):
            tensor[c, y] = memory.read(int(starts[c, y]), width).view(np.int8)
    return tensor


def write_tensor(memory, base, ch_pitch, row_pitch, tensor):
    channels, height, _ = tensor.shape
    starts = tensor_rows(base, ch_pitch, row_pitch, channels, height)
    for c in range(channels):
        for y in range(height):
            memory.write(int(starts[c, y]), tensor[c, y].astype(np.int8).tobytes())


def tensor_spans(base, ch_pitch, row_pitch, channels, height, width):
    """Closed byte ranges of every row, merged where adjacent, sorted."""
    starts = np.sort(tensor_rows(base, ch_pitch, row_pitch, channels, height).ravel())
    spans = []
    for start in starts.tolist():
        last = start + width - 1
        if spans and start <= spans[-1][1] + 1:
            spans[-1][1] = max(spans[-1][1], last)
        else:
            spans.append([start, last])
    return [tuple(span) for span in spans]


def input_spans(desc):
    return tensor_spans(
        desc.in_base,
        desc.in_ch_pitch,
        desc.in_row_pitch,
        desc.in_channels,
        desc.height,
        desc.width,
    )


def output_spans(desc):
    out_height, out_width = desc.output_shape()
    return tensor_spans(
        desc.out_base,
        desc.out_ch_pitch,
        desc.out_row_pitch,
        desc.out_channels,
        out_height,
        out_width,
    )


# weight code


def term_legal(term):
    magnitude = (term >> 3) & 7
    exponent = term & 7
    reserved = (term >> 6) & 1
    return not reserved and magnitude in LEGAL_MAGNITUDES and exponent <= MAX_EXPONENT


def term_value(term):
    magnitude = (term >> 3) & 7
    exponent = term & 7
    sign = -1 if term >> 7 else 1
    return sign * magnitude * (1 << exponent)


def code_legal(code):
    return term_legal(code & 0xFF) and term_legal(code >> 8)


def code_value(code):
    return term_value(code & 0xFF) + term_value((code >> 8) & 0xFF)


def _term_tables():
    legal = np.array([term_legal(term) for term in range(256)])
    value = np.array([term_value(term) for term in range(256)], dtype=np.int64)
    return legal, value


TERM_LEGAL, TERM_VALUE = _term_tables()


def codes_legal(codes):
    codes = np.asarray(codes, dtype=np.int64)
    return TERM_LEGAL[codes & 0xFF] & TERM_LEGAL[(codes >> 8) & 0xFF]


def codes_value(codes):
    codes = np.asarray(codes, dtype=np.int64)
    return TERM_VALUE[codes & 0xFF] + TERM_VALUE[(codes >> 8) & 0xFF]


def weight_shape(desc):
    """Shape of the code array: (Co, C, 3, 3), (Co, C) or (C, 3, 3)."""
    if desc.kernel == KERNEL_3X3:
        return (desc.out_channels, desc.in_channels, 3, 3)
    if desc.kernel == KERNEL_1X1:
        return (desc.out_channels, desc.in_channels)
    return (desc.in_channels, 3, 3)


def _blob_index(desc):
    """Per blob code: the weight position it holds, or -1 past C.

    Returns an array of flat indices into weight_shape(desc), in blob order.
    """
    groups, chunks, lanes = desc.groups(), desc.chunks(), desc.lanes
    channels = desc.in_channels
    if desc.kernel == KERNEL_DEPTHWISE:
        group, lane, tap = np.meshgrid(
            np.arange(groups), np.arange(lanes), np.arange(9), indexing="ij"
        )
        channel = group * lanes + lane
        flat = channel * 9 + tap
        flat[channel >= channels] = -1
        return flat.ravel()

    group, chunk, lane, slot, tap = np.meshgrid(
        np.arange(groups),
        np.arange(chunks),
        np.arange(lanes),
        np.arange(4),
        np.arange(9),
        indexing="ij",
    )
    out_channel = group * lanes + lane
    if desc.kernel == KERNEL_3X3:
        in_channel = chunk * 4 + slot
        flat = (out_channel * channels + in_channel) * 9 + tap
    else:
        in_channel = chunk * 36 + slot * 9 + tap
        flat = out_channel * channels + in_channel
    flat[in_channel >= channels] = -1
    return flat.ravel()


def pack_weights(desc, codes):
    """Lay a code array of weight_shape(desc) out as the blob bytes."""
    codes = np.asarray(codes, dtype=np.int64).ravel()
    index = _blob_index(desc)
    blob = np.zeros(len(index), dtype=np.uint16)
    used = index >= 0
    blob[used] = codes[index[used]]
    return blob.astype("<u2").tobytes()


def unpack_weights(desc, blob):
    """Return (code array of weight_shape(desc), every blob code legal)."""
    blob = np.frombuffer(bytes(blob), dtype="<u2").astype(np.int64)
    index = _blob_index(desc)
    codes = np.zeros(int(np.prod(weight_shape(desc))), dtype=np.int64)
    used = index >= 0
    codes[index[used]] = blob[used]
    return codes.reshape(weight_shape(desc)), bool(codes_legal(blob).all())


# parameter record


@dataclass
class ParamRecord:
    bias: int = 0
    shift: int = 0
    terms: list = field(default_factory=list)  # (sign, exponent) of enabled terms
    zy: int = 0
    lo: int = -128
    hi: int = 127

    def scale(self):
        return sum((-1 if sign else 1) << exponent for sign, exponent in self.terms)

    def pack(self):
        record = bytearray(RECORD_BYTES)
        record[0:3] = (self.bias & 0xFF_FFFF).to_bytes(3, "little")
        record[3] = self.shift & 0x1F
        for index, (sign, exponent) in enumerate(self.terms):
            record[4 + index] = 0x80 | (0x40 if sign else 0) | (exponent & 0x1F)
        record[8] = self.zy & 0xFF
        record[9] = self.lo & 0xFF
        record[10] = self.hi & 0xFF
        return bytes(record)


def record_malformed(record):
    record = bytes(record)
    if record[3] & 0xE0:
        return True
    for index in range(4):
        term = record[4 + index]
        if term & 0x20 or (term & 0x1F) > MAX_SCALE_EXPONENT:
            return True
    if to_signed(record[9], 8) > to_signed(record[10], 8):
        return True
    return any(record[11:16])


def unpack_record(record):
    record = bytes(record)
    terms = [
        ((term >> 6) & 1, term & 0x1F) for term in record[4:8] if term & 0x80
    ]
    return ParamRecord(
        bias=to_signed(int.from_bytes(record[0:3], "little"), 24),
        shift=record[3] & 0x1F,
        terms=terms,
        zy=to_signed(record[8], 8),
        lo=to_signed(record[9], 8),
        hi=to_signed(record[10], 8),
    )


# arithmetic


def pad_input(desc, tensor):
    """x - zx with zero padding on each side, int64."""
    top, bottom, left, right = desc.pad
    centered = tensor.astype(np.int64) - desc.zx
    return np.pad(centered, ((0, 0), (top, bottom), (left, right)))


def accumulate(desc, tensor, weights, bias):
    """Exact accumulators, shape (Co, Hc, Wc).

    tensor is the (C, H, W) input, weights the decoded values of
    weight_shape(desc) and bias one value per output channel.
    """
    conv_height, conv_width = desc.conv_shape()
    stride = desc.stride
    padded = pad_input(desc, tensor)
    weights = np.asarray(weights, dtype=np.int64)
    acc = np.zeros((desc.out_channels, conv_height, conv_width), dtype=np.int64)
    size = desc.kernel_size()
    for ky in range(size):
        for kx in range(size):
            window = padded[
                :,
                ky : ky + stride * (conv_height - 1) + 1 : stride,
                kx : kx + stride * (conv_width - 1) + 1 : stride,
            ]
            if desc.kernel == KERNEL_DEPTHWISE:
                acc += weights[:, ky, kx][:, None, None] * window
            else:
                tap = weights[:, :, ky, kx] if desc.kernel == KERNEL_3X3 else weights
                acc += np.matmul(tap, window.reshape(window.shape[0], -1)).reshape(
                    acc.shape
                )
    return acc + np.asarray(bias, dtype=np.int64)[:, None, None]


def round_half_away(product, shift):
    """round_half_away(p / 2^r) on int64 arrays."""
    product = np.asarray(product, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    magnitude = (np.abs(product) + half) >> shift
    return np.sign(product) * magnitude


def requantize(acc, records):
    """Return (clamped outputs, saturated flags), both shaped like acc."""
    column = (slice(None),) + (None,) * (acc.ndim - 1)
    scale = np.array([record.scale() for record in records], dtype=np.int64)[column]
    shift = np.array([record.shift for record in records], dtype=np.int64)[column]
    zy = np.array([record.zy for record in records], dtype=np.int64)[column]
    lo = np.array([record.lo for record in records], dtype=np.int64)[column]
    hi = np.array([record.hi for record in records], dtype=np.int64)[column]
    value = round_half_away(acc * scale, shift) + zy
    saturated = (value < -128) | (value > 127)
    return np.minimum(np.maximum(value, lo), hi), saturated


def count_ties(acc, records):
    """Outputs whose scaled accumulator lies exactly half-way, (positive, negative)."""
    positive = negative = 0
    for channel, record in enumerate(records):
        if record.shift == 0:
            continue
        product = np.asarray(acc[channel], dtype=np.int64) * record.scale()
        tie = (np.abs(product) & ((1 << record.shift) - 1)) == (1 << (record.shift - 1))
        positive += int((tie & (product > 0)).sum())
        negative += int((tie & (product < 0)).sum())
    return positive, negative


def max_pool(outputs):
    channels, height, width = outputs.shape
    height, width = height // 2, width // 2
    trimmed = outputs[:, : 2 * height, : 2 * width]
    return trimmed.reshape(channels, height, 2, width, 2).max(axis=(2, 4))


# layer


@dataclass
class LayerData:
    """What a layer reads from memory, decoded."""

    tensor: np.ndarray
    codes: np.ndarray
    weights: np.ndarray
    records: list
    codes_legal: bool
    malformed: list  # one flag per output channel


def read_layer(desc, memory):
    tensor = read_tensor(
        memory,
        desc.in_base,
        desc.in_ch_pitch,
        desc.in_row_pitch,
        desc.in_channels,
        desc.height,
        desc.width,
    )
    blob = memory.read(desc.wgt_base, desc.weight_bytes())
    codes, legal = unpack_weights(desc, blob)
    table = memory.read(desc.param_base, desc.param_bytes())
    raw = [
        table[channel * RECORD_BYTES : (channel + 1) * RECORD_BYTES].tobytes()
        for channel in range(desc.out_channels)
    ]
    malformed = [record_malformed(record) for record in raw]
    return LayerData(
        tensor=tensor,
        codes=codes,
        weights=codes_value(codes),
        records=[unpack_record(record) for record in raw],
        codes_legal=legal,
        malformed=malformed,
    )


@dataclass
class LayerResult:
    output: np.ndarray  # (Co, Ho, Wo) int8
    saturated: int
    acc: np.ndarray
    conv: np.ndarray  # clamped outputs before pooling
    channel_saturated: np.ndarray  # count per output channel


def compute_layer(desc, data):
    bias = [record.bias for record in data.records]
    acc = accumulate(desc, data.tensor, data.weights, bias)
    conv, saturated = requantize(acc, data.records)
    if desc.pool:
        out_height, out_width = desc.output_shape()
        saturated = saturated[:, : 2 * out_height, : 2 * out_width]
        output = max_pool(conv)
    else:
        output = conv
    return LayerResult(
        output=output.astype(np.int8),
        saturated=int(saturated.sum()),
        acc=acc,
        conv=conv,
        channel_saturated=saturated.sum(axis=(1, 2)),
    )


def run_layer(desc, memory):
    """Compute one layer from memory without touching it."""
    return compute_layer(desc, read_layer(desc, memory))


def output_positions(desc):
    """Outputs per channel that count towards the saturation count."""
    out_height, out_width = desc.output_shape()
    if desc.pool:
        return 4 * out_height * out_width
    return out_height * out_width


def tainted_channels(desc, memory, data):
    """Output channels whose outputs are undefined: an illegal code in their lane or a malformed
    record. A code of lane l only weighs terms of output channel l of its group."""
    tainted = np.array(data.malformed, dtype=bool)
    blob = np.frombuffer(memory.read(desc.wgt_base, desc.weight_bytes()).tobytes(), dtype="<u2")
    legal = codes_legal(blob.astype(np.int64))
    lane_codes = desc.block_bytes() // (2 * desc.lanes)
    per_lane = legal.reshape(desc.groups(), desc.chunks(), desc.lanes, lane_codes).all(axis=(1, 3))
    for group, lane in zip(*np.nonzero(~per_lane)):
        channel = group * desc.lanes + lane
        if channel < len(tainted):
            tainted[channel] = True
    return tainted


# engine


@dataclass
class ErrorRange:
    lo: int
    hi: int
    kind: str  # read, write or both
    resp: str  # slverr or decerr

    @property
    def cause(self):
        return CAUSE_SLVERR if self.resp == "slverr" else CAUSE_DECERR


def word_spans(spans):
    """Widen closed byte spans to the 16-byte words that hold them."""
    return [
        (lo - lo % WORD_BYTES, hi - hi % WORD_BYTES + WORD_BYTES - 1) for lo, hi in spans
    ]


def read_words(desc):
    spans = input_spans(desc) + [desc.weight_range(), desc.param_range()]
    return word_spans(spans)


def write_words(desc):
    return word_spans(output_spans(desc))


def touches(spans, error):
    return any(overlaps(span, (error.lo, error.hi)) for span in spans)


@dataclass
class Record:
    tag: int
    cause: int
    saturated: int
    # every cause the layer could report, when it has more than one error
    causes: tuple = ()
    # a failed or cancelled layer counts only what ran, which is bounded only
    # when no output outside the tainted channels would saturate
    exact: bool = True
    # outputs of channels with an illegal code or a malformed record, which may all count
    tainted: int = 0


@dataclass
class Completion:
    desc: Descriptor
    record: Record
    result: LayerResult = None  # None for failed and cancelled layers


class Engine:
    """Push checks, queue and in-order execution of accepted layers."""

    def __init__(self, memory):
        self.memory = memory
        self.pending = []
        self.records = []
        self.err_status = 0
        self.err_check = 0

    def push(self, desc):
        code = check_push(
            desc,
            err_status=self.err_status,
            slots_taken=len(self.pending) + len(self.records),
        )
        if code:
            self.err_check = code
            if code >= CHECK_RESERVED:
                self.err_status |= ERR_MALFORMED
            return code
        self.pending.append(desc)
        return 0

    def clear_errors(self):
        self.err_status = 0

    def pop_record(self):
        return self.records.pop(0) if self.records else None

    def layer_errors(self, desc, data, errors):
        causes = []
        if not data.codes_legal:
            causes.append(CAUSE_WEIGHT_CODE)
        if any(data.malformed):
            causes.append(CAUSE_PARAM)
        reads, writes = read_words(desc), write_words(desc)
        for error in errors:
            hit = error.kind in ("read", "both") and touches(reads, error)
            hit |= error.kind in ("write", "both") and touches(writes, error)
            if hit and error.cause not in causes:
                causes.append(error.cause)
        return causes

    def run(self, errors=(), abort_layer=None):
        """Run every pending layer in order and return their completions.

        abort_layer is the index, among the pending layers, of the oldest
        layer not yet completed when CTRL.ABORT is written.
        """
        completions = []
        failed = False
        for index, desc in enumerate(self.pending):
            tag = desc.tag_value
            if failed:
                try:
                    data = read_layer(desc, self.memory)
                    tainted = tainted_channels(desc, self.memory, data)
                    exact = not compute_layer(desc, data).channel_saturated[~tainted].any()
                    tainted = int(tainted.sum()) * output_positions(desc)
                except KeyError:
                    exact, tainted = False, 0
                record = Record(tag, CAUSE_CANCELLED, 0, exact=exact, tainted=tainted)
                completions.append(Completion(desc, record))
                continue

            data = read_layer(desc, self.memory)
            causes = self.layer_errors(desc, data, errors)
            if index == abort_layer:
                causes.append(CAUSE_ABORT)
            result = compute_layer(desc, data)
            if causes:
                failed = True
                tainted = tainted_channels(desc, self.memory, data)
                self.err_status |= ERR_BIT[causes[0]]
                record = Record(
                    tag,
                    causes[0],
                    0,
                    tuple(causes),
                    exact=not result.channel_saturated[~tainted].any(),
                    tainted=int(tainted.sum()) * output_positions(desc),
                )
                completions.append(Completion(desc, record))
                continue

            write_tensor(
                self.memory,
                desc.out_base,
                desc.out_ch_pitch,
                desc.out_row_pitch,
                result.output,
            )
            completions.append(
                Completion(desc, Record(tag, CAUSE_OK, result.saturated), result)
            )

        if abort_layer is not None and not self.pending:
            self.err_status |= ERR_BIT[CAUSE_ABORT]
        self.pending = []
        self.records.extend(completion.record for completion in completions)
        return completions
