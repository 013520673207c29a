#!/usr/bin/env python3

import ctypes
import os
import subprocess
import sys

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MODEL_SOURCE = os.path.join(REPO, "dv", "model", "jnp_model.c")
BUILD_DIR = os.path.join(REPO, "build", "verif", "python")
SPAD_BYTES = 524288

CONV, DEPTHWISE, MATMUL, ADD = range(4)
POOL_SUB_CODE = 8
TYPE_NAMES = ["conv", "depthwise", "matmul", "add"]
BITS = {0: 4, 1: 8, 2: 16}


# MODEL LIBRARY
def load_model():
    os.makedirs(BUILD_DIR, exist_ok=True)
    library = os.path.join(BUILD_DIR, "libjnp_model.so")
    subprocess.run(
        ["gcc", "-std=c99", "-O2", "-Wall", "-shared", "-fPIC", MODEL_SOURCE, "-o", library],
        check=True,
    )
    lib = ctypes.CDLL(library)
    lib.jnp_layer_compute_words.argtypes = [ctypes.c_void_p, ctypes.c_void_p, ctypes.c_void_p]
    lib.jnp_layer_compute_words.restype = ctypes.c_int
    lib.jnp_desc_check.argtypes = [ctypes.c_void_p]
    lib.jnp_desc_check.restype = ctypes.c_int
    lib.jnp_spec_groups_dropped_words.argtypes = [ctypes.c_void_p, ctypes.c_void_p, ctypes.c_uint, ctypes.c_uint]
    lib.jnp_spec_groups_dropped_words.restype = ctypes.c_long
    return lib


# DESCRIPTORS
class Layer:
    def __init__(self, **fields):
        self.type = CONV
        self.last = 1
        self.act_prec = self.wgt_prec = self.out_prec = 1
        self.relu = self.table = self.bias = self.spec = 0
        self.pool_mode = 0
        self.pool_size = 2
        self.pool_stride = 2
        self.in_h = self.in_w = 4
        self.in_c = self.out_c = 16
        self.kernel_h = self.kernel_w = 1
        self.stride = 1
        self.pad_top = self.pad_bottom = self.pad_left = self.pad_right = 0
        self.act_base = 0
        self.wgt_base = 0
        self.out_base = 0
        self.quant_base = 0
        self.table_base = 0
        self.__dict__.update(fields)
        self.out_h = fields.get("out_h", self.axis(self.in_h, self.pad_top, self.pad_bottom, self.kernel_h))
        self.out_w = fields.get("out_w", self.axis(self.in_w, self.pad_left, self.pad_right, self.kernel_w))

    def axis(self, size, low, high, kernel):
        return (size + low + high - kernel) // self.stride + 1

    def pooled(self):
        if self.pool_mode == 0:
            return self.out_h, self.out_w
        p, s = self.pool_size, self.pool_stride
        return (self.out_h - p) // s + 1, (self.out_w - p) // s + 1

    def words(self):
        w = np.zeros(64, dtype=np.uint32)
        w[0] = (self.type | self.last << 4 | self.act_prec << 8 | self.wgt_prec << 10 | self.out_prec << 12)
        w[1] = (self.spec << 4 | self.relu << 5 | self.table << 6 | self.bias << 7 | self.pool_mode << 8
                | self.pool_size << 10 | self.pool_stride << 12)
        w[2] = self.in_h | self.in_w << 16
        w[3] = self.in_c | self.out_c << 16
        w[4] = (self.kernel_h | self.kernel_w << 4 | self.stride << 8 | self.pad_top << 12
                | self.pad_bottom << 16 | self.pad_left << 20 | self.pad_right << 24)
        w[5] = self.out_h | self.out_w << 16
        w[6:11] = [self.act_base, self.wgt_base, self.out_base, self.quant_base, self.table_base]
        return w


def channel_words(channels, bits):
    per_word = 128 // bits
    return (channels + per_word - 1) // per_word


# SCRATCHPAD PACKING
def pack(spad, base, tensor, bits, padding_fill=None, rng=None):
    """Stores tensor[vector][channel] at base with the channel-word layout."""
    vectors, channels = tensor.shape
    per_word = 128 // bits
    words = channel_words(channels, bits)
    elements = np.zeros((vectors, words * per_word), dtype=np.int64)
    if padding_fill == "random":
        elements[:] = rng.integers(-(1 << (bits - 1)), 1 << (bits - 1), size=elements.shape)
    elements[:, :channels] = tensor
    raw = elements.astype(np.int64) & ((1 << bits) - 1)
    if bits == 16:
        data = raw.astype("<u2").view(np.uint8).reshape(-1)
    elif bits == 8:
        data = raw.astype(np.uint8).reshape(-1)
    else:
        pairs = raw.reshape(-1, 2)
        data = (pairs[:, 0] | (pairs[:, 1] << 4)).astype(np.uint8)
    spad[base:base + data.size] = data
    return base + data.size


def unpack(spad, base, vectors, channels, bits):
    per_word = 128 // bits
    words = channel_words(channels, bits)
    size = vectors * words * 16
    data = spad[base:base + size]
    if bits == 16:
        raw = data.view("<i2").astype(np.int64)
    elif bits == 8:
        raw = data.view(np.int8).astype(np.int64)
    else:
        low = (data & 15).astype(np.int64)
        high = (data >> 4).astype(np.int64)
        raw = np.stack([low, high], axis=1).reshape(-1)
        raw = np.where(raw >= 8, raw - 16, raw)
    return raw.reshape(vectors, words * per_word), words * per_word


def random_values(rng, bits, shape, style):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    if style == "zero":
        return np.zeros(shape, dtype=np.int64)
    if style == "min":
        return np.full(shape, low, dtype=np.int64)
    if style == "max":
        return np.full(shape, high, dtype=np.int64)
    if style == "small":
        return rng.integers(-3, 4, size=shape, dtype=np.int64)
    if style == "extreme":
        return rng.choice(np.array([low, high, 0, -1, 1], dtype=np.int64), size=shape)
    return rng.integers(low, high + 1, size=shape, dtype=np.int64)


# NUMPY REFERENCE
def wrap32(values):
    wrapped = (np.asarray(values, dtype=object) + (1 << 31)) % (1 << 32) - (1 << 31)
    return np.array(wrapped, dtype=np.int64)


def numpy_acc(layer, act, wgt):
    """act[h][w][c], wgt per type; returns acc[out_h][out_w][out_c] as int64 wrapped to int32."""
    if layer.type == ADD:
        return wrap32(act + wgt)
    padded = np.zeros((layer.in_h + layer.pad_top + layer.pad_bottom,
                       layer.in_w + layer.pad_left + layer.pad_right, layer.in_c), dtype=object)
    padded[layer.pad_top:layer.pad_top + layer.in_h, layer.pad_left:layer.pad_left + layer.in_w] = act
    out = np.zeros((layer.out_h, layer.out_w, layer.out_c), dtype=object)
    s = layer.stride
    for ky in range(layer.kernel_h):
        for kx in range(layer.kernel_w):
            window = padded[ky:ky + s * (layer.out_h - 1) + 1:s, kx:kx + s * (layer.out_w - 1) + 1:s]
            if layer.type == DEPTHWISE:
                out += window * wgt[ky, kx]
            else:
                out += np.tensordot(window, wgt[:, ky, kx, :].T.astype(object), axes=([2], [0]))
    return wrap32(out)


def round_half_away(numerator, denominator):
    magnitude = (2 * abs(numerator) + denominator) // (2 * denominator)
    return magnitude if numerator >= 0 else -magnitude


def numpy_post(layer, acc, quant, table):
    bits = BITS[layer.out_prec]
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    out = np.zeros(acc.shape, dtype=np.int64)
    for index in np.ndindex(acc.shape):
        channel = index[-1]
        bias, multiplier, shift = quant[channel]
        v = int(acc[index])
        if layer.bias:
            v = (v + bias + (1 << 31)) % (1 << 32) - (1 << 31)
        p = v * multiplier
        r = p if shift == 0 else round_half_away(p, 1 << shift)
        if layer.relu:
            r = max(r, 0)
        if layer.table:
            y = min(max(r, -(1 << 31)), (1 << 31) - 1)
            segment = sum(1 for t, _, _ in table[1:] if t <= y)
            _, slope, offset = table[segment]
            r = round_half_away(y * slope, 256) + offset
        out[index] = min(max(r, low), high)
    if layer.pool_mode:
        out = numpy_pool(layer, out)
    return out


def numpy_pool(layer, q):
    """Pools q[out_h][out_w][c] with strided sliding windows, in whole-array operations."""
    p, s = layer.pool_size, layer.pool_stride
    pooled_h, pooled_w = layer.pooled()
    windows = np.lib.stride_tricks.sliding_window_view(q, (p, p), axis=(0, 1))
    windows = windows[:s * (pooled_h - 1) + 1:s, :s * (pooled_w - 1) + 1:s]
    if layer.pool_mode == 1:
        return windows.max(axis=(3, 4))
    total = windows.sum(axis=(3, 4))
    area = p * p
    magnitude = (2 * np.abs(total) + area) // (2 * area)
    return np.where(total < 0, -magnitude, magnitude)


# ONNXRUNTIME REFERENCE
def ort_session(node, feeds):
    import onnx
    import onnxruntime
    from onnx import TensorProto, helper

    values = [helper.make_tensor_value_info(name, TensorProto.INT8, list(array.shape)) for name, array in feeds.items()]
    rank = len(next(iter(feeds.values())).shape)
    output = helper.make_tensor_value_info("y", TensorProto.INT32, [None] * rank)
    graph = helper.make_graph([node], "check", values, [output])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    model.ir_version = 8
    onnx.checker.check_model(model)
    options = onnxruntime.SessionOptions()
    options.log_severity_level = 3
    return onnxruntime.InferenceSession(model.SerializeToString(), options, providers=["CPUExecutionProvider"])


def ort_acc(layer, act, wgt):
    from onnx import helper

    zero = np.array(0, dtype=np.int8)
    if layer.type == MATMUL:
        node = helper.make_node("MatMulInteger", ["a", "b", "az", "bz"], ["y"])
        a = act.reshape(-1, layer.in_c).astype(np.int8)
        b = wgt[:, 0, 0, :].T.astype(np.int8).copy()
        feeds = {"a": a, "b": b, "az": zero, "bz": zero}
        result = ort_session(node, feeds).run(None, feeds)[0]
        return result.reshape(layer.out_h, layer.out_w, layer.out_c).astype(np.int64)
    group = layer.in_c if layer.type == DEPTHWISE else 1
    node = helper.make_node("ConvInteger", ["x", "w", "xz", "wz"], ["y"], group=group,
                            kernel_shape=[layer.kernel_h, layer.kernel_w],
                            pads=[layer.pad_top, layer.pad_left, layer.pad_bottom, layer.pad_right],
                            strides=[layer.stride, layer.stride])
    x = act.transpose(2, 0, 1)[None].astype(np.int8).copy()
    if layer.type == DEPTHWISE:
        w = wgt.transpose(2, 0, 1)[:, None].astype(np.int8).copy()
    else:
        w = wgt.transpose(0, 3, 1, 2).astype(np.int8).copy()
    feeds = {"x": x, "w": w, "xz": zero, "wz": zero}
    result = ort_session(node, feeds).run(None, feeds)[0]
    return result[0].transpose(1, 2, 0).astype(np.int64)


# ONE LAYER
class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.ort_runs = 0
        self.ort_skips = 0

    def record(self, name, ok, detail=""):
        if ok:
            self.passed += 1
            print(f"PASS {name}")
        else:
            self.failed += 1
            print(f"FAIL {name} {detail}")


def run_layer(lib, results, name, layer, rng, act_style="random", wgt_style="random", quant_style="scaled"):
    try:
        check_layer(lib, results, name, layer, rng, act_style, wgt_style, quant_style)
    except Exception as error:  # a crash counts as a failure
        results.record(name, False, f"exception {error!r}")


def check_layer(lib, results, name, layer, rng, act_style, wgt_style, quant_style):
    spad = np.zeros(SPAD_BYTES, dtype=np.uint8)
    act_bits, wgt_bits, out_bits = BITS[layer.act_prec], BITS[layer.wgt_prec], BITS[layer.out_prec]

    # operands
    act = random_values(rng, act_bits, (layer.in_h, layer.in_w, layer.in_c), act_style)
    if layer.type == DEPTHWISE:
        wgt = random_values(rng, wgt_bits, (layer.kernel_h, layer.kernel_w, layer.in_c), wgt_style)
        wgt_vectors = wgt.reshape(-1, layer.in_c)
    elif layer.type == ADD:
        wgt = random_values(rng, wgt_bits, (layer.in_h, layer.in_w, layer.in_c), wgt_style)
        wgt_vectors = wgt.reshape(-1, layer.in_c)
    else:
        wgt = random_values(rng, wgt_bits, (layer.out_c, layer.kernel_h, layer.kernel_w, layer.in_c), wgt_style)
        wgt_vectors = wgt.reshape(-1, layer.in_c)

    # layout
    layer.act_base = 0
    end = pack(spad, 0, act.reshape(-1, layer.in_c), act_bits, "random", rng)
    layer.wgt_base = end
    end = pack(spad, end, wgt_vectors, wgt_bits)
    layer.quant_base = end
    quant = []
    terms = layer.in_c * layer.kernel_h * layer.kernel_w if layer.type in (CONV, MATMUL) else layer.kernel_h * layer.kernel_w
    spread = max(1, int(np.sqrt(terms)) * (1 << (act_bits - 1)) * (1 << (wgt_bits - 1)))
    for _ in range(layer.out_c):
        if quant_style == "unit":
            multiplier, shift, bias = 1, 0, 0
        elif quant_style == "scaled":
            multiplier = int(rng.integers(1 << 14, 1 << 15))
            shift = max(0, min(63, int(np.log2(spread * multiplier)) - (out_bits - 1) + int(rng.integers(-1, 2))))
            limit = min(spread, (1 << 31) - 1)
            bias = int(rng.integers(-limit, limit + 1))
        else:
            multiplier = int(rng.integers(-(1 << 31), 1 << 31))
            shift = int(rng.integers(0, 64))
            bias = int(rng.integers(-(1 << 31), 1 << 31))
        quant.append((bias, multiplier, shift))
        entry = np.zeros(16, dtype=np.uint8)
        entry[0:4] = np.frombuffer(np.int32(bias).tobytes(), dtype=np.uint8)
        entry[4:8] = np.frombuffer(np.int32(multiplier).tobytes(), dtype=np.uint8)
        entry[8] = shift | (int(rng.integers(0, 4)) << 6)
        entry[9:16] = rng.integers(0, 256, size=7)
        spad[end:end + 16] = entry
        end += 16
    table = []
    if layer.table:
        layer.table_base = end
        if quant_style == "unit":
            breakpoints = list(range(-28, 32, 4))
        else:
            breakpoints = sorted(int(v) for v in rng.integers(-(1 << 12), 1 << 12, size=15))
        for segment in range(16):
            t = int(rng.integers(-(1 << 31), 1 << 31)) if segment == 0 else breakpoints[segment - 1]
            slope = int(rng.integers(-(1 << 15), 1 << 15))
            offset = int(rng.integers(-(1 << 10), 1 << 10))
            table.append((t, slope, offset))
            entry = np.zeros(16, dtype=np.uint8)
            entry[0:4] = np.frombuffer(np.int32(t).tobytes(), dtype=np.uint8)
            entry[4:6] = np.frombuffer(np.int16(slope).tobytes(), dtype=np.uint8)
            entry[8:12] = np.frombuffer(np.int32(offset).tobytes(), dtype=np.uint8)
            spad[end:end + 16] = entry
            end += 16
    layer.out_base = (end + 15) & ~15
    pooled_h, pooled_w = layer.pooled()
    out_bytes = pooled_h * pooled_w * channel_words(layer.out_c, out_bits) * 16
    if layer.out_base + out_bytes > SPAD_BYTES:
        results.record(name, False, "layer does not fit the scratchpad")
        return
    spad[layer.out_base:layer.out_base + out_bytes] = 0xA5

    # C model
    words = layer.words()
    sub_code = lib.jnp_desc_check(words.ctypes.data)
    if sub_code != 0:
        results.record(name, False, f"descriptor rejected with sub-code {sub_code}")
        return
    acc = np.zeros(layer.out_h * layer.out_w * layer.out_c + 1, dtype=np.int32)
    status = lib.jnp_layer_compute_words(words.ctypes.data, spad.ctypes.data, acc.ctypes.data)
    model_acc = acc[:-1].astype(np.int64).reshape(layer.out_h, layer.out_w, layer.out_c)

    # NumPy accumulators and outputs
    expected_acc = numpy_acc(layer, act, wgt)
    ok = status == 0 and np.array_equal(model_acc, expected_acc)
    detail = ""
    if not ok:
        bad = np.argwhere(model_acc != expected_acc)
        if len(bad):
            index = tuple(int(i) for i in bad[0])
            detail = f"acc{list(index)} model {model_acc[index]} numpy {expected_acc[index]}"
    results.record(f"{name} numpy-acc", ok, detail)

    expected_out = numpy_post(layer, expected_acc, quant, table)
    values, padded_channels = unpack(spad, layer.out_base, pooled_h * pooled_w, layer.out_c, out_bits)
    model_out = values[:, :layer.out_c].reshape(expected_out.shape)
    padding_zero = not np.any(values[:, layer.out_c:])
    ok = np.array_equal(model_out, expected_out) and padding_zero
    detail = ""
    if not ok:
        bad = np.argwhere(model_out != expected_out)
        if len(bad):
            index = tuple(int(i) for i in bad[0])
            detail = f"out{list(index)} model {model_out[index]} numpy {expected_out[index]}"
        elif not padding_zero:
            detail = "padding elements not zero"
    results.record(f"{name} numpy-out", ok, detail)

    # onnxruntime accumulators, 8-bit operands only
    if layer.type == ADD:
        return
    if act_bits == 16 or wgt_bits == 16:
        results.ort_skips += 1
        print(f"SKIP {name} onnxruntime-acc (INT16 operand: ConvInteger and MatMulInteger take 8-bit inputs only)")
        return
    results.ort_runs += 1
    ort_result = ort_acc(layer, act, wgt)
    ok = np.array_equal(model_acc, ort_result)
    detail = ""
    if not ok:
        index = tuple(int(i) for i in np.argwhere(model_acc != ort_result)[0])
        detail = f"acc{list(index)} model {model_acc[index]} onnxruntime {ort_result[index]}"
    results.record(f"{name} onnxruntime-acc", ok, detail)


# SPECULATION
def top_part(values, bits):
    """Top digit of the recoding times 16^(N-1), which is the value less its sign-extended low bits."""
    low_bits = bits - 4
    low = values & ((1 << low_bits) - 1)
    low = np.where(low >= 1 << (low_bits - 1), low - (1 << low_bits), low)
    return values - low


def numpy_groups_dropped(layer, spad, mode_w, width_log2):
    """Groups dropped when every tile of the layer runs high-first in one mode, read from the rule as written."""
    act_bits, wgt_bits = BITS[layer.act_prec], BITS[layer.wgt_prec]
    streamed = wgt_bits if mode_w else act_bits
    if streamed == 4 or not layer.spec or layer.table or layer.type not in (CONV, MATMUL):
        return 0
    if not (layer.relu or layer.pool_mode == 1):
        return 0
    taps = layer.kernel_h * layer.kernel_w
    act_stored, _ = unpack(spad, layer.act_base, layer.in_h * layer.in_w, layer.in_c, act_bits)
    act = act_stored[:, :layer.in_c].reshape(layer.in_h, layer.in_w, layer.in_c)
    wgt_stored, _ = unpack(spad, layer.wgt_base, layer.out_c * taps, layer.in_c, wgt_bits)
    wgt = wgt_stored[:, :layer.in_c].reshape(layer.out_c, layer.kernel_h, layer.kernel_w, layer.in_c)
    shape = (layer.out_h, layer.out_w, layer.out_c)

    # P, S, R and M; the accumulator wraps only where M reaches 2^31, and those outputs never qualify
    if mode_w:
        partial = numpy_acc(layer, act, top_part(wgt, wgt_bits))
        position_sum = np.abs(act_stored).sum(axis=1).reshape(layer.in_h, layer.in_w)
        magnitude = np.zeros((layer.out_h, layer.out_w), dtype=np.int64)
        for y in range(layer.out_h):
            for x in range(layer.out_w):
                for ky in range(layer.kernel_h):
                    for kx in range(layer.kernel_w):
                        iy = y * layer.stride + ky - layer.pad_top
                        ix = x * layer.stride + kx - layer.pad_left
                        if 0 <= iy < layer.in_h and 0 <= ix < layer.in_w:
                            magnitude[y, x] += position_sum[iy, ix]
        magnitude = np.broadcast_to(magnitude[:, :, None], shape)
    else:
        partial = numpy_acc(layer, top_part(act, act_bits), wgt)
        magnitude = np.broadcast_to(np.abs(wgt).reshape(layer.out_c, -1).sum(axis=1)[None, None, :], shape)
    bound = (8 if streamed == 8 else 2184) * magnitude
    largest = (1 << (streamed - 1)) * magnitude

    # qualification and ReLU
    entries = spad[layer.quant_base:layer.quant_base + 16 * layer.out_c].reshape(layer.out_c, 16)
    bias = entries[:, 0:4].copy().view("<i4").reshape(-1).astype(np.int64) * layer.bias
    multiplier = entries[:, 4:8].copy().view("<i4").reshape(-1).astype(np.int64)
    qualified = (multiplier[None, None, :] > 0) & (largest + np.abs(bias)[None, None, :] < 1 << 31)
    irrelevant = qualified & bool(layer.relu) & (partial + bias[None, None, :] + bound <= 0)

    # max pooling, inside the PE group only
    tile_w, tile_h = 1 << width_log2, 64 >> width_log2
    act_elements = 128 // act_bits

    def group(y, x):
        if not mode_w:
            return (y, x)
        index = (y % tile_h) * tile_w + x % tile_w
        return (y // tile_h, x // tile_w, index // act_elements)

    if layer.pool_mode == 1:
        size, step = layer.pool_size, layer.pool_stride
        pooled_h, pooled_w = layer.pooled()
        decided = irrelevant.copy()
        for y in range(layer.out_h):
            for x in range(layer.out_w):
                windows = [(py, px) for py in range(pooled_h) for px in range(pooled_w)
                           if py * step <= y < py * step + size and px * step <= x < px * step + size]
                for o in range(layer.out_c):
                    if irrelevant[y, x, o] or not qualified[y, x, o]:
                        continue
                    dominated_everywhere = True
                    for py, px in windows:
                        cells = [(wy, wx) for wy in range(py * step, py * step + size)
                                 for wx in range(px * step, px * step + size)]
                        inside = all(group(wy, wx) == group(y, x) for wy, wx in cells)
                        dominated = any((wy, wx) != (y, x) and qualified[wy, wx, o] and
                                        partial[wy, wx, o] - bound[wy, wx, o] >= partial[y, x, o] + bound[y, x, o]
                                        for wy, wx in cells)
                        if not (inside and dominated):
                            dominated_everywhere = False
                    if dominated_everywhere:
                        decided[y, x, o] = True
        irrelevant = decided

    # groups
    members = {}
    for y in range(layer.out_h):
        for x in range(layer.out_w):
            for o in range(layer.out_c):
                key = group(y, x) + ((o,) if mode_w else (o // (128 // wgt_bits),))
                members.setdefault(key, []).append(bool(irrelevant[y, x, o]))
    return sum(all(flags) for flags in members.values())


def check_speculation(lib, results, rng):
    """Drops of the C model against the rule above, for random ReLU and max-pooling layers."""
    dropping = 0
    cases = 0
    for number in range(48):
        act_prec, wgt_prec = int(rng.integers(0, 3)), int(rng.integers(0, 3))
        kind = number % 3
        kernel = int(rng.choice([1, 3]))
        layer_type = MATMUL if kernel == 1 and number % 2 else CONV
        pad = int(kernel == 3 and rng.integers(0, 2))
        layer = Layer(type=layer_type, act_prec=act_prec, wgt_prec=wgt_prec, out_prec=1, spec=1,
                      in_h=int(rng.integers(3, 11)), in_w=int(rng.integers(3, 17)),
                      in_c=int(rng.choice([5, 16, 24, 40])), out_c=int(rng.choice([7, 16, 40, 70])),
                      kernel_h=kernel, kernel_w=kernel, pad_top=pad, pad_bottom=pad, pad_left=pad, pad_right=pad,
                      relu=int(kind != 1), bias=int(rng.integers(0, 8) != 0), pool_mode=int(kind != 0),
                      pool_size=int(rng.choice([2, 3])), pool_stride=int(rng.choice([1, 2])))
        if layer.out_h < layer.pool_size or layer.out_w < layer.pool_size:
            layer.pool_mode = 0
            layer.relu = 1
        spad = np.zeros(SPAD_BYTES, dtype=np.uint8)
        act_bits, wgt_bits = BITS[act_prec], BITS[wgt_prec]
        small = act_bits == 16 and wgt_bits == 16
        act = random_values(rng, act_bits, (layer.in_h * layer.in_w, layer.in_c), "small" if small else "random")
        wgt = random_values(rng, wgt_bits, (layer.out_c * kernel * kernel, layer.in_c), "random")
        layer.act_base = 0
        layer.wgt_base = pack(spad, 0, act, act_bits, "random", rng)
        layer.quant_base = pack(spad, layer.wgt_base, wgt, wgt_bits)
        scale = int((1 << (max(act_bits, wgt_bits) - 1)) * 8 * layer.in_c * kernel * kernel)
        for o in range(layer.out_c):
            roll = int(rng.integers(0, 16))
            bias = -int(rng.integers(scale // 4, scale + 1)) if roll < 12 else int(rng.integers(-scale, scale))
            bias = max(-(1 << 30), min(1 << 30, bias))
            multiplier = 0 if roll == 15 else (-5 if roll == 14 else int(rng.integers(1, 1 << 15)))
            entry = np.zeros(16, dtype=np.uint8)
            entry[0:4] = np.frombuffer(np.int32(bias).tobytes(), dtype=np.uint8)
            entry[4:8] = np.frombuffer(np.int32(multiplier).tobytes(), dtype=np.uint8)
            spad[layer.quant_base + 16 * o:layer.quant_base + 16 * o + 16] = entry
        layer.out_base = layer.quant_base + 16 * layer.out_c
        words = layer.words()
        for mode_w in (0, 1):
            for width_log2 in (1, 3, 6):
                expected = numpy_groups_dropped(layer, spad, mode_w, width_log2)
                seen = lib.jnp_spec_groups_dropped_words(words.ctypes.data, spad.ctypes.data, mode_w, width_log2)
                cases += 1
                dropping += expected > 0
                results.record(f"speculation layer {number} a{act_bits} w{wgt_bits} mode {'W' if mode_w else 'A'} "
                               f"width {1 << width_log2}", seen == expected, f"model {seen}, numpy {expected}")
    # random data that never drops would make every comparison above trivial
    results.record("speculation cases with drops", dropping >= cases // 5, f"{dropping} of {cases}")


# VALIDATION TABLE
def validation_cases():
    base = dict(in_h=8, in_w=8, in_c=16, out_c=16, kernel_h=3, kernel_w=3, pad_top=1, pad_bottom=1,
                pad_left=1, pad_right=1, act_base=0, wgt_base=0x1000, out_base=0x4000, quant_base=0x8000)
    cases = []

    def case(name, expected, patch=None, **fields):
        merged = dict(base)
        merged.update(fields)
        cases.append((name, expected, Layer(**merged), patch))

    def poke(word, value):
        def apply(words):
            words[word] |= np.uint32(value)
        return apply

    case("valid conv", 0)
    case("reserved word0 bit5", 1, poke(0, 1 << 5))
    case("reserved word4 bit10", 1, poke(4, 1 << 10))
    case("reserved word12", 1, poke(12, 1))
    case("reserved disabled slot", 1, poke(17, 0x40))
    case("reserved over type", 1, poke(0, 0x0f | (1 << 31)))
    case("layer type 5", 2, poke(0, 5))
    case("precision 3", 3, poke(0, 3 << 12))
    case("shape in_c 0", 4, in_c=0)
    case("shape out_w 0", 4, out_w=0)
    case("kernel 0", 5, kernel_h=0, pad_top=0, pad_bottom=0, out_h=8)
    case("kernel 8", 5, kernel_w=8, pad_left=0, pad_right=0, out_w=1)
    case("stride 3", 5, stride=3, out_h=3, out_w=3)
    case("pad equals kernel", 5, pad_top=3, out_h=9)
    case("out_h wrong", 6, out_h=7)
    case("span below kernel", 6, in_h=1, kernel_h=5, pad_top=1, pad_bottom=1, out_h=1)
    case("depthwise channels", 7, type=DEPTHWISE, out_c=32)
    case("matmul 3x3", 7, type=MATMUL)
    case("add pooling", 7, type=ADD, kernel_h=1, kernel_w=1, pad_top=0, pad_bottom=0, pad_left=0, pad_right=0,
         pool_mode=1)
    case("pool mode 3", 8, pool_mode=3)
    case("pool size 1", 8, pool_mode=1, pool_size=1)
    case("pool larger than output", 8, pool_mode=2, pool_size=3, in_h=2, pad_top=0, pad_bottom=0, kernel_h=1,
         out_h=2)
    case("pool stride 3", 8, pool_mode=1, pool_size=2, pool_stride=3)
    case("pool width below size", 8, pool_mode=1, pool_size=3, pool_stride=1, in_w=2, kernel_w=1, pad_left=0,
         pad_right=0, out_w=2)
    case("pool off with size 0", 0, pool_mode=0, pool_size=0, pool_stride=0)
    case("valid max pooling", 0, pool_mode=1, pool_size=2, pool_stride=2)
    case("valid average pooling at the output size", 0, pool_mode=2, pool_size=3, pool_stride=1, in_h=3,
         in_w=3)
    case("valid depthwise pooling", 0, type=DEPTHWISE, pool_mode=2, pool_size=2, pool_stride=1)
    case("valid matmul pooling", 0, type=MATMUL, kernel_h=1, kernel_w=1, pad_top=0, pad_bottom=0, pad_left=0,
         pad_right=0, pool_mode=1, pool_size=3, pool_stride=2)
    case("pooled output past end", 11, pool_mode=1, pool_size=2, pool_stride=1, out_base=524288 - 16 * 48)
    case("pooled output at end", 0, pool_mode=1, pool_size=2, pool_stride=1, out_base=524288 - 16 * 49)
    case("skip mode 3", 9, poke(1, 3))
    case("slice order 3", 9, poke(1, 3 << 2))
    case("act base unaligned", 10, act_base=8)
    case("table base unaligned", 10, table=1, table_base=0x9008)
    case("table base unused", 0, table=0, table_base=0x9008)
    case("weights past end", 11, wgt_base=524288 - 16 * 144 + 16)
    case("weights at end", 0, wgt_base=524288 - 16 * 144)

    def xfer(size0=16, count=(1, 1, 1), spad=0, strides=(0, 0, 0), enable=1, slot=0):
        def apply(words):
            index = 16 + 12 * slot
            words[index] = enable
            words[index + 1] = 0x1000
            words[index + 3] = spad
            words[index + 4] = size0 | count[0] << 16
            words[index + 5] = count[1] | count[2] << 16
            for dim in range(3):
                words[index + 9 + dim] = strides[dim]
        return apply

    case("xfer size 0", 12, xfer(size0=0))
    case("xfer count3 0", 12, xfer(count=(1, 1, 0), slot=2))
    case("xfer last byte 524287", 0, xfer(size0=16, count=(2, 1, 1), spad=524288 - 48, strides=(32, 0, 0)))
    case("xfer last byte 524288", 13, xfer(size0=16, count=(2, 1, 1), spad=524288 - 47, strides=(32, 0, 0)))
    case("reserved before xfer", 1, lambda w: (xfer(size0=0)(w), poke(11, 1)(w)))
    return cases


def main():
    rng = np.random.default_rng(20240611)
    lib = load_model()
    results = Results()

    # random layers of every type and precision pairing
    shapes = [
        dict(in_h=5, in_w=6, in_c=16, out_c=8, kernel_h=3, kernel_w=3, pad_top=1, pad_bottom=1, pad_left=1, pad_right=1),
        dict(in_h=7, in_w=5, in_c=19, out_c=5, kernel_h=2, kernel_w=3, stride=2, pad_top=1, pad_left=2),
        dict(in_h=9, in_w=9, in_c=3, out_c=17, kernel_h=7, kernel_w=5, pad_top=3, pad_bottom=3, pad_left=2,
             pad_right=2),
        dict(in_h=4, in_w=4, in_c=40, out_c=33, kernel_h=1, kernel_w=1),
    ]
    for act_prec in range(3):
        for wgt_prec in range(3):
            for number, shape in enumerate(shapes):
                out_prec = (act_prec + wgt_prec + number) % 3
                layer = Layer(type=CONV, act_prec=act_prec, wgt_prec=wgt_prec, out_prec=out_prec, **shape)
                run_layer(lib, results, f"conv a{BITS[act_prec]} w{BITS[wgt_prec]} o{BITS[out_prec]} shape{number}",
                          layer, rng)
            layer = Layer(type=DEPTHWISE, act_prec=act_prec, wgt_prec=wgt_prec, out_prec=1, in_h=6, in_w=7,
                          in_c=21, out_c=21, kernel_h=3, kernel_w=3, stride=2, pad_top=1, pad_left=1, pad_right=1)
            run_layer(lib, results, f"depthwise a{BITS[act_prec]} w{BITS[wgt_prec]}", layer, rng)
            layer = Layer(type=MATMUL, act_prec=act_prec, wgt_prec=wgt_prec, out_prec=2, in_h=3, in_w=5,
                          in_c=37, out_c=11)
            run_layer(lib, results, f"matmul a{BITS[act_prec]} w{BITS[wgt_prec]}", layer, rng)
            layer = Layer(type=ADD, act_prec=act_prec, wgt_prec=wgt_prec, out_prec=wgt_prec, in_h=3, in_w=4,
                          in_c=35, out_c=35, bias=1)
            run_layer(lib, results, f"add a{BITS[act_prec]} w{BITS[wgt_prec]}", layer, rng)

    # post-processing options
    options = [
        dict(bias=1), dict(relu=1), dict(bias=1, relu=1, table=1), dict(table=1),
        dict(pool_mode=1, pool_size=2, pool_stride=2), dict(pool_mode=2, pool_size=3, pool_stride=1),
        dict(pool_mode=2, pool_size=2, pool_stride=1, relu=1), dict(pool_mode=1, pool_size=3, pool_stride=2, bias=1),
    ]
    for number, option in enumerate(options):
        for out_prec in range(3):
            layer = Layer(type=CONV, act_prec=1, wgt_prec=1, out_prec=out_prec, in_h=7, in_w=6, in_c=16, out_c=18,
                          kernel_h=3, kernel_w=3, pad_top=1, pad_bottom=1, pad_left=1, pad_right=1, **option)
            run_layer(lib, results, f"post{number} o{BITS[out_prec]}", layer, rng)
    layer = Layer(type=CONV, act_prec=1, wgt_prec=1, out_prec=1, in_h=4, in_w=4, in_c=16, out_c=16, bias=1, relu=1)
    run_layer(lib, results, "post random quant", layer, rng, quant_style="wide")
    layer = Layer(type=CONV, act_prec=0, wgt_prec=0, out_prec=2, in_h=8, in_w=8, in_c=1, out_c=4, table=1)
    run_layer(lib, results, "post table breakpoints", layer, rng, quant_style="unit")

    # pooling: every mode, size and stride in every output precision, on odd shapes that span several tiles
    for out_prec in range(3):
        for mode in (1, 2):
            for size in (2, 3):
                for stride in (1, 2):
                    layer = Layer(type=CONV, act_prec=1, wgt_prec=(out_prec + mode) % 3, out_prec=out_prec, in_h=23,
                                  in_w=20, in_c=20, out_c=37, kernel_h=3, kernel_w=2, pad_top=1, pad_bottom=1,
                                  pad_left=1, pool_mode=mode, pool_size=size, pool_stride=stride,
                                  relu=int(stride == 2 and size == 3), bias=int(size == 2))
                    run_layer(lib, results, f"pool mode{mode} p{size} s{stride} o{BITS[out_prec]}", layer, rng)
    pooled_types = [
        ("depthwise", dict(type=DEPTHWISE, in_h=9, in_w=11, in_c=40, out_c=40, kernel_h=3, kernel_w=3, stride=2,
                           pad_top=1, pad_left=1, pad_right=1, pool_mode=2, pool_size=2, pool_stride=1)),
        ("matmul", dict(type=MATMUL, in_h=7, in_w=9, in_c=33, out_c=19, pool_mode=1, pool_size=3, pool_stride=2)),
        ("table", dict(type=CONV, in_h=6, in_w=8, in_c=16, out_c=18, kernel_h=3, kernel_w=3, pad_top=1,
                       pad_bottom=1, pad_left=1, pad_right=1, table=1, pool_mode=2, pool_size=3, pool_stride=1)),
    ]
    for name, fields in pooled_types:
        for out_prec in range(3):
            layer = Layer(act_prec=out_prec, wgt_prec=1, out_prec=out_prec, **fields)
            run_layer(lib, results, f"pool {name} o{BITS[out_prec]}", layer, rng)
    # Unit requantization of small operands gives many average windows whose sum is a tie, of either sign.
    for out_prec in range(3):
        layer = Layer(type=CONV, act_prec=0, wgt_prec=0, out_prec=out_prec, in_h=9, in_w=7, in_c=2, out_c=3,
                      pool_mode=2, pool_size=2, pool_stride=1)
        run_layer(lib, results, f"pool average ties o{BITS[out_prec]}", layer, rng, "small", "small", "unit")

    # corner values
    corners = [
        ("int16 min x min", 2, "min", "min"), ("int16 max x max", 2, "max", "max"),
        ("int16 min x max", 2, "min", "max"), ("int16 extreme", 2, "extreme", "extreme"),
        ("int8 min x min", 1, "min", "min"), ("int4 min x min", 0, "min", "min"),
        ("int8 zero tile", 1, "zero", "random"), ("int16 zero weights", 2, "random", "zero"),
    ]
    for name, prec, act_style, wgt_style in corners:
        layer = Layer(type=CONV, act_prec=prec, wgt_prec=prec, out_prec=2, in_h=4, in_w=4, in_c=64, out_c=8,
                      kernel_h=3, kernel_w=3, pad_top=1, pad_bottom=1, pad_left=1, pad_right=1)
        run_layer(lib, results, f"corner {name}", layer, rng, act_style, wgt_style, "wide")
    layer = Layer(type=ADD, act_prec=2, wgt_prec=2, out_prec=2, in_h=2, in_w=2, in_c=16, out_c=16)
    run_layer(lib, results, "corner add int16 min", layer, rng, "min", "min")

    check_speculation(lib, results, rng)

    # descriptor validation
    for name, expected, layer, patch in validation_cases():
        words = layer.words()
        if patch:
            patch(words)
        sub_code = lib.jnp_desc_check(words.ctypes.data)
        results.record(f"validate {name}", sub_code == expected, f"sub-code {sub_code}, expected {expected}")

    print(f"onnxruntime compared {results.ort_runs} layers and skipped {results.ort_skips} with INT16 operands")
    print(f"{results.passed} passed, {results.failed} failed")
    return 1 if results.failed else 0


if __name__ == "__main__":
    sys.exit(main())
