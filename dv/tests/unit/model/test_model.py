import math
import sys
from fractions import Fraction
from pathlib import Path

import ml_dtypes
import numpy as np
import pytest

DV = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV / "tests" / "top"))

import mxu_arith as arith  # noqa: E402
import mxu_model as mm  # noqa: E402
import mxu_streams as streams  # noqa: E402

ROWS = 8


@pytest.fixture(autouse=True)
def streams_of_model_size(monkeypatch):
    # mxu_streams takes its block size from MXU_TOP_ROWS, which names the size of a top-level build
    monkeypatch.setattr(streams, "ROWS", ROWS)


def spad_words(model, addr, count, width):
    raw = model.spad[addr:addr + count * width]
    return raw.view({1: np.uint8, 2: np.uint16, 4: np.uint32}[width]).astype(np.int64)


def bf16_operand(bits):
    """BF16 bits as an Exp8 operand, written from the format definitions."""
    bits = np.asarray(bits, dtype=np.int64)
    exp = (bits >> 7) & 0xFF
    return np.where(exp == 0, 0, arith.make_operand(bits >> 15, (bits & 0x7F) << 3, exp))


def fp16_operand(bits):
    bits = np.asarray(bits, dtype=np.int64)
    exp = (bits >> 10) & 0x1F
    return np.where(exp == 0, 0, arith.make_operand(bits >> 15, bits & 0x3FF, exp))


# command layouts

def test_layouts_are_eight_words():
    for struct in ("dma_cmd_t", "unpack_cmd_t", "math_cmd_t", "pack_cmd_t"):
        assert mm.PKG.widths[struct] == 256
    assert mm.PKG.widths["cmd_head_t"] == 32
    assert mm.HEAD_LAYOUT["opcode"] == (0, 4)
    assert mm.HEAD_LAYOUT["tag"] == (16, 8)


def test_encode_decode_round_trip():
    rng = np.random.default_rng(5)
    for opcode, layout in mm.COMMAND_LAYOUTS.items():
        for _ in range(20):
            values = {name: int(rng.integers(0, 1 << min(width, 62))) for name, (_, width) in layout.items()
                      if name != "opcode"}
            command = mm.encode(opcode, **values)
            again = mm.from_words(command.words)
            assert again.opcode == opcode
            for name, value in values.items():
                assert getattr(again, name) == value, name
    with pytest.raises(ValueError):
        mm.dma(rows=1 << 16)
    with pytest.raises(KeyError):
        mm.dma(k_steps=1)


# unpack conversions

def test_bf16_and_fp16_inputs():
    codes = np.arange(1 << 16)
    operand, special, _, _ = mm.convert_input(codes, mm.IN_BF16)
    value = codes.astype(np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)
    exp = (codes >> 7) & 0xFF
    ordinary = (exp != 0) & (exp != 255)
    assert np.array_equal(arith.operand_value(operand, arith.OPND_EXP8)[ordinary], value[ordinary])
    assert np.all(operand[exp == 0] == 0)
    assert np.array_equal(special, exp == 255)
    assert np.array_equal(operand, bf16_operand(codes))

    operand, special, _, _ = mm.convert_input(codes, mm.IN_FP16)
    value = codes.astype(np.uint16).view(np.float16).astype(np.float64)
    exp = (codes >> 10) & 0x1F
    ordinary = (exp != 0) & (exp != 31)
    assert np.array_equal(arith.operand_value(operand, arith.OPND_FP16)[ordinary], value[ordinary])
    assert np.all(operand[exp == 0] == 0)
    assert np.array_equal(special, exp == 31)
    assert np.array_equal((operand >> 8) & 0x3FF, np.where(exp == 0, 0, codes & 0x3FF))


def test_fp32_input_rounds_to_tf32():
    rng = np.random.default_rng(7)
    bits = rng.integers(0, 1 << 32, 20000, dtype=np.int64)
    ties = (bits & ~0x1FFF) | 0x1000
    edges = np.array([0x7F7FFFFF, 0x7F7FF000, 0x7F7FE000 | 0x1000, 0x3F800FFF, 0x3F801000, 0x3F803000,
                      0x7F800000, 0x7FFFFFFF, 0x00000001, 0x80000000, 0x00800000, 0x007FFFFF, 0x807FF000],
                     dtype=np.int64)
    bits = np.concatenate([bits, ties, edges])
    operand, special, _, _ = mm.convert_input(bits, mm.IN_FP32)
    exp = (bits >> 23) & 0xFF
    ordinary = (exp != 0) & (exp != 255)
    value = bits.astype(np.uint32).view(np.float32).astype(np.float64)
    # nearest even on a grid of 10 fractional bits, from the real value
    scale = np.ldexp(1.0, (np.floor(np.log2(np.abs(np.where(ordinary, value, 1.0))))).astype(np.int32) - 10)
    expected = np.round(value / scale) * scale
    got = arith.operand_value(operand, arith.OPND_EXP8)
    assert np.array_equal(got[ordinary], expected[ordinary])
    assert np.all(operand[exp == 0] == 0)
    assert np.array_equal(special, exp == 255)
    # exponent 255 keeps it, mantissa truncated
    top = exp == 255
    assert np.all((operand[top] & 0xFF) == 255)
    assert np.array_equal((operand[top] >> 8) & 0x3FF, (bits[top] >> 13) & 0x3FF)
    # exponent 254 rounding up becomes exponent 255, mantissa 0
    carry = mm.convert_input(np.array([0x7F7FF000 | 0x1000]), mm.IN_FP32)[0][0]
    assert carry == arith.make_operand(0, 0, 255)


@pytest.mark.parametrize("in_fmt,dtype", [(mm.IN_E4M3, ml_dtypes.float8_e4m3fn),
                                          (mm.IN_E5M2, ml_dtypes.float8_e5m2)])
def test_fp8_inputs_with_scale(in_fmt, dtype):
    codes = np.repeat(np.arange(256), 7)
    scales = np.tile(np.array([0, 1, 20, 127, 200, 250, 254]), 256)
    operand, special, saturate, flush = mm.convert_input(codes, in_fmt, scales)
    value = codes.astype(np.uint8).view(dtype).astype(np.float64)
    finite = np.isfinite(value)
    scaled = value * np.exp2(scales.astype(np.float64) - 127)
    with np.errstate(divide="ignore"):
        exponent = np.floor(np.log2(np.abs(np.where(value == 0, 1, scaled)))) + 127
    normal = finite & (value != 0) & (exponent >= 1) & (exponent <= 255)
    assert np.array_equal(arith.operand_value(operand, arith.OPND_EXP8)[normal], scaled[normal])
    assert np.array_equal(saturate, finite & (value != 0) & (exponent > 255))
    assert np.array_equal(flush, finite & (value != 0) & (exponent < 1))
    assert np.all(operand[flush | (value == 0)] == 0)
    assert np.all(operand[saturate] & 0x3FFFF == arith.make_operand(0, 0x3FF, 255))
    assert np.array_equal(special, ~finite)
    nan = np.isnan(value)
    assert np.all(operand[nan] & 0x3FFFF == arith.make_operand(0, 0x3FF, 255))
    assert np.array_equal(operand[nan] >> 18, codes[nan] >> 7)
    if in_fmt == mm.IN_E5M2:
        inf = np.isinf(value)
        assert np.array_equal(operand[inf], arith.make_operand(codes[inf] >> 7, 0, 255))
    # scale byte 0xff is NaN for every element
    operand, special, _, _ = mm.convert_input(np.arange(256), in_fmt, np.full(256, 0xFF))
    assert np.all(special)
    assert np.all(operand & 0x3FFFF == arith.make_operand(0, 0x3FF, 255))


def test_int8_input():
    operand, special, _, _ = mm.convert_input(np.arange(256), mm.IN_INT8)
    assert np.array_equal(operand, np.arange(256))
    assert not special.any()


# pack conversions

def random_fp32_slots(rng, count):
    bits = rng.integers(0, 1 << 32, count, dtype=np.int64)
    near = (rng.integers(0, 2, count) << 31) | (rng.integers(100, 160, count) << 23) | rng.integers(0, 1 << 23, count)
    specials = np.array([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x477FE000, 0x477FF000,
                         0x43E00000, 0x43E80000, 0x47600000, 0x47700000, 0x00000001], dtype=np.int64)
    return np.concatenate([bits, near, specials])


def test_pack_fp32_slot_to_bf16_and_fp16():
    rng = np.random.default_rng(11)
    slots = random_fp32_slots(rng, 30000)
    out, sat = mm.convert_output(slots, mm.ACC_FP32, mm.OUT_BF16)
    assert not sat.any()
    nan = ((slots >> 23) & 0xFF == 255) & (slots & 0x7FFFFF != 0)
    # nearest even on the top half, written from the format definition
    expected = ((slots + 0x7FFF + ((slots >> 16) & 1)) >> 16) & 0xFFFF
    assert np.array_equal(out[~nan], expected[~nan])
    assert np.array_equal(out, slots.astype(np.uint32).view(np.float32).astype(ml_dtypes.bfloat16)
                          .view(np.uint16).astype(np.int64))
    out, _ = mm.convert_output(slots, mm.ACC_FP32, mm.OUT_FP16)
    value = slots.astype(np.uint32).view(np.float32).astype(np.float64)
    finite = np.isfinite(value) & (np.abs(value) < 65520)
    back = out.astype(np.uint16).view(np.float16).astype(np.float64)
    assert np.all(np.abs(back[finite] - value[finite]) <= np.maximum(np.abs(value[finite]) * 2.0**-11, 2.0**-25))
    assert np.all(np.isinf(back[~finite & ~np.isnan(value)]))


@pytest.mark.parametrize("out_fmt,dtype,largest", [(mm.OUT_E4M3, ml_dtypes.float8_e4m3fn, 448.0),
                                                   (mm.OUT_E5M2, ml_dtypes.float8_e5m2, 57344.0)])
def test_pack_fp8_saturates(out_fmt, dtype, largest):
    rng = np.random.default_rng(13)
    slots = random_fp32_slots(rng, 20000)
    out, sat = mm.convert_output(slots, mm.ACC_FP32, out_fmt)
    value = slots.astype(np.uint32).view(np.float32).astype(np.float64)
    nan = np.isnan(value)
    big = ~nan & (np.abs(value) > largest)
    assert np.array_equal(sat, big)
    decoded = out.astype(np.uint8).view(dtype).astype(np.float64)
    assert np.array_equal(decoded[big], np.copysign(largest, value[big]))
    assert np.all(np.isnan(decoded[nan]))
    assert np.array_equal(out[nan] >> 7, (slots[nan] >> 31) & 1)
    assert np.all(out[nan] & 0x7F == (0x7F if out_fmt == mm.OUT_E4M3 else 0x7E))
    fine = ~nan & ~big
    # nearest representable, ties to even: compare against both neighbours on the fp8 grid
    grid = np.arange(256).astype(np.uint8).view(dtype).astype(np.float64)
    grid_codes = np.arange(256)
    usable = np.isfinite(grid)
    grid, grid_codes = grid[usable], grid_codes[usable]
    for v, code in zip(value[fine][:3000], out[fine][:3000]):
        distance = np.abs(grid - v)
        best = distance.min()
        candidates = grid_codes[distance == best]
        got = np.uint8(code).view(dtype).astype(np.float64)
        assert abs(got - v) == best
        if len(candidates) > 1 and best > 0:
            assert code & 1 == 0 or all(c & 1 for c in candidates)


def test_pack_16_bit_slots_widen():
    codes = np.arange(1 << 16, dtype=np.int64)
    slots = codes << 16
    out, _ = mm.convert_output(slots, mm.ACC_BF16, mm.OUT_FP32)
    assert np.array_equal(out, slots)
    out, _ = mm.convert_output(slots, mm.ACC_BF16, mm.OUT_BF16)
    assert np.array_equal(out, codes)
    out, _ = mm.convert_output(slots, mm.ACC_FP16, mm.OUT_FP16)
    assert np.array_equal(out, codes)
    out, _ = mm.convert_output(slots, mm.ACC_FP16, mm.OUT_FP32)
    value = out.astype(np.uint32).view(np.float32).astype(np.float64)
    assert np.array_equal(value, arith.slot_value(slots, arith.ACC_FP16))
    exp = (codes >> 10) & 0x1F
    assert np.all(out[exp == 0] == 0)
    assert np.array_equal(value[exp == 31], np.ldexp(1 + (codes[exp == 31] & 0x3FF) / 1024.0, 16)
                          * np.where(codes[exp == 31] >> 15 == 1, -1, 1))
    ordinary = (exp > 0) & (exp < 31)
    assert np.array_equal(value[ordinary], codes[ordinary].astype(np.uint16).view(np.float16).astype(np.float64))
    out, _ = mm.convert_output(slots, mm.ACC_FP16, mm.OUT_BF16)
    assert np.array_equal(out, value.astype(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16))


def test_pack_int32_outputs():
    rng = np.random.default_rng(17)
    slots = rng.integers(0, 1 << 32, 4000, dtype=np.int64)
    slots[:6] = [0, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x01000001, 0x00FFFFFF]
    out, _ = mm.convert_output(slots, mm.ACC_INT32, mm.OUT_INT32)
    assert np.array_equal(out, slots)
    out, _ = mm.convert_output(slots, mm.ACC_INT32, mm.OUT_FP32)
    signed = arith.int32_value(slots)
    assert np.array_equal(out.astype(np.uint32).view(np.float32), signed.astype(np.float32))
    scales = rng.integers(0, 1 << 22, slots.shape, dtype=np.int64)
    scales[:20] = np.arange(20) << 16 | 0x7FFF
    out, sat = mm.convert_output(slots, mm.ACC_INT32, mm.OUT_INT8, scales=scales)
    for x, scale, code, flag in zip(signed, scales, out, sat):
        multiplier = int(scale & 0xFFFF) - (0x10000 if scale & 0x8000 else 0)
        shift = int(scale >> 16) & 0x3F
        product = int(x) * multiplier
        y = product if shift == 0 else math.floor(Fraction(product, 1 << shift) + Fraction(1, 2))
        clamped = min(127, max(-128, y))
        assert code == clamped & 0xFF
        assert flag == (clamped != y)


def test_relu_clears_negative_slots():
    slots = np.array([0x3F800000, 0xBF800000, 0x80000000, 0xFFFFFFFF, 0x7FFFFFFF])
    out, _ = mm.convert_output(slots, mm.ACC_FP32, mm.OUT_FP32, relu=True)
    assert list(out) == [0x3F800000, 0, 0, 0, 0x7FFFFFFF]
    out, _ = mm.convert_output(slots, mm.ACC_INT32, mm.OUT_INT32, relu=True)
    assert list(out) == [0x3F800000, 0, 0, 0, 0x7FFFFFFF]


# streams through the model

def gemm_model(gemm, a_bits, b_bits, sem_base=0):
    model = mm.MxuModel(rows=ROWS)
    model.write_spad(gemm.a_addr, gemm.a_image(a_bits))
    model.write_spad(gemm.b_addr, gemm.b_image(b_bits))
    for command in streams.gemm_stream(gemm, math_post=sem_base, pack_wait=sem_base):
        assert model.push(command) == mm.REFUSE_NONE
    model.run()
    return model


def blockwise_gemm(gemm, a_bits, b_bits):
    """The reference arithmetic applied block by block in K step, then pass order."""
    convert = bf16_operand if gemm.in_fmt == mm.IN_BF16 else fp16_operand
    a = convert(a_bits)
    b = convert(b_bits)
    result = np.zeros((gemm.m, gemm.n), dtype=np.int64)
    for mi in range(gemm.m_blocks):
        for ni in range(gemm.n_tiles):
            slots = np.zeros((ROWS, 16), dtype=np.int64)
            for step in range(gemm.k_steps):
                a_tile = a[16 * step:16 * step + 16, 16 * ni:16 * ni + 16]
                b_block = b[ROWS * mi:ROWS * mi + ROWS, 16 * step:16 * step + 16]
                for phase in range(gemm.passes):
                    slots = arith.apply_instruction(arith.MATMUL, gemm.opnd_fmt, gemm.acc_fmt, phase,
                                                    step == 0 and phase == 0, a_tile, b_block, None,
                                                    slots).slots
            result[ROWS * mi:ROWS * mi + ROWS, 16 * ni:16 * ni + 16] = slots
    return result


@pytest.mark.parametrize("seed", range(6))
def test_gemm_equals_blockwise_arithmetic(seed):
    rng = np.random.default_rng(100 + seed)
    in_fmt = (mm.IN_BF16, mm.IN_FP16)[seed % 2]
    m, n, k = ROWS * int(rng.integers(1, 9)), 16 * int(rng.integers(1, 5)), 16 * int(rng.integers(1, 6))
    gemm = streams.Gemm(m, n, k, in_fmt=in_fmt, passes=int(rng.integers(1, 5)), transpose=bool(seed & 2),
                        a_addr=0x1000, b_addr=0x20010, c_addr=0x40000,
                        a_stride=streams.align(2 * (k if seed & 2 else n)) + 16 * int(rng.integers(0, 3)),
                        half=seed % 2, acc_base=int(rng.integers(0, 32)))
    a_bits = streams.float_bits(rng, (k, n), in_fmt, spread=10)
    b_bits = streams.float_bits(rng, (m, k), in_fmt, spread=10)
    model = gemm_model(gemm, a_bits, b_bits)
    expected = blockwise_gemm(gemm, a_bits, b_bits)
    got = np.stack([spad_words(model, gemm.c_addr + r * gemm.c_stride, n, 4) for r in range(m)])
    assert np.array_equal(got, expected)
    assert model.status.issued == gemm.m_blocks * gemm.n_tiles * gemm.k_steps * gemm.passes
    # sanity against float64 for the full-precision pass count
    if gemm.passes == 4:
        value = arith.slot_value(expected, arith.ACC_FP32)
        reference = (arith.operand_value((bf16_operand if in_fmt == mm.IN_BF16 else fp16_operand)(b_bits),
                                         gemm.opnd_fmt)
                     @ arith.operand_value((bf16_operand if in_fmt == mm.IN_BF16 else fp16_operand)(a_bits),
                                           gemm.opnd_fmt))
        assert np.allclose(value, reference, rtol=1e-2, atol=np.abs(reference).max() * 1e-2)


def test_transpose_matches_plain_layout():
    rng = np.random.default_rng(21)
    a_bits = streams.float_bits(rng, (48, 32), mm.IN_BF16)
    b_bits = streams.float_bits(rng, (16, 48), mm.IN_BF16)
    results = []
    for transpose in (False, True):
        gemm = streams.Gemm(16, 32, 48, transpose=transpose, a_addr=0, b_addr=0x8000, c_addr=0x10000)
        model = gemm_model(gemm, a_bits, b_bits)
        results.append(model.spad[0x10000:0x10000 + 16 * gemm.c_stride].copy())
    assert np.array_equal(results[0], results[1])


def test_elementwise_addressing():
    rng = np.random.default_rng(23)
    a_bits = streams.float_bits(rng, (64, 16), mm.IN_BF16)
    b_bits = streams.float_bits(rng, (64, 16), mm.IN_BF16)
    model = mm.MxuModel(rows=ROWS)
    model.write_spad(0, streams.matrix_image(a_bits, 2, 32))
    model.write_spad(0x4000, streams.matrix_image(b_bits, 2, 32))
    model.push(mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0, row_stride=32,
                         slot_stride=16 * 32, count=4, k_steps=1))
    model.push(mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x4000, row_stride=32,
                         slot_stride=ROWS * 32, count=8, k_steps=1))
    for op in (mm.ELWMUL, mm.ELWADD, mm.ELWSUB):
        last = op == mm.ELWSUB
        model.push(mm.math(op=op, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=int(last),
                           passes=1, m_count=5, n_count=1, k_steps=1, half=1, acc_base=4 * op, m_stride=3,
                           b_base=2, b_stride=3, a_base=1, a_stride=5))
    model.run()
    a = bf16_operand(a_bits)
    b = bf16_operand(b_bits)
    for op in (mm.ELWMUL, mm.ELWADD, mm.ELWSUB):
        for m in range(5):
            sub = (1 + 5 * m) % 8
            b_slot = (2 + 3 * m) % 8
            expected = arith.apply_instruction(op, arith.OPND_EXP8, arith.ACC_FP32, 0, True, None,
                                               b[ROWS * b_slot:ROWS * b_slot + ROWS],
                                               a[ROWS * sub:ROWS * sub + ROWS], np.zeros((ROWS, 16))).slots
            assert np.array_equal(model.acc[1, (4 * op + 3 * m) % 32], expected)


def test_dma_strided_round_trip_and_errors():
    model = mm.MxuModel(rows=ROWS, axi_size=1 << 20)
    rng = np.random.default_rng(29)
    model.write_axi(0, rng.integers(0, 256, 1 << 20, dtype=np.uint8).tobytes())
    source = model.axi.copy()
    model.push(mm.dma(dir_store=0, axi_addr=0x1010, spad_addr=0x200, row_bytes=0x230, rows=3,
                      axi_stride=0x1000, spad_stride=0x400, tag=9))
    model.push(mm.dma(dir_store=1, axi_addr=0x80030, spad_addr=0x200, row_bytes=0x230, rows=3,
                      axi_stride=0x300, spad_stride=0x400, tag=10))
    model.run()
    for r in range(3):
        assert np.array_equal(model.spad[0x200 + 0x400 * r:0x430 + 0x400 * r],
                              source[0x1010 + 0x1000 * r:0x1240 + 0x1000 * r])
        assert np.array_equal(model.axi[0x80030 + 0x300 * r:0x80260 + 0x300 * r],
                              source[0x1010 + 0x1000 * r:0x1240 + 0x1000 * r])
    assert model.status.dma_bytes == 2 * 3 * 0x230
    assert not model.status.dma_error

    # bursts: 16 beats from the aligned start, cut at 4 KiB
    assert model._bursts(0xFF0, 0x40) == [(0xFF0, 0x1000), (0x1000, 0x1030)]
    assert model._bursts(0x10, 0x400) == [(0x10, 0x200), (0x200, 0x400), (0x400, 0x410)]

    model.add_axi_error(0x3100, 0x3120, mm.RESP_DECERR)
    model.add_axi_error(0x90000, 0x90020, mm.RESP_SLVERR)
    model.push(mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x8000, row_bytes=0x200, rows=4,
                      axi_stride=0x1000, spad_stride=0x200, tag=11, post_en=1, post_sem=3))
    model.push(mm.dma(dir_store=1, axi_addr=0x8FF00, spad_addr=0x200, row_bytes=0x200, rows=1,
                      axi_stride=0, spad_stride=0, tag=12))
    model.run()
    assert model.status.dma_errors == [mm.DmaError(11, mm.RESP_DECERR, 0x3000), mm.DmaError(12, mm.RESP_SLVERR,
                                                                                            0x90000)]
    assert not model.spad_defined[0x8000:0x8800].any()
    assert model.sem_value[3] == 1
    assert np.array_equal(model.axi[0x90000:0x90020], source[0x90000:0x90020])
    assert np.array_equal(model.axi[0x8FF00:0x90000], model.spad[0x200:0x300])


def test_unpack_order_a_before_b_completes():
    rng = np.random.default_rng(31)
    gemm = streams.Gemm(16, 32, 64, a_addr=0, b_addr=0x8000, c_addr=0x10000)
    first = streams.Gemm(16, 32, 64, a_addr=0x20000, b_addr=0x28000, c_addr=0x30000, half=1)
    model = mm.MxuModel(rows=ROWS)
    for g in (gemm, first):
        model.write_spad(g.a_addr, g.a_image(streams.float_bits(rng, (64, 32), mm.IN_BF16)))
        model.write_spad(g.b_addr, g.b_image(streams.float_bits(rng, (16, 64), mm.IN_BF16)))
    for command in (first.unpack_a(), gemm.unpack_a(), first.unpack_b(), gemm.unpack_b(), first.math(),
                    gemm.math(post_en=1, post_sem=0), first.pack(wait_en=1, wait_sem=0), gemm.pack()):
        model.push(command)
    model.run()
    assert model.status.issued == 2 * 2 * 4 * 2


def test_unsatisfied_wait_is_a_hang():
    model = mm.MxuModel(rows=ROWS)
    model.push(mm.pack(wait_en=1, wait_sem=5, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1))
    with pytest.raises(mm.ModelHang):
        model.run()
    model = mm.MxuModel(rows=ROWS)
    model.push(mm.math(op=mm.MATMUL, passes=1, m_count=1, n_count=1, k_steps=1))
    with pytest.raises(mm.ModelHang):
        model.run()


def test_engine_order_exposes_a_race():
    rng = np.random.default_rng(37)
    gemm = streams.Gemm(8, 16, 16, a_addr=0, b_addr=0x1000, c_addr=0x2000)
    a_bits = streams.float_bits(rng, (16, 16), mm.IN_BF16)
    b_bits = streams.float_bits(rng, (8, 16), mm.IN_BF16)
    images = {}
    for synchronized in (True, False):
        for order in (range(5), range(4, -1, -1)):
            model = mm.MxuModel(rows=ROWS)
            model.write_spad(gemm.a_addr, gemm.a_image(a_bits))
            model.write_spad(gemm.b_addr, gemm.b_image(b_bits))
            if synchronized:
                stream = streams.gemm_stream(gemm, math_post=1, pack_wait=1)
            else:
                stream = streams.gemm_stream(gemm)
            for command in stream:
                model.push(command)
            model.run(order=order)
            images[synchronized, order.start] = (model.spad.copy(), model.spad_defined.copy())
    assert np.array_equal(images[True, 0][0], images[True, 4][0])
    assert not np.array_equal(images[False, 0][1], images[False, 4][1])


def test_semaphore_post_waits_for_room():
    def stream(model, packs):
        for tag in range(2):
            model.push(mm.dma(dir_store=0, axi_addr=0, spad_addr=0, row_bytes=16, rows=1, tag=tag, post_en=1,
                              post_sem=2))
        for tag in range(packs):
            model.push(mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, tag=5 + tag,
                               wait_en=1, wait_sem=2))

    model = mm.MxuModel(rows=ROWS)
    assert model.sem_write(2, 1, 1)
    assert not model.sem_write(2, 3, 2)
    stream(model, 1)
    with pytest.raises(mm.ModelHang):
        model.run()
    model = mm.MxuModel(rows=ROWS)
    model.sem_write(2, 1, 1)
    stream(model, 2)
    model.run()
    assert model.sem_value[2] == 1
    assert model.status.last_tag[mm.ENG_DMA] == 1
    assert model.status.last_tag[mm.ENG_PACK] == 6


@pytest.mark.parametrize("command,reason", [
    (mm.encode(0), mm.REFUSE_OPCODE),
    (mm.encode(9), mm.REFUSE_OPCODE),
    (mm.dma(rows=0, row_bytes=16), mm.REFUSE_COUNT),
    (mm.dma(rows=1, row_bytes=24), mm.REFUSE_ALIGN),
    (mm.dma(rows=1, row_bytes=16, axi_addr=8), mm.REFUSE_ALIGN),
    (mm.unpack(in_fmt=6, count=1, k_steps=1), mm.REFUSE_FORMAT),
    (mm.unpack(unit_b=1, transpose=1, count=1, k_steps=1), mm.REFUSE_FORMAT),
    (mm.unpack(count=2, first_slot=3, k_steps=1), mm.REFUSE_COUNT),
    (mm.unpack(unit_b=1, count=8, first_slot=0, k_steps=1), mm.REFUSE_NONE),
    (mm.unpack(count=1, k_steps=0), mm.REFUSE_COUNT),
    (mm.unpack(count=1, k_steps=1, row_stride=40), mm.REFUSE_ALIGN),
    (mm.math(opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_BF16, passes=1, m_count=1, n_count=1, k_steps=1),
     mm.REFUSE_FORMAT),
    (mm.math(passes=5, m_count=1, n_count=1, k_steps=1), mm.REFUSE_COUNT),
    (mm.math(op=mm.ELWADD, passes=2, m_count=1, n_count=1, k_steps=1), mm.REFUSE_COUNT),
    (mm.math(op=mm.ELWMUL, passes=4, m_count=1, n_count=2, k_steps=1), mm.REFUSE_COUNT),
    (mm.math(op=mm.ELWMUL, passes=4, m_count=1, n_count=1, k_steps=1, a_base=7), mm.REFUSE_NONE),
    (mm.math(op=mm.ELWMUL, passes=4, m_count=1, n_count=1, k_steps=1, a_base=8), mm.REFUSE_COUNT),
    (mm.math(passes=1, m_count=1, n_count=1, k_steps=1, a_base=4), mm.REFUSE_COUNT),
    (mm.math(passes=1, m_count=9, n_count=1, k_steps=1), mm.REFUSE_COUNT),
    (mm.math(acc_fmt=mm.ACC_BF16, passes=1, m_count=1, n_count=1, k_steps=1, stochastic=1), mm.REFUSE_NONE),
    (mm.math(opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_FP16, passes=1, m_count=1, n_count=1, k_steps=1, stochastic=1,
             reseed=1, seed=5), mm.REFUSE_NONE),
    (mm.math(acc_fmt=mm.ACC_FP32, passes=1, m_count=1, n_count=1, k_steps=1, stochastic=1), mm.REFUSE_FORMAT),
    (mm.math(opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, passes=1, m_count=1, n_count=1, k_steps=1, stochastic=1),
     mm.REFUSE_FORMAT),
    (mm.math(acc_fmt=mm.ACC_FP32, passes=1, m_count=1, n_count=1, k_steps=1, reseed=1, seed=5), mm.REFUSE_NONE),
    (mm.math(acc_fmt=mm.ACC_FP32, passes=5, m_count=1, n_count=1, k_steps=1, stochastic=1), mm.REFUSE_FORMAT),
    (mm.math(acc_fmt=mm.ACC_BF16, passes=5, m_count=1, n_count=1, k_steps=1, stochastic=1), mm.REFUSE_COUNT),
    (mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_BF16, m_count=1, n_count=1), mm.REFUSE_FORMAT),
    (mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, m_count=1, n_count=5), mm.REFUSE_COUNT),
    (mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=7, m_count=1, n_count=1), mm.REFUSE_FORMAT),
    (mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, stochastic=1), mm.REFUSE_NONE),
    (mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, stochastic=1), mm.REFUSE_NONE),
    (mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT32, m_count=1, n_count=1, stochastic=1), mm.REFUSE_FORMAT),
    (mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, m_count=1, n_count=1, stochastic=1), mm.REFUSE_FORMAT),
    (mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, m_count=1, n_count=1, reseed=1), mm.REFUSE_NONE),
    (mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, m_count=0, n_count=1, stochastic=1), mm.REFUSE_FORMAT),
    (mm.pack(slot_fmt=mm.ACC_FP16, out_fmt=mm.OUT_E4M3, m_count=0, n_count=1, stochastic=1), mm.REFUSE_COUNT),
    (mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E5M2, m_count=33, n_count=1), mm.REFUSE_COUNT),
    (mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E5M2, m_count=32, n_count=32, row_stride=8),
     mm.REFUSE_ALIGN),
])
def test_push_validation(command, reason):
    assert mm.validate(command, ROWS) == reason


def test_fp8_scale_addressing():
    model = mm.MxuModel(rows=ROWS)
    codes = np.full((16, 16), 0x38, dtype=np.int64)
    model.write_spad(0x100, streams.matrix_image(codes, 1, 64))
    scales = np.arange(16 * 64 // 32) + 120
    model.write_spad(0x3000, bytes(int(s) for s in scales))
    model.push(mm.unpack(unit_b=0, in_fmt=mm.IN_E4M3, release_step=1, spad_addr=0x100, row_stride=64,
                         slot_stride=16, scale_addr=0x3000, count=1, k_steps=1))
    model.run()
    value = arith.operand_value(model.opnd_a[0, 0], arith.OPND_EXP8)
    expected = np.array([[2.0 ** (scales[(64 * k + j) >> 5] - 127) for j in range(16)] for k in range(16)])
    assert np.array_equal(value, expected)
