#!/usr/bin/env python3
"""Turn a run drawn by the nonlinear unit testbench's random classes into a stimulus file.

Usage: rand_expect.py DRAWN STIM

The drawn file holds the memory image, the error ranges, the descriptors and
the sequence points. The reference model adds the push refusals, the records,
the expected output bytes and the register checks.
"""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nlu_model as model  # noqa: E402
from nlu_stim import UNCERTAIN, Expectation, GenerationError, Push  # noqa: E402

SETTINGS = ("seed", "rd_latency", "wr_latency", "stall")


class DrawnFile:
    def __init__(self, text):
        self.settings = []
        self.memory = model.Memory()
        self.errors = []
        # (kind, payload) in file order
        self.steps = []
        for number, line in enumerate(text.splitlines(), 1):
            words = line.split()
            if not words:
                continue
            try:
                self.parse(words, line)
            except (ValueError, IndexError) as error:
                raise GenerationError(f"drawn file line {number}: {error}: {line}") from None

    def parse(self, words, line):
        head = words[0]
        if head.startswith("#"):
            if words[1:2] == ["segment"]:
                self.steps.append(("comment", line.strip()))
        elif head in SETTINGS:
            self.settings.append(line.strip())
        elif head == "mem":
            self.memory.write(int(words[1], 16), bytes.fromhex("".join(words[2:])))
        elif head == "error":
            if len(words) != 5 or words[3] not in ("read", "write", "both") or \
                    words[4] not in ("slverr", "decerr"):
                raise ValueError("error takes LO HI KIND RESP")
            self.errors.append(model.ErrorRange(int(words[1], 16), int(words[2], 16), words[3],
                                                words[4]))
        elif head == "desc":
            if len(words) != 13:
                raise ValueError("desc takes twelve words")
            self.steps.append(("desc", [int(word, 16) for word in words[1:]]))
        elif head in UNCERTAIN:
            if len(words) != 2:
                raise ValueError(f"{head} takes one number")
            self.steps.append(("action", f"{head} {int(words[1])}"))
        elif head == "wait_idle":
            self.steps.append(("wait_idle", None))
        else:
            raise ValueError(f"unknown directive {head}")


def expect(drawn):
    expectation = Expectation(drawn.memory, drawn.errors, strict=False)
    for kind, payload in drawn.steps:
        if kind == "comment":
            expectation.comment(payload)
        elif kind == "desc":
            expectation.push(Push(model.Descriptor.from_words(payload), refused=None))
        elif kind == "action":
            expectation.action(payload)
        else:
            expectation.wait_idle()
    expectation.wait_idle(last=True)
    header = drawn.settings + [f"timeout {expectation.timeout()}"]
    return expectation.lines(header), expectation


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("drawn", help="file written by the testbench with +draw")
    parser.add_argument("stim", help="stimulus file to write")
    args = parser.parse_args()
    try:
        lines, expectation = expect(DrawnFile(Path(args.drawn).read_text()))
    except GenerationError as error:
        print(f"rand_expect: {args.drawn}: {error}", file=sys.stderr)
        return 1
    Path(args.stim).write_text("\n".join(lines) + "\n")
    print(", ".join(f"{count} {name}" for name, count in expectation.counts.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
