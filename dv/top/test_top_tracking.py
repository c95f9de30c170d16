"""Polarization tracking: BER under SOP rotation at 0.5 Mrad/s with 3 dB PDL against the static channel."""

import json
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import tb  # noqa: E402
import test_top_ber  # noqa: E402
from link_events import scenarios  # noqa: E402

SNR_POINTS = [float(x) for x in os.environ.get("SCV_SNR_POINTS", "9.5,10.0,10.5,11.0,11.5").split(",")]
MIN_BITS = int(float(os.environ.get("SCV_MIN_BITS", "2e5")))
TARGET_BER = 1e-3
PENALTY_LIMIT_DB = 0.5
# a rotation axis off every axis of the Jones matrices, so the rotation mixes phase and power split
SOP_AXIS = (0.3, 1.0, 0.5)
RESULTS = pathlib.Path(os.environ.get("SCV_RESULTS", "tracking_results.json"))


def _config(snr_db, seed, rotating):
    config = link.static_channel(snr_db, seed)
    if rotating:
        config.sop_rate = scenarios.SOP_RATE_RAD_PER_S
        config.sop_axis = SOP_AXIS
    return config


async def _point(dut, snr_db, seed, rotating):
    watchdog = await tb.start(dut, link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + 400000)
    registers_map = link.registers()
    apb = tb.Apb(dut)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 8)
    await link.commit(apb, registers_map)
    channel = tb.channel.Channel(_config(snr_db, seed, rotating))
    driver = tb.AdcDriver(dut, channel)
    scoreboard = tb.Scoreboard(dut, channel.source)
    driver.start()
    await link.wait_frames(dut, scoreboard, 1, link_events.bound(dut, scenarios.COLD_LOCK_CYCLES))
    await link.wait_bits(dut, scoreboard, MIN_BITS, 400000)
    await ClockCycles(dut.clk, 2 * 4096 // tb.out_lanes(dut))
    driver.stop()
    for monitor in scoreboard.monitors:
        monitor.stop()
    scoreboard.report(dut._log)
    score = scoreboard.score()
    seconds = driver.cycles * driver.par / tb.channel.ADC_RATE
    result = {"snr_db": snr_db, "rotating": rotating, "ber": score.ber, "bits": score.bits,
              "errors": score.bit_errors, "erased": score.erased_symbols, "violations": len(score.violations),
              "misplaced": score.misplaced_symbols,
              "rotation_rad": scenarios.SOP_RATE_RAD_PER_S * seconds if rotating else 0.0}
    dut._log.info("point %s", json.dumps(result))
    watchdog.stop()
    return result


@cocotb.test()
async def tracking_penalty(dut):
    """SNR at BER 1e-3 under rotation at most 0.5 dB above the static channel, on the same seeds."""
    points, failures = [], []
    for number, snr_db in enumerate(SNR_POINTS):
        for rotating in (False, True):
            result = await _point(dut, snr_db, 500 + number, rotating)
            points.append(result)
            if result["violations"] or result["misplaced"]:
                failures.append(f"{snr_db} dB, rotating {rotating}: {result['violations']} violations")
            if result["bits"] < MIN_BITS:
                failures.append(f"{snr_db} dB, rotating {rotating}: only {result['bits']} bits")
    static = test_top_ber.snr_at([p for p in points if not p["rotating"]], "ber", TARGET_BER)
    rotating = test_top_ber.snr_at([p for p in points if p["rotating"]], "ber", TARGET_BER)
    summary = {"static_snr_db": float(static), "rotating_snr_db": float(rotating),
               "penalty_db": float(rotating - static), "adc_par": tb.adc_par(dut)}
    RESULTS.write_text(json.dumps({"summary": summary, "points": points}, indent=1))
    dut._log.info("tracking %s", json.dumps(summary))
    if summary["penalty_db"] > PENALTY_LIMIT_DB:
        failures.append(f"tracking penalty {summary['penalty_db']:.2f} dB, limit {PENALTY_LIMIT_DB} dB")
    assert not failures, "; ".join(failures)
