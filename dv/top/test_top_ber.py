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
# PDL ahead of the noise costs an ideal receiver up to about 1.2 dB, so these points sit higher
AHEAD_POINTS = [float(x) for x in os.environ.get("SCV_AHEAD_POINTS", "10.5,11.0,11.5,12.0").split(",")]
MIN_BITS = int(float(os.environ.get("SCV_MIN_BITS", "2e5")))
MODEL_MARGIN_DB = 0.3
THEORY_MARGIN_DB = 0.8
TARGET_BER = 1e-3
RESULTS = pathlib.Path(os.environ.get("SCV_RESULTS", "ber_results.json"))

# Erasure rules that the RTL under test applies, so that the model erases alike (a key of ERASURE_RULES)
RTL_ERASURE = os.environ.get("SCV_ERASURE_RULES", "specified")
# Folder in which every point keeps its driven codes and transmitted frames, so that the model can score a run
# again after its rules change
KEEP_CODES = os.environ.get("SCV_KEEP_CODES")
# ber_points with the PDL element ahead of the noise, on the seeds of the penalty's PDL-ahead points
PDL_AHEAD = os.environ.get("SCV_PDL_AHEAD", "0") == "1"

_points = []


def model_scores_by_rules(codes, config, source):
    """Model scores under every set of erasure rules, from one run of the chain."""
    model = tb.receiver.ReceiverModel(config)
    model.run(codes)
    scores = {}
    for name in tb.receiver.ERASURE_RULES:
        total = tb.fec.Score()
        for item in tb.receiver.score(model.rerun_frames(name), source.frames):
            total.add(item)
        scores[name] = total
    return scores


def _rates(score):
    return {"counted_ber": score.counted_ber, "kept_ber": score.ber, "erased_share": score.erased_share}


async def run_point(dut, snr_db, seed, cpe_n=8, pdl_before_noise=False):
    """One BER point: lock, collect MIN_BITS kept bits, then score the model on exactly the codes driven."""
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 400000)
    registers_map = link.registers()
    apb = tb.Apb(dut)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", cpe_n)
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

    if KEEP_CODES:
        pathlib.Path(KEEP_CODES).mkdir(parents=True, exist_ok=True)
        np.savez_compressed(pathlib.Path(KEEP_CODES) / f"point_n{cpe_n}_{seed}.npz", codes=driver.codes(),
                            frames=np.stack(channel.source.frames), snr_db=snr_db, cpe_n=cpe_n,
                            pdl_before_noise=pdl_before_noise, rtl_counted_ber=rtl.counted_ber, rtl_ber=rtl.ber,
                            rtl_erased_share=rtl.erased_share,
                            **{f"rtl_erasures_{pol}": np.array(m.fec.score.erasures)
                               for pol, m in zip("xy", scoreboard.monitors)},
                            **{f"rtl_frame_index_{pol}": np.array(m.fec.score.frame_index)
                               for pol, m in zip("xy", scoreboard.monitors)})

    config = tb.receiver.ReceiverConfig(cpe_n=cpe_n)
    by_rules = model_scores_by_rules(driver.codes(), config, channel.source)
    model = by_rules[RTL_ERASURE]
    frame_starts = [len(m.frame_starts) for m in scoreboard.monitors]
    result = {
        "snr_db": snr_db, "seed": seed, "cpe_n": cpe_n, "pdl_before_noise": pdl_before_noise,
        "rtl_counted_ber": rtl.counted_ber, "rtl_ber": rtl.ber, "rtl_bits": rtl.bits,
        "rtl_payload_bits": rtl.payload_bits, "rtl_errors": rtl.bit_errors, "rtl_erased": rtl.erased_symbols,
        "rtl_erased_share": rtl.erased_share, "rtl_frames": rtl.frames, "rtl_rotated": rtl.rotated_spans,
        "rtl_violations": len(rtl.violations), "frame_starts": frame_starts, "cycles": driver.cycles,
        "model_erasure": RTL_ERASURE, "model_counted_ber": model.counted_ber, "model_ber": model.ber,
        "model_bits": model.bits, "model_payload_bits": model.payload_bits, "model_errors": model.bit_errors,
        "model_erased_share": model.erased_share,
        "model_by_rules": {name: _rates(score) for name, score in by_rules.items()},
        "theory_ber": float(tb.channel.theory_ber_qpsk(snr_db)),
    }
    dut._log.info("point %s", json.dumps(result))
    watchdog.stop()
    return result, rtl


def point_failures(result, rtl):
    failures = []
    snr_db = result["snr_db"]
    if rtl.violations:
        failures.append(f"{snr_db} dB: {rtl.violations[0]}")
    if rtl.rotated_spans:
        failures.append(f"{snr_db} dB: {rtl.rotated_spans} rotated spans")
    if rtl.bits < MIN_BITS:
        failures.append(f"{snr_db} dB: only {rtl.bits} bits")
    if min(result["frame_starts"]) < rtl.frames // 2:
        failures.append(f"{snr_db} dB: frame_start missing")
    return failures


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


def summarize(points):
    """SNR at BER 1e-3 of the RTL and the model, counted and on kept bits, and the erased share there."""
    ideal = theory_snr(TARGET_BER)
    summary = {"model_erasure": RTL_ERASURE, "theory_snr_db": ideal}
    for name, rtl_key, model_key in (("counted", "rtl_counted_ber", "model_counted_ber"), ("kept", "rtl_ber", "model_ber")):
        rtl_snr = snr_at(points, rtl_key, TARGET_BER)
        model_snr = snr_at(points, model_key, TARGET_BER)
        summary[name] = {"rtl_snr_db": rtl_snr, "model_snr_db": model_snr, "penalty_vs_model_db": rtl_snr - model_snr,
                         "penalty_vs_theory_db": rtl_snr - ideal}

    # erased share on the clean link, interpolated to the SNR at which the RTL's counted BER is 1e-3
    order = sorted(points, key=lambda p: p["snr_db"])
    snr = [p["snr_db"] for p in order]
    at = summary["counted"]["rtl_snr_db"]
    summary["erased_share_at_penalty_snr"] = {
        "snr_db": at, "rtl": float(np.interp(at, snr, [p["rtl_erased_share"] for p in order])),
        "model": float(np.interp(at, snr, [p["model_erased_share"] for p in order]))}
    # the model's counted SNR under every set of erasure rules, for the comparison of rule sets
    names = points[0]["model_by_rules"]
    summary["model_counted_snr_db_by_rules"] = {
        name: snr_at([{"snr_db": p["snr_db"], "ber": p["model_by_rules"][name]["counted_ber"]} for p in points], "ber",
                     TARGET_BER) for name in names}
    return summary


def summary_failures(summary, label="", against_theory=True):
    counted = summary["counted"]
    failures = []
    if not counted["penalty_vs_model_db"] <= MODEL_MARGIN_DB:
        failures.append(f"{label}counted BER: {counted['penalty_vs_model_db']:.2f} dB against the model")
    if against_theory and not counted["penalty_vs_theory_db"] <= THEORY_MARGIN_DB:
        failures.append(f"{label}counted BER: {counted['penalty_vs_theory_db']:.2f} dB against theory")
    return failures


@cocotb.test()
async def ber_points(dut):
    failures = []
    for number, snr_db in enumerate(SNR_POINTS):
        result, rtl = await run_point(dut, snr_db, seed=(200 if PDL_AHEAD else 100) + number,
                                      pdl_before_noise=PDL_AHEAD)
        _points.append(result)
        failures += point_failures(result, rtl)
    RESULTS.write_text(json.dumps(_points, indent=1))

    # each RTL point lies within 0.3 dB of the model curve, both counted
    for point in _points:
        if point["rtl_counted_ber"] <= 0:
            continue
        equivalent = snr_at(_points, "model_counted_ber", point["rtl_counted_ber"])
        gap = point["snr_db"] - equivalent
        dut._log.info("%.1f dB: counted BER RTL %.3g, model %.3g, gap %.2f dB; kept BER RTL %.3g, model %.3g; "
                      "erased RTL %.2f%%, model %.2f%%", point["snr_db"], point["rtl_counted_ber"],
                      point["model_counted_ber"], gap, point["rtl_ber"], point["model_ber"],
                      100 * point["rtl_erased_share"], 100 * point["model_erased_share"])
        if abs(gap) > MODEL_MARGIN_DB:
            failures.append(f"{point['snr_db']} dB: RTL {gap:+.2f} dB from the model, counted BER")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def penalty(dut):
    """Penalty at BER 1e-3 against the model and the theory with PDL after the noise, and against the model with
    PDL ahead of it."""
    assert len(_points) == len(SNR_POINTS), "the BER points did not run in this session"
    summary = summarize(_points)

    # Theory assumes the noise at the receiver input, so only the model, which sees the same channel, sets the
    # target with PDL ahead of the noise.
    ahead = []
    failures = []
    for number, snr_db in enumerate(AHEAD_POINTS):
        result, rtl = await run_point(dut, snr_db, seed=200 + number, pdl_before_noise=True)
        ahead.append(result)
        failures += point_failures(result, rtl)
    summary["pdl_before_noise"] = summarize(ahead)
    RESULTS.with_name("penalty_results.json").write_text(json.dumps({"summary": summary, "points": _points,
                                                                      "pdl_before_noise": ahead}, indent=1))
    dut._log.info("penalty %s", json.dumps(summary))
    for label, points in (("PDL after the noise", _points), ("PDL ahead of the noise", ahead)):
        for point in points:
            dut._log.info("%s, %.1f dB: counted BER RTL %.3g, model %.3g; erased RTL %.3f%%, model %.3f%%", label,
                          point["snr_db"], point["rtl_counted_ber"], point["model_counted_ber"],
                          100 * point["rtl_erased_share"], 100 * point["model_erased_share"])
    failures += summary_failures(summary)
    failures += summary_failures(summary["pdl_before_noise"], "PDL ahead of the noise, ", against_theory=False)
    assert not failures, "; ".join(failures)
