"""Window accesses that meet a reset: in flight at rst_n, in the first cycle after it, and a log read held through
preset_n. Last, rst_n during a fade."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import tb  # noqa: E402

HIST_SAMPLES = 0x9400
SWEEP_CYCLES = 1024
RESET_CYCLES = 8
CLIP_LOG = 0xC000
FADE_LOG = 0xC100
LOG_FILL_MASK = 0x7F
CLIP_RUNS = (1, 2, 3)
# preset_n falls this many cycles after the first access cycle of a held log read, for this many cycles
PRESET_STARTS = (1, 2)
PRESET_LENGTHS = (1, 2, 3)
# Fades from an all-zero input, whose power lies below the default floor: zero blocks of each fade. The power reading
# takes some 100 cycles to fall after a long signal, and the first hold has not always made a fade.
FADE_ZERO_BLOCKS = (256, 288, 320)
FADE_SIGNAL_BLOCKS = 64
FADE_SIGNAL_CODE = 40
# a floor above the power of every block
HIGH_FLOOR = 400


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


class BlockDriver:
    """Drives the ADC with one block of codes a cycle from a falling edge: zeros, a signal of random signs, or
    full scale on every lane."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.par = tb.adc_par(dut)
        self.rng = np.random.default_rng(seed)
        self.kind = "signal"
        self.task = cocotb.start_soon(self._run())

    def _block(self):
        if self.kind == "clip":
            return np.full((4, self.par), 127, dtype=np.int8)
        if self.kind == "signal":
            return (FADE_SIGNAL_CODE * self.rng.choice((-1, 1), size=(4, self.par))).astype(np.int8)
        return np.zeros((4, self.par), dtype=np.int8)

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.dut.adc_data.value = tb.pack_codes(self._block())
            self.dut.adc_valid.value = 1

    async def hold(self, kind, cycles):
        """Drive kind from the next falling edge for cycles blocks."""
        await FallingEdge(self.dut.clk)
        self.kind = kind
        self.dut.adc_data.value = tb.pack_codes(self._block())
        await ClockCycles(self.dut.clk, cycles)

    def stop(self):
        self.task.cancel()
        self.dut.adc_valid.value = 0


async def held_read_through_preset(dut, address, start, length, limit=64):
    """A read held through preset_n, which is low from start cycles after the first access cycle for length
    cycles. Returns the read data and pslverr of the access that ends with pready, and the cycles, counted from
    the first access cycle, in which pready came before the release."""
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = address
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    early = []
    for cycle in range(start + length):
        await RisingEdge(dut.clk)
        if int(dut.pready.value):
            early.append(cycle)
        await FallingEdge(dut.clk)
        dut.preset_n.value = int(not start <= cycle + 1 < start + length)
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if int(dut.pready.value):
            break
    else:
        raise AssertionError(f"the held read of 0x{address:04x} got no pready after preset_n")
    value, error = dut.prdata.value, int(dut.pslverr.value)
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    return (int(value) if value.is_resolvable else None), bool(error), early


async def drain_log(apb, base):
    """Lengths of every entry left in a log, oldest first."""
    lengths = []
    for _ in range(64):
        status, _ = await apb.read(base)
        if not status & LOG_FILL_MASK:
            return lengths
        value, error = await apb.read(base + 8)
        assert not error, f"LENGTH read at 0x{base + 8:04x} refused with FILL {status & LOG_FILL_MASK}"
        lengths.append(value)
    raise AssertionError(f"log at 0x{base:04x} not empty after 64 reads")


@cocotb.test()
async def log_read_held_through_register_reset(dut):
    """A LENGTH read of the clip or fade log that preset_n ends without pready, held by the requester and served
    after the reset, returns the oldest entry, and the log loses no entry."""
    watchdog = await tb.start(dut, 40000)
    apb = tb.Apb(dut)
    registers_map = link.registers()
    await wait_ready(apb, registers_map, 2 * SWEEP_CYCLES)
    driver = BlockDriver(dut)
    failures = []

    # clip log: fresh runs of 1, 2 and 3 cycles for every placement of the reset
    for start in PRESET_STARTS:
        for length in PRESET_LENGTHS:
            for run in CLIP_RUNS:
                await driver.hold("clip", run)
                await driver.hold("signal", 8)
            await ClockCycles(dut.clk, 8)
            value, error, early = await held_read_through_preset(dut, CLIP_LOG + 8, start, length)
            rest = await drain_log(apb, CLIP_LOG)
            popped = [value] + rest
            dut._log.info("clip log, preset_n at A + %d for %d cycles: served read %s (pslverr %d), then %s",
                          start, length, value, error, rest)
            if error or early or popped != list(CLIP_RUNS):
                failures.append(f"log: clip log, preset_n at A + {start} for {length}: lengths {popped} with pslverr "
                                f"{int(error)} and pready before the release in cycles {early}, {list(CLIP_RUNS)} "
                                f"expected")

    # fade log: three fades of different lengths, the reset at A + 1 and at A + 2 on the first two
    left = await drain_log(apb, FADE_LOG)
    if left:
        failures.append(f"stimulus: fade log held {left} before the fades")
    watch = link_events.LevelWatch(dut, dut.fade_detect)
    for blocks in FADE_ZERO_BLOCKS:
        await driver.hold("zero", blocks)
        await driver.hold("signal", FADE_SIGNAL_BLOCKS)
    runs = [round((fall - rise) / tb.CLOCK_PERIOD_PS) for rise, fall in zip(watch.rises, watch.falls)]
    watch.stop()
    popped = []
    for start in PRESET_STARTS:
        value, error, early = await held_read_through_preset(dut, FADE_LOG + 8, start, 1)
        popped.append(value)
        if error or early:
            failures.append(f"log: fade log, preset_n at A + {start}: pslverr {int(error)}, pready before the release "
                            f"in cycles {early}")
    popped += await drain_log(apb, FADE_LOG)
    dut._log.info("fade_detect high for %s cycles, fade log lengths %s", runs, popped)
    if len(runs) < len(PRESET_STARTS):
        failures.append(f"stimulus: fade_detect rose {len(runs)} times, {len(PRESET_STARTS)} fades needed")
    elif popped != runs:
        failures.append(f"log: fade log lengths {popped} after reads held through preset_n, fade_detect was high for "
                        f"{runs} cycles")
    driver.stop()
    watchdog.stop()
    assert not failures, "\n".join(failures)


# This test runs last in the module: a checker that fires stops the simulation.
@cocotb.test()
async def datapath_reset_in_fade(dut):
    """A one-cycle rst_n while a fade holds every loop, declared against a floor above every block: no checker
    fires."""
    watchdog = await tb.start(dut, 8 * SWEEP_CYCLES)
    apb = tb.Apb(dut)
    registers_map = link.registers()
    await link.write_field(apb, registers_map, "CFG_LOS_FLOOR", "FLOOR", HIGH_FLOOR)
    await link.commit(apb, registers_map)
    driver = BlockDriver(dut)
    for _ in range(SWEEP_CYCLES // 4):
        await FallingEdge(dut.clk)
        if int(dut.fade_detect.value):
            break
    else:
        raise AssertionError(f"fade_detect did not rise within {SWEEP_CYCLES} cycles of a floor above every block")
    await ClockCycles(dut.clk, 16)

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 64)
    driver.stop()
    watchdog.stop()
