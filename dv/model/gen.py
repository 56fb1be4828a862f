#!/usr/bin/env python3
"""Turn a case file into a testbench stimulus file.

Usage: gen.py CASE.json OUTDIR

The case format is described in the README of the case folder. Every random
choice is drawn from the case seed, so a case always gives the same file.
"""

import argparse
import json
import math
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gw_model as model  # noqa: E402

REGION_START = 0x1000_0000
PAGE = 4096
MEM_LINE_BYTES = 256

DEFAULT_LATENCY = (20, 60)


# weight codes


def random_terms(rng, shape, magnitudes=(1, 3, 5, 7), exponents=(0, 1, 2, 3, 4)):
    sign = rng.integers(0, 2, shape)
    magnitude = rng.choice(magnitudes, shape)
    exponent = rng.choice(exponents, shape)
    return (sign << 7) | (magnitude << 3) | exponent


def zero_terms(rng, shape):
    """Terms of magnitude zero with any sign and a legal exponent."""
    return (rng.integers(0, 2, shape) << 7) | rng.integers(0, 5, shape)


def cancelling_codes(rng, shape):
    """Two terms of equal size and opposite sign, so the weight is zero."""
    first = random_terms(rng, shape)
    return first | ((first ^ 0x80) << 8)


def random_codes(rng, shape, pattern):
    if pattern == "random":
        kind = rng.choice(3, shape, p=[0.15, 0.35, 0.5])
        low = np.where(kind == 0, zero_terms(rng, shape), random_terms(rng, shape))
        high = np.where(kind == 2, random_terms(rng, shape), zero_terms(rng, shape))
        return low | (high << 8)
    if pattern == "max":
        sign = rng.integers(0, 2, shape)
        return np.where(sign == 1, 0xBCBC, 0x3C3C)
    if pattern == "max_positive":
        return np.full(shape, 0x3C3C)
    if pattern == "tie":
        # every weight a multiple of 16
        low = random_terms(rng, shape, magnitudes=(0, 1, 3), exponents=(4,))
        high = random_terms(rng, shape, magnitudes=(0, 1), exponents=(4,))
        return low | (high << 8)
    if pattern == "small":
        low = random_terms(rng, shape, magnitudes=(0, 1), exponents=(0, 1))
        return low | (zero_terms(rng, shape) << 8)
    if pattern == "zero":
        return np.zeros(shape, dtype=np.int64)
    raise ValueError(f"unknown weight pattern {pattern}")


def cancel_codes(rng, desc):
    """Even output channels sum to zero over channel pairs with equal inputs."""
    shape = model.weight_shape(desc)
    if desc.kernel == model.KERNEL_DEPTHWISE:
        return cancelling_codes(rng, shape)
    codes = random_codes(rng, shape, "random")
    channels = desc.in_channels
    for pair in range(0, channels - 1, 2):
        codes[0::2, pair + 1] = codes[0::2, pair] ^ 0x8080
    if channels % 2:
        codes[0::2, channels - 1] = cancelling_codes(rng, codes[0::2, channels - 1].shape)
    return codes


# scale fitting


def fit_terms(target, count=4):
    """Best sum of up to count signed powers of two (exponents 0..23)."""
    if count == 0 or abs(target) < 0.5:
        return [], abs(target)
    best_terms, best_error = [], abs(target)
    exponent = math.log2(abs(target))
    candidates = {
        min(max(math.floor(exponent), 0), model.MAX_SCALE_EXPONENT),
        min(max(math.ceil(exponent), 0), model.MAX_SCALE_EXPONENT),
    }
    sign = 1 if target < 0 else 0
    for candidate in candidates:
        value = (-1 if sign else 1) * (1 << candidate)
        rest, error = fit_terms(target - value, count - 1)
        if error < best_error:
            best_terms, best_error = [(sign, candidate)] + rest, error
    return best_terms, best_error


def fit_scale(multiplier, shift=None, count=4):
    """Return (terms, shift) with sum(terms) / 2^shift close to multiplier."""
    if shift is None:
        limit = 1.5 * (1 << model.MAX_SCALE_EXPONENT)
        shift = 31
        while shift > 0 and abs(multiplier) * (1 << shift) > limit:
            shift -= 1
    terms, _ = fit_terms(multiplier * (1 << shift), count)
    return terms, shift


# tensors


def draw_input(rng, shape, spec, zx):
    dist = spec.get("dist", "uniform")
    if dist == "uniform":
        tensor = rng.integers(-128, 128, shape)
    elif dist == "narrow":
        spread = spec.get("spread", 8)
        tensor = np.clip(zx + rng.integers(-spread, spread + 1, shape), -128, 127)
    elif dist == "extreme":
        tensor = rng.choice([-128, 127], shape)
    elif dist == "max":
        tensor = np.full(shape, -128 if zx >= 0 else 127)
    elif dist == "constant":
        tensor = np.full(shape, spec.get("value", 0))
    else:
        raise ValueError(f"unknown input distribution {dist}")
    if spec.get("pairs"):
        tensor[1::2] = tensor[0:-1:2][: tensor[1::2].shape[0]]
    return tensor.astype(np.int8)


def layout_pitches(rng, spec, channels, height, width):
    layout = spec.get("layout", "dense")
    if layout == "dense":
        row, chan = width, width * height
    elif layout == "pitched":
        row = width + int(rng.integers(1, 40))
        if row % 16 == 0:
            row += 1
        chan = row * height + int(rng.integers(1, 60))
    elif layout == "interleaved":
        row, chan = channels * width, width
    else:
        raise ValueError(f"unknown layout {layout}")
    return spec.get("row_pitch", row), spec.get("ch_pitch", chan)


def extent(channels, height, width, row_pitch, ch_pitch):
    return (channels - 1) * ch_pitch + (height - 1) * row_pitch + width


class Allocator:
    def __init__(self, rng):
        self.rng = rng
        self.next = REGION_START

    def take(self, size, spec):
        if "base" in spec:
            return spec["base"]
        offset = spec.get("offset", 0)
        if offset == "random":
            offset = int(self.rng.integers(1, PAGE))
            offset += 1 if offset % 16 == 0 else 0
        base = -(-self.next // PAGE) * PAGE + offset
        self.next = base + max(size, 1) + PAGE
        return base


# parameter records


CLAMP_CHOICES = ("full", "relu", "relu6", "tight")


def random_clamp(rng, zy, style):
    if style == "full":
        return -128, 127
    if style == "relu":
        return zy, 127
    if style == "relu6":
        return zy, min(127, zy + int(rng.integers(20, 90)))
    lo = int(rng.integers(-100, 20))
    return lo, min(127, lo + int(rng.integers(0, 80)))


def make_records(rng, spec, acc):
    """One record per output channel, fitted to the accumulator spread."""
    pattern = spec.get("pattern", "random")
    records = []
    if pattern == "explicit":
        listed = spec["records"]
        for channel in range(acc.shape[0]):
            entry = dict(listed[channel % len(listed)])
            entry["terms"] = [tuple(pair) for pair in entry.get("terms", [])]
            records.append(model.ParamRecord(**entry))
        return records

    overall = float(np.sqrt(np.mean(acc.astype(np.float64) ** 2))) + 1.0
    for channel in range(acc.shape[0]):
        values = acc[channel]
        if values.size >= 16:
            spread = max(float(values.std()), overall / 4)
            center = float(values.mean())
        else:
            # too few pixels for a spread of their own
            spread, center = overall, 0.0
        target = float(rng.uniform(24, 64)) * spec.get("gain", 1.0)
        zy = int(rng.integers(-32, 33))
        bias = int(rng.integers(-int(spread // 2) - 1, int(spread // 2) + 1))
        bias = int(np.clip(bias - center, -(1 << 23), (1 << 23) - 1))
        if spec.get("no_saturation"):
            # keep every output inside the INT8 range
            zy = int(rng.integers(-16, 17))
            peak = max(float(np.abs(values + bias).max()), 1.0)
            target = min(target, 100.0 * spread / peak)

        if pattern == "tie":
            exponent = int(rng.integers(0, 11))
            bias = 16 * int(rng.integers(-20, 21))
            record = model.ParamRecord(
                bias=bias, shift=exponent + 5, terms=[(0, exponent)], zy=zy
            )
        elif pattern == "shift0":
            sign = int(rng.integers(0, 2))
            bias = int(rng.integers(-20, 21))
            record = model.ParamRecord(bias=bias, shift=0, terms=[(sign, 0)], zy=zy)
        else:
            shift = spec.get("shift")
            if shift is None and pattern == "random":
                # vary the shift below the most precise one
                _, best = fit_scale(target / spread)
                shift = int(rng.integers(max(best - 6, 0), best + 1))
            if pattern == "saturate":
                target *= 8
            negative = rng.random() < 0.5 and pattern != "saturate"
            while True:
                terms, fitted_shift = fit_scale(target / spread, shift)
                if negative:
                    # negative scales are legal
                    terms = [(1 - sign, exponent) for sign, exponent in terms]
                record = model.ParamRecord(bias=bias, shift=fitted_shift, terms=terms, zy=zy)
                if not spec.get("no_saturation"):
                    break
                _, saturated = model.requantize(values[None] + bias, [record])
                if not saturated.any():
                    break
                target *= 0.8

        style = spec.get("clamp")
        if style is None:
            style = "tight" if pattern == "clamp" else "full"
            if pattern == "random":
                style = rng.choice(CLAMP_CHOICES, p=[0.5, 0.25, 0.15, 0.1])
        record.lo, record.hi = random_clamp(rng, record.zy, style)
        if style == "tight" and channel == 0:
            record.hi = record.lo
        records.append(record)
    return records


def corrupt_record(raw, kind):
    raw = bytearray(raw)
    if kind == "shift_reserved":
        raw[3] |= 0x20
    elif kind == "term_reserved":
        raw[4] |= 0x20
    elif kind == "exponent":
        raw[4] = 0x80 | 24
    elif kind == "disabled_exponent":
        raw[7] = 31
    elif kind == "bounds":
        raw[9], raw[10] = 0x10, 0x0F
    elif kind == "tail":
        raw[15] = 0x01
    else:
        raise ValueError(f"unknown record fault {kind}")
    return bytes(raw)


# layers


@dataclass
class Layer:
    spec: dict
    desc: model.Descriptor
    refused: int = 0
    tensor: np.ndarray = None
    notes: list = field(default_factory=list)
    # saturation count with every earlier layer's whole output in memory, every output of a
    # channel with an illegal code or a malformed record counted
    full_saturated: int = 0


def span_lines(directive, address, data, prefix=""):
    data = bytes(data)
    for start in range(0, len(data), MEM_LINE_BYTES):
        chunk = data[start : start + MEM_LINE_BYTES]
        yield f"{directive} {prefix}{address + start:x} {chunk.hex()}"


def write_input(memory, layer, tensor):
    desc = layer.desc
    model.write_tensor(memory, desc.in_base, desc.in_ch_pitch, desc.in_row_pitch, tensor)


class Generator:
    def __init__(self, case):
        self.case = case
        self.rng = np.random.default_rng(case["seed"])
        self.lanes = case.get("lanes", model.GROUP_LANES)
        self.allocator = Allocator(self.rng)
        self.initial = model.Memory()
        self.scratch = model.Memory()
        self.layers = []
        self.prebuilt = []
        self.failing_case = (
            "errors" in case
            or "abort_at" in case
            or "abort_in_burst" in case
            or "reset_at" in case
            or any(
                "illegal" in layer.get("weights", {}) or "malformed" in layer.get("params", {})
                for layer in case["layers"]
            )
        )

    def build_layer(self, index, spec):
        rng = self.rng
        prebuilt = None
        if "accuracy" in spec:
            import accuracy

            prebuilt = accuracy.build(spec["accuracy"])
            self.prebuilt.append(prebuilt)
            spec = dict(prebuilt.spec, **spec)
        if self.failing_case:
            # a failed layer reports the count of what ran, known only when zero
            spec["params"] = dict(spec.get("params", {}), no_saturation=True)
        kernel = model.KERNEL_NAMES[spec.get("kernel", "3x3")]
        in_spec = dict(spec.get("input", {}))
        out_spec = dict(spec.get("output", {}))

        source = None
        if "from" in in_spec:
            source = self.layers[in_spec["from"]].desc
            out_height, out_width = source.output_shape()
            spec.setdefault("W", out_width)
            spec.setdefault("H", out_height)
            spec.setdefault("C", source.out_channels)
            if (spec["W"], spec["H"], spec["C"]) != (
                out_width,
                out_height,
                source.out_channels,
            ):
                raise ValueError(f"layer {index} does not match its producer")

        width, height, channels = spec["W"], spec["H"], spec["C"]
        out_channels = spec.get("Co", channels if kernel == model.KERNEL_DEPTHWISE else 16)
        pad = spec.get("pad", 0)
        pad = tuple(pad) if isinstance(pad, list) else (pad,) * 4
        zx = spec.get("zx", "random")
        if zx == "random":
            zx = int(rng.integers(-24, 25))

        desc = model.Descriptor.build(
            kernel,
            width,
            height,
            channels,
            out_channels,
            stride=spec.get("stride", 1),
            pool=spec.get("pool", False),
            pad=pad,
            zx=zx,
            tag=spec.get("tag", 0x100 + index),
            lanes=self.lanes,
        )
        for name, value in spec.get("raw", {}).items():
            setattr(desc, name, value)
        layer = Layer(spec=spec, desc=desc)

        # input placement
        if source is not None:
            desc.in_base = source.out_base
            desc.in_row_pitch = source.out_row_pitch
            desc.in_ch_pitch = source.out_ch_pitch
        else:
            desc.in_row_pitch, desc.in_ch_pitch = layout_pitches(
                rng, in_spec, channels, height, width
            )
            size = extent(channels, height, width, desc.in_row_pitch, desc.in_ch_pitch)
            desc.in_base = self.allocator.take(size, in_spec)

        # output placement
        out_height, out_width = desc.output_shape()
        if out_spec.get("same_as_input"):
            desc.out_base = desc.in_base
            desc.out_row_pitch = desc.in_row_pitch
            desc.out_ch_pitch = desc.in_ch_pitch
        else:
            rows, cols = max(out_height, 1), max(out_width, 1)
            desc.out_row_pitch, desc.out_ch_pitch = layout_pitches(
                rng, out_spec, out_channels, rows, cols
            )
            size = extent(out_channels, rows, cols, desc.out_row_pitch, desc.out_ch_pitch)
            if "over_input_of" in out_spec:
                desc.out_base = self.layers[out_spec["over_input_of"]].desc.in_base
            elif "over_weights_of" in out_spec:
                desc.out_base = self.layers[out_spec["over_weights_of"]].desc.wgt_base
            elif "over_params_of" in out_spec:
                desc.out_base = self.layers[out_spec["over_params_of"]].desc.param_base
            elif "over_output_of" in out_spec:
                other = self.layers[out_spec["over_output_of"]].desc
                desc.out_row_pitch = other.out_row_pitch
                desc.out_ch_pitch = other.out_ch_pitch
                desc.out_base = other.out_base + out_spec.get("channel", 0) * other.out_ch_pitch
            else:
                desc.out_base = self.allocator.take(size, out_spec)
            desc.out_base += out_spec.get("plus", 0)

        wgt_spec = spec.get("weights", {})
        param_spec = spec.get("params", {})
        if "from_output" in wgt_spec:
            desc.wgt_base = self.layers[wgt_spec["from_output"]].desc.out_base
        else:
            desc.wgt_base = self.allocator.take(desc.weight_bytes(), wgt_spec)
        if "from_output" in param_spec:
            desc.param_base = self.layers[param_spec["from_output"]].desc.out_base
        else:
            desc.param_base = self.allocator.take(desc.param_bytes(), param_spec)

        layer.refused = model.check_push(desc)
        expected = spec.get("expect_refused", 0)
        if layer.refused != expected:
            raise ValueError(
                f"layer {index}: push check gives {layer.refused}, case expects {expected}"
            )
        if layer.refused:
            return layer

        # input tensor
        if in_spec.get("produced"):
            self.fill_unwritten(desc, in_spec, zx)
        if source is not None or in_spec.get("produced"):
            tensor = model.read_tensor(
                self.scratch,
                desc.in_base,
                desc.in_ch_pitch,
                desc.in_row_pitch,
                channels,
                height,
                width,
            )
        elif prebuilt is not None:
            tensor = prebuilt.tensor
            write_input(self.initial, layer, tensor)
            write_input(self.scratch, layer, tensor)
        else:
            if wgt_spec.get("pattern") == "cancel":
                in_spec.setdefault("pairs", True)
            tensor = draw_input(rng, (channels, height, width), in_spec, zx)
            write_input(self.initial, layer, tensor)
            write_input(self.scratch, layer, tensor)
        layer.tensor = tensor

        # weights
        pattern = wgt_spec.get("pattern", "random")
        if prebuilt is not None:
            codes = prebuilt.codes
        elif "from_output" in wgt_spec:
            # the blob is whatever the earlier layer wrote there
            codes, legal = model.unpack_weights(
                desc, self.scratch.read(desc.wgt_base, desc.weight_bytes())
            )
            if not legal:
                raise ValueError(f"layer {index}: produced weight blob holds illegal codes")
        elif pattern == "cancel":
            codes = cancel_codes(rng, desc)
        elif pattern == "explicit":
            codes = np.array(wgt_spec["codes"], dtype=np.int64).reshape(
                model.weight_shape(desc)
            )
        else:
            codes = random_codes(rng, model.weight_shape(desc), pattern)
        blob = bytearray(model.pack_weights(desc, codes))
        illegal = wgt_spec.get("illegal")
        if illegal:
            offset = illegal.get("block", 0) * desc.block_bytes() + 2 * illegal.get("index", 0)
            blob[offset : offset + 2] = illegal.get("code", 0x0030).to_bytes(2, "little")

        # records
        zero_bias = [0] * out_channels
        acc = model.accumulate(desc, tensor, model.codes_value(codes), zero_bias)
        if prebuilt is not None:
            records = prebuilt.records
        elif "from_output" in param_spec:
            table = self.scratch.read(desc.param_base, desc.param_bytes()).tobytes()
            raw = [
                table[channel * model.RECORD_BYTES : (channel + 1) * model.RECORD_BYTES]
                for channel in range(out_channels)
            ]
            if any(model.record_malformed(record) for record in raw):
                raise ValueError(f"layer {index}: produced parameter table is malformed")
            records = [model.unpack_record(record) for record in raw]
        else:
            records = make_records(rng, param_spec, acc)
        table = bytearray(b"".join(record.pack() for record in records))
        unused = desc.param_bytes() - len(table)
        table += rng.integers(0, 256, unused, dtype=np.uint8).tobytes()
        malformed = param_spec.get("malformed")
        if malformed:
            start = malformed.get("channel", 0) * model.RECORD_BYTES
            end = start + model.RECORD_BYTES
            table[start:end] = corrupt_record(table[start:end], malformed.get("fault", "bounds"))

        for memory in (self.initial, self.scratch):
            if "from_output" not in wgt_spec:
                memory.write(desc.wgt_base, bytes(blob))
            if "from_output" not in param_spec:
                memory.write(desc.param_base, bytes(table))

        data = model.read_layer(desc, self.scratch)
        result = model.compute_layer(desc, data)
        tainted = model.tainted_channels(desc, self.scratch, data)
        layer.full_saturated = int(
            np.where(tainted, model.output_positions(desc), result.channel_saturated).sum()
        )
        model.write_tensor(
            self.scratch, desc.out_base, desc.out_ch_pitch, desc.out_row_pitch, result.output
        )
        full = acc + np.array([record.bias for record in records])[:, None, None]
        positive, negative = model.count_ties(full, records)
        layer.notes.append(
            f"layer {index}: {out_channels}x{out_height}x{out_width} out, "
            f"saturated {result.saturated}, ties +{positive} -{negative}"
        )
        if spec.get("require_ties") and not (positive and negative):
            raise ValueError(f"layer {index}: no rounding ties of both signs")
        return layer

    def fill_unwritten(self, desc, spec, zx):
        """Give initial values to the input bytes that no earlier layer writes."""
        starts = model.tensor_rows(
            desc.in_base, desc.in_ch_pitch, desc.in_row_pitch, desc.in_channels, desc.height
        )
        rows = [
            (int(start), self.scratch.written(int(start), desc.width))
            for start in starts.ravel().tolist()
        ]
        rows = [(start, flags) for start, flags in rows if not flags.all()]
        if not rows:
            return
        values = draw_input(self.rng, (len(rows), desc.width), spec, zx)
        for (start, flags), row in zip(rows, values):
            for column in np.flatnonzero(~flags).tolist():
                data = row[column : column + 1].tobytes()
                self.initial.write(start + column, data)
                self.scratch.write(start + column, data)

    # error ranges

    def error_range(self, spec):
        desc = self.layers[spec["layer"]].desc
        tensor = spec.get("tensor", "input")
        at = spec.get("at", "middle")
        if tensor in ("input", "output"):
            if tensor == "input":
                channels, height, width = desc.in_channels, desc.height, desc.width
                base, row_pitch, ch_pitch = desc.in_base, desc.in_row_pitch, desc.in_ch_pitch
            else:
                height, width = desc.output_shape()
                channels = desc.out_channels
                base, row_pitch, ch_pitch = desc.out_base, desc.out_row_pitch, desc.out_ch_pitch
            if at == "first":
                position = (0, 0, 0)
            elif at == "last":
                position = (channels - 1, height - 1, width - 1)
            elif at == "middle":
                position = (channels // 2, height // 2, width // 2)
            elif isinstance(at, int):
                position = (0, 0, at)
            else:
                position = tuple(at)
            channel, row, column = position
            low = base + channel * ch_pitch + row * row_pitch + column
        else:
            first, last = desc.weight_range() if tensor == "weights" else desc.param_range()
            low = {"first": first, "last": last, "middle": (first + last) // 2}.get(at, first)
            if isinstance(at, int):
                low = first + at
        return model.ErrorRange(low, low + spec.get("length", 1) - 1, spec["kind"], spec["resp"])

    # timing estimate

    def estimate_cycles(self):
        cycles = 0
        for layer in self.layers:
            desc = layer.desc
            if layer.refused:
                continue
            conv_height, conv_width = desc.conv_shape()
            pixels = conv_height * conv_width
            if desc.kernel == model.KERNEL_DEPTHWISE:
                beats = -(-pixels // 4) * desc.groups()
            else:
                beats = pixels * desc.chunks() * desc.groups()
            words = (desc.input_range()[1] - desc.input_range()[0]) // 16 * desc.groups()
            words += desc.weight_bytes() // 16 + desc.param_bytes() // 16
            words += (desc.output_range()[1] - desc.output_range()[0]) // 16
            cycles += beats + words
        return 40_000 + 8 * cycles

    # output

    def generate(self):
        case = self.case
        # layers pushed after a wait for idle, one group or a list of groups
        later = case.get("after_idle", [])
        if later and isinstance(later[0], dict):
            later = [later]
        specs = [case["layers"]] + later
        groups = []
        for group in specs:
            start = len(self.layers)
            for spec in group:
                self.layers.append(self.build_layer(len(self.layers), dict(spec)))
            groups.append(self.layers[start:])

        errors = [self.error_range(spec) for spec in case.get("errors", [])]
        abort_layer = None
        if "abort_at" in case:
            abort_layer = case.get("abort_layer", 0)
        # an abort in a write burst, or one timed to meet a completion, can reach any layer of
        # the first group
        uncertain = "abort_in_burst" in case or abort_layer == "any"
        if uncertain:
            abort_layer = None
        lost = "reset_at" in case
        if len(groups) > 1 and self.failing_case:
            self.check_independent(groups)

        engine = model.Engine(self.initial.copy())
        completions = []
        # output and record lines of the first group when an abort or reset makes them uncertain
        expected = []
        skip = 0
        for number, group in enumerate(groups):
            if not group:
                continue
            found = []
            for layer in group:
                code = engine.push(layer.desc)
                if code == model.CHECK_NO_SLOT:
                    # the testbench pops records and pushes again
                    found.extend(engine.run(errors))
                    engine.records.clear()
                    code = engine.push(layer.desc)
                if code != layer.refused:
                    raise ValueError(f"engine refused with {code}, checks gave {layer.refused}")
                if code:
                    engine.clear_errors()
            if number == 0 and lost:
                # a reset loses every layer of the group without a record
                for layer in group:
                    if not layer.refused:
                        low, high = layer.desc.output_range()
                        expected.append(([f"may_write {low:x} {high:x}"], []))
                engine.pending = []
                continue
            if number == 0 and uncertain:
                found.extend(engine.run())
                for completion in found:
                    expected.append(self.abort_lines(engine, completion))
                skip = len(found)
            else:
                found.extend(engine.run(errors, abort_layer if number == 0 else None))
            completions.extend(found)
            engine.records.clear()
            engine.clear_errors()

        lines = [f"# {case.get('purpose', '')}"]
        for layer in self.layers:
            lines.extend(f"# {note}" for note in layer.notes)
        rd_latency = case.get("rd_latency", DEFAULT_LATENCY)
        wr_latency = case.get("wr_latency", rd_latency)
        lines.append(f"seed {case['seed']}")
        lines.append(f"rd_latency {rd_latency[0]} {rd_latency[1]}")
        lines.append(f"wr_latency {wr_latency[0]} {wr_latency[1]}")
        lines.append(f"stall {case.get('stall', 0)}")
        limit = self.estimate_cycles()
        for key in ("abort_at", "abort_in_burst", "reset_at"):
            if case.get(key) is not None:
                limit += case[key]
        if uncertain:
            limit += 200_000
        lines.append(f"timeout {case.get('timeout', limit)}")
        for error in errors:
            lines.append(f"error {error.lo:x} {error.hi:x} {error.kind} {error.resp}")

        for address, data in self.initial.runs():
            lines.extend(span_lines("mem", address, data))

        for number, group in enumerate(groups):
            if number and group and not lost:
                lines.append("wait_idle")
            for layer in group:
                lines.append("desc " + " ".join(f"{word:x}" for word in layer.desc.words()))
                if layer.refused:
                    lines.append(f"push_expect refused {layer.refused}")
            if number == 0:
                for key in ("abort_at", "abort_in_burst", "reset_at"):
                    if key in case:
                        lines.append(f"{key} {case[key]}")

        # a byte written by two layers must end with the later value
        spans = []
        overwritten = set()
        for completion in completions[skip:]:
            desc = completion.desc
            if completion.result is None:
                for low, high in model.output_spans(desc):
                    lines.append(f"may_write {low:x} {high:x}")
                continue
            for span in model.output_spans(desc):
                for other in spans:
                    if model.overlaps(span, other):
                        overwritten.add((max(span[0], other[0]), min(span[1], other[1])))
                spans.append(span)
        for low, high in sorted(overwritten):
            lines.append(f"may_write {low:x} {high:x}")
        for low, high in merge_spans(spans):
            lines.extend(span_lines("out", low, engine.memory.read(low, high - low + 1)))
        for group_lines in expected:
            lines.extend(group_lines[0])

        for group_lines in expected:
            lines.extend(group_lines[1])
        full_counts = {id(layer.desc): layer.full_saturated for layer in self.layers}
        for completion in completions[skip:]:
            record = completion.record
            if len(record.causes) > 1:
                raise ValueError(f"tag {record.tag:x} has several causes {record.causes}")
            count = record.saturated
            if not record.exact and record.cause == model.CAUSE_CANCELLED:
                # a cancelled reader of a failed layer's output saw undefined bytes, and counts at
                # most its run on the whole output
                count = full_counts[id(completion.desc)]
            elif not record.exact:
                raise ValueError(
                    f"tag {record.tag:x} fails but would saturate, so its count is unknown"
                )
            elif record.cause != model.CAUSE_OK:
                count += record.tainted
            lines.append(f"record {record.tag:x} {record.cause} {count}")
        for count in case.get("error_bursts", []):
            lines.append(f"error_bursts {count}")

        for index, layer in enumerate(self.layers):
            if "util_min" in layer.spec:
                lines.append(f"util_min {index} {layer.spec['util_min']}")
        for first_index, second_index, gap in case.get("gap_max", []):
            lines.append(f"gap_max {first_index} {second_index} {gap}")
        return lines, completions

    def abort_lines(self, engine, completion):
        """Output and record lines of a layer that an abort may or may not reach."""
        desc, record = completion.desc, completion.record
        low, high = desc.output_range()
        outputs = [f"may_write {low:x} {high:x}"]
        for span_low, span_high in model.output_spans(desc):
            data = engine.memory.read(span_low, span_high - span_low + 1)
            outputs.extend(span_lines("out_ok", span_low, data, prefix=f"{record.tag:x} "))
        return outputs, [f"record_abort {record.tag:x} {record.saturated}"]

    def check_independent(self, groups):
        """Layers after a failed group must not read what that group may have written."""
        written = []
        for group in groups:
            for layer in group:
                desc = layer.desc
                reads = (desc.input_range(), desc.weight_range(), desc.param_range())
                if any(model.overlaps(read, out) for read in reads for out in written):
                    raise ValueError(f"tag {desc.tag_value:x} reads the output of an earlier group")
            written.extend(layer.desc.output_range() for layer in group if not layer.refused)


def merge_spans(spans):
    """Union of closed byte ranges that overlap, in address order."""
    merged = []
    for low, high in sorted(spans):
        if merged and low <= merged[-1][1]:
            merged[-1][1] = max(merged[-1][1], high)
        else:
            merged.append([low, high])
    return [tuple(span) for span in merged]


def generate(case, outdir):
    lines, completions = Generator(case).generate()
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    (outdir / "stim.txt").write_text("\n".join(lines) + "\n")
    return completions


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("outdir", help="folder for stim.txt")
    args = parser.parse_args()
    case = json.loads(Path(args.case).read_text())
    completions = generate(case, args.outdir)
    for completion in completions:
        record = completion.record
        print(f"tag {record.tag:04x} cause {record.cause} saturated {record.saturated}")


if __name__ == "__main__":
    main()
