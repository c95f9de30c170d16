"""A datapath window access in flight when rst_n falls, and the accesses in the first cycle after it."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge  # noqa: E402

import link  # noqa: E402
import tb  # noqa: E402

HIST_SAMPLES = 0x9400
SWEEP_CYCLES = 1024
RESET_CYCLES = 8


async def wait_ready(apb, registers_map, limit):
    for _ in range(limit // 16):
        if await link.read_field(apb, registers_map, "STATUS", "DATAPATH_READY"):
            return
        await ClockCycles(apb.dut.clk, 16)
    raise AssertionError(f"DATAPATH_READY not set within {limit} cycles")


@cocotb.test()
async def window_access_meets_datapath_reset(dut):
    """rst_n falls while a window read waits for the datapath's answer: the read ends with pslverr and zero data.
    In the first cycle after the release a register read is served and a window read is refused."""
    watchdog = await tb.start(dut, 8 * SWEEP_CYCLES)
    apb = tb.Apb(dut)
    registers_map = link.registers()
    await wait_ready(apb, registers_map, 2 * SWEEP_CYCLES)
    failures = []

    # A served read first, so the refusal below is the reset's
    value, error = await apb.read(HIST_SAMPLES)
    if error:
        failures.append("HIST_SAMPLES refused with the datapath ready")

    # Setup at F0, access at F1, rst_n low from F2, while the access waits for the answer
    await FallingEdge(dut.clk)
    read = cocotb.start_soon(apb.read(HIST_SAMPLES, immediate=True))
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    value, error = await read
    dut._log.info("window read with rst_n falling in flight: data 0x%x, pslverr %d", value, error)
    if not error or value:
        failures.append(f"window read in flight at rst_n gave data 0x{value:x} and pslverr {int(error)}")
    await ClockCycles(dut.clk, RESET_CYCLES)

    # Release, then a register read and a window read, each starting in the first cycle after
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    value, error = await apb.read(registers_map["ID"].offset, immediate=True)
    if error:
        failures.append("ID read in the first cycle after rst_n answered pslverr")
    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    value, error = await apb.read(HIST_SAMPLES, immediate=True)
    if not error or value:
        failures.append(f"window read in the first cycle after rst_n gave 0x{value:x} and pslverr {int(error)}")

    # The window opens again once the sweep is done
    await wait_ready(apb, registers_map, 2 * SWEEP_CYCLES)
    value, error = await apb.read(HIST_SAMPLES)
    if error:
        failures.append("HIST_SAMPLES refused after the sweep")
    assert not failures, "; ".join(failures)
    watchdog.stop()
