import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import nlu_model as model  # noqa: E402
import nlu_num as num  # noqa: E402
from nlu_stim import Expectation, Push  # noqa: E402

ONE = 1 << 36


def legal_desc(function=num.SIGMOID, **fields):
    desc = model.Descriptor.build(function, 4, 2, 3, q=7, m=1, k=4, tag=7)
    desc.in_base, desc.out_base = 0x1000, 0x2000
    desc.in_row_pitch, desc.in_ch_pitch = 4, 8
    desc.out_row_pitch, desc.out_ch_pitch = 4, 8
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


# stages


def test_tables_start_at_one():
    for table in num.TABLES:
        assert table[0] == 1 << 40
        assert max(table) == 1 << 40
    assert [len(table) for table in num.TABLES] == [32, 256, 256, 256, 128]


def test_exp_ends():
    assert num.exp(0) == ONE
    assert num.exp_stages(0) == (1 << 40, 1 << 40, 1 << 40, 1 << 40, ONE)
    assert num.exp(1 << 36) == 0
    assert num.exp((1 << 36) - 1) >= 0


def test_exp_of_one():
    # u = 1 uses T0[1] alone
    p1, p2, p3, p4, e = num.exp_stages(1 << 31)
    assert p1 == p2 == p3 == p4 == num.T0[1]
    assert e == (num.T0[1] + 8) >> 4
    assert abs(e - ONE * np.exp(-1.0)) <= 25 / 32


def test_exp_fields():
    u = (3 << 31) | (0xA5 << 23) | (0x3C << 15) | (0x81 << 7) | 0x55
    assert num.exp_fields(u) == (3, 0xA5, 0x3C, 0x81, 0x55)


def test_recip_limits():
    assert num.recip(ONE) == (13, 1 << 23, 1 << 25)
    e, mantissa, reciprocal = num.recip((1 << 55) - 1)
    assert (e, mantissa, reciprocal) == (31, (1 << 24) - 1, (1 << 24) + 1)


def test_ratio_of_equal_terms_is_one():
    for q in range(16):
        assert num.ratio_stages(ONE, ONE, q)[2] == 1 << q


# functions


@pytest.mark.parametrize("q", [1, 7, 15])
@pytest.mark.parametrize("zy", [-100, 0, 37])
def test_sigmoid_at_zero(q, zy):
    out16 = q > 7
    code, saturated = num.sigmoid_code(-20, 5, 3, -20, q, zy, out16)
    assert (code, saturated) == (2 ** (q - 1) + zy, False)


def test_sigmoid_at_zero_q0():
    # 1/2 rounds away from zero
    assert num.sigmoid_code(0, 1, 0, 0, 0, 0, False) == (1, False)


def test_sigmoid_saturates_at_8_bits():
    assert num.sigmoid_code(127, 65535, 0, 0, 7, 0, False) == (127, True)
    assert num.sigmoid_code(-128, 65535, 0, 0, 7, 0, False) == (0, False)
    assert num.sigmoid_code(-128, 65535, 0, 0, 7, -128, False) == (-128, False)


def test_tanh_limits_at_8_bits():
    # -1 gives -128 exactly, which is in range
    assert num.tanh_code(-128, 65535, 0, 0, 7, 0, False) == (-128, False)
    assert num.tanh_code(-128, 65535, 0, 0, 7, -1, False) == (-128, True)
    assert num.tanh_code(127, 65535, 0, 0, 7, 0, False) == (127, True)


def test_tanh_is_odd():
    for x in range(-127, 128):
        assert num.tanh_code(x, 777, 9, 0, 14, 0, True)[0] == \
            -num.tanh_code(-x, 777, 9, 0, 14, 0, True)[0]


def test_softmax_of_one_element():
    for q in range(16):
        assert num.softmax_vector([-3], 9, 2, q, -(1 << q), True) == [(0, False)]
        assert num.softmax_vector([100], 9, 2, q, 0, True)[0][0] == min(1 << q, 32767)
    assert num.softmax_vector([5], 1, 0, 7, 0, False) == [(127, True)]


def test_classifier():
    # 1000 equal terms: S = 1000·2^36, worked through the ratio stage by hand
    x = [17] * 1000
    s = 1000 * ONE
    assert s.bit_length() == 46
    e = 46 - 24
    mantissa = s >> e
    assert mantissa == 1000 << 14
    reciprocal = (1 << 48) // mantissa
    a = ONE >> (e - 2)
    r = (a * reciprocal + (1 << 34)) >> 35
    assert r == 33
    assert num.softmax_vector(x, 3, 1, 15, 0, True) == [(33, False)] * 1000


def test_classifier_layout():
    desc = model.Descriptor.build(num.SOFTMAX_C, 1, 1, 1000, out16=True, q=15, m=1, k=31, tag=1)
    desc.in_base, desc.out_base = 0x10_0003, 0x20_0001
    desc.in_row_pitch, desc.in_ch_pitch = 1000, 1
    desc.out_row_pitch, desc.out_ch_pitch = 2000, 2
    assert model.check_push(desc) == 0
    memory = model.Memory()
    memory.write(desc.in_base, bytes(range(1000 % 256)) * 3 + bytes(1000 - 3 * (1000 % 256)))
    unit = model.Unit(memory)
    unit.push(desc)
    (completion,) = unit.run()
    assert completion.record.cause == model.CAUSE_OK
    out = memory.read(desc.out_base, 2000).view("<i2")
    # with M = 1, K = 31 the terms are within 2^-23 of equal
    assert set(out.tolist()) == {33}


def test_ties_for_the_maximum():
    x = [9, 9, 5, 9]
    codes = num.softmax_vector(x, 1, 0, 15, -16384, True)
    assert codes[0] == codes[1] == codes[3]
    e4 = num.exp(4 << 31)
    total = 3 * ONE + e4
    assert codes[0][0] == num.ratio(ONE, total, False, 15, -16384, True)[0]
    assert codes[2][0] == num.ratio(e4, total, False, 15, -16384, True)[0]


def test_softmax_scales():
    # M = 1, K = 31: every term equal within rounding
    codes = num.softmax_vector([-128, 0, 127, 5], 1, 31, 15, 0, True)
    assert {code for code, _ in codes} == {8192}
    # M = 65535, K = 0: every term below the maximum underflows
    codes = num.softmax_vector([-128, 0, 127, 126], 65535, 0, 15, -1, True)
    assert codes == [(-1, False), (-1, False), (32767, False), (-1, False)]


def test_vector_path_matches_integers():
    rng = np.random.default_rng(5)
    for _ in range(40):
        n = int(rng.integers(1, 40))
        m, k, q = int(rng.integers(1, 65536)), int(rng.integers(0, 32)), int(rng.integers(0, 16))
        zy = int(rng.integers(-200, 200))
        x = rng.integers(-128, 128, (3, n))
        codes, flags, _ = num.softmax_vectors(x, m, k, q, zy, True)
        for row in range(3):
            expected = num.softmax_vector(x[row].tolist(), m, k, q, zy, True)
            assert list(zip(codes[row].tolist(), flags[row].tolist())) == expected


def test_table_entries():
    table = num.descriptor_table(num.TANH, 300, 6, 0, 7, -120, False)
    for pattern, entry in enumerate(table):
        code, saturated = num.tanh_code(num.pattern_to_code(pattern), 300, 6, 0, 7, -120, False)
        assert entry == (saturated << 16) | (code & 0xFFFF)
        if code < 0:
            assert entry & 0xFF00 == 0xFF00
    assert table[0x80] == (1 << 16) | 0xFF80
    assert num.descriptor_table(num.SOFTMAX_S, 5, 3, 0, 7, 0, False) == \
        [num.exp((5 * d) << 28) for d in range(256)]


# bound


def test_bound_holds_on_random_descriptors():
    rng = np.random.default_rng(6)
    for function in range(4):
        for _ in range(6):
            q = int(rng.integers(0, 16))
            out16 = bool(rng.integers(0, 2))
            zy = int(rng.integers(-128, 128))
            desc = model.Descriptor.build(function, 7, 5, 6, out16=out16, q=q,
                                          zx=int(rng.integers(-128, 128)),
                                          m=int(rng.integers(1, 65536)),
                                          k=int(rng.integers(0, 32)), zy=zy)
            tensor = rng.integers(-128, 128, (6, 5, 7))
            report = model.check_bound(desc, tensor, model.evaluate(desc, tensor))
            assert not report.failures
            assert report.worst <= float(report.limit)


def test_bound_catches_a_wrong_code():
    desc = model.Descriptor.build(num.SOFTMAX_S, 8, 8, 1, out16=True, q=12, m=40, k=6)
    tensor = np.random.default_rng(7).integers(-128, 128, (1, 8, 8))
    result = model.evaluate(desc, tensor)
    result.codes[0, 3, 3] += 1
    assert model.check_bound(desc, tensor, result).failures
    desc = model.Descriptor.build(num.SIGMOID, 8, 8, 1, q=7, m=40, k=6)
    result = model.evaluate(desc, tensor)
    result.table[5] += 1
    assert model.check_bound(desc, tensor, result).failures


def test_epsilon_figures():
    big = model.Descriptor.build(num.SOFTMAX_S, 512, 512, 1, out16=True, q=15)
    assert round(float(model.epsilon(big)), 4) == 0.1016
    assert round(float(model.epsilon(model.Descriptor.build(num.TANH, 1, 1, 1, q=15))), 5) == \
        0.00391


# push checks


def test_push_checks_in_order():
    assert model.check_push(legal_desc()) == 0
    assert model.check_push(legal_desc(), err_status=1) == 1
    assert model.check_push(legal_desc(), draining=True) == 1
    assert model.check_push(legal_desc(), slots_taken=8) == 2
    assert model.check_push(legal_desc(tag=0x1_0000), slots_taken=8) == 2
    assert model.check_push(legal_desc(tag=0x1_0000)) == 3
    assert model.check_push(legal_desc(func=0x08)) == 3
    assert model.check_push(legal_desc(shape=0x0400_0004)) == 3
    assert model.check_push(legal_desc(func=4)) == 4
    assert model.check_push(legal_desc(func=7, shape=0)) == 4
    assert model.check_push(legal_desc(shape=0x0002_0000)) == 5
    assert model.check_push(legal_desc(shape=0x0002_0201)) == 5
    assert model.check_push(legal_desc(channels=1025)) == 5
    assert model.check_push(legal_desc(scale=0x0004_0000)) == 6
    assert model.check_push(legal_desc(scale=0x0020_0001)) == 6
    assert model.check_push(legal_desc(func=0x1000)) == 6
    assert model.check_push(legal_desc(out_zero=0x80)) == 7
    assert model.check_push(legal_desc(out_zero=0xFF80)) == 0
    assert model.check_push(legal_desc(out_zero=0x80, func=0x10)) == 0
    assert model.check_push(legal_desc(in_base=0xFFFF_FFE9)) == 8
    assert model.check_push(legal_desc(in_base=0xFFFF_FFE8)) == 0
    assert model.check_push(legal_desc(out_base=0x1010)) == 9
    assert model.check_push(legal_desc(out_base=0x1000)) == 0
    assert model.check_push(legal_desc(out_base=0x1000, func=0x10)) == 9
    assert model.check_push(legal_desc(out_base=0x1017)) == 9
    assert model.check_push(legal_desc(out_base=0x1018)) == 0


def test_slots_count_unread_records():
    memory = model.Memory()
    memory.write(0x1000, bytes(24))
    unit = model.Unit(memory)
    for tag in range(5):
        assert unit.push(legal_desc(tag=tag, out_base=0x2000 + 0x100 * tag)) == 0
    unit.run()
    for tag in range(3):
        assert unit.push(legal_desc(tag=tag, out_base=0x3000 + 0x100 * tag)) == 0
    assert unit.push(legal_desc(out_base=0x4000)) == 2
    assert unit.err_status == 0 and unit.err_check == 2
    unit.pop_records()
    assert unit.push(legal_desc(out_base=0x4000)) == 0
    assert unit.push(legal_desc(func=5)) == 4
    assert unit.err_status == model.ERR_MALFORMED and unit.irq_status & model.IRQ_ERROR


# execution


def test_output_addressing_16_bit():
    desc = legal_desc(func=0x10 | (15 << 8), out_base=0x2003, out_row_pitch=11, out_ch_pitch=29)
    memory = model.Memory()
    memory.write(0x1000, bytes([0] * 24))
    unit = model.Unit(memory)
    assert unit.push(desc) == 0
    unit.run()
    # sigmoid at t = 0 is 2^14, little-endian
    for c in range(3):
        for y in range(2):
            for x in range(4):
                address = 0x2003 + 29 * c + 11 * y + 2 * x
                assert memory.read(address, 2).tolist() == [0x00, 0x40]


def test_shared_output_bytes_are_open():
    desc = legal_desc(func=0x10, out_row_pitch=7, out_ch_pitch=15)
    shared = model.shared_output_bytes(desc)
    assert shared.tolist() == [0x2007, 0x2016, 0x2025]


def test_error_cancels_later_descriptors():
    memory = model.Memory()
    for base in (0x1000, 0x5000, 0x9000):
        memory.write(base, bytes(24))
    unit = model.Unit(memory)
    descs = [legal_desc(tag=t, in_base=b, out_base=b + 0x1000)
             for t, b in ((1, 0x1000), (2, 0x5000), (3, 0x9000))]
    for desc in descs:
        assert unit.push(desc) == 0
    errors = [model.ErrorRange(0x6003, 0x6003, "write", "decerr")]
    completions = unit.run(errors)
    assert [(c.record.tag, c.record.cause, c.record.saturated) for c in completions] == \
        [(1, 0, 0), (2, 4, None), (3, 6, 0)]
    assert unit.err_status == 1 << 4
    assert unit.err_desc == 2 | (4 << 16)
    assert unit.err_addr is None
    assert memory.known(np.arange(0x2000, 0x2018)).all()
    assert not memory.known(np.arange(0x6000, 0x6018)).any()
    assert not memory.known(np.arange(0xA000, 0xA018)).any()


def test_read_of_earlier_output_and_in_place():
    memory = model.Memory()
    memory.write(0x1000, bytes([10, 20, 30, 40] * 6))
    unit = model.Unit(memory)
    first = legal_desc(tag=1, func=(7 << 8) | num.TANH, scale=(4 << 16) | 3)
    second = legal_desc(tag=2, in_base=0x2000, out_base=0x2000, func=7 << 8)
    assert unit.push(first) == 0 and unit.push(second) == 0
    unit.run()
    middle = [num.tanh_code(v, 3, 4, 0, 7, 0, False)[0] for v in (10, 20, 30, 40)]
    final = [num.sigmoid_code(v, 1, 4, 0, 7, 0, False)[0] & 0xFF for v in middle]
    assert memory.read(0x2000, 4).tolist() == final


def test_abort_outcomes_and_stimulus():
    memory = model.Memory()
    memory.write(0x1000, bytes(24))
    expectation = Expectation(memory)
    expectation.push(Push(legal_desc(tag=1)))
    expectation.push(Push(legal_desc(tag=2, out_base=0x3000)))
    expectation.action("abort_at 10")
    expectation.wait_idle(last=True)
    lines = expectation.lines()
    assert "record_abort 1 0" in lines and "record_abort 2 0" in lines
    assert "errors_abort" in lines
    assert "may_write 2000 2017" in lines
    assert not any(line.startswith("out ") for line in lines)
    assert any(line.startswith("out_ok 2 3000 ") for line in lines)


# drawn runs


def drawn_text():
    import rand_expect  # noqa: F401

    lines = ["seed 9", "rd_latency 50 300", "wr_latency 50 300", "stall 10"]
    memory = bytes((i * 37 + 11) % 256 for i in range(64))
    tags = iter(range(1, 100))

    def desc(in_base, out_base, malformed=False):
        d = legal_desc(tag=next(tags), in_base=in_base, out_base=out_base)
        if malformed:
            d.func = 6
        return "desc " + " ".join(f"{w:x}" for w in d.words())

    lines.append("# segment 1 count 10 delay 0")
    for index in range(10):
        lines.append(f"mem {0x10000 + 0x100 * index:x} {memory[:24].hex()}")
        lines.append(desc(0x10000 + 0x100 * index, 0x20000 + 0x100 * index, index == 9))
    lines.append("wait_idle")
    lines.append("# segment 6 count 1 delay 0")
    lines.append("abort_at 0")
    lines.append(desc(0x10000, 0x30000))
    lines.append("wait_idle")
    lines.append("# segment 3 count 2 delay 0")
    lines.append("error 11103 11103 read decerr")
    for index in range(3):
        lines.append(f"mem {0x11000 + 0x100 * index:x} {memory[:24].hex()}")
        lines.append(desc(0x11000 + 0x100 * index, 0x40000 + 0x100 * index))
    lines.append("wait_idle")
    lines.append("# segment 4 count 2 delay 100")
    lines.append(desc(0x10000, 0x50000))
    lines.append(desc(0x50000, 0x50000))
    lines.append("abort_at 100")
    lines.append("wait_idle")
    lines.append("# segment 5 count 1 delay 10")
    lines.append(desc(0x10200, 0x60000))
    lines.append("reset_at 10")
    lines.append(desc(0x60000, 0x70000))
    lines.append("wait_idle")
    return "\n".join(lines) + "\n"


def test_drawn_run():
    import rand_expect

    lines, expectation = rand_expect.expect(rand_expect.DrawnFile(drawn_text()))
    records = [line.rsplit(" ", 1)[0] for line in lines if line.startswith("record")]
    # queue full: nine accepted after retries, the malformed tenth refused for a slot
    assert records[:9] == [f"record {tag:x} 0" for tag in range(1, 10)]
    assert "push_expect refused 2" in lines
    # idle abort, then an error segment
    assert records[9:13] == ["record b 0", "record c 0", "record d 4", "record e 6"]
    assert "record d 4 -" in lines and "record e 6 0" in lines
    assert records[13:15] == ["record_abort f", "record_abort 10"]
    # the reader of the reset descriptor's output cannot be predicted
    assert records[15:] == ["record 12 0"] and "record 12 0 -" in lines
    assert "errors 10 4000d burst" in lines and "errors_abort" in lines
    assert any(line.startswith("out_ok 10 50000 ") for line in lines)
    assert not any(line.startswith("out_ok f ") for line in lines)
    assert expectation.counts["lost"] == 1


# cases

CASES = sorted((Path(__file__).resolve().parents[1] / "tests" / "cases").glob("*.json"))


@pytest.mark.parametrize("case", CASES, ids=[case.stem for case in CASES])
def test_case_generates(case, tmp_path):
    import json

    import gen

    gen.generate(json.loads(case.read_text()), tmp_path)
    assert (tmp_path / "stim.txt").stat().st_size


# stimulus files

HEX = r"[0-9a-f]{1,8}"
BYTES = r"(?:[0-9a-f]{2}){1,256}"
GRAMMAR = [
    r"#.*",
    r"(seed|stall|timeout|abort_at|abort_in_burst|reset_at|error_bursts) \d+",
    r"(rd|wr)_latency \d+ \d+",
    rf"error {HEX} {HEX} (read|write|both) (slverr|decerr)",
    rf"(mem|out) {HEX} {BYTES}",
    rf"out_ok [0-9a-f]{{1,4}} {HEX} {BYTES}",
    rf"may_write {HEX} {HEX}",
    r"desc" + rf" {HEX}" * 12,
    r"push_expect refused [1-9]( keep)?",
    r"hold_records|wait_idle|errors_abort",
    rf"errors {HEX}(/{HEX})? {HEX}(/{HEX})? ({HEX}|burst)",
    r"record [0-9a-f]{1,4} \d(/\d)? (\d+|-)",
    r"record_abort [0-9a-f]{1,4} (\d+|- [34](/[34])?|-)",
    r"beat_cycles_max \d+ [0-9.]+ [RW]",
    r"beat_cycles \d+ [RW]",
    r"gap_max \d+ \d+ \d+ [RW]",
    r"gap_min \d+ \d+ \d+",
]


def stim_lines(case, tmp_path):
    import json

    import gen

    gen.generate(json.loads(case.read_text()), tmp_path)
    return (tmp_path / "stim.txt").read_text().splitlines()


@pytest.mark.parametrize("case", CASES, ids=[case.stem for case in CASES])
def test_stim_grammar(case, tmp_path):
    import re

    patterns = [re.compile(pattern) for pattern in GRAMMAR]
    for line in stim_lines(case, tmp_path):
        assert any(pattern.fullmatch(line) for pattern in patterns), line


def replay(lines):
    """Expected bytes of a clean stimulus file, from the scalar stage functions."""
    memory = {}
    for line in lines:
        words = line.split()
        if words[0] == "mem":
            for offset, value in enumerate(bytes.fromhex(words[2])):
                memory[int(words[1], 16) + offset] = value
    descs = []
    for index, line in enumerate(lines):
        words = line.split()
        if words[0] == "desc":
            refused = index + 1 < len(lines) and lines[index + 1].startswith("push_expect")
            if not refused:
                descs.append([int(word, 16) for word in words[1:]])
    written = {}
    for words in descs:
        in_base, out_base, irp, icp, orp, ocp, shape, channels, func, scale, out_zero, _ = words
        width, height, count = shape & 0x3FF, shape >> 16, channels
        function, out16, q = func & 7, bool(func >> 4 & 1), func >> 8 & 0x1F
        zx = model.to_signed(func >> 16, 8)
        m, k, zy = scale & 0xFFFF, scale >> 16, model.to_signed(out_zero, 16)
        step = 2 if out16 else 1
        x = {(c, y, i): model.to_signed(memory[in_base + c * icp + y * irp + i], 8)
             for c in range(count) for y in range(height) for i in range(width)}
        codes = {}
        if function < 2:
            for key, value in x.items():
                codes[key] = num.pointwise_code(function, value, m, k, zx, q, zy, out16)[0]
        elif function == num.SOFTMAX_C:
            for y in range(height):
                for i in range(width):
                    vector = [x[(c, y, i)] for c in range(count)]
                    for c, (code, _) in enumerate(num.softmax_vector(vector, m, k, q, zy, out16)):
                        codes[(c, y, i)] = code
        else:
            for c in range(count):
                keys = [(c, y, i) for y in range(height) for i in range(width)]
                result = num.softmax_vector([x[key] for key in keys], m, k, q, zy, out16)
                for key, (code, _) in zip(keys, result):
                    codes[key] = code
        for (c, y, i), code in codes.items():
            address = out_base + c * ocp + y * orp + step * i
            for byte in range(step):
                value = (code >> (8 * byte)) & 0xFF
                memory[address + byte] = value
                written[address + byte] = value
    return written


SMALL = [case for case in CASES if case.stem in (
    "sigmoid_8", "sigmoid_16", "tanh_8", "tanh_16", "softmax_c_8", "softmax_c_16",
    "softmax_s_8", "softmax_s_16", "unaligned_pitched", "in_place", "chain_reads_output",
    "shape_1x1x1", "classifier", "q_limits", "zero_points", "softmax_ties",
    "softmax_one_element", "saturation_8bit", "scale_tiny", "scale_huge", "malformed_checks")]


@pytest.mark.parametrize("case", SMALL, ids=[case.stem for case in SMALL])
def test_out_bytes_replay(case, tmp_path):
    lines = stim_lines(case, tmp_path)
    expected = replay(lines)
    found = {}
    for line in lines:
        words = line.split()
        if words[0] == "out":
            for offset, value in enumerate(bytes.fromhex(words[2])):
                found[int(words[1], 16) + offset] = value
    assert found == expected


def test_refusal_behind_an_error_keeps_push_order():
    import rand_expect

    lines = ["seed 3", "# segment 3 count 10 delay 0", "error 10000 10000 read slverr"]
    for index in range(10):
        lines.append(f"mem {0x10000 + 0x100 * index:x} {bytes(24).hex()}")
        desc = legal_desc(tag=index, in_base=0x10000 + 0x100 * index,
                          out_base=0x20000 + 0x100 * index)
        lines.append("desc " + " ".join(f"{word:x}" for word in desc.words()))
    lines.append("wait_idle")
    stim, _ = rand_expect.expect(rand_expect.DrawnFile("\n".join(lines) + "\n"))
    records = [line for line in stim if line.startswith("record")]
    assert records == ["record 0 3 -"] + [f"record {tag:x} 6 0" for tag in range(1, 10)]


# abort groups


def desc_line(desc):
    return "desc " + " ".join(f"{word:x}" for word in desc.words())


def abort_stim(lines):
    import rand_expect

    stim, _ = rand_expect.expect(rand_expect.DrawnFile("\n".join(lines) + "\n"))
    return stim


def test_abort_reader_of_an_accepted_producer():
    producer = legal_desc(tag=1, in_base=0x10000, out_base=0x20000)
    reader = legal_desc(num.TANH, tag=2, in_base=0x20000, out_base=0x30000)
    lines = ["seed 5", "# segment 8 count 2 delay 40", f"mem 10000 {bytes(range(24)).hex()}",
             desc_line(producer), desc_line(reader), "abort_at 40", "wait_idle"]
    stim = abort_stim(lines)

    # the reader's output and count are those after the producer's full run
    memory = model.Memory()
    memory.write(0x10000, bytes(range(24)))
    unit = model.Unit(memory)
    unit.push(legal_desc(tag=1, in_base=0x10000, out_base=0x20000))
    unit.push(legal_desc(num.TANH, tag=2, in_base=0x20000, out_base=0x30000))
    counts = [completion.record.saturated for completion in unit.run()]
    assert [line for line in stim if line.startswith("record")] == \
        [f"record_abort 1 {counts[0]}", f"record_abort 2 {counts[1]}"]
    expected = memory.read(0x30000, 24).tobytes().hex()
    assert f"out_ok 2 30000 {expected}" in stim
    assert "may_write 20000 20017" in stim and "may_write 30000 30017" in stim


def test_abort_reader_of_a_refused_producer():
    # the producer's 8-bit ZY is out of range, so it writes nothing
    producer = legal_desc(tag=1, in_base=0x10000, out_base=0x20000, out_zero=0xFE00)
    reader = legal_desc(num.SOFTMAX_C, tag=2, in_base=0x20000, out_base=0x30000)
    lines = ["seed 5", "# segment 8 count 2 delay 40", f"mem 10000 {bytes(range(24)).hex()}",
             desc_line(producer), desc_line(reader), "abort_at 40", "wait_idle"]
    stim = abort_stim(lines)
    assert "push_expect refused 7" in stim
    records = [line for line in stim if line.startswith("record")]
    assert len(records) == 1 and records[0].startswith("record_abort 2 ")

    # the unwritten input gets stand-in values in the memory image, and the output follows
    given = {}
    for line in stim:
        words = line.split()
        if words[0] == "mem":
            for offset, value in enumerate(bytes.fromhex(words[2])):
                given[int(words[1], 16) + offset] = value
    addresses = model.input_addresses(reader).ravel().tolist()
    assert all(address in given for address in addresses)
    memory = model.Memory()
    memory.write(0x20000, bytes(given[address] for address in range(0x20000, 0x20018)))
    tensor = model.read_input(reader, memory)
    result = model.evaluate(reader, tensor)
    values = model.output_values(reader, result.codes).ravel().tobytes().hex()
    assert f"out_ok 2 30000 {values}" in stim
    assert records[0] == f"record_abort 2 {result.saturated}"


def test_abort_reader_of_open_bytes_is_refused():
    from nlu_stim import GenerationError

    failing = legal_desc(tag=1, in_base=0x10000, out_base=0x20000)
    reader = legal_desc(tag=2, in_base=0x20000, out_base=0x30000)
    lines = ["seed 5", "error 10000 10000 read slverr", f"mem 10000 {bytes(24).hex()}",
             "# segment 3 count 1 delay 0", desc_line(failing), "wait_idle",
             "# segment 4 count 1 delay 40", desc_line(reader), "abort_at 40", "wait_idle"]
    with pytest.raises(GenerationError, match="left open"):
        abort_stim(lines)


def test_chain_error_cancels_in_push_order():
    # nine chained descriptors, so that the ninth waits for the failing record
    lines = ["seed 32", "# segment 7 count 9 delay 0", "error 10000 10000 read slverr",
             f"mem 10000 {bytes(range(24)).hex()}"]
    for tag in range(9):
        desc = legal_desc(tag=tag, in_base=0x10000 + 0x100 * tag,
                          out_base=0x10000 + 0x100 * (tag + 1))
        lines.append(desc_line(desc))
    lines.append("wait_idle")
    stim = abort_stim(lines)
    assert [line for line in stim if line.startswith("record")] == \
        ["record 0 3 -"] + [f"record {tag:x} 6 0" for tag in range(1, 9)]
    assert "errors 8 30000 burst" in stim


def abort_group(errors):
    memory = model.Memory()
    for index in range(4):
        memory.write(0x10000 + 0x100 * index, bytes(24))
    unit = model.Unit(memory)
    for index in range(4):
        unit.push(legal_desc(tag=index, in_base=0x10000 + 0x100 * index,
                             out_base=0x20000 + 0x100 * index))
    return unit, memory, unit.run_abort(errors)


def test_abort_meeting_an_error_range():
    unit, memory, completions = abort_group([model.ErrorRange(0x10205, 0x10205, "read",
                                                              "decerr")])

    # the two ahead can complete, the failing one and the one behind cannot
    assert [c.record.cause for c in completions] == \
        [model.CAUSE_OK, model.CAUSE_OK, model.CAUSE_ABORTED, model.CAUSE_ABORTED]
    assert [c.result is not None for c in completions] == [True, True, False, False]
    assert [c.causes for c in completions] == [(), (), (model.CAUSE_DECERR,), ()]
    assert not unit.pending and len(unit.records) == 4
    assert not memory.known(np.arange(0x20000, 0x20318)).any()

    ok, aborted, decerr, cancelled = (model.CAUSE_OK, model.CAUSE_ABORTED, model.CAUSE_DECERR,
                                      model.CAUSE_CANCELLED)
    allowed = [
        # the error before the abort, or during its drain with the cause
        [ok, ok, decerr, cancelled],
        [ok, aborted, decerr, cancelled],
        [aborted, aborted, decerr, cancelled],
        # the error during the drain with ABORTED, or no error response at all
        [ok, ok, aborted, aborted],
        [ok, aborted, aborted, cancelled],
        [ok, ok, cancelled, cancelled],
        [cancelled] * 4,
    ]
    refused = [
        [ok, ok, ok, cancelled],
        [ok, decerr, cancelled, cancelled],
        [ok, ok, model.CAUSE_SLVERR, cancelled],
        [ok, ok, decerr, aborted],
        [aborted, ok, decerr, cancelled],
        [ok, ok, cancelled, aborted],
    ]
    for causes in allowed:
        assert model.abort_group_allows(completions, causes), causes
    for causes in refused:
        assert not model.abort_group_allows(completions, causes), causes

    # a started descriptor is CANCELLED only behind the failing one
    assert model.abort_group_allows(completions, [ok, ok, decerr, cancelled], started={3})
    assert not model.abort_group_allows(completions, [ok, ok, cancelled, cancelled],
                                        started={3})


def test_abort_meeting_both_responses():
    _, _, completions = abort_group([model.ErrorRange(0x10000, 0x10000, "read", "slverr"),
                                     model.ErrorRange(0x20005, 0x20005, "write", "decerr")])
    assert completions[0].causes == (model.CAUSE_SLVERR, model.CAUSE_DECERR)
    for cause in (model.CAUSE_SLVERR, model.CAUSE_DECERR):
        assert model.abort_group_allows(completions, [cause] + [model.CAUSE_CANCELLED] * 3)
    assert not model.abort_group_allows(completions, [model.CAUSE_OK] * 4)


def test_abort_with_an_error_range_at_an_open_time():
    lines = ["seed 5", "error 10100 10100 read slverr", "# segment 4 count 3 delay 40"]
    for tag in range(3):
        lines.append(f"mem {0x10000 + 0x100 * tag:x} {bytes(24).hex()}")
        lines.append(desc_line(legal_desc(tag=tag, in_base=0x10000 + 0x100 * tag,
                                          out_base=0x20000 + 0x100 * tag)))
    lines += ["abort_at 40", "wait_idle"]
    stim = abort_stim(lines)
    records = [line for line in stim if line.startswith("record")]
    assert records[1:] == ["record_abort 1 - 3", "record_abort 2 -"]
    assert records[0].startswith("record_abort 0 ") and not records[0].endswith("-")
    assert "errors_abort" in stim
    assert not any(line.startswith(("out_ok 1 ", "out_ok 2 ")) for line in stim)
    assert "may_write 20100 20117" in stim and "may_write 20200 20217" in stim


def test_both_responses_give_either_cause():
    import rand_expect

    lines = ["seed 3", "# segment 3 count 3 delay 0", "error 10100 10100 read slverr",
             "error 20105 20105 write decerr"]
    for tag in range(3):
        lines.append(f"mem {0x10000 + 0x100 * tag:x} {bytes(24).hex()}")
        lines.append(desc_line(legal_desc(tag=tag, in_base=0x10000 + 0x100 * tag,
                                          out_base=0x20000 + 0x100 * tag)))
    lines.append("wait_idle")
    stim, _ = rand_expect.expect(rand_expect.DrawnFile("\n".join(lines) + "\n"))
    records = [line for line in stim if line.startswith("record")]
    assert records == ["record 0 0 0", "record 1 3/4 -", "record 2 6 0"]
    assert "errors 8/10 30001/40001 burst" in stim


def test_abort_behind_a_finished_error_drain_is_refused():
    from nlu_stim import GenerationError

    # the ninth push waits for the failing record, so the abort finds the drain over
    lines = ["seed 5", "error 10000 10000 read slverr", "# segment 3 count 9 delay 40"]
    for tag in range(9):
        lines.append(f"mem {0x10000 + 0x100 * tag:x} {bytes(24).hex()}")
        lines.append(desc_line(legal_desc(tag=tag, in_base=0x10000 + 0x100 * tag,
                                          out_base=0x20000 + 0x100 * tag)))
    lines += ["abort_at 40", "wait_idle"]
    with pytest.raises(GenerationError, match="cancelled by an error drain"):
        abort_stim(lines)
