import json
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_HALT_ON_ERROR, CTRL_RUN, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import matrix_image  # noqa: E402
from test_control_rules import ApbAccess, IrqTrace, push_raw  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "races.json").read_text())
ROWS = streams.ROWS
VALID = 1 << 31
STATUS_HALTED = env_module.STATUS_HALTED
STICKY_NAN_INF, STICKY_DMA_ERROR, STICKY_PACK_SAT = 1, 1 << 5, 1 << 8
IRQ_DONE_UNPACK_A, IRQ_DMA_ERROR, IRQ_NUMERIC = 1 << 1, 1 << 5, 1 << 7
BF16_ONE, BF16_NAN, BF16_1000 = 0x3F80, 0x7FC0, 0x447A
# CTRL writes from the edge that accepts the failing R beat to this many cycles after it
HALT_WINDOW = 12


def make_env(dut, name):
    return MxuEnv(dut, CASES[name]["seed"], name=name, rows=ROWS, backpressure=0, watchdog_cycles=60_000)


async def write_at(env, edge, address, data):
    """A write whose setup cycle ends at the given edge, or None when that edge cannot be reached."""
    if not env.apb.idle:
        await env.apb.wait()
    await FallingEdge(env.dut.clk)
    while env.cycle < edge - 1:
        await FallingEdge(env.dut.clk)
    if env.cycle != edge - 1:
        return None
    return await ApbAccess(env, address, write=True, data=data, strb=0xF).run(at_falling_edge=True)


async def set_run(env, value):
    """Writes CTRL on the pins and returns the edge at which the write takes effect."""
    access = await ApbAccess(env, reg("CTRL"), write=True, data=value, strb=0xF).run()
    if access.error:
        env.fail(f"CTRL write {value:#x} answered PSLVERR")
    return access.setup_edge


def side(offset):
    return "before" if offset < 0 else "in" if offset == 0 else "after"


class FirstRequest:
    """The first cycle in which ARVALID is high with a given address."""

    def __init__(self, env, address):
        self.env, self.address, self.cycle = env, address, None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while self.cycle is None:
            await FallingEdge(dut.clk)
            if str(dut.m_axi_arvalid.value) == "1" and int(dut.m_axi_araddr.value) == self.address:
                self.cycle = self.env.cycle


# a DMA error that halts the engine in the cycle of a CTRL write

def halt_outcome(written, offset, halt):
    """CTRL and STATUS.halted after a CTRL write and a halt by a DMA error, at the given edges."""
    ctrl, halted = CTRL_RUN | CTRL_HALT_ON_ERROR, False
    for edge in range(min(offset, halt), max(offset, halt) + 1):
        new_ctrl, new_halted = ctrl, halted
        if edge == offset:
            new_ctrl, new_halted = written, False
        # the halt takes effect over a CTRL write of the same cycle
        if edge == halt and ctrl & CTRL_HALT_ON_ERROR:
            new_ctrl, new_halted = new_ctrl & ~CTRL_RUN, True
        ctrl, halted = new_ctrl, new_halted
    return ctrl, halted


@cocotb.test()
async def halt_race(dut):
    """A CTRL write set up 0 to 12 cycles after the R beat of a failing load. Writing run and halt_on_error
    leaves the engine halted up to the halt's cycle and running after it, and writing run alone halts only in the
    halt's cycle, where the halt takes effect over the write."""
    env = make_env(dut, "halt_race")
    await env.start(run=False)
    env.axi.errors.ranges.append((0x40000, 0x40020, mm.RESP_SLVERR))
    env.model.add_axi_error(0x40000, 0x40020, mm.RESP_SLVERR)
    observed = {}
    tags = iter(range(0x20, 0x100))

    async def attempt(written, offset):
        await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
        tag = next(tags)
        load = mm.dma(dir_store=0, axi_addr=0x40000, spad_addr=0x8000, row_bytes=32, rows=1, tag=tag)
        for word, value in enumerate(load.words):
            await env.write_ok(reg("CMD", word), value)

        # ring, then find the edge that accepts the R beat
        env.model.push(load)
        doorbell = await ApbAccess(env, reg("DOORBELL"), write=True, strb=0xF).run()
        if doorbell.error:
            env.fail(f"DOORBELL of tag {tag:#x} refused")
        for _ in range(500):
            await FallingEdge(dut.clk)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                break
        else:
            env.fail(f"tag {tag:#x}: no R beat")
            return
        beat = env.cycle + 1
        if offset == 0:
            access = await ApbAccess(env, reg("CTRL"), write=True, data=written, strb=0xF).run(at_falling_edge=True)
        else:
            access = await write_at(env, beat + offset, reg("CTRL"), written)
        if access is None or access.setup_edge != beat + offset or access.error:
            env.fail(f"CTRL write {written:#x} could not be set up {offset} cycles after the R beat")
            return
        await env.wait_idle()
        ctrl = await env.read(reg("CTRL"))
        status = await env.read(reg("STATUS"))
        observed[written, offset] = (ctrl, bool(status & STATUS_HALTED))

        # the failing load completes and logs its record either way
        record = env.model.status.dma_errors[-1]
        info = await env.read(reg("DMA_ERR_INFO"))
        address = await env.read(reg("DMA_ERR_ADDR_LO"))
        tag_seen = await env.read(reg("LAST_TAG", 0))
        if (info & 0xFF, info >> 8 & 3, address, tag_seen) != (record.tag, record.resp, record.addr, VALID | tag):
            env.fail(f"tag {tag:#x}: DMA_ERR_INFO {info:#x}, DMA_ERR_ADDR_LO {address:#x}, LAST_TAG {tag_seen:#x}")
        await env.write_ok(reg("DMA_ERR_POP"), 1)
        await env.write_ok(reg("IRQ_STATUS"), 0x1FF)

    written_values = (CTRL_RUN | CTRL_HALT_ON_ERROR, CTRL_RUN)
    for written in written_values:
        for offset in range(HALT_WINDOW + 1):
            await attempt(written, offset)
    if len(observed) != len(written_values) * (HALT_WINDOW + 1):
        env.finish()
        return

    # the halt's cycle is the one offset that explains every outcome
    fits = [halt for halt in range(-2, HALT_WINDOW + 3)
            if all(halt_outcome(written, offset, halt) == seen for (written, offset), seen in observed.items())]
    for (written, offset), (ctrl, halted) in sorted(observed.items()):
        where = ", ".join(f"{side(offset - halt)} the halt at +{halt}" for halt in fits) or "no halt cycle fits"
        env.log.info("CTRL %#x written %2d cycles after the R beat, %s: CTRL %#x, halted %d", written, offset, where,
                     ctrl, halted)
    for halt in range(HALT_WINDOW + 1):
        wrong = [(written, offset) for (written, offset), seen in observed.items()
                 if halt_outcome(written, offset, halt) != seen]
        env.log.info("a halt at +%d leaves %d of %d outcomes unexplained", halt, len(wrong), len(observed))
    if len(fits) != 1:
        env.fail(f"halt cycles that explain every outcome: {fits}, expected exactly one")
    elif not 0 < fits[0] < HALT_WINDOW:
        env.fail(f"the halt at +{fits[0]} lies at the edge of the window, so the sweep does not cross it")
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.check("halt_race", final=True, status=False)
    env.finish()


# host semaphore requests in the cycle of an engine's post and of an engine's wait

def semaphore_run(start, host, host_edge, post_edge, horizon=10):
    """The semaphore rules of the Interface chapter applied cycle by cycle.

    An engine post is requested from post_edge on, an engine wait throughout, and one host request (("post",) or
    ("write", value, max)) takes effect at host_edge. Returns the host's answer, the grant edges of the post and the
    wait, and the value and max at the end.
    """
    value, maximum = start
    answer = post_grant = wait_grant = None
    for edge in range(min(host_edge, post_edge) - 1, post_edge + horizon):
        waits = int(wait_grant is None)
        posts = int(post_grant is None and edge >= post_edge)
        request = host if edge == host_edge else None
        if request and request[0] == "write" and request[1] <= request[2]:
            answer = True
            granted_waits, granted_posts = 0, min(posts, request[2] - request[1])
            value, maximum = request[1] + granted_posts, request[2]
        else:
            granted_waits = min(waits, value)
            granted_posts = min(posts, maximum - value)
            host_post = 0
            if request and request[0] == "post":
                answer = granted_posts < maximum - value
                host_post = int(answer)
            elif request:
                answer = False
            value += granted_posts - granted_waits + host_post
        if granted_posts:
            post_grant = edge
        if granted_waits:
            wait_grant = edge
    return answer, post_grant, wait_grant, value, maximum


@cocotb.test()
async def semaphore_race(dut):
    """An unpack posts semaphore 3, on which a load waits, and host writes of SEM[3] and host posts are set up from
    three cycles before to three cycles after the post. Every answer, the cycles of the post and the wait, and the
    value left must follow the semaphore rules for one fixed delay of each kind of host request, so that the sweep
    places a request in the post's cycle and one in the wait's."""
    env = make_env(dut, "semaphore_race")
    await env.start()
    sem = 3
    await env.preload([(0x4000, matrix_image(np.full((16, 16), BF16_ONE), 2, 32))])
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_DONE_UNPACK_A)
    trace = IrqTrace(env)
    head_unpack = dict(unit_b=0, in_fmt=mm.IN_BF16, spad_addr=0x4000, row_stride=32, count=1, k_steps=1, irq=1)
    head_load = dict(dir_store=0, axi_addr=0x9000, spad_addr=0x20000, row_bytes=32, rows=1)
    tags = iter(range(0x20, 0x100))

    async def attempt(start, host, offset, settle):
        """Returns the host's answer, the post and the wait relative to the baseline, and SEM[3], or None."""
        await env.write_ok(reg("CTRL"), 0)
        await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
        await env.sem_write(sem, *start)
        tag = next(tags)
        unpack = mm.unpack(post_en=1, post_sem=sem, tag=tag, **head_unpack)
        load = mm.dma(wait_en=1, wait_sem=sem, tag=tag, **head_load)
        for command in (load, unpack):
            if await push_raw(env, command) != mm.REFUSE_NONE:
                env.fail(f"push of {command} refused")
            # the model moves the data, and the rules above decide the semaphore
            env.model.push(mm.from_words([command.words[0] & ~0x1FF0] + command.words[1:]))
        request = FirstRequest(env, head_load["axi_addr"])
        run = await set_run(env, CTRL_RUN)
        answer = None
        if host is not None and settle is not None:
            edge = run + settle[0] + offset
            if host[0] == "post":
                access = await write_at(env, edge, reg("SEM_POST"), sem)
            else:
                access = await write_at(env, edge, reg("SEM", sem), host[1] | host[2] << 8)
            if access is None:
                env.fail(f"{host} could not be set up {offset:+d} cycles from the post")
                return None
            answer = not access.error
        await env.wait_idle()
        value = await env.read(reg("SEM", sem))
        post = trace.rise(run)
        if post is None or request.cycle is None:
            env.fail(f"tag {tag:#x}: unpack done {post}, load request {request.cycle}")
            return None
        post, wait = post - 1 - run, request.cycle - run
        if settle is not None:
            post, wait = post - settle[0], wait - settle[1]
        return answer, post, wait, value & 0xF, value >> 8 & 0xF

    # baseline, from which the post's cycle and the load's request delay are taken
    baseline = await attempt((0, 15), None, 0, None)
    if baseline is None:
        env.finish()
        return
    settle = baseline[1:3]
    env.log.info("unpack done %d and load request %d cycles after run was set", *settle)
    if settle[0] < 5:
        env.fail(f"the post comes {settle[0]} cycles after run, too early for a host request three cycles before it")
        env.finish()
        return

    cases = ((("write", 2, 15), (0, 15)), (("write", 1, 1), (0, 15)), (("post",), (0, 1)), (("post",), (0, 2)))
    observed = {}
    for host, start in cases:
        for offset in range(-3, 4):
            seen = await attempt(start, host, offset, settle)
            if seen is not None:
                observed[host, start, offset] = seen

    def expected(host, start, edge):
        answer, post_grant, wait_grant, value, maximum = semaphore_run(start, host, edge, 0)
        return answer, post_grant, wait_grant - 1, value, maximum

    # SEM and SEM_POST hold PREADY low while the request is decided, so the cycle in which each kind meets the
    # engines is found as the one delay after its setup cycle that explains every outcome
    for kind in ("write", "post"):
        runs = {key: seen for key, seen in observed.items() if key[0][0] == kind}
        fits = [delay for delay in range(-1, 5)
                if all(expected(host, start, offset + delay) == seen for (host, start, offset), seen in runs.items())]
        for (host, start, offset), seen in runs.items():
            meets = ", ".join({0: "meets the post", 1: "meets the wait"}.get(offset + delay, "meets neither")
                              for delay in fits) or "no delay fits"
            env.log.info("%s from %s, set up %+d cycles from the post, %s: answer %s, post %+d, wait %+d, SEM %d/%d",
                         host, start, offset, meets, *seen)
        for delay in range(-1, 5):
            wrong = [(host, start, offset, seen, expected(host, start, offset + delay))
                     for (host, start, offset), seen in runs.items() if expected(host, start, offset + delay) != seen]
            env.log.info("host %s %+d cycles after its setup cycle leaves %d of %d outcomes unexplained, first %s",
                         kind, delay, len(wrong), len(runs), wrong[:1])
        if len(fits) != 1:
            env.fail(f"host {kind}: delays that explain every outcome {fits}, expected exactly one")
        elif not (-3 <= -fits[0] and 1 - fits[0] <= 3):
            env.fail(f"host {kind}: a delay of {fits[0]} puts the post or the wait outside the sweep")
        else:
            env.log.info("a host %s meets the engines %d cycles after the edge that ends its setup cycle", kind,
                         fits[0])
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.check("semaphore_race", final=True, status=False)
    env.finish()


# a STICKY bit set by hardware in the cycle of its W1C

@cocotb.test()
async def sticky_race(dut):
    """STICKY.dma_error, nan_inf and pack_sat cleared by the host from three cycles before to three cycles after the
    event that sets them, timed by the IRQ_STATUS bit that the same event sets. Cleared in the event's cycle or
    earlier the bit must read 1, and cleared later 0."""
    env = make_env(dut, "sticky_race")
    await env.start()
    tile = np.full((16, 16), BF16_ONE)
    tile[5, 9] = BF16_NAN
    large = np.full((16, 16), BF16_ONE)
    large[1, 3] = BF16_1000
    await env.preload([(0x4000, matrix_image(tile, 2, 32)), (0x6000, matrix_image(large, 2, 32)),
                       (0x7000, matrix_image(np.zeros((ROWS, 16)), 2, 32))])

    # one slot of accumulator block 0 above the largest E4M3 value
    await env.run_stream([
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x6000, row_stride=32, count=1, k_steps=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x7000, row_stride=32, count=1, k_steps=1),
        mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                m_count=1, n_count=1, k_steps=1),
    ])
    env.axi.errors.ranges.append((0x40000, 0x40020, mm.RESP_SLVERR))
    env.model.add_axi_error(0x40000, 0x40020, mm.RESP_SLVERR)
    trace = IrqTrace(env)
    tags = iter(range(0x20, 0x100))

    def dma_error():
        return mm.dma(dir_store=0, axi_addr=0x40000, spad_addr=0x8000, row_bytes=32, rows=1, tag=next(tags))

    def nan_inf():
        return mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, spad_addr=0x4000, row_stride=32, count=1, k_steps=1,
                         tag=next(tags))

    def pack_sat():
        return mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E4M3, m_count=1, n_count=1, spad_addr=0x30000,
                       row_stride=16, tag=next(tags))

    events = (("dma_error", STICKY_DMA_ERROR, IRQ_DMA_ERROR, dma_error),
              ("nan_inf", STICKY_NAN_INF, IRQ_NUMERIC, nan_inf),
              ("pack_sat", STICKY_PACK_SAT, IRQ_NUMERIC, pack_sat))
    for name, sticky_bit, irq_bit, command in events:
        await env.write_ok(reg("IRQ_ENABLE"), irq_bit)

        async def attempt(offset, settle):
            """The event's edge after run, and the bit after a W1C at offset from it (None without one)."""
            await env.write_ok(reg("CTRL"), 0)
            await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
            await env.push(command())
            run = await set_run(env, CTRL_RUN)
            if settle is not None:
                access = await write_at(env, run + settle + offset, reg("STICKY"), sticky_bit)
                if access is None or access.error:
                    env.fail(f"{name}: the W1C could not be set up {offset:+d} cycles from the event")
            await env.wait_idle()
            if name == "dma_error":
                await env.write_ok(reg("DMA_ERR_POP"), 1)
            rise = trace.rise(run)
            if rise is None:
                env.fail(f"{name}: irq never rose")
                return None, None
            return rise - 1 - run, bool(await env.read(reg("STICKY")) & sticky_bit)

        settle, bit = await attempt(0, None)
        if settle is None:
            continue
        env.log.info("%s: event %d cycles after run was set", name, settle)
        if not bit:
            env.fail(f"{name}: the event did not set its STICKY bit")
        if settle < 5:
            env.fail(f"{name}: the event comes {settle} cycles after run, too early for a W1C three cycles before it")
            continue

        # the offsets rise, so the bit is set before every W1C that comes ahead of the event
        for offset in range(-3, 4):
            edge, bit = await attempt(offset, settle)
            if edge is None:
                continue
            env.log.info("%s: W1C %+d cycles from the event (%s its cycle): bit %d", name, offset, side(offset), bit)
            if edge != settle:
                env.fail(f"{name}, W1C at {offset:+d}: the event came {edge} cycles after run, {settle} before, so the "
                         f"W1C did not fall where intended")
            elif bit != (offset <= 0):
                env.fail(f"{name}: STICKY bit {int(bit)} after a W1C {offset:+d} cycles from the event that sets it, "
                         f"expected {int(offset <= 0)}")
        await env.write_ok(reg("STICKY"), sticky_bit)
        setattr(env.model.status, name, False)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.check("sticky_race", final=True, status=False)
    env.finish()


# pytest entry points, on the build of test_top

def run_race(testcase):
    run_top_level("test_races", testcase, CASES[testcase]["seed"], ROWS)


def test_halt_race():
    run_race("halt_race")


def test_semaphore_race():
    run_race("semaphore_race")


def test_sticky_race():
    run_race("sticky_race")
