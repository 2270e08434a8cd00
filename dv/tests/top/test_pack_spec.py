import sys
from pathlib import Path

import cocotb
import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_streams as streams  # noqa: E402
from mxu_env import AXI_SPAD_DUMP, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import float_bits  # noqa: E402

mm = streams.mm
ROWS = streams.ROWS
SEEDS = {"scale_words_at_start": 9101, "scale_words_after_wait": 9104, "row_strides_wrap": 9102,
         "whole_block_reads": 9103}
SPAD_BYTES = mm.SPAD_BYTES
BLOCKS = mm.P["ACC_BLOCKS"]
GRANULE = 16
STICKY_PACK_SAT = 1 << 8
OPERANDS = 0x60000
# scale words below the accumulator dump of the scoreboard, which the packs must not reach
SCALES = 0x77F00


def make_env(dut, name, **options):
    return MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, watchdog_cycles=400_000, **options)


# accumulator contents

async def compute_half(env, rng, half, in_fmt, acc_fmt, label):
    """Fills all 32 blocks of a half with one MATMUL of random inputs, checked against the model."""
    gemm = streams.Gemm(m=8 * ROWS, n=64, k=32, in_fmt=in_fmt, acc_fmt=acc_fmt, a_addr=OPERANDS,
                        b_addr=OPERANDS + 0x8000, half=half, tags=[0x70, 0x71, 0x72, 0x73])
    spread = 0 if in_fmt == mm.IN_INT8 else 6
    a_bits = float_bits(rng, (gemm.k, gemm.n), in_fmt, spread=spread)
    b_bits = float_bits(rng, (gemm.m, gemm.k), in_fmt, spread=spread)
    await env.preload([(gemm.a_addr, gemm.a_image(a_bits)), (gemm.b_addr, gemm.b_image(b_bits))])
    await env.run_stream([gemm.unpack_a(), gemm.unpack_b(), gemm.math()])
    await env.check(label)


def pack_blocks(c):
    """Accumulator block of every (m, n) of a pack, from the PACK section."""
    m = np.arange(c.m_count)[:, None]
    n = np.arange(c.n_count)[None, :]
    return (c.acc_base + m * c.m_stride + n * c.n_stride) % BLOCKS


def pack_slots(acc_half, c):
    """Slot of every output datum, indexed by output row r = m * ROWS + i and column c = n * 16 + j."""
    slots = acc_half[pack_blocks(c)]
    return slots.transpose(0, 2, 1, 3).reshape(c.m_count * ROWS, c.n_count * 16) & 0xFFFFFFFF


def output_addresses(c):
    width = mm.OUT_BYTES[c.out_fmt]
    row = np.arange(c.m_count * ROWS, dtype=np.int64)[:, None]
    column = np.arange(c.n_count * 16, dtype=np.int64)[None, :]
    return (c.spad_addr + row * c.row_stride + column * width) % SPAD_BYTES


def observed_outputs(env, c):
    """Output words of a pack as the last scoreboard dump left them in AXI memory."""
    width = mm.OUT_BYTES[c.out_fmt]
    addresses = output_addresses(c)
    image = env.axi.image()
    words = np.zeros(addresses.shape, dtype=np.int64)
    for byte in range(width):
        words |= image[AXI_SPAD_DUMP + (addresses + byte) % SPAD_BYTES].astype(np.int64) << (8 * byte)
    return words


def compare_outputs(env, label, c, expected):
    observed = observed_outputs(env, c)
    wrong = np.argwhere(observed != expected)
    for r, column in wrong[:8]:
        env.log.error("%s: output (%d, %d): expected %x observed %x", label, r, column, expected[r, column],
                      observed[r, column])
    if len(wrong):
        env.fail(f"{label}: {len(wrong)} of {expected.size} outputs differ from the expected words")
    return observed


async def pack_sat_read(env, label, expected):
    """STICKY.pack_sat against the expectation, then cleared in the design and in the model."""
    sticky = await env.read(reg("STICKY"))
    if bool(sticky & STICKY_PACK_SAT) != expected:
        env.fail(f"{label}: STICKY {sticky:#05x}, pack_sat expected {int(expected)}")
    await env.write_ok(reg("STICKY"), STICKY_PACK_SAT)
    env.model.status.pack_sat = False


# INT8 output with per-column scale words

def int8_reference(slots, words, relu):
    """(bytes, saturated) of the INT8 rule of the PACK section, in Python integers."""
    out = np.zeros(slots.shape, dtype=np.int64)
    saturated = np.zeros(slots.shape, dtype=bool)
    for (r, column), slot in np.ndenumerate(slots):
        slot = int(slot)
        if relu and slot >> 31:
            slot = 0
        value = slot - (1 << 32) if slot >> 31 else slot
        word = int(words[column])
        multiplier = (word & 0xFFFF) - ((word & 0x8000) << 1)
        shift = word >> 16 & 0x3F
        y = value * multiplier
        if shift > 0:
            y = (y + (1 << (shift - 1))) >> shift
        saturated[r, column] = not -128 <= y <= 127
        out[r, column] = min(127, max(-128, y)) & 0xFF
    return out, saturated


def scale_table(rng, columns, magnitude):
    """Scale words with random multipliers of both signs, shifts near the slots' magnitude, and the unused
    bits 31:22 random."""
    words = []
    for _ in range(columns):
        multiplier = int(rng.integers(1, 32768)) * (1 if rng.random() < 0.5 else -1)
        shift = int(np.clip(round(np.log2(abs(multiplier) * magnitude / 96)) + int(rng.integers(-1, 2)), 0, 63))
        words.append((multiplier & 0xFFFF) | shift << 16 | int(rng.integers(0, 1 << 10)) << 22)
    return np.array(words, dtype=np.int64)


@cocotb.test()
async def scale_words_at_start(dut):
    """INT8 packs whose own outputs overwrite their scale words, which the pack must read at its start."""
    name = "scale_words_at_start"
    env = make_env(dut, name, backpressure=0.1)
    rng = np.random.default_rng(SEEDS[name])
    await env.start()
    await compute_half(env, rng, 0, mm.IN_INT8, mm.ACC_INT32, f"{name}_slots")
    magnitude = float(np.median(np.abs(mm.arith.int32_value(env.model.acc[0]))))
    rows = 4 * ROWS

    # (relu, n_count, row_stride, offset of the table from spad_addr)
    variants = [(0, 4, 64, 0), (0, 4, 64, (rows - 4) * 64), (1, 4, 128, 64), (1, 2, 32, 32), (0, 3, 48, 16),
                (1, 1, 16, 16 * (rows - 4))]
    reached = dict.fromkeys(("saturated", "not saturated", "relu kept a negative output", "overwritten scale"), 0)
    for index, (relu, n_count, row_stride, offset) in enumerate(variants):
        label = f"{name}_{index}"
        spad_addr = 0x20000 + 0x2000 * index
        table = scale_table(rng, 16 * n_count, magnitude)
        await env.preload([(spad_addr + offset, table.astype("<u4").tobytes())])
        command = mm.pack(half=0, slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, relu=relu,
                          acc_base=int(rng.integers(0, BLOCKS)), m_count=4, n_count=n_count,
                          m_stride=int(rng.integers(1, BLOCKS)), n_stride=int(rng.integers(1, BLOCKS)),
                          spad_addr=spad_addr, row_stride=row_stride, scale_addr=spad_addr + offset, tag=index)
        slots = pack_slots(env.model.acc[0], command)
        expected, saturated = int8_reference(slots, table, relu)

        # the table as the pack's own outputs leave it, which a late read of the scale words would use
        image = bytearray(table.astype("<u4").tobytes())
        addresses = output_addresses(command)
        for (r, column), address in np.ndenumerate(addresses):
            position = (int(address) - spad_addr - offset) % SPAD_BYTES
            if position < len(image):
                image[position] = int(expected[r, column])
        late = np.frombuffer(bytes(image), dtype="<u4").astype(np.int64)
        late_expected, _ = int8_reference(slots, late, relu)
        reached["overwritten scale"] += int(np.count_nonzero(late_expected != expected))

        await env.push(command)
        await env.wait_idle()
        await pack_sat_read(env, label, bool(saturated.any()))
        await env.check(label)
        compare_outputs(env, label, command, expected)
        reached["saturated"] += int(saturated.any())
        reached["not saturated"] += int((~saturated).any())
        if relu:
            reached["relu kept a negative output"] += int(np.count_nonzero(expected >= 0x80))
        env.log.info("%s: %d columns, table at +%#x, %d outputs saturated, %d outputs would differ with the "
                     "overwritten table", label, 16 * n_count, offset, np.count_nonzero(saturated),
                     np.count_nonzero(late_expected != expected))
    env.log.info("%s: reached %s", name, reached)
    for edge, count in reached.items():
        if not count:
            env.fail(f"{name}: the packs never met '{edge}', so the rule is not exercised")
    await env.check(name, final=True)
    env.finish()


@cocotb.test()
async def scale_words_after_wait(dut):
    """INT8 packs that wait on the post of a pack that writes their scale words. The words must be those of the
    earlier pack's output, read after the wait is granted, not those in the scratchpad while the command
    waited in its list."""
    name = "scale_words_after_wait"
    env = make_env(dut, name, backpressure=0.1)
    rng = np.random.default_rng(SEEDS[name])
    await env.start()
    await compute_half(env, rng, 0, mm.IN_INT8, mm.ACC_INT32, f"{name}_int32")
    await compute_half(env, rng, 1, mm.IN_BF16, mm.ACC_FP32, f"{name}_fp32")
    rows = 16 * ROWS
    differ = 0
    for index in range(4):
        label = f"{name}_{index}"
        spad_addr = 0x30000 + 0x4000 * index
        table_addr = spad_addr + (rows - 4) * 64
        stale = scale_table(rng, 64, 20000.0)
        await env.preload([(table_addr, stale.astype("<u4").tobytes())])

        # the writer copies 16 FP32 blocks, and its last four rows become the scale words
        writer = mm.pack(half=1, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, acc_base=int(rng.integers(0, BLOCKS)),
                         m_count=16, n_count=1, m_stride=1, n_stride=0, spad_addr=spad_addr, row_stride=64,
                         post_en=1, post_sem=index, tag=0x50 + index)
        reader = mm.pack(half=0, slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, relu=index % 2,
                         acc_base=int(rng.integers(0, BLOCKS)), m_count=int(rng.integers(1, 5)), n_count=4,
                         m_stride=int(rng.integers(0, BLOCKS)), n_stride=int(rng.integers(1, BLOCKS)),
                         spad_addr=0x50000 + 0x2000 * index, row_stride=64, scale_addr=table_addr, wait_en=1,
                         wait_sem=index, tag=0x60 + index)
        written = pack_slots(env.model.acc[1], writer)[-4:].reshape(-1)
        slots = pack_slots(env.model.acc[0], reader)
        expected, saturated = int8_reference(slots, written, reader.relu)
        stale_expected, _ = int8_reference(slots, stale, reader.relu)
        differ += int(np.count_nonzero(stale_expected != expected))

        await env.run_stream([writer, reader])
        await pack_sat_read(env, label, bool(saturated.any()))
        await env.check(label)
        compare_outputs(env, label, reader, expected)
        env.log.info("%s: %d outputs saturated, %d would differ with the words before the writer", label,
                     np.count_nonzero(saturated), np.count_nonzero(stale_expected != expected))
    if differ < 100:
        env.fail(f"{name}: only {differ} outputs tell the written scale words from the earlier ones")
    await env.check(name, final=True)
    env.finish()


# address generation modulo the scratchpad size

def stride_choices(width):
    """Row strides of 2^18 and above, among them rows that walk downwards through the wrap."""
    top = SPAD_BYTES
    return [top - width, top - width - GRANULE, top - 512, top - 512 * 3 - GRANULE, top // 2 + width,
            top // 2 - GRANULE * 3, top // 2 + 512 * 5 + GRANULE, 0x5A5A0, 0x6DB60, 0x7FE00]


@cocotb.test()
async def row_strides_wrap(dut):
    """Packs whose rows pass the end of the scratchpad many times, each output byte found at the address that
    the PACK section gives, modulo 2^19, and nothing else written."""
    name = "row_strides_wrap"
    env = make_env(dut, name, backpressure=0.1)
    rng = np.random.default_rng(SEEDS[name])
    await env.start()
    await env.fill_spad()
    await compute_half(env, rng, 0, mm.IN_INT8, mm.ACC_INT32, f"{name}_int32")
    await compute_half(env, rng, 1, mm.IN_BF16, mm.ACC_FP32, f"{name}_fp32")
    pairs = [(0, mm.ACC_INT32, out_fmt) for out_fmt in mm.PACK_PAIRS[mm.ACC_INT32]]
    pairs += [(1, slot_fmt, out_fmt) for slot_fmt in (mm.ACC_FP32, mm.ACC_BF16, mm.ACC_FP16)
              for out_fmt in mm.PACK_PAIRS[slot_fmt]]
    order = rng.permutation(len(pairs))
    wraps = 0
    for index, choice in enumerate(order):
        half, slot_fmt, out_fmt = pairs[choice]
        label = f"{name}_{index}"
        n_count = int(rng.integers(1, 5))
        width = 16 * n_count * mm.OUT_BYTES[out_fmt]
        m_count = int(rng.integers(max(1, 16 // ROWS), 64 // ROWS + 1))
        for _ in range(200):
            row_stride = int(rng.choice(stride_choices(width)))
            spad_addr = int(rng.integers(0, SPAD_BYTES // GRANULE)) * GRANULE
            command = mm.pack(half=half, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=int(rng.integers(0, 2)),
                              acc_base=int(rng.integers(0, BLOCKS)), m_count=m_count, n_count=n_count,
                              m_stride=int(rng.integers(0, BLOCKS)), n_stride=int(rng.integers(0, BLOCKS)),
                              spad_addr=spad_addr, row_stride=row_stride, scale_addr=SCALES, tag=0x40 + index)
            addresses = output_addresses(command)
            granules = np.unique(addresses // GRANULE)
            # rows apart from each other, from the operands and from the scale words
            clear = not np.isin(granules, np.arange(OPERANDS, OPERANDS + 0x10000) // GRANULE).any()
            clear &= not np.isin(granules, np.arange(SCALES, SPAD_BYTES) // GRANULE).any()
            if len(granules) * GRANULE == addresses.size * mm.OUT_BYTES[out_fmt] and clear:
                break
        else:
            env.fail(f"{label}: no stride keeps the rows apart")
            continue
        if out_fmt == mm.OUT_INT8:
            table = scale_table(rng, 16 * n_count, 2000.0)
            await env.preload([(SCALES, table.astype("<u4").tobytes())])
        rows = np.arange(m_count * ROWS, dtype=np.int64)
        wraps += int((spad_addr + rows[-1] * row_stride) // SPAD_BYTES)

        # the words from the model's conversion of the model's slots, at addresses computed here
        slots = pack_slots(env.model.acc[half], command)
        scales = None
        if out_fmt == mm.OUT_INT8:
            scales = np.broadcast_to(table[None, :], slots.shape)
        expected, _ = mm.convert_output(slots, slot_fmt, out_fmt, bool(command.relu), scales)
        await env.push(command)
        await env.wait_idle()
        await env.check(label)
        compare_outputs(env, label, command, expected)
        env.log.info("%s: half %d slot %d out %d, %d x %d blocks, spad %#07x row stride %#07x", label, half,
                     slot_fmt, out_fmt, m_count, n_count, spad_addr, row_stride)
    env.log.info("%s: the last rows passed the end of the scratchpad %d times in all", name, wraps)
    if wraps < 8 * len(order):
        env.fail(f"{name}: the rows passed the end of the scratchpad only {wraps} times")
    await env.check(name, final=True)
    env.finish()


# pack reads beside math writes to the same block

def int8_tile(rng, shape):
    return rng.integers(-100, 101, shape).astype(np.int64)


@cocotb.test()
async def whole_block_reads(dut):
    """Packs without a semaphore while ELWADD accumulates into the blocks they read. Every packed block must
    hold the block after some whole number of instructions, never parts of two."""
    name = "whole_block_reads"
    env = make_env(dut, name, backpressure=0.0)
    rng = np.random.default_rng(SEEDS[name])
    steps = 300
    preset = 7
    blocks = (5, 9)
    static = (20, 27)
    await env.start()

    # one A tile and two B blocks whose sums are nonzero in every slot
    groups = 16 // ROWS
    a = int8_tile(rng, (16, 16))
    b = int8_tile(rng, (2, ROWS, 16))
    rows_of = [(m % groups) * ROWS for m in range(2)]
    for _ in range(100):
        delta = np.stack([a[rows_of[m]:rows_of[m] + ROWS] + b[m] for m in range(2)])
        if (delta != 0).all():
            break
        b = np.where(delta == 0, b + 1, b)
    await env.preload([(OPERANDS, (a & 0xFF).astype(np.uint8).tobytes()),
                       (OPERANDS + 0x1000, (b & 0xFF).astype(np.uint8).tobytes())])
    await env.run_stream([
        mm.unpack(unit_b=0, in_fmt=mm.IN_INT8, release_step=1, spad_addr=OPERANDS, row_stride=16,
                  slot_stride=256, count=1, first_slot=0, k_steps=1, tag=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_INT8, release_step=1, spad_addr=OPERANDS + 0x1000, row_stride=16,
                  slot_stride=16 * ROWS, count=2, first_slot=0, k_steps=1, tag=2)])

    def elwadd(half, pair, k_steps, clear, tag):
        return mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=clear, release_step=0,
                       passes=1, m_count=2, n_count=1, half=half, k_steps=k_steps, acc_base=pair[0],
                       m_stride=pair[1] - pair[0], b_base=0, b_stride=1, a_base=0, a_stride=1, tag=tag)

    # preset: both halves of the watched blocks, and two blocks of half 0 that math leaves alone
    await env.run_stream([elwadd(0, blocks, preset, 1, 3), elwadd(1, blocks, 3, 1, 4), elwadd(0, static, 2, 1, 5)])
    await env.check(f"{name}_preset")
    for m in range(2):
        for half, count in ((0, preset), (1, 3)):
            if not np.array_equal(mm.arith.int32_value(env.model.acc[half, blocks[m]]), count * delta[m]):
                env.fail(f"{name}: the model's preset of half {half} block {blocks[m]} is not {count} sums")

    # the long command, then packs pushed one by one while it runs
    before = {key: env.model.acc[key].copy() for key in ((1, blocks[0]), (1, blocks[1]), (0, static[0]),
                                                         (0, static[1]))}
    packs = []
    await env.push(elwadd(0, blocks, steps, 0, 6))
    for index in range(12):
        watched = index % 6 != 5
        half = 1 if index % 4 == 3 and watched else 0
        pair = blocks if watched else static
        packs.append(mm.pack(half=half, slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT32, acc_base=pair[0],
                             m_count=32 // ROWS * 2, n_count=2, m_stride=0, n_stride=pair[1] - pair[0],
                             spad_addr=0x10000 + 0x2000 * index, row_stride=128, tag=0x20 + index))
        await env.push(packs[-1])
    await env.wait_idle()

    # the model ran the packs after the math, so the packed areas are checked here and left out of the model
    for command in packs:
        addresses = output_addresses(command)
        await env.dma_copy(AXI_SPAD_DUMP + int(addresses.min()), int(addresses.min()),
                           int(addresses.max()) + 4 - int(addresses.min()), store=True)
    await env.wait_idle()
    counts = set()
    for index, command in enumerate(packs):
        observed = observed_outputs(env, command)
        values = (observed.astype(np.int64) ^ 0x80000000) - 0x80000000
        for m in range(command.m_count):
            for n in range(2):
                copy = values[m * ROWS:(m + 1) * ROWS, 16 * n:16 * (n + 1)]
                block = command.acc_base + n * command.n_stride
                label = f"{name}: pack {index} half {command.half} block {block} copy {m}"
                if command.half == 1 or block in static:
                    wanted = mm.arith.int32_value(before[command.half, block])
                    if not np.array_equal(copy, wanted):
                        env.fail(f"{label}: changed by math of another half or block")
                    continue
                ratio = copy // delta[n]
                if not (np.array_equal(ratio * delta[n], copy) and (ratio == ratio.flat[0]).all()
                        and preset <= ratio.flat[0] <= preset + steps):
                    env.fail(f"{label} is no whole number of instructions: {copy.ravel()[:8]}")
                    continue
                counts.add(int(ratio.flat[0]))
        first = command.spad_addr
        span = (first + np.arange(command.m_count * ROWS * command.row_stride)) % SPAD_BYTES
        env.model.spad_defined[span] = False
        env.model.axi_defined[AXI_SPAD_DUMP + span] = False
    middle = sorted(count - preset for count in counts if preset < count < preset + steps)
    env.log.info("%s: packed blocks after %s of %d instructions", name, middle, steps)
    if len(middle) < 3:
        env.fail(f"{name}: only {len(middle)} packed blocks fell inside the math command, too few to test the rule")
    final = mm.arith.int32_value(env.model.acc[0, blocks[0]])
    if not np.array_equal(final, (preset + steps) * delta[0]):
        env.fail(f"{name}: the model's final block is not {preset + steps} sums")
    await env.check(name, final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_spec(testcase):
    run_top_level("test_pack_spec", testcase, SEEDS[testcase], ROWS)


def test_scale_words_at_start():
    run_spec("scale_words_at_start")


def test_scale_words_after_wait():
    run_spec("scale_words_after_wait")


def test_row_strides_wrap():
    run_spec("row_strides_wrap")


def test_whole_block_reads():
    run_spec("whole_block_reads")
