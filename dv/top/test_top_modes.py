"""The six rate and modulation modes at the top level: cold start, BER against the model and a fade."""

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
from link_events import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
# near BER 1e-3 in the model with 3 dB PDL, 2 GHz offset and linewidth times T of 5e-5 (N = 8)
SNR_DB = {"qpsk": 10.0, "bpsk": 7.0}
BER_BITS = int(float(os.environ.get("SCV_MODE_BITS", "5e4")))
MODEL_MARGIN_DB = 0.3
THEORY_MARGIN_DB = 0.8
OFFSET_HZ = 1.5e9
# A cold start that has not locked by this many cycles ends the CI run of that mode. It is 5.7 times the
# reduced build's measured cold start at full rate; the scaled requirement bound is checked as well.
COLD_CAP_CYCLES = int(os.environ.get("SCV_MODE_COLD_CAP", "32768"))
# the make targets that gather figures name a results file; the CI run keeps none
RESULTS = pathlib.Path(os.environ["SCV_RESULTS"]) if os.environ.get("SCV_RESULTS") else None
# every eighth of a turn of retardance mixes the two BPSK sources as (s1 + j s2) / sqrt(2) on both inputs
QUADRATURE_JONES = tb.channel.jones_matrix(np.pi / 4, 0.0, np.pi / 4)


def frame_cycles(dut, rate):
    """Cycles of one frame at the ADC in this build and mode."""
    return 2 * tb.frame.FRAME_LEN * tb.receiver.RATE_FACTOR[rate] // tb.adc_par(dut)


def model_config(rate, modulation):
    """The model with its CMA and DD start in cycles, as the loops of the design are."""
    factor = tb.receiver.RATE_FACTOR[rate]
    return tb.receiver.ReceiverConfig(rate=rate, modulation=modulation, cpe_n=8, cma_blocks=512 // factor,
                                      dd_after_blocks=256 // factor)


def snr_for_ber(ber, modulation):
    """Es/N0 at which the theoretical curve gives ber."""
    grid = np.linspace(0, 16, 16001)
    curve = tb.channel.theory_ber(grid, modulation)
    return float(np.interp(-np.log10(ber), -np.log10(curve), grid))


def channel_config(rate, modulation, snr_db, seed, offset_hz=OFFSET_HZ, jones=None):
    rng = np.random.default_rng(seed)
    return tb.channel.ChannelConfig(rate=rate, modulation=modulation, snr_db=snr_db, seed=seed,
                                    jones=scenarios.random_jones(rng) if jones is None else jones,
                                    initial_phase=rng.uniform(-np.pi, np.pi), freq_offset=offset_hz, pdl_db=3.0,
                                    pdl_angle=rng.uniform(0, np.pi), linewidth_t=5e-5)


async def cold_lock(dut, rate, modulation, config, cap_cycles=COLD_CAP_CYCLES, frames=2):
    """Reset into the mode, start the channel at the release and wait for scored frames.

    The cold start is timed from the first ADC block, the power step, to the first frame_start.
    """
    registers_map = link.registers()
    apb = tb.Apb(dut)
    source = tb.frame.FrameSource(seed=config.seed + 1000, modulation=modulation)
    driver = tb.AdcDriver(dut, tb.channel.Channel(config, source))
    await link.reset_into_mode(dut, apb, registers_map, rate, modulation)
    driver.start()
    scoreboard = tb.Scoreboard(dut, source, modulation)
    fades = link_events.FadeWatch(dut)
    await link.check_active_mode(apb, registers_map, rate, modulation)
    bound = link_events.bound(dut, scenarios.COLD_LOCK_CYCLES)
    limit = min(bound, cap_cycles)
    try:
        await link.wait_frames(dut, scoreboard, frames, limit + (frames + 2) * frame_cycles(dut, rate))
    except AssertionError as error:
        driver.stop()
        fades.stop()
        for monitor in scoreboard.monitors:
            monitor.stop()
        status = registers_map["STATUS"]
        value = await link.read(apb, registers_map, "STATUS")
        causes = await link.read(apb, registers_map, "IRQ_STATUS")
        raise AssertionError(f"{rate} {modulation}: {error}; link state {status['LINK_STATE'].get(value)}, frame "
                             f"locked {status['FRAME_LOCKED'].get(value)}, IRQ_STATUS 0x{causes:08x}") from None
    starts = [m.frame_start_times[0] for m in scoreboard.monitors if m.frame_start_times]
    cold_cycles = round((min(starts) - driver.first_time) / tb.CLOCK_PERIOD_PS)
    dut._log.info("%s %s: first frame_start %d cycles after the ADC power step (bound %d)", rate, modulation,
                  cold_cycles, bound)
    assert cold_cycles <= bound, f"{rate} {modulation}: cold start took {cold_cycles} cycles, bound {bound}"
    return link_events.Run(registers_map, apb, driver, scoreboard, config, source, fades, cold_cycles)


def symbol_cycle(run, symbol):
    """ADC cycle that holds transmit symbol `symbol` in this mode."""
    return symbol * run.driver.link.adc_per_symbol // run.driver.par


async def wait_symbol(dut, run, symbol):
    while run.driver.cycles <= symbol_cycle(run, symbol):
        await ClockCycles(dut.clk, 16)


def span_failures(run, allow_wrong=True, consecutive=True):
    """Framing faults, misplaced spans, missing frame_start words and, in lock, skipped frames."""
    failures = link_events.stream_failures(run, allow_wrong)
    for monitor in run.scoreboard.monitors:
        score = monitor.fec.score
        spans = score.rotated_spans + score.swapped_spans + score.slipped_spans
        if spans:
            failures.append(f"pol {monitor.polarization}: {score.rotated_spans} rotated, {score.swapped_spans} "
                            f"swapped and {score.slipped_spans} slipped spans")
        if len(monitor.frame_starts) < score.frames:
            failures.append(f"pol {monitor.polarization}: {score.frames} frames but {len(monitor.frame_starts)} "
                            f"frame_start words")
    if consecutive and not link.frames_consecutive(run.scoreboard):
        indices = [list(m.fec.score.frame_index) for m in run.scoreboard.monitors]
        failures.append(f"a frame was skipped or repeated in lock (transmit frames {indices})")
    return failures


def model_cycles(dut, rate, modulation, bits):
    """Cycles of codes the model needs for its own acquisition, frame lock and bits."""
    config = model_config(rate, modulation)
    frame_bits = tb.frame.PAYLOAD_LEN * 2 * (2 if modulation == "qpsk" else 1)
    symbols = (config.cma_blocks + config.dd_after_blocks) * tb.receiver.BLOCK + (-(-bits // frame_bits) + 4) * \
        tb.frame.FRAME_LEN
    return symbols * frame_cycles(dut, rate) // tb.frame.FRAME_LEN


async def measure_ber(dut, run, rate, modulation, bits):
    """Score bits in lock, then run the model on exactly the codes the design got, up to the same point."""
    await link.wait_bits(dut, run.scoreboard, bits, 64 * bits)
    while run.driver.cycles < model_cycles(dut, rate, modulation, bits):
        await ClockCycles(dut.clk, 64)
    rtl = run.scoreboard.score()
    # the model's first frame still holds its DD transient, so it is left out
    receiver_model = tb.receiver.ReceiverModel(model_config(rate, modulation))
    frames_out = receiver_model.run(run.driver.codes())[1:]
    log = receiver_model.log
    model = tb.fec.Score()
    for item in tb.receiver.score(frames_out, run.source.frames, modulation, tb.out_lanes(dut)):
        model.add(item)
    snr_db = run.config.snr_db
    result = {
        "rate": rate, "modulation": modulation, "snr_db": snr_db, "cold_cycles": run.cold_cycles,
        "rtl_ber": rtl.ber, "rtl_bits": rtl.bits, "rtl_errors": rtl.bit_errors, "rtl_erased": rtl.erased_symbols,
        "model_ber": model.ber, "model_bits": model.bits, "model_errors": model.bit_errors,
        "theory_ber": float(tb.channel.theory_ber(snr_db, modulation)),
    }
    failures = []
    if model.bits < bits // 2 or not model.bit_errors:
        failures.append(f"the model scored {model.bits} bits with {model.bit_errors} errors, too few to compare "
                        f"(frame start {log.get('frame_start')})")
    elif rtl.bit_errors:
        result["penalty_vs_model_db"] = snr_for_ber(model.ber, modulation) - snr_for_ber(rtl.ber, modulation)
        result["penalty_vs_theory_db"] = snr_db - snr_for_ber(rtl.ber, modulation)
        if result["penalty_vs_model_db"] > MODEL_MARGIN_DB:
            failures.append(f"BER {rtl.ber:.3g} against the model's {model.ber:.3g}, "
                            f"{result['penalty_vs_model_db']:.2f} dB worse")
    if rtl.bits < bits:
        failures.append(f"only {rtl.bits} bits scored")
    dut._log.info("%s %s BER %s", rate, modulation, json.dumps(result))
    return result, failures


async def fade(dut, run, rate, seed):
    """A 30 dB fade with a 20 MHz Doppler step, a new polarization and phase: valid frames within the bound."""
    # the next frame start that the channel has not made yet
    at = (len(run.source.frames) + 1) * tb.frame.FRAME_LEN
    event = scenarios.abrupt_fade(run.config, at, run.driver.par, seed)
    await link.clear_causes(run.apb, run.registers_map, "FADE", "SIGNAL_BACK", "LOCK_LOST", "RESEED", "COLD_START")
    power, states = await watch_power(dut, run, symbol_cycle(run, event.back))
    back_time = run.driver.time_of_cycle(symbol_cycle(run, event.back))
    limit = link_events.bound(dut, scenarios.FADE_RETURN_CYCLES)
    resumed = await link_events.wait_valid_frames(dut, run, back_time, limit + link_events.bound(dut, 1024))
    failures = []
    if resumed is None or resumed > limit:
        failures.append(f"valid frames {'never' if resumed is None else resumed} cycles after the return, "
                        f"bound {limit}")
    causes = await link.causes_seen(run.apb, run.registers_map, "FADE", "COLD_START")
    if len(run.fades.rises) != 1 or not causes["FADE"]:
        failures.append(f"fade_detect rose {len(run.fades.rises)} times for one 30 dB fade (POWER from "
                        f"{max(power)} to {min(power)}, link states {sorted(states)})")
    dut._log.info("%s fade: valid frames %s cycles after the return (bound %d), %s start", rate, resumed, limit,
                  "cold" if causes["COLD_START"] else "warm")
    return resumed, causes["COLD_START"], failures


async def watch_power(dut, run, last_cycle):
    """POWER and the link states read over APB until the ADC reaches last_cycle."""
    power, states = [], set()
    status = run.registers_map["STATUS"]
    while run.driver.cycles <= last_cycle:
        power.append(await link.read(run.apb, run.registers_map, "POWER") & 0x1FF)
        states.add(status["LINK_STATE"].get(await link.read(run.apb, run.registers_map, "STATUS")))
        await ClockCycles(dut.clk, 8)
    return power, states


async def mode_run(dut, rate, modulation, seed):
    watchdog = await tb.start(dut, 4 * COLD_CAP_CYCLES + 64 * BER_BITS + 100000)
    config = channel_config(rate, modulation, SNR_DB[modulation], seed)
    run = await cold_lock(dut, rate, modulation, config)
    result, failures = await measure_ber(dut, run, rate, modulation, BER_BITS)
    failures += span_failures(run)
    result["fade_return_cycles"], result["fade_cold_start"], fade_failures = await fade(dut, run, rate, seed)
    failures += [f"fade: {text}" for text in fade_failures]
    failures += [f"after the fade: {text}" for text in span_failures(run, consecutive=False) if text not in failures]
    run.driver.stop()
    run.fades.stop()
    run.scoreboard.report(dut._log)
    _record(result)
    watchdog.stop()
    assert not failures, f"{rate} {modulation}: " + "; ".join(failures)


def _record(result):
    if RESULTS is None:
        return
    results = json.loads(RESULTS.read_text()) if RESULTS.exists() else []
    results = [item for item in results if (item["rate"], item["modulation"]) != (result["rate"], result["modulation"])
               or item.get("case") != result.get("case")]
    RESULTS.write_text(json.dumps(results + [result], indent=1))


@cocotb.test()
async def full_rate_qpsk(dut):
    """30.72 GBd DP-QPSK."""
    await mode_run(dut, "full", "qpsk", SEED + 40)


@cocotb.test()
async def half_rate_qpsk(dut):
    """15.36 GBd DP-QPSK."""
    await mode_run(dut, "half", "qpsk", SEED + 41)


@cocotb.test()
async def quarter_rate_qpsk(dut):
    """7.68 GBd DP-QPSK."""
    await mode_run(dut, "quarter", "qpsk", SEED + 42)


@cocotb.test()
async def full_rate_bpsk(dut):
    """30.72 GBd DP-BPSK."""
    await mode_run(dut, "full", "bpsk", SEED + 43)


@cocotb.test()
async def half_rate_bpsk(dut):
    """15.36 GBd DP-BPSK."""
    await mode_run(dut, "half", "bpsk", SEED + 44)


@cocotb.test()
async def quarter_rate_bpsk(dut):
    """7.68 GBd DP-BPSK."""
    await mode_run(dut, "quarter", "bpsk", SEED + 45)


@cocotb.test()
async def bpsk_quadrature_start(dut):
    """DP-BPSK cold start from the polarization state whose CMA outputs are (s1 + j s2) / sqrt(2)."""
    watchdog = await tb.start(dut, 4 * COLD_CAP_CYCLES + 100000)
    config = channel_config("full", "bpsk", 12.0, SEED + 46, jones=QUADRATURE_JONES)
    run = await cold_lock(dut, "full", "bpsk", config, frames=2)
    run.driver.stop()
    run.scoreboard.report(dut._log)
    failures = span_failures(run, allow_wrong=False)
    _record({"rate": "full", "modulation": "bpsk", "case": "quadrature", "cold_cycles": run.cold_cycles})
    watchdog.stop()
    assert not failures, "; ".join(failures)
