"""Correlation histogram on a static link in lock against the spread that the channel's SNR gives."""

import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import tb  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SNR_DB = float(os.environ.get("SCV_HISTOGRAM_SNR_DB", "14"))
CORRELATION = 0x9000
HIST_SAMPLES = 0x9400
CORRELATION_BINS = 256
BIN_WIDTH = 4
SWEEP_CYCLES = 1024
FILL_CYCLES = 2048
# folded component at the decision radius of 256 LSB, after the rotation table's gain of 127/128
COMPONENT = 256 / np.sqrt(2) * 127 / 128
MEAN_TOLERANCE = 0.02
SPREAD_BELOW_DB, SPREAD_ABOVE_DB = 1.5, 0.5
NEAR_BINS = 12
MIN_SAMPLES = 800


def expected_spread(snr_db):
    """Mean and standard deviation of r = |x| + |y| in LSB on a static QPSK link at Es/N0 snr_db.

    The decision-directed equalizer scales signal and noise by rho / (1 + rho), and the noise per component is
    the signal component over the square root of rho.
    """
    rho = 10 ** (snr_db / 10)
    component = COMPONENT * rho / (1 + rho)
    return 2 * component, np.sqrt(2) * component / np.sqrt(rho)


def spread_failures(correlation, snr_db, log):
    """Mean and spread of a correlation histogram against the static link's rule."""
    centers = BIN_WIDTH * np.arange(len(correlation)) + (BIN_WIDTH - 1) / 2
    total = correlation.sum()
    mean = float(np.dot(centers, correlation) / total)
    variance = float(np.dot((centers - mean) ** 2, correlation) / total) - BIN_WIDTH ** 2 / 12
    spread_db = 10 * np.log10(mean ** 2 / (2 * variance))
    expected_mean, expected_deviation = expected_spread(snr_db)
    middle = int(mean // BIN_WIDTH)
    near = correlation[max(middle - NEAR_BINS, 0):middle + NEAR_BINS + 1].sum() / total
    log.info("correlation histogram: %d samples, mean %.1f LSB (%.1f expected), deviation %.1f LSB (%.1f from the "
             "channel alone), spread SNR %.2f dB at Es/N0 %.2f dB, %.3f within %d bins of bin %d", total, mean,
             expected_mean, np.sqrt(variance), expected_deviation, spread_db, snr_db, near, NEAR_BINS, middle)
    failures = []
    if total < MIN_SAMPLES:
        failures.append(f"correlation histogram holds {total} samples, fewer than {MIN_SAMPLES}")
    if abs(mean / expected_mean - 1) > MEAN_TOLERANCE:
        failures.append(f"correlation mean {mean:.1f} LSB, {expected_mean:.1f} expected")
    if not snr_db - SPREAD_BELOW_DB <= spread_db <= snr_db + SPREAD_ABOVE_DB:
        failures.append(f"correlation spread gives {spread_db:.2f} dB at Es/N0 {snr_db:.2f} dB")
    return failures


async def read_correlation(apb):
    """HIST_SAMPLES before and after a read of every correlation bin."""
    before, error = await apb.read(HIST_SAMPLES)
    assert not error, "HIST_SAMPLES read answered PSLVERR"
    correlation = np.zeros(CORRELATION_BINS, dtype=np.int64)
    for index in range(CORRELATION_BINS):
        correlation[index], error = await apb.read(CORRELATION + 4 * index)
        assert not error, f"correlation bin {index} read answered PSLVERR"
    after, _ = await apb.read(HIST_SAMPLES)
    return before, correlation, after


@cocotb.test()
async def correlation_spread_static_link(dut):
    """Clear in lock, fill for 2,048 cycles and read every bin with the link running: the bins add up to the
    samples counted while they were read, and their mean and spread follow the channel's Es/N0."""
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 40000)
    registers_map, apb, _, scoreboard, _, _ = await link.locked_link(dut, snr_db=SNR_DB, seed=SEED)
    await link.wait_frames(dut, scoreboard, 4, 8 * 4096)

    assert not await apb.write(registers_map["HIST_COMMAND"].offset, 1)
    await ClockCycles(dut.clk, SWEEP_CYCLES + FILL_CYCLES)
    before, correlation, after = await read_correlation(apb)
    failures = []
    if not before <= correlation.sum() <= after:
        failures.append(f"correlation bins sum to {correlation.sum()}, HIST_SAMPLES read {before} and {after}")
    failures += spread_failures(correlation, SNR_DB, dut._log)
    watchdog.stop()
    assert not failures, "; ".join(failures)
