"""Short slip containment on the reduced build: one-way jumps and estimator slips at several angles."""

import json
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import link  # noqa: E402
import tb  # noqa: E402
from test_top_slips import (AFTER, BEFORE, BLOCK, ERASED_INTERVAL, FRAME_LEN, PILOTS, SPACING, Injection,  # noqa: E402
                            _ramp, _within_interval, interval_id, interval_table)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
# High enough that noise leaves no wrong symbol in an event window, so every wrong unerased symbol is the
# event's own
SNR_DB = 14.0
CPE_N = 4
GAP = 1800
FRAMES_AHEAD = 1

# kind, degrees, symbols the turn takes, on a 64-symbol block boundary
EVENTS = (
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


def make_events(first_symbol):
    injections = []
    symbol = first_symbol
    for kind, degrees, length, boundary in EVENTS:
        symbol += GAP
        start = -(-symbol // BLOCK) * BLOCK if boundary else _within_interval(symbol, length)
        steps = _ramp(start, np.radians(degrees), length)
        injections.append(Injection(kind, steps, start, start + length - 1, boundary))
        symbol = start + length
    return injections


def check_event(injection, tables):
    """Wrong unerased symbols and erased intervals (on either output) around one event."""
    low = interval_id(injection.first) - BEFORE
    high = interval_id(injection.last) + AFTER
    ids = [i for i in range(low, high + 1) if i % (PILOTS + 1) != 0]
    wrong, erased, missing = 0, [], []
    for i in ids:
        rows = [table.get(i) for table in tables]
        if any(row is None for row in rows):
            missing.append(i)
            continue
        wrong += sum(row[1] for row in rows)
        if any(row[0] >= ERASED_INTERVAL for row in rows):
            erased.append(f"{i // (PILOTS + 1)}.{i % (PILOTS + 1) - 1}")
    return {"event": injection.describe(), "wrong_unerased": wrong, "erased_intervals": erased, "missing": missing}


@cocotb.test()
async def slips_one_interval(dut):
    """Every event leaves no wrong symbol unerased and erases at most one interval."""
    frame_cycles = FRAME_LEN // tb.out_lanes(dut)
    frames_needed = FRAMES_AHEAD + 3 + len(EVENTS) * GAP // FRAME_LEN
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 16384 + 3 * frames_needed * frame_cycles)
    registers_map, apb, driver, scoreboard, config, source = await link.locked_link(
        dut, snr_db=SNR_DB, seed=SEED, cpe_n=CPE_N)
    injections = make_events((len(source.frames) + FRAMES_AHEAD) * FRAME_LEN)
    for injection in injections:
        for symbol, angle in injection.steps:
            config.events.append(tb.channel.Event(int(symbol), "phase_jump", float(angle)))
    await link.clear_causes(apb, registers_map, "LOCK_LOST", "COLD_START")

    last_frame = interval_id(injections[-1].last + AFTER * SPACING) // (PILOTS + 1)
    await link.wait_transmit_frame(dut, scoreboard, last_frame, 3 * frames_needed * frame_cycles)
    causes = await link.causes_seen(apb, registers_map, "LOCK_LOST", "COLD_START")
    driver.stop()
    scoreboard.report(dut._log)

    tables = [interval_table(monitor) for monitor in scoreboard.monitors]
    failures = []
    if any(table is None for table in tables):
        failures.append("an output frame matched no transmitted frame")
        tables = [table or {} for table in tables]
    for injection in injections:
        result = check_event(injection, tables)
        dut._log.info("event %s", json.dumps(result))
        if result["wrong_unerased"] or len(result["erased_intervals"]) > 1 or result["missing"]:
            failures.append(f"{result['event']}: {result['wrong_unerased']} wrong symbols unerased, intervals "
                            f"erased {result['erased_intervals']}, missing {len(result['missing'])}")
    for monitor in scoreboard.monitors:
        failures += monitor.fec.score.violations[:4]
    if causes["LOCK_LOST"] or causes["COLD_START"]:
        failures.append(f"lock lost during the run: {causes}")
    for failure in failures:
        dut._log.error(failure)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
    watchdog.stop()
