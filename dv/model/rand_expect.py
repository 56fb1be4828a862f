#!/usr/bin/env python3
"""Turn a run drawn by the testbench's random layer classes into a stimulus file.

The drawn file holds the memory image, the descriptors and the sequence
(abort, reset and idle points). The reference model adds the push refusals,
the expected records and the expected output bytes.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gw_model as model  # noqa: E402

LINE_BYTES = 256
IN_BURST_WAIT = 200_000

SEG_CLEAN = 0
SEG_QUEUE_FULL = 1
SEG_CHAIN = 2
SEG_ERROR = 3
SEG_ABORT = 4
SEG_RESET = 5
SEG_IDLE_ABORT = 6
SEG_CHAIN_ERROR = 7
SEG_CHAIN_ABORT = 8
SEG_CHAIN_RESET = 9
SEG_RESUME = 10


class Segment:
    def __init__(self, kind):
        self.kind = kind
        self.accepted = []
        self.abort = False
        self.reset = False
        self.delay = 0


def byte_lines(directive, address, data, prefix=""):
    lines = []
    for start in range(0, len(data), LINE_BYTES):
        chunk = bytes(data[start : start + LINE_BYTES])
        lines.append(f"{directive} {prefix}{address + start:x} {chunk.hex()}")
    return lines


def estimate_cycles(desc):
    conv_height, conv_width = desc.conv_shape()
    pixels = conv_height * conv_width
    if desc.kernel == model.KERNEL_DEPTHWISE:
        beats = -(-pixels // 4) * desc.groups()
    else:
        beats = pixels * desc.chunks() * desc.groups()
    first, last = desc.input_range()
    words = (last - first) // 16 * max(1, desc.groups() // 4)
    words += desc.weight_bytes() // 16 + desc.param_bytes() // 16
    first, last = desc.output_range()
    words += (last - first) // 16
    return beats + words


def saturation_bounds(accepted, memory):
    """Largest saturation count of each layer when every earlier layer wrote its output.

    A failed or cancelled layer counts only outputs finished before the drain, each of which
    holds its full-run value. Channels with an illegal code or a malformed record may count
    every output.
    """
    memory = memory.copy()
    bounds = []
    for desc in accepted:
        data = model.read_layer(desc, memory)
        result = model.compute_layer(desc, data)
        tainted = model.tainted_channels(desc, memory, data)
        counts = np.where(tainted, model.output_positions(desc), result.channel_saturated)
        bounds.append(int(counts.sum()))
        model.write_tensor(
            memory, desc.out_base, desc.out_ch_pitch, desc.out_row_pitch, result.output
        )
    return bounds


class Expectation:
    def __init__(self, drawn):
        self.drawn = drawn
        self.memory = model.Memory()
        self.errors = []
        self.header = []
        self.actions = []
        self.results = []
        self.records = []
        self.cycles = 0
        self.fallback_cycles = 0
        self.lanes = model.GROUP_LANES
        self.counts = {
            "layers": 0,
            "refused": 0,
            "ok": 0,
            "failed": 0,
            "lost": 0,
            "abort": 0,
            "positive ties": 0,
            "negative ties": 0,
            "saturated": 0,
        }

    def load(self):
        for line in self.drawn:
            tokens = line.split()
            if not tokens:
                continue
            if tokens[0] == "mem":
                self.memory.write(int(tokens[1], 16), bytes.fromhex("".join(tokens[2:])))
            elif tokens[0] == "error":
                low, high = int(tokens[1], 16), int(tokens[2], 16)
                self.errors.append(model.ErrorRange(low, high, tokens[3], tokens[4]))

    def finish_segment(self, segment):
        if segment is None or not segment.accepted:
            return
        accepted = segment.accepted
        if segment.reset:
            # every layer since the last wait is lost and its output undefined
            for desc in accepted:
                self.allow_output(desc)
                self.counts["lost"] += 1
            return

        bounds = saturation_bounds(accepted, self.memory)
        engine = model.Engine(self.memory)
        engine.pending = list(accepted)
        completions = engine.run([] if segment.abort else self.errors)
        for completion, bound in zip(completions, bounds):
            desc, record = completion.desc, completion.record
            if segment.abort:
                # the abort may reach any layer, so OK outputs are checked only for OK records
                self.allow_output(desc)
                for span_low, span_high in model.output_spans(desc):
                    data = self.memory.read(span_low, span_high - span_low + 1)
                    self.results.extend(
                        byte_lines("out_ok", span_low, data, prefix=f"{record.tag:x} ")
                    )
                self.records.append(f"record_abort {record.tag:x} {record.saturated}")
                self.counts["abort"] += 1
                continue
            if len(record.causes) > 1:
                raise ValueError(f"tag {record.tag:x} has several causes {record.causes}")
            if completion.result is None:
                # the count of a failed or cancelled layer is checked against its bound
                self.allow_output(desc)
                self.records.append(f"record {record.tag:x} {record.cause} {bound}")
                self.counts["failed"] += 1
                continue
            for span_low, span_high in model.output_spans(desc):
                data = self.memory.read(span_low, span_high - span_low + 1)
                self.results.extend(byte_lines("out", span_low, data))
            self.records.append(f"record {record.tag:x} {record.cause} {record.saturated}")
            self.counts["ok"] += 1
            self.counts["saturated"] += record.saturated
            data = model.read_layer(desc, self.memory)
            positive, negative = model.count_ties(completion.result.acc, data.records)
            self.counts["positive ties"] += positive
            self.counts["negative ties"] += negative

    def allow_output(self, desc):
        for low, high in model.output_spans(desc):
            self.results.append(f"may_write {low:x} {high:x}")

    def run(self):
        self.load()
        segment = None
        err_status = 0
        slots = 0
        for line in self.drawn:
            tokens = line.split()
            if not tokens:
                continue
            head = tokens[0]
            if head == "#" and len(tokens) == 3 and tokens[1] == "lanes":
                self.lanes = int(tokens[2])
            elif head == "#" and len(tokens) > 2 and tokens[1] == "segment":
                if not tokens[2].isdigit():
                    raise ValueError(f"drawing failed: {line}")
                segment = Segment(int(tokens[2]))
                slots = 0
                self.actions.append(line)
            elif head in ("seed", "rd_latency", "wr_latency", "stall"):
                self.header.append(line)
            elif head == "desc":
                self.actions.append(line)
                desc = model.Descriptor.from_words(
                    [int(word, 16) for word in tokens[1:]], lanes=self.lanes
                )
                self.counts["layers"] += 1
                malformed = model.check_push(desc)
                code = model.check_push(desc, err_status=err_status, slots_taken=slots)
                if code == model.CHECK_NO_SLOT and not malformed and not err_status:
                    # the testbench pops one record and pushes again
                    slots -= 1
                    code = 0
                if code:
                    if segment.kind not in (SEG_CLEAN, SEG_QUEUE_FULL, SEG_IDLE_ABORT):
                        raise ValueError(f"push refused with check {code} in segment {segment.kind}")
                    self.actions.append(f"push_expect refused {code}")
                    self.counts["refused"] += 1
                    err_status = 0
                    continue
                segment.accepted.append(desc)
                slots += 1
                self.cycles += estimate_cycles(desc)
            elif head in ("abort_at", "abort_in_burst"):
                self.actions.append(line)
                self.cycles += int(tokens[1])
                if head == "abort_in_burst":
                    # without a write burst of two or more beats the testbench waits this long
                    self.fallback_cycles += IN_BURST_WAIT
                if segment.accepted:
                    segment.abort = True
                else:
                    err_status |= model.ERR_BIT[model.CAUSE_ABORT]
            elif head == "reset_at":
                self.actions.append(line)
                self.cycles += int(tokens[1])
                segment.reset = True
                self.finish_segment(segment)
                segment = None
                err_status = 0
            elif head == "wait_idle":
                self.actions.append(line)
                self.finish_segment(segment)
                segment = None
                err_status = 0
            elif head in ("mem", "error") or head.startswith("#"):
                continue
            else:
                raise ValueError(f"unexpected drawn line: {line}")
        self.finish_segment(segment)

    def lines(self):
        timeout = 100_000 + 10 * self.cycles + self.fallback_cycles
        lines = list(self.header)
        lines.append(f"timeout {timeout}")
        lines.append(
            "# " + ", ".join(f"{count} {name}" for name, count in self.counts.items())
        )
        lines.extend(self.actions)
        lines.extend(line for line in self.drawn if line.startswith(("mem ", "error ")))
        lines.extend(self.results)
        lines.extend(self.records)
        return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("drawn", help="file written by the testbench with +draw")
    parser.add_argument("stim", help="stimulus file to write")
    args = parser.parse_args()
    drawn = Path(args.drawn).read_text().splitlines()
    expectation = Expectation(drawn)
    expectation.run()
    Path(args.stim).write_text("\n".join(expectation.lines()) + "\n")
    print(", ".join(f"{count} {name}" for name, count in expectation.counts.items()))


if __name__ == "__main__":
    main()
