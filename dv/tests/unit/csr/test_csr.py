import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[3]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))
from mxu_runner import REPO, read_filelist, run  # noqa: E402

OVF_COUNT = 0x104
FLUSH_COUNT = 0x108
IRQ_ENABLE = 0x140
READY_TIMEOUT = 16

# inputs held at 0 unless a test drives them
IDLE_INPUTS = ("psel_i", "penable_i", "pwrite_i", "pprot_i", "paddr_i", "pwdata_i", "pstrb_i",
               "push_ack_i", "push_refused_i", "push_reason_i", "sem_ack_i", "sem_refused_i",
               "sem_value_i", "sem_max_i", "queue_count_i", "queue_room_i", "pool_free_i",
               "queues_empty_i", "done_valid_i", "done_i", "engine_busy_i", "sem_wait_i",
               "axi_idle_i", "unpack_evt_i", "ovf_count_i", "flush_count_i", "pack_sat_i",
               "dma_err_i", "dma_moved_i", "math_perf_i", "spad_conflict_i")


class Counters:
    """Expected values of OVF_COUNT and FLUSH_COUNT."""

    def __init__(self):
        self.value = {OVF_COUNT: 0, FLUSH_COUNT: 0}

    def count(self, ovf, flush):
        self.value[OVF_COUNT] += ovf
        self.value[FLUSH_COUNT] += flush

    def clear(self, address):
        self.value[address] = 0


async def start(dut):
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    dut.queues_empty_i.value = 1
    dut.axi_idle_i.value = 1
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


async def access(dut, address, write, data=0, setup_events=(0, 0)):
    """One APB transfer from a falling edge; setup_events are the result counts of its setup cycle."""
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = int(write)
    dut.paddr_i.value = address
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF
    dut.ovf_count_i.value, dut.flush_count_i.value = setup_events
    await FallingEdge(dut.clk_i)
    dut.ovf_count_i.value = 0
    dut.flush_count_i.value = 0
    dut.penable_i.value = 1

    # PREADY is sampled in the middle of each access cycle, the transfer ends at the next edge
    for _ in range(READY_TIMEOUT):
        await ReadOnly()
        if int(dut.pready_o.value):
            result = (int(dut.prdata_o.value), int(dut.pslverr_o.value))
            break
        await FallingEdge(dut.clk_i)
    else:
        raise AssertionError(f"no PREADY within {READY_TIMEOUT} cycles for address {address:#x}")
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    return result


async def count_cycles(dut, expected, events, cycles):
    dut.ovf_count_i.value, dut.flush_count_i.value = events
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        expected.count(*events)
    dut.ovf_count_i.value = 0
    dut.flush_count_i.value = 0


async def check(dut, expected, errors):
    for address in (OVF_COUNT, FLUSH_COUNT):
        value, error = await access(dut, address, write=False)
        if error or value != expected.value[address]:
            errors.append(f"{address:#x} reads {value} (error {error}), expected {expected.value[address]}")


@cocotb.test()
async def counter_clear_cycle(dut):
    """A write clears its counter, and results counted in the cycle of the write are not included."""
    await start(dut)
    expected = Counters()
    errors = []

    await count_cycles(dut, expected, (7, 3), 3)
    await check(dut, expected, errors)

    # results in the setup cycle of another register's write are counted
    await access(dut, IRQ_ENABLE, write=True, data=0, setup_events=(4, 6))
    expected.count(4, 6)
    await check(dut, expected, errors)

    # results in the setup cycle of the counter's own write are not included
    for address, events in ((OVF_COUNT, (5, 9)), (FLUSH_COUNT, (8, 2))):
        _, error = await access(dut, address, write=True, data=0x55, setup_events=events)
        if error:
            errors.append(f"write to {address:#x} answered PSLVERR")
        expected.count(*events)
        expected.clear(address)
        await check(dut, expected, errors)

    # counting goes on after the write
    await count_cycles(dut, expected, (2, 1), 2)
    await check(dut, expected, errors)

    assert not errors, "; ".join(errors)


def test_csr():
    sources = [REPO / "rtl" / "pkg" / "mxu_pkg.sv", *read_filelist("csr/csr.f")]
    run(
        toplevel="mxu_csr",
        sources=sources,
        test_module="test_csr",
        test_dir=Path(__file__).resolve().parent,
        build_name="mxu_csr_unit",
    )
