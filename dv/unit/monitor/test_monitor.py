"""Monitor tests: noise variance and LLR scale against the model, counters, events and window."""

import os
import random
import sys

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "regs"))
from scv_testlib import STATUS, cycles, start_clock, watchdog  # noqa: E402
from noise_model import NoiseModel  # noqa: E402

LANES = 9
MON_LANES = 4
SYM_W = 10
PHASE_W = 10
FLAG_SAT, FLAG_LOW_POWER, FLAG_ERASED, FLAG_FIRST = 0, 1, 5, 6
SKIP_FLAGS = (1 << FLAG_SAT) | (1 << FLAG_LOW_POWER) | (1 << FLAG_ERASED)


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
            flag_word |= (flags[pol][lane] & 0xFF) << ((pol * LANES + lane) * 8)
    return data, phase_word, flag_word


async def reset(dut):
    for name in ("frame_valid", "frame_data", "frame_flags", "frame_phase", "modulation", "link_state",
                 "fade", "sup_event", "clip_count", "clip_event", "power", "agc_gain", "freq_offset",
                 "doppler_rate", "coarse_freq", "frame_locked", "slip_event", "pilot_event",
                 "pilot_error", "pilot_count", "pilot_error_count", "quadrant_x", "quadrant_y", "pol_swap", "window_req", "window_write",
                 "window_addr", "window_wdata"):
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
    rng = np.random.default_rng(4)
    models = [NoiseModel(MON_LANES, 8), NoiseModel(MON_LANES, 8)]
    cases = [(8.0, 180, False), (20.0, 180, False), (40.0, 150, False), (60.0, 200, False),
             (58.0, 180, False), (25.0, 180, True)]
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
                        [FLAG_SAT, FLAG_LOW_POWER, FLAG_ERASED]))
            # A flag outside the sampled lanes changes nothing
            flags[0][MON_LANES] |= int(rng.random() < 0.1) << FLAG_ERASED
            valid = rng.random() > 0.1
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
        await cycles(dut, 24)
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
            if not bpsk and sigma <= 40:
                assert abs(got_noise - true_variance) <= 0.12 * true_variance + 2, (
                    f"estimate {got_noise} far from the true variance {true_variance:.1f}")
            status = STATUS.unpack(int(dut.status.value))
            assert status["noise_var"][pol] == got_noise
            assert status["signal_amplitude"][pol] == models[pol].amplitudes[-1], (
                f"pol {pol} signal_amplitude {status['signal_amplitude'][pol]},"
                f" model {models[pol].amplitudes[-1]}")
            # Mean folded amplitude with 6 fraction bits, near the true one at low noise
            if not bpsk and sigma <= 20:
                true_amplitude = amplitude * 127 / 128 * 64
                assert abs(status["signal_amplitude"][pol] - true_amplitude) <= 0.02 * true_amplitude
            # The scale is 2^9 times mean amplitude over noise variance, within its rounding
            ideal = min(512 * amplitude * 127 / 128 / true_variance, 255)
            if not bpsk and sigma <= 40:
                assert abs(got_scale - ideal) <= 0.15 * ideal + 1, f"llr_scale {got_scale}, ideal {ideal:.1f}"


@cocotb.test()
async def events_counters_status(dut):
    """Event merge, counters, status snapshot and the window answer, against the document."""
    watchdog(dut, 20000)
    await reset(dut)
    # Reset values hold until a window completes
    await cycles(dut, 20)
    assert int(dut.llr_scale.value) == 32 | 32 << 8, "LLR scale before the first window"
    assert int(dut.noise_var.value) == 0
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

    # Datapath reset alone: counters cleared, ready low in reset and in the first cycle after it
    dut.rst_n.value = 0
    await cycles(dut, 3)
    await ReadOnly()
    assert int(dut.datapath_ready.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.datapath_ready.value) == 0, "ready in the first cycle after rst_n"
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.datapath_ready.value) == 1
    status = STATUS.unpack(int(dut.status.value))
    assert status["slip_count"] == 0 and status["frame_count"] == 0 and status["pilot_errors"] == [0, 0]
    assert status["pilot_count"] == [0, 0] and status["signal_amplitude"] == [0, 0]
    await cycles(dut, 20)
    assert int(dut.llr_scale.value) == 32 | 32 << 8 and int(dut.noise_var.value) == 0
