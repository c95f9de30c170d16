"""Monitor tests: noise variance and LLR scale against the model, counters, events and window."""

import os
import random
import sys

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "regs"))
from scv_testlib import STATUS, cycles, start_clock, watchdog  # noqa: E402
from noise_model import NoiseModel, rotate_back  # noqa: E402
from monitor_model import (CORR_BINS, HIST_LATENCY, LOG_DEPTH, SWEEP_CYCLES, HistogramModel,  # noqa: E402
                           LogModel, PilotWindow, bins, signed16, snr_readout)

LANES = 9
MON_LANES = 4
SYM_W = 10
PHASE_W = 10
FLAGS_W = 9
SCALE_AFTER_NOISE = 3
FLAG_SAT, FLAG_LOW_POWER, FLAG_ERASED, FLAG_FIRST, FLAG_BURST = 0, 1, 5, 6, 8
SKIP_FLAGS = (1 << FLAG_SAT) | (1 << FLAG_LOW_POWER) | (1 << FLAG_ERASED) | (1 << FLAG_BURST)
# Window word addresses of the monitor section
CONST_BASE, CORR_BASE, HIST_SAMPLES = 0x000, 0x400, 0x500
CLIP_STATUS, CLIP_TIME, CLIP_LENGTH = 0x1000, 0x1001, 0x1002
FADE_STATUS, FADE_TIME, FADE_LENGTH = 0x1040, 0x1041, 0x1042
UNMAPPED_WORD = 0x0501
IRQ_LOG_OVERFLOW = 9


def pack_block(symbols, phases, flags):
    """symbols[pol][lane] = (re, im), phases[pol][lane], flags[pol][lane] into the flat vectors."""
    data = phase_word = flag_word = 0
    for pol in range(2):
        for lane in range(LANES):
            re, im = symbols[pol][lane]
            base = ((pol * LANES + lane) * 2) * SYM_W
            data |= (re & 0x3FF) << base
            data |= (im & 0x3FF) << (base + SYM_W)
            phase_word |= (phases[pol][lane] & 0x3FF) << ((pol * LANES + lane) * PHASE_W)
            flag_word |= (flags[pol][lane] & ((1 << FLAGS_W) - 1)) << ((pol * LANES + lane) * FLAGS_W)
    return data, phase_word, flag_word


async def reset(dut):
    for name in ("frame_valid", "frame_data", "frame_flags", "frame_phase", "modulation", "link_state",
                 "fade", "sup_event", "clip_count", "clip_event", "power", "agc_gain", "freq_offset",
                 "doppler_rate", "coarse_freq", "frame_locked", "slip_event", "pilot_event",
                 "pilot_error", "pilot_count", "pilot_error_count", "quadrant_x", "quadrant_y", "pol_swap", "window_req", "window_write",
                 "window_addr", "window_wdata", "window_done", "eq_center_tap", "hist_pol", "hist_clear",
                 "jones_capture"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    start_clock(dut)
    await cycles(dut, 4)
    dut.rst_n.value = 1
    await cycles(dut, 2)


def make_symbols(rng, sigma, amplitude, bpsk):
    symbols, phases = [], []
    for _ in range(2):
        row, row_phase = [], []
        for _ in range(LANES):
            phase = int(rng.integers(0, 1024))
            angle = 2 * np.pi * phase / 1024
            if bpsk:
                point = amplitude * np.sqrt(2) * rng.choice([1, -1])
            else:
                point = amplitude * (rng.choice([1, -1]) + 1j * rng.choice([1, -1]))
            noisy = point + sigma * (rng.standard_normal() + 1j * rng.standard_normal())
            z = noisy * np.exp(1j * angle)
            re = int(np.clip(np.round(z.real), -512, 511))
            im = int(np.clip(np.round(z.imag), -512, 511))
            row.append((re, im))
            row_phase.append(phase)
        symbols.append(row)
        phases.append(row_phase)
    return symbols, phases


@cocotb.test()
async def noise_variance(dut):
    """Noise variance and LLR scale per polarization, bit-exact, and close to the true variance."""
    watchdog(dut, 60000)
    await reset(dut)
    cases = [(8.0, 180, False), (20.0, 180, False), (40.0, 150, False), (60.0, 200, False),
             (58.0, 180, False), (25.0, 180, True)]
    await run_noise(dut, np.random.default_rng(4), cases)


@cocotb.test()
async def noise_at_lower_rates(dut):
    """The same estimates with a block every second and every fourth cycle, in QPSK and BPSK."""
    watchdog(dut, 120000)
    await reset(dut)
    cases = [(20.0, 180, False), (40.0, 150, False), (14.0, 127, True), (30.0, 127, True)]
    await run_noise(dut, np.random.default_rng(7), cases, cadence=2)
    await run_noise(dut, np.random.default_rng(8), cases, cadence=4)


async def run_noise(dut, rng, cases, cadence=None):
    """Windows of synthetic symbols, one per case, checked against the model and the true values.

    Without a cadence about 10% of the cycles are bubbles; with one, a block comes exactly every
    cadence cycles, as the rate adapter delivers them at 15.36 and 7.68 GBd."""
    models = [NoiseModel(MON_LANES, 8), NoiseModel(MON_LANES, 8)]
    cycle = 0
    for sigma, amplitude, bpsk in cases:
        dut.modulation.value = int(bpsk)
        await cycles(dut, 8)
        target = len(models[0].results) + 1
        while any(len(model.results) < target for model in models):
            symbols, phases = make_symbols(rng, sigma, amplitude, bpsk)
            flags = [[0] * LANES for _ in range(2)]
            skip = [len(model.results) >= target for model in models]
            for pol in range(2):
                if not skip[pol] and rng.random() < 0.05:
                    skip[pol] = True
                if skip[pol]:
                    flags[pol][int(rng.integers(0, MON_LANES))] = 1 << int(rng.choice(
                        [FLAG_SAT, FLAG_LOW_POWER, FLAG_ERASED, FLAG_BURST]))
            # A flag outside the sampled lanes changes nothing
            flags[0][MON_LANES] |= int(rng.random() < 0.1) << FLAG_ERASED
            valid = rng.random() > 0.1 if cadence is None else cycle % cadence == 0
            cycle += 1
            data, phase_word, flag_word = pack_block(symbols, phases, flags)
            await FallingEdge(dut.clk)
            dut.frame_valid.value = int(valid)
            dut.frame_data.value = data
            dut.frame_phase.value = phase_word
            dut.frame_flags.value = flag_word
            if valid:
                for pol in range(2):
                    if not skip[pol]:
                        models[pol].block(symbols[pol][:MON_LANES], phases[pol][:MON_LANES], bpsk)
        await FallingEdge(dut.clk)
        dut.frame_valid.value = 0
        # Cycles after the last block at which each output of each polarization first changes
        changed = {}
        previous = (int(dut.noise_var.value), int(dut.llr_scale.value))
        for wait in range(1, 25):
            await FallingEdge(dut.clk)
            now = (int(dut.noise_var.value), int(dut.llr_scale.value))
            for pol in range(2):
                for name, before, after, width in (("noise", previous[0], now[0], 16),
                                                   ("scale", previous[1], now[1], 8)):
                    mask = (1 << width) - 1
                    if (before >> (width * pol)) & mask != (after >> (width * pol)) & mask:
                        changed.setdefault((name, pol), wait)
            previous = now
        for pol in range(2):
            if ("noise", pol) in changed and ("scale", pol) in changed:
                assert changed[("scale", pol)] - changed[("noise", pol)] == SCALE_AFTER_NOISE, (
                    f"pol {pol} llr_scale changed {changed[('scale', pol)]} cycles after the last block,"
                    f" noise_var {changed[('noise', pol)]}")
        noise = int(dut.noise_var.value)
        scale = int(dut.llr_scale.value)
        for pol in range(2):
            want_noise, want_scale = models[pol].results[-1]
            got_noise = (noise >> (16 * pol)) & 0xFFFF
            got_scale = (scale >> (8 * pol)) & 0xFF
            dut._log.info(f"sigma {sigma} pol {pol}: noise_var {got_noise} (true {sigma ** 2 * 127 ** 2 / 128 ** 2:.0f}),"
                          f" llr_scale {got_scale}")
            assert got_noise == want_noise, f"pol {pol} noise_var {got_noise}, model {want_noise}"
            assert got_scale == want_scale, f"pol {pol} llr_scale {got_scale}, model {want_scale}"
            true_variance = sigma ** 2 * (127 / 128) ** 2
            if sigma <= 40:
                assert abs(got_noise - true_variance) <= 0.12 * true_variance + 2, (
                    f"estimate {got_noise} far from the true variance {true_variance:.1f}")
            status = STATUS.unpack(int(dut.status.value))
            assert status["noise_var"][pol] == got_noise
            assert status["signal_amplitude"][pol] == models[pol].amplitudes[-1], (
                f"pol {pol} signal_amplitude {status['signal_amplitude'][pol]},"
                f" model {models[pol].amplitudes[-1]}")
            # Mean folded amplitude with 6 fraction bits, near the true one at low noise. A BPSK
            # symbol carries its whole amplitude, sqrt(2) times a QPSK component, on one axis.
            component = amplitude * (np.sqrt(2) if bpsk else 1) * 127 / 128
            if sigma / component <= 0.12:
                true_amplitude = component * 64
                assert abs(status["signal_amplitude"][pol] - true_amplitude) <= 0.02 * true_amplitude
            # The scale is 2^9 times mean amplitude over noise variance, within its rounding
            ideal = min(512 * component / true_variance, 255)
            if sigma <= 40:
                assert abs(got_scale - ideal) <= 0.15 * ideal + 1, f"llr_scale {got_scale}, ideal {ideal:.1f}"


@cocotb.test()
async def events_counters_status(dut):
    """Event merge, counters, status snapshot and the window answer, against the document."""
    watchdog(dut, 20000)
    await reset(dut)
    # Reset values hold until a window completes; the window opens after the clear sweep
    await cycles(dut, 20)
    assert int(dut.llr_scale.value) == 32 | 32 << 8, "LLR scale before the first window"
    assert int(dut.noise_var.value) == 0
    await cycles(dut, SWEEP_CYCLES)
    dut.window_addr.value = UNMAPPED_WORD
    rng = random.Random(9)
    pilot_errors = [0, 0]
    pilots = [0, 0]
    slips = frames = 0
    previous = None
    for cycle in range(600):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if previous is not None:
            sup, slip, clip = previous["events"]
            want = sup | (slip << 4) | (clip << 8)
            assert int(dut.event_pulse.value) == want, f"cycle {cycle}: events {int(dut.event_pulse.value):#x}"
            assert int(dut.window_err.value) == previous["window_req"]
            assert int(dut.window_ack.value) == 0 and int(dut.window_rdata.value) == 0
            status = STATUS.unpack(int(dut.status.value))
            for key in ("link_state", "power", "agc_gain", "freq_offset", "quadrant_x", "pol_swap",
                        "clip_count", "fade", "frame_locked"):
                assert status[key] == previous["status"][key], f"status {key}"
            assert status["pilot_errors"] == previous["counts"][0]
            assert status["pilot_count"] == previous["counts"][3]
            assert status["slip_count"] == previous["counts"][1]
            assert status["frame_count"] == previous["counts"][2]
            assert int(dut.datapath_ready.value) == 1
        await FallingEdge(dut.clk)
        values = {
            "link_state": rng.randrange(11), "power": rng.getrandbits(9), "agc_gain": rng.getrandbits(16),
            "freq_offset": rng.getrandbits(24), "quadrant_x": rng.getrandbits(2),
            "pol_swap": rng.getrandbits(1), "clip_count": [rng.getrandbits(16) for _ in range(4)],
            "fade": rng.getrandbits(1), "frame_locked": rng.getrandbits(1),
        }
        sup = rng.getrandbits(11) if rng.random() < 0.3 else 0
        slip = int(rng.random() < 0.2)
        clip = int(rng.random() < 0.2)
        pilot_count = [rng.randrange(4) for _ in range(2)]
        pilot_error_count = [rng.randrange(count + 1) for count in pilot_count]
        pilot_event = sum(int(count > 0) << pol for pol, count in enumerate(pilot_count))
        pilot_error = sum(int(count > 0) << pol for pol, count in enumerate(pilot_error_count))
        frame_start = rng.random() < 0.1
        window_req = int(rng.random() < 0.1)
        dut.link_state.value = values["link_state"]
        dut.power.value = values["power"]
        dut.agc_gain.value = values["agc_gain"]
        dut.freq_offset.value = values["freq_offset"]
        dut.quadrant_x.value = values["quadrant_x"]
        dut.pol_swap.value = values["pol_swap"]
        dut.clip_count.value = sum(v << (16 * i) for i, v in enumerate(values["clip_count"]))
        dut.fade.value = values["fade"]
        dut.frame_locked.value = values["frame_locked"]
        dut.sup_event.value = sup
        dut.slip_event.value = slip
        dut.clip_event.value = clip
        dut.pilot_event.value = pilot_event
        dut.pilot_error.value = pilot_error
        dut.pilot_count.value = pilot_count[0] | pilot_count[1] << 2
        dut.pilot_error_count.value = pilot_error_count[0] | pilot_error_count[1] << 2
        dut.window_req.value = window_req
        flags = [[0] * LANES for _ in range(2)]
        if frame_start:
            flags[0][rng.randrange(LANES)] = 1 << FLAG_FIRST
        dut.frame_flags.value = pack_block([[(0, 0)] * LANES] * 2, [[0] * LANES] * 2, flags)[2]
        dut.frame_valid.value = 1
        for pol in range(2):
            pilot_errors[pol] = (pilot_errors[pol] + pilot_error_count[pol]) & 0xFFFF
            pilots[pol] = (pilots[pol] + pilot_count[pol]) & 0xFFFF
        slips = (slips + slip) & 0xFFFF
        frames = (frames + int(frame_start)) & 0xFFFF
        # Counters are one cycle behind their inputs in the status snapshot, so checked next time
        previous = {"events": (sup, slip, clip), "window_req": window_req, "status": values,
                    "counts": (list(pilot_errors), slips, frames, list(pilots))}
        await FallingEdge(dut.clk)
        dut.window_req.value = 0
        dut.sup_event.value = 0
        dut.slip_event.value = 0
        dut.clip_event.value = 0
        dut.pilot_event.value = 0
        dut.pilot_error.value = 0
        dut.pilot_count.value = 0
        dut.pilot_error_count.value = 0
        dut.frame_valid.value = 0
        await cycles(dut, 1)
        previous["events"] = (0, 0, 0)
        previous["window_req"] = 0

    # Datapath reset alone: counters cleared, ready low in reset and through the clear sweep
    dut.rst_n.value = 0
    await cycles(dut, 3)
    await ReadOnly()
    assert int(dut.datapath_ready.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.datapath_ready.value) == 0, "ready in the first cycle after rst_n"
    for cycle in range(SWEEP_CYCLES - 1):
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.datapath_ready.value) == 0, f"ready in cycle {cycle + 2} of the sweep"
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.datapath_ready.value) == 1, "ready not set after the sweep"
    status = STATUS.unpack(int(dut.status.value))
    assert status["slip_count"] == 0 and status["frame_count"] == 0 and status["pilot_errors"] == [0, 0]
    assert status["pilot_count"] == [0, 0] and status["signal_amplitude"] == [0, 0]
    await cycles(dut, 20)
    assert int(dut.llr_scale.value) == 32 | 32 << 8 and int(dut.noise_var.value) == 0


class Bench:
    """Cycle-by-cycle driver: inputs set on a falling edge belong to the cycle that the next rising
    edge ends, and cycle 0 is the first cycle after rst_n is released."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.requested = False
        self.answered = False

    async def release(self, low_cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await cycles(self.dut, low_cycles)
        self.dut.rst_n.value = 1
        self.cycle = 0

    async def step(self):
        """End the current cycle; returns the window answer to a request of the cycle just ended."""
        requested, self.requested = self.requested, False
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        for name in ("window_req", "window_write", "hist_clear", "jones_capture", "frame_valid"):
            getattr(self.dut, name).value = 0
        # Like the register block, end every answered access with pready in the cycle after its answer
        self.dut.window_done.value = int(self.answered)
        self.answered = False
        if requested:
            ack, err = int(self.dut.window_ack.value), int(self.dut.window_err.value)
            assert ack + err == 1, f"cycle {self.cycle}: window answer ack {ack} err {err}"
            self.answered = bool(ack)
            return ack, int(self.dut.window_rdata.value)
        return None

    def request(self, address, write=False, data=0):
        self.requested = True
        self.dut.window_req.value = 1
        self.dut.window_write.value = int(write)
        self.dut.window_addr.value = address
        self.dut.window_wdata.value = data

    async def access(self, address, write=False, data=0):
        self.request(address, write, data)
        return await self.step()

    def status(self):
        return STATUS.unpack(int(self.dut.status.value))


def pack_taps(taps):
    word = 0
    for index, value in enumerate(taps):
        word |= (value & 0xFFF) << (12 * index)
    return word


@cocotb.test()
async def jones_snapshot(dut):
    """A capture takes all four center taps of its own cycle, also while they change every cycle."""
    watchdog(dut, 20000)
    await reset(dut)
    bench = Bench(dut)
    rng = random.Random(21)
    taps = [0] * 8
    expected, count = [0] * 8, 0
    status = bench.status()
    assert (status["jones_valid"], status["jones_count"], status["jones"]) == (0, 0, [0] * 8)
    for cycle in range(600):
        # Taps change together in most cycles, so most captures meet an update
        if rng.random() < 0.7:
            taps = [rng.getrandbits(12) for _ in range(8)]
        dut.eq_center_tap.value = pack_taps(taps)
        capture = rng.random() < 0.15
        dut.jones_capture.value = int(capture)
        if capture:
            expected, count = list(taps), (count + 1) & 0xFF
        await bench.step()
        status = bench.status()
        assert status["jones"] == expected, f"cycle {cycle}: snapshot {status['jones']} against {expected}"
        assert status["jones_count"] == count and status["jones_valid"] == int(count > 0 or cycle > 600)

    # A capture while rst_n is low does nothing, and rst_n clears the snapshot
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.jones_capture.value = 1
    await cycles(dut, 2)
    dut.jones_capture.value = 0
    dut.rst_n.value = 1
    await cycles(dut, 1)
    status = bench.status()
    assert (status["jones_valid"], status["jones_count"], status["jones"]) == (0, 0, [0] * 8)

    # A capture in the first cycle after rst_n
    dut.rst_n.value = 0
    await cycles(dut, 2)
    dut.rst_n.value = 1
    dut.jones_capture.value = 1
    await cycles(dut, 1)
    dut.jones_capture.value = 0
    status = bench.status()
    assert status["jones"] == taps and status["jones_valid"] == 1 and status["jones_count"] == 1


@cocotb.test()
async def snr_and_pilot_ber(dut):
    """SNR readout against its model and the true SNR, pilot errors per window against the model."""
    watchdog(dut, 60000)
    await reset(dut)
    rng = np.random.default_rng(12)
    models = [NoiseModel(MON_LANES, 8), NoiseModel(MON_LANES, 8)]
    for sigma, amplitude in ((0.0, 150), (6.0, 180), (20.0, 180), (45.0, 160)):
        target = len(models[0].results) + 1
        while any(len(model.results) < target for model in models):
            if sigma == 0:
                symbols = [[(amplitude, amplitude)] * LANES for _ in range(2)]
                phases = [[0] * LANES for _ in range(2)]
            else:
                symbols, phases = make_symbols(rng, sigma, amplitude, False)
            data, phase_word, flag_word = pack_block(symbols, phases, [[0] * LANES] * 2)
            await FallingEdge(dut.clk)
            dut.frame_valid.value = 1
            dut.frame_data.value = data
            dut.frame_phase.value = phase_word
            dut.frame_flags.value = flag_word
            for pol in range(2):
                if len(models[pol].results) < target:
                    models[pol].block(symbols[pol][:MON_LANES], phases[pol][:MON_LANES])
        await FallingEdge(dut.clk)
        dut.frame_valid.value = 0
        await cycles(dut, 30)
        status = STATUS.unpack(int(dut.status.value))
        for pol in range(2):
            amplitude_word = models[pol].amplitudes[-1]
            noise = models[pol].results[-1][0]
            want = snr_readout(amplitude_word, noise)
            got = status["snr"][pol]
            dut._log.info(f"sigma {sigma} pol {pol}: SNR word {signed16(got)} ({signed16(got) / 16:.2f} dB)")
            assert got == want, f"pol {pol} SNR {got:#x}, model {want:#x}"
            if sigma == 0:
                assert got == 0x7FFF, "SNR without noise"
            else:
                estimate = 10 * np.log10((amplitude_word / 64) ** 2 / noise)
                assert -0.22 <= signed16(got) / 16 - estimate <= 0.15, "SNR word far from its inputs"
                if sigma <= 20:
                    true_snr = 10 * np.log10(amplitude ** 2 / sigma ** 2)
                    assert abs(signed16(got) / 16 - true_snr) < 0.6, f"SNR far from the true {true_snr:.2f} dB"

    # Pilot errors per window, against a count kept from the document's rule
    pilot_rng = random.Random(5)
    windows = [PilotWindow(), PilotWindow()]
    history = []
    for cycle in range(9000):
        await FallingEdge(dut.clk)
        counts = [pilot_rng.randrange(4) for _ in range(2)]
        errors = [pilot_rng.randrange(count + 1) if pilot_rng.random() < 0.1 else 0 for count in counts]
        dut.pilot_count.value = counts[0] | counts[1] << 2
        dut.pilot_error_count.value = errors[0] | errors[1] << 2
        for pol in range(2):
            windows[pol].block(counts[pol], errors[pol])
        history.append([window.value for window in windows])
        # The readout is two cycles behind the counts
        if len(history) > 2:
            status = STATUS.unpack(int(dut.status.value))
            assert status["pilot_ber"] == history[-3], f"cycle {cycle}: {status['pilot_ber']} against {history[-3]}"
    assert all(window.value > 0 for window in windows), "no window completed"
    dut.pilot_count.value = 0
    dut.pilot_error_count.value = 0


def histogram_block(rng, bench, previous):
    """A block whose lane 0 repeats the previous symbol half of the time, for back-to-back updates."""
    if previous is not None and rng.random() < 0.5:
        symbol, phase = previous
    else:
        symbol = (rng.choice([-300, -180, -20, 0, 20, 180, 300]) + rng.randrange(-8, 8),
                  rng.choice([-300, -180, -20, 0, 20, 180, 300]) + rng.randrange(-8, 8))
        phase = rng.randrange(1024)
    return symbol, phase


@cocotb.test()
async def histogram_counts(dut):
    """Bins against the model with back-to-back updates of one bin, reads during updates and
    during the clear sweep, and the sweep after rst_n."""
    watchdog(dut, 80000)
    await reset(dut)
    bench = Bench(dut)
    await bench.release()
    rng = random.Random(33)
    model = HistogramModel()
    presented = {}
    sweep_until = SWEEP_CYCLES - 1
    pol = 0
    previous = None
    deferred = None

    def settle(cycle, update, held):
        """Count the update of this cycle, or defer it past a read, or take the deferred one."""
        nonlocal deferred
        taken = None
        if update is not None and held:
            later = update if cycle > sweep_until else None
        else:
            later = None
            taken = update if update is not None else (None if held else deferred)
        deferred = later
        if taken is not None and cycle > sweep_until:
            model.update(*taken)

    async def run(count, read_rate, clear_at=None, checks=None):
        nonlocal sweep_until, previous
        for _ in range(count):
            cycle = bench.cycle
            # Lane 0 of the selected polarization; the other polarization carries other symbols
            symbol, phase = histogram_block(rng, bench, previous)
            previous = (symbol, phase)
            valid = rng.random() < 0.9
            flags = [[0] * LANES for _ in range(2)]
            skipped = rng.random() < 0.05
            if skipped:
                flags[pol][rng.randrange(MON_LANES)] = 1 << rng.choice([FLAG_SAT, FLAG_LOW_POWER, FLAG_ERASED, FLAG_BURST])
            symbols = [[(rng.randrange(-200, 200), rng.randrange(-200, 200))] * LANES for _ in range(2)]
            phases = [[rng.randrange(1024)] * LANES for _ in range(2)]
            symbols[pol][0], phases[pol][0] = symbol, phase
            data, phase_word, flag_word = pack_block(symbols, phases, flags)
            dut.frame_valid.value = int(valid)
            dut.frame_data.value = data
            dut.frame_phase.value = phase_word
            dut.frame_flags.value = flag_word
            if valid and not skipped:
                presented[cycle + HIST_LATENCY] = bins(symbol[0], symbol[1], phase, False)

            # A histogram read defers the update of its own cycle to the next free cycle
            expect = None
            held = False
            update = presented.pop(cycle, None)
            if clear_at == cycle:
                dut.hist_clear.value = 1
            elif rng.random() < read_rate:
                kind = rng.random()
                if kind < 0.4 and update is not None:
                    address = CONST_BASE + update[0]
                elif kind < 0.6 and update is not None:
                    address = CORR_BASE + update[1]
                elif kind < 0.7:
                    address = HIST_SAMPLES
                elif kind < 0.85:
                    address = CONST_BASE + rng.randrange(1024)
                else:
                    address = CLIP_STATUS
                bench.request(address)
                in_sweep = cycle <= sweep_until
                if address == CLIP_STATUS:
                    expect = (1, 0)
                elif in_sweep:
                    expect = (0, 0)
                elif address == HIST_SAMPLES:
                    expect = (1, model.samples)
                elif address >= CORR_BASE:
                    expect = (1, model.correlation[address - CORR_BASE])
                else:
                    expect = (1, model.constellation[address - CONST_BASE])
                held = address != CLIP_STATUS
            settle(cycle, update, held)
            if clear_at == cycle:
                model.clear()
                sweep_until = cycle + SWEEP_CYCLES
            answer = await bench.step()
            if expect is not None:
                assert answer == expect, f"cycle {cycle}: read {address:#x} answered {answer}, expected {expect}"
            if checks is not None:
                checks(cycle)

    # Traffic during and after the sweep that follows rst_n
    await run(SWEEP_CYCLES + 3000, 0.08)
    assert model.samples > 2000

    async def drain():
        for _ in range(HIST_LATENCY + 2):
            settle(bench.cycle, presented.pop(bench.cycle, None), False)
            await bench.step()

    # Every bin after the traffic has drained
    await drain()
    for bin_index in range(1024):
        assert await bench.access(CONST_BASE + bin_index) == (1, model.constellation[bin_index]), f"bin {bin_index}"
    for bin_index in range(CORR_BINS):
        assert await bench.access(CORR_BASE + bin_index) == (1, model.correlation[bin_index]), f"corr {bin_index}"
    assert await bench.access(HIST_SAMPLES) == (1, model.samples)
    assert await bench.access(UNMAPPED_WORD) == (0, 0)
    assert await bench.access(CONST_BASE + 5, write=True, data=1) == (0, 0), "histogram write accepted"

    # Clear on request with the other polarization selected, reads during the sweep and right after
    pol = 1
    dut.hist_pol.value = 1
    await run(2500, 0.1, clear_at=bench.cycle + 200)
    await drain()
    for bin_index in range(1024):
        assert await bench.access(CONST_BASE + bin_index) == (1, model.constellation[bin_index]), f"bin {bin_index}"
    assert await bench.access(HIST_SAMPLES) == (1, model.samples)

    # A read in the first cycle after the requested sweep, with no traffic
    dut.hist_clear.value = 1
    await bench.step()
    model.clear()
    for _ in range(SWEEP_CYCLES - 1):
        await bench.step()
    assert await bench.access(CONST_BASE) == (0, 0), "read in the last cycle of the sweep"
    assert await bench.access(CONST_BASE) == (1, 0), "read in the first cycle after the sweep"

    # rst_n in mid-traffic: the sweep runs again and every bin reads zero after it
    await run(300, 0.05)
    await bench.release(3)
    sweep_until = SWEEP_CYCLES - 1
    presented.clear()
    deferred = None
    model.clear()
    assert await bench.access(CONST_BASE) == (0, 0), "histogram read in the first cycle after rst_n"
    while bench.cycle < SWEEP_CYCLES:
        await bench.step()
    for bin_index in range(1024):
        assert await bench.access(CONST_BASE + bin_index) == (1, 0), f"bin {bin_index} after rst_n"


@cocotb.test()
async def histogram_at_lower_rates(dut):
    """At the /2 and /4 cadences, reads polled every fourth cycle on the update cycle lose no sample."""
    watchdog(dut, 40000)
    await reset(dut)
    bench = Bench(dut)
    await bench.release()
    rng = random.Random(35)
    while bench.cycle < SWEEP_CYCLES:
        await bench.step()
    for cadence in (2, 4):
        dut.hist_clear.value = 1
        await bench.step()
        for _ in range(SWEEP_CYCLES):
            await bench.step()
        model = HistogramModel()
        presented = {}
        sent = 0
        start = bench.cycle
        for _ in range(2000):
            cycle = bench.cycle
            if (cycle - start) % cadence == 0:
                symbol = (rng.randrange(-300, 300), rng.randrange(-300, 300))
                phase = rng.randrange(1024)
                symbols = [[symbol] * LANES for _ in range(2)]
                phases = [[phase] * LANES for _ in range(2)]
                data, phase_word, flag_word = pack_block(symbols, phases, [[0] * LANES for _ in range(2)])
                dut.frame_valid.value = 1
                dut.frame_data.value = data
                dut.frame_phase.value = phase_word
                dut.frame_flags.value = flag_word
                presented[cycle + HIST_LATENCY] = bins(symbol[0], symbol[1], phase, False)
                sent += 1
            # Every read lands on an update cycle, so each update is deferred by one cycle
            expect = None
            update = presented.pop(cycle, None)
            if (cycle - start - HIST_LATENCY) % 4 == 0 and update is not None:
                address = CONST_BASE + update[0]
                bench.request(address)
                expect = (1, model.constellation[update[0]])
                model.update(*update)
            elif update is not None:
                model.update(*update)
            answer = await bench.step()
            if expect is not None:
                assert answer == expect, f"cadence {cadence}, cycle {cycle}: bin read {answer}, expected {expect}"
        for _ in range(HIST_LATENCY + 2):
            update = presented.pop(bench.cycle, None)
            if update is not None:
                model.update(*update)
            await bench.step()
        assert await bench.access(HIST_SAMPLES) == (1, sent), f"cadence {cadence}: samples lost to reads"
        for bin_index in range(1024):
            assert await bench.access(CONST_BASE + bin_index) == (1, model.constellation[bin_index]), (
                f"cadence {cadence}, bin {bin_index}")
        for bin_index in range(CORR_BINS):
            assert await bench.access(CORR_BASE + bin_index) == (1, model.correlation[bin_index]), (
                f"cadence {cadence}, correlation bin {bin_index}")


class BinAiming:
    """Symbols at phase 0 aimed at chosen bins, through the model's own rotation and bin rule."""

    def __init__(self):
        # At phase 0 the rotation is separable, x from re and y from im
        values = range(-512, 512)
        x = np.array([rotate_back(re, 0, 0)[0] for re in values])
        y = np.array([rotate_back(0, im, 0)[1] for im in values])
        column = np.clip(x >> 4, -16, 15) + 16
        row = np.clip(y >> 4, -16, 15) + 16
        self.constellation = row[:, None] * 32 + column[None, :]
        self.correlation = np.minimum((np.abs(y)[:, None] + np.abs(x)[None, :]) >> 2, CORR_BINS - 1)

    def symbol(self, constellation=None, correlation=None):
        mask = np.ones(self.constellation.shape, dtype=bool)
        if constellation is not None:
            mask &= self.constellation == constellation
        if correlation is not None:
            mask &= self.correlation == correlation
        hits = np.argwhere(mask)
        if len(hits) == 0:
            return None
        im, re = (int(value) - 512 for value in hits[len(hits) // 2])
        got = bins(re, im, 0, False)
        assert constellation is None or got[0] == constellation, f"aimed at {constellation}, model gives {got}"
        assert correlation is None or got[1] == correlation, f"aimed at {correlation}, model gives {got}"
        return re, im

    def reachable(self, constellation):
        return set(int(value) for value in np.unique(self.correlation[self.constellation == constellation]))

    def constellation_word(self, word):
        """Samples in bins 2j and 2j + 1, whose correlation bins share a word too where one exists."""
        low, high = self.reachable(2 * word), self.reachable(2 * word + 1)
        for even in range(0, CORR_BINS, 2):
            for first, second in ((even, even + 1), (even + 1, even)):
                if first in low and second in high:
                    return self.symbol(2 * word, first), self.symbol(2 * word + 1, second)
        return self.symbol(2 * word), self.symbol(2 * word + 1)

    def correlation_word(self, word):
        return self.symbol(correlation=2 * word), self.symbol(correlation=2 * word + 1)


@cocotb.test()
async def histogram_word_pairs(dut):
    """Back-to-back samples in the two bins of one RAM word, at both ends of both histograms, with
    and without window reads of those bins meeting the updates."""
    watchdog(dut, 20000)
    await reset(dut)
    bench = Bench(dut)
    await bench.release()
    while bench.cycle < SWEEP_CYCLES:
        await bench.step()
    aiming = BinAiming()

    # Words under test
    top_correlation = max(word for word in range(CORR_BINS // 2)
                          if None not in aiming.correlation_word(word))
    qpsk_point = bins(181, 181, 0, False)[0] // 2
    pairs = [("constellation", CONST_BASE, aiming.constellation_word(0)),
             ("constellation", CONST_BASE, aiming.constellation_word(qpsk_point)),
             ("constellation", CONST_BASE, aiming.constellation_word(1023 // 2)),
             ("correlation", CORR_BASE, aiming.correlation_word(0)),
             ("correlation", CORR_BASE, aiming.correlation_word(top_correlation))]
    assert all(None not in symbols for _, _, symbols in pairs), "a bin of a pair cannot be reached"
    # The top correlation bin needs |x| + |y| of 1020, beyond the rotation's reach
    assert aiming.symbol(correlation=CORR_BINS - 1) is None
    top_single = aiming.symbol(correlation=2 * top_correlation + 2)
    assert top_single is not None

    # Runs of samples on one word, and reads placed by offset from the first sample of a run
    def episodes(low, high, base, low_bin):
        patterns = [[low, high], [high, low], [low, high, low], [high, low, high], [low, low], [high, high]]
        if low == high:
            patterns = [[low, low], [low, low, low]]
        for samples in patterns:
            last = len(samples) - 1
            # A read on the first sample of a run drops that sample, because a sample follows it
            reads = [[], [(last + 1, 0)], [(last + 1, 1)], [(last, 0), (last + 2, 1)],
                     [(last, 1), (last + 2, 0)], [(0, 0), (last + 1, 1)]]
            for placed in reads:
                yield samples, [(offset, base + low_bin + which) for offset, which in placed]

    plan = []
    for name, base, (low, high) in pairs:
        low_bin = bins(*low, 0, False)[0 if base == CONST_BASE else 1] & ~1
        dut._log.info(f"{name} bins {low_bin}, {low_bin + 1}: symbols {low}, {high}")
        plan.extend(episodes(low, high, base, low_bin))
    plan.extend(episodes(top_single, top_single, CORR_BASE, 2 * top_correlation + 2))
    dut._log.info(f"{len(plan)} runs, {sum(len(samples) for samples, _ in plan)} samples,"
                  f" {sum(len(placed) for _, placed in plan)} reads")

    # Timeline in histogram cycles, runs four idle cycles apart
    arrivals, reads, runs = {}, {}, {}
    cycle = bench.cycle + HIST_LATENCY + 2
    first = cycle
    for samples, placed in plan:
        for offset, symbol in enumerate(samples):
            arrivals[cycle + offset] = symbol
        for offset, address in placed:
            reads[cycle + offset] = address
            runs[cycle + offset] = (f"samples in bins {[bins(*symbol, 0, False) for symbol in samples]}"
                                    f" from cycle {cycle - first}, reads {placed} by offset")
        cycle += max([len(samples)] + [offset + 1 for offset, _ in placed]) + 4
    last = cycle

    # Counts from the stimulus: a read defers its cycle's sample by one cycle, and a sample or
    # read in that next cycle drops it
    constellation, correlation = [0] * 1024, [0] * CORR_BINS
    taken = 0
    expected = {}
    deferred = None
    for cycle in range(first, last):
        symbol = arrivals.get(cycle)
        address = reads.get(cycle)
        if address is not None:
            expected[cycle] = (constellation[address - CONST_BASE] if address < CORR_BASE
                               else correlation[address - CORR_BASE])
        take = deferred if symbol is None and address is None else None
        deferred = None
        if symbol is not None:
            if address is None:
                take = symbol
            else:
                deferred = symbol
        if take is not None:
            constellation_bin, correlation_bin = bins(*take, 0, False)
            constellation[constellation_bin] += 1
            correlation[correlation_bin] += 1
            taken += 1

    # Drive the samples HIST_LATENCY cycles ahead and check every read
    while bench.cycle < last + 2:
        cycle = bench.cycle
        symbol = arrivals.get(cycle + HIST_LATENCY)
        if symbol is not None:
            data, phase_word, flag_word = pack_block([[symbol] * LANES] * 2, [[0] * LANES] * 2,
                                                     [[0] * LANES] * 2)
            dut.frame_valid.value = 1
            dut.frame_data.value = data
            dut.frame_phase.value = phase_word
            dut.frame_flags.value = flag_word
        if cycle in reads:
            bench.request(reads[cycle])
        answer = await bench.step()
        if cycle in reads:
            assert answer == (1, expected[cycle]), (
                f"cycle {cycle - first}: read {reads[cycle]:#x} answered {answer}, expected {(1, expected[cycle])},"
                f" {runs[cycle]}")

    # Every bin afterwards
    for bin_index in range(1024):
        assert await bench.access(CONST_BASE + bin_index) == (1, constellation[bin_index]), f"bin {bin_index}"
    for bin_index in range(CORR_BINS):
        assert await bench.access(CORR_BASE + bin_index) == (1, correlation[bin_index]), f"corr {bin_index}"
    assert await bench.access(HIST_SAMPLES) == (1, taken)


@cocotb.test()
async def clip_and_fade_logs(dut):
    """Entries in order with their times, overflow with its interrupt, and reads of empty logs."""
    watchdog(dut, 60000)
    await reset(dut)
    bench = Bench(dut)
    await bench.release()
    rng = random.Random(44)
    logs = {"clip": LogModel(), "fade": LogModel()}
    words = {"clip": (CLIP_STATUS, CLIP_TIME, CLIP_LENGTH), "fade": (FADE_STATUS, FADE_TIME, FADE_LENGTH)}
    levels = {"clip": 0, "fade": 0}
    drops = []

    # A length read takes its entry when the access ends with pready, two cycles after the request.
    # The register block has one access in flight, so no request goes out before that.
    pops = {}

    async def run(count, change_rate, read_rate):
        for _ in range(count):
            cycle = bench.cycle
            for name in logs:
                if rng.random() < change_rate[name]:
                    levels[name] ^= 1
            dut.clip_event.value = levels["clip"]
            dut.fade.value = levels["fade"]
            # A read sees the log as it stood at the start of the cycle, and a pop makes no room
            # for an entry of the same cycle
            expect = None
            if rng.random() < read_rate and all(done < cycle for done in pops):
                name = rng.choice(list(logs))
                status_word, time_word, length_word = words[name]
                address = rng.choice([time_word, length_word, length_word, status_word])
                bench.request(address)
                entries = logs[name].entries
                if address == status_word:
                    expect = (1, len(entries) | int(logs[name].overflow) << 8)
                elif not entries:
                    expect = (0, 0)
                elif address == time_word:
                    expect = (1, entries[0][0])
                else:
                    expect = (1, entries[0][1])
                    pops[cycle + 2] = name
            dropped = any([logs[name].cycle(levels[name], cycle) for name in logs])
            drops.append(dropped)
            if cycle in pops:
                logs[pops.pop(cycle)].entries.pop(0)
            answer = await bench.step()
            if expect is not None:
                assert answer == expect, f"cycle {cycle}: read answered {answer}, expected {expect}"
            # A drop is seen on the interrupt cause one cycle later
            assert (int(dut.event_pulse.value) >> IRQ_LOG_OVERFLOW & 1) == int(drops[-1])

    # Bursts and fades with reads that keep the logs short
    await run(4000, {"clip": 0.1, "fade": 0.02}, 0.3)
    assert not logs["clip"].overflow and not logs["fade"].overflow

    # No reads: the clip log fills, drops the newest entries and sets its sticky bit
    await run(2000, {"clip": 0.2, "fade": 0.01}, 0.0)
    assert logs["clip"].overflow and sum(drops) > 0
    levels["clip"] = levels["fade"] = 0
    await run(1, {"clip": 0.0, "fade": 0.0}, 0.0)
    assert await bench.access(CLIP_STATUS) == (1, LOG_DEPTH | 1 << 8)

    # Overflow clear, and a clear that meets a drop keeps the bit
    assert await bench.access(CLIP_STATUS, write=True, data=1 << 8) == (1, 0)
    logs["clip"].overflow = False
    assert await bench.access(CLIP_STATUS) == (1, LOG_DEPTH)
    dut.clip_event.value = 1
    await bench.step()
    dut.clip_event.value = 0
    bench.request(CLIP_STATUS, write=True, data=1 << 8)
    await bench.step()
    assert await bench.access(CLIP_STATUS) == (1, LOG_DEPTH | 1 << 8), "clear beat a drop in its cycle"
    assert await bench.access(CLIP_TIME, write=True, data=0) == (0, 0), "entry word written"

    # Drain every entry in order, then the empty log answers entry reads with an error
    for name, (status_word, time_word, length_word) in words.items():
        for start, length in logs[name].entries:
            assert await bench.access(time_word) == (1, start)
            assert await bench.access(length_word) == (1, length)
            await bench.step()
            await bench.step()
        logs[name].entries.clear()
        assert await bench.access(length_word) == (0, 0)
        assert await bench.access(time_word) == (0, 0)
        assert (await bench.access(status_word))[1] & 0x7F == 0

    # rst_n empties the logs and clears the sticky bit; a status read in the first cycle after it
    dut.clip_event.value = 1
    await bench.step()
    await bench.release(2)
    dut.clip_event.value = 0
    assert await bench.access(CLIP_STATUS) == (1, 0)
    assert await bench.access(FADE_LENGTH) == (0, 0)
