#!/usr/bin/env python3
"""Accuracy of the integer layers against a float convolution.

Usage: accuracy.py [--rtl NAME=DUMP ...] [--only NAME ...] [--write-cases DIR]

Each of the 40 layers has real input, weight and output scales. Its integer
output, from the reference model or from an RTL dump, is compared with
onnxruntime's float Conv on the dequantized tensors, requantized with the same
zero point and clamp. A dump holds lines of ``ADDR BYTES`` in hex, like the
``out`` lines of a stimulus file, with an optional leading directive word.
"""

import argparse
import json
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen  # noqa: E402
import gw_model as model  # noqa: E402

REQUIRED_FRACTION = 0.995
CASE_FOLDER = Path(__file__).resolve().parents[1] / "tests" / "cases" / "accuracy"

# name, kernel, W, H, C, Co, stride, pad, pool
LAYER_TABLE = [
    ("acc01_conv3x3_s1", "3x3", 12, 12, 8, 16, 1, 1, False),
    ("acc02_conv3x3_s1", "3x3", 16, 10, 16, 32, 1, 1, False),
    ("acc03_conv3x3_s1", "3x3", 9, 9, 3, 16, 1, 1, False),
    ("acc04_conv3x3_s1_pool", "3x3", 14, 14, 32, 16, 1, 1, True),
    ("acc05_conv3x3_s1", "3x3", 20, 8, 4, 32, 1, 1, False),
    ("acc06_conv3x3_s1_nopad", "3x3", 11, 7, 24, 16, 1, 0, False),
    ("acc07_conv3x3_s1", "3x3", 8, 8, 64, 32, 1, 1, False),
    ("acc08_conv3x3_s1_pad_tl", "3x3", 13, 13, 12, 16, 1, (1, 0, 1, 0), False),
    ("acc09_conv3x3_s1_pool", "3x3", 10, 10, 48, 16, 1, 1, True),
    ("acc10_conv3x3_s1_wide_c", "3x3", 6, 6, 128, 16, 1, 1, False),
    ("acc11_conv3x3_s2", "3x3", 16, 16, 8, 16, 2, 1, False),
    ("acc12_conv3x3_s2_odd", "3x3", 15, 15, 16, 32, 2, 1, False),
    ("acc13_conv3x3_s2_pad_br", "3x3", 17, 11, 4, 16, 2, (0, 1, 0, 1), False),
    ("acc14_conv3x3_s2_nopad", "3x3", 12, 10, 20, 16, 2, 0, False),
    ("acc15_conv3x3_s2_pool", "3x3", 21, 17, 8, 16, 2, 1, True),
    ("acc16_conv3x3_s2", "3x3", 9, 13, 32, 32, 2, 1, False),
    ("acc17_conv1x1_s1", "1x1", 12, 12, 16, 32, 1, 0, False),
    ("acc18_conv1x1_s1", "1x1", 10, 8, 36, 16, 1, 0, False),
    ("acc19_conv1x1_s1", "1x1", 7, 7, 64, 64, 1, 0, False),
    ("acc20_conv1x1_s1_odd_c", "1x1", 9, 6, 45, 16, 1, 0, False),
    ("acc21_conv1x1_s1_pool", "1x1", 14, 10, 24, 16, 1, 0, True),
    ("acc22_conv1x1_s1_wide_c", "1x1", 5, 5, 256, 32, 1, 0, False),
    ("acc23_conv1x1_s1", "1x1", 16, 4, 3, 16, 1, 0, False),
    ("acc24_conv1x1_s1", "1x1", 8, 8, 100, 48, 1, 0, False),
    ("acc25_conv1x1_s2", "1x1", 16, 16, 32, 16, 2, 0, False),
    ("acc26_conv1x1_s2_odd", "1x1", 15, 9, 20, 32, 2, 0, False),
    ("acc27_conv1x1_s2_pool", "1x1", 20, 20, 12, 16, 2, 0, True),
    ("acc28_conv1x1_s2", "1x1", 11, 11, 72, 16, 2, 0, False),
    ("acc29_dw_s1", "dw", 12, 12, 16, 16, 1, 1, False),
    ("acc30_dw_s1", "dw", 16, 16, 32, 32, 1, 1, False),
    ("acc31_dw_s1_c20", "dw", 10, 10, 20, 20, 1, 1, False),
    ("acc32_dw_s1_pool", "dw", 14, 12, 24, 24, 1, 1, True),
    ("acc33_dw_s1_nopad", "dw", 9, 9, 48, 48, 1, 0, False),
    ("acc34_dw_s1_c7", "dw", 20, 6, 7, 7, 1, 1, False),
    ("acc35_dw_s1", "dw", 8, 8, 64, 64, 1, 1, False),
    ("acc36_dw_s1_pad_tl", "dw", 11, 13, 16, 16, 1, (1, 0, 1, 0), False),
    ("acc37_dw_s2", "dw", 16, 16, 16, 16, 2, 1, False),
    ("acc38_dw_s2_odd", "dw", 15, 15, 40, 40, 2, 1, False),
    ("acc39_dw_s2_pool", "dw", 22, 18, 16, 16, 2, 1, True),
    ("acc40_dw_s2_pad_br", "dw", 13, 9, 24, 24, 2, (0, 1, 0, 1), False),
]
NAMES = [entry[0] for entry in LAYER_TABLE]


def representable_weights():
    """Sorted weight values and one legal code for each."""
    codes = np.arange(1 << 16)
    codes = codes[model.codes_legal(codes)]
    values = model.codes_value(codes)
    # prefer the code with the fewest set bits for each value
    order = np.lexsort((np.array([bin(int(code)).count("1") for code in codes]), values))
    values, codes = values[order], codes[order]
    first = np.concatenate(([True], values[1:] != values[:-1]))
    return values[first], codes[first]


WEIGHT_VALUES, WEIGHT_CODES = representable_weights()


def quantize_weights(scaled):
    """Nearest representable value of each element, returned as codes."""
    index = np.clip(np.searchsorted(WEIGHT_VALUES, scaled), 1, len(WEIGHT_VALUES) - 1)
    lower, upper = WEIGHT_VALUES[index - 1], WEIGHT_VALUES[index]
    index = np.where(np.abs(scaled - lower) <= np.abs(upper - scaled), index - 1, index)
    return WEIGHT_CODES[index]


def round_half_away(values):
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


@dataclass
class AccuracyLayer:
    name: str
    spec: dict
    desc: model.Descriptor
    tensor: np.ndarray
    codes: np.ndarray
    records: list
    input_scale: float
    weight_scales: np.ndarray
    output_scale: float
    fit_error: float


def onnx_weights(desc, codes, scales):
    values = model.codes_value(codes).astype(np.float64)
    if desc.kernel == model.KERNEL_1X1:
        values = values[:, :, None, None]
    elif desc.kernel == model.KERNEL_DEPTHWISE:
        values = values[:, None]
    return values * scales[:, None, None, None]


def float_layer(desc, tensor, weights, bias, input_scale):
    """onnxruntime Conv, and MaxPool when pooled, on dequantized tensors."""
    import onnxruntime
    from onnx import TensorProto, helper, numpy_helper

    top, bottom, left, right = desc.pad
    size = desc.kernel_size()
    nodes = [
        helper.make_node(
            "Conv",
            ["x", "w", "b"],
            ["conv"],
            kernel_shape=[size, size],
            pads=[top, left, bottom, right],
            strides=[desc.stride, desc.stride],
            group=desc.in_channels if desc.kernel == model.KERNEL_DEPTHWISE else 1,
        )
    ]
    result = "conv"
    if desc.pool:
        nodes.append(
            helper.make_node("MaxPool", ["conv"], ["pool"], kernel_shape=[2, 2], strides=[2, 2])
        )
        result = "pool"
    graph = helper.make_graph(
        nodes,
        "layer",
        [helper.make_tensor_value_info("x", TensorProto.FLOAT, [1, *tensor.shape])],
        [helper.make_tensor_value_info(result, TensorProto.FLOAT, None)],
        initializer=[
            numpy_helper.from_array(weights.astype(np.float32), "w"),
            numpy_helper.from_array(bias.astype(np.float32), "b"),
        ],
    )
    onnx_model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
    onnx_model.ir_version = 8
    session = onnxruntime.InferenceSession(
        onnx_model.SerializeToString(), providers=["CPUExecutionProvider"]
    )
    dequantized = (tensor.astype(np.float64) - desc.zx) * input_scale
    (output,) = session.run(None, {"x": dequantized[None].astype(np.float32)})
    return output[0].astype(np.float64)


def build(name):
    """Draw the layer from its fixed seed and fit its requant to four terms."""
    index = NAMES.index(name)
    _, kernel, width, height, channels, out_channels, stride, pad, pool = LAYER_TABLE[index]
    rng = np.random.default_rng(5000 + index)
    pad = pad if isinstance(pad, tuple) else (pad,) * 4
    spec = {
        "kernel": kernel,
        "W": width,
        "H": height,
        "C": channels,
        "Co": out_channels,
        "stride": stride,
        "pad": list(pad),
        "pool": pool,
    }

    # input activations, some after a ReLU
    rectified = index % 3 == 0
    activations = rng.normal(0.2, 1.0, (channels, height, width))
    if rectified:
        activations = np.maximum(activations, 0.0)
    low, high = min(activations.min(), 0.0), max(activations.max(), 0.0)
    input_scale = (high - low) / 255.0
    zx = int(np.clip(np.round(-128 - low / input_scale), -128, 127))
    tensor = np.clip(np.round(activations / input_scale) + zx, -128, 127).astype(np.int8)
    spec["zx"] = zx

    desc = model.Descriptor.build(
        model.KERNEL_NAMES[kernel],
        width,
        height,
        channels,
        out_channels,
        stride=stride,
        pool=pool,
        pad=pad,
        zx=zx,
    )

    # weights, per output channel scale
    shape = model.weight_shape(desc)
    fan_in = int(np.prod(shape[1:])) if desc.kernel != model.KERNEL_DEPTHWISE else 9
    real_weights = rng.normal(0.0, 1.0 / np.sqrt(fan_in), shape)
    peak = np.abs(real_weights.reshape(shape[0], -1)).max(axis=1)
    weight_scales = peak / rng.uniform(120, 224, shape[0])
    broadcast = (slice(None),) + (None,) * (len(shape) - 1)
    codes = quantize_weights(real_weights / weight_scales[broadcast])

    real_bias = rng.normal(0.0, 0.3, out_channels)
    bias = np.clip(
        np.round(real_bias / (input_scale * weight_scales)), -(1 << 23), (1 << 23) - 1
    ).astype(np.int64)

    # output scale from the exact result, so that it is the same on every host
    acc = model.accumulate(desc, tensor, model.codes_value(codes), bias)
    real = acc * (input_scale * weight_scales)[:, None, None]
    output_scale = float(np.quantile(np.abs(real), 0.999)) / rng.uniform(90, 125)

    records = []
    worst = 0.0
    for channel in range(out_channels):
        multiplier = input_scale * weight_scales[channel] / output_scale
        terms, shift = gen.fit_scale(multiplier)
        record = model.ParamRecord(
            bias=int(bias[channel]), shift=shift, terms=terms, zy=int(rng.integers(-12, 13))
        )
        if rectified and channel % 2:
            record.lo = record.zy
        worst = max(worst, abs(record.scale() / 2**shift / multiplier - 1.0))
        records.append(record)

    return AccuracyLayer(
        name=name,
        spec=spec,
        desc=desc,
        tensor=tensor,
        codes=codes,
        records=records,
        input_scale=input_scale,
        weight_scales=weight_scales,
        output_scale=output_scale,
        fit_error=worst,
    )


def case(name):
    return {
        "purpose": f"accuracy layer {name} with scales fitted to four terms",
        "seed": 5000 + NAMES.index(name),
        "layers": [{"accuracy": name}],
    }


def reference_output(layer):
    desc = layer.desc
    float_weights = onnx_weights(desc, layer.codes, layer.weight_scales)
    bias = np.array([record.bias for record in layer.records], dtype=np.float64)
    float_bias = bias * layer.input_scale * layer.weight_scales
    real = float_layer(desc, layer.tensor, float_weights, float_bias, layer.input_scale)
    column = (slice(None), None, None)
    zy = np.array([record.zy for record in layer.records])[column]
    lo = np.array([record.lo for record in layer.records])[column]
    hi = np.array([record.hi for record in layer.records])[column]
    scaled = real / layer.output_scale
    return np.clip(round_half_away(scaled) + zy, lo, hi).astype(np.int64), scaled + zy


def read_dump(path, desc):
    memory = model.Memory()
    for line in Path(path).read_text().splitlines():
        fields = line.split("#")[0].split()
        if not fields:
            continue
        if not all(char in "0123456789abcdefABCDEF" for char in fields[0]):
            fields = fields[1:]
        memory.write(int(fields[0], 16), bytes.fromhex("".join(fields[1:])))
    out_height, out_width = desc.output_shape()
    return model.read_tensor(
        memory,
        desc.out_base,
        desc.out_ch_pitch,
        desc.out_row_pitch,
        desc.out_channels,
        out_height,
        out_width,
    ).astype(np.int64)


def check(name, dump=None):
    """Return (outputs within 1 LSB, outputs) and print every miss."""
    generator = gen.Generator(case(name))
    _, completions = generator.generate()
    layer = generator.prebuilt[0]
    desc = completions[0].desc
    if dump:
        output = read_dump(dump, desc)
        source = "rtl"
    else:
        output = completions[0].result.output.astype(np.int64)
        source = "model"

    expected, exact = reference_output(layer)
    difference = np.abs(output - expected)
    for channel, row, column in np.argwhere(difference > 1):
        print(
            f"miss {name} ({source}) c{channel} y{row} x{column}: "
            f"got {output[channel, row, column]}, float {exact[channel, row, column]:.3f}, "
            f"requantized {expected[channel, row, column]}"
        )
    hits = int((difference <= 1).sum())
    print(
        f"{name:26s} {source:5s} {hits}/{difference.size} within 1 LSB "
        f"({hits / difference.size:.4%}), exact {int((difference == 0).sum())}, "
        f"worst scale fit {layer.fit_error:.2e}"
    )
    return hits, difference.size


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--rtl", action="append", default=[], metavar="NAME=DUMP")
    parser.add_argument("--only", action="append", default=[], metavar="NAME")
    parser.add_argument("--write-cases", metavar="DIR", nargs="?", const=str(CASE_FOLDER))
    args = parser.parse_args()

    if args.write_cases:
        folder = Path(args.write_cases)
        folder.mkdir(parents=True, exist_ok=True)
        for name in NAMES:
            (folder / f"{name}.json").write_text(json.dumps(case(name), indent=2) + "\n")
        return 0

    dumps = dict(entry.split("=", 1) for entry in args.rtl)
    unknown = [name for name in list(dumps) + args.only if name not in NAMES]
    if unknown:
        parser.error(f"unknown layer {', '.join(unknown)}")
    names = args.only or NAMES
    total_hits = total = 0
    for name in names:
        hits, count = check(name, dumps.get(name))
        total_hits += hits
        total += count
    fraction = total_hits / total
    print(f"overall {total_hits}/{total} within 1 LSB ({fraction:.4%}), required {REQUIRED_FRACTION:.1%}")
    return 0 if fraction >= REQUIRED_FRACTION else 1


if __name__ == "__main__":
    sys.exit(main())
