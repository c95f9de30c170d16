"""BER of the whole chain against the floating-point model and the theoretical curve, static channel, N = 8."""

import json
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import tb  # noqa: E402

SNR_POINTS = [float(x) for x in os.environ.get("SCV_SNR_POINTS", "9.5,10.0,10.5,11.0,11.5").split(",")]
MIN_BITS = int(float(os.environ.get("SCV_MIN_BITS", "2e5")))
MODEL_MARGIN_DB = 0.3
THEORY_MARGIN_DB = 0.8
TARGET_BER = 1e-3
RESULTS = pathlib.Path(os.environ.get("SCV_RESULTS", "ber_results.json"))

_points = []


async def _run_point(dut, snr_db, seed, pdl_before_noise=False):
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 400000)
    registers_map = link.registers()
    apb = tb.Apb(dut)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 8)
    await link.commit(apb, registers_map)
    channel = tb.channel.Channel(link.static_channel(snr_db, seed, pdl_before_noise))
    driver = tb.AdcDriver(dut, channel)
    scoreboard = tb.Scoreboard(dut, channel.source)
    driver.start()
    await link.wait_frames(dut, scoreboard, 1, link.COLD_START_CYCLES + 8192)
    await link.wait_bits(dut, scoreboard, MIN_BITS, 400000)
    await ClockCycles(dut.clk, 2 * 4096 // tb.out_lanes(dut))
    driver.stop()
    for monitor in scoreboard.monitors:
        monitor.stop()
    rtl = scoreboard.score()
    scoreboard.report(dut._log)

    # the model runs on exactly the codes the design got
    config = tb.receiver.ReceiverConfig(cpe_n=8)
    model_scores, log = tb.model_scores(driver.codes(), config, channel.source)
    model = tb.fec.Score()
    for item in model_scores:
        model.add(item)
    frame_starts = [len(m.frame_starts) for m in scoreboard.monitors]
    result = {
        "snr_db": snr_db, "pdl_before_noise": pdl_before_noise,
        "rtl_ber": rtl.ber, "rtl_bits": rtl.bits, "rtl_errors": rtl.bit_errors, "rtl_frames": rtl.frames,
        "rtl_erased": rtl.erased_symbols, "rtl_rotated": rtl.rotated_spans, "rtl_violations": len(rtl.violations),
        "frame_starts": frame_starts, "cycles": driver.cycles,
        "model_ber": model.ber, "model_bits": model.bits, "model_errors": model.bit_errors,
        "theory_ber": float(tb.channel.theory_ber_qpsk(snr_db)),
    }
    dut._log.info("point %s", json.dumps(result))
    watchdog.stop()
    return result, rtl


def snr_at(points, key, ber):
    """SNR at which a log-BER curve through the points crosses ber, by a straight-line fit."""
    snr = np.array([p["snr_db"] for p in points])
    value = np.array([p[key] for p in points])
    keep = value > 0
    slope, offset = np.polyfit(snr[keep], np.log10(value[keep]), 1)
    return (np.log10(ber) - offset) / slope


def theory_snr(ber):
    grid = np.linspace(5, 15, 10001)
    return float(np.interp(-np.log10(ber), -np.log10(tb.channel.theory_ber_qpsk(grid)), grid))


@cocotb.test()
async def ber_points(dut):
    failures = []
    for number, snr_db in enumerate(SNR_POINTS):
        result, rtl = await _run_point(dut, snr_db, seed=100 + number)
        _points.append(result)
        if rtl.violations:
            failures.append(f"{snr_db} dB: {rtl.violations[0]}")
        if rtl.rotated_spans:
            failures.append(f"{snr_db} dB: {rtl.rotated_spans} rotated spans")
        if rtl.bits < MIN_BITS:
            failures.append(f"{snr_db} dB: only {rtl.bits} bits")
        if min(result["frame_starts"]) < rtl.frames // 2:
            failures.append(f"{snr_db} dB: frame_start missing")
    RESULTS.write_text(json.dumps(_points, indent=1))

    # each RTL point lies within 0.3 dB of the model curve
    for point in _points:
        if point["rtl_ber"] <= 0:
            continue
        equivalent = snr_at(_points, "model_ber", point["rtl_ber"])
        gap = point["snr_db"] - equivalent
        dut._log.info("%.1f dB: RTL BER %.3g, model %.3g, gap %.2f dB", point["snr_db"], point["rtl_ber"],
                      point["model_ber"], gap)
        if abs(gap) > MODEL_MARGIN_DB:
            failures.append(f"{point['snr_db']} dB: RTL {gap:+.2f} dB from the model")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def penalty(dut):
    """Penalty at BER 1e-3 against the model and the theory, and the PDL-ahead-of-noise figure."""
    assert len(_points) == len(SNR_POINTS), "the BER points did not run in this session"
    rtl_snr = snr_at(_points, "rtl_ber", TARGET_BER)
    model_snr = snr_at(_points, "model_ber", TARGET_BER)
    ideal = theory_snr(TARGET_BER)
    summary = {"rtl_snr_db": rtl_snr, "model_snr_db": model_snr, "theory_snr_db": ideal,
               "penalty_vs_model_db": rtl_snr - model_snr, "penalty_vs_theory_db": rtl_snr - ideal}

    # same channel with the PDL element ahead of the noise, reported without a target
    before = []
    for number, snr_db in enumerate(SNR_POINTS[1:4]):
        result, _ = await _run_point(dut, snr_db, seed=200 + number, pdl_before_noise=True)
        before.append(result)
    summary["pdl_before_noise_rtl_snr_db"] = snr_at(before, "rtl_ber", TARGET_BER)
    summary["pdl_before_noise_model_snr_db"] = snr_at(before, "model_ber", TARGET_BER)
    RESULTS.with_name("penalty_results.json").write_text(json.dumps({"summary": summary, "points": _points,
                                                                      "pdl_before_noise": before}, indent=1))
    dut._log.info("penalty %s", json.dumps(summary))
    assert summary["penalty_vs_model_db"] <= MODEL_MARGIN_DB, f"{summary['penalty_vs_model_db']:.2f} dB against the model"
    assert summary["penalty_vs_theory_db"] <= THEORY_MARGIN_DB, f"{summary['penalty_vs_theory_db']:.2f} dB against theory"
