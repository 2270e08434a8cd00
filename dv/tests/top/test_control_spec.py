import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_HALT_ON_ERROR, CTRL_RUN, MxuEnv, PoolModel, ReadGate, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import matrix_image  # noqa: E402
from test_control_rules import ApbAccess, IrqTrace, PortWatch, numeric_program, push_raw  # noqa: E402
from test_races import BF16_ONE, FirstRequest, set_run, side, write_at  # noqa: E402

mm = env_module.mm
ROWS = streams.ROWS
SEEDS = {"address_decode": 8301, "register_fields": 8402, "halt_events": 8503, "irq_matrix": 8604,
         "refusal_effects": 8705, "held_completions": 8806, "clear_races": 8907, "refused_host_race": 9109,
         "halt_before_waiter": 9210}
VALID = 1 << 31
STATUS_IDLE, STATUS_QUIET, STATUS_RUN, STATUS_HALTED = (env_module.STATUS_IDLE, env_module.STATUS_QUIET,
                                                        env_module.STATUS_RUN, env_module.STATUS_HALTED)
STICKY_REFUSED, STICKY_ILLEGAL, STICKY_DMA_ERROR = env_module.STICKY_REFUSED, env_module.STICKY_ILLEGAL, 1 << 5
STICKY_SCALE_SAT, STICKY_FP8_FLUSH, STICKY_OVERFLOW, STICKY_FLUSH = 1 << 1, 1 << 2, 1 << 6, 1 << 7
IRQ_DONE_DMA, IRQ_DONE_UNPACK_A, IRQ_DMA_ERROR, IRQ_ILLEGAL = 1, 1 << 1, 1 << 5, 1 << 6
IRQ_NUMERIC, IRQ_LOG_OVERFLOW, IRQ_BITS = 1 << 7, 1 << 8, 9
LOG_OVERFLOW = 1 << 8
TAG_LSB = mm.HEAD_LAYOUT["tag"][0]
IRQ_LSB = mm.HEAD_LAYOUT["irq"][0]
LOG_DEPTH = 8

# offset -> (register, index, access) of every mapped word
MAPPED = {offset + 4 * index: (name, index, access)
          for name, (offset, count, access) in env_module.REGISTERS.items() for index in range(count)}
# PERF[0] counts every cycle, and PERF[4] counts while math holds a command that waits
VOLATILE = {("PERF", env_module.PERF_CYCLES), ("PERF", env_module.PERF_STALL_SEM)}


def make_env(dut, name, **options):
    return MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, watchdog_cycles=120_000, **options)


async def expect(env, name, expected, label, index=0, mask=0xFFFFFFFF):
    value = await env.read(reg(name, index))
    if value & mask != expected:
        bits = f" (bits {mask:#x})" if mask != 0xFFFFFFFF else ""
        env.fail(f"{label}: {name}[{index}] {value:#x}{bits}, expected {expected:#x}")
    return value


async def state(env):
    """Every register by (name, index), write-only ones included, which must read 0 without PSLVERR."""
    values = {}
    for offset, (name, index, _) in sorted(MAPPED.items()):
        value, error = await env.read_checked(offset)
        if error:
            env.fail(f"read of {name}[{index}] answered PSLVERR")
        values[(name, index)] = value
    for (name, index), value in values.items():
        if env_module.REGISTERS[name][2] == "WO" and value:
            env.fail(f"read of write-only {name} returned {value:#x}")
    return values


def differences(expected, seen):
    return [f"{name}[{index}] {seen[key]:#x}, expected {expected[key]:#x}"
            for key in expected if key not in VOLATILE and seen[key] != expected[key]
            for name, index in [key]]


def with_irq(command):
    return mm.Command(command.value | 1 << IRQ_LSB)


def with_tag(command, tag):
    return mm.Command(command.value & ~(0xFF << TAG_LSB) | tag << TAG_LSB)


def failing_load(env, index, resp=mm.RESP_SLVERR, base=0x60000, **head):
    """A load of one 64-byte row whose second beat answers resp."""
    address = base + 0x100 * index
    env.axi.errors.ranges.append((address + 0x20, address + 0x40, resp))
    env.model.add_axi_error(address + 0x20, address + 0x40, resp)
    return mm.dma(dir_store=0, axi_addr=address, spad_addr=0x50000 + 0x40 * (index % 64), row_bytes=64, rows=1,
                  **head)


class ErrorLog:
    """The DMA error log by the Interface chapter: eight records, oldest first, an overflow flag and a count
    of dropped records."""

    def __init__(self):
        self.records, self.overflow, self.dropped, self.taken = [], 0, 0, 0

    def update(self, model_records):
        for record in model_records[self.taken:]:
            if len(self.records) < LOG_DEPTH:
                self.records.append(record)
            else:
                self.overflow, self.dropped = 1, min(self.dropped + 1, 0xFFFF)
        self.taken = len(model_records)

    def pop(self, value):
        if value & 1 and self.records:
            self.records.pop(0)
        if value & 2:
            self.overflow, self.dropped = 0, 0

    @property
    def status(self):
        return len(self.records) | self.overflow << 8 | self.dropped << 16

    async def compare(self, env, label):
        await expect(env, "DMA_ERR_STATUS", self.status, label)
        if not self.records:
            return
        record = self.records[0]
        seen = await env.read_error_record()
        if seen != (record.tag, record.resp, record.addr):
            env.fail(f"{label}: oldest record tag {seen[0]:#x} resp {seen[1]} addr {seen[2]:#x}, expected tag "
                     f"{record.tag:#x} resp {record.resp} addr {record.addr:#x}")


# every byte address of the APB port

@cocotb.test()
async def address_decode(dut):
    """Every byte address from 0x000 to 0xFFF is read, and every unmapped or unaligned one written, while the
    registers hold values away from their reset values. Only a mapped, aligned address may answer without
    PSLVERR, refused reads return 0, and no refused write may change any register."""
    env = make_env(dut, "address_decode", backpressure=0)
    rng = env.rng
    await env.start()

    # overflow and flush counts, done bits, an error record, an illegal push, semaphores and a staged load
    loads, commands = numeric_program(0x10000)
    await env.preload(loads)
    await env.run_stream([with_irq(command) for command in commands])
    await env.run_stream([failing_load(env, 0, tag=0x21, irq=1)])
    await env.push(mm.encode(0, tag=0x22), retry=False)
    await env.sem_write(1, 2, 5)
    await env.sem_write(7, 0, 9)
    await env.write_ok(reg("IRQ_ENABLE"), 0x0A5)
    staged = mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x21000, row_bytes=64, rows=1, irq=1, tag=0x23)
    for word, value in enumerate(staged.words):
        await env.write_ok(reg("CMD", word), value)
    # run clear, so a command pushed by a stray write stays in its list
    await env.write_ok(reg("CTRL"), CTRL_HALT_ON_ERROR)
    before = await state(env)
    for key in (("OVF_COUNT", 0), ("FLUSH_COUNT", 0), ("STICKY", 0), ("IRQ_STATUS", 0), ("PUSH_STATUS", 0),
                ("ILLEGAL", 0), ("DMA_ERR_STATUS", 0), ("LAST_TAG", 3), ("CTRL", 0), ("IRQ_ENABLE", 0),
                ("PERF", env_module.PERF_DMA_BYTES), ("PERF", env_module.PERF_ISSUED)):
        if not before[key]:
            env.fail(f"{key[0]}[{key[1]}] reads 0; the case does not reach it")

    reads = errors = 0
    for address in range(0x1000):
        value, error = await env.read_checked(address)
        entry = MAPPED.get(address)
        if entry is None:
            if not error or value:
                env.fail(f"read of {address:#05x}: {value:#x}, PSLVERR {error}, expected 0 with PSLVERR")
            errors += 1
            continue
        name, index, _ = entry
        reads += 1
        if error:
            env.fail(f"read of {name}[{index}] at {address:#05x} answered PSLVERR")
        elif (name, index) not in VOLATILE and value != before[(name, index)]:
            env.fail(f"read of {name}[{index}] at {address:#05x}: {value:#x}, expected {before[(name, index)]:#x}")
    env.log.info("reads: %d answered, %d refused", reads, errors)
    if reads != len(MAPPED):
        env.fail(f"{reads} reads answered, expected the {len(MAPPED)} mapped words")

    # every write below is refused, so none may change a register
    targets = [address for address in range(0x1000) if address not in MAPPED and (address & 3 == 0 or
                                                                                  address & ~3 in MAPPED)]
    rng.shuffle(targets)
    for number, address in enumerate(targets):
        data = 0xFFFFFFFF if number % 2 else rng.getrandbits(32)
        if not await env.write_checked(address, data):
            env.fail(f"write of {data:#x} to {address:#05x} did not answer PSLVERR")
        if number % 128 == 127 or number == len(targets) - 1:
            await ClockCycles(dut.clk, 8)
            changed = differences(before, await state(env))
            if changed:
                env.fail(f"writes up to number {number} (last at {address:#05x}) changed {', '.join(changed[:6])}")
                before = await state(env)
    env.log.info("writes refused: %d", len(targets))
    if int(dut.irq.value) != bool(before[("IRQ_STATUS", 0)] & before[("IRQ_ENABLE", 0)]):
        env.fail(f"irq {dut.irq.value} with IRQ_STATUS {before[('IRQ_STATUS', 0)]:#x} and IRQ_ENABLE "
                 f"{before[('IRQ_ENABLE', 0)]:#x}")
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.check("address_decode", final=True)
    env.finish()


# writes with bits outside the fields, and the fields of the write-only and W1C registers

@cocotb.test()
async def register_fields(dut):
    """Writes that set bits outside the fields of CTRL, SEM, SEM_POST, IRQ_ENABLE, STICKY, IRQ_STATUS,
    DMA_ERR_POP and PERF_CLEAR are served, never answered with PSLVERR, and act on their fields alone.
    DMA_ERR_POP[1] alone keeps every record, and writes of PERF leave the counters alone."""
    env = make_env(dut, "register_fields", backpressure=0)
    rng = env.rng
    await env.start(run=False)
    reserved_seen = set()

    async def fields(name, mask, expected, label, index=0):
        value = await expect(env, name, expected, label, index, mask)
        if value & ~mask:
            reserved_seen.add(f"{name} {value:#x}")

    # CTRL keeps run and halt_on_error
    for number in range(12):
        value = rng.getrandbits(32) if number else 0xFFFFFFFC
        label = f"CTRL written with {value:#x}"
        if await env.write_checked(reg("CTRL"), value):
            env.fail(f"{label}: PSLVERR")
        await fields("CTRL", 3, value & 3, label)
        await expect(env, "STATUS", STATUS_IDLE | (STATUS_RUN if value & 1 else STATUS_QUIET), label)
    await env.write_ok(reg("CTRL"), CTRL_RUN)

    # SEM keeps value and max, and refuses a value above max whatever the other bits hold
    for number in range(40):
        index = rng.randrange(8)
        maximum = rng.randrange(16)
        value = rng.randrange(16)
        written = value | maximum << 8 | rng.getrandbits(4) << 4 | rng.getrandbits(20) << 12
        label = f"SEM[{index}] written with {written:#x}"
        accepted = env.model.sem_write(index, value, maximum)
        if await env.write_checked(reg("SEM", index), written) != (not accepted):
            env.fail(f"{label}: PSLVERR {int(accepted)}, expected {int(not accepted)} (value {value}, max {maximum})")
        for sem in range(8):
            expected = env.model.sem_value[sem] | env.model.sem_max[sem] << 8
            await fields("SEM", 0xF0F, expected, label, sem)

    # SEM_POST names its semaphore in bits [2:0]
    for number in range(40):
        index = rng.randrange(8)
        if number % 5 == 0:
            await env.sem_write(index, rng.randrange(3), rng.randrange(3))
        written = index | rng.getrandbits(29) << 3
        label = f"SEM_POST written with {written:#x}"
        accepted = env.model.sem_post(index)
        if await env.write_checked(reg("SEM_POST"), written) != (not accepted):
            env.fail(f"{label}: PSLVERR {int(accepted)}, expected {int(not accepted)}")
        for sem in range(8):
            await fields("SEM", 0xF0F, env.model.sem_value[sem] | env.model.sem_max[sem] << 8, label, sem)
    for index in range(8):
        await env.sem_write(index, 0, 15)

    # IRQ_ENABLE keeps bits [8:0], with done[0] and illegal set
    await env.run_stream([mm.dma(dir_store=0, axi_addr=0x2000, spad_addr=0x2000, row_bytes=64, rows=1, irq=1,
                                 tag=0x31)])
    await env.push(mm.encode(9, tag=0x32), retry=False)
    pending = 1 | IRQ_ILLEGAL
    await expect(env, "IRQ_STATUS", pending, "after a load with irq and an illegal push")
    for number in range(24):
        value = rng.getrandbits(32)
        if number < IRQ_BITS:
            value = value & ~0x1FF | 1 << number
        label = f"IRQ_ENABLE written with {value:#x}"
        if await env.write_checked(reg("IRQ_ENABLE"), value):
            env.fail(f"{label}: PSLVERR")
        await fields("IRQ_ENABLE", 0x1FF, value & 0x1FF, label)
        await ClockCycles(dut.clk, 2)
        if int(dut.irq.value) != bool(pending & value):
            env.fail(f"{label}: irq {dut.irq.value} with IRQ_STATUS {pending:#x}")

    # W1C of bits outside the fields clears nothing
    sticky = await env.read(reg("STICKY"))
    for number in range(6):
        for name, kept in (("STICKY", sticky), ("IRQ_STATUS", pending)):
            value = rng.getrandbits(23) << 9
            label = f"{name} written with {value:#x}"
            if await env.write_checked(reg(name), value):
                env.fail(f"{label}: PSLVERR")
            await expect(env, name, kept, label)
    await env.write_ok(reg("IRQ_STATUS"), 0xFFFFFFFF)
    await expect(env, "IRQ_STATUS", 0, "IRQ_STATUS written with all ones")
    await env.write_ok(reg("IRQ_ENABLE"), 0)

    # DMA_ERR_POP with eight records held and three dropped
    log = ErrorLog()
    await env.run_stream([failing_load(env, index, (mm.RESP_SLVERR, mm.RESP_DECERR)[index % 2], tag=0x40 + index)
                          for index in range(LOG_DEPTH + 3)])
    log.update(env.model.status.dma_errors)
    await log.compare(env, "eleven failed loads")
    irq_status, sticky = await env.read(reg("IRQ_STATUS")), await env.read(reg("STICKY"))
    if irq_status & 0x120 != 0x120 or not sticky & STICKY_DMA_ERROR:
        env.fail(f"IRQ_STATUS {irq_status:#x}, STICKY {sticky:#x} after eleven failed loads")
    pops = [rng.getrandbits(30) << 2, 2 | rng.getrandbits(30) << 2, 2, 0, 1 | rng.getrandbits(30) << 2, 3]
    for value in pops:
        label = f"DMA_ERR_POP written with {value:#x}"
        if await env.write_checked(reg("DMA_ERR_POP"), value):
            env.fail(f"{label}: PSLVERR")
        log.pop(value)
        await log.compare(env, label)
        await expect(env, "IRQ_STATUS", irq_status, label)
        await expect(env, "STICKY", sticky, label)
    # refill past the depth, then read out every record in order
    await env.run_stream([failing_load(env, index, mm.RESP_DECERR, tag=0x40 + index)
                          for index in range(LOG_DEPTH + 3, LOG_DEPTH + 9)])
    log.update(env.model.status.dma_errors)
    await log.compare(env, "six more failed loads")
    while log.records:
        value = 1 | rng.getrandbits(31) << 1 if rng.random() < 0.3 else 1
        if await env.write_checked(reg("DMA_ERR_POP"), value):
            env.fail(f"DMA_ERR_POP written with {value:#x}: PSLVERR")
        log.pop(value)
        await log.compare(env, f"DMA_ERR_POP written with {value:#x}")
    await env.write_ok(reg("DMA_ERR_POP"), 3)
    log.pop(3)
    await log.compare(env, "log emptied")

    # PERF writes and PERF_CLEAR
    perf = await env.perf()
    if not perf[env_module.PERF_DMA_BYTES] or not perf[6]:
        env.fail(f"PERF {perf}: the case counts no DMA bytes or busy cycles")
    for n in range(1, env_module.PERF_COUNTERS):
        if not await env.write_checked(reg("PERF", n), rng.getrandbits(32)):
            env.fail(f"write to read-only PERF[{n}] did not answer PSLVERR")
    after = await env.perf()
    if after[1:] != perf[1:]:
        env.fail(f"PERF {after[1:]} after refused writes, expected {perf[1:]}")
    value = rng.getrandbits(32) | 1 << 31
    await env.write_ok(reg("PERF_CLEAR"), value)
    cleared = env.cycle
    after = await env.perf()
    if any(after[1:]) or not 0 < after[0] <= env.cycle - cleared + 1:
        env.fail(f"PERF {after} after PERF_CLEAR written with {value:#x} ({env.cycle - cleared} cycles before)")

    if reserved_seen:
        env.log.warning("bits outside the fields read back: %s", sorted(reserved_seen))
    else:
        env.log.info("no bit outside the fields read back as 1")
    await env.check("register_fields", final=True)
    env.finish()


# halt-on-error is raised by events, also with run clear and with the STICKY bits already set

@cocotb.test()
async def halt_events(dut):
    """Each illegal push and DMA error halts when halt_on_error is set, also while run is clear, while the command
    of the error started before run was cleared, and while the STICKY bit of the event is already set. Setting
    halt_on_error over set STICKY bits does not halt, and without halt_on_error nothing halts."""
    env = make_env(dut, "halt_events", backpressure=0)
    await env.start(run=False)

    async def expect_control(ctrl, status, label):
        await expect(env, "CTRL", ctrl, label)
        await expect(env, "STATUS", status, label)

    # an illegal push with run clear still halts
    await env.write_ok(reg("CTRL"), CTRL_HALT_ON_ERROR)
    await env.push(mm.encode(0, tag=0x11), retry=False)
    await expect_control(CTRL_HALT_ON_ERROR, STATUS_IDLE | STATUS_QUIET | STATUS_HALTED, "illegal push, run clear")
    await env.write_ok(reg("CTRL"), CTRL_HALT_ON_ERROR)
    await expect_control(CTRL_HALT_ON_ERROR, STATUS_IDLE | STATUS_QUIET, "CTRL written after the halt")

    # over a set STICKY.illegal, setting run does not halt and a second illegal push does
    await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
    await ClockCycles(dut.clk, 20)
    await expect(env, "STICKY", STICKY_ILLEGAL, "before the second illegal push")
    await expect_control(CTRL_RUN | CTRL_HALT_ON_ERROR, STATUS_IDLE | STATUS_RUN, "run set over STICKY.illegal")
    await env.run_stream([mm.dma(dir_store=0, axi_addr=0x3000, spad_addr=0x3000, row_bytes=64, rows=1, tag=0x12)])
    await expect(env, "LAST_TAG", VALID | 0x12, "a load with run set over STICKY.illegal")
    await env.push(mm.unpack(unit_b=1, transpose=1, count=1, k_steps=1, tag=0x13), retry=False)
    await expect_control(CTRL_HALT_ON_ERROR, STATUS_IDLE | STATUS_QUIET | STATUS_HALTED,
                         "second illegal push, STICKY.illegal already set")
    await expect(env, "ILLEGAL", mm.REFUSE_OPCODE | 0x11 << 16, "second illegal push")

    # without halt_on_error neither event halts
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.push(mm.dma(rows=1, row_bytes=16, axi_addr=8, tag=0x14), retry=False)
    await expect_control(CTRL_RUN, STATUS_IDLE | STATUS_RUN, "illegal push without halt_on_error")
    await env.run_stream([failing_load(env, 0, tag=0x15)])
    await expect_control(CTRL_RUN, STATUS_IDLE | STATUS_RUN, "DMA error without halt_on_error")
    await expect(env, "STICKY", STICKY_ILLEGAL | STICKY_DMA_ERROR, "DMA error without halt_on_error")

    # over a set STICKY.dma_error, setting halt_on_error does not halt and a failing store does
    await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
    await ClockCycles(dut.clk, 20)
    await expect_control(CTRL_RUN | CTRL_HALT_ON_ERROR, STATUS_IDLE | STATUS_RUN, "run set over STICKY.dma_error")
    env.axi.errors.ranges.append((0x71000, 0x71020, mm.RESP_DECERR))
    env.model.add_axi_error(0x71000, 0x71020, mm.RESP_DECERR)
    await env.push(mm.dma(dir_store=1, axi_addr=0x70FE0, spad_addr=0x3000, row_bytes=64, rows=1, tag=0x16))
    await env.wait_idle(mask=STATUS_HALTED | STATUS_IDLE, limit=5000)
    await expect_control(CTRL_HALT_ON_ERROR, STATUS_IDLE | STATUS_QUIET | STATUS_HALTED, "failing store")
    await expect(env, "LAST_TAG", VALID | 0x16, "failing store")

    # a load fails after the host cleared run, with a load behind it waiting on SEM[5]
    gate = ReadGate(env)
    watch = PortWatch(env)
    gate.closed = True
    await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
    await env.push(failing_load(env, 1, tag=0x17))
    await env.push(mm.dma(dir_store=0, axi_addr=0x4000, spad_addr=0x4000, row_bytes=64, rows=1, wait_en=1,
                          wait_sem=5, tag=0x18))
    for _ in range(100):
        if watch.count()["ar"]:
            break
        await ClockCycles(dut.clk, 4)
    else:
        env.fail("the failing load sent no AR request")
    await env.write_ok(reg("CTRL"), CTRL_HALT_ON_ERROR)
    await ClockCycles(dut.clk, 20)
    await expect_control(CTRL_HALT_ON_ERROR, 0, "run cleared with the load in progress")
    await expect(env, "QUEUE", 1 | 48 << 16, "run cleared with the load in progress")
    await env.write_ok(reg("SEM_POST"), 5)
    env.model.sem_post(5)
    gate.closed = False
    await env.wait_idle(mask=STATUS_QUIET, limit=5000)
    await ClockCycles(dut.clk, 100)
    await expect_control(CTRL_HALT_ON_ERROR, STATUS_QUIET | STATUS_HALTED, "the load failed with run clear")
    await expect(env, "LAST_TAG", VALID | 0x17, "the load failed with run clear")
    await expect(env, "QUEUE", 1 | 48 << 16, "the load behind it, run clear")
    await expect(env, "SEM", 1 | 15 << 8, "the load behind it, run clear", index=5)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle()
    await expect_control(CTRL_RUN, STATUS_IDLE | STATUS_RUN, "run set again")
    await expect(env, "LAST_TAG", VALID | 0x18, "run set again")
    watch.task.cancel()
    await env.check("halt_events", final=True)
    env.finish()


# a halt on a DMA error reaches the start rule before the failing command's post can grant a wait

@cocotb.test()
async def halt_before_waiter(dut):
    """With halt_on_error set, a command that waits on the post of a failing load does not start, whether it is
    the unpacker's or a store behind the load in the DMA list, and it starts once run is set again."""
    env = make_env(dut, "halt_before_waiter", backpressure=0)
    await env.start(run=False)
    address = 0xB0000
    env.axi.errors.ranges.append((address + 0x20, address + 0x40, mm.RESP_SLVERR))
    load = mm.dma(dir_store=0, axi_addr=address, spad_addr=0x40000, row_bytes=64, rows=1, post_en=1, post_sem=4,
                  tag=0x31)
    waiters = [(1, mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, spad_addr=0x40000, row_stride=32, count=1, k_steps=1,
                             wait_en=1, wait_sem=4, tag=0x32)),
               (0, mm.dma(dir_store=1, axi_addr=0xC0000, spad_addr=0x40000, row_bytes=64, rows=1, wait_en=1,
                          wait_sem=4, tag=0x33))]
    for list_index, waiter in waiters:
        label = f"waiter tag {waiter.tag:#x}"
        await env.write_ok(reg("CTRL"), 0)
        for command in (load, waiter):
            reason = await push_raw(env, command)
            if reason:
                env.fail(f"{label}: push refused with reason {reason}")
        await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
        await env.wait_idle(mask=STATUS_HALTED, limit=5000)
        await ClockCycles(dut.clk, 200)
        await expect(env, "STATUS", STATUS_QUIET | STATUS_HALTED, label)
        await expect(env, "LAST_TAG", VALID | 0x31, label)
        await expect(env, "SEM", 1 | 15 << 8, label, index=4)
        await expect(env, "QUEUE", 1, label, index=list_index, mask=0x7F)
        if list_index:
            await expect(env, "LAST_TAG", 0, label, index=list_index)

        # run set again starts the waiter on the post it already holds
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        await env.wait_idle(limit=5000)
        await expect(env, "LAST_TAG", VALID | waiter.tag, label, index=list_index)
        await expect(env, "SEM", 15 << 8, label, index=4)
        await env.write_ok(reg("DMA_ERR_POP"), 1)
        await env.write_ok(reg("STICKY"), 0x1FF)
        await env.write_ok(reg("IRQ_STATUS"), (1 << IRQ_BITS) - 1)
    env.finish()


# every IRQ_STATUS bit against every IRQ_ENABLE bit

@cocotb.test()
async def irq_matrix(dut):
    """All nine IRQ_STATUS bits are raised by their own events and cleared one at a time in random order. After
    each clear every enable bit alone, and random enables, must give irq exactly for the bits still set."""
    env = make_env(dut, "irq_matrix", backpressure=0.2)
    rng = env.rng
    await env.start()

    # done of every list and numeric, from an ELWMUL that overflows, then a pack with irq
    loads, commands = numeric_program(0x10000)
    await env.preload(loads)
    post = 1 << mm.HEAD_LAYOUT["post_en"][0] | 6 << mm.HEAD_LAYOUT["post_sem"][0]
    commands[-1] = mm.Command(commands[-1].value | post)
    pack = mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, acc_base=0, m_count=2, n_count=1,
                   m_stride=1, spad_addr=0x20000, row_stride=64, wait_en=1, wait_sem=6, tag=0x34)
    load = mm.dma(dir_store=0, axi_addr=0x5000, spad_addr=0x30000, row_bytes=128, rows=2, axi_stride=128,
                  spad_stride=128, tag=0x35)
    await env.run_stream([with_irq(command) for command in commands + [pack, load]])
    await expect(env, "IRQ_STATUS", 0x9F, "done of every list and numeric")
    await env.check_status("numeric program")

    # illegal, dma_error and err_overflow
    await env.push(mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_BF16, m_count=1, n_count=1, tag=0x36), retry=False)
    await env.run_stream([failing_load(env, index, tag=0x50 + index) for index in range(LOG_DEPTH + 1)])
    remaining = (1 << IRQ_BITS) - 1
    await expect(env, "IRQ_STATUS", remaining, "every event")
    sticky = await env.read(reg("STICKY"))

    async def irq_for(enable, label):
        await env.write_ok(reg("IRQ_ENABLE"), enable)
        await ClockCycles(dut.clk, 2)
        expected = bool(remaining & enable & 0x1FF)
        if int(dut.irq.value) != expected:
            env.fail(f"{label}: irq {dut.irq.value} with IRQ_STATUS {remaining:#x} and IRQ_ENABLE {enable:#x}")

    order = list(range(IRQ_BITS))
    rng.shuffle(order)
    for bit in [None] + order:
        if bit is not None:
            cleared = ~remaining & 0x1FF
            value = 1 << bit | (rng.getrandbits(IRQ_BITS) & cleared) | rng.getrandbits(23) << 9
            await env.write_ok(reg("IRQ_STATUS"), value)
            remaining &= ~(1 << bit)
            label = f"IRQ_STATUS bit {bit} cleared by {value:#x}"
        else:
            label = "every bit set"
        await expect(env, "IRQ_STATUS", remaining, label)
        await expect(env, "STICKY", sticky, label)
        await irq_for(0, f"{label}, no enable")
        for enable in range(IRQ_BITS):
            await irq_for(1 << enable, f"{label}, enable bit {enable}")
        for _ in range(3):
            await irq_for(rng.getrandbits(32), f"{label}, random enable")
    await env.write_ok(reg("IRQ_ENABLE"), 0)
    await env.check("irq_matrix", final=True)
    env.finish()


# what each refusal reason changes and leaves alone

def illegal_command(rng, reason, tag):
    """A random command that the push check refuses with the given reason."""
    while True:
        if reason == mm.REFUSE_OPCODE:
            opcode = rng.choice((0, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15))
            command = mm.Command(opcode | rng.getrandbits(4) << 4 | rng.getrandbits(12) << 12
                                 | rng.getrandbits(224) << 32)
        else:
            kind = rng.randrange(4)
            engine = (mm.ENG_DMA, mm.ENG_UNPACK_A, mm.ENG_MATH, mm.ENG_PACK)[kind]
            command = legal(rng, engine, 0)
            fields = {
                mm.REFUSE_FORMAT: {mm.OPC_UNPACK: [("in_fmt", rng.choice((6, 7)))],
                                   mm.OPC_MATH: [("opnd_fmt", 3), ("acc_fmt", rng.randrange(4))],
                                   mm.OPC_PACK: [("out_fmt", 7)]},
                mm.REFUSE_COUNT: {mm.OPC_DMA: [(rng.choice(("rows", "row_bytes")), 0)],
                                  mm.OPC_UNPACK: [("count", 0)],
                                  mm.OPC_MATH: [("passes", rng.choice((0, 5, 6, 7)))],
                                  mm.OPC_PACK: [(rng.choice(("m_count", "n_count")), rng.choice((0, 33, 63)))]},
                mm.REFUSE_ALIGN: {mm.OPC_DMA: [(rng.choice(("axi_addr", "spad_stride", "row_bytes")),
                                                16 * rng.randrange(64) + rng.randrange(1, 16))],
                                  mm.OPC_UNPACK: [(rng.choice(("spad_addr", "scale_addr")), rng.randrange(1, 16))],
                                  mm.OPC_PACK: [("row_stride", 64 + rng.randrange(1, 16))]},
            }[reason].get(command.opcode)
            if fields is None:
                continue
            value = command.value
            layout = mm.COMMAND_LAYOUTS[command.opcode]
            for name, field_value in fields:
                lsb, width = layout[name]
                value = value & ~(((1 << width) - 1) << lsb) | field_value << lsb
            command = mm.Command(value)
        command = with_tag(command, tag)
        if mm.validate(command, ROWS) == reason:
            return command


def legal(rng, engine, tag, slot=0, **head):
    """A short command of each list. Only the first unpacks release their region, so that the MATH commands,
    which release nothing, find bank 0 valid. The areas of loads, unpacks and packs are apart, and each load
    has its own 64 bytes, because two loads may write the scratchpad in either order."""
    if engine == mm.ENG_DMA:
        return mm.dma(dir_store=0, axi_addr=0x8000 + 0x40 * rng.randrange(16), spad_addr=0x8000 + 0x40 * slot,
                      row_bytes=64, rows=1, tag=tag, **head)
    if engine in (mm.ENG_UNPACK_A, mm.ENG_UNPACK_B):
        return mm.unpack(unit_b=int(engine == mm.ENG_UNPACK_B), in_fmt=mm.IN_BF16, row_stride=32, count=1,
                         k_steps=1, spad_addr=0x1000, tag=tag, **head)
    if engine == mm.ENG_MATH:
        return mm.math(passes=1, m_count=1, n_count=1, k_steps=1, acc_base=rng.randrange(4), tag=tag, **head)
    return mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=rng.choice((mm.OUT_FP32, mm.OUT_BF16)), m_count=1, n_count=1,
                   acc_base=rng.randrange(4), spad_addr=0x4000, row_stride=64, tag=tag, **head)


@cocotb.test()
async def refusal_effects(dut):
    """Random pushes of legal commands and of commands refused for each reason, with run set and the head of every
    list waiting on a semaphore, until the lists and the pool are full. After each push every register must hold
    what the Interface chapter gives: an accepted push changes POOL and QUEUE by the pool rule, a refusal changes
    only PUSH_STATUS, STICKY, IRQ_STATUS.illegal and ILLEGAL as its reason gives, and CMD keeps the staged words.
    Once the semaphore is released exactly the accepted commands must complete, in list order."""
    env = make_env(dut, "refusal_effects", backpressure=0.2)
    rng = env.rng
    await env.start()
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_ILLEGAL | 0x1F)
    # the first command of every list waits on SEM[7], and the first unpacks release their regions
    await env.push(mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, row_stride=32, count=1, k_steps=1, spad_addr=0x1000,
                             release_step=1, wait_en=1, wait_sem=7, tag=0x01))
    await env.push(mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, row_stride=32, count=1, k_steps=1, spad_addr=0x1000,
                             release_step=1, wait_en=1, wait_sem=7, tag=0x02))
    await env.push(legal(rng, mm.ENG_DMA, 0x03, wait_en=1, wait_sem=7))
    await env.push(legal(rng, mm.ENG_MATH, 0x04, wait_en=1, wait_sem=7))
    await env.push(legal(rng, mm.ENG_PACK, 0x05, wait_en=1, wait_sem=7))
    pool = PoolModel()
    for engine in (mm.ENG_UNPACK_A, mm.ENG_UNPACK_B, mm.ENG_DMA, mm.ENG_MATH, mm.ENG_PACK):
        pool.push(engine)
    last_tag = {engine: tag for engine, tag in zip((1, 2, 0, 3, 4), range(1, 6))}
    await ClockCycles(dut.clk, 20)
    expected = await state(env)
    for engine in range(5):
        if expected[("QUEUE", engine)] != pool.queue(engine):
            env.fail(f"QUEUE[{engine}] {expected[('QUEUE', engine)]:#x}, expected {pool.queue(engine):#x}")
    if expected[("STATUS", 0)] != STATUS_RUN:
        env.fail(f"STATUS {expected[('STATUS', 0)]:#x} with every head waiting, expected {STATUS_RUN:#x}")

    reasons = {reason: 0 for reason in (mm.REFUSE_NONE, mm.REFUSE_FULL, mm.REFUSE_OPCODE, mm.REFUSE_FORMAT,
                                        mm.REFUSE_COUNT, mm.REFUSE_ALIGN, mm.REFUSE_LIST_FULL)}
    tag = 0x10
    number = 0
    while reasons[mm.REFUSE_FULL] < 3 or min(reasons.values()) < 3:
        number += 1
        if number > 400:
            env.fail(f"the pushes did not reach every reason three times: {reasons}")
            break
        tag = (tag + 1) & 0xFF or 0x10
        if rng.random() < 0.35:
            intended = rng.choice((mm.REFUSE_OPCODE, mm.REFUSE_FORMAT, mm.REFUSE_COUNT, mm.REFUSE_ALIGN))
            command = illegal_command(rng, intended, tag)
        else:
            # the DMA list fills first, so the other lists then meet their own limits before the pool's
            engine = mm.ENG_DMA if pool.room(mm.ENG_DMA) and rng.random() < 0.85 else rng.randrange(5)
            command = legal(rng, engine, tag, slot=number)
            intended = None
        label = f"push {number} ({command})"
        for word, value in enumerate(command.words):
            expected[("CMD", word)] = value
        if intended is None:
            reason = pool.push(command.engine)
        else:
            reason = intended
        reasons[reason] += 1
        got = await env.push(command, retry=False)
        if got != reason:
            env.fail(f"{label}: reason {got}, expected {reason}")
            break
        if reason == mm.REFUSE_NONE:
            last_tag[command.engine] = tag
            for engine in range(5):
                expected[("QUEUE", engine)] = pool.queue(engine)
            expected[("POOL", 0)] = pool.free
        else:
            expected[("PUSH_STATUS", 0)] = reason
            if reason in (mm.REFUSE_FULL, mm.REFUSE_LIST_FULL):
                expected[("STICKY", 0)] |= STICKY_REFUSED
            else:
                if not expected[("STICKY", 0)] & STICKY_ILLEGAL:
                    expected[("ILLEGAL", 0)] = reason | command.opcode << 8 | tag << 16
                expected[("STICKY", 0)] |= STICKY_ILLEGAL
                expected[("IRQ_STATUS", 0)] |= IRQ_ILLEGAL
        seen = await state(env)
        changed = differences(expected, seen)
        if changed:
            env.fail(f"{label}, reason {reason}: {', '.join(changed[:6])}")
            expected = seen
        if int(dut.irq.value) != bool(seen[("IRQ_STATUS", 0)] & seen[("IRQ_ENABLE", 0)]):
            env.fail(f"{label}: irq {dut.irq.value} with IRQ_STATUS {seen[('IRQ_STATUS', 0)]:#x}")
        # the host clears the illegal record and interrupt now and then, so ILLEGAL is captured again
        if rng.random() < 0.2 and expected[("STICKY", 0)] & STICKY_ILLEGAL:
            await env.write_ok(reg("STICKY"), STICKY_ILLEGAL)
            env.sticky_host &= ~STICKY_ILLEGAL
            expected[("STICKY", 0)] &= ~STICKY_ILLEGAL
        if rng.random() < 0.2:
            await env.write_ok(reg("IRQ_STATUS"), IRQ_ILLEGAL)
            expected[("IRQ_STATUS", 0)] &= ~IRQ_ILLEGAL
    env.log.info("pushes by reason: %s, pool free %d, list counts %s", reasons, pool.free, pool.count)
    if pool.free:
        env.fail(f"the pushes left {pool.free} pool entries free; the case does not reach a full pool")

    # one post per head, after which exactly the accepted commands complete
    await env.sem_write(7, 5, 15)
    await env.wait_idle(limit=200_000)
    for engine in range(5):
        await expect(env, "LAST_TAG", VALID | last_tag[engine], "after the release", engine)
        if env.model.status.last_tag[engine] != last_tag[engine]:
            env.fail(f"the model's last tag of list {engine} is {env.model.status.last_tag[engine]}")
    await expect(env, "POOL", 64, "after the release")
    await expect(env, "SEM", 15 << 8, "after the release", index=7)
    await env.check("refusal_effects", final=True)
    env.finish()


# DMA completions held behind an earlier load and behind a post at max

async def push_changed(env, staged, command):
    """Writes only the staging words that differ from the last push, then rings the doorbell."""
    for word, value in enumerate(command.words):
        if staged[word] != value:
            await env.write_ok(reg("CMD", word), value)
            staged[word] = value
    if await env.write_checked(reg("DOORBELL"), 0):
        env.fail(f"push of {command} refused")
        return
    env.pushed.append((env.cycle, 0, command))
    env.model.push(command)


@cocotb.test()
async def held_completions(dut):
    """Three stores, two of them failing, finish while an earlier failing load waits for its R beats. None may
    complete, post, set LAST_TAG, raise done or log its error before the load. Once the load completes, the posts
    fill a semaphore with max 2, so the stores complete in queue order up to the one whose post is held, and the
    rest follow a host write of SEM. Every store is pushed by rewriting only the staging words that differ from
    the command before, so each push must take all eight words as staged."""
    env = make_env(dut, "held_completions", backpressure=0)
    await env.start()
    await env.preload([(0x10000, env.np_rng.integers(0, 256, 0x100, dtype=np.uint8).tobytes())])
    before = [await env.read(reg("LAST_TAG", engine)) for engine in range(5)]
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    await env.write_ok(reg("IRQ_ENABLE"), 0)
    # the model's SEM[2] keeps max 15, so it runs the stream to its end in one go
    if await env.write_checked(reg("SEM", 2), 2 << 8):
        env.fail("SEM[2] write of value 0, max 2 refused")
    for start, end, resp in ((0x60120, 0x60140, mm.RESP_DECERR), (0x70000, 0x70040, mm.RESP_SLVERR),
                             (0x70220, 0x70240, mm.RESP_SLVERR)):
        env.axi.errors.ranges.append((start, end, resp))
        env.model.add_axi_error(start, end, resp)
    post = {"post_en": 1, "post_sem": 2, "irq": 1}
    first = mm.dma(dir_store=0, axi_addr=0x60000, spad_addr=0x20000, row_bytes=0x100, rows=2, axi_stride=0x100,
                   spad_stride=0x100, tag=0x61, **post)
    stores = [mm.dma(dir_store=1, axi_addr=0x70000 + 0x100 * number, spad_addr=0x10000 + 0x40 * number,
                     row_bytes=0x40, rows=1, tag=0x62 + number, **post) for number in range(3)]
    last = mm.dma(dir_store=0, axi_addr=0x61000, spad_addr=0x21000, row_bytes=0x40, rows=1, irq=1, tag=0x65)

    gate = ReadGate(env)
    watch = PortWatch(env)
    gate.closed = True
    staged = [await env.read(reg("CMD", word)) for word in range(mm.CMD_WORDS)]
    for command in [first] + stores + [last]:
        await push_changed(env, staged, command)
    for _ in range(200):
        if watch.count()["b"] >= len(stores):
            break
        await ClockCycles(dut.clk, 4)
    else:
        env.fail(f"handshakes {watch.count()}: the stores never received their B responses")
    await ClockCycles(dut.clk, 50)
    label = "stores answered, the load's R beats held"
    for engine in range(5):
        await expect(env, "LAST_TAG", before[engine], label, engine)
    await expect(env, "SEM", 2 << 8, label, index=2)
    await expect(env, "IRQ_STATUS", 0, label)
    await expect(env, "STICKY", 0, label)
    await expect(env, "DMA_ERR_STATUS", 0, label)
    await expect(env, "STATUS", STATUS_RUN, label)

    gate.closed = False
    await ClockCycles(dut.clk, 300)
    label = "the load complete, the second store's post held"
    await expect(env, "LAST_TAG", VALID | 0x62, label)
    await expect(env, "SEM", 2 | 2 << 8, label, index=2)
    await expect(env, "IRQ_STATUS", IRQ_DONE_DMA | IRQ_DMA_ERROR, label)
    await expect(env, "STICKY", STICKY_DMA_ERROR, label)
    await expect(env, "STATUS", STATUS_RUN, label)
    # tag, first error response and AxADDR of the first failing burst, by the AXI manager rules
    expected_records = [(0x61, mm.RESP_DECERR, 0x60100), (0x62, mm.RESP_SLVERR, 0x70000),
                        (0x64, mm.RESP_SLVERR, 0x70200)]
    await expect(env, "DMA_ERR_STATUS", 2, label)
    info, low = await env.read(reg("DMA_ERR_INFO")), await env.read(reg("DMA_ERR_ADDR_LO"))
    if (info & 0xFF, info >> 8 & 3, low) != expected_records[0]:
        env.fail(f"{label}: oldest record INFO {info:#x} ADDR_LO {low:#x}, expected {expected_records[0]}")

    if await env.write_checked(reg("SEM", 2), 2 << 8):
        env.fail("second SEM[2] write of value 0, max 2 refused")
    await env.wait_idle(limit=5000)
    label = "SEM[2] written with room for two posts"
    await expect(env, "LAST_TAG", VALID | 0x65, label)
    await expect(env, "SEM", 2 | 2 << 8, label, index=2)
    seen = [tuple(record.__dict__.values()) for record in env.model.status.dma_errors]
    if seen != expected_records:
        env.fail(f"the model's error records {seen}, expected {expected_records}")
    for number, record in enumerate(expected_records):
        info, low = await env.read(reg("DMA_ERR_INFO")), await env.read(reg("DMA_ERR_ADDR_LO"))
        if (info & 0xFF, info >> 8 & 3, low) != record:
            env.fail(f"record {number}: INFO {info:#x} ADDR_LO {low:#x}, expected tag {record[0]:#x}, response "
                     f"{record[1]} and address {record[2]:#x}")
        await env.write_ok(reg("DMA_ERR_POP"), 1)
    await expect(env, "DMA_ERR_STATUS", 0, "every record popped")
    watch.task.cancel()
    await env.sem_write(2, 0, 15)
    await env.check("held_completions", final=True)
    env.finish()


# bits set by hardware and cleared by the host in one cycle

def fp8_tile(element):
    """One E4M3 element at row 3, column 7 of a tile of zeros."""
    tile = np.zeros((16, 16), dtype=np.uint8)
    tile[3, 7] = element
    return tile.tobytes()


async def numeric_sweeps(env, trace):
    """STICKY.overflow, flush, scale_sat and fp8_flush, and IRQ_STATUS.numeric, each cleared at offsets -3 to +3
    from the event that sets it."""
    dut = env.dut
    loads, _ = numeric_program(0x10000)
    scales = bytes([0xFE] * 16 + [0x00] * 16)
    await env.preload(loads + [(0x20000, fp8_tile(0x7E)), (0x20100, fp8_tile(0x08)), (0x20200, scales)])
    tags = iter(range(0x20, 0x10000))

    def elementwise(op, a_addr, b_addr):
        # unpacker B waits for unpacker A, so no two requesters meet in a bank and every run has one timing
        return [
            mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=a_addr, row_stride=32, count=1,
                      k_steps=1, post_en=1, post_sem=4, tag=next(tags) & 0xFF),
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=b_addr, row_stride=32, count=1,
                      k_steps=1, wait_en=1, wait_sem=4, tag=next(tags) & 0xFF),
            mm.math(op=op, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                    m_count=1, n_count=1, k_steps=1, acc_base=2, tag=next(tags) & 0xFF),
        ]

    def fp8(spad_addr, scale_addr):
        return [mm.unpack(unit_b=0, in_fmt=mm.IN_E4M3, spad_addr=spad_addr, row_stride=16, count=1, k_steps=1,
                          scale_addr=scale_addr, tag=next(tags) & 0xFF)]

    # 2^100 squared overflows and 1.5 x 2^-126 - 2^-126 is flushed (numeric_program), 448 x 2^127 saturates the
    # scaled exponent and 2^-6 x 2^-127 falls below it
    events = (("overflow", STICKY_OVERFLOW, lambda: elementwise(mm.ELWMUL, 0x10000, 0x11000)),
              ("flush", STICKY_FLUSH, lambda: elementwise(mm.ELWADD, 0x10200, 0x11000 + 32 * ROWS)),
              ("scale_sat", STICKY_SCALE_SAT, lambda: fp8(0x20000, 0x20200)),
              ("fp8_flush", STICKY_FP8_FLUSH, lambda: fp8(0x20100, 0x20210)))
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_NUMERIC)
    for name, sticky_bit, commands in events:
        async def attempt(register, bit, offset, settle):
            """The event's edge after run, and the bit after a W1C at offset from it (None without one)."""
            await env.write_ok(reg("CTRL"), 0)
            await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
            await env.push_all(commands())
            run = await set_run(env, CTRL_RUN)
            if settle is not None:
                access = await write_at(env, run + settle + offset, reg(register), bit)
                if access is None or access.error:
                    env.fail(f"{name}: the W1C of {register} could not be set up {offset:+d} cycles from the event")
            await env.wait_idle()
            await ClockCycles(dut.clk, 4)
            rise = trace.rise(run)
            if rise is None:
                env.fail(f"{name}: irq never rose")
                return None, None
            return rise - 1 - run, bool(await env.read(reg(register)) & bit)

        settle, bit = await attempt("STICKY", sticky_bit, 0, None)
        if settle is None:
            continue
        env.log.info("%s: event %d cycles after run was set", name, settle)
        if not bit:
            env.fail(f"{name}: the event did not set its STICKY bit")
        if settle < 5:
            env.fail(f"{name}: the event comes {settle} cycles after run, too early for a W1C three cycles before it")
            continue
        for register, bit_cleared in (("STICKY", sticky_bit), ("IRQ_STATUS", IRQ_NUMERIC)):
            outcomes = []
            for offset in range(-3, 4):
                edge, bit = await attempt(register, bit_cleared, offset, settle)
                if edge is None:
                    continue
                outcomes.append(int(bit))
                if edge != settle:
                    env.fail(f"{name}, W1C of {register} at {offset:+d}: the event came {edge} cycles after run, "
                             f"{settle} before, so the W1C did not fall where intended")
                elif bit != (offset <= 0):
                    env.fail(f"{name}: {register} bit {int(bit)} after a W1C {offset:+d} cycles from the event "
                             f"({side(offset)} its cycle), expected {int(offset <= 0)}")
            env.log.info("%s: %s after W1C at -3 to +3: %s", name, register, outcomes)
        await env.write_ok(reg("STICKY"), sticky_bit)
        setattr(env.model.status, name, False)


async def error_log_sweeps(env, trace):
    """With the error log full, DMA_ERR_POP[1] and W1C writes of IRQ_STATUS.err_overflow and dma_error at offsets
    -3 to +3 from the drop of a record. The dropped count must read 1 after an earlier clear and 0 after a later
    one."""
    dut = env.dut
    await env.run_stream([failing_load(env, index, tag=0x40 + index) for index in range(LOG_DEPTH)])
    await expect(env, "DMA_ERR_STATUS", LOG_DEPTH, "eight failed loads")
    tags = iter(range(0x60, 0x100))
    sweeps = (("overflow flag", IRQ_LOG_OVERFLOW, "DMA_ERR_POP", 2, "DMA_ERR_STATUS", LOG_OVERFLOW),
              ("err_overflow", IRQ_LOG_OVERFLOW, "IRQ_STATUS", IRQ_LOG_OVERFLOW, "IRQ_STATUS", IRQ_LOG_OVERFLOW),
              ("dma_error", IRQ_DMA_ERROR, "IRQ_STATUS", IRQ_DMA_ERROR, "IRQ_STATUS", IRQ_DMA_ERROR))
    for name, enable, register, value, result, bit in sweeps:
        await env.write_ok(reg("IRQ_ENABLE"), enable)

        async def attempt(offset, settle):
            """The drop's edge after run, and the register read after a clear at offset from it."""
            await env.write_ok(reg("CTRL"), 0)
            await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
            await env.write_ok(reg("DMA_ERR_POP"), 2)
            tag = next(tags)
            await env.push(failing_load(env, LOG_DEPTH + tag % 32, tag=tag))
            run = await set_run(env, CTRL_RUN)
            if settle is not None:
                access = await write_at(env, run + settle + offset, reg(register), value)
                if access is None or access.error:
                    env.fail(f"{name}: the clear could not be set up {offset:+d} cycles from the drop")
            await env.wait_idle()
            # the record follows the completion by a cycle, and irq follows IRQ_STATUS by one more
            await ClockCycles(dut.clk, 4)
            rise = trace.rise(run)
            if rise is None:
                env.fail(f"{name}: irq never rose")
                return None, None
            return rise - 1 - run, await env.read(reg(result))

        settle, seen = await attempt(0, None)
        if settle is None:
            continue
        env.log.info("%s: drop %d cycles after run was set", name, settle)
        if not seen & bit:
            env.fail(f"{name}: the dropped record did not set the bit ({result} {seen:#x})")
        if settle < 5:
            env.fail(f"{name}: the drop comes {settle} cycles after run, too early for a clear three cycles before it")
            continue
        outcomes = []
        for offset in range(-3, 4):
            edge, seen = await attempt(offset, settle)
            if edge is None:
                continue
            outcomes.append(f"{seen:#x}")
            if edge != settle:
                env.fail(f"{name}, clear at {offset:+d}: the drop came {edge} cycles after run, {settle} before, so "
                         f"the clear did not fall where intended")
            elif bool(seen & bit) != (offset <= 0):
                env.fail(f"{name}: {result} {seen:#x} after a clear {offset:+d} cycles from the drop "
                         f"({side(offset)} its cycle), expected bit {bit:#x} {int(offset <= 0)}")
            elif result == "DMA_ERR_STATUS" and offset and seen >> 16 != int(offset < 0):
                env.fail(f"{name}: dropped count {seen >> 16} after a clear {offset:+d} cycles from the drop, "
                         f"expected {int(offset < 0)}")
        env.log.info("%s: %s after a clear at -3 to +3: %s", name, result, outcomes)
    for _ in range(LOG_DEPTH):
        await env.write_ok(reg("DMA_ERR_POP"), 1)


@cocotb.test()
async def clear_races(dut):
    """A bit set by hardware and cleared by the host in one cycle stays set. STICKY.overflow, flush, scale_sat and
    fp8_flush, IRQ_STATUS.numeric, err_overflow and dma_error, and the error log's overflow flag are each cleared
    by a write set up from three cycles before to three cycles after the event that sets them, timed by irq.
    Cleared in the event's cycle or earlier the bit must read 1, and cleared later 0."""
    env = make_env(dut, "clear_races", backpressure=0)
    await env.start()
    trace = IrqTrace(env)
    await numeric_sweeps(env, trace)
    await error_log_sweeps(env, trace)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.check("clear_races", final=True, status=False)
    env.finish()


# refused host requests in the cycles of an engine's post and wait

@cocotb.test()
async def refused_host_race(dut):
    """An unpack posts semaphore 3, on which a queued load waits. Host writes of SEM[3] and SEM_POST refused for
    a value above max, for their strobes or for their address are set up from three cycles before the post to four
    after it, so that whatever cycle a request meets the engines in, one falls in the post's cycle and one in the
    wait's. Each must answer PSLVERR and change nothing: the post, the load's first AR request and SEM[3] must be
    those of a run without a host request."""
    env = make_env(dut, "refused_host_race", backpressure=0)
    await env.start()
    sem = 3
    await env.preload([(0x4000, matrix_image(np.full((16, 16), BF16_ONE), 2, 32))])
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_DONE_UNPACK_A)
    trace = IrqTrace(env)
    tags = iter(range(0x20, 0x100))

    async def attempt(request, offset, settle):
        """The post's and the first AR request's edges after run, SEM[3] and the host's PSLVERR."""
        await env.write_ok(reg("CTRL"), 0)
        await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
        tag = next(tags)
        unpack = mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, spad_addr=0x4000, row_stride=32, count=1, k_steps=1, irq=1,
                           post_en=1, post_sem=sem, tag=tag)
        load = mm.dma(dir_store=0, axi_addr=0x9000, spad_addr=0x20000, row_bytes=32, rows=1, wait_en=1,
                      wait_sem=sem, tag=tag)
        for command in (load, unpack):
            await env.push(command)
        first_ar = FirstRequest(env, 0x9000)
        run = await set_run(env, CTRL_RUN)
        error = None
        if request is not None:
            address, data, strb = request
            if not env.apb.idle:
                await env.apb.wait()
            edge = run + settle + offset
            while env.cycle < edge - 1:
                await ClockCycles(dut.clk, 1)
            if env.cycle != edge - 1:
                env.fail(f"request {request} could not be set up {offset:+d} cycles from the post")
                return None
            access = await ApbAccess(env, address, write=True, data=data, strb=strb).run()
            if access.setup_edge != edge:
                env.fail(f"request {request} set up at edge {access.setup_edge - run} after run, intended "
                         f"{edge - run}")
            error = access.error
        await env.wait_idle()
        await ClockCycles(dut.clk, 4)
        post = trace.rise(run)
        if post is None or first_ar.cycle is None:
            env.fail(f"tag {tag:#x}: unpack done {post}, load request {first_ar.cycle}")
            return None
        return post - 1 - run, first_ar.cycle - run, await env.read(reg("SEM", sem)), error

    baseline = await attempt(None, 0, None)
    if baseline is None:
        env.finish()
        return
    settle, request_delay, value, _ = baseline
    env.log.info("post %d and first AR %d cycles after run, SEM[3] %#x", settle, request_delay, value)
    if settle < 5 or value != 15 << 8:
        env.fail(f"baseline: post {settle} cycles after run, SEM[3] {value:#x}; the case does not fit the sweep")
        env.finish()
        return
    requests = (("SEM[3] with value above max", reg("SEM", sem), 9 | 8 << 8, 0xF),
                ("SEM[3] with PSTRB 0x3", reg("SEM", sem), 5 | 15 << 8, 0x3),
                ("SEM[3] + 2", reg("SEM", sem) + 2, 5 | 15 << 8, 0xF),
                ("SEM_POST with PSTRB 0x1", reg("SEM_POST"), sem, 0x1),
                ("SEM_POST + 1", reg("SEM_POST") + 1, sem, 0xF))
    for label, address, data, strb in requests:
        outcomes = []
        for offset in range(-3, 5):
            seen = await attempt((address, data, strb), offset, settle)
            if seen is None:
                continue
            outcomes.append(seen[:2])
            if seen != (settle, request_delay, value, True):
                env.fail(f"{label} set up {offset:+d} cycles from the post: post {seen[0]}, first AR {seen[1]}, "
                         f"SEM[3] {seen[2]:#x}, PSLVERR {seen[3]}, expected {settle}, {request_delay}, {value:#x} "
                         f"and PSLVERR")
        env.log.info("%s at -3 to +4: post and first AR %s", label, outcomes)
    await env.check("refused_host_race", final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_spec(testcase):
    run_top_level("test_control_spec", testcase, SEEDS[testcase], ROWS)


def test_address_decode():
    run_spec("address_decode")


def test_register_fields():
    run_spec("register_fields")


def test_halt_events():
    run_spec("halt_events")


def test_irq_matrix():
    run_spec("irq_matrix")


def test_refusal_effects():
    run_spec("refusal_effects")


def test_held_completions():
    run_spec("held_completions")


def test_clear_races():
    run_spec("clear_races")


def test_refused_host_race():
    run_spec("refused_host_race")


def test_halt_before_waiter():
    run_spec("halt_before_waiter")
