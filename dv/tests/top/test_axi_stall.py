import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_streams as streams  # noqa: E402
from mxu_env import MxuEnv, pauses  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402

mm = streams.mm
SEED = 2212
AXI_OUT = 0x180000


async def watch_address_channel(env, prefix):
    """Fails on an address channel whose VALID or payload changes before its handshake (AXI4 A3.2.1)."""
    dut = env.dut
    valid, ready = getattr(dut, f"{prefix}valid"), getattr(dut, f"{prefix}ready")
    payload = [getattr(dut, f"{prefix}{name}") for name in ("addr", "len", "size", "burst")]
    held = None
    while True:
        await RisingEdge(dut.clk)
        if str(dut.rst_n.value) != "1":
            held = None
            continue
        if held is not None:
            now = tuple(str(signal.value) for signal in payload)
            if str(valid.value) != "1":
                env.fail(f"{prefix}valid dropped before its handshake (cycle {env.cycle})")
            elif now != held:
                env.fail(f"{prefix} payload changed from {held} to {now} before its handshake (cycle {env.cycle})")
        if str(valid.value) == "1" and str(ready.value) != "1":
            held = tuple(str(signal.value) for signal in payload)
        else:
            held = None


@cocotb.test()
async def store_aw_stall(dut):
    """Multi-burst stores with the write address channel stalled most cycles, checked against the model."""
    env = MxuEnv(dut, SEED, name="store_aw_stall", rows=streams.ROWS, backpressure=0.2)
    await env.start()
    cocotb.start_soon(watch_address_channel(env, "m_axi_aw"))
    cocotb.start_soon(watch_address_channel(env, "m_axi_ar"))

    # stalls on the address channels only, so that bursts queue behind an address held valid
    env.axi.write_if.aw_channel.set_pause_generator(pauses(env.rng, 0.8))
    env.axi.read_if.ar_channel.set_pause_generator(pauses(env.rng, 0.8))
    await env.preload([(0x0000, env.np_rng.integers(0, 256, 0x8000, dtype=np.uint8).tobytes())])

    commands = []
    for tag in range(8):
        row_bytes = int(env.np_rng.choice([512, 1024, 2048]))
        rows = int(env.np_rng.integers(2, 5))
        spad = int(env.np_rng.integers(0, 0x8000 - rows * row_bytes) // 32 * 32)
        commands.append(mm.dma(dir_store=1, axi_addr=AXI_OUT + 0x4000 * tag, spad_addr=spad, row_bytes=row_bytes,
                               rows=rows, axi_stride=row_bytes, spad_stride=row_bytes, tag=0x20 + tag))
    await env.run_stream(commands)
    await env.check("store_aw_stall", final=True)
    env.finish()


# pytest entry point, on the build of test_top

def test_store_aw_stall():
    run_top_level("test_axi_stall", "store_aw_stall", SEED, streams.ROWS)
