import functools
import re
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import ml_dtypes
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mxu_arith as arith  # noqa: E402

REPO = Path(__file__).resolve().parents[2]
PACKAGE = REPO / "rtl" / "pkg" / "mxu_pkg.sv"


# package layouts

def _clog2(value):
    return max(0, (int(value) - 1).bit_length())


def _evaluate(expression, params):
    expression = expression.replace("$clog2", "_clog2").replace("/", "//")
    return int(eval(expression, {"_clog2": _clog2, "__builtins__": {}}, params))


def _range_width(text, params):
    high, low = text.split(":")
    return _evaluate(high, params) - _evaluate(low, params) + 1


class Package:
    def __init__(self, path=PACKAGE):
        text = re.sub(r"//[^\n]*", "", Path(path).read_text())
        self.params = {}
        for name, expression in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
            self.params[name] = _evaluate(expression, self.params)
        self.widths = {"logic": 1}
        self.enums = {}
        self.structs = {}
        typedef = r"typedef\s+(enum\s+logic|struct\s+packed|logic)\s*(?:\[([^\]]+)\])?\s*(\{[^}]*\})?\s*(\w+)\s*;"
        for match in re.finditer(typedef, text):
            kind, dims, body, name = match.groups()
            if kind.startswith("enum"):
                self.widths[name] = _range_width(dims, self.params)
                values = {}
                for item, base, digits in re.findall(r"(\w+)\s*=\s*\d*'([dhb])([0-9a-fA-F_]+)", body):
                    values[item] = int(digits.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
                self.enums[name] = values
                self.params.update(values)
            elif kind == "logic":
                self.widths[name] = _range_width(dims, self.params)
            else:
                fields = []
                for line in body.strip("{}").split(";"):
                    line = line.strip()
                    if not line:
                        continue
                    parts = re.match(r"(\w+)(?:\s+signed)?\s*(?:\[([^\]]+)\])?\s+(\w+)$", line)
                    type_name, dim, field_name = parts.groups()
                    width = self.widths[type_name] * (_range_width(dim, self.params) if dim else 1)
                    fields.append((field_name, type_name, width))
                self.structs[name] = fields
                self.widths[name] = sum(width for _, _, width in fields)

    def layout(self, struct, prefix=""):
        """Field name -> (lsb, width), nested structs flattened, reserved fields left out."""
        result = {}
        offset = 0
        for name, type_name, width in reversed(self.structs[struct]):
            if type_name in self.structs and type_name != struct:
                for inner, (lsb, inner_width) in self.layout(type_name).items():
                    result[inner] = (offset + lsb, inner_width)
            elif not name.startswith("reserved"):
                result[name] = (offset, width)
            offset += width
        return result


PKG = Package()
P = PKG.params
ROWS_DEFAULT = 8
SPAD_BYTES = P["SPAD_BANKS"] * P["SPAD_DEPTH"] * P["GRANULE_BYTES"]
AXI_SPACE = 1 << 48
CMD_WORDS = P["CMD_WORDS"]

OPC_DMA, OPC_UNPACK, OPC_MATH, OPC_PACK = P["OPC_DMA"], P["OPC_UNPACK"], P["OPC_MATH"], P["OPC_PACK"]
ENG_DMA, ENG_UNPACK_A, ENG_UNPACK_B, ENG_MATH, ENG_PACK = range(5)
ENGINE_NAMES = ("dma", "unpack_a", "unpack_b", "math", "pack")
IN_BF16, IN_FP16, IN_FP32, IN_E4M3, IN_E5M2, IN_INT8 = (
    P["IN_BF16"], P["IN_FP16"], P["IN_FP32"], P["IN_FP8_E4M3"], P["IN_FP8_E5M2"], P["IN_INT8"])
OUT_FP32, OUT_BF16, OUT_FP16, OUT_E4M3, OUT_E5M2, OUT_INT8, OUT_INT32 = (
    P["OUT_FP32"], P["OUT_BF16"], P["OUT_FP16"], P["OUT_FP8_E4M3"], P["OUT_FP8_E5M2"], P["OUT_INT8"],
    P["OUT_INT32"])
MATMUL, ELWMUL, ELWADD, ELWSUB = P["MOP_MATMUL"], P["MOP_ELWMUL"], P["MOP_ELWADD"], P["MOP_ELWSUB"]
OPND_EXP8, OPND_FP16, OPND_INT8 = P["OPND_EXP8"], P["OPND_FP16"], P["OPND_INT8"]
ACC_FP32, ACC_BF16, ACC_FP16, ACC_INT32 = P["ACC_FP32"], P["ACC_BF16"], P["ACC_FP16"], P["ACC_INT32"]
REFUSE_NONE, REFUSE_FULL, REFUSE_OPCODE, REFUSE_FORMAT, REFUSE_COUNT, REFUSE_ALIGN, REFUSE_LIST_FULL = (
    P["REFUSE_NONE"], P["REFUSE_FULL"], P["REFUSE_OPCODE"], P["REFUSE_FORMAT"], P["REFUSE_COUNT"],
    P["REFUSE_ALIGN"], P["REFUSE_LIST_FULL"])
RESP_OKAY, RESP_SLVERR, RESP_DECERR = P["AXI_RESP_OKAY"], P["AXI_RESP_SLVERR"], P["AXI_RESP_DECERR"]

LAYOUTS = {
    OPC_DMA: ("dma_cmd_t", "dma_spec_t"),
    OPC_UNPACK: ("unpack_cmd_t", "unpack_spec_t"),
    OPC_MATH: ("math_cmd_t", "math_spec_t"),
    OPC_PACK: ("pack_cmd_t", "pack_spec_t"),
}
HEAD_LAYOUT = PKG.layout("cmd_head_t")


def _command_layout(opcode):
    if opcode not in LAYOUTS:
        return dict(HEAD_LAYOUT)
    struct, spec = LAYOUTS[opcode]
    layout = PKG.layout(struct)
    spec_lsb = layout.pop("spec")[0]
    for name, (lsb, width) in PKG.layout(spec).items():
        layout[name] = (spec_lsb + lsb, width)
    return layout


COMMAND_LAYOUTS = {opcode: _command_layout(opcode) for opcode in LAYOUTS}

# legal pack (slot_fmt, out_fmt) pairs
PACK_PAIRS = {
    ACC_FP32: (OUT_FP32, OUT_BF16, OUT_FP16, OUT_E4M3, OUT_E5M2),
    ACC_BF16: (OUT_BF16, OUT_FP32, OUT_FP16, OUT_E4M3, OUT_E5M2),
    ACC_FP16: (OUT_FP16, OUT_FP32, OUT_BF16, OUT_E4M3, OUT_E5M2),
    ACC_INT32: (OUT_INT32, OUT_FP32, OUT_INT8),
}
OUT_BYTES = {OUT_FP32: 4, OUT_BF16: 2, OUT_FP16: 2, OUT_E4M3: 1, OUT_E5M2: 1, OUT_INT8: 1, OUT_INT32: 4}
IN_BYTES = {IN_BF16: 2, IN_FP16: 2, IN_FP32: 4, IN_E4M3: 1, IN_E5M2: 1, IN_INT8: 1}


# commands

class Command:
    def __init__(self, value):
        self.value = int(value)
        self.opcode = self.value & 0xF
        layout = COMMAND_LAYOUTS.get(self.opcode, HEAD_LAYOUT)
        self.fields = {name: (self.value >> lsb) & ((1 << width) - 1) for name, (lsb, width) in layout.items()}

    def __getattr__(self, name):
        fields = self.__dict__.get("fields", {})
        if name in fields:
            return fields[name]
        raise AttributeError(name)

    @property
    def words(self):
        return [(self.value >> (32 * w)) & 0xFFFFFFFF for w in range(CMD_WORDS)]

    @property
    def engine(self):
        if self.opcode == OPC_DMA:
            return ENG_DMA
        if self.opcode == OPC_UNPACK:
            return ENG_UNPACK_B if self.unit_b else ENG_UNPACK_A
        if self.opcode == OPC_MATH:
            return ENG_MATH
        if self.opcode == OPC_PACK:
            return ENG_PACK
        return None

    def __repr__(self):
        shown = ", ".join(f"{name}={value:#x}" for name, value in self.fields.items() if value)
        return f"Command({shown})"


def encode(opcode, **fields):
    """Builds a command from field values; unknown field names are an error."""
    layout = COMMAND_LAYOUTS.get(opcode, HEAD_LAYOUT)
    value = opcode
    for name, field_value in fields.items():
        if name not in layout:
            raise KeyError(f"opcode {opcode} has no field {name}")
        lsb, width = layout[name]
        field_value = int(field_value)
        if field_value < 0 or field_value >> width:
            raise ValueError(f"{name}={field_value} does not fit {width} bits")
        value |= field_value << lsb
    return Command(value)


def dma(**fields):
    return encode(OPC_DMA, **fields)


def unpack(**fields):
    return encode(OPC_UNPACK, **fields)


def math(**fields):
    return encode(OPC_MATH, **fields)


def pack(**fields):
    return encode(OPC_PACK, **fields)


def from_words(words):
    return Command(sum(int(word) << (32 * index) for index, word in enumerate(words)))


def with_rounding(command, stochastic=1, reseed=0, seed=0):
    """A copy of a MATH or PACK command with its stochastic, reseed and seed fields replaced.

    For example with_rounding(gemm.math(), reseed=1, seed=0x1234) turns the math command of a GEMM
    into one that reseeds math's generators and rounds stochastically.
    """
    if command.opcode not in (OPC_MATH, OPC_PACK):
        raise ValueError("only MATH and PACK commands round stochastically")
    fields = dict(command.fields)
    del fields["opcode"]
    fields.update(stochastic=int(stochastic), reseed=int(reseed), seed=int(seed))
    return encode(command.opcode, **fields)


def validate(command, rows=ROWS_DEFAULT):
    """Push validation of one command (reasons other than FULL and LIST_FULL)."""
    c = command
    if c.opcode not in LAYOUTS:
        return REFUSE_OPCODE
    if c.opcode == OPC_DMA:
        if c.rows == 0 or c.row_bytes == 0:
            return REFUSE_COUNT
        if any(x % 16 for x in (c.axi_addr, c.spad_addr, c.row_bytes, c.axi_stride, c.spad_stride)):
            return REFUSE_ALIGN
    elif c.opcode == OPC_UNPACK:
        if c.in_fmt not in IN_BYTES or (c.transpose and c.unit_b):
            return REFUSE_FORMAT
        slots = P["B_BLOCKS"] if c.unit_b else P["A_TILES"]
        if c.count == 0 or c.first_slot + c.count > slots or c.k_steps == 0:
            return REFUSE_COUNT
        if any(x % 16 for x in (c.spad_addr, c.row_stride, c.slot_stride, c.step_stride, c.scale_addr)):
            return REFUSE_ALIGN
    elif c.opcode == OPC_MATH:
        if (c.opnd_fmt, c.acc_fmt) not in arith.LEGAL_FORMATS:
            return REFUSE_FORMAT
        if c.stochastic and c.acc_fmt in (ACC_FP32, ACC_INT32):
            return REFUSE_FORMAT
        elementwise = c.op != MATMUL
        if (not 1 <= c.passes <= 4 or (c.op in (ELWADD, ELWSUB) and c.passes != 1)
                or (c.opnd_fmt == arith.OPND_INT8 and c.passes != 1)
                or not 1 <= c.m_count <= 8 or not 1 <= c.n_count <= 4
                or (elementwise and c.n_count != 1) or c.k_steps == 0
                or (not elementwise and c.a_base > 3)
                or (elementwise and c.a_base >= 64 // rows)):
            return REFUSE_COUNT
    else:
        if c.slot_fmt not in PACK_PAIRS or c.out_fmt not in PACK_PAIRS[c.slot_fmt]:
            return REFUSE_FORMAT
        if c.stochastic and c.out_fmt in (OUT_INT8, OUT_INT32):
            return REFUSE_FORMAT
        if not 1 <= c.m_count <= 32 or not 1 <= c.n_count <= 32 or (c.out_fmt == OUT_INT8 and c.n_count > 4):
            return REFUSE_COUNT
        if any(x % 16 for x in (c.spad_addr, c.row_stride, c.scale_addr)):
            return REFUSE_ALIGN
    return REFUSE_NONE


# unpack conversions: input elements to 19-bit operands plus (nan_inf, scale_sat, fp8_flush) masks

def _operand(sign, man, exp):
    return (sign.astype(np.int64) << 18) | (man.astype(np.int64) << 8) | exp.astype(np.int64)


def convert_input(values, in_fmt, scales=None):
    values = np.asarray(values, dtype=np.int64)
    none = np.zeros(values.shape, dtype=bool)
    if in_fmt == IN_BF16:
        sign, exp, man = values >> 15 & 1, values >> 7 & 0xFF, (values & 0x7F) << 3
        special = exp == 255
        zero = exp == 0
    elif in_fmt == IN_FP16:
        sign, exp, man = values >> 15 & 1, values >> 10 & 0x1F, values & 0x3FF
        special = exp == 31
        zero = exp == 0
    elif in_fmt == IN_FP32:
        sign, exp, wide = values >> 31 & 1, values >> 23 & 0xFF, values & 0x7FFFFF
        keep, rest = wide >> 13, wide & 0x1FFF
        up = (rest > 0x1000) | ((rest == 0x1000) & (keep & 1 == 1))
        man = np.where(exp == 255, keep, keep + up)
        carry = man >> 10
        # a subnormal is zero even when its rounding carries into the exponent
        zero = exp == 0
        exp = exp + np.where(exp == 255, 0, carry)
        man = man & 0x3FF
        special = (values >> 23 & 0xFF) == 255
    elif in_fmt == IN_INT8:
        return values & 0xFF, none, none, none
    else:
        return _convert_fp8(values, in_fmt, np.asarray(scales, dtype=np.int64))
    operand = np.where(zero, 0, _operand(sign, man, exp))
    return operand, special, none, none


def _convert_fp8(values, in_fmt, scales):
    sign = values >> 7 & 1
    if in_fmt == IN_E4M3:
        exp_bits, man_bits, bias = values >> 3 & 0xF, values & 7, 7
        nan = (exp_bits == 15) & (man_bits == 7)
        inf = np.zeros_like(nan)
        mant_w = 3
    else:
        exp_bits, man_bits, bias = values >> 2 & 0x1F, values & 3, 15
        nan = (exp_bits == 31) & (man_bits != 0)
        inf = (exp_bits == 31) & (man_bits == 0)
        mant_w = 2
    zero = (exp_bits == 0) & (man_bits == 0)
    subnormal = (exp_bits == 0) & (man_bits != 0)

    # normalize subnormals: leading one at bit p of the mantissa field
    lead = np.where(man_bits > 0, np.floor(np.log2(np.maximum(man_bits, 1))).astype(np.int64), 0)
    sub_exp = lead - mant_w + 1 - bias
    sub_man = ((man_bits - (1 << lead)) << (10 - lead)) & 0x3FF
    unbiased = np.where(subnormal, sub_exp, exp_bits - bias)
    man = np.where(subnormal, sub_man, man_bits << (10 - mant_w))
    scale_nan = scales == 0xFF
    exp = unbiased + scales

    nan_all = nan | scale_nan
    special = nan_all | inf
    saturate = ~special & ~zero & (exp > 255)
    flush = ~special & ~zero & (exp < 1)
    operand = _operand(sign, man & 0x3FF, np.clip(exp, 0, 255))
    operand = np.where(saturate, _operand(sign, np.full_like(man, 0x3FF), np.full_like(man, 255)), operand)
    operand = np.where(flush | zero, 0, operand)
    operand = np.where(inf, _operand(sign, np.zeros_like(man), np.full_like(man, 255)), operand)
    operand = np.where(nan_all, _operand(sign, np.full_like(man, 0x3FF), np.full_like(man, 255)), operand)
    return operand, special, saturate, flush


# pack conversions: slot words to output words plus a saturation mask

FP8_LIMITS = {OUT_E4M3: (ml_dtypes.float8_e4m3fn, 0x7E, 0x7F), OUT_E5M2: (ml_dtypes.float8_e5m2, 0x7B, 0x7E)}
FP16_NAN = 0x7E00


def slot_as_float32(slots, slot_fmt):
    slots = np.asarray(slots, dtype=np.int64) & 0xFFFFFFFF
    if slot_fmt == ACC_FP32:
        bits = slots
    elif slot_fmt == ACC_BF16:
        bits = slots & 0xFFFF0000
    elif slot_fmt == ACC_FP16:
        exp = slots >> 26 & 0x1F
        bits = (slots & 0x80000000) | ((exp - 15 + 127) << 23) | ((slots >> 16 & 0x3FF) << 13)
        bits = np.where(exp == 0, 0, bits)
    else:
        return slots.astype(np.uint32).view(np.int32).astype(np.float32)
    return bits.astype(np.uint32).view(np.float32)


def convert_output(slots, slot_fmt, out_fmt, relu=False, scales=None, random=None):
    """Output codes of slots and the pack_sat mask, as a PACK command converts them.

    random is None to round to nearest, ties to even, or the 16-bit R of every slot for a stochastic
    command, an integer array that broadcasts to the shape of slots. Copies, exact widenings and the
    integer outputs do not read it.
    """
    slots = np.asarray(slots, dtype=np.int64) & 0xFFFFFFFF
    if relu:
        slots = np.where(slots >> 31 == 1, 0, slots)
    none = np.zeros(slots.shape, dtype=bool)
    if out_fmt == OUT_INT32:
        return slots, none
    if out_fmt == OUT_INT8:
        value = arith.int32_value(slots)
        multiplier = np.asarray(scales, dtype=np.int64) & 0xFFFF
        multiplier = multiplier - ((multiplier & 0x8000) << 1)
        shift = np.asarray(scales, dtype=np.int64) >> 16 & 0x3F
        result = np.empty(slots.shape, dtype=np.int64)
        sat = np.zeros(slots.shape, dtype=bool)
        for index in np.ndindex(slots.shape):
            y = int(value[index]) * int(multiplier[index])
            s = int(shift[index])
            if s > 0:
                y = (y + (1 << (s - 1))) >> s
            sat[index] = not -128 <= y <= 127
            result[index] = min(127, max(-128, y)) & 0xFF
        return result, sat
    if slot_fmt == ACC_FP32 and out_fmt == OUT_FP32:
        return slots, none
    if slot_fmt == ACC_BF16 and out_fmt == OUT_BF16:
        return slots >> 16, none
    if slot_fmt == ACC_FP16 and out_fmt == OUT_FP16:
        return slots >> 16, none
    if random is not None and (slot_fmt == ACC_INT32 or out_fmt != OUT_FP32):
        return _convert_stochastic(slots, slot_fmt, out_fmt, random)
    value = slot_as_float32(slots, slot_fmt)
    if out_fmt == OUT_FP32:
        return value.view(np.uint32).astype(np.int64), none
    with np.errstate(all="ignore"):
        if out_fmt == OUT_BF16:
            return value.astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.int64), none
        sign = (value.view(np.uint32) >> 31).astype(np.int64)
        nan = np.isnan(value)
        if out_fmt == OUT_FP16:
            # numpy keeps the payload of a nan, the pack gives one fixed quiet nan
            result = value.astype(np.float16).view(np.uint16).astype(np.int64)
            return np.where(nan, FP16_NAN | (sign << 15), result), none
        dtype, largest, nan_code = FP8_LIMITS[out_fmt]
        sat = ~nan & (np.abs(value.astype(np.float64)) > float(ml_dtypes.finfo(dtype).max))
        result = value.astype(dtype).view(np.uint8).astype(np.int64)
        result = np.where(sat, largest | (sign << 7), result)
        result = np.where(nan, nan_code | (sign << 7), result)
        return result, sat


# stochastic pack conversions

# significand bits and smallest normal exponent of the outputs that round
ROUNDED_OUTPUTS = {OUT_FP32: (24, -126), OUT_BF16: (8, -126), OUT_FP16: (11, -14), OUT_E4M3: (4, -6),
                   OUT_E5M2: (3, -14)}
INFINITY_CODES = {OUT_BF16: 0x7F80, OUT_FP16: 0x7C00}
NAN_CODES = {OUT_BF16: 0x7FC0, OUT_FP16: FP16_NAN, OUT_E4M3: 0x7F, OUT_E5M2: 0x7E}


def _round_stochastic(magnitude, exponent, out_fmt, random):
    """Unsigned codes of magnitude x 2^exponent (magnitude below 2^32) rounded by the stochastic rule.

    The last place is 2^unit, the output's unit at the value's exponent or its subnormal unit. A code
    is then (unit - subnormal unit) x 2^(precision - 1) plus the count of units, which also encodes a
    count that carried into the next binade.
    """
    precision, smallest = ROUNDED_OUTPUTS[out_fmt]
    lowest = smallest - precision + 1
    top = np.frexp(np.maximum(magnitude, 1).astype(np.float64))[1].astype(np.int64) - 1
    unit = np.maximum(exponent + top, smallest) - precision + 1
    shift = unit - exponent
    right = np.clip(shift, 0, 62)
    kept = np.where(shift > 0, magnitude >> right, magnitude << np.clip(-shift, 0, 62))
    rest = magnitude - (kept << right)
    below = np.where(right >= 16, rest >> np.maximum(right - 16, 0), rest << np.maximum(16 - right, 0))
    below = np.where(shift > 0, below, 0)
    kept = kept + ((below + random) >> 16)
    return np.where(magnitude == 0, 0, ((unit - lowest) << (precision - 1)) + kept)


def _convert_stochastic(slots, slot_fmt, out_fmt, random):
    random = np.broadcast_to(np.asarray(random, dtype=np.int64), slots.shape)
    none = np.zeros(slots.shape, dtype=bool)
    if slot_fmt == ACC_INT32:
        value = arith.int32_value(slots)
        code = _round_stochastic(np.abs(value), np.zeros_like(value), out_fmt, random)
        return np.where(value < 0, code | (1 << 31), code), none

    bits = slot_as_float32(slots, slot_fmt).view(np.uint32).astype(np.int64)
    sign = bits >> 31
    field = bits >> 23 & 0xFF
    fraction = bits & 0x7FFFFF
    nan = (field == 255) & (fraction != 0)
    infinite = (field == 255) & (fraction == 0)
    magnitude = np.where(field == 0, fraction, fraction | 1 << 23)
    exponent = np.where(field == 0, -149, field - 150)
    code = _round_stochastic(np.where(field == 255, 0, magnitude), exponent, out_fmt, random)
    if out_fmt in INFINITY_CODES:
        infinity = INFINITY_CODES[out_fmt]
        code = np.where(infinite | (code >= infinity), infinity, code)
        sat = none
    else:
        dtype, largest, _ = FP8_LIMITS[out_fmt]
        value = np.ldexp(magnitude.astype(np.float64), exponent.astype(np.int32))
        sat = infinite | (~nan & (value > float(ml_dtypes.finfo(dtype).max)))
        code = np.where(sat, largest, code)
    code = np.where(nan, NAN_CODES[out_fmt], code)
    width = 16 if out_fmt in INFINITY_CODES else 8
    return code | (sign << (width - 1)), sat


# stochastic rounding generators

MATH_KEY_STEP = 0x9E3779B9
PACK_KEY_STEP = 0x85EBCA6B
PACK_LANES = 64


def xorshift(state):
    """One xorshift32 step of every state of an array: x ^= x << 13, x ^= x >> 17, x ^= x << 5."""
    state = np.asarray(state, dtype=np.int64).astype(np.uint32)
    state = state ^ (state << np.uint32(13))
    state = state ^ (state >> np.uint32(17))
    return state ^ (state << np.uint32(5))


def lane_keys(key_step, lanes):
    """K(l) = key_step x (l + 1) mod 2^32 of lanes l = 0 to lanes - 1."""
    return (int(key_step) * (np.arange(lanes, dtype=np.int64) + 1)) & 0xFFFFFFFF


class Generators:
    """The generators of one unit, one xorshift32 state per lane.

    state holds the states as uint32. Math's lane 16 i + j serves slot (i, j) of a block, and pack has
    one lane per conversion lane of a beat.
    """

    def __init__(self, key_step, lanes):
        self.keys = lane_keys(key_step, lanes).astype(np.uint32)
        self.reseed(0)

    def reseed(self, seed):
        """Loads lane l with seed ^ K(l), or with K(l) where that is 0."""
        state = self.keys ^ np.uint32(int(seed) & 0xFFFFFFFF)
        self.state = np.where(state == 0, self.keys, state)

    def steps(self, count):
        """Steps every lane count times; returns R of each step, int64 of shape (count, lanes)."""
        random = np.empty((count, self.state.size), dtype=np.int64)
        state = self.state
        for index in range(count):
            state = xorshift(state)
            random[index] = state >> np.uint32(16)
        self.state = state
        return random

    def step(self):
        """Steps every lane once; returns R of every lane."""
        return self.steps(1)[0]

    def copy(self):
        """An independent copy, for looking ahead without moving the original."""
        other = Generators.__new__(Generators)
        other.keys = self.keys
        other.state = self.state.copy()
        return other


@functools.lru_cache(maxsize=None)
def pack_lanes(m_count, n_count, rows):
    """The slot that each pack lane converts in each data beat of a command, in beat order.

    Returns a read-only int64 array (beats, 64). Entry [b, l] is the index of the slot that lane l
    converts in beat b, in the command's slots flattened in the order (m, n, i, j), or -1 when the
    lane carries no slot. Pairs of blocks n, n + 1 and a last single block follow the Interface
    chapter's section Stochastic rounding.
    """
    pair_rows = 2 if rows > 1 else 1
    single_rows = min(rows, 4)
    column = np.arange(16)
    beats = []
    for m in range(m_count):
        n = 0
        while n < n_count:
            pair = n < n_count - 1
            per_beat = pair_rows if pair else single_rows
            for beat in range(rows // per_beat):
                lanes = np.full(PACK_LANES, -1, dtype=np.int64)
                for q in range(2 * pair_rows if pair else single_rows):
                    if pair:
                        block, row = n + q % 2, beat * pair_rows + q // 2
                    else:
                        block, row = n, beat * single_rows + q
                    lanes[16 * q + column] = ((m * n_count + block) * rows + row) * 16 + column
                beats.append(lanes)
            n += 2 if pair else 1
    result = np.array(beats)
    result.flags.writeable = False
    return result


def pack_random(generators, m_count, n_count, rows):
    """R of every slot of a stochastic PACK command, shape (m_count, n_count, rows, 16).

    Steps generators once per data beat, as the command does.
    """
    lanes = pack_lanes(m_count, n_count, rows)
    random = generators.steps(lanes.shape[0])
    carried = lanes >= 0
    result = np.empty(m_count * n_count * rows * 16, dtype=np.int64)
    result[lanes[carried]] = random[carried]
    return result.reshape(m_count, n_count, rows, 16)


# the model

class ModelHang(Exception):
    pass


@dataclass
class DmaError:
    tag: int
    resp: int
    addr: int


@dataclass
class Status:
    nan_inf: bool = False
    scale_sat: bool = False
    fp8_flush: bool = False
    dma_error: bool = False
    overflow: bool = False
    flush: bool = False
    pack_sat: bool = False
    overflow_count: int = 0
    flush_count: int = 0
    issued: int = 0
    dma_bytes: int = 0
    uncertain_events: bool = False
    uncertain_counts: bool = False
    uncertain_pack: bool = False
    dma_errors: list = field(default_factory=list)
    last_tag: list = field(default_factory=lambda: [None] * 5)
    irq_done: list = field(default_factory=lambda: [False] * 5)

    def sticky(self):
        bits = (self.nan_inf, self.scale_sat, self.fp8_flush, False, False, self.dma_error,
                self.overflow, self.flush, self.pack_sat)
        return sum(1 << bit for bit, flag in enumerate(bits) if flag)


class MxuModel:
    """Scratchpad, accumulator and AXI memory images, advanced per command."""

    def __init__(self, rows=ROWS_DEFAULT, axi_size=1 << 22, spad_bytes=SPAD_BYTES):
        self.rows = rows
        self.spad_bytes = spad_bytes
        self.spad = np.zeros(spad_bytes, dtype=np.uint8)
        self.spad_defined = np.zeros(spad_bytes, dtype=bool)
        self.spad_written = np.zeros(spad_bytes, dtype=bool)
        self.acc = np.zeros((2, P["ACC_BLOCKS"], rows, 16), dtype=np.int64)
        self.acc_defined = np.zeros(self.acc.shape, dtype=bool)
        self.acc_written = np.zeros((2, P["ACC_BLOCKS"]), dtype=bool)
        self.axi = np.zeros(axi_size, dtype=np.uint8)
        self.axi_defined = np.ones(axi_size, dtype=bool)
        self.axi_errors = []
        self.clear_state()

    def reset(self):
        """A reset of the block, which keeps the scratchpad and the accumulator images.

        The model runs commands only in run(), so a reset may have cut any command pushed since,
        anywhere in its writes, and everything that such a command writes, in the RAMs or in AXI
        memory, becomes undefined.
        """
        for command in self._unfinished():
            self._forget_writes(command)
        self.clear_state()

    def clear_state(self):
        rows = self.rows
        self.opnd_a = np.zeros((2, P["A_TILES"], 16, 16), dtype=np.int64)
        self.opnd_a_defined = np.zeros(self.opnd_a.shape, dtype=bool)
        self.opnd_b = np.zeros((2, P["B_BLOCKS"], rows, 16), dtype=np.int64)
        self.opnd_b_defined = np.zeros(self.opnd_b.shape, dtype=bool)
        self.region_valid = np.zeros((2, 2), dtype=bool)
        self.write_bank = [0, 0]
        self.read_bank = 0
        self.sem_value = [0] * P["SEM_COUNT"]
        self.sem_max = [15] * P["SEM_COUNT"]
        self.queues = [deque() for _ in range(5)]
        self.running = [None] * 5
        self.math_generators = Generators(MATH_KEY_STEP, 16 * rows)
        self.pack_generators = Generators(PACK_KEY_STEP, PACK_LANES)
        self.pending_post = [deque() for _ in range(5)]
        self.status = Status()
        self.log = []

    def generator_state(self, unit):
        """A copy of the generator states of unit "math" or "pack" (or ENG_MATH, ENG_PACK), int64 per lane.

        Math's lane 16 i + j serves slot (i, j) and pack has lanes 0 to 63. The state is the one left by
        every command the model has run, so it is what the next command without reseed continues from.
        """
        generators = {"math": self.math_generators, ENG_MATH: self.math_generators,
                      "pack": self.pack_generators, ENG_PACK: self.pack_generators}[unit]
        return generators.state.astype(np.int64)

    def _unfinished(self):
        """Commands pushed and not yet completed, queued, running or holding their post."""
        commands = [command for queue in self.queues for command in queue]
        commands += [running[0] for running in self.running if running is not None]
        return commands + [command for pending in self.pending_post for command in pending]

    def _forget_writes(self, c):
        if c.opcode == OPC_DMA:
            offset = np.arange(c.row_bytes)
            for r in range(c.rows):
                if c.dir_store:
                    axi_address = (c.axi_addr + r * c.axi_stride + offset) % AXI_SPACE
                    self.axi_defined[axi_address % self.axi.size] = False
                else:
                    self.spad_defined[(c.spad_addr + r * c.spad_stride + offset) % self.spad_bytes] = False
        elif c.opcode == OPC_MATH:
            # an element-wise command has one column block, so n is 0
            for m in range(c.m_count):
                for n in range(c.n_count):
                    block = (c.acc_base + m * c.m_stride + n * c.n_stride) % P["ACC_BLOCKS"]
                    self.acc_defined[c.half, block] = False
        elif c.opcode == OPC_PACK:
            width = OUT_BYTES[c.out_fmt]
            row = np.arange(c.m_count * self.rows)
            column = np.arange(16 * c.n_count)
            addresses = c.spad_addr + row[:, None] * c.row_stride + column[None, :] * width
            for byte in range(width):
                self.spad_defined[(addresses + byte) % self.spad_bytes] = False

    # host side

    def write_axi(self, addr, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        self.axi[addr:addr + len(data)] = data
        self.axi_defined[addr:addr + len(data)] = True

    def write_spad(self, addr, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        index = (addr + np.arange(len(data))) % self.spad_bytes
        self.spad[index] = data
        self.spad_defined[index] = True
        self.spad_written[index] = True

    def add_axi_error(self, start, end, resp=RESP_SLVERR):
        """AXI bytes [start, end) answer resp; ranges are whole 32-byte beats."""
        assert start % 32 == 0 and end % 32 == 0
        self.axi_errors.append((start, end, resp))

    def sem_write(self, index, value, maximum):
        if value > maximum:
            return False
        self.sem_value[index] = value
        self.sem_max[index] = maximum
        return True

    def sem_post(self, index):
        if self.sem_value[index] >= self.sem_max[index]:
            return False
        self.sem_value[index] += 1
        return True

    def push(self, command):
        if not isinstance(command, Command):
            command = from_words(command) if isinstance(command, (list, tuple)) else Command(command)
        reason = validate(command, self.rows)
        if reason == REFUSE_NONE:
            self.queues[command.engine].append(command)
        return reason

    # execution

    def run(self, order=range(5)):
        """Runs every queued command in an order the semaphores and the operand file allow.

        order is the engine priority; a correctly synchronized stream gives the same images
        for every order.
        """
        while True:
            progress = False
            for engine in order:
                progress |= self._advance(engine)
            if not progress:
                break
        stuck = [ENGINE_NAMES[e] for e in range(5) if self.running[e] or self.queues[e] or self.pending_post[e]]
        if stuck:
            raise ModelHang(f"no legal order completes the stream; stuck engines: {', '.join(stuck)}")

    def _advance(self, engine):
        progress = False
        while True:
            while self.pending_post[engine]:
                command = self.pending_post[engine][0]
                if not self.sem_post(command.post_sem):
                    return progress
                self.pending_post[engine].popleft()
                self._accept(engine, command)
                progress = True
            if self.running[engine] is None:
                if not self.queues[engine]:
                    return progress
                command = self.queues[engine][0]
                if command.wait_en:
                    if self.sem_value[command.wait_sem] == 0:
                        return progress
                    self.sem_value[command.wait_sem] -= 1
                self.queues[engine].popleft()
                self.running[engine] = (command, self._execute(command), None)
                progress = True
            command, steps, condition = self.running[engine]
            if condition is not None and not condition():
                return progress
            try:
                condition = next(steps)
                self.running[engine] = (command, steps, condition)
                progress = True
            except StopIteration:
                self.running[engine] = None
                self._complete(engine, command)
                progress = True

    def _complete(self, engine, command):
        self.log.append((ENGINE_NAMES[engine], command))
        if command.post_en:
            self.pending_post[engine].append(command)
        else:
            self._accept(engine, command)

    def _accept(self, engine, command):
        # LAST_TAG and done follow the completion's acceptance, which waits for its post
        self.status.last_tag[engine] = command.tag
        if command.irq:
            self.status.irq_done[engine] = True

    def _execute(self, command):
        if command.opcode == OPC_DMA:
            return self._dma(command)
        if command.opcode == OPC_UNPACK:
            return self._unpack(command)
        if command.opcode == OPC_MATH:
            return self._math(command)
        return self._pack(command)

    # dma

    def _bursts(self, start, length):
        """AXI bursts of one row: INCR, 32-byte beats, at most 16 beats, no 4 KiB crossing.

        A row that runs past the top of the 48-bit space continues at address 0, and no burst
        crosses that point, since it is a 4 KiB boundary.
        """
        bursts = []
        address, end = start, start + length
        while address < end:
            limit = min(end, (address & ~31) + 32 * P["AXI_MAX_BEATS"], (address | 0xFFF) + 1)
            wrap = address - address % AXI_SPACE
            bursts.append((address - wrap, limit - wrap))
            address = limit
        return bursts

    def _burst_error(self, start, end):
        low, high = start & ~31, (end + 31) & ~31
        for error_start, error_end, resp in self.axi_errors:
            if error_start < high and low < error_end:
                return resp
        return RESP_OKAY

    def _dma(self, c):
        first_error = None
        spad_index, axi_address = [], []
        for r in range(c.rows):
            axi_start = (c.axi_addr + r * c.axi_stride) % AXI_SPACE
            for start, end in self._bursts(axi_start, c.row_bytes):
                resp = self._burst_error(start, end)
                if resp != RESP_OKAY and first_error is None:
                    first_error = DmaError(c.tag, resp, start)
            offset = np.arange(c.row_bytes)
            axi_address.append((axi_start + offset) % AXI_SPACE)
            spad_index.append((c.spad_addr + r * c.spad_stride + offset) % self.spad_bytes)
        axi_address = np.concatenate(axi_address)
        spad_index = np.concatenate(spad_index)

        # the model's AXI memory repeats every axi_size bytes, as the testbench's does
        axi_index = axi_address % self.axi.size
        if c.dir_store:
            in_error = np.zeros(axi_index.shape, dtype=bool)
            for error_start, error_end, _ in self.axi_errors:
                in_error |= (axi_address >= error_start) & (axi_address < error_end)
            keep = ~in_error
            self.axi[axi_index[keep]] = self.spad[spad_index[keep]]
            self.axi_defined[axi_index[keep]] = self.spad_defined[spad_index[keep]]
        else:
            self.spad[spad_index] = self.axi[axi_index]
            self.spad_defined[spad_index] = self.axi_defined[axi_index] & (first_error is None)
            self.spad_written[spad_index] = True
        self.status.dma_bytes += c.rows * c.row_bytes
        if first_error is not None:
            self.status.dma_error = True
            self.status.dma_errors.append(first_error)
        return
        yield

    # unpack

    def _gather(self, addresses, width):
        addresses = np.asarray(addresses, dtype=np.int64)
        value = np.zeros(addresses.shape, dtype=np.int64)
        defined = np.ones(addresses.shape, dtype=bool)
        for byte in range(width):
            index = (addresses + byte) % self.spad_bytes
            value |= self.spad[index].astype(np.int64) << (8 * byte)
            defined &= self.spad_defined[index]
        return value, defined

    def _unpack(self, c):
        unit = 1 if c.unit_b else 0
        width = IN_BYTES[c.in_fmt]
        row_count = self.rows if c.unit_b else 16
        element = np.arange(16) * width
        fp8 = c.in_fmt in (IN_E4M3, IN_E5M2)
        for step in range(c.k_steps):
            yield lambda: not self.region_valid[self.write_bank[unit], unit]
            bank = self.write_bank[unit]
            base = c.spad_addr + step * c.step_stride
            for t in range(c.count):
                rows = base + t * c.slot_stride + np.arange(row_count)[:, None] * c.row_stride
                addresses = (rows + element[None, :]) % self.spad_bytes
                values, defined = self._gather(addresses, width)
                scales = None
                if fp8:
                    offset = (addresses - c.spad_addr) % self.spad_bytes
                    scales, scale_defined = self._gather(c.scale_addr + (offset >> 5), 1)
                    defined &= scale_defined
                operands, nan_inf, scale_sat, fp8_flush = convert_input(values, c.in_fmt, scales)
                self.status.uncertain_events |= not defined.all()
                self.status.nan_inf |= bool(np.any(nan_inf & defined))
                self.status.scale_sat |= bool(np.any(scale_sat & defined))
                self.status.fp8_flush |= bool(np.any(fp8_flush & defined))
                slot = c.first_slot + t
                if c.unit_b:
                    self.opnd_b[bank, slot] = operands
                    self.opnd_b_defined[bank, slot] = defined
                elif c.transpose:
                    self.opnd_a[bank, slot] = operands.T
                    self.opnd_a_defined[bank, slot] = defined.T
                else:
                    self.opnd_a[bank, slot] = operands
                    self.opnd_a_defined[bank, slot] = defined
            if c.release_step:
                self.region_valid[bank, unit] = True
                self.write_bank[unit] ^= 1

    # math

    def _math(self, c):
        rows = self.rows
        subblocks = 64 // rows
        per_tile = 16 // rows
        if c.reseed:
            self.math_generators.reseed(c.seed)
        for step in range(c.k_steps):
            yield lambda: bool(self.region_valid[self.read_bank].all())
            bank = self.read_bank
            for phase in range(c.passes):
                for m in range(c.m_count):
                    b_slot = (c.b_base + m * c.b_stride) % P["B_BLOCKS"]
                    b_block = self.opnd_b[bank, b_slot]
                    b_defined = self.opnd_b_defined[bank, b_slot]
                    for n in range(c.n_count):
                        clear = bool(c.clear) and step == 0 and phase == 0
                        if c.op == MATMUL:
                            tile = (c.a_base + n * c.a_stride) % P["A_TILES"]
                            block = (c.acc_base + m * c.m_stride + n * c.n_stride) % P["ACC_BLOCKS"]
                            a_tile = self.opnd_a[bank, tile]
                            a_elw = None
                            inputs_defined = (self.opnd_a_defined[bank, tile].all(axis=0)[None, :]
                                              & b_defined.all(axis=1)[:, None])
                        else:
                            sub = (c.a_base + m * c.a_stride) % subblocks
                            tile, a_row = sub // per_tile, (sub % per_tile) * rows
                            block = (c.acc_base + m * c.m_stride) % P["ACC_BLOCKS"]
                            a_tile = None
                            a_elw = self.opnd_a[bank, tile, a_row:a_row + rows]
                            inputs_defined = self.opnd_a_defined[bank, tile, a_row:a_row + rows] & b_defined
                        dst = self.acc[c.half, block]
                        dst_defined = np.ones_like(inputs_defined) if clear else self.acc_defined[c.half, block]
                        random = self.math_generators.step().reshape(rows, 16) if c.stochastic else None
                        result = arith.apply_instruction(c.op, c.opnd_fmt, c.acc_fmt, phase, clear,
                                                         a_tile, b_block, a_elw, dst, random)
                        defined = inputs_defined & dst_defined
                        self.status.uncertain_counts |= not defined.all()
                        self.acc[c.half, block] = result.slots
                        self.acc_defined[c.half, block] = defined
                        self.acc_written[c.half, block] = True
                        overflow = int(np.count_nonzero(result.overflow & defined))
                        flush = int(np.count_nonzero(result.flush & defined))
                        self.status.overflow_count += overflow
                        self.status.flush_count += flush
                        self.status.overflow |= overflow > 0
                        self.status.flush |= flush > 0
                        self.status.issued += 1
            if c.release_step:
                self.region_valid[bank] = False
                self.read_bank ^= 1

    # pack

    def _pack(self, c):
        rows = self.rows
        width = OUT_BYTES[c.out_fmt]
        columns = 16 * c.n_count
        scales = None
        scales_defined = np.ones(columns, dtype=bool)
        if c.out_fmt == OUT_INT8:
            scales, scales_defined = self._gather(c.scale_addr + 4 * np.arange(columns), 4)
        if c.reseed:
            self.pack_generators.reseed(c.seed)
        random = pack_random(self.pack_generators, c.m_count, c.n_count, rows) if c.stochastic else None
        for m in range(c.m_count):
            for n in range(c.n_count):
                block = (c.acc_base + m * c.m_stride + n * c.n_stride) % P["ACC_BLOCKS"]
                slots = self.acc[c.half, block]
                column = n * 16 + np.arange(16)
                block_scales = None if scales is None else np.broadcast_to(scales[column], slots.shape)
                words, sat = convert_output(slots, c.slot_fmt, c.out_fmt, c.relu, block_scales,
                                            None if random is None else random[m, n])
                defined = self.acc_defined[c.half, block] & scales_defined[column][None, :]
                self.status.pack_sat |= bool(np.any(sat & defined))
                self.status.uncertain_pack |= not defined.all()
                row = m * rows + np.arange(rows)
                addresses = c.spad_addr + row[:, None] * c.row_stride + column[None, :] * width
                for byte in range(width):
                    index = (addresses + byte) % self.spad_bytes
                    self.spad[index] = (words >> (8 * byte)) & 0xFF
                    self.spad_defined[index] = defined
                    self.spad_written[index] = True
        return
        yield
