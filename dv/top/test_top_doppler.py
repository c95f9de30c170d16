"""Doppler-rate readout at the top level, against the ramp of the channel generator."""

import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import tb  # noqa: E402

# the channel seed can be set apart from the simulator's, whose random start state some checkers do not take
SEED = int(os.environ.get("SCV_DOPPLER_SEED", os.environ.get("COCOTB_RANDOM_SEED", "1")))
# DOPPLER_RATE LSB, turn per symbol per cycle
RATE_LSB = 2.0 ** -48
POLL_CYCLES = 512

# The CI run scales 100 MHz/s at the default window of 2^22 cycles to 2.5 THz/s at 2^13 cycles. That is
# 2.5 x 10^4 times the signal and, for white frequency noise, 2^13.5 (about 11,600) times the error, so the
# relative error is about half of that at 100 MHz/s. The channel has no laser phase noise unless asked.
RAMP_HZ_PER_S = float(os.environ.get("SCV_DOPPLER_RAMP", "2.5e12"))
WINDOW = int(os.environ.get("SCV_DOPPLER_WINDOW", "13"))
SNR_DB = float(os.environ.get("SCV_DOPPLER_SNR", "20"))
LINEWIDTH_T = float(os.environ.get("SCV_DOPPLER_LINEWIDTH", "0"))
READOUTS = int(os.environ.get("SCV_DOPPLER_READOUTS", "2"))
TOLERANCE = float(os.environ.get("SCV_DOPPLER_TOLERANCE", "0.02"))
RESULTS = os.environ.get("SCV_RESULTS")


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def expected_lsb(dut, ramp_hz_per_s, symbol_rate):
    """The channel's ramp in DOPPLER_RATE LSB: a cycle carries ADC_PAR samples of channel time."""
    cycle_seconds = tb.adc_par(dut) / tb.channel.ADC_RATE
    return ramp_hz_per_s * cycle_seconds / symbol_rate / RATE_LSB


def hz_per_s(dut, value, symbol_rate):
    return value * RATE_LSB * symbol_rate / (tb.adc_par(dut) / tb.channel.ADC_RATE)


@cocotb.test()
async def readout_follows_ramp(dut):
    """Lock on a ramp with a committed window, then every readout lies within the tolerance of the ramp."""
    window_cycles = 1 << WINDOW
    budget = link.COLD_START_CYCLES + (READOUTS + 2) * window_cycles
    watchdog = await tb.start(dut, budget)
    registers_map = link.registers()
    apb = tb.Apb(dut)
    await link.write_field(apb, registers_map, "CFG_DOPPLER", "WINDOW", WINDOW)
    await link.commit(apb, registers_map)

    rng = np.random.default_rng(SEED + 40)
    config = tb.channel.ChannelConfig(snr_db=SNR_DB, seed=SEED + 40, freq_offset=1.2e9,
                                      doppler_rate=RAMP_HZ_PER_S, linewidth_t=LINEWIDTH_T,
                                      initial_phase=rng.uniform(-np.pi, np.pi))
    symbol_rate = tb.channel.SYMBOL_RATES[config.rate]
    source = tb.frame.FrameSource(seed=config.seed + 1000)
    driver = tb.AdcDriver(dut, tb.channel.Channel(config, source))
    driver.start()
    for _ in range(link.COLD_START_CYCLES // POLL_CYCLES):
        await ClockCycles(dut.clk, POLL_CYCLES)
        if await link.read_field(apb, registers_map, "STATUS", "LINK_STATE") == link.LOCKED:
            break
    else:
        raise AssertionError(f"not locked {link.COLD_START_CYCLES} cycles after the start")
    assert await link.read_field(apb, registers_map, "ACTIVE_DOPPLER", "WINDOW") == WINDOW

    # The first reading is found by polling. Windows then follow back to back, so every later reading is
    # taken one window after the one before, which also counts a reading equal to the last one.
    expected = expected_lsb(dut, RAMP_HZ_PER_S, symbol_rate)
    first = await link.read(apb, registers_map, "DOPPLER_RATE")
    value = first
    while value == first:
        await ClockCycles(dut.clk, POLL_CYCLES)
        value = await link.read(apb, registers_map, "DOPPLER_RATE")
    readouts = [signed(value, 32)]
    while True:
        dut._log.info("DOPPLER_RATE %d (%.4g Hz/s), channel ramp %.0f (%.4g Hz/s)", readouts[-1],
                      hz_per_s(dut, readouts[-1], symbol_rate), expected, RAMP_HZ_PER_S)
        if len(readouts) == READOUTS:
            break
        await ClockCycles(dut.clk, window_cycles)
        readouts.append(signed(await link.read(apb, registers_map, "DOPPLER_RATE"), 32))
    driver.stop()
    watchdog.stop()

    errors = np.array(readouts) / expected - 1
    bias, rms = float(np.mean(errors)), float(np.sqrt(np.mean(errors ** 2)))
    dut._log.info("%d readouts at 2^%d cycles: bias %.3g%%, rms error %.3g%% (%.4g Hz/s) of %.4g Hz/s",
                  len(readouts), WINDOW, 100 * bias, 100 * rms, rms * RAMP_HZ_PER_S, RAMP_HZ_PER_S)
    if RESULTS:
        pathlib.Path(RESULTS).write_text(
            f'{{"ramp_hz_per_s": {RAMP_HZ_PER_S}, "window": {WINDOW}, "snr_db": {SNR_DB}, '
            f'"linewidth_t": {LINEWIDTH_T}, "readouts": {readouts}, "expected": {expected}, '
            f'"bias": {bias}, "rms": {rms}}}\n')
    worst = float(np.max(np.abs(errors)))
    assert worst < TOLERANCE, f"readout off the ramp by {100 * worst:.2f}%, tolerance {100 * TOLERANCE:.1f}%"
