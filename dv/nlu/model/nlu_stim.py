"""Expected records and bytes of a descriptor sequence, written as stimulus lines."""

import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nlu_model as model  # noqa: E402
import nlu_num as num  # noqa: E402

LINE_BYTES = 256
IN_BURST_WAIT = 200_000
TABLE_FILL_CYCLES = 400
UNCERTAIN = ("abort_at", "abort_in_burst", "reset_at")


class GenerationError(Exception):
    pass


@dataclass
class Push:
    desc: model.Descriptor
    # refusal code the case expects, or None to take the model's
    refused: object = None
    keep: bool = False
    perf: list = field(default_factory=list)


def byte_lines(directive, address, data, prefix=""):
    data = bytes(data)
    for start in range(0, len(data), LINE_BYTES):
        yield f"{directive} {prefix}{address + start:x} {data[start:start + LINE_BYTES].hex()}"


def busier_channel(desc):
    if desc.function in (num.SIGMOID, num.TANH) and desc.out16:
        return "W"
    return "R"


def estimate_cycles(desc):
    reads = model.word_count(model.input_spans(desc)) * desc.passes()
    writes = model.word_count(model.output_spans(desc))
    return TABLE_FILL_CYCLES + reads + writes


class Expectation:
    """Runs the model over a sequence of actions and collects the stimulus lines."""

    def __init__(self, memory, errors=(), strict=True):
        self.initial = memory.copy()
        self.unit = model.Unit(memory, open_inputs=not strict,
                               initial=None if strict else self.initial)
        self.errors = list(errors)
        self.strict = strict
        self.sequence = []
        # (push index, line), written in push order
        self.record_lines = []
        self.push_index = {}
        self.out_ok = []
        self.abort_spans = []
        self.notes = []
        self.bound_failures = []
        self.hold = False
        self.aborted = False
        self.in_burst = 0
        self.descriptors = 0
        self.cycles = 0
        self.counts = {"accepted": 0, "refused": 0, "ok": 0, "failed": 0, "cancelled": 0,
                       "abort": 0, "lost": 0}

    # sequence

    def push(self, item):
        index = self.descriptors
        self.descriptors += 1
        desc = item.desc
        unit = self.unit
        if self.aborted:
            raise GenerationError(f"descriptor {index} is pushed after an abort before idle")
        self.sequence.append("desc " + " ".join(f"{word:x}" for word in desc.words()))
        self.push_index[id(desc)] = index
        code = unit.push(desc)
        malformed = model.check_push(desc) != 0
        if code == model.CHECK_NO_SLOT and item.refused != code and not malformed:
            if self.hold:
                raise GenerationError(f"descriptor {index} finds every slot taken while "
                                      f"records are held")
            # the testbench waits for one record, pops it and pushes again
            self.account_all(unit.run(self.errors, count=1))
            unit.records.pop(0)
            code = unit.push(desc)
        if code == model.CHECK_ERROR_PENDING and unit.failed and item.refused is None:
            # refused behind an error drain, which stands for a cancelled record
            line = f"record {desc.tag_value:x} {model.CAUSE_CANCELLED} 0"
            self.record_lines.append((index, line))
            self.counts["cancelled"] += 1
            return
        if item.refused is not None and code != item.refused:
            raise GenerationError(f"descriptor {index} (tag {desc.tag_value:x}) refused with "
                                  f"{code}, the case expects {item.refused}")
        if code:
            self.counts["refused"] += 1
            self.sequence.append(f"push_expect refused {code}" + (" keep" if item.keep else ""))
            if not item.keep:
                unit.clear_errors(model.ERR_MALFORMED)
            return
        self.counts["accepted"] += 1
        self.cycles += estimate_cycles(desc)
        for kind, value in item.perf:
            if kind == "beat_cycles_max":
                self.sequence.append(f"beat_cycles_max {index} {value} {busier_channel(desc)}")
            elif kind == "beat_cycles" and value:
                self.sequence.append(f"beat_cycles {index} {busier_channel(desc)}")

    def action(self, line):
        """A sequence line other than desc and wait_idle."""
        words = line.split()
        self.sequence.append(line)
        if words[0] in UNCERTAIN:
            self.cycles += int(words[1])
            self.in_burst += words[0] == "abort_in_burst"
            if words[0] == "reset_at":
                self.reset()
            elif self.unit.pending:
                self.abort()
        elif words[0] == "hold_records":
            self.hold = True

    def wait_idle(self, last=False):
        unit = self.unit
        if not self.aborted:
            self.account_all(unit.run(self.errors))
            address = "burst" if unit.err_addr is None else f"{unit.err_addr:x}"
            status = f"{unit.err_status:x}"
            desc = f"{unit.err_desc:x}"
            # a descriptor that met SLVERR and DECERR ranges logs either cause
            if len(unit.err_causes) > 1:
                bus = unit.err_status & ~(model.ERR_BIT[model.CAUSE_SLVERR]
                                          | model.ERR_BIT[model.CAUSE_DECERR])
                tag = unit.err_desc & 0xFFFF
                status = "/".join(f"{bus | model.ERR_BIT[cause]:x}" for cause in unit.err_causes)
                desc = "/".join(f"{tag | cause << 16:x}" for cause in unit.err_causes)
            self.sequence.append(f"errors {status} {desc} {address}")
        unit.pop_records()
        if not last:
            self.sequence.append("wait_idle")
        unit.clear_errors()
        unit.irq_status = 0
        self.hold = False
        self.aborted = False

    # model

    def reset(self):
        for desc in self.unit.pending:
            if model.error_causes(desc, self.errors):
                raise GenerationError(f"tag {desc.tag_value:x} meets both an error range and "
                                      f"a reset")
            self.abort_spans.extend(model.output_spans(desc))
            self.counts["lost"] += 1
        self.unit.lose_pending()
        self.hold = False

    def abort(self):
        unit = self.unit
        if unit.failed:
            raise GenerationError(f"tag {unit.pending[0].tag_value:x} is cancelled by an error "
                                  f"drain, and whether the abort comes before its record and "
                                  f"sets ERR_STATUS.ABORT depends on timing")
        completions = unit.run_abort(self.errors)
        owned = []
        for completion in completions:
            desc = completion.desc
            if completion.record.cause == model.CAUSE_ABORTED:
                # at or behind an error range, so never OK
                self.abort_spans.extend(model.output_spans(desc))
                causes = "/".join(str(cause) for cause in completion.causes)
                self.record_lines.append((self.push_index[id(desc)], f"record_abort "
                                          f"{desc.tag_value:x} - {causes}".rstrip()))
                self.counts["abort"] += 1
                continue
            if completion.result is None:
                raise GenerationError(f"tag {desc.tag_value:x} reads bytes that an earlier failed, "
                                      f"aborted or lost descriptor left open and meets an abort, "
                                      f"so an OK record has no known count")
            self.check_bound(completion)
            self.abort_spans.extend(model.output_spans(desc))
            addresses = model.output_addresses(desc).ravel()
            values = model.output_values(desc, completion.result.codes).ravel()
            keep = ~np.isin(addresses, model.shared_output_bytes(desc))
            owned.append((desc, addresses[keep], values[keep]))
            self.record_lines.append((self.push_index[id(desc)], f"record_abort "
                                      f"{desc.tag_value:x} {completion.record.saturated}"))
            self.counts["abort"] += 1

        # a byte that a later descriptor of the group writes is that descriptor's to check
        for index, (desc, addresses, values) in enumerate(owned):
            later = [other for _, other, _ in owned[index + 1:]]
            if later:
                keep = ~np.isin(addresses, np.concatenate(later))
                addresses, values = addresses[keep], values[keep]
            order = np.argsort(addresses)
            addresses, values = addresses[order], values[order]
            breaks = np.flatnonzero(np.diff(addresses) != 1) + 1
            for run_addresses, run_values in zip(np.split(addresses, breaks),
                                                 np.split(values, breaks)):
                if run_addresses.size:
                    self.out_ok.extend(byte_lines("out_ok", int(run_addresses[0]),
                                                  run_values.tobytes(),
                                                  prefix=f"{desc.tag_value:x} "))
        self.sequence.append("errors_abort")
        self.aborted = True

    def account_all(self, completions):
        for completion in completions:
            self.account(completion)

    def account(self, completion):
        record = completion.record
        desc = completion.desc
        if record.cause == model.CAUSE_OK and record.saturated is None:
            self.counts["ok"] += 1
            self.notes.append(f"tag {desc.tag_value:x} reads bytes that an earlier descriptor "
                              f"left open, so its output and count are not checked")
            count = "-"
        elif record.cause == model.CAUSE_OK:
            self.counts["ok"] += 1
            self.check_bound(completion)
            count = str(record.saturated)
        elif record.cause == model.CAUSE_CANCELLED:
            self.counts["cancelled"] += 1
            count = "0"
        else:
            self.counts["failed"] += 1
            count = "-"
        cause = "/".join(str(cause) for cause in completion.causes) or str(record.cause)
        self.record_lines.append((self.push_index[id(desc)],
                                  f"record {record.tag:x} {cause} {count}"))

    def check_bound(self, completion):
        desc = completion.desc
        report = model.check_bound(desc, completion.tensor, completion.result)
        name = {v: k for k, v in num.FUNCTION_NAMES.items()}[desc.function]
        self.notes.append(
            f"tag {desc.tag_value:x}: {name} {desc.channel_count}x{desc.height}x{desc.width} "
            f"{'16' if desc.out16 else '8'}-bit Q {desc.q}, saturated "
            f"{completion.result.saturated}, bound {float(report.limit):.6f}, largest distance "
            f"{report.worst:.6f} over {report.checked} outputs")
        for failure in report.failures[:8]:
            self.bound_failures.append(f"tag {desc.tag_value:x}: {failure}")

    # output

    def lines(self, header=()):
        if self.strict and self.bound_failures:
            raise GenerationError("outputs break the error bound:\n  "
                                  + "\n  ".join(self.bound_failures))
        unit = self.unit
        lines = list(header)
        lines.extend(f"# {note}" for note in self.notes)
        for error in self.errors:
            lines.append(f"error {error.lo:x} {error.hi:x} {error.kind} {error.resp}")
        for address, data in self.initial.runs():
            lines.extend(byte_lines("mem", address, data))
        lines.extend(self.sequence)

        # a byte written by two descriptors ends with the later value
        spans = [(low, high) for low, high, _ in unit.written]
        shared = []
        ordered = sorted(spans)
        for index, span in enumerate(ordered):
            for other in ordered[index + 1:]:
                if other[0] > span[1]:
                    break
                shared.append((max(span[0], other[0]), min(span[1], other[1])))
        open_spans = unit.open_spans + self.abort_spans + shared
        for low, high in model.merge_spans(open_spans):
            lines.append(f"may_write {low:x} {high:x}")
        for low, high in model.merge_spans(spans):
            lines.extend(self.out_lines(low, high))
        lines.extend(self.out_ok)
        ordered = sorted(self.record_lines, key=lambda item: item[0])
        lines.extend(line for _, line in ordered)
        return lines

    def out_lines(self, low, high):
        """out lines for the known bytes of a span, split around open bytes."""
        addresses = np.arange(low, high + 1, dtype=np.int64)
        known = self.unit.memory.known(addresses)
        edges = np.flatnonzero(np.diff(np.concatenate(([0], known.astype(np.int8), [0]))))
        for start, stop in zip(edges[0::2], edges[1::2]):
            data = self.unit.memory.read(low + int(start), int(stop - start))
            yield from byte_lines("out", low + int(start), data)

    def comment(self, line):
        self.sequence.append(line)

    def timeout(self):
        return 100_000 + 10 * self.cycles + IN_BURST_WAIT * self.in_burst
