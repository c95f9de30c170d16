"""Monitor readouts on the full-size build: SNR, Jones snapshot, both logs past overflow, histograms after a clear."""

import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import tb  # noqa: E402
import test_top_regs as regs  # noqa: E402

tb.sys.path.insert(0, str(tb.ROOT / "dv" / "model"))
import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
LOG_DEPTH = 64
# one more event than a log holds, and one to spare
EVENTS = LOG_DEPTH + 2
BURST_SPACING_CYCLES = 12
FADE_BLOCKS = 2 * scenarios.LOS_BLOCKS
# Until the link locks again the loss-of-signal reference follows the power both ways, and a fade then pulls it
# down instead of being declared. So the fades are spaced by more than a warm return takes.
FADE_SPACING_BLOCKS = 1024
RELOCK_FRAMES = 3
RELOCK_CYCLES = 65536
# two SNR windows of 256 valid blocks
SETTLE_CYCLES = 2 * 256


def fade_spans(power, saturated, dips, lead=256):
    """First and last block of the fade that the loss-of-signal rule declares at each dip, or None for a dip
    that it misses.

    The link locks again between dips, and on entry to lock the reference is loaded afresh and then follows
    only blocks at or above the threshold. The rule is therefore run on each dip apart, from a reference taken
    in lock just before it. Run over the whole record, it would keep following the power both ways after the
    first return and let every later dip drag the reference down.
    """
    spans = []
    for number, dip in enumerate(dips):
        stop = dips[number + 1] - lead if number + 1 < len(dips) else len(power)
        first = dip - lead
        clean = power[first - lead:first][~saturated[first - lead:first]]
        reference = float(np.median(clean))
        declared, _ = scenarios.fade_spans(power[first:stop], saturated[first:stop], reference, locked=True)
        if not declared:
            spans.append(None)
            continue
        start, end = declared[0]
        spans.append((first + start, None if end is None else first + end))
    return spans


async def read_log(apb, base, count):
    """Status word, then up to count entries (time, length) popped in order."""
    status, _ = await apb.read(base)
    entries = []
    for _ in range(count):
        start, start_error = await apb.read(base + 4)
        length, length_error = await apb.read(base + 8)
        if start_error or length_error:
            break
        entries.append((start, length))
    return status, entries


@cocotb.test()
async def monitor_full_build(dut):
    """On one locked link: SNR and Jones snapshot against the channel, 66 clipped bursts and 66 fades against the
    saturated codes and the loss-of-signal rule with both logs overflowing, then both histograms after a clear."""
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 200000)
    registers_map, apb, driver, scoreboard, config, source = await link.locked_link(dut, snr_db=regs.READOUT_SNR_DB,
                                                                                     seed=SEED)
    failures = []

    # The full build locks in far fewer cycles than an SNR window spans, so two whole windows pass in lock first
    await ClockCycles(dut.clk, SETTLE_CYCLES)

    failures += await regs.snr_and_jones_failures(dut, apb, registers_map, config)

    # Clipped bursts, then deep fades, placed two frames ahead of what the channel has made
    symbols_per_block = driver.par // 2
    at = (len(source.frames) + 2) * tb.frame.FRAME_LEN
    for index in range(EVENTS):
        start = at + index * BURST_SPACING_CYCLES * symbols_per_block
        config.fades.append(tb.channel.Fade(start, 1, -scenarios.BURST_GAIN_DB, edge=1))
    first_fade = at + (EVENTS + 16) * BURST_SPACING_CYCLES * symbols_per_block
    for index in range(EVENTS):
        start = first_fade + index * FADE_SPACING_BLOCKS * symbols_per_block
        config.fades.append(tb.channel.Fade(start, FADE_BLOCKS * symbols_per_block, scenarios.DEEP_FADE_DB, edge=2))
    await link.clear_causes(apb, registers_map, "LOG_OVERFLOW")
    last_back = 2 * config.fades[-1].back // driver.par
    while driver.cycles < last_back + regs.FADE_SETTLE_CYCLES:
        await ClockCycles(dut.clk, 64)
    causes = await link.causes_seen(apb, registers_map, "LOG_OVERFLOW")

    # Both logs, drained in order
    clip_status, clip_entries = await read_log(apb, regs.CLIP_LOG, LOG_DEPTH)
    fade_status, fade_entries = await read_log(apb, regs.FADE_LOG, LOG_DEPTH)
    codes = driver.codes()
    runs, per_lane = regs._expected_runs(codes, driver.par, driver.cycles)
    dut._log.info("clip log: status 0x%x, %d entries, %d clipped runs in the channel codes", clip_status,
                  len(clip_entries), len(runs))
    if clip_status & 0x7F != LOG_DEPTH or not clip_status >> 8 & 1 or len(runs) <= LOG_DEPTH:
        failures.append(f"clip log status 0x{clip_status:x} with {len(runs)} clipped runs in the channel")
    if [length for _, length in clip_entries] != [length for _, length in runs[:len(clip_entries)]]:
        failures.append(f"clip log lengths {[e[1] for e in clip_entries[:8]]}, channel {[r[1] for r in runs[:8]]}")
    if len(clip_entries) < LOG_DEPTH or np.any(np.diff([e[0] for e in clip_entries])
                                               != np.diff([r[0] for r in runs[:len(clip_entries)]])):
        failures.append("clip log times do not follow the channel's clipped cycles")

    power, saturated = scenarios.block_power(codes, driver.par)
    dips = [2 * fade.start // driver.par for fade in config.fades[EVENTS:]]
    spans = fade_spans(power, saturated, dips)
    complete = [span for span in spans if span is not None and span[1] is not None]
    dut._log.info("fade log: status 0x%x, %d entries; the loss-of-signal rule declares %d fades of %d dips, "
                  "first %s", fade_status, len(fade_entries), len(complete), len(dips), complete[:3])
    if fade_status & 0x7F != LOG_DEPTH or not fade_status >> 8 & 1 or len(complete) <= LOG_DEPTH:
        failures.append(f"fade log status 0x{fade_status:x} with {len(complete)} fades from the rule")
    lengths = [length for _, length in fade_entries]
    expected_lengths = [end - start for start, end in complete[:len(fade_entries)]]
    if len(fade_entries) < LOG_DEPTH or any(abs(a - b) > regs.FADE_LENGTH_TOLERANCE
                                            for a, b in zip(lengths, expected_lengths)):
        failures.append(f"fade log lengths {lengths[:8]}, rule {expected_lengths[:8]}")
    offsets = [entry[0] - span[0] for entry, span in zip(fade_entries, complete)]
    if offsets and max(offsets) - min(offsets) > regs.FADE_LENGTH_TOLERANCE:
        failures.append(f"fade log times drift against the rule's blocks by {min(offsets)} to {max(offsets)} cycles")
    if not causes["LOG_OVERFLOW"]:
        failures.append("LOG_OVERFLOW not raised")
    # Entries may arrive again while we drain, but the sticky bit stays until it is cleared
    for name, base in (("clip", regs.CLIP_LOG), ("fade", regs.FADE_LOG)):
        after, _ = await apb.read(base)
        if not after >> 8 & 1:
            failures.append(f"{name} log status 0x{after:x} after draining, OVERFLOW must stay set")

    # Histograms after a clear, once the link is back, with the driver stopped so the counts stand still
    frames = max(m.fec.score.frames for m in scoreboard.monitors)
    await link.wait_frames(dut, scoreboard, frames + RELOCK_FRAMES, RELOCK_CYCLES)
    assert not await apb.write(registers_map["HIST_COMMAND"].offset, 1)
    await ClockCycles(dut.clk, regs.SWEEP_CYCLES + 4 * 4096 // tb.out_lanes(dut))
    driver.stop()
    await ClockCycles(dut.clk, 512)
    samples, error = await apb.read(regs.WINDOW_SAMPLES)
    constellation = np.zeros(1024)
    correlation = np.zeros(256)
    for index in range(1024):
        constellation[index], _ = await apb.read(regs.CONSTELLATION + 4 * index)
    for index in range(256):
        correlation[index], _ = await apb.read(regs.CORRELATION + 4 * index)
    grid = constellation.reshape(32, 32)
    quadrants = np.array([grid[16:, 16:].sum(), grid[16:, :16].sum(), grid[:16, :16].sum(), grid[:16, 16:].sum()])
    histogram_snr = regs._histogram_snr(correlation) if correlation.sum() else float("nan")
    dut._log.info("histograms: %d samples, constellation %d, correlation %d, quadrant shares %s, SNR from the "
                  "correlation spread %.2f dB", samples, constellation.sum(), correlation.sum(),
                  np.round(quadrants / max(quadrants.sum(), 1), 3), histogram_snr)
    if error or samples == 0 or constellation.sum() != samples or correlation.sum() != samples:
        failures.append(f"HIST_SAMPLES {samples} (PSLVERR {error}), constellation sum {constellation.sum()}, "
                        f"correlation sum {correlation.sum()}")
    elif np.any(np.abs(quadrants / samples - 0.25) > 4 * np.sqrt(0.25 * 0.75 / samples) + 0.01):
        failures.append(f"quadrant shares {quadrants / samples}")
    if not abs(histogram_snr - config.snr_db) <= regs.HISTOGRAM_SNR_TOLERANCE_DB:
        failures.append(f"correlation histogram gives {histogram_snr:.2f} dB, channel {config.snr_db:.2f} dB")
    assert not failures, "; ".join(failures[:10])
    watchdog.stop()
