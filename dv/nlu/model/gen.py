#!/usr/bin/env python3
"""Turn a nonlinear unit case file into a testbench stimulus file.

Usage: gen.py CASE.json OUTDIR

The case format is described in the README of the case folder. Every random
choice is drawn from the case seed, so a case always gives the same file, and
generation fails when an expected output breaks the specification's error
bound.
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nlu_model as model  # noqa: E402
import nlu_num as num  # noqa: E402
from nlu_stim import Expectation, GenerationError, Push  # noqa: E402

REGION_START = 0x1000_0000
PAGE = 4096
DEFAULT_LATENCY = (20, 60)


class Allocator:
    """Places tensors a page or more apart, so that no burst reaches two of them."""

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


def layout_pitches(rng, spec, channels, height, length):
    """(row pitch, channel pitch) of a tensor whose rows are length bytes."""
    layout = spec.get("layout", "planar")
    if layout == "planar":
        row, chan = length, length * height
    elif layout == "interleaved":
        row, chan = channels * length, length
    elif layout == "pitched":
        row = length + int(rng.integers(1, 40))
        row += 1 if row % 16 == 0 else 0
        chan = row * height + int(rng.integers(1, 60))
    else:
        raise GenerationError(f"unknown layout {layout}")
    return spec.get("row_pitch", row), spec.get("ch_pitch", chan)


def extent(channels, height, row_pitch, ch_pitch, length):
    return (channels - 1) * ch_pitch + (height - 1) * row_pitch + length


def draw_input(rng, shape, spec, zx, function):
    dist = spec.get("dist", "uniform")
    if dist == "uniform":
        tensor = rng.integers(-128, 128, shape)
    elif dist == "narrow":
        spread = spec.get("spread", 8)
        tensor = np.clip(zx + rng.integers(-spread, spread + 1, shape), -128, 127)
    elif dist == "constant":
        tensor = np.full(shape, spec.get("value", 0))
    elif dist == "ramp":
        tensor = (np.arange(np.prod(shape)).reshape(shape) + spec.get("start", 0)) % 256 - 128
    elif dist == "extreme":
        tensor = rng.choice([-128, 127], shape)
    elif dist == "ties":
        # several elements of every softmax vector share its maximum
        top = spec.get("value", 100)
        tensor = rng.integers(-128, top, shape)
        axis = 0 if function == num.SOFTMAX_C else None
        flat = np.moveaxis(tensor, 0, -1).reshape(-1, shape[0]) if axis == 0 else \
            tensor.reshape(shape[0], -1)
        for vector in flat:
            count = min(vector.size, int(rng.integers(2, 5)))
            vector[rng.choice(vector.size, count, replace=False)] = top
        tensor = np.moveaxis(flat.reshape(shape[1], shape[2], shape[0]), -1, 0) if axis == 0 \
            else flat.reshape(shape)
    else:
        raise GenerationError(f"unknown input distribution {dist}")
    return np.asarray(tensor, dtype=np.int64)


class Generator:
    def __init__(self, case):
        self.case = case
        self.rng = np.random.default_rng(case["seed"])
        self.allocator = Allocator(self.rng)
        self.memory = model.Memory()
        self.descs = []
        self.shapes = []

    def build(self, index, spec):
        rng = self.rng
        function = num.FUNCTION_NAMES[spec.get("function", "sigmoid")]
        in_spec = dict(spec.get("input", {}))
        out_spec = dict(spec.get("output", {}))
        source = None
        if "from" in in_spec:
            source = self.descs[in_spec["from"]]
            # a 16-bit output is read as two bytes an element
            spec.setdefault("W", source.width * source.out_bytes)
            spec.setdefault("H", source.height)
            spec.setdefault("C", source.channel_count)
        width, height, channels = spec["W"], spec["H"], spec["C"]
        out16 = bool(spec.get("out16", False))
        zx = spec.get("zx", 0)
        if zx == "random":
            zx = int(rng.integers(-128, 128))
        desc = model.Descriptor.build(
            function, width, height, channels, out16=out16, q=spec.get("Q", 7), zx=zx,
            m=spec.get("M", 1), k=spec.get("K", 4), zy=spec.get("zy", 0),
            tag=spec.get("tag", 0x100 + index))

        # input placement
        if source is not None:
            desc.in_base = source.out_base
            desc.in_row_pitch, desc.in_ch_pitch = source.out_row_pitch, source.out_ch_pitch
        else:
            desc.in_row_pitch, desc.in_ch_pitch = layout_pitches(rng, in_spec, channels, height,
                                                                 width)
            size = extent(channels, height, desc.in_row_pitch, desc.in_ch_pitch, width)
            desc.in_base = self.allocator.take(size, in_spec)
            tensor = draw_input(rng, (channels, height, width), in_spec, zx, function)
            # a push refused for its range can reach past the address space
            addresses = model.input_addresses(desc)
            inside = addresses <= model.ADDRESS_LIMIT
            self.memory.scatter(addresses[inside],
                                tensor.astype(np.int8).view(np.uint8)[inside])

        # output placement
        if spec.get("in_place"):
            desc.out_base = desc.in_base
            desc.out_row_pitch, desc.out_ch_pitch = desc.in_row_pitch, desc.in_ch_pitch
        elif "over_input_of" in out_spec:
            other = self.descs[out_spec["over_input_of"]]
            desc.out_base = other.in_base
            desc.out_row_pitch, desc.out_ch_pitch = layout_pitches(
                rng, out_spec, channels, height, desc.out_bytes * width)
        else:
            length = desc.out_bytes * width
            desc.out_row_pitch, desc.out_ch_pitch = layout_pitches(rng, out_spec, channels,
                                                                   height, length)
            size = extent(channels, height, desc.out_row_pitch, desc.out_ch_pitch, length)
            desc.out_base = self.allocator.take(size, out_spec)

        for name, value in spec.get("raw", {}).items():
            if name not in model.WORD_NAMES:
                raise GenerationError(f"unknown staging word {name}")
            setattr(desc, name, value & 0xFFFF_FFFF)
        for name, value in spec.get("set", {}).items():
            setattr(desc, name, getattr(desc, name) | value)
        for name, value in spec.get("add", {}).items():
            setattr(desc, name, (getattr(desc, name) + value) & 0xFFFF_FFFF)
        return desc

    def error_range(self, spec):
        desc = self.descs[spec["desc"]]
        tensor = spec.get("tensor", "input")
        at = spec.get("at", "middle")
        channels, height, width = desc.channel_count, desc.height, desc.width
        if at == "first":
            position = (0, 0, 0)
        elif at == "last":
            position = (channels - 1, height - 1, width - 1)
        elif at == "middle":
            position = (channels // 2, height // 2, width // 2)
        else:
            position = tuple(at)
        if tensor == "input":
            low = int(model.input_addresses(desc)[position])
        else:
            low = int(model.output_addresses(desc)[position][0])
        kind = spec.get("kind", "read" if tensor == "input" else "write")
        return model.ErrorRange(low, low + spec.get("length", 1) - 1, kind, spec["resp"])

    def generate(self):
        case = self.case
        later = case.get("after_idle", [])
        if later and isinstance(later[0], dict):
            later = [later]
        groups = [case["descriptors"]] + later
        pushes = []
        for group in groups:
            items = []
            for spec in group:
                spec = dict(spec)
                desc = self.build(len(self.descs), spec)
                self.descs.append(desc)
                perf = []
                if "beat_cycles_max" in spec:
                    perf.append(("beat_cycles_max", spec["beat_cycles_max"]))
                if "beat_cycles" in spec:
                    perf.append(("beat_cycles", spec["beat_cycles"]))
                items.append(Push(desc, spec.get("refused", 0), spec.get("keep", False), perf))
            pushes.append(items)

        errors = [self.error_range(spec) for spec in case.get("errors", [])]
        expectation = Expectation(self.memory, errors)
        for number, items in enumerate(pushes):
            if number == 0 and case.get("hold_records"):
                expectation.action("hold_records")
            for item in items:
                expectation.push(item)
            if number == 0:
                for key in ("abort_at", "abort_in_burst", "reset_at"):
                    if key in case:
                        expectation.action(f"{key} {case[key]}")
            expectation.wait_idle(last=number == len(pushes) - 1)
        for first, second, gap, channel in case.get("gap_max", []):
            expectation.sequence.append(f"gap_max {first} {second} {gap} {channel}")
        for first, second, gap in case.get("gap_min", []):
            expectation.sequence.append(f"gap_min {first} {second} {gap}")
        for count in case.get("error_bursts", []):
            expectation.sequence.append(f"error_bursts {count}")

        rd_latency = case.get("rd_latency", DEFAULT_LATENCY)
        wr_latency = case.get("wr_latency", rd_latency)
        header = [
            f"# {case.get('purpose', '')}",
            f"seed {case['seed']}",
            f"rd_latency {rd_latency[0]} {rd_latency[1]}",
            f"wr_latency {wr_latency[0]} {wr_latency[1]}",
            f"stall {case.get('stall', 0)}",
            f"timeout {case.get('timeout', expectation.timeout())}",
        ]
        return expectation.lines(header), expectation


def generate(case, outdir):
    lines, expectation = Generator(case).generate()
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    (outdir / "stim.txt").write_text("\n".join(lines) + "\n")
    return expectation


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("outdir", help="folder for stim.txt")
    args = parser.parse_args()
    case = json.loads(Path(args.case).read_text())
    try:
        expectation = generate(case, args.outdir)
    except (GenerationError, KeyError) as error:
        print(f"gen: {args.case}: {error}", file=sys.stderr)
        return 1
    for note in expectation.notes:
        print(note)
    print(", ".join(f"{count} {name}" for name, count in expectation.counts.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
