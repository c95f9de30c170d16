"""Slip containment on a locked link near BER 1e-3: channel phase jumps and estimator slips at random positions."""

import dataclasses
import json
import os
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import link  # noqa: E402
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


# How each kind of injection is reported. A one-way jump and a fast one-way turn, on which the estimator
# may slip, must be contained. An excursion that returns before the next pilot is a limit of the frame
# format when it is a multiple of a quarter turn, and is reported with its rate otherwise.
CLASSES = {"jump": "one-way jump", "ramp": "estimator slip", "jump_and_return": "returning excursion",
           "ramp_and_return": "returning excursion"}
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
    """Corrupted intervals of every event, and the background outside the event windows."""
    results = []
    windows = set()
    for injection in injections:
        low = interval_id(injection.first) - BEFORE
        high = interval_id(injection.last) + AFTER
        ids = [i for i in range(low, high + 1) if i % (PILOTS + 1) != 0]
        windows.update(ids)
        touched = range(interval_id(injection.first), interval_id(injection.last) + 1)
        corrupted, extra, one_sided, unerased, missing = [], [], [], [], []
        for i in ids:
            rows = [table.get(i) for table in tables]
            if any(row is None for row in rows):
                missing.append(i)
                continue
            erased = [row[0] >= ERASED_INTERVAL for row in rows]
            wrong = [row[1] for row in rows]
            if max(wrong) >= WRONG_LIMIT:
                unerased.append(i)
            if max(wrong) >= WRONG_LIMIT or (all(erased) and i in touched):
                corrupted.append(i)
            elif all(erased):
                extra.append(i)
            elif any(erased):
                one_sided.append(i)
        detail = {f"{i // (PILOTS + 1)}.{i % (PILOTS + 1) - 1}": [table.get(i) for table in tables] for i in ids}
        results.append({"event": injection.describe(), "kind": injection.kind, "category": injection.category,
                        "angle": round(abs(injection.turn_degrees)), "boundary": injection.boundary,
                        "limit": injection.category not in CONTAINED and injection.quarter_multiple,
                        "window": [low, high], "first": injection.first,
                        "steps": [(int(symbol), round(float(np.degrees(angle)), 1)) for symbol, angle in injection.steps],
                        "intervals": detail,
                        "corrupted": len(corrupted) + len(missing), "unerased": unerased, "missing": missing,
                        "extra_erased": len(extra), "one_sided": len(one_sided),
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


def violation_interval(text):
    """Global interval named by a scoreboard violation, or None when it names none."""
    match = re.search(r"frame (\d+) interval (\d+)", text)
    if not match:
        return None
    return int(match.group(1)) * (PILOTS + 1) + 1 + int(match.group(2))


def event_failures(results, monitors):
    """Failures of the contained kinds, and scoreboard violations outside the windows of returning excursions."""
    failures = []
    for result in results:
        if result["category"] not in CONTAINED:
            continue
        if result["corrupted"] > 1 or result["unerased"]:
            failures.append(f"{result['event']}: {result['corrupted']} corrupted intervals, unerased wrong data in "
                            f"{len(result['unerased'])}, missing {len(result['missing'])}")
    excused = set()
    for result in results:
        if result["category"] not in CONTAINED:
            excused.update(range(result["window"][0], result["window"][1] + 1))
    for monitor in monitors:
        kept = [v for v in monitor.fec.score.violations if violation_interval(v) not in excused]
        failures += kept[:4]
    return failures


async def _locked(dut, watchdog_cycles):
    watchdog = await tb.start(dut, watchdog_cycles)
    registers_map, apb, driver, scoreboard, config, source = await link.locked_link(
        dut, snr_db=SNR_DB, seed=SEED, cpe_n=CPE_N)
    return watchdog, registers_map, apb, driver, scoreboard, config, source


def _frame_cycles(dut):
    return FRAME_LEN // tb.out_lanes(dut)


@cocotb.test()
async def slip_containment(dut):
    """Every one-way jump or estimator slip corrupts at most one pilot interval, and every wrong symbol in it is
    erased. Returning excursions are reported by angle and do not fail the test."""
    frames_needed = FRAMES_AHEAD + 2 + EVENTS * GAP[1] // FRAME_LEN
    watchdog, registers_map, apb, driver, scoreboard, config, source = await _locked(
        dut, link.COLD_START_CYCLES + 16384 + 3 * frames_needed * _frame_cycles(dut))
    rng = np.random.default_rng(SEED + 77)
    injections = make_injections(rng, (len(source.frames) + FRAMES_AHEAD) * FRAME_LEN, EVENTS)
    for injection in injections:
        for symbol, angle in injection.steps:
            config.events.append(tb.channel.Event(int(symbol), "phase_jump", float(angle)))
    await link.clear_causes(apb, registers_map, "LOCK_LOST", "COLD_START", "SLIP")

    last_frame = interval_id(injections[-1].last + AFTER * SPACING) // (PILOTS + 1)
    await link.wait_transmit_frame(dut, scoreboard, last_frame, 3 * frames_needed * _frame_cycles(dut))
    causes = await link.causes_seen(apb, registers_map, "LOCK_LOST", "COLD_START", "SLIP")
    driver.stop()
    scoreboard.report(dut._log)

    tables = [interval_table(monitor) for monitor in scoreboard.monitors]
    failures = []
    if any(table is None for table in tables):
        failures.append("an output frame matched no transmitted frame")
        tables = [table or {} for table in tables]
    results, background = assess(injections, tables)
    counts = [r["corrupted"] for r in results]
    worst = max(counts)
    histogram = {str(value): counts.count(value) for value in sorted(set(counts))}
    extras = [r["extra_erased"] for r in results]
    extra_histogram = {str(value): extras.count(value) for value in sorted(set(extras))}
    table = by_kind(results)
    log_table(dut._log, table)
    dut._log.info("slip containment: %d events at %.1f dB, N = %d, corrupted intervals per event %s, worst %d, "
                  "clean intervals erased on both outputs per event %s, intervals erased on one output only %d, "
                  "events with wrong unerased data %d, background %s, SLIP %s", len(results), SNR_DB, CPE_N,
                  histogram, worst, extra_histogram, sum(r["one_sided"] for r in results),
                  sum(1 for r in results if r["unerased"]), json.dumps(background), causes["SLIP"])
    failures += event_failures(results, scoreboard.monitors)
    if causes["LOCK_LOST"] or causes["COLD_START"]:
        failures.append(f"lock lost during the run: {causes}")
    if RESULTS:
        pathlib.Path(RESULTS).write_text(json.dumps({
            "snr_db": SNR_DB, "cpe_n": CPE_N, "events": len(results), "worst": worst, "histogram": histogram,
            "extra_erased": extra_histogram, "by_kind": table,
            "background": background, "results": results}, indent=1))
    for failure in failures[:12]:
        dut._log.error(failure)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
    watchdog.stop()


@cocotb.test()
async def erasure_overhead(dut):
    """Share of the payload erased on a clean locked link at the same SNR and window."""
    watchdog, registers_map, apb, driver, scoreboard, config, source = await _locked(
        dut, link.COLD_START_CYCLES + 16384 + 3 * (OVERHEAD_FRAMES + 4) * _frame_cycles(dut))
    start = [m.fec.score.frames for m in scoreboard.monitors]
    erased_before = [m.fec.score.erased_symbols for m in scoreboard.monitors]
    await link.wait_frames(dut, scoreboard, max(start) + OVERHEAD_FRAMES,
                           3 * (OVERHEAD_FRAMES + 2) * _frame_cycles(dut))
    driver.stop()
    score = link.check_stream(scoreboard, dut._log)
    shares = []
    for monitor, frames_before, erased in zip(scoreboard.monitors, start, erased_before):
        frames_run = monitor.fec.score.frames - frames_before
        shares.append((monitor.fec.score.erased_symbols - erased) / (frames_run * tb.frame.PAYLOAD_LEN))
    dut._log.info("erasure overhead at %.1f dB, N = %d: %s of the payload erased over %d frames, BER %.3g",
                  SNR_DB, CPE_N, ", ".join(f"{share:.4%}" for share in shares), OVERHEAD_FRAMES, score.ber)
    if RESULTS:
        path = pathlib.Path(RESULTS)
        path.with_name(path.stem + "_overhead.json").write_text(json.dumps(
            {"snr_db": SNR_DB, "cpe_n": CPE_N, "frames": OVERHEAD_FRAMES, "erased_share": shares, "ber": score.ber}))
    watchdog.stop()
