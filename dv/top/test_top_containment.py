"""Slip containment cases on one clean locked link at N = 4."""

import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import mode_change  # noqa: E402
import session  # noqa: E402
import tb  # noqa: E402
from mode_change import Mode  # noqa: E402
from test_top_slips import (Injection, _jones_in_force, _judge, _run_events, interval_id, interval_table,  # noqa: E402
                             wrong_unerased)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
FRAME_LEN = tb.frame.FRAME_LEN
TRAIN_LEN = tb.frame.TRAIN_LEN
SPACING = tb.frame.PILOT_SPACING
PILOTS = tb.frame.PILOTS
CPE_N = 4
# No noise, phase noise or PDL. The ADC's own quantization noise lies some 40 dB down.
CLEAN_SNR_DB = 60.0
STEP_SNR_DB = 20.0
CLOCK_PPM = 20.0


def at(pilot, offset):
    """Frame position of the symbol offset symbols after a pilot (offset 0 is the pilot)."""
    return TRAIN_LEN + SPACING * pilot + offset


# Three events a frame, some 1,000 symbols apart or more, so that no two share a pilot window or a suspect span.
# Frame counted from the first frame of the test, frame position, degrees and symbols held (0 for one way).
EDGE_JUMPS = ((0, at(26, 6), 45, 0), (0, at(69, 1), -30, 0), (0, at(102, 30), 60, 0),
              (1, at(10, 29), 40, 0), (1, at(44, 4), 135, 0), (1, at(79, 25), -150, 0))

# Pilots 34, 64, 108, 18, 50 and 88 sit on 64-symbol block boundaries. The first three jumps come at the start of
# the pilot's period, the last three at its centre, where the pilot reads halfway between the two corrections.
BOUNDARY_TURNS = ((0, at(34, 0), -90, 0), (0, at(64, 0), 90, 0), (0, at(108, 0), -90, 0),
                  (1, at(18, 0), 90, 0, "centre"), (1, at(50, 0), -90, 0, "centre"), (1, at(88, 0), 90, 0, "centre"))

# Eight excursions of 4 symbols at interval offsets 4 to 20, and two each of 2, 3 and 6 symbols
EXCURSIONS = ((0, at(20, 4), 50, 4), (0, at(56, 9), -50, 4), (0, at(92, 14), 50, 4),
              (1, at(20, 20), -50, 4), (1, at(56, 6), -50, 4), (1, at(92, 11), 50, 4),
              (2, at(20, 17), -50, 4), (2, at(56, 8), 50, 4), (2, at(92, 10), 50, 2),
              (3, at(20, 16), -50, 2), (3, at(56, 5), 50, 3), (3, at(92, 19), -50, 3),
              (4, at(20, 7), 50, 6), (4, at(56, 13), -50, 6))

# One quarter turn in each differential frame, at a payload symbol between payload symbols
DIFF_JUMPS = ((1, 1000, 90, 0), (2, 1713, -90, 0), (3, 2571, 90, 0), (4, 3290, -90, 0))

# Polarization steps in pilot interval 91, one every few frames; the sweep target gives more than one
STEP_POSITIONS = tuple(int(x) for x in os.environ.get("SCV_STEP_POSITIONS", "2992").split(","))
STEP_FRAMES_AFTER = 3


class PeriodStart(int):
    """A symbol index for a phase jump that the channel makes at the start of the symbol's period.

    The channel places a jump at the centre of its symbol, where the product of the index and the channel's
    oversampling lands. This index takes half a symbol off that product, so the symbol itself is turned whole.
    """

    def __mul__(self, other):
        return int(self) * other - other // 2

    __rmul__ = __mul__


def _place(link_session, injections):
    for injection in injections:
        for symbol, angle in injection.steps:
            at_symbol = int(symbol) if injection.centred else PeriodStart(symbol)
            link_session.config.events.append(tb.channel.Event(at_symbol, "phase_jump", float(angle)))


def _frame_cycles(dut):
    return FRAME_LEN // tb.out_lanes(dut)


def _clean(config, source):
    config.pdl_db = 0.0
    config.linewidth_t = 0.0
    config.timing_ppm = CLOCK_PPM


async def _locked(dut, frames_needed):
    """The module's link: clean, N = 4, with a transmitter that can switch to differential precoding."""
    return await session.locked_link(
        dut, ("containment", SEED), link.COLD_START_CYCLES + 16384 + 3 * frames_needed * _frame_cycles(dut),
        snr_db=CLEAN_SNR_DB, seed=SEED, cpe_n=CPE_N, setup=_clean,
        source=mode_change.TransmitSource(SEED + 1000, Mode()))


def _label(interval):
    return f"{interval // (PILOTS + 1)}.{interval % (PILOTS + 1) - 1}"


def _offset(symbol):
    return (symbol % FRAME_LEN - TRAIN_LEN) % SPACING


def _injections(first_frame, table):
    injections = []
    for frame_number, position, degrees, hold, *placement in table:
        symbol = (first_frame + frame_number) * FRAME_LEN + position
        angle = np.radians(degrees)
        if hold:
            steps, kind, last = [(symbol, angle), (symbol + hold, -angle)], "jump_and_return", symbol + hold - 1
        else:
            steps, kind, last = [(symbol, angle)], "jump", symbol
        injections.append(Injection(kind, steps, symbol, last, symbol % 64 == 0))
        injections[-1].centred = bool(placement)
    return injections


def _corrupted(result, polarization):
    """Intervals of the event's window with an erased or wrong symbol on one output."""
    return [label for label, rows in result["intervals"].items()
            if rows[polarization] is not None and (rows[polarization][0] or rows[polarization][1])]


def _describe(injection, result):
    return (f"{result['event']}{' at its centre' if injection.centred else ''} (offset {_offset(injection.first)} of "
            f"interval {_label(interval_id(injection.first))})")


def _interval_failures(dut, injections, results, excused=None):
    """More than one corrupted interval on an output, a wrong unerased symbol or a missing interval. excused gives
    the wrong symbols of each event that another check reports."""
    failures = []
    for number, (injection, result) in enumerate(zip(injections, results)):
        corrupted = [_corrupted(result, polarization) for polarization in range(2)]
        text = _describe(injection, result)
        dut._log.info("%s: wrong unerased %d, corrupted intervals X %s, Y %s", text, result["wrong"], *corrupted)
        wrong = result["wrong"] - (excused[number] if excused else 0)
        if wrong:
            failures.append(f"wrong-data: {text}: {wrong} wrong symbols unerased")
        if max(len(c) for c in corrupted) > 1:
            failures.append(f"over-erasure: {text}: corrupted intervals X {corrupted[0]} Y {corrupted[1]}")
        if result["missing"]:
            failures.append(f"stream: {text}: {len(result['missing'])} intervals not delivered")
    return failures


async def _events(dut, table):
    """Place a table's events from the next frame on and score them. Returns the session, watchdog, injections,
    results and the failures of the run itself."""
    frames_needed = 4 + max(row[0] for row in table)
    watchdog, link_session = await _locked(dut, frames_needed)
    injections = _injections(len(link_session.source.frames) + 1, table)
    _place(link_session, injections)
    await link.clear_causes(link_session.apb, link_session.registers_map, "LOCK_LOST", "COLD_START")
    results, _, causes, failures = await _run_events(dut, link_session, injections, frames_needed)
    if causes["LOCK_LOST"] or causes["COLD_START"]:
        failures.append(f"lock: lock lost during the events: {causes}")
    return watchdog, link_session, injections, results, failures


@cocotb.test()
async def jumps_near_interval_edges(dut):
    """One-way jumps of -30 to -150 degrees within ten symbols of an interval's ends: at most one interval
    corrupted on each output, and no wrong symbol unerased."""
    watchdog, link_session, injections, results, failures = await _events(dut, EDGE_JUMPS)
    failures += _interval_failures(dut, injections, results)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def quarter_turns_on_block_boundaries(dut):
    """One-way quarter turns at pilots on 64-symbol block boundaries, at the start of the pilot's period and at its
    centre: at most one interval corrupted on each output, and no wrong symbol unerased."""
    watchdog, link_session, injections, results, failures = await _events(dut, BOUNDARY_TURNS)
    failures += _interval_failures(dut, injections, results)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def short_returning_excursions(dut):
    """Excursions of 50 degrees that return after 2 to 6 symbols: no wrong symbol leaves unerased. Failures are
    counted by length."""
    watchdog, link_session, injections, results, failures = await _events(dut, EXCURSIONS)
    by_length = {}
    for injection, result in zip(injections, results):
        length = injection.last - injection.first + 1
        turned = [offset for _, offset in wrong_unerased(link_session, injection.first, length)
                  if 0 <= offset < length]
        row = by_length.setdefault(length, [0, 0, 0])
        row[0] += 1
        row[1] += bool(result["wrong"])
        row[2] += result["wrong"]
        text = _describe(injection, result)
        dut._log.info("%s: wrong unerased %d, erased intervals %s", text, result["wrong"], result["erased_either"])
        if turned:
            failures.append(f"excursion-unflagged: {text}: {len(turned)} of its turned symbols left wrong and "
                            f"unerased")
        if result["wrong"] > len(turned):
            failures.append(f"wrong-data: {text}: {result['wrong'] - len(turned)} wrong symbols unerased outside the "
                            f"excursion")
        if result["missing"]:
            failures.append(f"stream: {text}: {len(result['missing'])} intervals not delivered")
    for length in sorted(by_length):
        events, failed, wrong = by_length[length]
        dut._log.info("excursions of %d symbols: %d events, %d with wrong symbols unerased, %d symbols in all",
                      length, events, failed, wrong)
    await _judge(dut, link_session, watchdog, failures)


async def _switch_decoding(dut, link_session, index, diff):
    """Commit DIFF_DECODE while the output carries frame index - 1, so that frame index is the first one decoded
    the new way. The frame unit's input then lies a delay line ahead, well before the boundary of frame index."""
    apb, registers_map = link_session.apb, link_session.registers_map
    monitors = link_session.scoreboard.monitors
    await mode_change.write_mode(apb, registers_map, Mode(diff=diff), cpe_n=CPE_N)
    while not all(m.fec.score.frame_index and m.fec.score.frame_index[-1] >= index - 2 for m in monitors):
        await ClockCycles(dut.clk, 4)
    late = [m.fec.score.frame_index[-1] for m in monitors if m.fec.score.frame_index[-1] != index - 2]
    await link.commit(apb, registers_map)
    for _ in range(2 * _frame_cycles(dut) // 8):
        if not await link.read_field(apb, registers_map, "STATUS", "COMMIT_PENDING"):
            break
        await ClockCycles(dut.clk, 8)
    active = await link.read_field(apb, registers_map, "ACTIVE_MODE", "DIFF_DECODE")
    failures = []
    if late:
        failures.append(f"stimulus: the output had passed frame {index - 2} when decoding was switched for frame "
                        f"{index}")
    if active != int(diff):
        failures.append(f"stimulus: ACTIVE_MODE.DIFF_DECODE {active} after the commit of {int(diff)}")
    return failures


@cocotb.test()
async def differential_frames_quarter_turns(dut):
    """Quarter-turn jumps in differential frames: the symbol whose difference spans the jump is erased on both
    outputs, no wrong symbol leaves unerased, and no more than one interval is corrupted on each output."""
    frames_needed = 5 + len(DIFF_JUMPS)
    watchdog, link_session = await _locked(dut, frames_needed)
    source = link_session.source
    first = len(source.frames) + 2
    last = first + max(row[0] for row in DIFF_JUMPS)
    source.switch_at(first, Mode(diff=True))
    source.switch_at(last + 1, Mode())
    await link.clear_causes(link_session.apb, link_session.registers_map, "LOCK_LOST", "COLD_START")

    failures = await _switch_decoding(dut, link_session, first, True)
    injections = _injections(first, DIFF_JUMPS)
    _place(link_session, injections)
    failures += await _switch_decoding(dut, link_session, last + 1, False)
    results, _, causes, framing = await _run_events(dut, link_session, injections, frames_needed)
    failures += framing
    unerased = link_events.unerased_clipped(link_session, [injection.first for injection in injections])
    for polarization, symbol in unerased:
        failures.append(f"difference-unerased: pol {polarization}: the difference across the jump at frame "
                        f"{symbol // FRAME_LEN} index {symbol % FRAME_LEN} left unerased")
    # a wrong symbol at the jump itself is the failure above
    excused = [sum(1 for _, offset in wrong_unerased(link_session, injection.first, 1) if offset == 0)
               for injection in injections]
    failures += _interval_failures(dut, injections, results, excused)
    if causes["LOCK_LOST"] or causes["COLD_START"]:
        failures.append(f"lock: lock lost during the events: {causes}")
    await _judge(dut, link_session, watchdog, failures)


async def _wait_delivered(dut, scoreboard, index, limit_cycles):
    """Wait until both outputs have closed transmit frame index or a later one."""
    for _ in range(limit_cycles // 16):
        if all(m.fec.score.frame_index and m.fec.score.frame_index[-1] >= index for m in scoreboard.monitors):
            return
        await ClockCycles(dut.clk, 16)
    raise AssertionError(f"transmit frame {index} not delivered within {limit_cycles} cycles")


def _rotation(degrees):
    angle = np.radians(degrees)
    return np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]], dtype=complex)


@cocotb.test()
async def polarization_step_mid_interval(dut):
    """At 20 dB the channel's Jones matrix J becomes J R, R a real 45-degree rotation, in mid-interval, so that
    the equalizer's held taps put out (s1 - s2)/sqrt 2 and (s1 + s2)/sqrt 2: no wrong symbol leaves unerased on
    either output from the step on."""
    frames_needed = len(STEP_POSITIONS) * (STEP_FRAMES_AFTER + 2)
    watchdog, link_session = await _locked(dut, frames_needed)
    config, source, driver = link_session.config, link_session.source, link_session.driver
    config.snr_db = STEP_SNR_DB
    driver.link.noise_var = 10 ** (-STEP_SNR_DB / 10)
    failures = []
    for number, position in enumerate(STEP_POSITIONS):
        # a frame at 20 dB before each step, so that the noise estimate has settled
        frame_index = len(source.frames) + 2
        symbol = frame_index * FRAME_LEN + position
        config.events.append(tb.channel.Event(symbol, "jones", _jones_in_force(config) @ _rotation(45)))
        # A frame in progress is completed when lock is lost, so the step's frame always arrives. Only a step with
        # another after it waits for the relock and the frames after it.
        last = frame_index + (STEP_FRAMES_AFTER if number < len(STEP_POSITIONS) - 1 else 0)
        await _wait_delivered(dut, link_session.scoreboard, last,
                              link.COLD_START_CYCLES + (STEP_FRAMES_AFTER + 3) * 3 * _frame_cycles(dut))
        tables = [interval_table(monitor) or {} for monitor in link_session.scoreboard.monitors]
        first = interval_id(symbol)
        stop = (last + 1) * (PILOTS + 1)
        wrong = [{_label(i): table[i][1] for i in range(first, stop) if table.get(i, (0, 0))[1]} for table in tables]
        erased = [[table.get(i, (None,))[0] for i in range(first, first + 3)] for table in tables]
        text = f"step at frame {frame_index} index {position} (offset {_offset(symbol)} of interval {_label(first)})"
        dut._log.info("%s: wrong unerased symbols by interval X %s, Y %s; erased in the step's interval and the two "
                      "after it X %s, Y %s", text, wrong[0], wrong[1], erased[0], erased[1])
        if wrong[0] or wrong[1]:
            failures.append(f"wrong-data: {text}: wrong unerased symbols by interval X {wrong[0]}, Y {wrong[1]}")
    for monitor in link_session.scoreboard.monitors:
        failures += [f"stream: pol {monitor.polarization}: {v}" for v in link_session.new_violations(monitor)
                     if "rotated" not in v and "swapped" not in v][:2]
    await _judge(dut, link_session, watchdog, failures)
