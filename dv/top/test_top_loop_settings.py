"""Cold starts with the loop word away from its defaults, every kept symbol scored on a clean link."""

import json
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import tb  # noqa: E402
from link_events import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
CASES = int(os.environ.get("SCV_LOOP_CASES", "2"))
FRAMES = 3
CLEAN_SNR_DB = 60.0

# AGC_TARGET 89, TIMING_GAIN 5, CMA_STEP 8, DD_STEP 8, FREQ_GAIN 6, BPSK_GATE 65. The larger gain
# target and the larger DD step together broke the 7.68 GBd BPSK link before the DD shift was normalized.
# The register block refuses TIMING_GAIN 5 and BPSK_GATE 65, so those two fields keep their defaults.
LOOP_WORD = 0x41688559

# CFG_MODE words, FRAME_MISS_LIMIT 3 and CPE_N 4 above the rate and modulation
QUARTER_RATE_BPSK = 0x03412
HALF_RATE_QPSK = 0x03401


def clean_config(rate, modulation, seed):
    rng = np.random.default_rng(seed)
    return tb.channel.ChannelConfig(rate=rate, modulation=modulation, snr_db=CLEAN_SNR_DB, seed=seed,
                                    jones=scenarios.random_jones(rng), initial_phase=rng.uniform(-np.pi, np.pi),
                                    freq_offset=rng.uniform(-2e9, 2e9), timing_ppm=rng.uniform(-50, 50))


def wrong_kept(monitor):
    """Frame positions of the kept symbols with a wrong or undecided bit, per transmitted frame."""
    found = {}
    for (erasure, llr), index in zip(monitor.fec.frames, monitor.fec.score.frame_index):
        sent = monitor.fec.transmitted[index][monitor.polarization]
        bits = sent.shape[1]
        hard = (llr[:, :bits] < 0).astype(np.int8)
        wrong = np.any((hard != sent) | (llr[:, :bits] == 0), axis=1) & ~erasure
        found[index] = tb.frame.PAYLOAD_POSITIONS[wrong].tolist()
    return found


async def commit_and_reset(dut, apb, registers_map, mode_word, loop_value):
    """Write both words and commit, then pulse rst_n, whose release loads the committed set and starts cold.
    Returns at the falling edge of the release."""
    assert not await apb.write(registers_map["CFG_LOOP"].offset, loop_value), "write of CFG_LOOP answered PSLVERR"
    assert not await apb.write(registers_map["CFG_MODE"].offset, mode_word), "write of CFG_MODE answered PSLVERR"
    await link.commit(apb, registers_map)
    await link.pulse_datapath_reset(dut)


async def cold_start(dut, rate, modulation, mode_word, seed):
    """One cold start on a clean link and FRAMES frames in lock. Returns the failures."""
    registers_map = link.registers()
    apb = tb.Apb(dut)
    config = clean_config(rate, modulation, seed)
    source = tb.frame.FrameSource(seed=seed + 1000, modulation=modulation)
    driver = tb.AdcDriver(dut, tb.channel.Channel(config, source))
    await commit_and_reset(dut, apb, registers_map, mode_word, LOOP_WORD)
    driver.start()
    scoreboard = tb.Scoreboard(dut, source, modulation)
    for name, expected in (("ACTIVE_MODE", mode_word), ("ACTIVE_LOOP", accepted(loop_word(), LOOP_WORD))):
        value = await link.read(apb, registers_map, name)
        assert value == expected, f"{name} reads 0x{value:08x} after the reset, 0x{expected:08x} expected"

    frame_cycles = 2 * tb.frame.FRAME_LEN * tb.receiver.RATE_FACTOR[rate] // tb.adc_par(dut)
    limit = link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + (FRAMES + 2) * frame_cycles
    failures = []
    try:
        await link.wait_frames(dut, scoreboard, FRAMES, limit)
    except AssertionError as error:
        failures.append(f"lock: seed {seed}: {error}")
    driver.stop()
    for monitor in scoreboard.monitors:
        monitor.stop()
    scoreboard.report(dut._log)

    # Scoring
    dut._log.info("seed %d: %.3f GHz, %.1f ppm", seed, config.freq_offset / 1e9, config.timing_ppm)
    failures += score_kept(scoreboard, f"seed {seed}", dut._log)[0]
    return failures


def score_kept(scoreboard, label, log=None):
    """Failures of the kept symbols and the frame order in lock, and the wrong positions per output and frame."""
    failures = []
    wrong = {}
    for monitor in scoreboard.monitors:
        for index, positions in wrong_kept(monitor).items():
            if log:
                log.info("pol %d frame %d: %d wrong kept symbols %s", monitor.polarization, index, len(positions),
                         positions[:12])
            if positions:
                wrong[f"{monitor.polarization}/{index}"] = positions
                failures.append(f"wrong-data: {label}: pol {monitor.polarization} frame {index}: {len(positions)} "
                                f"wrong kept symbols, first at {positions[:4]}")
        if monitor.fec.score.violations:
            failures.append(f"stream: {label}: pol {monitor.polarization}: {monitor.fec.score.violations[0]}")
    if not link.frames_consecutive(scoreboard):
        failures.append(f"lock: {label}: a frame was skipped or repeated in lock (transmit frames "
                        f"{[m.fec.score.frame_index for m in scoreboard.monitors]})")
    return failures, wrong


async def loop_word_run(dut, rate, modulation, mode_word, base_seed):
    watchdog = await tb.start(dut, CASES * (2 * link.COLD_START_CYCLES + 65536))
    failures = []
    for number in range(CASES):
        failures += await cold_start(dut, rate, modulation, mode_word, base_seed + number)
    watchdog.stop()
    assert not failures, "\n".join(failures)


@cocotb.test()
async def quarter_rate_bpsk(dut):
    """7.68 GBd DP-BPSK, N = 4, with the loop word committed before the first lock."""
    await loop_word_run(dut, "quarter", "bpsk", QUARTER_RATE_BPSK, 100 * SEED)


@cocotb.test()
async def half_rate_qpsk(dut):
    """15.36 GBd DP-QPSK, N = 4, with the same loop word."""
    await loop_word_run(dut, "half", "qpsk", HALF_RATE_QPSK, 100 * SEED + 50)


# Starts per word and mode, and frames scored from the first valid one
SEEDS = int(os.environ.get("SCV_LOOP_SEEDS", "1"))
SETTING_FRAMES = int(os.environ.get("SCV_LOOP_FRAMES", "8"))
# a late first frame is still waited for, so that the record tells a slow lock from none
LATE_CYCLES = 8192
# reads of the active set after the commit, which an idle output takes at once
ACTIVE_POLLS = 16
RESULTS = pathlib.Path(os.environ["SCV_RESULTS"]) if os.environ.get("SCV_RESULTS") else None

# Accepted values of the CFG_LOOP fields. A write outside a field's range leaves that field unchanged.
LOOP_RANGES = {"AGC_TARGET": range(45, 91), "TIMING_GAIN": range(6, 7), "CMA_STEP": range(8, 9),
               "DD_STEP": range(8, 11), "FREQ_GAIN": range(4, 9), "BPSK_GATE": range(32, 65)}

MODE_WORDS = {("full", "qpsk"): 0x03400, ("half", "qpsk"): 0x03401, ("quarter", "qpsk"): 0x03402,
              ("full", "bpsk"): 0x03410, ("half", "bpsk"): 0x03411, ("quarter", "bpsk"): 0x03412}
MODE_NAMES = {word & 0x13: mode for mode, word in MODE_WORDS.items()}


def loop_word(**fields):
    """CFG_LOOP with the named fields changed from their defaults."""
    register = link.registers()["CFG_LOOP"]
    value = register.reset
    for name, number in fields.items():
        value = register[name].put(value, number)
    return value


def accepted(old, written):
    """CFG_LOOP after a full write of written over old, by the field rules."""
    register = link.registers()["CFG_LOOP"]
    value = old
    for name, legal in LOOP_RANGES.items():
        if register[name].get(written) in legal:
            value = register[name].put(value, register[name].get(written))
    return value


def in_range(value):
    register = link.registers()["CFG_LOOP"]
    return all(register[name].get(value) in legal for name, legal in LOOP_RANGES.items())


def words_from_environment(name, default):
    text = os.environ.get(name, "")
    return [int(item, 0) for item in text.split(",") if item] or list(default)


def record(result):
    if RESULTS is None:
        return
    results = json.loads(RESULTS.read_text()) if RESULTS.exists() else []
    RESULTS.write_text(json.dumps(results + [result], indent=1))


def since(start, time):
    return round((time - start) / tb.CLOCK_PERIOD_PS)


def valid(seen):
    erased = seen.erased / tb.frame.PAYLOAD_LEN
    ber = seen.bit_errors / seen.bits if seen.bits else 1.0
    return erased <= link_events.VALID_ERASED_SHARE and ber <= link_events.VALID_BER and not seen.misplaced


def frames_in_lock(monitor):
    """Frames of one output from its first valid frame on."""
    frames = monitor.fec.score.frames_seen
    for number, seen in enumerate(frames):
        if seen.time is not None and valid(seen):
            return frames[number:]
    return []


async def link_state(apb, registers_map):
    return await link.read_field(apb, registers_map, "STATUS", "LINK_STATE")


async def setting_start(dut, value, mode_word, seed):
    """One cold start on a clean link: rst_n, then CFG_LOOP = value, CFG_MODE = mode_word and a commit before the
    first sample. A word that the register block refuses in part is checked to read back by the field rules and
    is not run. Returns the failures."""
    rate, modulation = MODE_NAMES[mode_word & 0x13]
    registers_map = link.registers()
    apb = tb.Apb(dut)
    label = f"CFG_LOOP 0x{value:08x} CFG_MODE 0x{mode_word:05x} seed {seed}"
    result = {"loop": f"0x{value:08x}", "mode": f"0x{mode_word:05x}", "seed": seed}
    await link.pulse_datapath_reset(dut)

    # Refusal
    old = await link.read(apb, registers_map, "CFG_LOOP")
    assert not await apb.write(registers_map["CFG_LOOP"].offset, value), "write of CFG_LOOP answered PSLVERR"
    seen = await link.read(apb, registers_map, "CFG_LOOP")
    expected = accepted(old, value)
    if seen != expected:
        record(dict(result, outcome="register", readback=f"0x{seen:08x}"))
        return [f"register: {label}: CFG_LOOP reads 0x{seen:08x} after the write over 0x{old:08x}, "
                f"0x{expected:08x} by the field rules"]
    if seen != value:
        dut._log.info("%s: refused, reads 0x%08x", label, seen)
        record(dict(result, outcome="refused", readback=f"0x{seen:08x}"))
        return []

    # Commit and cold start
    config = clean_config(rate, modulation, seed)
    source = tb.frame.FrameSource(seed=seed + 1000, modulation=modulation)
    driver = tb.AdcDriver(dut, tb.channel.Channel(config, source))
    assert not await apb.write(registers_map["CFG_MODE"].offset, mode_word), "write of CFG_MODE answered PSLVERR"
    control = registers_map["CONTROL"]
    commit_time, _, error = await apb.transfer(control.offset, True, 1 << control["COMMIT"].low)
    assert not error, "commit write answered PSLVERR"
    driver.start()
    scoreboard = tb.Scoreboard(dut, source, modulation)
    failures = []
    for _ in range(ACTIVE_POLLS):
        active = [await link.read(apb, registers_map, name) for name in ("ACTIVE_MODE", "ACTIVE_LOOP")]
        if active == [mode_word, value]:
            break
    else:
        failures.append(f"register: {label}: ACTIVE_MODE and ACTIVE_LOOP read 0x{active[0]:05x} and "
                        f"0x{active[1]:08x} {ACTIVE_POLLS} reads after the commit")

    frame_cycles = 2 * tb.frame.FRAME_LEN * tb.receiver.RATE_FACTOR[rate] // tb.adc_par(dut)
    bound = link_events.bound(dut, scenarios.COLD_LOCK_CYCLES)
    limit = bound + LATE_CYCLES + (SETTING_FRAMES + 2) * frame_cycles
    for _ in range(limit // 16):
        if all(len(frames_in_lock(monitor)) >= SETTING_FRAMES for monitor in scoreboard.monitors):
            break
        await ClockCycles(dut.clk, 16)
    state = await link_state(apb, registers_map)
    locked = [frames_in_lock(monitor) for monitor in scoreboard.monitors]
    starts = [m.frame_start_times[0] for m in scoreboard.monitors if m.frame_start_times]
    first = since(commit_time, min(starts)) if starts else None
    lock = None
    if all(locked):
        lock = max(since(commit_time, frames[0].time) for frames in locked)
        if lock > bound:
            failures.append(f"lock: {label}: first valid frame {lock} cycles after the commit, bound {bound}")
    if min(len(frames) for frames in locked) < SETTING_FRAMES:
        failures.append(f"lock: {label}: {[len(frames) for frames in locked]} frames from the first valid one "
                        f"after {limit} cycles, {SETTING_FRAMES} expected, first frame_start after {first} cycles, "
                        f"link state {state}")
    for monitor, frames in zip(scoreboard.monitors, locked):
        lost = [seen.index for seen in frames if not valid(seen)]
        if lost:
            failures.append(f"lock: {label}: pol {monitor.polarization} transmit frames {lost[:4]} erased or "
                            f"wrong past the valid share after the first valid frame")
    driver.stop()
    for monitor in scoreboard.monitors:
        monitor.stop()
    scoreboard.report(dut._log)
    dut._log.info("%s: %.3f GHz, %.1f ppm, first frame_start after %s cycles, first valid frame after %s, "
                  "link state %d", label, config.freq_offset / 1e9, config.timing_ppm, first, lock, state)

    # Scoring
    scored, wrong = score_kept(scoreboard, label)
    failures += scored
    scores = [m.fec.score for m in scoreboard.monitors]
    record(dict(result, outcome="failed" if failures else "passed", first_frame=first, lock=lock, link_state=state,
                frames=[s.frames for s in scores], erased=[s.erased_symbols for s in scores],
                payload=[s.payload_symbols for s in scores], wrong={key: positions[:32] for key, positions in
                                                                    wrong.items()},
                freq_offset=config.freq_offset, timing_ppm=config.timing_ppm, failures=failures[:8]))
    return failures


async def setting_run(dut, words, modes, base_seed):
    """Every word in every mode, SEEDS cold starts each on channels of their own, in one simulation."""
    words = list(dict.fromkeys(words_from_environment("SCV_LOOP_WORDS", words)))
    modes = words_from_environment("SCV_LOOP_MODES", modes)
    starts = len(words) * len(modes) * SEEDS
    watchdog = await tb.start(dut, starts * (2 * link.COLD_START_CYCLES + 65536))
    failures = []
    seed = base_seed
    for value in words:
        # a refusal does not depend on the mode, so it is checked once
        runs = [mode_word for mode_word in modes for _ in range(SEEDS)]
        for mode_word in runs if in_range(value) else runs[:1]:
            failures += await setting_start(dut, value, mode_word, seed)
            seed += 1
            await ClockCycles(dut.clk, 16)
    watchdog.stop()
    assert not failures, "\n".join(failures)


# AGC_TARGET 90 and CMA_STEP 7, the other fields at their defaults
CMA_FAST_WORD = 0x4069765A
# AGC_TARGET 90 and TIMING_GAIN 7
TIMING_FAST_WORD = 0x4069875A


@cocotb.test()
async def cma_fast_bpsk_full_rate(dut):
    """Target 90 with CMA_STEP 7, 30.72 GBd DP-BPSK."""
    await setting_run(dut, [CMA_FAST_WORD], [0x03410], 10000 * SEED + 100)


@cocotb.test()
async def cma_fast_bpsk_half_rate(dut):
    """Target 90 with CMA_STEP 7, 15.36 GBd DP-BPSK."""
    await setting_run(dut, [CMA_FAST_WORD], [0x03411], 10000 * SEED + 200)


@cocotb.test()
async def cma_fast_bpsk_quarter_rate(dut):
    """Target 90 with CMA_STEP 7, 7.68 GBd DP-BPSK."""
    await setting_run(dut, [CMA_FAST_WORD], [0x03412], 10000 * SEED + 300)


@cocotb.test()
async def cma_fast_target_79(dut):
    """Target 79 with CMA_STEP 7 at 15.36 GBd DP-BPSK, with the default BPSK gate and with gate 84 and
    FREQ_GAIN 7."""
    await setting_run(dut, [0x4069764F, 0x5479764F], [0x03411], 10000 * SEED + 400)


@cocotb.test()
async def timing_fast_full_rate(dut):
    """Target 90 with TIMING_GAIN 7, 30.72 GBd DP-BPSK and DP-QPSK."""
    await setting_run(dut, [TIMING_FAST_WORD], [0x03410, 0x03400], 10000 * SEED + 500)


# End of each loop field's range that gives the faster loop (or, for the gate, the earlier end of CMA)
FAST_END = {"TIMING_GAIN": max, "CMA_STEP": min, "DD_STEP": min, "FREQ_GAIN": min, "BPSK_GATE": min}
SLOW_END = {name: max if end is min else min for name, end in FAST_END.items()}
ALL_MODES = list(MODE_WORDS.values())


def end_word(ends, target):
    return loop_word(AGC_TARGET=target, **{name: end(LOOP_RANGES[name]) for name, end in ends.items()})


def targets(default):
    return words_from_environment("SCV_LOOP_TARGETS", default)


def field_corners():
    """Each field alone at both ends of its range, at the target that rounds the gain fastest for a fast end
    and slowest for a slow end."""
    words = []
    for name, legal in LOOP_RANGES.items():
        if name != "AGC_TARGET":
            words.append(loop_word(AGC_TARGET=FASTEST_TARGET, **{name: FAST_END[name](legal)}))
            words.append(loop_word(AGC_TARGET=SLOWEST_TARGET, **{name: SLOW_END[name](legal)}))
    return words


def words_past_ends():
    """Each field alone one past either end of its range, where the field width allows."""
    register = link.registers()["CFG_LOOP"]
    words = []
    for name, legal in LOOP_RANGES.items():
        for outside in (legal.start - 1, legal.stop):
            if 0 <= outside < 1 << register[name].width:
                words.append(loop_word(**{name: outside}))
    return words


# Targets at the rounding edges of the normalization k = round(log2(T^2 / 64^2)): the gain of a loop
# relative to its own at target 64 is 1.41 at 76, 1.37 at 53, 0.71 at 54 and 0.72 at 77
FASTEST_TARGET = 76
SLOWEST_TARGET = 54


@cocotb.test()
async def corners_all_fast(dut):
    """Every loop field at its fast end together, at the fast rounding edges and the ends of the target."""
    words = [end_word(FAST_END, target) for target in targets([FASTEST_TARGET, 53, 45, 90])]
    await setting_run(dut, words, ALL_MODES, 10000 * SEED + 1000)


@cocotb.test()
async def corners_all_slow(dut):
    """Every loop field at its slow end together, at the slow rounding edges and the ends of the target."""
    words = [end_word(SLOW_END, target) for target in targets([SLOWEST_TARGET, 77, 45, 90])]
    await setting_run(dut, words, ALL_MODES, 10000 * SEED + 2000)


@cocotb.test()
async def corners_each_field(dut):
    """Each field alone at both ends of its range."""
    await setting_run(dut, field_corners(), ALL_MODES, 10000 * SEED + 3000)


@cocotb.test()
async def refused_past_ends(dut):
    """Each field alone one past either end must read back unchanged, with the other fields taken."""
    await setting_run(dut, words_past_ends(), [MODE_WORDS["full", "qpsk"]], 10000 * SEED + 4000)
