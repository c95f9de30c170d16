"""Shared steps of the top-level tests: the static channel, register access by name, waiting for frames."""

import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge

import regmap
import tb

tb.sys.path.insert(0, str(tb.ROOT / "dv" / "model"))
import ber_curve  # noqa: E402

COLD_START_CYCLES = 32768
LOCKED = 8
# the six rate and modulation modes, with their CFG_MODE codes
MODES = (("full", "qpsk"), ("half", "qpsk"), ("quarter", "qpsk"), ("full", "bpsk"), ("half", "bpsk"),
         ("quarter", "bpsk"))
RATE_CODES = {"full": 0, "half": 1, "quarter": 2}
MODULATION_CODES = {"qpsk": 0, "bpsk": 1}


def static_channel(snr_db, seed, pdl_before_noise=False):
    return ber_curve.static_channel(snr_db, seed, pdl_before_noise)


def registers():
    return regmap.load(tb.ROOT)


async def read(apb, registers_map, name):
    value, error = await apb.read(registers_map[name].offset)
    assert not error, f"read of {name} answered PSLVERR"
    return value


async def read_field(apb, registers_map, name, field):
    return registers_map[name][field].get(await read(apb, registers_map, name))


async def write_field(apb, registers_map, name, field, value):
    register = registers_map[name]
    current = await read(apb, registers_map, name)
    assert not await apb.write(register.offset, register[field].put(current, value)), f"write of {name} answered PSLVERR"


async def commit(apb, registers_map):
    control = registers_map["CONTROL"]
    assert not await apb.write(control.offset, 1 << control["COMMIT"].low), "commit write answered PSLVERR"


async def clear_causes(apb, registers_map, *causes):
    bits = sum(1 << registers_map.cause(name) for name in causes)
    assert not await apb.write(registers_map["IRQ_STATUS"].offset, bits)


async def causes_seen(apb, registers_map, *causes):
    status = await read(apb, registers_map, "IRQ_STATUS")
    return {name: bool(status >> registers_map.cause(name) & 1) for name in causes}


async def wait_frames(dut, scoreboard, frames, limit_cycles):
    """Wait until both polarizations have scored the given number of frames, or fail at the limit."""
    for _ in range(limit_cycles // 16):
        if all(m.fec.score.frames >= frames for m in scoreboard.monitors):
            return
        await ClockCycles(dut.clk, 16)
    counts = [m.fec.score.frames for m in scoreboard.monitors]
    raise AssertionError(f"only {counts} frames after {limit_cycles} cycles, {frames} expected")


async def wait_transmit_frame(dut, scoreboard, index, limit_cycles):
    """Wait until both polarizations have scored transmit frame index and the one after it."""
    for _ in range(limit_cycles // 16):
        if all(m.fec.score.frame_index and m.fec.score.frame_index[-1] > index for m in scoreboard.monitors):
            return
        await ClockCycles(dut.clk, 16)
    raise AssertionError(f"transmit frame {index + 1} not delivered within {limit_cycles} cycles")


async def wait_bits(dut, scoreboard, bits, limit_cycles):
    for _ in range(limit_cycles // 64):
        if sum(m.fec.score.bits for m in scoreboard.monitors) >= bits:
            return
        await ClockCycles(dut.clk, 64)
    raise AssertionError(f"fewer than {bits} scored bits after {limit_cycles} cycles")


async def mid_frame(dut, monitor):
    """Return at a falling edge in the middle of an output frame."""
    words = tb.fec.words_per_frame(monitor.lanes)
    while monitor.fec.current is None or len(monitor.fec.current) != words // 2:
        await FallingEdge(dut.clk)


def check_stream(scoreboard, log, allow_errors=True):
    scoreboard.report(log)
    score = scoreboard.score()
    assert not score.violations, f"{len(score.violations)} framing or rotation violations, first: {score.violations[0]}"
    if not allow_errors:
        assert score.bit_errors == 0, f"{score.bit_errors} bit errors"
    return score


def frames_consecutive(scoreboard):
    for monitor in scoreboard.monitors:
        indices = np.array(monitor.fec.score.frame_index)
        if len(indices) > 1 and np.any(np.diff(indices) != 1):
            return False
    return True


def fast_forward(channel, symbols, adc_par, chunk=4096):
    """Make and drop the channel's codes of the first symbols transmit symbols."""
    left = symbols * channel.adc_per_symbol // adc_par
    while left > 0:
        channel.cycles(min(chunk, left), adc_par)
        left -= chunk


async def locked_link(dut, snr_db=14.0, seed=1, frames=2, cpe_n=8, setup=None, skip_symbols=0, source=None):
    """Set N, start the static channel and wait for scored frames. setup(config, source) may add stimulus. With
    skip_symbols the design meets the channel from that transmit symbol on. source replaces the plain frame
    source, for a transmitter that changes mode."""
    registers_map = registers()
    apb = tb.Apb(dut)
    await write_field(apb, registers_map, "CFG_MODE", "CPE_N", cpe_n)
    await commit(apb, registers_map)
    config = static_channel(snr_db, seed)
    if source is None:
        source = tb.frame.FrameSource(seed=config.seed + 1000)
    if setup is not None:
        setup(config, source)
    link = tb.channel.Channel(config, source)
    fast_forward(link, skip_symbols, tb.adc_par(dut))
    driver = tb.AdcDriver(dut, link)
    scoreboard = tb.Scoreboard(dut, source)
    driver.start()
    try:
        await wait_frames(dut, scoreboard, frames, COLD_START_CYCLES + 8192)
    except AssertionError as error:
        status = registers_map["STATUS"]
        value = await read(apb, registers_map, "STATUS")
        causes = await read(apb, registers_map, "IRQ_STATUS")
        raise AssertionError(f"{error}; link state {status['LINK_STATE'].get(value)}, frame locked "
                             f"{status['FRAME_LOCKED'].get(value)}, IRQ_STATUS 0x{causes:08x}, "
                             f"{scoreboard.monitors[0].words} output words") from None
    return registers_map, apb, driver, scoreboard, config, source


def acquisition_cycles(scoreboard):
    """Cycles from the rst_n release to the first frame_start on either polarization."""
    starts = [m.frame_start_times[0] for m in scoreboard.monitors if m.frame_start_times]
    return tb.cycles_since_release(min(starts)) if starts else None


async def reset_into_mode(dut, apb, registers_map, rate, modulation, cpe_n=8):
    """Commit rate, modulation and N, then pulse rst_n, whose release loads the committed set and starts cold.

    Returns at the falling edge of the release, so that the caller can start the ADC in that cycle.
    """
    register = registers_map["CFG_MODE"]
    value = await read(apb, registers_map, "CFG_MODE")
    for field, number in (("RATE", RATE_CODES[rate]), ("MODULATION", MODULATION_CODES[modulation]),
                          ("CPE_N", cpe_n)):
        value = register[field].put(value, number)
    assert not await apb.write(register.offset, value), "write of CFG_MODE answered PSLVERR"
    # The commit writes the committed set at once, so the release loads it even where the pending copy
    # still waits for a frame boundary that a stopped ADC never brings.
    await commit(apb, registers_map)
    await pulse_datapath_reset(dut)


async def pulse_datapath_reset(dut):
    """Pulse rst_n for 8 cycles, whose release loads the committed set, and note the release time. Returns at
    the falling edge of the release."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    tb.release["ps"] = get_sim_time("ps")


async def check_active_mode(apb, registers_map, rate, modulation):
    active = registers_map["ACTIVE_MODE"]
    value = await read(apb, registers_map, "ACTIVE_MODE")
    seen = (active["RATE"].get(value), active["MODULATION"].get(value))
    assert seen == (RATE_CODES[rate], MODULATION_CODES[modulation]), f"ACTIVE_MODE shows {seen} after the reset"
