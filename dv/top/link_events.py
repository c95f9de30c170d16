"""Shared steps of the fade, acquisition and polarization tests: a cold lock, one link event, the checks."""

import dataclasses

import cocotb
import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge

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


class LevelWatch:
    """Simulation times (ps) of the rises and falls of a one-bit output, sampled at every falling edge. An unknown
    level counts as low."""

    def __init__(self, dut, signal):
        self.dut = dut
        self.signal = signal
        self.rises = []
        self.falls = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        last = None
        while True:
            await FallingEdge(self.dut.clk)
            value = self.signal.value
            level = int(value) if value.is_resolvable else 0
            if last is not None and level != last:
                (self.rises if level else self.falls).append(get_sim_time("ps"))
            last = level

    def stop(self):
        self.task.cancel()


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
            failures.append(f"stream: pol {monitor.polarization}: {len(score.violations)} violations, first: "
                            f"{score.violations[0]}")
        if score.misplaced_symbols:
            failures.append(f"wrong-data: pol {monitor.polarization}: {score.misplaced_symbols} rotated, swapped or "
                            f"slipped symbols left without an erasure")
        if not allow_wrong and score.wrong_symbols:
            failures.append(f"wrong-data: pol {monitor.polarization}: {score.wrong_symbols} wrong symbols left "
                            f"without an erasure")
        if monitor.unknown:
            failures.append(f"stream: pol {monitor.polarization}: {monitor.unknown} words with unknown bits")
    return failures


# Reason tags of failures
#   over-erasure    symbols or intervals erased beyond what the test allows
#   missed-erasure  a clipped symbol delivered without an erasure
#   wrong-data      a wrong, rotated or slipped symbol, or a kept LLR of 0, delivered without an erasure
#   slip            a slip counted where none may be
#   stream          scoreboard violations, frames that match no transmitted one, unknown bits
#   lock            the lock lost or a fade declared during the test
#   llr             kept bits that lose their sign
#   stimulus        the test did not make the channel event it checks


def tagged(tag, failures):
    return [f"{tag}: {failure}" for failure in failures]


def raise_failures(failures):
    """Fail the test on every failure at once, one to a line, so that the test runner can read each one's tag."""
    if failures:
        raise AssertionError("\n".join(str(failure).replace("\n", " ") for failure in failures))


async def run_event(dut, config, make_event, full_bound=None, allow_wrong=False, settle_frames=FRAMES_AFTER,
                    keep_running=False):
    """Cold lock, one link event, then the return to valid frames within the bound and a clean stream.

    Returns the run, the event and the measured cycles from the signal's return to valid frames. With
    keep_running the ADC driver and the fade watch run on, so that the link can be handed on.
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
    if not keep_running:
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


# cycles from the ADC block that brings the power back to the fall of fade_detect: 4 return blocks, the ingest
# and rate-adapter latencies and the supervisor's register, with room to spare
FADE_END_CYCLES = 64
STATE_POLL_CYCLES = 8


async def deep_fade(dut, run, windows, weaker_db=0.0):
    """A 30 dB dip of the given number of loss-of-signal windows on a locked link, returning weaker_db below the
    power before it: one fade, held in the fade state with no warm attempt until the power is back, ended within
    FADE_END_CYCLES of the return, then valid frames within the bound. Stops the driver and returns the failures.

    The weaker return is a second, shallower fade that starts inside the dip and never ends.
    """
    registers_map, apb = run.registers_map, run.apb
    fade_state = registers_map.link_states["fade"]
    status_register = registers_map["STATUS"]

    # one frame ahead is enough on a running link
    at = (len(run.source.frames) + 1) * tb.frame.FRAME_LEN
    hold = windows * scenarios.LOS_BLOCKS * run.driver.par // 2
    fade = tb.channel.Fade(at, hold, scenarios.DEEP_FADE_DB, edge=2)
    run.config.fades.append(fade)
    if weaker_db:
        run.config.fades.append(tb.channel.Fade(at + 4, 1 << 40, weaker_db, edge=2))
    await link.clear_causes(apb, registers_map, "FADE", "SIGNAL_BACK", "LOCK_LOST", "RESEED", "COLD_START")
    watch = LevelWatch(dut, dut.fade_detect)
    await wait_symbol(dut, run, at)
    back_time = symbol_time(run, fade.back)

    # link state through the dip, from the declared fade to the return of the power
    states = []
    while get_sim_time("ps") < back_time - 4 * tb.CLOCK_PERIOD_PS:
        # A read counts only if it began after fade_detect rose, because APB samples STATUS during the access
        started = get_sim_time("ps")
        status = await link.read(apb, registers_map, "STATUS")
        if watch.rises and started > watch.rises[0]:
            states.append((get_sim_time("ps"), status_register["LINK_STATE"].get(status),
                           status_register["FADE"].get(status)))
        await ClockCycles(dut.clk, STATE_POLL_CYCLES)
    causes_in_dip = await link.causes_seen(apb, registers_map, "FADE", "SIGNAL_BACK", "LOCK_LOST", "COLD_START",
                                           "RESEED")

    limit = bound(dut, scenarios.FADE_RETURN_CYCLES)
    resumed = await wait_valid_frames(dut, run, back_time, limit + bound(dut, 1024))
    frames = [m.fec.score.frames for m in run.scoreboard.monitors]
    await link.wait_frames(dut, run.scoreboard, max(frames) + FRAMES_AFTER, limit + 16 * 4096)
    run.driver.stop()
    watch.stop()
    run.scoreboard.report(dut._log)

    def cycles_after_return(stamp):
        return round((stamp - back_time) / tb.CLOCK_PERIOD_PS)

    rises = [cycles_after_return(t) for t in watch.rises]
    falls = [cycles_after_return(t) for t in watch.falls]
    left = [(cycles_after_return(t), state, flag) for t, state, flag in states if state != fade_state or not flag]
    dut._log.info("dip of %d blocks returning %.0f dB weaker: fade_detect rose at %s and fell at %s cycles from the "
                  "return, %d link states read in the fade, %d of them not the fade state, causes in the dip %s, "
                  "valid frames %s cycles after the return (bound %d)", windows * scenarios.LOS_BLOCKS, weaker_db,
                  rises, falls, len(states), len(left), causes_in_dip, resumed, limit)
    failures = []
    if len(rises) != 1 or rises[0] >= 0:
        failures.append(f"fade_detect rose at {rises} cycles from the return, once before it expected")
    early = [fall for fall in falls if fall < 0]
    if early:
        failures.append(f"the fade ended {-early[0]} cycles before the power returned")
    if not falls or not 0 <= falls[-1] <= FADE_END_CYCLES:
        failures.append(f"fade_detect fell at {falls} cycles from the return, within {FADE_END_CYCLES} expected")
    if not states:
        failures.append("no link state was read inside the fade")
    if left:
        failures.append(f"the link left the fade state inside the dip, first at {left[0][0]} cycles from the return "
                        f"(state {left[0][1]}, FADE {left[0][2]})")
    if causes_in_dip["SIGNAL_BACK"] or causes_in_dip["COLD_START"] or not causes_in_dip["FADE"]:
        failures.append(f"causes raised before the return: {causes_in_dip}")
    if resumed is None or resumed > limit:
        failures.append(f"valid frames {resumed} cycles after the return, bound {limit}")
    return failures
