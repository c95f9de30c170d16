"""Long runs of the six modes: BER curves against the model and theory, and acquisition on the full build."""

import json
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import tb  # noqa: E402
import test_top_acquisition as acquisition  # noqa: E402
import test_top_modes as modes  # noqa: E402
from link_events import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SNR_POINTS = {"qpsk": (9.0, 9.5, 10.0, 10.5, 11.0), "bpsk": (6.0, 6.5, 7.0, 7.5, 8.0)}
MIN_BITS = int(float(os.environ.get("SCV_MIN_BITS", "2e5")))
# a point that has not locked by then is left out of its curve; acquisition is measured by the full-build run
BER_COLD_CAP_CYCLES = 65536
TARGET_BER = 1e-3
ACQUISITION_SNR_DB = {"qpsk": 14.0, "bpsk": 11.0}
EDGE_OFFSETS_HZ = (-2.5e9, 0.0, 2.5e9)
RESULTS = pathlib.Path(os.environ.get("SCV_RESULTS", "modes_long.json"))
CHOSEN = [tuple(item.split("-")) for item in os.environ.get("SCV_MODES", "").split(",") if item]
# frames waited for past the fade bound for the first frame with no erasure
CLEAN_FRAMES = 8
# five degrees of rotation off the quadrature state, inside the band where BPSK CMA stays slow
NEAR_QUADRATURE_JONES = tb.channel.jones_matrix(np.pi / 4 - np.radians(5.0), 0.0, np.pi / 4)


def chosen_modes():
    return [mode for mode in link.MODES if not CHOSEN or mode in CHOSEN]


def snr_at(points, key):
    """SNR at which a straight line through log10 BER crosses 1e-3."""
    usable = [p for p in points if p.get(key, 0) > 0]
    if len(usable) < 2:
        return None
    slope, offset = np.polyfit([p["snr_db"] for p in usable], np.log10([p[key] for p in usable]), 1)
    return float((np.log10(TARGET_BER) - offset) / slope)


def _record(result):
    results = json.loads(RESULTS.read_text()) if RESULTS.exists() else []
    results = [item for item in results if (item["rate"], item["modulation"], item.get("case")) !=
               (result["rate"], result["modulation"], result.get("case"))]
    RESULTS.write_text(json.dumps(results + [result], indent=1))


def _current_jones(config):
    jones = np.asarray(config.jones)
    for event in sorted(config.events, key=lambda item: item.symbol):
        if event.kind == "jones":
            jones = np.asarray(event.value)
    return jones


async def _wait_clean_frames(dut, run, time, limit_cycles):
    for _ in range(limit_cycles // 16 + 1):
        cycles = acquisition.clean_cycles(run, time)
        if cycles is not None:
            return cycles
        await ClockCycles(dut.clk, 16)
    return None


async def _held_taps_fade(dut, run, rate, relative_jones, seed):
    """A 30 dB fade with a Doppler step and a phase jump whose new Jones matrix is the old one times
    relative_jones, so that the held taps face relative_jones when the signal returns.

    Returns the cycles from the return to valid frames and to the first frame with no erasure, and the
    interrupt causes seen.
    """
    config = run.config
    at = link_events.event_symbol(run)
    hold = 4 * scenarios.LOS_BLOCKS * run.driver.par // 2
    fade = tb.channel.Fade(at, hold, scenarios.DEEP_FADE_DB, edge=2)
    config.fades.append(fade)
    rng = np.random.default_rng(seed)
    # The held taps undo the old Jones matrix, so a new one of old times X leaves them facing X
    jones = _current_jones(config) @ relative_jones
    config.events.extend([tb.channel.Event(at + hold // 2, "freq_step", scenarios.DOPPLER_STEP_HZ),
                          tb.channel.Event(at + hold // 2, "jones", jones),
                          tb.channel.Event(at + hold // 2, "phase_jump", rng.uniform(-np.pi, np.pi))])
    await link.clear_causes(run.apb, run.registers_map, "FADE", "RESEED", "COLD_START")
    await modes.wait_symbol(dut, run, fade.back)
    limit = link_events.bound(dut, scenarios.FADE_RETURN_CYCLES)
    back_time = run.driver.time_of_cycle(modes.symbol_cycle(run, fade.back))
    resumed = await link_events.wait_valid_frames(dut, run, back_time, limit + link_events.bound(dut, 1024))
    clean = await _wait_clean_frames(dut, run, back_time, CLEAN_FRAMES * modes.frame_cycles(dut, rate))
    causes = await link.causes_seen(run.apb, run.registers_map, "FADE", "RESEED", "COLD_START")
    return resumed, clean, causes


async def _stop(run):
    run.driver.stop()
    run.fades.stop()
    for monitor in run.scoreboard.monitors:
        monitor.stop()


@cocotb.test()
async def ber_points(dut):
    """Five SNR points a mode, each from a cold start, with at least 2e5 bits a point."""
    watchdog = await tb.start(dut, 10 ** 9)
    failures, summary = [], []
    for number, (rate, modulation) in enumerate(chosen_modes()):
        points = []
        for index, snr_db in enumerate(SNR_POINTS[modulation]):
            config = modes.channel_config(rate, modulation, snr_db, 500 + 10 * number + index)
            try:
                run = await modes.cold_lock(dut, rate, modulation, config, cap_cycles=BER_COLD_CAP_CYCLES)
            except AssertionError as error:
                failures.append(f"{snr_db} dB: {error}")
                continue
            result, point_failures = await modes.measure_ber(dut, run, rate, modulation, MIN_BITS)
            point_failures += modes.span_failures(run)
            await _stop(run)
            points.append(result)
            failures += [f"{rate} {modulation} {snr_db} dB: {text}" for text in point_failures]
        curve = {"rate": rate, "modulation": modulation, "points": points,
                 "rtl_snr_db": snr_at(points, "rtl_ber"), "model_snr_db": snr_at(points, "model_ber"),
                 "theory_snr_db": modes.snr_for_ber(TARGET_BER, modulation)}
        if curve["rtl_snr_db"] is not None and curve["model_snr_db"] is not None:
            curve["penalty_vs_model_db"] = curve["rtl_snr_db"] - curve["model_snr_db"]
            curve["penalty_vs_theory_db"] = curve["rtl_snr_db"] - curve["theory_snr_db"]
            if curve["penalty_vs_model_db"] > modes.MODEL_MARGIN_DB:
                failures.append(f"{rate} {modulation}: {curve['penalty_vs_model_db']:.2f} dB above the model")
            if curve["penalty_vs_theory_db"] > modes.THEORY_MARGIN_DB:
                failures.append(f"{rate} {modulation}: {curve['penalty_vs_theory_db']:.2f} dB above theory")
        elif len(points) == len(SNR_POINTS[modulation]):
            failures.append(f"{rate} {modulation}: too few points with errors for a curve")
        dut._log.info("curve %s", json.dumps({k: v for k, v in curve.items() if k != "points"}))
        summary.append(curve)
        RESULTS.write_text(json.dumps(summary, indent=1))
    watchdog.stop()
    assert not failures, "; ".join(failures)


@cocotb.test()
async def acquisition_all_modes(dut):
    """Cold starts at -2.5, 0 and +2.5 GHz and a fade in every mode, timed from the ADC power step."""
    watchdog = await tb.start(dut, 10 ** 9)
    failures, results = [], []
    for number, (rate, modulation) in enumerate(chosen_modes()):
        for index, offset_hz in enumerate(EDGE_OFFSETS_HZ):
            seed = 600 + 10 * number + index
            config = modes.channel_config(rate, modulation, ACQUISITION_SNR_DB[modulation], seed, offset_hz=offset_hz)
            bound = link_events.bound(dut, scenarios.COLD_LOCK_CYCLES)
            try:
                run = await modes.cold_lock(dut, rate, modulation, config, cap_cycles=bound)
            except AssertionError as error:
                # a mode that does not lock at one offset is not tried at the others, to keep the run short
                failures.append(str(error))
                results.append({"rate": rate, "modulation": modulation, "offset_hz": offset_hz, "cold_cycles": None})
                break
            result = {"rate": rate, "modulation": modulation, "offset_hz": offset_hz, "cold_cycles": run.cold_cycles}
            run_failures = modes.span_failures(run)
            if offset_hz == EDGE_OFFSETS_HZ[-1] and not run_failures:
                result["fade_return_cycles"], result["fade_cold_start"], fade_failures = await modes.fade(
                    dut, run, rate, seed)
                run_failures += [f"fade: {text}" for text in fade_failures]
                run_failures += modes.span_failures(run, consecutive=False)
            await _stop(run)
            results.append(result)
            failures += [f"{rate} {modulation} {offset_hz / 1e9:+.1f} GHz: {text}" for text in run_failures]
            dut._log.info("acquisition %s", json.dumps(result))
            RESULTS.write_text(json.dumps(results, indent=1))
    watchdog.stop()
    assert not failures, "; ".join(failures)


@cocotb.test()
async def warm_reseed_quarter_rate(dut):
    """7.68 GBd DP-BPSK: a fade whose return leaves the held taps at the quadrature state, where CMA
    stalls, so the warm attempt re-seeds once; valid frames within 4,096 cycles of the ADC power step."""
    watchdog = await tb.start(dut, 10 ** 9)
    config = modes.channel_config("quarter", "bpsk", ACQUISITION_SNR_DB["bpsk"], SEED + 70)
    bound = link_events.bound(dut, scenarios.COLD_LOCK_CYCLES)
    run = await modes.cold_lock(dut, "quarter", "bpsk", config, cap_cycles=bound, frames=4)
    resumed, clean, causes = await _held_taps_fade(dut, run, "quarter", modes.QUADRATURE_JONES, SEED + 71)
    await _stop(run)
    run.scoreboard.report(dut._log)
    result = {"rate": "quarter", "modulation": "bpsk", "case": "warm_reseed", "return_cycles": resumed,
              "clean_cycles": clean, **causes}
    _record(result)
    dut._log.info("warm re-seed %s", json.dumps(result))
    limit = link_events.bound(dut, scenarios.FADE_RETURN_CYCLES)
    failures = modes.span_failures(run, consecutive=False)
    if resumed is None or resumed > limit:
        failures.append(f"valid frames {resumed} cycles after the return, bound {limit}")
    if not causes["RESEED"]:
        failures.append("the warm attempt did not re-seed, so this was not the worst case")
    if causes["COLD_START"]:
        failures.append("the return started cold")
    watchdog.stop()
    assert not failures, "; ".join(failures)


async def _bpsk_quadrature_return(dut, rate, number):
    """DP-BPSK lock, then two fades whose returns leave the held taps at and near the quadrature state."""
    watchdog = await tb.start(dut, 10 ** 9)
    config = modes.channel_config(rate, "bpsk", ACQUISITION_SNR_DB["bpsk"], SEED + 80 + number)
    bound = link_events.bound(dut, scenarios.COLD_LOCK_CYCLES)
    run = await modes.cold_lock(dut, rate, "bpsk", config, cap_cycles=bound, frames=4)
    limit = link_events.bound(dut, scenarios.FADE_RETURN_CYCLES)
    failures = []
    for index, (case, relative) in enumerate((("quadrature", modes.QUADRATURE_JONES),
                                              ("near_quadrature", NEAR_QUADRATURE_JONES))):
        resumed, clean, causes = await _held_taps_fade(dut, run, rate, relative, SEED + 90 + 2 * number + index)
        result = {"rate": rate, "modulation": "bpsk", "case": f"{case}_return", "cold_cycles": run.cold_cycles,
                  "return_cycles": resumed, "clean_cycles": clean, **causes}
        _record(result)
        dut._log.info("BPSK return %s", json.dumps(result))
        if resumed is None or resumed > limit:
            failures.append(f"{case}: valid frames {resumed} cycles after the return, bound {limit}"
                            f"{', after a cold start' if causes['COLD_START'] else ''}")
    await _stop(run)
    run.scoreboard.report(dut._log)
    failures += modes.span_failures(run, consecutive=False)
    watchdog.stop()
    assert not failures, f"{rate} bpsk: " + "; ".join(failures)


@cocotb.test()
async def bpsk_quadrature_return_full(dut):
    """30.72 GBd DP-BPSK: returns at and near the quadrature state, valid frames within 4,096 cycles."""
    await _bpsk_quadrature_return(dut, "full", 0)


@cocotb.test()
async def bpsk_quadrature_return_half(dut):
    """15.36 GBd DP-BPSK: returns at and near the quadrature state, valid frames within 4,096 cycles."""
    await _bpsk_quadrature_return(dut, "half", 1)


@cocotb.test()
async def bpsk_quadrature_return_quarter(dut):
    """7.68 GBd DP-BPSK: returns at and near the quadrature state, valid frames within 4,096 cycles."""
    await _bpsk_quadrature_return(dut, "quarter", 2)
