"""Acquisition, fades, false lock, clipping and Doppler at the top level, scored as the FEC sees them."""

import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import session  # noqa: E402
import tb  # noqa: E402
from link_events import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
COLD_SNR_DB = 14.0
COLD_FRAMES = 4
# bin 33 puts the edge near 1 GHz at 30.72 GBd
EDGE_BIN = 33
# frames scored after the first valid one, enough to see the first frame with no erasure
SETTLE_FRAMES = 4


def _channel(snr_db, seed, **fields):
    return tb.channel.ChannelConfig(snr_db=snr_db, seed=seed, **fields)


async def _cold_start_at(dut, offset_hz, seed):
    """Cold start at an offset with a random polarization and phase and 3 dB PDL."""
    watchdog = await tb.start(dut, link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + 40000)
    rng = np.random.default_rng(seed)
    config = _channel(COLD_SNR_DB, seed, jones=scenarios.random_jones(rng), initial_phase=rng.uniform(-np.pi, np.pi),
                      freq_offset=offset_hz, pdl_db=3.0, pdl_angle=rng.uniform(0, np.pi), linewidth_t=5e-5)
    run = await link_events.cold_lock(dut, config)
    await link.wait_frames(dut, run.scoreboard, COLD_FRAMES + 2, 16 * 4096)
    run.driver.stop()
    run.scoreboard.report(dut._log)
    failures = link_events.stream_failures(run, allow_wrong=True)
    score = run.scoreboard.score()
    if not score.ber < 1e-3:
        failures.append(f"BER {score.ber:.3g} at {COLD_SNR_DB} dB")
    if not link.frames_consecutive(run.scoreboard):
        failures.append("a frame was skipped or repeated in lock")
    dut._log.info("offset %.4g Hz: cold start %d cycles", offset_hz, run.cold_cycles)
    assert not failures, "; ".join(failures)
    watchdog.stop()


@cocotb.test()
async def cold_start_lower_edge(dut):
    """Cold start at -2.5 GHz."""
    await _cold_start_at(dut, -2.5e9, SEED + 10)


@cocotb.test()
async def cold_start_upper_edge(dut):
    """Cold start at +2.5 GHz."""
    await _cold_start_at(dut, 2.5e9, SEED + 11)


@cocotb.test()
async def cold_start_fft_bin_edge(dut):
    """Cold start halfway between two bins of the 256-point FFT search."""
    await _cold_start_at(dut, scenarios.fft_bin_edge(EDGE_BIN), SEED + 12)


@cocotb.test()
async def cold_start_zero_offset(dut):
    """Cold start with no carrier offset."""
    await _cold_start_at(dut, 0.0, SEED + 13)


def clean_frames_after(run, time):
    """First frame on each polarization that starts after time with no erased and no misplaced symbol."""
    firsts = []
    for monitor in run.scoreboard.monitors:
        found = None
        for seen in monitor.fec.score.frames_seen:
            if seen.time is not None and seen.time > time and not seen.erased and not seen.misplaced:
                found = seen
                break
        firsts.append(found)
    return firsts


def clean_cycles(run, time):
    """Cycles from time to the first frame with no erasure on both polarizations, None if none was seen."""
    firsts = clean_frames_after(run, time)
    if not all(firsts):
        return None
    return round((max(seen.time for seen in firsts) - time) / tb.CLOCK_PERIOD_PS)


def _watchdog_cycles(dut):
    return 2 * link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + 120000


async def _event(dut, make_event, config, **options):
    watchdog = await tb.start(dut, _watchdog_cycles(dut))
    options.setdefault("settle_frames", SETTLE_FRAMES)
    run, event, resumed, failures = await link_events.run_event(dut, config, make_event, **options)
    # The scored frames run on past the first valid one, so the first frame free of erasures is read
    # from what was seen. It is logged only, since the targets count a frame half erased as valid.
    clean = clean_cycles(run, link_events.symbol_time(run, event.back))
    dut._log.info("%s: valid frames %s cycles after the return, first frame with no erasure %s cycles after it",
                  event.name, resumed, "not seen" if clean is None else clean)
    watchdog.stop()
    return run, event, resumed, failures


def _session(key, run):
    handed = session.Session(key, run.registers_map, run.apb, run.driver, run.scoreboard, run.config, run.source,
                             watches=[run.fades], run=run)
    handed.mark()
    return handed


def _clear_channel(seed, **fields):
    rng = np.random.default_rng(seed)
    fields.setdefault("jones", scenarios.random_jones(rng))
    return _channel(link_events.CLEAR_SNR_DB, seed, freq_offset=1.5e9, linewidth_t=5e-5, **fields)


@cocotb.test()
async def fade_doppler_polarization(dut):
    """A 30 dB fade across which Doppler moves 20 MHz and polarization and phase change: valid frames resume."""
    _, _, _, failures = await _event(dut, lambda config, at, par: scenarios.abrupt_fade(config, at, par, SEED),
                                     _clear_channel(SEED + 20))
    assert not failures, "; ".join(failures)


@cocotb.test()
async def short_fade_new_polarization(dut):
    """A fade shorter than the loss-of-signal window returns rotated 45 degrees: every wrong symbol is erased."""
    _, _, _, failures = await _event(dut, lambda config, at, par: scenarios.short_fade(config, at, par, SEED),
                                     _clear_channel(SEED + 21), full_bound=scenarios.FADE_RETURN_CYCLES)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def symmetric_false_lock(dut):
    """In lock the polarization jumps to the state whose averaged correlation is identity: the link recovers."""
    _, _, _, failures = await _event(dut, lambda config, at, par: scenarios.false_lock_step(config, at),
                                     _clear_channel(SEED + 22, jones=np.eye(2)))
    assert not failures, "; ".join(failures)


@cocotb.test()
async def symmetric_false_lock_mid_frame(dut):
    """The same step in the middle of pilot interval 60, away from the training word."""
    middle = tb.frame.PILOT_POSITIONS[60] + tb.frame.PILOT_SPACING // 2
    _, _, _, failures = await _event(dut, lambda config, at, par: scenarios.false_lock_step(config, at + middle),
                                     _clear_channel(SEED + 27, jones=np.eye(2)))
    assert not failures, "; ".join(failures)


# the link of clipped_burst_before_dip, which deep_fade_noise_only takes over
BURST_DIP_KEY = ("clipped_burst_before_dip", SEED + 23)


@cocotb.test()
async def clipped_burst_before_dip(dut):
    """A full-scale burst runs into a short dip in lock: no loss of signal or of lock, every clipped symbol
    erased."""
    run, event, _, failures = await _event(dut, scenarios.clipped_burst_before_dip, _clear_channel(SEED + 23),
                                           keep_running=True)
    clipped = link_events.clipped_symbols(run, event.clipped)
    unerased = link_events.unerased_clipped(run, clipped)
    causes = await link.causes_seen(run.apb, run.registers_map, "LOCK_LOST")
    dut._log.info("%d clipped symbols in the burst, %d delivered without an erasure", len(clipped), len(unerased))
    if not clipped:
        failures.append("the burst clipped no whole symbol")
    if unerased:
        failures.append(f"{len(unerased)} clipped symbols left without an erasure, first {unerased[:4]}")
    if causes["LOCK_LOST"]:
        failures.append("the burst and the dip cost the lock (LOCK_LOST)")
    await session.hand_on(dut, _session(BURST_DIP_KEY, run))
    assert not failures, "; ".join(failures)


# the dip of deep_fade_noise_only in loss-of-signal windows, and how much weaker the signal comes back
DEEP_FADE_WINDOWS = 16
WEAKER_RETURN_DB = 10.0


@cocotb.test()
async def deep_fade_noise_only(dut):
    """A 30 dB dip of 16 loss-of-signal windows in lock that returns 10 dB weaker: one fade, held with no warm
    attempt until the power is back, ended within a few blocks of the return, then valid frames within the
    bound."""
    handed = session.take(BURST_DIP_KEY)
    if handed is not None:
        dut._log.info("taking over the locked link of clipped_burst_before_dip")
        watchdog = await session.resume(dut, handed, _watchdog_cycles(dut))
        run = handed.run
    else:
        watchdog = await tb.start(dut, _watchdog_cycles(dut))
        run = await link_events.cold_lock(dut, _clear_channel(SEED + 23))
        handed = _session(BURST_DIP_KEY, run)
    failures = await link_events.deep_fade(dut, run, DEEP_FADE_WINDOWS, WEAKER_RETURN_DB)
    failures += handed.stream_failures(allow_wrong=True)
    assert not failures, "; ".join(failures)
    watchdog.stop()


@cocotb.test()
async def clipped_burst_on_return(dut):
    """A fade returns through a full-scale burst: one loss of signal only, and valid frames resume in time."""
    _, _, _, failures = await _event(dut, scenarios.clipped_burst_on_return, _clear_channel(SEED + 24))
    assert not failures, "; ".join(failures)


@cocotb.test()
async def doppler_ramp_in_lock(dut):
    """A Doppler ramp of 100 MHz/s from 2 GHz: lock held, no slip or loss of lock, clean stream."""
    watchdog = await tb.start(dut, link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + 60000)
    config = _clear_channel(SEED + 25, doppler_rate=scenarios.DOPPLER_RAMP_HZ_PER_S)
    config.freq_offset = 2e9
    run = await link_events.cold_lock(dut, config)
    await link.clear_causes(run.apb, run.registers_map, "LOCK_LOST", "SLIP", "FADE")
    frames = [m.fec.score.frames for m in run.scoreboard.monitors]
    await link.wait_frames(dut, run.scoreboard, max(frames) + 8, 20 * 4096)
    run.driver.stop()
    run.scoreboard.report(dut._log)
    failures = link_events.stream_failures(run)
    causes = await link.causes_seen(run.apb, run.registers_map, "LOCK_LOST", "SLIP", "FADE")
    failures += [f"{name} raised during the ramp" for name, seen in causes.items() if seen]
    if not link.frames_consecutive(run.scoreboard):
        failures.append("a frame was skipped or repeated")
    assert not failures, "; ".join(failures)
    watchdog.stop()


@cocotb.test()
async def singular_start(dut):
    """Cold start where the first start matrix sees both sources at equal power in both outputs, 3 dB PDL."""
    watchdog = await tb.start(dut, link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + 40000)
    config = _channel(COLD_SNR_DB, SEED + 26, jones=scenarios.SINGULAR_JONES, pdl_db=3.0, pdl_angle=np.pi / 4,
                      freq_offset=-1e9, linewidth_t=5e-5)
    run = await link_events.cold_lock(dut, config)
    await link.wait_frames(dut, run.scoreboard, COLD_FRAMES + 2, 16 * 4096)
    run.driver.stop()
    run.scoreboard.report(dut._log)
    failures = link_events.stream_failures(run, allow_wrong=True)
    score = run.scoreboard.score()
    if not score.ber < 1e-3:
        failures.append(f"BER {score.ber:.3g} at {COLD_SNR_DB} dB")
    assert not failures, "; ".join(failures)
    watchdog.stop()
