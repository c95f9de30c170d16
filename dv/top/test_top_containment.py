"""Slip containment cases on one locked link at N = 4, clean unless a test sets the noise."""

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
NOISY_SNR_DB = 14.0
STEP_SNR_DB = 20.0
CLOCK_PPM = 20.0
# CFG_MODE with DIFF_DECODE set at N = 4, the other fields at reset
DIFF_MODE_WORD = 0x3420
# At 14 dB a noise flag can erase a few symbols anywhere, so there an interval counts as erased from this many on
NOISY_ERASED_INTERVAL = 16
# A jump steps the phase at the start of its symbol's period unless its row gives another instant, in symbols from
# the symbol's centre
PERIOD_START = -0.5
CENTRE = 0.0


def at(pilot, offset):
    """Frame position of the symbol offset symbols after a pilot (offset 0 is the pilot)."""
    return TRAIN_LEN + SPACING * pilot + offset


# Rows hold the frame counted from the first frame of the test, frame position, degrees, symbols held (0 for one
# way) and, where given, the instant of the step. One-way jumps lie 16 or more pilots apart. Denser slips can make
# more than a quarter of the pilots errors, which the equalizer may take as a false lock. Returning
# excursions leave the pilots alone and lie 7 or more apart, which keeps the intervals that a test looks at around
# each event (one before it to four after it) apart.

# Jumps early in an interval (offsets 1, 4 and 6), and late ones at offsets 24 to 31, whose flags run on across the
# next pilot
EDGE_JUMPS = ((0, at(3, 24), 20, 0), (0, at(20, 6), 45, 0), (0, at(37, 25), -30, 0), (0, at(54, 26), 40, 0),
              (0, at(71, 1), -30, 0), (0, at(88, 27), 60, 0), (0, at(105, 28), -70, 0),
              (1, at(3, 29), 110, 0), (1, at(20, 4), 135, 0), (1, at(37, 30), 135, 0), (1, at(54, 31), -150, 0),
              (1, at(71, 24), 160, 0), (1, at(88, 28), 45, 0))

# Quarter turns on pilots, all of which sit on 64-symbol block boundaries, stepping at the start of the pilot's
# period, at its centre, a quarter symbol either side of the centre and 0.1 symbol after it. The channel's grid of
# 1/16 symbol rounds the last to 0.125. From the centre on, the pilot reads between the two corrections.
BOUNDARY_TURNS = ((0, at(4, 0), -90, 0), (0, at(20, 0), 90, 0, CENTRE), (0, at(36, 0), -90, 0, -0.25),
                  (0, at(52, 0), 90, 0, 0.25), (0, at(68, 0), -90, 0, 0.1), (0, at(84, 0), 90, 0, CENTRE),
                  (0, at(100, 0), -90, 0, 0.25), (0, at(116, 0), 90, 0, 0.1))

# Two quarter turns in consecutive intervals: pilot k, then offset and degrees in interval k and in interval k + 1
CONSECUTIVE_TURNS = ((4, 10, 90, 22, 90), (21, 6, -90, 26, -90), (38, 18, 90, 8, -90), (55, 24, -90, 12, 90),
                     (72, 14, 90, 20, 90), (89, 22, -90, 6, -90), (112, 10, 90, 22, 90))

# Eight excursions of 4 symbols at interval offsets 4 to 20, and two each of 2, 3 and 6 symbols
EXCURSIONS = ((0, at(4, 4), 50, 4), (0, at(12, 9), -50, 4), (0, at(20, 14), 50, 4), (0, at(28, 20), -50, 4),
              (0, at(36, 6), -50, 4), (0, at(44, 11), 50, 4), (0, at(52, 17), -50, 4), (0, at(60, 8), 50, 4),
              (0, at(68, 10), 50, 2), (0, at(76, 16), -50, 2), (0, at(84, 5), 50, 3), (0, at(92, 19), -50, 3),
              (0, at(100, 7), 50, 6), (0, at(108, 13), -50, 6))

# Excursions of 1 to 3 symbols at offsets 4 to 20
SHORT_EXCURSIONS = ((0, at(2, 4), 50, 1), (0, at(9, 11), -50, 1), (0, at(16, 18), 60, 1), (0, at(23, 7), -60, 1),
                    (0, at(30, 14), 140, 1), (0, at(37, 20), -140, 1), (0, at(44, 5), 50, 2), (0, at(51, 12), -50, 2),
                    (0, at(58, 19), 60, 2), (0, at(65, 8), -60, 2), (0, at(72, 15), 140, 2), (0, at(79, 10), -140, 2),
                    (0, at(86, 6), 50, 3), (0, at(93, 13), -50, 3), (0, at(100, 20), 60, 3), (0, at(107, 9), -60, 3),
                    (0, at(114, 16), 140, 3), (0, at(121, 4), -140, 3))

# Excursions of 3 to 6 symbols at 14 dB, where a run of three at 40 degrees from a quarter turn is five standard
# deviations of the noise out
NOISY_EXCURSIONS = ((0, at(4, 4), 50, 3), (0, at(14, 10), -50, 3), (0, at(24, 16), 60, 3), (0, at(34, 20), -60, 3),
                    (0, at(44, 7), 140, 3), (0, at(54, 13), -140, 3), (0, at(64, 19), 50, 4), (0, at(74, 5), -50, 4),
                    (0, at(84, 11), 60, 4), (0, at(94, 17), -60, 4), (0, at(104, 8), 140, 4), (0, at(114, 14), -140, 4),
                    (1, at(4, 20), 50, 5), (1, at(14, 6), -50, 5), (1, at(24, 12), 60, 5), (1, at(34, 18), -60, 5),
                    (1, at(44, 9), 140, 5), (1, at(54, 15), -140, 5), (1, at(64, 4), 50, 6), (1, at(74, 10), -50, 6),
                    (1, at(84, 16), 60, 6), (1, at(94, 20), -60, 6), (1, at(104, 7), 140, 6), (1, at(114, 13), -140, 6))

# Quarter turns in differential frames, at payload symbols between payload symbols
DIFF_JUMPS = ((1, 1000, 90, 0), (1, 2571, 90, 0), (2, 1713, -90, 0), (2, 3290, -90, 0))

# One-way jumps at offsets 24 to 31 in differential frames
DIFF_LATE_JUMPS = ((0, at(4, 24), 40, 0), (0, at(21, 27), 60, 0), (0, at(38, 28), -70, 0), (0, at(55, 29), 110, 0),
                   (0, at(72, 30), 135, 0), (0, at(89, 31), -150, 0), (0, at(106, 26), 45, 0))

# One-way jumps in differential frames at 14 dB, at offsets 2 to 23, so that both neighbours are payload and the
# flags end before the next pilot
NOISY_DIFF_JUMPS = ((0, at(3, 3), 50, 0), (0, at(20, 9), -50, 0), (0, at(37, 15), 60, 0), (0, at(54, 21), -60, 0),
                    (0, at(71, 5), 135, 0), (0, at(88, 11), -135, 0), (0, at(105, 17), 40, 0),
                    (1, at(3, 23), -150, 0), (1, at(20, 2), 50, 0), (1, at(37, 8), -50, 0), (1, at(54, 14), 60, 0),
                    (1, at(71, 20), -60, 0), (1, at(88, 6), 135, 0), (1, at(105, 12), -150, 0))

# Quarter turns at offset 8 whose next pilot reads back 38 degrees from the old correction on one transmit
# polarization, X and Y in turn, while the other reads it turned, so one output confirms the slip a pilot after the
# other. A read-back on both at once is the coincidence that the pilot rules accept, which test_top_slips keeps.
# Position, degrees, sign of the read-back and the polarization read back.
READ_BACK_DEGREES = 38
READ_BACK_TURNS = ((at(8, 8), 90, 1, 0), (at(24, 8), -90, -1, 1), (at(40, 8), 90, 1, 0), (at(56, 8), -90, -1, 1))

# One-way jumps folded about 20 degrees late in an interval and 45 degrees early in one. Jumps that can slip the
# estimate by a quarter or half turn lie 16 pilots apart, and the six of +-20 degrees in the first frame, which slip
# nothing, sit halfway between them.
FOLDED_JUMPS = ((0, at(3, 28), 20, 0), (0, at(11, 30), 20, 0), (0, at(19, 28), -70, 0), (0, at(27, 29), -20, 0),
                (0, at(35, 2), 45, 0), (0, at(43, 31), -20, 0), (0, at(51, 29), -70, 0), (0, at(59, 30), 20, 0),
                (0, at(67, 28), 110, 0), (0, at(75, 28), 20, 0), (0, at(83, 5), 135, 0), (0, at(99, 31), -70, 0),
                (0, at(115, 29), 110, 0),
                (1, at(3, 6), 45, 0), (1, at(19, 31), 110, 0), (1, at(35, 28), 160, 0), (1, at(51, 3), -45, 0),
                (1, at(67, 28), 70, 0), (1, at(83, 10), 135, 0), (1, at(99, 29), -110, 0), (1, at(115, 4), -135, 0),
                (2, at(3, 9), 45, 0), (2, at(19, 30), 70, 0), (2, at(35, 8), -45, 0), (2, at(51, 31), -110, 0),
                (2, at(67, 9), -135, 0), (2, at(83, 30), -160, 0), (2, at(99, 28), -110, 0),
                (2, at(115, 30), -70, 0),
                (3, at(3, 4), 45, 0), (3, at(19, 2), 135, 0), (3, at(35, 5), -45, 0), (3, at(51, 7), -135, 0),
                (3, at(67, 10), 45, 0), (3, at(83, 7), 135, 0), (3, at(99, 10), -45, 0), (3, at(115, 2), -135, 0))

# Quarter turns stepping at a pilot's centre, a quarter symbol either side of it and 0.1 symbol after it, on
# pilots of both parities, so that about half of them lie on 64-symbol block boundaries. Neighbours lie 16 or 17
# pilots apart.
PILOT_CENTRE_TURNS = ((0, at(4, 0), 90, 0, CENTRE), (0, at(21, 0), -90, 0, CENTRE), (0, at(37, 0), 90, 0, -0.25),
                      (0, at(54, 0), -90, 0, CENTRE), (0, at(70, 0), -90, 0, 0.25), (0, at(87, 0), 90, 0, CENTRE),
                      (0, at(103, 0), 90, 0, 0.1), (0, at(120, 0), -90, 0, CENTRE),
                      (1, at(9, 0), -90, 0, -0.25), (1, at(26, 0), 90, 0, CENTRE), (1, at(42, 0), -90, 0, CENTRE),
                      (1, at(59, 0), 90, 0, 0.25), (1, at(75, 0), -90, 0, CENTRE), (1, at(92, 0), 90, 0, -0.25),
                      (1, at(108, 0), 90, 0, CENTRE),
                      (2, at(6, 0), -90, 0, 0.1), (2, at(23, 0), 90, 0, CENTRE), (2, at(39, 0), -90, 0, -0.25),
                      (2, at(56, 0), 90, 0, 0.25), (2, at(72, 0), -90, 0, CENTRE), (2, at(89, 0), -90, 0, 0.1),
                      (2, at(105, 0), 90, 0, -0.25), (2, at(121, 0), 90, 0, 0.25))

# Excursions of 3 symbols (and six of 4 to 6) at 14 dB, at offsets 4 to 20, 7 pilots apart over three frames
THREE_SYMBOL_EXCURSIONS = tuple(
    (frame_number, at(pilot, offset), degrees, hold)
    for frame_number, rows in enumerate((
        ((2, 9, 50, 3), (9, 4, -50, 3), (16, 13, 60, 3), (23, 17, -60, 3), (30, 6, 140, 3), (37, 20, -140, 3),
         (44, 11, 50, 3), (51, 15, -50, 3), (58, 8, 60, 4), (65, 9, -60, 3), (72, 19, 140, 3), (79, 5, -140, 3),
         (86, 14, 50, 3), (93, 10, -50, 5), (100, 7, 60, 3), (107, 16, -60, 3), (114, 12, 140, 3),
         (121, 18, -140, 6)),
        ((2, 20, 50, 3), (9, 12, -50, 3), (16, 9, 60, 3), (23, 4, -60, 3), (30, 15, 140, 4), (37, 7, -140, 3),
         (44, 18, 50, 3), (51, 9, -50, 3), (58, 13, 60, 3), (65, 5, -60, 5), (72, 10, 140, 3), (79, 16, -140, 3),
         (86, 8, 50, 6), (93, 19, -50, 3), (100, 11, 60, 3), (107, 6, -60, 3), (114, 14, 140, 3),
         (121, 9, -140, 3)),
        ((2, 6, 60, 3), (9, 14, -60, 3), (16, 19, 140, 3), (23, 10, -140, 3), (30, 4, 50, 3), (37, 17, -50, 3),
         (44, 8, 60, 3), (51, 20, -60, 3), (58, 12, 140, 3), (65, 16, -140, 3), (72, 5, 50, 3), (79, 13, -50, 3),
         (86, 18, 60, 3), (93, 7, -60, 3), (100, 15, 140, 3), (107, 11, -140, 3), (114, 9, 50, 3),
         (121, 20, -50, 3))))
    for pilot, offset, degrees, hold in rows)

# Polarization steps in pilot interval 91, one every few frames; the sweep target gives more than one
STEP_POSITIONS = tuple(int(x) for x in os.environ.get("SCV_STEP_POSITIONS", "2992").split(","))
STEP_FRAMES_AFTER = 3


class SteppedSymbol(int):
    """A symbol index whose phase jump the channel makes shift symbols from the symbol's centre.

    The channel places a jump where the product of the index and its oversampling lands, which is the centre of the
    symbol. This index moves that product by shift symbols, to the nearest point of the channel's grid.
    """

    def __new__(cls, symbol, shift):
        stepped = super().__new__(cls, symbol)
        stepped.shift = shift
        return stepped

    def __mul__(self, other):
        return int(self) * other + round(self.shift * other)

    __rmul__ = __mul__


def _place(link_session, injections):
    for injection in injections:
        for symbol, angle in injection.steps:
            link_session.config.events.append(
                tb.channel.Event(SteppedSymbol(symbol, injection.shift), "phase_jump", float(angle)))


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


def _set_noise(dut, link_session, snr_db):
    """Noise at snr_db from the next block that the channel makes. Returns whether it changed."""
    changed = link_session.config.snr_db != snr_db
    if changed:
        dut._log.info("noise of the link set from %.1f dB to %.1f dB", link_session.config.snr_db, snr_db)
    link_session.config.snr_db = snr_db
    link_session.driver.link.noise_var = 10 ** (-snr_db / 10)
    return changed


def _label(interval):
    return f"{interval // (PILOTS + 1)}.{interval % (PILOTS + 1) - 1}"


def _offset(symbol):
    return (symbol % FRAME_LEN - TRAIN_LEN) % SPACING


def _injections(first_frame, table):
    injections = []
    for frame_number, position, degrees, hold, *instant in table:
        symbol = (first_frame + frame_number) * FRAME_LEN + position
        angle = np.radians(degrees)
        if hold:
            steps, kind, last = [(symbol, angle), (symbol + hold, -angle)], "jump_and_return", symbol + hold - 1
        else:
            steps, kind, last = [(symbol, angle)], "jump", symbol
        injections.append(Injection(kind, steps, symbol, last, symbol % 64 == 0))
        injections[-1].shift = instant[0] if instant else PERIOD_START
    return injections


def _pair_injections(first_frame, table):
    """Two one-way jumps, in interval k and in interval k + 1, as one event."""
    injections = []
    for pilot, first_offset, first_degrees, second_offset, second_degrees in table:
        first = first_frame * FRAME_LEN + at(pilot, first_offset)
        second = first_frame * FRAME_LEN + at(pilot + 1, second_offset)
        steps = [(first, np.radians(first_degrees)), (second, np.radians(second_degrees))]
        injections.append(Injection("jump", steps, first, second))
        injections[-1].shift = PERIOD_START
    return injections


def _corrupted(result, polarization, least_erased=1):
    """Intervals of the event's window with least_erased erased symbols or a wrong one on one output."""
    return [label for label, rows in result["intervals"].items()
            if rows[polarization] is not None and (rows[polarization][0] >= least_erased or rows[polarization][1])]


def _describe(injection, result):
    if injection.shift == PERIOD_START:
        instant = ""
    elif injection.shift == CENTRE:
        instant = " at its centre"
    else:
        instant = f" {abs(injection.shift):g} symbol {'after' if injection.shift > 0 else 'before'} its centre"
    return (f"{result['event']}{instant} (offset {_offset(injection.first)} of interval "
            f"{_label(interval_id(injection.first))})")


def _interval_failures(dut, injections, results, excused=None, least_erased=1):
    """More than one corrupted interval on an output, a wrong unerased symbol or a missing interval. excused gives
    the wrong symbols of each event that another check reports."""
    failures = []
    for number, (injection, result) in enumerate(zip(injections, results)):
        corrupted = [_corrupted(result, polarization, least_erased) for polarization in range(2)]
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


async def _events(dut, table, snr_db=None, pairs=False, pilot_turns=()):
    """Place a table's events from the first frame that the channel has not made yet and score them. Returns the
    session, watchdog, injections, results and the failures of the run itself. With snr_db the noise is set first,
    and where that changes it the events start a frame later, so that the noise estimate has settled. pilot_turns
    rotates single pilots, given as frame counted from the first, transmit polarization, pilot and radians."""
    frames_needed = 5 + (0 if pairs else max(row[0] for row in table))
    watchdog, link_session = await _locked(dut, frames_needed)
    first_frame = len(link_session.source.frames)
    if snr_db is not None and _set_noise(dut, link_session, snr_db):
        first_frame += 1
    for frame_number, polarization, pilot, angle in pilot_turns:
        link_session.source.pilot_rotation[(first_frame + frame_number, polarization, pilot)] = angle
    injections = (_pair_injections if pairs else _injections)(first_frame, table)
    _place(link_session, injections)
    await link.clear_causes(link_session.apb, link_session.registers_map, "LOCK_LOST", "COLD_START")
    results, _, causes, failures = await _run_events(dut, link_session, injections, frames_needed,
                                                     frames_after=0)
    if causes["LOCK_LOST"] or causes["COLD_START"]:
        failures.append(f"lock: lock lost during the events: {causes}")
    return watchdog, link_session, injections, results, failures


@cocotb.test()
async def jumps_near_interval_edges(dut):
    """One-way jumps of 20 to 160 degrees either way within seven symbols of an interval's ends: at most one interval
    corrupted on each output, and no wrong symbol unerased."""
    watchdog, link_session, injections, results, failures = await _events(dut, EDGE_JUMPS)
    failures += _interval_failures(dut, injections, results)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def quarter_turns_on_block_boundaries(dut):
    """One-way quarter turns at pilots on 64-symbol block boundaries, from the start of the pilot's period to 0.25
    symbol after its centre: at most one interval corrupted on each output, and no wrong symbol unerased."""
    watchdog, link_session, injections, results, failures = await _events(dut, BOUNDARY_TURNS)
    failures += _interval_failures(dut, injections, results)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def quarter_turns_in_consecutive_intervals(dut):
    """Two one-way quarter turns, the second in the interval after the first: every turned symbol erased, and on each
    output no interval corrupted but the two that hold the jumps."""
    watchdog, link_session, injections, results, failures = await _events(dut, CONSECUTIVE_TURNS, pairs=True)
    for injection, result, (_, _, first_degrees, _, second_degrees) in zip(injections, results, CONSECUTIVE_TURNS):
        allowed = {_label(interval_id(symbol)) for symbol, _ in injection.steps}
        corrupted = [_corrupted(result, polarization) for polarization in range(2)]
        text = (f"{first_degrees:+d} then {second_degrees:+d} deg at frame {injection.first // FRAME_LEN} index "
                f"{injection.first % FRAME_LEN} and {injection.last % FRAME_LEN} (offsets {_offset(injection.first)} "
                f"and {_offset(injection.last)} of intervals {sorted(allowed)})")
        dut._log.info("%s: wrong unerased %d, corrupted intervals X %s, Y %s", text, result["wrong"], *corrupted)
        if result["wrong"]:
            failures.append(f"wrong-data: {text}: {result['wrong']} wrong symbols unerased")
        beyond = [sorted(set(labels) - allowed) for labels in corrupted]
        if beyond[0] or beyond[1]:
            failures.append(f"over-erasure: {text}: corrupted intervals X {corrupted[0]} Y {corrupted[1]}")
        if result["missing"]:
            failures.append(f"stream: {text}: {len(result['missing'])} intervals not delivered")
    await _judge(dut, link_session, watchdog, failures)


def _excursion_failures(dut, link_session, injections, results):
    """Turned symbols of an excursion and other symbols of its window left wrong and unerased, with counts by
    length in the log."""
    failures = []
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
    return failures


@cocotb.test()
async def short_returning_excursions(dut):
    """Excursions of 50 degrees that return after 2 to 6 symbols: no wrong symbol leaves unerased. Failures are
    counted by length."""
    watchdog, link_session, injections, results, failures = await _events(dut, EXCURSIONS)
    failures += _excursion_failures(dut, link_session, injections, results)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def excursions_of_one_to_three_symbols(dut):
    """Excursions of 50, 60 and 140 degrees either way that return after 1 to 3 symbols: no wrong symbol leaves
    unerased, because on a clean link a symbol 40 degrees from every constellation point is no noise."""
    watchdog, link_session, injections, results, failures = await _events(dut, SHORT_EXCURSIONS)
    failures += _excursion_failures(dut, link_session, injections, results)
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
    if diff:
        written = await link.read(apb, registers_map, "CFG_MODE")
        if written != DIFF_MODE_WORD:
            failures.append(f"stimulus: CFG_MODE reads 0x{written:04x} in the differential frames, "
                            f"0x{DIFF_MODE_WORD:04x} expected")
    return failures


async def _differential_events(dut, table, snr_db=None):
    """Switch the transmitter and DIFF_DECODE to differential frames for the frames of a table's events, and score
    the events. With snr_db the noise changes first, a frame or more before the first differential frame."""
    frames_needed = 6 + max(row[0] for row in table)
    watchdog, link_session = await _locked(dut, frames_needed)
    if snr_db is not None:
        _set_noise(dut, link_session, snr_db)
    source = link_session.source
    first = len(source.frames) + 1
    last = first + max(row[0] for row in table)
    source.switch_at(first, Mode(diff=True))
    source.switch_at(last + 1, Mode())
    await link.clear_causes(link_session.apb, link_session.registers_map, "LOCK_LOST", "COLD_START")

    failures = await _switch_decoding(dut, link_session, first, True)
    injections = _injections(first, table)
    _place(link_session, injections)
    failures += await _switch_decoding(dut, link_session, last + 1, False)
    results, _, causes, framing = await _run_events(dut, link_session, injections, frames_needed,
                                                    frames_after=0)
    failures += framing
    if causes["LOCK_LOST"] or causes["COLD_START"]:
        failures.append(f"lock: lock lost during the events: {causes}")
    return watchdog, link_session, injections, results, failures


def _difference_failures(link_session, injections, table, erased=True):
    """The difference across each jump of more than 45 degrees left unerased on an output, or with erased False only
    where it is also wrong. Returns the failures and, per event, the wrong symbols at the jump itself, which the
    interval check then leaves to this one."""
    failures, excused = [], []
    for injection, row in zip(injections, table):
        symbol = injection.first
        wrong = {polarization for polarization, offset in wrong_unerased(link_session, symbol, 1) if offset == 0}
        excused.append(len(wrong))
        for polarization, _ in link_events.unerased_clipped(link_session, [symbol]):
            if polarization in wrong or (erased and abs(row[2]) > 45):
                failures.append(f"difference-unerased: pol {polarization}: the difference across the {row[2]:+d} deg "
                                f"jump at frame {symbol // FRAME_LEN} index {symbol % FRAME_LEN} (offset "
                                f"{_offset(symbol)}) left unerased, {'wrong' if polarization in wrong else 'right'}")
    return failures, excused


@cocotb.test()
async def differential_frames_quarter_turns(dut):
    """Quarter-turn jumps in differential frames: the symbol whose difference spans the jump is erased on both
    outputs, no wrong symbol leaves unerased, and no more than one interval is corrupted on each output."""
    watchdog, link_session, injections, results, failures = await _differential_events(dut, DIFF_JUMPS)
    unerased, excused = _difference_failures(link_session, injections, DIFF_JUMPS)
    failures += unerased
    failures += _interval_failures(dut, injections, results, excused)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def differential_frames_late_jumps(dut):
    """One-way jumps of 40 to 150 degrees either way at offsets 24 to 31 in differential frames: no wrong difference
    left unerased, and at most one interval corrupted on each output."""
    watchdog, link_session, injections, results, failures = await _differential_events(dut, DIFF_LATE_JUMPS)
    unerased, excused = _difference_failures(link_session, injections, DIFF_LATE_JUMPS, erased=False)
    failures += unerased
    failures += _interval_failures(dut, injections, results, excused)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def differential_frames_jumps_at_14_db(dut):
    """At 14 dB, with CFG_MODE 0x3420, one-way jumps of 40 to 150 degrees either way in differential frames: no
    wrong difference left unerased, the one across the jump included, and at most one interval erased or holding a
    wrong symbol on each output."""
    watchdog, link_session, injections, results, failures = await _differential_events(
        dut, NOISY_DIFF_JUMPS, snr_db=NOISY_SNR_DB)
    unerased, excused = _difference_failures(link_session, injections, NOISY_DIFF_JUMPS, erased=False)
    failures += unerased
    failures += _interval_failures(dut, injections, results, excused, least_erased=NOISY_ERASED_INTERVAL)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def excursions_of_three_to_six_symbols_at_14_db(dut):
    """At 14 dB, excursions of 50, 60 and 140 degrees either way that return after 3 to 6 symbols: no wrong symbol
    leaves unerased."""
    watchdog, link_session, injections, results, failures = await _events(dut, NOISY_EXCURSIONS,
                                                                          snr_db=NOISY_SNR_DB)
    failures += _excursion_failures(dut, link_session, injections, results)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def three_symbol_excursions_at_14_db(dut):
    """At 14 dB, excursions of 50, 60 and 140 degrees either way that return after 3 symbols (six after 4 to 6):
    every turned symbol erased or right, no other wrong symbol unerased, and on each output at most one interval
    erased (16 or more symbols) or holding a wrong symbol."""
    watchdog, link_session, injections, results, failures = await _events(dut, THREE_SYMBOL_EXCURSIONS,
                                                                          snr_db=NOISY_SNR_DB)
    failures += _excursion_failures(dut, link_session, injections, results)
    failures += _one_interval_failures(dut, link_session, injections, results,
                                       least_erased=NOISY_ERASED_INTERVAL, erasure_only=True)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def slip_next_pilot_reads_back_on_one_polarization(dut):
    """A one-way quarter turn whose next pilot reads back below 45 degrees on one polarization: no wrong symbol
    unerased, and on each output no interval corrupted but the turn's own and the one after it."""
    table = [(0, position, degrees, 0) for position, degrees, _, _ in READ_BACK_TURNS]
    pilot_turns = [(0, polarization, (position - TRAIN_LEN) // SPACING + 1,
                    np.radians(sign * READ_BACK_DEGREES - degrees))
                   for position, degrees, sign, polarization in READ_BACK_TURNS]
    watchdog, link_session, injections, results, failures = await _events(dut, table, snr_db=CLEAN_SNR_DB,
                                                                          pilot_turns=pilot_turns)
    for injection, result, (*_, polarization) in zip(injections, results, READ_BACK_TURNS):
        allowed = {_label(interval_id(injection.first) + k) for k in range(2)}
        corrupted = [_corrupted(result, output) for output in range(2)]
        text = f"{_describe(injection, result)}, read back on pol {polarization}"
        dut._log.info("%s: wrong unerased %d, corrupted intervals X %s, Y %s", text, result["wrong"], *corrupted)
        if result["wrong"]:
            failures.append(f"wrong-data: {text}: {result['wrong']} wrong symbols unerased")
        if any(set(labels) - allowed for labels in corrupted):
            failures.append(f"over-erasure: {text}: corrupted intervals X {corrupted[0]} Y {corrupted[1]} where "
                            f"{sorted(allowed)} may be")
        if result["missing"]:
            failures.append(f"stream: {text}: {len(result['missing'])} intervals not delivered")
    await _judge(dut, link_session, watchdog, failures)


def _wrong_around(injection, result, polarization):
    """Wrong unerased symbols of one output before the event's interval, in it and after it."""
    own = interval_id(injection.first)
    counts = [0, 0, 0]
    low, high = result["window"]
    for interval in range(low, high + 1):
        rows = result["intervals"].get(_label(interval))
        if interval % (PILOTS + 1) and rows and rows[polarization] is not None:
            counts[(interval > own) - (interval < own) + 1] += rows[polarization][1]
    return counts


def _erased_offsets(link_session, interval, polarization):
    """Offsets from the pilot of the erased payload symbols of one interval on one output."""
    frame_index, pilot = divmod(interval, PILOTS + 1)
    pilot -= 1
    for monitor in link_session.scoreboard.monitors:
        fec = monitor.fec
        if (monitor.polarization != polarization or len(fec.frames) != len(fec.score.frame_index)
                or frame_index not in fec.score.frame_index):
            continue
        erasure, _ = fec.frames[fec.score.frame_index.index(frame_index)]
        payload = np.flatnonzero(tb.frame.PAYLOAD_INTERVAL == pilot)
        return [int(tb.frame.PAYLOAD_POSITIONS[i]) - at(pilot, 0) for i in payload if erasure[i]]
    return None


def _corrupted_rows(link_session, result, polarization, least_erased):
    """Erased and wrong symbols of each corrupted interval of one output, with the erased offsets where the
    interval is not erased whole."""
    rows = {}
    for label in _corrupted(result, polarization, least_erased):
        erased, wrong = result["intervals"][label][polarization]
        rows[label] = (erased, wrong)
        if 0 < erased < SPACING - 1:
            frame_index, pilot = (int(part) for part in label.split("."))
            offsets = _erased_offsets(link_session, frame_index * (PILOTS + 1) + pilot + 1, polarization)
            rows[label] = (erased, wrong, f"erased at offsets {offsets}")
    return rows


def _one_interval_failures(dut, link_session, injections, results, least_erased=1, erasure_only=False):
    """More than one interval erased or holding a wrong symbol on an output and, unless erasure_only, wrong unerased
    symbols, placed before, in and after the event's own interval, and intervals not delivered."""
    failures = []
    for injection, result in zip(injections, results):
        corrupted = [_corrupted_rows(link_session, result, polarization, least_erased) for polarization in range(2)]
        text = _describe(injection, result)
        dut._log.info("%s: wrong unerased %d, erased and wrong symbols of the corrupted intervals X %s, Y %s", text,
                      result["wrong"], *corrupted)
        if max(len(c) for c in corrupted) > 1:
            failures.append(f"over-erasure: {text}: erased and wrong symbols of the corrupted intervals X "
                            f"{corrupted[0]} Y {corrupted[1]}")
        if erasure_only:
            continue
        if result["wrong"]:
            before, within, after = zip(*(_wrong_around(injection, result, p) for p in range(2)))
            failures.append(f"wrong-data: {text}: wrong symbols unerased (X, Y) before its interval {before}, in it "
                            f"{within}, after it {after}")
        if result["missing"]:
            failures.append(f"stream: {text}: {len(result['missing'])} intervals not delivered")
    return failures


@cocotb.test()
async def one_way_jumps_folded_near_quarter_turns(dut):
    """One-way jumps 20 degrees from a quarter-turn multiple at offsets 28 to 31, and 45 degrees from one at offsets
    2 to 10: on each output at most one interval erased or holding a wrong symbol, and no wrong symbol unerased,
    neither after the next pilot nor before the jump's own."""
    watchdog, link_session, injections, results, failures = await _events(dut, FOLDED_JUMPS, snr_db=CLEAN_SNR_DB)
    failures += _one_interval_failures(dut, link_session, injections, results)
    await _judge(dut, link_session, watchdog, failures)


@cocotb.test()
async def quarter_turns_at_pilot_centres(dut):
    """One-way quarter turns of either sign stepping at a pilot's centre, 0.25 symbol either side of it or 0.1
    symbol after it, on pilots on and off 64-symbol block boundaries: on each output at most one interval erased or
    holding a wrong symbol, and no wrong symbol unerased."""
    watchdog, link_session, injections, results, failures = await _events(dut, PILOT_CENTRE_TURNS,
                                                                          snr_db=CLEAN_SNR_DB)
    failures += _one_interval_failures(dut, link_session, injections, results)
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
    config, source = link_session.config, link_session.source
    _set_noise(dut, link_session, STEP_SNR_DB)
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
