"""Penalty at BER 1e-3 with a phase-estimator window chosen by SCV_CPE_N (4, the default, unless set)."""

import json
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import tb  # noqa: E402
from test_top_ber import MIN_BITS, MODEL_MARGIN_DB, SNR_POINTS, TARGET_BER, THEORY_MARGIN_DB, snr_at, theory_snr  # noqa: E402

CPE_N = int(os.environ.get("SCV_CPE_N", "4"))
RESULTS = pathlib.Path(os.environ.get("SCV_RESULTS", f"penalty_n{CPE_N}.json"))


async def _point(dut, snr_db, seed):
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 400000)
    registers_map = link.registers()
    apb = tb.Apb(dut)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", CPE_N)
    await link.commit(apb, registers_map)
    channel = tb.channel.Channel(link.static_channel(snr_db, seed))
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
    model = tb.fec.Score()
    scores, _ = tb.model_scores(driver.codes(), tb.receiver.ReceiverConfig(cpe_n=CPE_N), channel.source)
    for item in scores:
        model.add(item)
    watchdog.stop()
    return {"snr_db": snr_db, "rtl_ber": rtl.ber, "rtl_bits": rtl.bits, "rtl_erased": rtl.erased_symbols,
            "rtl_violations": len(rtl.violations), "model_ber": model.ber, "model_bits": model.bits}


@cocotb.test()
async def penalty_window(dut):
    """Five BER points at the chosen window and the penalty against the model and the theory."""
    points = []
    for number, snr_db in enumerate(SNR_POINTS):
        point = await _point(dut, snr_db, seed=100 + number)
        dut._log.info("N = %d point %s", CPE_N, json.dumps(point))
        points.append(point)
    rtl_snr = snr_at(points, "rtl_ber", TARGET_BER)
    model_snr = snr_at(points, "model_ber", TARGET_BER)
    summary = {"cpe_n": CPE_N, "rtl_snr_db": rtl_snr, "model_snr_db": model_snr, "theory_snr_db": theory_snr(TARGET_BER),
               "penalty_vs_model_db": rtl_snr - model_snr, "penalty_vs_theory_db": rtl_snr - theory_snr(TARGET_BER)}
    RESULTS.write_text(json.dumps({"summary": summary, "points": points}, indent=1))
    dut._log.info("penalty %s", json.dumps(summary))
    failures = [f"{p['snr_db']} dB: {p['rtl_violations']} violations" for p in points if p["rtl_violations"]]
    if summary["penalty_vs_model_db"] > MODEL_MARGIN_DB:
        failures.append(f"N = {CPE_N}: {summary['penalty_vs_model_db']:.2f} dB against the model")
    if summary["penalty_vs_theory_db"] > THEORY_MARGIN_DB:
        failures.append(f"N = {CPE_N}: {summary['penalty_vs_theory_db']:.2f} dB against theory")
    assert not failures, "; ".join(failures)
