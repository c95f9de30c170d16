"""Cold starts with the loop word away from its defaults, every kept symbol scored on a clean link."""

import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import tb  # noqa: E402
from link_events import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
CASES = int(os.environ.get("SCV_LOOP_CASES", "2"))
FRAMES = 3
CLEAN_SNR_DB = 60.0

# AGC_TARGET 89, TIMING_GAIN 5, CMA_STEP 8, DD_STEP 8, FREQ_GAIN 6, BPSK_GATE 65. The larger gain
# target and the larger DD step together are what break the 7.68 GBd BPSK link.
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
    for name, expected in (("ACTIVE_MODE", mode_word), ("ACTIVE_LOOP", LOOP_WORD)):
        value = await link.read(apb, registers_map, name)
        assert value == expected, f"{name} reads 0x{value:08x} after the reset, 0x{expected:08x} committed"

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
    for monitor in scoreboard.monitors:
        for index, positions in wrong_kept(monitor).items():
            dut._log.info("pol %d frame %d: %d wrong kept symbols %s", monitor.polarization, index, len(positions),
                          positions[:12])
            if positions:
                failures.append(f"wrong-data: seed {seed}: pol {monitor.polarization} frame {index}: {len(positions)} "
                                f"wrong kept symbols, first at {positions[:4]}")
        if monitor.fec.score.violations:
            failures.append(f"stream: seed {seed}: pol {monitor.polarization}: {monitor.fec.score.violations[0]}")
    if not link.frames_consecutive(scoreboard):
        failures.append(f"lock: seed {seed}: a frame was skipped or repeated in lock (transmit frames "
                        f"{[m.fec.score.frame_index for m in scoreboard.monitors]})")
    return failures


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
