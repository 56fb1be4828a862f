#!/usr/bin/env python3
"""Turn a stimulus file of the model into memory images for the gate-level testbench.

Usage: gate_case.py STIM OUTDIR

The testbench reads three files from OUTDIR with $readmemh: case.hex (window
base, watchdog, layer count, then per layer the twelve descriptor words and
the expected tag, cause and saturation count), mem.hex (the memory image) and
expect.hex (the expected output bytes, each with bit 8 set to mark it).
"""

import argparse
import sys
from pathlib import Path

WINDOW_BYTES = 1 << 16
DESC_WORDS = 12
LAYER_WORDS = DESC_WORDS + 3
MAX_LAYERS = 8

# the testbench serves memory with its own fixed latency and never stalls
IGNORED = {"seed", "rd_latency", "wr_latency", "stall"}


def parse_bytes(tokens):
    text = "".join(tokens)
    if len(text) % 2:
        raise ValueError("odd number of hex digits")
    return bytes.fromhex(text)


def read_stim(path):
    memory = {}
    expected = {}
    layers = []
    records = []
    timeout = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        tokens = line.split()
        if not tokens or tokens[0].startswith("#"):
            continue
        kind = tokens[0]
        if kind in IGNORED:
            continue
        if kind == "timeout":
            timeout = int(tokens[1])
        elif kind in ("mem", "out"):
            address = int(tokens[1], 16)
            target = memory if kind == "mem" else expected
            for offset, value in enumerate(parse_bytes(tokens[2:])):
                target[address + offset] = value
        elif kind == "desc":
            if len(tokens) != DESC_WORDS + 1:
                raise ValueError(f"line {number}: desc takes {DESC_WORDS} words")
            layers.append([int(word, 16) for word in tokens[1:]])
        elif kind == "errors":
            # the testbench expects every error register to read zero at the end
            if tokens[1:] != ["0", "0", "0"]:
                raise ValueError(f"line {number}: only 'errors 0 0 0' is supported at gate level")
        elif kind == "record":
            records.append((int(tokens[1], 16), int(tokens[2]), int(tokens[3])))
        else:
            raise ValueError(f"line {number}: '{kind}' is not supported at gate level")
    if timeout is None:
        raise ValueError("no timeout given")
    if not layers or len(layers) != len(records) or len(layers) > MAX_LAYERS:
        raise ValueError(f"{len(layers)} descriptors and {len(records)} records")
    return memory, expected, layers, records, timeout


def write_image(path, image, base, flag=0):
    lines = []
    last = None
    for address in sorted(image):
        if last is None or address != last + 1:
            lines.append(f"@{address - base:x}")
        lines.append(f"{flag | image[address]:02x}")
        last = address
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("stim", type=Path)
    parser.add_argument("outdir", type=Path)
    args = parser.parse_args()

    try:
        memory, expected, layers, records, timeout = read_stim(args.stim)
    except (ValueError, IndexError) as error:
        print(f"{args.stim}: {error}", file=sys.stderr)
        return 1

    # one window holds every byte the layers read or write
    addresses = list(memory) + list(expected)
    base = min(addresses) & ~(WINDOW_BYTES - 1)
    if max(addresses) >= base + WINDOW_BYTES:
        print(f"{args.stim}: data spans more than {WINDOW_BYTES} bytes", file=sys.stderr)
        return 1

    words = [base, timeout, len(layers)]
    for desc, (tag, cause, saturated) in zip(layers, records):
        words += desc + [tag, cause, saturated]
    words += [0] * (MAX_LAYERS - len(layers)) * LAYER_WORDS
    args.outdir.mkdir(parents=True, exist_ok=True)
    (args.outdir / "case.hex").write_text("".join(f"{word:08x}\n" for word in words))
    write_image(args.outdir / "mem.hex", memory, base)
    write_image(args.outdir / "expect.hex", expected, base, flag=0x100)
    print(f"{len(layers)} layers, {len(memory)} bytes in, {len(expected)} bytes expected")
    return 0


if __name__ == "__main__":
    sys.exit(main())
