"""Penalty at BER 1e-3 with a phase-estimator window chosen by SCV_CPE_N (4, the default, unless set)."""

import json
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from test_top_ber import SNR_POINTS, point_failures, run_point, summarize, summary_failures  # noqa: E402

CPE_N = int(os.environ.get("SCV_CPE_N", "4"))
# The target against theory is met with the window at N = 8, because the estimator alone costs about half a
# dB at N = 4. Below N = 8 the figure against theory is reported and the design is held to the model.
THEORY_TARGET = CPE_N >= 8
RESULTS = pathlib.Path(os.environ.get("SCV_RESULTS", f"penalty_n{CPE_N}.json"))


@cocotb.test()
async def penalty_window(dut):
    """Five BER points at the chosen window: the counted penalty against the model, and against theory at N = 8."""
    points = []
    failures = []
    for number, snr_db in enumerate(SNR_POINTS):
        point, rtl = await run_point(dut, snr_db, seed=100 + number, cpe_n=CPE_N)
        points.append(point)
        failures += point_failures(point, rtl)
    summary = summarize(points)
    summary["cpe_n"] = CPE_N
    RESULTS.write_text(json.dumps({"summary": summary, "points": points}, indent=1))
    dut._log.info("penalty %s", json.dumps(summary))
    counted = summary["counted"]
    dut._log.info("N = %d, counted BER 1e-3: RTL %.2f dB, model %.2f dB, theory %.2f dB (%.2f dB above theory%s)",
                  CPE_N, counted["rtl_snr_db"], counted["model_snr_db"], summary["theory_snr_db"],
                  counted["penalty_vs_theory_db"], "" if THEORY_TARGET else ", no target at this window")
    failures += summary_failures(summary, f"N = {CPE_N}, ", against_theory=THEORY_TARGET)
    assert not failures, "; ".join(failures)
