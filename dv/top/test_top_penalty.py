"""Penalty at BER 1e-3 with a phase-estimator window chosen by SCV_CPE_N (4, the default, unless set)."""

import json
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from test_top_ber import SNR_POINTS, point_failures, run_point, summarize, summary_failures  # noqa: E402

CPE_N = int(os.environ.get("SCV_CPE_N", "4"))
RESULTS = pathlib.Path(os.environ.get("SCV_RESULTS", f"penalty_n{CPE_N}.json"))


@cocotb.test()
async def penalty_window(dut):
    """Five BER points at the chosen window and the counted penalty against the model and the theory."""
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
    failures += summary_failures(summary, f"N = {CPE_N}, ")
    assert not failures, "; ".join(failures)
