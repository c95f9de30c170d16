"""Monitor behind the register block: window, Jones snapshot and logs through APB, and both resets."""

import os
import random
import sys

import cocotb
from cocotb.triggers import FallingEdge
from cocotb.utils import get_sim_time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "regs"))
from scv_testlib import CLOCK_NS, Apb, cycles, start_clock, watchdog  # noqa: E402
from monitor_model import SWEEP_CYCLES, bins  # noqa: E402

LANES = 9
SYM_W = 10
STATUS, TIME, IRQ_STATUS, IRQ_ENABLE = 0x00C, 0x0BC, 0x010, 0x014
JONES_CONTROL, JONES_STATUS, JONES = 0x100, 0x104, (0x110, 0x114, 0x118, 0x11C)
HIST_COMMAND, HIST_CONTROL = 0x1C0, 0x1C4
CONST, CORR, HIST_SAMPLES = 0x8000, 0x9000, 0x9400
CLIP_STATUS, CLIP_TIME, CLIP_LENGTH = 0xC000, 0xC004, 0xC008
FADE_STATUS, FADE_TIME, FADE_LENGTH = 0xC100, 0xC104, 0xC108
READY_BIT = 1 << 9
LOG_OVERFLOW = 1 << 9
CLIP = 1 << 8
SYMBOL = (180, -170)


class Bench:
    """Cycle numbers count from 0 in the first cycle after the last rst_n release; inputs set on a
    falling edge belong to the cycle that the next rising edge ends."""

    def __init__(self, dut):
        self.dut = dut
        self.apb = Apb(dut)
        self.release_ns = 0
        self.taps = {}

    def now(self):
        return round((get_sim_time(unit="ns") - self.release_ns) / CLOCK_NS)

    def released(self):
        self.release_ns = get_sim_time(unit="ns")

    async def access(self, address, write=False, data=0):
        """One APB access; returns its first access cycle and (prdata, pslverr)."""
        await FallingEdge(self.dut.clk)
        self.apb.setup(address, write, data)
        await FallingEdge(self.dut.clk)
        first = self.now()
        data, error, _ = await self.apb.finish()
        return first, (data, error)

    async def reset_with_access(self, which, address):
        """Pulse one reset with an access set up in its last cycle and started in the first after."""
        await FallingEdge(self.dut.clk)
        getattr(self.dut, which).value = 0
        await cycles(self.dut, 3)
        self.apb.setup(address, False)
        await FallingEdge(self.dut.clk)
        getattr(self.dut, which).value = 1
        if which == "rst_n":
            self.released()
        data, error, _ = await self.apb.finish()
        return data, error


async def start(dut):
    for name in ("frame_valid", "frame_data", "frame_phase", "clip_event", "fade", "eq_center_tap", "pprot"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    dut.preset_n.value = 0
    bench = Bench(dut)
    start_clock(dut)
    await cycles(dut, 4)
    dut.preset_n.value = 1
    dut.frame_data.value = pack_symbols([SYMBOL, SYMBOL])
    return bench


def pack_symbols(symbols):
    """One symbol per polarization in every lane."""
    data = 0
    for pol, (re, im) in enumerate(symbols):
        for lane in range(LANES):
            base = ((pol * LANES + lane) * 2) * SYM_W
            data |= (re & 0x3FF) << base
            data |= (im & 0x3FF) << (base + SYM_W)
    return data


def tap_stimulus(bench):
    """New random center taps every cycle, each cycle's taps kept by cycle number."""
    async def run():
        rng = random.Random(7)
        while True:
            await FallingEdge(bench.dut.clk)
            taps = [rng.getrandbits(12) for _ in range(8)]
            bench.taps[bench.now()] = taps
            word = 0
            for index, value in enumerate(taps):
                word |= value << (12 * index)
            bench.dut.eq_center_tap.value = word
    return cocotb.start_soon(run())


@cocotb.test()
async def window_through_apb(dut):
    """Window closed in the first cycle after rst_n and through the sweep, bin reads that include
    every earlier update, a requested clear, and accesses in the first cycle after each reset."""
    watchdog(dut, 30000)
    bench = await start(dut)
    constellation, correlation = bins(SYMBOL[0], SYMBOL[1], 0, False)

    # A window read in the first cycle after rst_n, with samples from then on in every cycle
    dut.frame_valid.value = 1
    assert await bench.reset_with_access("rst_n", CONST + 4 * constellation) == (0, 1)

    # DATAPATH_READY and the window through the sweep
    while bench.now() < SWEEP_CYCLES + 8:
        first, (data, error) = await bench.access(STATUS)
        assert error == 0 and bool(data & READY_BIT) == (first >= SWEEP_CYCLES), f"cycle {first}: {data:#x}"
        first, (data, error) = await bench.access(CONST)
        assert (data, error) == ((0, 1) if first < SWEEP_CYCLES else (data, 0))

    # Every update whose sample arrived before the request cycle counts, in both histograms and
    # the sample count. Each read holds back the sample of its own request cycle, and the reads
    # above did too, so the counts are compared from the first read here on.
    for round_index in range(12):
        address = [CONST + 4 * constellation, CORR + 4 * correlation, HIST_SAMPLES][round_index % 3]
        first, (data, error) = await bench.access(address)
        request = first + 1
        assert error == 0
        if round_index == 0:
            base, base_request = data, request
        else:
            want = base + (request - base_request) - round_index
            assert data == want, f"{address:#x} at request cycle {request}: {data}, expected {want}"
    for bin_index in (0, constellation - 1, constellation + 1, 1023):
        assert (await bench.access(CONST + 4 * bin_index))[1] == (0, 0)

    # Requested clear: histogram reads refused for the sweep, log reads served, counts from zero
    clear_first, result = await bench.access(HIST_COMMAND, True, 1)
    assert result == (0, 0)
    sweep_end = clear_first + 1 + SWEEP_CYCLES
    while bench.now() < sweep_end + 6:
        first, (data, error) = await bench.access(HIST_SAMPLES)
        assert error == int(first + 1 <= sweep_end), f"read at request cycle {first + 1}, sweep ends {sweep_end}"
        assert (await bench.access(CLIP_STATUS))[1][1] == 0, "log access refused during a clear sweep"
        assert (await bench.access(STATUS))[1][0] & READY_BIT
    first, (data, error) = await bench.access(HIST_SAMPLES)
    assert error == 0 and 0 < data <= first + 1 - (sweep_end + 1)

    # preset_n alone: the first access after it reads the datapath, which kept its counts
    data_before = (await bench.access(CONST + 4 * constellation))[1][0]
    data, error = await bench.reset_with_access("preset_n", CONST + 4 * constellation)
    assert error == 0 and data > data_before, "histogram read in the first cycle after preset_n"

    # rst_n alone in mid-traffic: register reads served, window closed, then the sweep again
    data, error = await bench.reset_with_access("rst_n", TIME)
    assert (data, error) == (0, 0), "TIME in the first cycle after rst_n"
    first, (data, error) = await bench.access(CONST + 4 * constellation)
    assert error == 1 and first < SWEEP_CYCLES
    while bench.now() < SWEEP_CYCLES:
        await FallingEdge(dut.clk)
    first, (data, error) = await bench.access(CONST + 4 * constellation)
    assert error == 0 and data == first + 1 - SWEEP_CYCLES, f"count {data} after the sweep"
    dut.frame_valid.value = 0


@cocotb.test()
async def jones_through_apb(dut):
    """A capture write snapshots the taps of the cycle after its first access cycle, all four."""
    watchdog(dut, 20000)
    bench = await start(dut)
    stimulus = tap_stimulus(bench)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.released()
    await cycles(dut, 2)
    assert (await bench.access(JONES_STATUS))[1] == (0, 0)
    for count in range(1, 6):
        first, result = await bench.access(JONES_CONTROL, True, 1)
        assert result == (0, 0)
        taps = bench.taps[first + 1]
        assert (await bench.access(JONES_STATUS))[1] == (1 | count << 8, 0)
        for index, address in enumerate(JONES):
            re, im = taps[2 * index], taps[2 * index + 1]

            def extend(value):
                return (value | 0xF000) if value & 0x800 else value
            assert (await bench.access(address))[1] == (extend(re) | extend(im) << 16, 0), f"{address:#x}"
    stimulus.cancel()


@cocotb.test()
async def logs_through_apb(dut):
    """Clip bursts past the log depth raise LOG_OVERFLOW on irq; entries and a fade read in order."""
    watchdog(dut, 20000)
    bench = await start(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.released()
    assert (await bench.access(IRQ_ENABLE, True, LOG_OVERFLOW))[1] == (0, 0)
    while bench.now() < SWEEP_CYCLES:
        await FallingEdge(dut.clk)

    # 66 one-cycle bursts two cycles apart, and one fade of 100 cycles
    starts = []
    fade_start = None
    for index in range(66):
        await FallingEdge(dut.clk)
        dut.clip_event.value = 1
        starts.append(bench.now())
        if index == 10:
            dut.fade.value = 1
            fade_start = bench.now()
        if fade_start is not None and bench.now() == fade_start + 100:
            dut.fade.value = 0
        await FallingEdge(dut.clk)
        dut.clip_event.value = 0
        if fade_start is not None and bench.now() == fade_start + 100:
            dut.fade.value = 0
    dut.fade.value = 0
    await cycles(dut, 3)
    assert int(dut.irq.value) == 1, "LOG_OVERFLOW did not reach irq"
    assert (await bench.access(IRQ_STATUS))[1] == (LOG_OVERFLOW | CLIP, 0)
    assert (await bench.access(CLIP_STATUS))[1] == (64 | 1 << 8, 0)
    for start_cycle in starts[:64]:
        assert (await bench.access(CLIP_TIME))[1] == (start_cycle, 0)
        assert (await bench.access(CLIP_LENGTH))[1] == (1, 0)
    assert (await bench.access(CLIP_LENGTH))[1] == (0, 1), "empty clip log read"
    assert (await bench.access(FADE_TIME))[1] == (fade_start, 0)
    assert (await bench.access(FADE_LENGTH))[1] == (100, 0)
    assert (await bench.access(CLIP_STATUS, True, 1 << 8))[1] == (0, 0)
    assert (await bench.access(CLIP_STATUS))[1] == (0, 0)
    assert (await bench.access(IRQ_STATUS, True, LOG_OVERFLOW | CLIP))[1] == (0, 0)
    await cycles(dut, 2)
    assert int(dut.irq.value) == 0


@cocotb.test()
async def polarization_switch_through_apb(dut):
    """HIST_CONTROL.POL moves the samples to the other polarization from the third cycle after the
    first access cycle of its write."""
    watchdog(dut, 20000)
    bench = await start(dut)
    other = (-100, 60)
    dut.frame_data.value = pack_symbols([SYMBOL, other])
    dut.frame_valid.value = 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.released()
    x_bin = CONST + 4 * bins(SYMBOL[0], SYMBOL[1], 0, False)[0]
    y_bin = CONST + 4 * bins(other[0], other[1], 0, False)[0]
    assert x_bin != y_bin
    while bench.now() < SWEEP_CYCLES:
        await FallingEdge(dut.clk)

    switch_first, result = await bench.access(HIST_CONTROL, True, 1)
    assert result == (0, 0)
    switch = switch_first + 3
    await cycles(dut, 20)
    x_first, (x_count, error) = await bench.access(x_bin)
    assert error == 0 and x_count == switch - SWEEP_CYCLES, f"X bin {x_count}, switch at cycle {switch}"
    y_first, (y_count, error) = await bench.access(y_bin)
    # The X read held back one Y sample
    assert error == 0 and y_count == y_first + 1 - switch - 1, f"Y bin {y_count}"
    dut.frame_valid.value = 0


@cocotb.test()
async def log_read_over_preset(dut):
    """A length read cut by preset_n in the cycle after its first access cycle or the one after that,
    held by the requester through the reset, is served again and returns the same entry."""
    watchdog(dut, 20000)
    bench = await start(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.released()
    while bench.now() < SWEEP_CYCLES:
        await FallingEdge(dut.clk)

    logs = {"clip": (dut.clip_event, CLIP_STATUS, CLIP_LENGTH), "fade": (dut.fade, FADE_STATUS, FADE_LENGTH)}
    for name, (line, status, length) in logs.items():
        for cut_after in (1, 2):
            for low_cycles in (1, 2, 3):
                # Entries of 1, 2 and 3 cycles
                for run in (1, 2, 3):
                    await FallingEdge(dut.clk)
                    line.value = 1
                    await cycles(dut, run)
                    line.value = 0
                    await cycles(dut, 2)
                assert (await bench.access(status))[1] == (3, 0), f"{name} log not filled"

                await FallingEdge(dut.clk)
                bench.apb.setup(length, False)
                await FallingEdge(dut.clk)
                dut.penable.value = 1
                await cycles(dut, cut_after)
                dut.preset_n.value = 0
                for _ in range(low_cycles):
                    await FallingEdge(dut.clk)
                    assert int(dut.pready.value) == 0, "pready in or right before preset_n"
                dut.preset_n.value = 1
                for _ in range(8):
                    await FallingEdge(dut.clk)
                    if int(dut.pready.value):
                        break
                served = (int(dut.prdata.value), int(dut.pslverr.value))
                await FallingEdge(dut.clk)
                bench.apb.idle()
                case = f"{name} length read cut {cut_after} cycles after its first access cycle for {low_cycles}"
                assert served == (1, 0), f"{case}: served read returned {served}"
                assert (await bench.access(length))[1] == (2, 0), f"{case}: second entry"
                assert (await bench.access(length))[1] == (3, 0), f"{case}: third entry"
                assert (await bench.access(status))[1] == (0, 0), f"{case}: log not empty"
