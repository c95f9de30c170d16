"""Shared steps of the fade, acquisition and polarization tests: a cold lock, one link event, the checks."""

import dataclasses

import numpy as np
from cocotb.triggers import ClockCycles

import link
import tb

tb.sys.path.insert(0, str(tb.ROOT / "dv" / "model"))
import scenarios  # noqa: E402

CLEAR_SNR_DB = 20.0
FRAMES_AHEAD = 2
FRAMES_AFTER = 2
# a frame counts as valid data when at most this share of it is erased and no unerased symbol is wrong
VALID_ERASED_SHARE = 0.5
VALID_BER = 1e-2


def bound(dut, full_cycles):
    """A cycle target of the full build, scaled for this build as the supervisor scales its timeouts."""
    return full_cycles * scenarios.timeout_scale(tb.adc_par(dut))


class FadeWatch(tb.EdgeWatch):
    """Simulation times (ps) of the rising edges of fade_detect."""

    def __init__(self, dut):
        super().__init__(dut, dut.fade_detect)


@dataclasses.dataclass
class Run:
    registers_map: object
    apb: object
    driver: object
    scoreboard: object
    config: object
    source: object
    fades: FadeWatch
    cold_cycles: int


async def cold_lock(dut, config, frames=2, cpe_n=8):
    """Start the channel from rst_n, wait for scored frames and check the cold-start bound."""
    registers_map = link.registers()
    apb = tb.Apb(dut)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", cpe_n)
    await link.commit(apb, registers_map)
    source = tb.frame.FrameSource(seed=config.seed + 1000)
    driver = tb.AdcDriver(dut, tb.channel.Channel(config, source))
    scoreboard = tb.Scoreboard(dut, source)
    fades = FadeWatch(dut)
    driver.start()
    limit = bound(dut, scenarios.COLD_LOCK_CYCLES)
    await link.wait_frames(dut, scoreboard, frames, limit + 16384)
    cold_cycles = link.acquisition_cycles(scoreboard)
    dut._log.info("cold start: first frame_start %d cycles after the rst_n release (bound %d)", cold_cycles, limit)
    assert cold_cycles <= limit, f"cold start took {cold_cycles} cycles, bound {limit}"
    return Run(registers_map, apb, driver, scoreboard, config, source, fades, cold_cycles)


def event_symbol(run):
    """A frame start the channel has not made yet."""
    return (len(run.source.frames) + FRAMES_AHEAD) * tb.frame.FRAME_LEN


def symbol_time(run, symbol):
    """Simulation time at which the ADC block holding transmit symbol `symbol` is driven."""
    cycle = 2 * symbol // run.driver.par
    return run.driver.time_of_cycle(cycle)


async def wait_symbol(dut, run, symbol):
    cycle = 2 * symbol // run.driver.par
    while run.driver.cycles <= cycle:
        await ClockCycles(dut.clk, 16)


def valid_frames_after(run, time):
    """First frame on each polarization that starts after time and carries valid data."""
    firsts = []
    for monitor in run.scoreboard.monitors:
        found = None
        for seen in monitor.fec.score.frames_seen:
            if seen.time is None or seen.time <= time:
                continue
            erased = seen.erased / tb.frame.PAYLOAD_LEN
            ber = seen.bit_errors / seen.bits if seen.bits else 1.0
            if erased <= VALID_ERASED_SHARE and ber <= VALID_BER and not seen.misplaced:
                found = seen
                break
        firsts.append(found)
    return firsts


async def wait_valid_frames(dut, run, time, limit_cycles):
    """Cycles from time to the first valid frame_start on both polarizations, or None past the limit."""
    for _ in range(limit_cycles // 16 + 1):
        firsts = valid_frames_after(run, time)
        if all(firsts):
            return round((max(seen.time for seen in firsts) - time) / tb.CLOCK_PERIOD_PS)
        await ClockCycles(dut.clk, 16)
    return None


def predicted_fades(run, from_symbol):
    """Fades that the loss-of-signal rule declares on the driven codes from from_symbol on, as a range.

    The fewest come with the lock held throughout and the most with the lock lost at the event, because a
    slow fade drags the reference down only while the link is locked.
    """
    codes = run.driver.codes()
    power, saturated = scenarios.block_power(codes, run.driver.par)
    first = 2 * from_symbol // run.driver.par
    reference = float(np.median(power[max(0, first - 256):first]))
    counts, longest = [], 0
    for locked in (True, False):
        declared, low_run = scenarios.loss_of_signal(power[first:], saturated[first:], reference, locked=locked)
        counts.append(len(declared))
        longest = max(longest, low_run)
    return min(counts), max(counts), longest


def clipped_symbols(run, span):
    """Transmit symbols of span whose samples from two before to three after are saturated on every lane."""
    codes = run.driver.codes()
    first, stop = span
    symbols = []
    for symbol in range(first, stop):
        window = codes[:, 2 * symbol - 2: 2 * symbol + 4]
        if window.shape[1] == 6 and np.all((window == 127) | (window == -128)):
            symbols.append(symbol)
    return symbols


def unerased_clipped(run, symbols):
    """Clipped payload symbols that some polarization delivered without an erasure."""
    failures = []
    for monitor in run.scoreboard.monitors:
        score = monitor.fec.score
        for symbol in symbols:
            index, position = divmod(symbol, tb.frame.FRAME_LEN)
            payload = np.searchsorted(tb.frame.PAYLOAD_POSITIONS, position)
            if payload >= tb.frame.PAYLOAD_LEN or tb.frame.PAYLOAD_POSITIONS[payload] != position:
                continue
            if index in score.frame_index:
                erasure = score.erasures[score.frame_index.index(index)]
                if not erasure[payload]:
                    failures.append((monitor.polarization, symbol))
    return failures


def stream_failures(run, allow_wrong=False):
    """What the FEC must never see: framing faults, rotated, swapped or slipped spans, wrong unerased symbols."""
    failures = []
    for monitor in run.scoreboard.monitors:
        score = monitor.fec.score
        if score.violations:
            failures.append(f"pol {monitor.polarization}: {len(score.violations)} violations, first: "
                            f"{score.violations[0]}")
        if score.misplaced_symbols:
            failures.append(f"pol {monitor.polarization}: {score.misplaced_symbols} rotated, swapped or slipped "
                            f"symbols left without an erasure")
        if not allow_wrong and score.wrong_symbols:
            failures.append(f"pol {monitor.polarization}: {score.wrong_symbols} wrong symbols left without an erasure")
        if monitor.unknown:
            failures.append(f"pol {monitor.polarization}: {monitor.unknown} words with unknown bits")
    return failures


async def run_event(dut, config, make_event, full_bound=None, allow_wrong=False, settle_frames=FRAMES_AFTER):
    """Cold lock, one link event, then the return to valid frames within the bound and a clean stream.

    Returns the run, the event and the measured cycles from the signal's return to valid frames.
    """
    run = await cold_lock(dut, config)
    at = event_symbol(run)
    event = make_event(config, at, run.driver.par)
    await link.clear_causes(run.apb, run.registers_map, "FADE", "SIGNAL_BACK", "LOCK_LOST", "RESEED", "COLD_START")
    await wait_symbol(dut, run, event.back)
    back_time = symbol_time(run, event.back)
    limit = bound(dut, full_bound if full_bound is not None else event.bound_full)
    resumed = await wait_valid_frames(dut, run, back_time, limit + bound(dut, 1024))
    frames = [m.fec.score.frames for m in run.scoreboard.monitors]
    await link.wait_frames(dut, run.scoreboard, max(frames) + settle_frames, limit + 16 * 4096)
    run.driver.stop()
    run.fades.stop()

    run.scoreboard.report(dut._log)
    causes = await link.causes_seen(run.apb, run.registers_map, "FADE", "SIGNAL_BACK", "LOCK_LOST", "RESEED",
                                    "COLD_START")
    fewest, most, longest = predicted_fades(run, at)
    dut._log.info("%s: fade_detect rose %d times (model %d to %d, longest low run %d blocks), causes %s, valid "
                  "frames %s cycles after the return (bound %d)", event.name, len(run.fades.rises), fewest, most,
                  longest, causes, resumed, limit)
    for monitor in run.scoreboard.monitors:
        for seen in monitor.fec.score.frames_seen:
            if seen.bit_errors or seen.misplaced:
                dut._log.info("pol %d frame %d: %d bit errors, %d misplaced symbols, %d erased, wrong in intervals %s",
                              monitor.polarization, seen.index, seen.bit_errors, seen.misplaced, seen.erased,
                              seen.wrong_intervals)
    failures = stream_failures(run, allow_wrong)
    if not fewest <= len(run.fades.rises) <= most:
        failures.append(f"fade_detect rose {len(run.fades.rises)} times, the loss-of-signal rule gives {fewest} "
                        f"to {most}")
    if resumed is None:
        failures.append(f"no valid frame on both polarizations within {limit} cycles of the return")
    elif resumed > limit:
        failures.append(f"valid frames resumed {resumed} cycles after the return, bound {limit}")
    return run, event, resumed, failures
