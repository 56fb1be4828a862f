import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gw_model as model  # noqa: E402

ONE = 0x0008  # +1
THREE = 0x0018  # +3
UNIT = model.ParamRecord(terms=[(0, 0)])


def place(memory, desc, tensor, codes, records):
    model.write_tensor(memory, desc.in_base, desc.in_ch_pitch, desc.in_row_pitch, tensor)
    memory.write(desc.wgt_base, model.pack_weights(desc, codes))
    table = b"".join(record.pack() for record in records)
    table += bytes(desc.param_bytes() - len(table))
    memory.write(desc.param_base, table)


def layer(kernel, width, height, channels, out_channels, slot=0, **options):
    base = 0x1000_0000 + slot * 0x10_0000
    return model.Descriptor.build(
        kernel,
        width,
        height,
        channels,
        out_channels,
        in_base=base,
        out_base=base + 0x1_0000,
        wgt_base=base + 0x2_0000,
        param_base=base + 0x8_0000,
        **options,
    )


def run_one(desc, tensor, codes, records):
    memory = model.Memory()
    place(memory, desc, np.asarray(tensor, dtype=np.int8), codes, records)
    engine = model.Engine(memory)
    assert engine.push(desc) == 0
    (completion,) = engine.run()
    return completion


def test_weight_code_values():
    assert model.code_value(0x3C3C) == 224
    assert model.code_value(0xBCBC) == -224
    assert model.code_value(ONE) == 1
    assert model.code_value(0x8808) == 0
    assert model.code_value(0x2999) == -(3 * 2) + 5 * 2
    assert model.code_legal(0x0080)
    assert model.code_value(0x0080) == 0
    assert not model.code_legal(0x0010)  # magnitude 2
    assert not model.code_legal(0x0005)  # exponent 5 with zero magnitude
    assert not model.code_legal(0x0040)  # reserved bit
    assert not model.code_legal(0x3000)  # magnitude 6 in term 2


def test_round_half_away():
    products = np.array([3, -3, 5, -5, 1, -1, 6, -6, 7, -7])
    shifts = np.array([1, 1, 1, 1, 2, 2, 2, 2, 0, 0])
    expected = [2, -2, 3, -3, 0, 0, 2, -2, 7, -7]
    assert model.round_half_away(products, shifts).tolist() == expected
    assert model.round_half_away(np.array([-(1 << 54)]), np.array([31])).tolist() == [-(1 << 23)]


def test_tiny_3x3_by_hand():
    desc = layer(model.KERNEL_3X3, 3, 3, 1, 16)
    tensor = np.arange(1, 10).reshape(1, 3, 3)
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[0, 0, 1, 1] = ONE
    codes[1, 0, 0, 0] = THREE
    codes[2, 0] = ONE
    records = [UNIT] * 16
    records[3] = model.ParamRecord(bias=-7, terms=[(0, 0)])
    output = run_one(desc, tensor, codes, records).result.output
    assert output[:4, 0, 0].tolist() == [5, 3, 45, -7]


def test_padding_sides():
    desc = layer(model.KERNEL_3X3, 2, 1, 1, 16, pad=(1, 1, 1, 0), zx=5)
    tensor = [[[7, 9]]]
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[0, 0] = ONE
    codes[1, 0, 1, 0] = ONE  # left neighbour
    record = model.ParamRecord(bias=100, terms=[(0, 0)], shift=0, zy=-100)
    output = run_one(desc, tensor, codes, [record] * 16).result.output
    assert desc.output_shape() == (1, 1)
    # padding reads as zx, so only the real pixels count
    assert output[0, 0, 0] == (7 - 5) + (9 - 5)
    assert output[1, 0, 0] == 0


def test_stride_two():
    desc = layer(model.KERNEL_3X3, 5, 5, 1, 16, stride=2)
    tensor = np.arange(25).reshape(1, 5, 5)
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[0, 0, 1, 1] = ONE
    output = run_one(desc, tensor, codes, [UNIT] * 16).result.output
    assert output[0].tolist() == [[6, 8], [16, 18]]


def test_stride_two_odd_width_right_pad():
    desc = layer(model.KERNEL_3X3, 5, 3, 1, 16, stride=2, pad=(0, 0, 1, 1))
    tensor = np.arange(15).reshape(1, 3, 5)
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[0, 0, 0, 2] = ONE
    output = run_one(desc, tensor, codes, [UNIT] * 16).result.output
    assert desc.conv_shape() == (1, 3)
    # the last output reads column 5, which is padding
    assert output[0].tolist() == [[1, 3, 0]]


def test_rounding_ties_and_saturation():
    acc = np.array([3, -3, 1, 300, -300, 20])[None, :, None]
    record = model.ParamRecord(shift=1, terms=[(0, 0)])
    clamped = model.ParamRecord(shift=1, terms=[(0, 0)], lo=-5, hi=5)
    values, saturated = model.requantize(acc, [record])
    assert values[0, :, 0].tolist() == [2, -2, 1, 127, -128, 10]
    assert saturated[0, :, 0].tolist() == [False, False, False, True, True, False]
    values, saturated = model.requantize(acc, [clamped])
    assert values[0, :, 0].tolist() == [2, -2, 1, 5, -5, 5]
    assert saturated[0, :, 0].tolist() == [False, False, False, True, True, False]


def test_scale_terms_and_zero_point():
    record = model.ParamRecord(
        bias=0, shift=4, terms=[(0, 3), (1, 0), (0, 1)], zy=-3
    )
    assert record.scale() == 8 - 1 + 2
    values, _ = model.requantize(np.array([[[8]]]), [record])
    # 8 * 9 / 16 = 4.5 rounds away to 5
    assert values[0, 0, 0] == 5 - 3


def test_pooling_and_saturation_region():
    desc = layer(model.KERNEL_1X1, 3, 3, 1, 16, pool=True)
    tensor = np.array([[[1, 2, 100], [4, 3, 100], [100, 100, 100]]])
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[:, 0] = 0x000A  # +4
    completion = run_one(desc, tensor, codes, [UNIT] * 16)
    assert completion.result.output[0].tolist() == [[16]]
    # the dropped row and column saturate but are not counted
    assert completion.record.saturated == 0


def test_depthwise_partial_group():
    desc = layer(model.KERNEL_DEPTHWISE, 3, 3, 5, 5)
    tensor = np.arange(45).reshape(5, 3, 3) - 20
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[:, 1, 1] = ONE
    codes[4, 0, 0] = THREE
    records = [UNIT] * 5
    memory = model.Memory()
    place(memory, desc, tensor.astype(np.int8), codes, records)
    # unused records of the partial group are not checked
    memory.write(desc.param_base + 5 * 16, bytes([0xFF]) * (11 * 16))
    engine = model.Engine(memory)
    assert engine.push(desc) == 0
    (completion,) = engine.run()
    assert completion.record.cause == model.CAUSE_OK
    assert completion.result.output[:, 0, 0].tolist() == [-16, -7, 2, 11, 20 + 3 * 16]


def test_blob_order():
    desc = layer(model.KERNEL_1X1, 2, 2, 40, 16)
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[1, 38] = 0x1234
    blob = model.pack_weights(desc, codes)
    assert len(blob) == 2 * 1152
    offset = 1152 + 2 * ((1 * 4 + 0) * 9 + 2)
    assert blob[offset : offset + 2] == bytes([0x34, 0x12])

    desc = layer(model.KERNEL_DEPTHWISE, 3, 3, 20, 20)
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[17, 1, 1] = 0xABCD
    blob = model.pack_weights(desc, codes)
    assert len(blob) == 2 * 288
    assert blob[288 + 2 * (1 * 9 + 4) : 288 + 2 * (1 * 9 + 4) + 2] == bytes([0xCD, 0xAB])

    desc = layer(model.KERNEL_3X3, 3, 3, 6, 32)
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[17, 5, 2, 1] = 0x0102
    blob = model.pack_weights(desc, codes)
    offset = (1 * 2 + 1) * 1152 + 2 * ((1 * 4 + 1) * 9 + 7)
    assert blob[offset : offset + 2] == bytes([0x02, 0x01])



def test_reduced_blob_order():
    desc = layer(model.KERNEL_3X3, 3, 3, 6, 8, lanes=4)
    assert (desc.groups(), desc.chunks(), desc.block_bytes()) == (2, 2, 288)
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[5, 5, 2, 1] = 0x0102
    blob = model.pack_weights(desc, codes)
    assert len(blob) == 4 * 288
    offset = (1 * 2 + 1) * 288 + 2 * ((1 * 4 + 1) * 9 + 7)
    assert blob[offset : offset + 2] == bytes([0x02, 0x01])

    # depthwise blocks of 72 bytes, packed without padding
    desc = layer(model.KERNEL_DEPTHWISE, 3, 3, 10, 10, lanes=4)
    assert (desc.groups(), desc.block_bytes(), desc.param_bytes()) == (3, 72, 3 * 64)
    codes = np.zeros(model.weight_shape(desc), dtype=np.int64)
    codes[9, 1, 1] = 0xABCD
    blob = model.pack_weights(desc, codes)
    assert len(blob) == 3 * 72
    assert blob[144 + 2 * (1 * 9 + 4) : 144 + 2 * (1 * 9 + 4) + 2] == bytes([0xCD, 0xAB])


def test_reduced_blob_equals_full_for_one_chunk():
    rng = np.random.default_rng(7)
    for kernel, channels, out_channels in ((model.KERNEL_3X3, 4, 16), (model.KERNEL_1X1, 36, 32)):
        full = layer(kernel, 4, 4, channels, out_channels)
        reduced = layer(kernel, 4, 4, channels, out_channels, lanes=4)
        codes = rng.integers(1, 0x3C3C, model.weight_shape(full))
        assert model.pack_weights(full, codes) == model.pack_weights(reduced, codes)
    full = layer(model.KERNEL_DEPTHWISE, 4, 4, 10, 10)
    reduced = layer(model.KERNEL_DEPTHWISE, 4, 4, 10, 10, lanes=4)
    codes = rng.integers(1, 0x3C3C, model.weight_shape(full))
    packed = model.pack_weights(reduced, codes)
    assert model.pack_weights(full, codes)[: len(packed)] == packed


def test_reduced_push_checks():
    assert model.check_push(layer(model.KERNEL_3X3, 4, 4, 4, 8, lanes=4, pad=(1, 1, 1, 1))) == 0
    assert model.check_push(layer(model.KERNEL_3X3, 4, 4, 4, 6, lanes=4)) == model.CHECK_OUT_CHANNELS
    assert model.check_push(layer(model.KERNEL_1X1, 4, 4, 1024, 256, lanes=4)) == 0
    assert model.check_push(layer(model.KERNEL_1X1, 4, 4, 8, 260, lanes=4)) == model.CHECK_SIZE
    assert model.check_push(layer(model.KERNEL_DEPTHWISE, 4, 4, 257, 257, lanes=4)) == (
        model.CHECK_SIZE
    )
    assert model.check_push(layer(model.KERNEL_DEPTHWISE, 4, 4, 257, 257)) == 0

    # the parameter range is 64 bytes per group, so an output just past it is legal
    desc = layer(model.KERNEL_3X3, 4, 4, 4, 8, lanes=4, pad=(1, 1, 1, 1))
    desc.out_base = desc.param_base + 2 * 64
    assert model.check_push(desc) == 0
    desc.out_base -= 1
    assert model.check_push(desc) == model.CHECK_OVERLAP
    desc.lanes = 16
    desc.out_base = desc.param_base + 2 * 64
    assert model.check_push(desc) == model.CHECK_OUT_CHANNELS


def test_reduced_layer_matches_full_arithmetic():
    rng = np.random.default_rng(11)
    tensor = rng.integers(-128, 128, (10, 5, 6)).astype(np.int8)
    records = [model.ParamRecord(bias=int(b), shift=6, terms=[(0, 0), (0, 2)]) for b in range(16)]
    outputs = []
    for lanes in (16, 4):
        desc = layer(model.KERNEL_3X3, 6, 5, 10, 16, lanes=lanes, pad=(1, 0, 1, 1), zx=3)
        codes = np.random.default_rng(3).choice([0, ONE, THREE], model.weight_shape(desc))
        completion = run_one(desc, tensor, codes, records)
        assert completion.record.cause == model.CAUSE_OK
        outputs.append(completion.result.output)
    assert np.array_equal(outputs[0], outputs[1])

def three_layers(fault, errors=()):
    memory = model.Memory()
    engine = model.Engine(memory)
    descs = []
    for slot in range(3):
        desc = layer(model.KERNEL_3X3, 4, 4, 2, 16, slot=slot, pad=(1, 1, 1, 1))
        desc.tag = 0x40 + slot
        codes = np.full(model.weight_shape(desc), ONE)
        records = [model.ParamRecord(terms=[(0, 0)], shift=3)] * 16
        place(memory, desc, np.ones((2, 4, 4), dtype=np.int8), codes, records)
        descs.append(desc)
    fault(memory, descs[1])
    for desc in descs:
        assert engine.push(desc) == 0
    return engine, engine.run(errors)


def test_illegal_weight_code_charging():
    def fault(memory, desc):
        memory.write(desc.wgt_base + 1150, bytes([0x10, 0x00]))

    engine, completions = three_layers(fault)
    causes = [completion.record.cause for completion in completions]
    assert causes == [model.CAUSE_OK, model.CAUSE_WEIGHT_CODE, model.CAUSE_CANCELLED]
    assert [completion.record.tag for completion in completions] == [0x40, 0x41, 0x42]
    assert engine.err_status == model.ERR_BIT[model.CAUSE_WEIGHT_CODE]
    # the earlier layer is written, the failed ones are not
    first = completions[0].desc
    assert engine.memory.read(first.out_base, 1)[0] == 1
    with pytest.raises(KeyError):
        engine.memory.read(completions[1].desc.out_base, 1)


@pytest.mark.parametrize(
    "offset, values",
    [
        (3, [0x21]),
        (4, [0xA0]),
        (5, [0x98]),
        (6, [0x18]),
        (11, [0x01]),
        (15, [0x80]),
        (9, [0x05, 0x04]),
    ],
)
def test_malformed_record(offset, values):
    def fault(memory, desc):
        memory.write(desc.param_base + 7 * 16 + offset, bytes(values))

    _, completions = three_layers(fault)
    assert completions[1].record.cause == model.CAUSE_PARAM


def test_read_and_write_error_charging():
    def nothing(memory, desc):
        pass

    _, completions = three_layers(nothing)
    assert all(completion.record.cause == model.CAUSE_OK for completion in completions)
    first, second = completions[0].desc, completions[1].desc

    error = model.ErrorRange(second.in_base + 5, second.in_base + 5, "read", "decerr")
    _, completions = three_layers(nothing, [error])
    causes = [completion.record.cause for completion in completions]
    assert causes == [model.CAUSE_OK, model.CAUSE_DECERR, model.CAUSE_CANCELLED]

    error = model.ErrorRange(first.out_base + 20, first.out_base + 20, "write", "slverr")
    _, completions = three_layers(nothing, [error])
    causes = [completion.record.cause for completion in completions]
    assert causes == [model.CAUSE_SLVERR, model.CAUSE_CANCELLED, model.CAUSE_CANCELLED]

    # a read-only range does not hit the writer
    error = model.ErrorRange(first.out_base + 20, first.out_base + 20, "read", "slverr")
    _, completions = three_layers(nothing, [error])
    assert all(completion.record.cause == model.CAUSE_OK for completion in completions)


def test_push_checks():
    def good(**options):
        return layer(model.KERNEL_3X3, 4, 4, 4, 16, pad=(1, 1, 1, 1), **options)

    assert model.check_push(good()) == 0
    assert model.check_push(good(), err_status=1) == model.CHECK_ERROR_PENDING
    assert model.check_push(good(), slots_taken=8) == model.CHECK_NO_SLOT

    desc = good()
    desc.mode |= 1 << 6
    assert model.check_push(desc) == model.CHECK_RESERVED
    desc = good()
    desc.mode |= 3
    assert model.check_push(desc) == model.CHECK_RESERVED

    assert model.check_push(layer(model.KERNEL_3X3, 513, 4, 4, 16)) == model.CHECK_SIZE
    assert model.check_push(layer(model.KERNEL_3X3, 4, 4, 4, 24)) == model.CHECK_OUT_CHANNELS
    assert model.check_push(layer(model.KERNEL_DEPTHWISE, 4, 4, 4, 16)) == model.CHECK_OUT_CHANNELS
    assert (
        model.check_push(layer(model.KERNEL_1X1, 4, 4, 4, 16, pad=(0, 0, 1, 0)))
        == model.CHECK_PAD_1X1
    )

    # empty outputs
    assert model.check_push(layer(model.KERNEL_3X3, 1, 1, 4, 16)) == model.CHECK_EMPTY_OUTPUT
    assert (
        model.check_push(layer(model.KERNEL_3X3, 1, 1, 4, 16, pad=(1, 1, 1, 1), pool=True))
        == model.CHECK_EMPTY_OUTPUT
    )
    assert model.check_push(layer(model.KERNEL_3X3, 2, 3, 4, 16, stride=2)) == model.CHECK_EMPTY_OUTPUT
    assert model.check_push(layer(model.KERNEL_3X3, 2, 2, 4, 16, pad=(1, 1, 1, 1), pool=True)) == 0

    # address wrap and overlap
    desc = good()
    desc.in_base = 0xFFFF_FFC1
    assert model.check_push(desc) == model.CHECK_ADDRESS_WRAP
    desc.in_base = 0xFFFF_FFC0
    assert model.check_push(desc) == 0
    desc = good()
    desc.out_base = desc.in_base + 63
    assert model.check_push(desc) == model.CHECK_OVERLAP
    desc.out_base = desc.in_base + 64
    assert model.check_push(desc) == 0
    desc = good()
    desc.param_base = desc.out_base + 255
    assert model.check_push(desc) == model.CHECK_OVERLAP

    # check order: size before empty output
    assert model.check_push(layer(model.KERNEL_3X3, 0, 1, 4, 16)) == model.CHECK_SIZE


def test_malformed_push_sets_status():
    engine = model.Engine(model.Memory())
    assert engine.push(layer(model.KERNEL_3X3, 1, 1, 4, 16)) == model.CHECK_EMPTY_OUTPUT
    assert engine.err_status == model.ERR_MALFORMED
    assert engine.push(layer(model.KERNEL_3X3, 4, 4, 4, 16)) == model.CHECK_ERROR_PENDING
    engine.clear_errors()
    assert engine.push(layer(model.KERNEL_3X3, 4, 4, 4, 16)) == 0


def parse_stim(path, lanes=model.GROUP_LANES):
    memory, descs, outs, records = model.Memory(), [], [], []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "mem":
            memory.write(int(fields[1], 16), bytes.fromhex(fields[2]))
        elif fields[0] == "desc":
            descs.append(
                model.Descriptor.from_words([int(word, 16) for word in fields[1:]], lanes)
            )
        elif fields[0] == "out":
            outs.append((int(fields[1], 16), bytes.fromhex(fields[2])))
        elif fields[0] == "record":
            records.append((int(fields[1], 16), int(fields[2]), int(fields[3])))
    return memory, descs, outs, records


@pytest.mark.parametrize(
    "name",
    [
        "conv3x3_unaligned_pitch",
        "conv3x3_chain_pingpong",
        "dw_c20",
        "push_empty_output",
        "reduced/reduced_conv3x3_groups",
        "reduced/reduced_dw_partial",
    ],
)
def test_stimulus_round_trip(name, tmp_path):
    import json

    import gen

    cases = Path(__file__).resolve().parents[1] / "tests" / "cases"
    case = json.loads((cases / f"{name}.json").read_text())
    gen.generate(case, tmp_path)
    memory, descs, outs, records = parse_stim(
        tmp_path / "stim.txt", case.get("lanes", model.GROUP_LANES)
    )

    engine = model.Engine(memory)
    for desc in descs:
        if engine.push(desc):
            engine.clear_errors()
    completions = engine.run()
    assert [
        (c.record.tag, c.record.cause, c.record.saturated) for c in completions
    ] == records
    for address, data in outs:
        assert engine.memory.read(address, len(data)).tobytes() == data


def test_shift_extremes(tmp_path):
    import json

    import gen

    cases = Path(__file__).resolve().parents[1] / "tests" / "cases"
    for name, shift in (("conv3x3_shift0", 0), ("conv3x3_shift31", 31)):
        gen.generate(json.loads((cases / f"{name}.json").read_text()), tmp_path)
        memory, (desc,), _, _ = parse_stim(tmp_path / "stim.txt")
        table = memory.read(desc.param_base, desc.param_bytes())
        assert set(table[3::16].tolist()) == {shift}


def test_scale_fit_limits():
    import gen

    for multiplier in (1e-9, 3.1e-6, 0.0123, 0.77, 1.0, 5.5, 300.0):
        terms, shift = gen.fit_scale(multiplier)
        assert len(terms) <= 4 and 0 <= shift <= 31
        assert all(0 <= exponent <= 23 for _, exponent in terms)
        scale = model.ParamRecord(terms=terms).scale()
        if multiplier > 1e-6:
            assert abs(scale / 2**shift / multiplier - 1) < 0.01


def test_accuracy_sample():
    import accuracy

    for name in ("acc02_conv3x3_s1", "acc26_conv1x1_s2_odd", "acc38_dw_s2_odd"):
        hits, count = accuracy.check(name)
        assert hits == count


def test_concatenated_and_sliced_inputs():
    rng = np.random.default_rng(5)
    memory = model.Memory()
    engine = model.Engine(memory)
    width, height = 5, 4
    plane = width * height
    base = 0x4000_0000
    halves = []
    for slot in range(2):
        desc = layer(model.KERNEL_1X1, width, height, 3, 16, slot=slot)
        desc.out_base = base + 16 * slot * plane
        tensor = rng.integers(-128, 128, (3, height, width)).astype(np.int8)
        codes = rng.choice([0, ONE, THREE], model.weight_shape(desc))
        place(memory, desc, tensor, codes, [UNIT] * 16)
        halves.append(compute_alone(desc, tensor, codes))
        assert engine.push(desc) == 0

    # one reader of both halves, one of the second half alone
    whole = layer(model.KERNEL_1X1, width, height, 32, 16, slot=2)
    whole.in_base = base
    part = layer(model.KERNEL_1X1, width, height, 16, 16, slot=3)
    part.in_base = base + 16 * plane
    codes = rng.choice([0, ONE], model.weight_shape(whole))
    for desc, weights in ((whole, codes), (part, codes[:, 16:])):
        memory.write(desc.wgt_base, model.pack_weights(desc, weights))
        memory.write(desc.param_base, UNIT.pack() * 16)
        assert engine.push(desc) == 0
    completions = engine.run()
    assert [c.record.cause for c in completions] == [model.CAUSE_OK] * 4

    concatenated = np.concatenate(halves)
    expected = compute_alone(whole, concatenated, codes)
    assert np.array_equal(completions[2].result.output, expected)
    expected = compute_alone(part, halves[1], codes[:, 16:])
    assert np.array_equal(completions[3].result.output, expected)


def compute_alone(desc, tensor, codes):
    data = model.LayerData(
        tensor=np.asarray(tensor, dtype=np.int8),
        codes=codes,
        weights=model.codes_value(codes),
        records=[UNIT] * desc.out_channels,
        codes_legal=True,
        malformed=[False] * desc.out_channels,
    )
    return model.compute_layer(desc, data).output
