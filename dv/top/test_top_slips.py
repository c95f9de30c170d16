"""Slip containment at the top level: phase jumps, estimator slips and clipped bursts on a locked link."""

import dataclasses
import json
import os
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import session  # noqa: E402
import tb  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SNR_DB = float(os.environ.get("SCV_SLIP_SNR_DB", "10.5"))
CPE_N = int(os.environ.get("SCV_SLIP_CPE_N", "4"))
EVENTS = int(os.environ.get("SCV_SLIP_EVENTS", "40"))
OVERHEAD_FRAMES = int(os.environ.get("SCV_OVERHEAD_FRAMES", "12"))
RESULTS = os.environ.get("SCV_RESULTS")

FRAME_LEN = tb.frame.FRAME_LEN
TRAIN_LEN = tb.frame.TRAIN_LEN
SPACING = tb.frame.PILOT_SPACING
PILOTS = tb.frame.PILOTS
FRAMES_AHEAD = 2
# events are this many symbols apart, so that no two share a window of pilots
GAP = (1800, 3400)
BLOCK = 64
JUMP_DEGREES = (3, 10, 25, 40, 45, 50, 70, 90, 110, 135, 160, 180)
# an interval with this many wrong unerased symbols carries data that the event spoiled; noise at BER 1e-3
# puts three in one interval of 31 about once in 3e4 intervals
WRONG_LIMIT = 3
# an interval counts as erased by the pilot rules from this many erased symbols; fewer come from clipped samples
ERASED_INTERVAL = 16
# intervals before the first one the event touches and after the last one, in which its damage is sought
BEFORE, AFTER = 1, 4
# a returning excursion further than this from a multiple of 90 degrees moves the estimate far enough to be
# flagged, so it must leave no wrong symbol unerased
FOLD_LIMIT = 25
# The long runs fail on such excursions. The CI run of slip_containment only reports them, and
# returning_excursions checks a few of them at 14 dB.
FOLD_CHECK = os.environ.get("SCV_SLIP_FOLD_CHECK", "0") == "1"


def _labels(name):
    return [item for item in os.environ.get(name, "").split(",") if item]


# Replay of a stretch of a long run. The channel makes that run's codes from its start with every one of its events,
# and the design starts cold REPLAY_LEAD frames before the first event chosen, so that it meets the chosen events on
# the same codes. REPLAY_FIRST_FRAME is the frame at which the long run placed its events, two after the one it
# locked in. Events are chosen by their number in the run, singly or as ranges (3,17-20); a rotated interval with
# no event of its own is replayed through the events around it.
REPLAY_EVENTS = sorted({number for item in _labels("SCV_SLIP_REPLAY_EVENTS")
                         for number in range(int(item.split("-")[0]), int(item.split("-")[-1]) + 1)})
REPLAY_FIRST_FRAME = int(os.environ.get("SCV_SLIP_REPLAY_FIRST_FRAME", "0"))
REPLAY_LEAD = int(os.environ.get("SCV_SLIP_REPLAY_LEAD", "24"))
REPLAY = bool(REPLAY_EVENTS)


# How each kind of injection is reported. A one-way jump and a fast one-way turn, on which the estimator
# may slip, must be contained. An excursion that returns before the next pilot is a limit of the frame
# format when it is a multiple of a quarter turn, and is reported with its rate otherwise.
CLASSES = {"jump": "one-way jump", "ramp": "estimator slip", "jump_and_return": "returning excursion",
           "ramp_and_return": "returning excursion", "burst": "clipped burst"}
CONTAINED = ("one-way jump", "estimator slip")


@dataclasses.dataclass
class Injection:
    kind: str
    steps: list
    first: int
    last: int
    boundary: bool = False

    @property
    def turn_degrees(self):
        return float(np.degrees(sum(angle for symbol, angle in self.steps if angle * self.steps[0][1] > 0)))

    @property
    def category(self):
        return CLASSES[self.kind]

    @property
    def quarter_multiple(self):
        return round(abs(self.turn_degrees)) % 90 == 0

    @property
    def folded_degrees(self):
        """Distance of the turn from the nearest multiple of 90 degrees."""
        angle = round(abs(self.turn_degrees)) % 90
        return min(angle, 90 - angle)

    def describe(self):
        frame_index, position = divmod(self.first, FRAME_LEN)
        return (f"{self.kind} of {self.turn_degrees:+.0f} deg at frame {frame_index} index {position}, "
                f"{self.last - self.first + 1} symbols{', block boundary' if self.boundary else ''}")


def interval_id(symbol):
    """Global pilot interval of a transmit symbol; training symbols take the slot of the training word."""
    frame_index, position = divmod(symbol, FRAME_LEN)
    if position < TRAIN_LEN:
        return frame_index * (PILOTS + 1)
    return frame_index * (PILOTS + 1) + 1 + (position - TRAIN_LEN) // SPACING


def interval_label(interval):
    return f"{interval // (PILOTS + 1)}.{interval % (PILOTS + 1) - 1}"


def _within_interval(symbol, length):
    """Move symbol so that symbol .. symbol + length stays between two pilots of one interval."""
    frame_index, position = divmod(symbol, FRAME_LEN)
    if position < TRAIN_LEN:
        position = TRAIN_LEN + 1
    start = TRAIN_LEN + (position - TRAIN_LEN) // SPACING * SPACING + 1
    offset = min(position - start, SPACING - 1 - length - 1)
    return frame_index * FRAME_LEN + start + max(offset, 0)


def _ramp(first, angle, length):
    return [(first + k, angle / length) for k in range(length)]


def make_injections(rng, first_symbol, count):
    """Jumps of both signs from a few degrees to pi, a jump and its return in one interval, and fast quarter
    and half turns that the estimator may follow or slip on, each also taken back. Every fifth event starts on
    a 64-symbol block boundary."""
    kinds = ("jump", "jump_and_return", "ramp", "ramp_and_return")
    injections = []
    symbol = first_symbol
    for number in range(count):
        symbol += int(rng.integers(*GAP))
        if number % 5 == 4:
            symbol = -(-symbol // BLOCK) * BLOCK
        kind = kinds[number % len(kinds)]
        sign = 1 if rng.random() < 0.5 else -1
        if kind == "jump":
            angle = sign * np.radians(JUMP_DEGREES[int(rng.integers(len(JUMP_DEGREES)))])
            steps = [(symbol, angle)]
        elif kind == "jump_and_return":
            angle = sign * np.radians(JUMP_DEGREES[int(rng.integers(len(JUMP_DEGREES)))])
            length = int(rng.integers(2, 20))
            start = symbol if number % 5 == 4 else _within_interval(symbol, length)
            steps = [(start, angle), (start + length, -angle)]
        else:
            turn = sign * np.pi / 2 * (1 if rng.random() < 0.75 else 2)
            length = int(rng.integers(2, 7))
            start = symbol if number % 5 == 4 else _within_interval(symbol, length)
            steps = _ramp(start, turn, length)
            if kind == "ramp_and_return":
                hold = int(rng.integers(3, 12))
                start = symbol if number % 5 == 4 else _within_interval(symbol, 2 * length + hold)
                steps = _ramp(start, turn, length) + _ramp(start + length + hold, -turn, length)
        first = min(s for s, _ in steps)
        last = max(s for s, _ in steps)
        injections.append(Injection(kind, steps, first, last, first % BLOCK == 0))
        symbol = last
    return injections


def interval_table(monitor):
    """Per global interval of one polarization: erased payload symbols, wrong unerased symbols, payload count."""
    fec = monitor.fec
    table = {}
    if len(fec.frames) != len(fec.score.frame_index):
        return None
    for (erasure, llr), index in zip(fec.frames, fec.score.frame_index):
        sent = fec.transmitted[index][monitor.polarization]
        hard = (llr[:, :sent.shape[1]] < 0).astype(np.int8)
        wrong = (np.any(hard != sent, axis=1) | np.any(llr[:, :sent.shape[1]] == 0, axis=1)) & ~erasure
        ids = index * (PILOTS + 1) + 1 + tb.frame.PAYLOAD_INTERVAL
        erased = np.bincount(ids - ids[0], weights=erasure, minlength=PILOTS)
        bad = np.bincount(ids - ids[0], weights=wrong, minlength=PILOTS)
        for k in range(PILOTS):
            table[ids[0] + k] = (int(erased[k]), int(bad[k]))
    return table


def assess(injections, tables):
    """Corrupted intervals of every event on each output, and the background outside the event windows. An
    interval is corrupted on an output that erases it or leaves WRONG_LIMIT or more wrong symbols in it
    unerased, and an event counts the intervals of its worse output."""
    results = []
    windows = set()
    for injection in injections:
        low = interval_id(injection.first) - BEFORE
        high = interval_id(injection.last) + AFTER
        ids = [i for i in range(low, high + 1) if i % (PILOTS + 1) != 0]
        windows.update(ids)
        touched = range(interval_id(injection.first), interval_id(injection.last) + 1)
        corrupted_on = [[] for _ in tables]
        extra, one_sided, unerased, missing, erased_either = [], [], [], [], []
        for i in ids:
            rows = [table.get(i) for table in tables]
            if any(row is None for row in rows):
                missing.append(i)
                continue
            erased = [row[0] >= ERASED_INTERVAL for row in rows]
            wrong = [row[1] for row in rows]
            if any(erased):
                erased_either.append(interval_label(i))
            if max(wrong) >= WRONG_LIMIT:
                unerased.append(i)
            for polarization in range(len(tables)):
                if erased[polarization] or wrong[polarization] >= WRONG_LIMIT:
                    corrupted_on[polarization].append(interval_label(i))
            if all(erased) and i not in touched:
                extra.append(i)
            elif any(erased) and not all(erased):
                one_sided.append(i)
        detail = {interval_label(i): [table.get(i) for table in tables] for i in ids}
        results.append({"event": injection.describe(), "kind": injection.kind, "category": injection.category,
                        "angle": round(abs(injection.turn_degrees)), "folded": injection.folded_degrees,
                        "boundary": injection.boundary,
                        "limit": injection.category not in CONTAINED and injection.quarter_multiple,
                        "window": [low, high], "first": injection.first,
                        "steps": [(int(symbol), round(float(np.degrees(angle)), 1)) for symbol, angle in injection.steps],
                        "intervals": detail,
                        "corrupted": max(len(labels) for labels in corrupted_on) + len(missing),
                        "corrupted_on": corrupted_on, "unerased": unerased, "missing": missing,
                        "extra_erased": len(extra), "one_sided": len(one_sided), "erased_either": erased_either,
                        "wrong": sum(tables[p].get(i, (0, 0))[1] for p in range(2) for i in ids)})
    outside = [i for i in set(tables[0]) & set(tables[1]) if i not in windows]
    background = {
        "intervals": len(outside),
        "erased_per_polarization": [sum(table[i][0] >= ERASED_INTERVAL for i in outside) / max(len(outside), 1) for table in tables],
        "wrong_symbols_per_interval": sum(table[i][1] for table in tables for i in outside) / max(2 * len(outside), 1),
    }
    return results, background


def by_kind(results):
    """Rows of category, angle and block boundary: events, those corrupting more than one interval and those
    leaving wrong symbols unerased."""
    rows = {}
    for result in results:
        key = (result["category"], result["angle"], result["boundary"])
        row = rows.setdefault(key, {"kind": key[0], "angle": key[1], "boundary": key[2], "limit": result["limit"],
                                    "events": 0, "over_one_interval": 0, "unerased": 0})
        row["events"] += 1
        row["over_one_interval"] += result["corrupted"] > 1
        row["unerased"] += bool(result["unerased"])
    return [rows[key] for key in sorted(rows)]


def log_table(log, rows):
    log.info("%-20s %6s %9s %7s %14s %9s", "kind", "angle", "boundary", "events", "over 1 interval", "unerased")
    for row in rows:
        log.info("%-20s %6d %9s %7d %14d %9d%s", row["kind"], row["angle"], "on" if row["boundary"] else "off",
                 row["events"], row["over_one_interval"], row["unerased"], "  (limit)" if row["limit"] else "")
    for category in sorted({row["kind"] for row in rows}):
        for limit in (False, True):
            chosen = [row for row in rows if row["kind"] == category and row["limit"] == limit]
            events = sum(row["events"] for row in chosen)
            if events:
                log.info("%s%s: %d events, %d over one interval (%.1f%%), %d with wrong symbols unerased (%.1f%%)",
                         category, ", quarter-turn multiples" if limit else "", events,
                         sum(row["over_one_interval"] for row in chosen),
                         100 * sum(row["over_one_interval"] for row in chosen) / events,
                         sum(row["unerased"] for row in chosen), 100 * sum(row["unerased"] for row in chosen) / events)


def by_folded(results):
    """Returning excursions by their distance from the nearest multiple of 90 degrees."""
    rows = {}
    for result in results:
        if result["category"] in CONTAINED:
            continue
        row = rows.setdefault(result["folded"], {"folded": result["folded"], "events": 0, "over_one_interval": 0,
                                                 "unerased": 0})
        row["events"] += 1
        row["over_one_interval"] += result["corrupted"] > 1
        row["unerased"] += bool(result["unerased"])
    return [rows[key] for key in sorted(rows)]


def log_folded(log, rows):
    log.info("returning excursions by folded angle (degrees from the nearest multiple of 90):")
    log.info("%6s %7s %14s %9s", "folded", "events", "over 1 interval", "unerased")
    for row in rows:
        log.info("%6d %7d %14d %9d%s", row["folded"], row["events"], row["over_one_interval"], row["unerased"],
                 "" if row["folded"] > FOLD_LIMIT else "  (limit)")


def violation_interval(text):
    """Global interval named by a scoreboard violation, or None when it names none."""
    match = re.search(r"frame (\d+) interval (\d+)", text)
    if not match:
        return None
    return int(match.group(1)) * (PILOTS + 1) + 1 + int(match.group(2))


def checked(result, fold_check):
    return result["category"] in CONTAINED or (fold_check and result["folded"] > FOLD_LIMIT)


def event_failures(results, link_session, fold_check=FOLD_CHECK, excused=(), from_interval=0):
    """Failures of the contained kinds and, with fold_check, of returning excursions past the fold limit, and
    scoreboard violations outside the windows of the other returning excursions. Violations in intervals before
    from_interval or in the excused ones are left out as well."""
    failures = []
    for result in results:
        event = result["event"]
        if result["category"] in CONTAINED:
            if result["corrupted"] > 1:
                failures.append(f"over-erasure: {event}: {result['corrupted']} corrupted intervals on one output, "
                                f"X {result['corrupted_on'][0]}, Y {result['corrupted_on'][1]}")
        elif not checked(result, fold_check):
            continue
        else:
            event = f"{event}, {result['folded']} degrees from a quarter-turn multiple"
        if result["unerased"]:
            failures.append(f"wrong-data: {event}: unerased wrong data in intervals "
                            f"{[interval_label(i) for i in result['unerased']]}")
        if result["missing"]:
            failures.append(f"stream: {event}: {len(result['missing'])} intervals of its window missing")
    excused = set(excused)
    for result in results:
        if not checked(result, fold_check):
            excused.update(range(result["window"][0], result["window"][1] + 1))
    for monitor in link_session.scoreboard.monitors:
        kept = [v for v in link_session.new_violations(monitor) if violation_interval(v) not in excused
                and (violation_interval(v) is None or violation_interval(v) >= from_interval)]
        failures += link_events.tagged("stream", kept[:4])
    return failures


def _frame_cycles(dut):
    return FRAME_LEN // tb.out_lanes(dut)


async def _locked(dut, watchdog_cycles, snr_db=SNR_DB, cpe_n=CPE_N):
    """A locked link at snr_db and N. A link at N that the last test handed on is taken over, with its noise set to
    snr_db from the next generated block on, which saves a cold start."""
    watchdog, link_session = await session.locked_link(dut, ("slips", SEED, cpe_n), watchdog_cycles, snr_db=snr_db,
                                                       seed=SEED, cpe_n=cpe_n)
    if link_session.config.snr_db != snr_db:
        dut._log.info("noise of the link set from %.1f dB to %.1f dB", link_session.config.snr_db, snr_db)
        link_session.config.snr_db = snr_db
        link_session.driver.link.noise_var = 10 ** (-snr_db / 10)
    return watchdog, link_session


def _place(link_session, injections):
    _place_events(link_session.config, injections)


def _place_events(config, injections):
    for injection in injections:
        for symbol, angle in injection.steps:
            config.events.append(tb.channel.Event(int(symbol), "phase_jump", float(angle)))


def _run_failures(link_session, causes):
    """Stream violations since the running test began, and a lock lost during it."""
    failures = []
    for monitor in link_session.scoreboard.monitors:
        failures += link_events.tagged("stream", link_session.new_violations(monitor)[:4])
    if causes["LOCK_LOST"] or causes["COLD_START"]:
        failures.append(f"lock: lock lost during the run: {causes}")
    return failures


async def _judge(dut, link_session, watchdog, failures, logged=None):
    """Log the failures, hand the link on to the next test and fail on any."""
    for failure in failures[:logged]:
        dut._log.error(failure)
    watchdog.stop()
    await session.hand_on(dut, link_session)
    link_events.raise_failures(failures)


async def _run_events(dut, link_session, injections, frames_needed, frames_after=1):
    """Wait until the window after the last event has left and frames_after more frames, then score every event.
    Returns the results, the background, the causes seen and any failure of the framing."""
    apb, registers_map, scoreboard = link_session.apb, link_session.registers_map, link_session.scoreboard
    last_frame = interval_id(max(i.last for i in injections) + AFTER * SPACING) // (PILOTS + 1)
    await link.wait_transmit_frame(dut, scoreboard, last_frame + frames_after - 1,
                                   3 * frames_needed * _frame_cycles(dut))
    causes = await link.causes_seen(apb, registers_map, "LOCK_LOST", "COLD_START", "SLIP")
    scoreboard.report(dut._log)
    tables = [interval_table(monitor) for monitor in scoreboard.monitors]
    failures = []
    if any(table is None for table in tables):
        failures.append("an output frame matched no transmitted frame")
        tables = [table or {} for table in tables]
    results, background = assess(injections, tables)
    return results, background, causes, failures


def save_stream(path, link_session, injections):
    """Per-symbol decisions, erasures and scoreboard violations of the run, and the driven codes, for tracing an
    event offline."""
    arrays = {"codes": link_session.driver.codes(),
              "first": np.array([i.first for i in injections]), "last": np.array([i.last for i in injections])}
    for monitor in link_session.scoreboard.monitors:
        fec = monitor.fec
        if len(fec.frames) != len(fec.score.frame_index):
            continue
        pol = monitor.polarization
        arrays[f"index_{pol}"] = np.array(fec.score.frame_index)
        arrays[f"erasure_{pol}"] = np.array([erasure for erasure, _ in fec.frames], dtype=bool)
        arrays[f"hard_{pol}"] = np.array([(llr[:, :2] < 0) for _, llr in fec.frames], dtype=np.int8)
        arrays[f"zero_{pol}"] = np.array([np.any(llr[:, :2] == 0, axis=1) for _, llr in fec.frames], dtype=bool)
        arrays[f"sent_{pol}"] = np.array([fec.transmitted[index][pol] for index in fec.score.frame_index],
                                         dtype=np.int8)
        arrays[f"violations_{pol}"] = np.array(link_session.new_violations(monitor), dtype=str)
    np.savez_compressed(path, **arrays)


def _unchecked_windows(injections):
    """Intervals around the returning excursions that the run does not judge."""
    windows = set()
    for injection in injections:
        if injection.category not in CONTAINED and not (FOLD_CHECK and injection.folded_degrees > FOLD_LIMIT):
            windows.update(range(interval_id(injection.first) - BEFORE, interval_id(injection.last) + AFTER + 1))
    return windows


async def _replay_link(dut):
    """The long run's channel with all its events, met by a cold start REPLAY_LEAD frames before the chosen ones."""
    injections = make_injections(np.random.default_rng(SEED + 77), REPLAY_FIRST_FRAME * FRAME_LEN, EVENTS)
    chosen = [injections[number] for number in REPLAY_EVENTS]
    first_frame = min(injection.first for injection in chosen) // FRAME_LEN
    last_frame = max(injection.last for injection in chosen) // FRAME_LEN
    start_frame = max(first_frame - REPLAY_LEAD, 0)
    frames_needed = last_frame - start_frame + 4
    dut._log.info("replay of events %d to %d (frames %d to %d) from a cold start at frame %d", REPLAY_EVENTS[0],
                  REPLAY_EVENTS[-1], first_frame, last_frame, start_frame)
    watchdog, link_session = await session.locked_link(
        dut, ("replay", SEED, CPE_N), link.COLD_START_CYCLES + 16384 + 3 * frames_needed * _frame_cycles(dut),
        snr_db=SNR_DB, seed=SEED, cpe_n=CPE_N, setup=lambda config, source: _place_events(config, injections),
        skip_symbols=start_frame * FRAME_LEN)
    failures = []
    locked_at = max(monitor.fec.score.frame_index[0] for monitor in link_session.scoreboard.monitors)
    if locked_at > first_frame - 2:
        failures.append(f"the design delivered frame {locked_at} first, too late for frame {first_frame}")
    return watchdog, link_session, injections, chosen, frames_needed, failures


@cocotb.test()
async def slip_containment(dut):
    """Every one-way jump or estimator slip corrupts at most one pilot interval of each output, and every wrong
    symbol in it is erased. Returning excursions are reported by angle and folded angle, and the long runs fail
    those past the fold limit that leave wrong data unerased."""
    if REPLAY:
        watchdog, link_session, injections, chosen, frames_needed, failures = await _replay_link(dut)
    else:
        frames_needed = FRAMES_AHEAD + 2 + EVENTS * GAP[1] // FRAME_LEN
        watchdog, link_session = await _locked(dut, link.COLD_START_CYCLES + 16384 +
                                               3 * frames_needed * _frame_cycles(dut))
        first_frame = len(link_session.source.frames) + FRAMES_AHEAD
        dut._log.info("events placed from frame %d on", first_frame)
        injections = make_injections(np.random.default_rng(SEED + 77), first_frame * FRAME_LEN, EVENTS)
        _place(link_session, injections)
        chosen, failures = injections, []
    apb, registers_map = link_session.apb, link_session.registers_map
    await link.clear_causes(apb, registers_map, "LOCK_LOST", "COLD_START", "SLIP")

    results, background, causes, framing = await _run_events(dut, link_session, chosen, frames_needed)
    failures += link_events.tagged("stream", framing)
    counts = [r["corrupted"] for r in results]
    worst = max(counts)
    histogram = {str(value): counts.count(value) for value in sorted(set(counts))}
    extras = [r["extra_erased"] for r in results]
    extra_histogram = {str(value): extras.count(value) for value in sorted(set(extras))}
    table = by_kind(results)
    folded = by_folded(results)
    log_table(dut._log, table)
    log_folded(dut._log, folded)
    dut._log.info("slip containment: %d events at %.1f dB, N = %d, corrupted intervals per event %s, worst %d, "
                  "clean intervals erased on both outputs per event %s, intervals erased on one output only %d, "
                  "events with wrong unerased data %d, background %s, SLIP %s", len(results), SNR_DB, CPE_N,
                  histogram, worst, extra_histogram, sum(r["one_sided"] for r in results),
                  sum(1 for r in results if r["unerased"]), json.dumps(background), causes["SLIP"])
    if REPLAY:
        for number, result in zip(REPLAY_EVENTS, results):
            dut._log.info("event %d, %s: unerased wrong data in %s, erased intervals %s, intervals %s", number,
                          result["event"], [interval_label(i) for i in result["unerased"]], result["erased_either"],
                          result["intervals"])
        failures += event_failures(results, link_session, excused=_unchecked_windows(injections),
                                   from_interval=min(result["window"][0] for result in results))
    else:
        failures += event_failures(results, link_session)
    if causes["LOCK_LOST"] or causes["COLD_START"]:
        failures.append(f"lock: lock lost during the run: {causes}")
    if RESULTS:
        pathlib.Path(RESULTS).write_text(json.dumps({
            "snr_db": SNR_DB, "cpe_n": CPE_N, "events": len(results), "worst": worst, "histogram": histogram,
            "extra_erased": extra_histogram, "by_kind": table, "by_folded": folded,
            "background": background, "results": results}, indent=1))
        path = pathlib.Path(RESULTS)
        try:
            save_stream(path.with_name(path.stem + "_stream.npz"), link_session, chosen)
        except (OSError, ValueError) as error:
            failures.append(f"stream not saved: {error}")
    await _judge(dut, link_session, watchdog, failures, logged=12)


@cocotb.test()
async def erasure_overhead(dut):
    """Share of the payload erased on a clean locked link at the same SNR and window."""
    watchdog, link_session = await _locked(
        dut, link.COLD_START_CYCLES + 16384 + 3 * (OVERHEAD_FRAMES + 4) * _frame_cycles(dut))
    scoreboard = link_session.scoreboard
    start = [m.fec.score.frames for m in scoreboard.monitors]
    erased_before = [m.fec.score.erased_symbols for m in scoreboard.monitors]
    errors_before = [(m.fec.score.bit_errors, m.fec.score.bits) for m in scoreboard.monitors]
    await link.wait_frames(dut, scoreboard, max(start) + OVERHEAD_FRAMES,
                           3 * (OVERHEAD_FRAMES + 2) * _frame_cycles(dut))
    shares = []
    errors, bits = 0, 0
    for monitor, frames_before, erased, (errors_then, bits_then) in zip(scoreboard.monitors, start, erased_before,
                                                                        errors_before):
        frames_run = monitor.fec.score.frames - frames_before
        shares.append((monitor.fec.score.erased_symbols - erased) / (frames_run * tb.frame.PAYLOAD_LEN))
        errors += monitor.fec.score.bit_errors - errors_then
        bits += monitor.fec.score.bits - bits_then
    scoreboard.report(dut._log)
    failures = link_session.stream_failures(allow_wrong=True)
    ber = errors / bits if bits else float("nan")
    dut._log.info("erasure overhead at %.1f dB, N = %d: %s of the payload erased over %d frames, BER %.3g",
                  SNR_DB, CPE_N, ", ".join(f"{share:.4%}" for share in shares), OVERHEAD_FRAMES, ber)
    if RESULTS:
        path = pathlib.Path(RESULTS)
        path.with_name(path.stem + "_overhead.json").write_text(json.dumps(
            {"snr_db": SNR_DB, "cpe_n": CPE_N, "frames": OVERHEAD_FRAMES, "erased_share": shares, "ber": ber}))
    watchdog.stop()
    await session.hand_on(dut, link_session)
    assert not failures, "; ".join(failures)


# High enough that noise leaves no wrong symbol in an event window, so every wrong unerased symbol is the
# event's own
CLEAN_SNR_DB = 14.0
CLEAN_GAP = 1800

# kind, degrees, symbols the turn takes, on a 64-symbol block boundary
CLEAN_EVENTS = (
    ("jump", 10, 1, False),
    ("jump", -45, 1, False),
    ("jump", 90, 1, False),
    ("jump", -135, 1, False),
    ("jump", 180, 1, False),
    ("jump", 70, 1, False),
    ("ramp", 90, 3, False),
    ("ramp", -180, 4, False),
    ("jump", -90, 1, True),
    ("ramp", 90, 2, True),
)


def make_clean_events(first_symbol):
    injections = []
    symbol = first_symbol
    for kind, degrees, length, boundary in CLEAN_EVENTS:
        symbol += CLEAN_GAP
        start = -(-symbol // BLOCK) * BLOCK if boundary else _within_interval(symbol, length)
        steps = _ramp(start, np.radians(degrees), length)
        injections.append(Injection(kind, steps, start, start + length - 1, boundary))
        symbol = start + length
    return injections


async def _clean_locked(dut, frames_needed, cpe_n=4):
    return await _locked(dut, link.COLD_START_CYCLES + 16384 + 3 * frames_needed * _frame_cycles(dut),
                         snr_db=CLEAN_SNR_DB, cpe_n=cpe_n)


def _strict_failures(results):
    """Any wrong unerased symbol in an event window, more than one interval erased on an output, a missing
    interval."""
    failures = []
    for result in results:
        erased = [erased_on(result, polarization) for polarization in range(2)]
        if result["wrong"]:
            failures.append(f"wrong-data: {result['event']}: {result['wrong']} wrong symbols unerased")
        if max(len(labels) for labels in erased) > 1:
            failures.append(f"over-erasure: {result['event']}: intervals erased X {erased[0]}, Y {erased[1]}")
        if result["missing"]:
            failures.append(f"stream: {result['event']}: {len(result['missing'])} intervals of its window missing")
    return failures


@cocotb.test()
async def slips_one_interval(dut):
    """At 14 dB and N = 4: every one-way jump or estimator slip leaves no wrong symbol unerased and erases at most
    one interval of each output, on a block boundary too."""
    frames_needed = 1 + 3 + len(CLEAN_EVENTS) * CLEAN_GAP // FRAME_LEN
    watchdog, link_session = await _clean_locked(dut, frames_needed)
    injections = make_clean_events((len(link_session.source.frames) + 1) * FRAME_LEN)
    _place(link_session, injections)
    await link.clear_causes(link_session.apb, link_session.registers_map, "LOCK_LOST", "COLD_START")

    results, _, causes, framing = await _run_events(dut, link_session, injections, frames_needed)
    for result in results:
        dut._log.info("event %s: wrong unerased %d, erased intervals %s", result["event"], result["wrong"],
                      result["erased_either"])
    failures = link_events.tagged("stream", framing)
    failures += _strict_failures(results)
    failures += _run_failures(link_session, causes)
    await _judge(dut, link_session, watchdog, failures)


# A one-way quarter turn at offset 8 of an interval, whose next pilot reads back this far from the old correction
# on both polarizations, as noise can make it do. That pilot then agrees with the old correction, and the
# pilot after it confirms the slip.
READ_BACK_OFFSET = 8
READ_BACK_DEGREES = 38
READ_BACK_EVENTS = ((90, 1), (-90, -1), (90, 1))
READ_BACK_GAP = 12


@cocotb.test()
async def slip_next_pilot_reads_back(dut):
    """A one-way quarter-turn slip whose next pilot reads back below 45 degrees: no wrong symbol unerased, and no
    interval erased but the slip's own and the one after it."""
    frames_needed = 1 + 3
    watchdog, link_session = await _clean_locked(dut, frames_needed)
    source = link_session.source
    frame_index = len(source.frames) + 1
    injections = []
    for number, (degrees, sign) in enumerate(READ_BACK_EVENTS):
        pilot = 20 + number * READ_BACK_GAP
        start = frame_index * FRAME_LEN + tb.frame.PILOT_POSITIONS[pilot] + READ_BACK_OFFSET
        injections.append(Injection("jump", [(start, np.radians(degrees))], start, start))
        turn_back = np.radians(sign * READ_BACK_DEGREES - degrees)
        for pol in range(2):
            source.pilot_rotation[(frame_index, pol, pilot + 1)] = turn_back
    _place(link_session, injections)
    await link.clear_causes(link_session.apb, link_session.registers_map, "LOCK_LOST", "COLD_START", "SLIP")

    results, _, causes, failures = await _run_events(dut, link_session, injections, frames_needed)
    for injection, result in zip(injections, results):
        allowed = {interval_label(interval_id(injection.first) + k) for k in range(2)}
        beyond = sorted(set(result["erased_either"]) - allowed)
        dut._log.info("event %s: wrong unerased %d, erased intervals %s, intervals %s", result["event"],
                      result["wrong"], result["erased_either"], result["intervals"])
        if result["wrong"]:
            failures.append(f"wrong-data: {result['event']}: {result['wrong']} wrong symbols unerased")
        if beyond:
            failures.append(f"over-erasure: {result['event']}: intervals erased {result['erased_either']} where "
                            f"{sorted(allowed)} may be")
        if result["missing"]:
            failures.append(f"stream: {result['event']}: {len(result['missing'])} intervals of its window missing")
    failures += _run_failures(link_session, causes)
    await _judge(dut, link_session, watchdog, failures)


# Excursions that return within one interval, each at least 30 degrees from a quarter-turn multiple: degrees,
# symbols held
EXCURSIONS = ((30, 12), (-40, 16), (50, 14), (-60, 18), (130, 10), (-140, 20))
EXCURSION_GAP = 800


@cocotb.test()
async def returning_excursions(dut):
    """At 14 dB and N = 4: a returning excursion more than 25 degrees from a quarter-turn multiple leaves no wrong
    symbol unerased, the check that the long runs make on every such excursion."""
    frames_needed = 1 + 3 + len(EXCURSIONS) * EXCURSION_GAP // FRAME_LEN
    watchdog, link_session = await _clean_locked(dut, frames_needed)
    injections = []
    symbol = (len(link_session.source.frames) + 1) * FRAME_LEN
    for degrees, hold in EXCURSIONS:
        symbol += EXCURSION_GAP
        start = _within_interval(symbol, hold)
        angle = np.radians(degrees)
        injections.append(Injection("jump_and_return", [(start, angle), (start + hold, -angle)], start, start + hold))
        symbol = start + hold
    _place(link_session, injections)
    await link.clear_causes(link_session.apb, link_session.registers_map, "LOCK_LOST", "COLD_START")

    results, _, causes, failures = await _run_events(dut, link_session, injections, frames_needed)
    for result in results:
        dut._log.info("event %s: %d degrees folded, wrong unerased %d, erased intervals %s", result["event"],
                      result["folded"], result["wrong"], result["erased_either"])
    failures += event_failures(results, link_session, fold_check=True)
    failures += [f"{result['event']}: {result['wrong']} wrong symbols unerased" for result in results
                 if result["wrong"] and not result["unerased"]]
    if causes["LOCK_LOST"] or causes["COLD_START"]:
        failures.append(f"lock: lock lost during the run: {causes}")
    await _judge(dut, link_session, watchdog, failures)


# Full-scale bursts, one in every BURST_SPACING intervals, from this offset after the pilot. CI runs the lengths
# below, and test-top-slips-bursts every length from 1 to 32.
BURST_LENGTHS = tuple(int(x) for x in os.environ.get("SCV_BURST_LENGTHS", "1,3,8,17,32").split(","))
BURST_SPACING = 6
BURST_OFFSET = 4
BURST_GAIN_DB = 40.0
BURST_WINDOWS = (4, 8)
# symbols before and after a saturated sample that the interpolator and the equalizer's reach (n - 3 to n + 2)
# can flag, and so erase; the reach runs one symbol further after a burst than before it
BURST_REACH_BEFORE = 3
BURST_REACH_AFTER = 4


async def _slip_count(link_session):
    # slip count in bits 15:0
    return (await link.read(link_session.apb, link_session.registers_map, "FRAME_COUNTS")) & 0xFFFF


async def _set_window(dut, link_session, cpe_n):
    """Commit N and wait for the frame boundary that applies it."""
    apb, registers_map = link_session.apb, link_session.registers_map
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", cpe_n)
    await link.commit(apb, registers_map)
    for _ in range(4 * _frame_cycles(dut) // 16):
        if await link.read_field(apb, registers_map, "ACTIVE_MODE", "CPE_N") == cpe_n:
            return
        await ClockCycles(dut.clk, 16)
    raise AssertionError(f"N = {cpe_n} not active four frames after its commit")


def _burst_starts(frame_index):
    """Burst starts from pilot 4 on, as many to a frame as fit."""
    per_frame = (PILOTS - 8) // BURST_SPACING
    starts = []
    for number in range(len(BURST_LENGTHS)):
        index, slot = divmod(number, per_frame)
        pilot = tb.frame.PILOT_POSITIONS[4 + slot * BURST_SPACING]
        starts.append((frame_index + index) * FRAME_LEN + pilot + BURST_OFFSET)
    return starts


def erased_beyond_reach(run, start, length):
    """Payload symbols around a burst that some polarization erased with no saturated sample within reach."""
    codes = run.driver.codes()
    saturated = ((codes == 127) | (codes == -128)).any(axis=0)
    beyond = []
    for monitor in run.scoreboard.monitors:
        score = monitor.fec.score
        for symbol in range(start - SPACING, start + length + SPACING):
            index, position = divmod(symbol, FRAME_LEN)
            payload = np.searchsorted(tb.frame.PAYLOAD_POSITIONS, position)
            if payload >= tb.frame.PAYLOAD_LEN or tb.frame.PAYLOAD_POSITIONS[payload] != position:
                continue
            if index not in score.frame_index:
                continue
            if not score.erasures[score.frame_index.index(index)][payload]:
                continue
            if not saturated[max(2 * (symbol - BURST_REACH_AFTER), 0):2 * (symbol + BURST_REACH_BEFORE) + 2].any():
                beyond.append(int(symbol - start))
    return sorted(set(beyond))


def wrong_unerased(run, start, length):
    """Polarization and offset from the burst start of every wrong unerased payload symbol around a burst."""
    found = []
    for monitor in run.scoreboard.monitors:
        fec = monitor.fec
        if len(fec.frames) != len(fec.score.frame_index):
            continue
        for symbol in range(start - SPACING, start + length + SPACING):
            index, position = divmod(symbol, FRAME_LEN)
            payload = np.searchsorted(tb.frame.PAYLOAD_POSITIONS, position)
            if payload >= tb.frame.PAYLOAD_LEN or tb.frame.PAYLOAD_POSITIONS[payload] != position:
                continue
            if index not in fec.score.frame_index:
                continue
            erasure, llr = fec.frames[fec.score.frame_index.index(index)]
            sent = fec.transmitted[index][monitor.polarization][payload]
            bits = llr[payload, :len(sent)]
            if not erasure[payload] and (np.any((bits < 0).astype(np.int8) != sent) or np.any(bits == 0)):
                found.append((monitor.polarization, int(symbol - start)))
    return found


@cocotb.test()
async def clipped_bursts_no_slip(dut):
    """Full-scale bursts of 1 to 32 symbols in lock at N = 4 and N = 8: no slip counted, no wrong symbol unerased,
    and erasures only within reach of the clipped samples."""
    frames_needed = len(BURST_WINDOWS) * (6 + len(BURST_LENGTHS) // 20)
    watchdog, link_session = await _clean_locked(dut, frames_needed)
    apb, registers_map, source = link_session.apb, link_session.registers_map, link_session.source
    run = link_events.Run(registers_map, apb, link_session.driver, link_session.scoreboard, link_session.config,
                          source, None, 0)
    await link.clear_causes(apb, registers_map, "LOCK_LOST", "FADE", "SLIP")
    failures = []
    for cpe_n in BURST_WINDOWS:
        await _set_window(dut, link_session, cpe_n)
        spans, injections = [], []
        for start, length in zip(_burst_starts(len(source.frames) + 1), BURST_LENGTHS):
            link_session.config.fades.append(tb.channel.Fade(start, length, -BURST_GAIN_DB, edge=1))
            spans.append((start, length))
            injections.append(Injection("burst", [(start, 0.0)], start, start + length - 1))
        await link.clear_causes(apb, registers_map, "SLIP")
        slips_before = await _slip_count(link_session)
        results, _, causes, framing = await _run_events(dut, link_session, injections, frames_needed)
        slips = (await _slip_count(link_session) - slips_before) & 0xFFFF
        failures += link_events.tagged("stream", [f"N = {cpe_n}: {failure}" for failure in framing])
        if slips or causes["SLIP"]:
            failures.append(f"slip: N = {cpe_n}: {slips} slips counted, SLIP {causes['SLIP']}")
        for (start, length), result in zip(spans, results):
            clipped = link_events.clipped_symbols(run, (start - 1, start + length + 2))
            unerased = link_events.unerased_clipped(run, clipped)
            beyond = erased_beyond_reach(run, start, length)
            dut._log.info("N = %d, burst of %d at %d: %d clipped symbols, %d of them unerased, wrong unerased %d "
                          "(near the burst, polarization and offset %s), erased beyond reach at %s from the start, "
                          "erased intervals %s", cpe_n, length, start, len(clipped), len(unerased), result["wrong"],
                          wrong_unerased(run, start, length), beyond, result["erased_either"])
            burst = f"N = {cpe_n}, burst of {length} at {start}"
            if result["wrong"]:
                failures.append(f"wrong-data: {burst}: {result['wrong']} wrong symbols unerased")
            if result["missing"]:
                failures.append(f"stream: {burst}: {len(result['missing'])} intervals of its window missing")
            if unerased:
                failures.append(f"missed-erasure: {burst}: {len(unerased)} of {len(clipped)} clipped symbols "
                                f"unerased")
            if beyond:
                failures.append(f"over-erasure: {burst}: symbols {beyond} from its start erased with no clipped "
                                f"sample within {BURST_REACH_BEFORE} symbols after or {BURST_REACH_AFTER} before it")
    causes = await link.causes_seen(apb, registers_map, "LOCK_LOST", "FADE")
    if causes["LOCK_LOST"] or causes["FADE"]:
        failures.append(f"lock: the bursts cost the lock or declared a fade: {causes}")
    failures += link_session.stream_failures(allow_wrong=True)
    await _judge(dut, link_session, watchdog, failures)


# The two tests below run last in the module, so that the link the other tests meet stays as it was.
#
# One-way quarter turns that the two outputs confirm a pilot apart: the pilot that opens the jump's interval, offset
# of the jump in it, degrees, and whether Y confirms early. For an early one, Y's opening pilot is turned alone by
# the jump, so Y reads the new offset strongly there and confirms from that pilot, while X confirms from the next.
# For a late one, Y's first pilot after the jump is turned back to offset 0, so Y confirms a pilot after X. In
# interval 125 X confirms from the next training word.
SPLIT_EVENTS = ((20, 23, -90, True), (32, 23, 90, True), (44, 8, 90, False), (56, 8, -90, False),
                (125, 23, 90, True))
SPLIT_WINDOWS = (8, 4)


def erased_on(result, polarization):
    return [label for label, rows in result["intervals"].items()
            if rows[polarization] is not None and rows[polarization][0] >= ERASED_INTERVAL]


@cocotb.test()
async def slip_confirmed_a_pilot_apart(dut):
    """A one-way quarter turn that Y confirms one pilot before or after X, at N = 8 and N = 4: no wrong symbol
    unerased on either output, and no interval erased but the two whose corrections change, the slip's own and the
    one before it when Y confirms early, or the one after it when Y confirms late."""
    frames_needed = len(SPLIT_WINDOWS) * (1 + 3)
    watchdog, link_session = await _clean_locked(dut, frames_needed)
    source = link_session.source
    failures = []
    for cpe_n in SPLIT_WINDOWS:
        await _set_window(dut, link_session, cpe_n)
        frame_index = len(source.frames) + 1
        injections = []
        for pilot, offset, degrees, early in SPLIT_EVENTS:
            start = frame_index * FRAME_LEN + tb.frame.PILOT_POSITIONS[pilot] + offset
            angle = np.radians(degrees)
            injections.append(Injection("jump", [(start, angle)], start, start))
            if early:
                source.pilot_rotation[(frame_index, 1, pilot)] = angle
            else:
                source.pilot_rotation[(frame_index, 1, pilot + 1)] = -angle
        _place(link_session, injections)
        await link.clear_causes(link_session.apb, link_session.registers_map, "LOCK_LOST", "COLD_START", "SLIP")

        results, _, causes, framing = await _run_events(dut, link_session, injections, 1 + 3)
        failures += [f"N = {cpe_n}: {failure}" for failure in framing]
        erased_intervals = [0, 0]
        for injection, (*_, early), result in zip(injections, SPLIT_EVENTS, results):
            allowed = {interval_label(interval_id(injection.first) + k) for k in ((-1, 0) if early else (0, 1))}
            beyond = sorted(set(result["erased_either"]) - allowed)
            erased = [erased_on(result, polarization) for polarization in range(2)]
            for polarization in range(2):
                erased_intervals[polarization] += len(erased[polarization])
            dut._log.info("N = %d, event %s, Y %s: wrong unerased %d, erased intervals X %s, Y %s, intervals %s",
                          cpe_n, result["event"], "early" if early else "late", result["wrong"], erased[0],
                          erased[1], result["intervals"])
            if result["wrong"] or beyond or result["missing"]:
                failures.append(f"N = {cpe_n}, {result['event']}, Y {'early' if early else 'late'}: "
                                f"{result['wrong']} wrong symbols unerased, intervals erased X {erased[0]} Y "
                                f"{erased[1]} where {sorted(allowed)} may be, missing {len(result['missing'])}")
        dut._log.info("N = %d: %d slips confirmed a pilot apart, %d intervals erased on X and %d on Y", cpe_n,
                      len(results), *erased_intervals)
        failures += [f"N = {cpe_n}: {failure}" for failure in _run_failures(link_session, causes)]
        link_session.mark()
    await _judge(dut, link_session, watchdog, failures)


# A quarter turn of Y alone that a later carrier jump takes back, as in event 616 of the long run, where Y's estimator
# slipped two pilots before the jump. Y's pilots in between read the turn, Y's pilot that opens the jump's interval
# is turned back to offset 0 as noise turned it there, so Y never changes its correction and only X confirms the
# jump. Pilot that opens the jump's interval and degrees of the jump, which Y's own turn undoes.
UNDONE_EVENTS = ((20, -90), (40, 90), (125, -90))
UNDONE_TURN_OFFSET = 6
UNDONE_JUMP_OFFSET = 23


def _jones_in_force(config):
    changes = [event for event in config.events if event.kind == "jones"]
    if not changes:
        return np.asarray(config.jones, dtype=complex)
    return np.asarray(max(changes, key=lambda event: event.symbol).value, dtype=complex)


@cocotb.test()
async def slip_undone_on_one_output(dut):
    """At N = 4, a one-way quarter turn that X alone confirms, because Y's own turn two pilots earlier cancels it on
    Y: no wrong symbol unerased on either output, and no interval erased but the three from Y's turn to the jump."""
    watchdog, link_session = await _clean_locked(dut, 1 + 3)
    config, source = link_session.config, link_session.source
    await _set_window(dut, link_session, 4)
    frame_index = len(source.frames) + 1
    injections = []
    for pilot, degrees in UNDONE_EVENTS:
        angle = np.radians(degrees)
        turn = frame_index * FRAME_LEN + tb.frame.PILOT_POSITIONS[pilot - 2] + UNDONE_TURN_OFFSET
        jump = frame_index * FRAME_LEN + tb.frame.PILOT_POSITIONS[pilot] + UNDONE_JUMP_OFFSET
        turned = _jones_in_force(config) @ np.diag([1, np.exp(-1j * angle)])
        config.events.append(tb.channel.Event(int(turn), "jones", turned))
        source.pilot_rotation[(frame_index, 1, pilot)] = angle
        injections.append(Injection("jump", [(jump, angle)], turn, jump))
    _place(link_session, injections)
    await link.clear_causes(link_session.apb, link_session.registers_map, "LOCK_LOST", "COLD_START", "SLIP")

    results, _, causes, failures = await _run_events(dut, link_session, injections, 1 + 3)
    erased_intervals = [0, 0]
    for injection, (pilot, degrees), result in zip(injections, UNDONE_EVENTS, results):
        label = (f"jump of {degrees:+d} deg at frame {frame_index} index {injection.last % FRAME_LEN}, Y turned "
                 f"{-degrees:+d} deg alone from index {injection.first % FRAME_LEN}")
        allowed = {interval_label(interval_id(injection.last) + k) for k in (-2, -1, 0)}
        beyond = sorted(set(result["erased_either"]) - allowed)
        erased = [erased_on(result, polarization) for polarization in range(2)]
        for polarization in range(2):
            erased_intervals[polarization] += len(erased[polarization])
        dut._log.info("%s: wrong unerased %d, erased intervals X %s, Y %s, intervals %s", label, result["wrong"],
                      erased[0], erased[1], result["intervals"])
        if result["wrong"] or beyond or result["missing"]:
            failures.append(f"{label}: {result['wrong']} wrong symbols unerased, intervals erased X {erased[0]} Y "
                            f"{erased[1]} where {sorted(allowed)} may be, missing {len(result['missing'])}")
    dut._log.info("%d slips undone on Y, %d intervals erased on X and %d on Y", len(results), *erased_intervals)
    failures += _run_failures(link_session, causes)
    await _judge(dut, link_session, watchdog, failures)
