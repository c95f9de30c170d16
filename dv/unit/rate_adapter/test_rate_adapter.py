"""Unit tests of scv_rate_adapter at full rate against the cycle model."""

import math
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from rate_adapter_model import LANES, LATENCY, RateAdapterModel, block_power, log_power

SAMPLE_W = 10
MAX_CYCLES = int(os.environ.get("SCV_TIMEOUT_CYCLES", "20000"))


def pack(values, width):
    values = np.asarray(values, dtype=np.int64).ravel() & ((1 << width) - 1)
    bits = ((values[:, None] >> np.arange(width)) & 1).astype(np.uint8).ravel()
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def unpack(value, count, width, signed):
    raw = np.frombuffer(value.to_bytes((count * width + 7) // 8, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[: count * width].reshape(count, width)
    numbers = bits.astype(np.int64) @ (1 << np.arange(width, dtype=np.int64))
    if signed:
        numbers = np.where(numbers >= 1 << (width - 1), numbers - (1 << width), numbers)
    return numbers


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.par = int(dut.ADC_PAR.value)
        self.model = RateAdapterModel(self.par)
        self.cycles = 0
        self.checked = 0
        self.compare = False
        self.agc_target = 64
        self.agc_run = 1
        self.hold = 0
        self.cold_start = 0
        self.warm_start = 0
        self.snapshot = 0
        self.promote = 0
        self.rate = 0
        self.los_threshold = 64
        self.outputs = []
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        for name in ("hold", "cold_start", "agc_run", "warm_start", "snapshot", "promote", "rate"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))

    def read_outputs(self):
        dut = self.dut
        count = LANES * self.par
        return {
            "valid": int(dut.out_valid.value),
            "data": unpack(dut.out_data.value.to_unsigned(), count, SAMPLE_W, True).reshape(LANES, self.par),
            "sat": unpack(dut.out_sat.value.to_unsigned(), count, 1, False).reshape(LANES, self.par).astype(bool),
            "low_power": int(dut.out_low_power.value.to_unsigned()),
            "power_valid": int(dut.power_valid.value),
            "power": int(dut.power.value.to_unsigned()),
            "gain": int(dut.agc_gain.value.to_unsigned()),
            "settled": int(dut.agc_settled.value),
        }

    async def cycle(self, data=None, sat=None, valid=None, rst_n=1):
        self.cycles += 1
        assert self.cycles <= MAX_CYCLES, "cycle watchdog expired"
        await FallingEdge(self.dut.clk)
        valid = int(data is not None) if valid is None else int(valid)
        if data is None:
            data = np.zeros((LANES, self.par), dtype=np.int64)
        if sat is None:
            sat = np.zeros((LANES, self.par), dtype=bool)
        dut = self.dut
        dut.rst_n.value = rst_n
        dut.in_valid.value = valid
        dut.in_data.value = pack(data, SAMPLE_W)
        dut.in_sat.value = pack(sat, 1)
        dut.agc_target.value = self.agc_target
        dut.agc_run.value = self.agc_run
        dut.hold.value = self.hold
        dut.cold_start.value = self.cold_start
        dut.warm_start.value = self.warm_start
        dut.snapshot.value = self.snapshot
        dut.promote.value = self.promote
        dut.rate.value = self.rate
        dut.los_threshold.value = self.los_threshold

        # outputs are read once this cycle's inputs have settled
        await ReadOnly()
        got = self.read_outputs()
        expected = self.model.step(rst_n, valid, data, sat, self.agc_target, self.agc_run, self.hold,
                                   self.cold_start, self.los_threshold, self.warm_start, self.snapshot,
                                   self.promote, self.rate)
        if self.compare:
            self.check(got, expected)
        if not rst_n:
            self.compare = True
        got["threshold"] = self.los_threshold
        self.outputs.append(got)
        return got

    def check(self, got, expected):
        cycle = self.cycles
        for name in ("valid", "power_valid", "power", "gain", "settled"):
            assert got[name] == expected[name], f"cycle {cycle}: {name} {got[name]} expected {expected[name]}"
        flags = (1 << self.par) - 1 if expected["low_power"] else 0
        assert got["low_power"] == flags, f"cycle {cycle}: low_power {got['low_power']:x}"
        if expected["valid"]:
            mismatch = np.argwhere(got["data"] != expected["data"])
            assert mismatch.size == 0, (
                f"cycle {cycle}: {len(mismatch)} samples differ, first {mismatch[0]}: "
                f"{got['data'][tuple(mismatch[0])]} expected {expected['data'][tuple(mismatch[0])]}")
            assert np.array_equal(got["sat"], expected["sat"]), f"cycle {cycle}: sat flags differ"
            self.checked += 1

    async def reset(self, cycles=4, traffic=None):
        for _ in range(cycles):
            await self.cycle(traffic() if traffic else None, valid=1 if traffic else 0, rst_n=0)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle(None, valid=0)


def gaussian(rng, par, rms):
    data = np.rint(rng.normal(0.0, rms, size=(LANES, par)))
    sat = np.abs(data) >= 508
    return np.clip(data, -512, 511).astype(np.int64), sat


def output_rms(blocks):
    data = np.concatenate([o["data"].ravel() for o in blocks]).astype(float)
    return math.sqrt(np.mean(data ** 2))


@cocotb.test()
async def test_power_estimate(dut):
    """Power of random blocks against the model and against a floating-point log."""
    rng = np.random.default_rng(21)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    sent = []
    for index in range(300):
        kind = index % 10
        if kind == 0:
            data, sat = np.zeros((LANES, par), dtype=np.int64), np.zeros((LANES, par), dtype=bool)
        elif kind == 1:
            data, sat = gaussian(rng, par, 300.0)
            sat |= rng.random(sat.shape) < 0.2
        else:
            data, sat = gaussian(rng, par, 2 ** rng.uniform(-1.0, 8.5))
        valid = rng.random() < 0.8
        if valid:
            sent.append((data, sat))
        await bench.cycle(data, sat, valid=valid)
    await bench.idle(14)
    powers = [o["power"] for o in bench.outputs if o["power_valid"]]
    assert len(powers) == len(sent)
    for (data, sat), power in zip(sent, powers):
        squares = np.where(sat, 2.0 ** 18, data.astype(float) ** 2)
        mean_square = squares.mean()
        reference = 0.0 if mean_square < 1 else 16 * math.log2(mean_square)
        assert abs(power - reference) <= 1.0, f"power {power} against {reference:.2f}"
    assert bench.checked == len(sent)


@cocotb.test()
async def test_agc_step(dut):
    """Output RMS reaches the target after a step in input level, and settled follows."""
    rng = np.random.default_rng(22)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    settle_cycles = []
    for rms in (30.0, 120.0, 8.0):
        start = len(bench.outputs)
        for _ in range(300):
            await bench.cycle(*gaussian(rng, par, rms))
        blocks = [o for o in bench.outputs[start:] if o["valid"]]
        level = output_rms(blocks[-100:])
        error_db = 20 * math.log10(level / bench.agc_target)
        assert abs(error_db) < 0.6, f"input RMS {rms}: output RMS {level:.1f}, {error_db:.2f} dB off"
        assert bench.outputs[-1]["settled"], f"input RMS {rms}: not settled"
        settled_at = next(i for i in range(start + 20, len(bench.outputs)) if bench.outputs[i]["settled"])
        settle_cycles.append(settled_at - start)
        dut._log.info("input RMS %.0f: output RMS %.1f, settled %d cycles after the step",
                      rms, level, settled_at - start)
    assert max(settle_cycles) < 128, f"settling took {settle_cycles} cycles"


@cocotb.test()
async def test_agc_hold_and_cold_start(dut):
    """Gain holds on hold and without agc_run, and a cold start returns it to one."""
    rng = np.random.default_rng(23)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    for _ in range(200):
        await bench.cycle(*gaussian(rng, par, 20.0))
    assert bench.outputs[-1]["gain"] > 4096 * 2
    bench.hold = 1
    for _ in range(100):
        await bench.cycle(*gaussian(rng, par, 150.0))
    converged = bench.outputs[-97]["gain"]
    assert all(o["gain"] == converged for o in bench.outputs[-97:]), "gain moved on hold"
    assert len({o["settled"] for o in bench.outputs[-97:]}) == 1, "settled changed on hold"
    bench.hold = 0
    bench.agc_run = 0
    for _ in range(50):
        await bench.cycle(*gaussian(rng, par, 150.0))
    assert all(o["gain"] == converged for o in bench.outputs[-47:]), "gain moved without agc_run"
    bench.agc_run = 1
    for _ in range(100):
        await bench.cycle(*gaussian(rng, par, 150.0))
    assert bench.outputs[-1]["gain"] < 4096
    bench.cold_start = 1
    await bench.cycle(*gaussian(rng, par, 150.0))
    bench.cold_start = 0
    await bench.cycle(*gaussian(rng, par, 150.0))
    got = await bench.cycle(*gaussian(rng, par, 150.0))
    assert got["gain"] == 4096 and not got["settled"], "cold start did not restore the cold gain"
    for _ in range(100):
        await bench.cycle(*gaussian(rng, par, 150.0))
    assert bench.outputs[-1]["settled"]


@cocotb.test()
async def test_reset_during_hold(dut):
    """rst_n of one to three cycles while the gain is held returns it to one, with the checker bound."""
    rng = np.random.default_rng(29)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    for low_cycles in (1, 2, 3):
        bench.hold = 0
        for _ in range(120):
            await bench.cycle(*gaussian(rng, par, 20.0))
        assert bench.outputs[-1]["gain"] > 4096 * 2
        bench.hold = 1
        for _ in range(10):
            await bench.cycle(*gaussian(rng, par, 150.0))
        await bench.reset(low_cycles, traffic=lambda: gaussian(rng, par, 150.0)[0])
        for _ in range(20):
            got = await bench.cycle(*gaussian(rng, par, 150.0))
            assert got["gain"] == 4096, f"gain {got['gain']} after {low_cycles} reset cycles on hold"


@cocotb.test()
async def test_low_power_flag(dut):
    """Low-power flag on every sample of exactly the blocks whose own power is below threshold."""
    rng = np.random.default_rng(24)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    bench.los_threshold = 96
    flagged = 0
    for index in range(400):
        if index == 200:
            bench.los_threshold = 160
        rms = 2 ** rng.uniform(1.5, 5.5)
        await bench.cycle(*gaussian(rng, par, rms), valid=rng.random() < 0.85)
    await bench.idle(14)
    # The flag compares with the threshold of the cycle before the block leaves
    for previous, o in zip(bench.outputs, bench.outputs[1:]):
        if o["valid"]:
            low = o["power"] < previous["threshold"]
            flagged += low
            assert o["low_power"] == ((1 << par) - 1 if low else 0)
    assert 40 < flagged < 300, f"{flagged} blocks flagged, threshold not exercised"


@cocotb.test()
async def test_clipped_burst_after_fade(dut):
    """A full-scale clipped burst right after a fade counts as full power, never as low power."""
    rng = np.random.default_rng(25)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    bench.los_threshold = 120
    for _ in range(100):
        await bench.cycle(*gaussian(rng, par, 60.0))
    for _ in range(40):
        await bench.cycle(*gaussian(rng, par, 0.7))
    full = np.where(rng.random((LANES, par)) < 0.5, 511, -512)
    for _ in range(30):
        await bench.cycle(full, np.ones((LANES, par), dtype=bool))
    await bench.idle(14)
    blocks = [o for o in bench.outputs if o["valid"]]
    burst, fade = blocks[-30:], blocks[-70:-30]
    assert all(o["power"] == 288 and o["low_power"] == 0 for o in burst), "burst read as low power"
    assert all(o["low_power"] == (1 << par) - 1 for o in fade), "fade not flagged"
    assert all(o["sat"].all() for o in burst), "burst sample lost its saturation flag"


@cocotb.test()
async def test_reset_and_first_cycle(dut):
    """Reset under traffic from a random start, and a block in the first cycle after each reset."""
    rng = np.random.default_rng(26)
    bench = Bench(dut)
    par = bench.par
    await bench.reset(4, traffic=lambda: gaussian(rng, par, 40.0)[0])
    for index in range(150):
        await bench.cycle(*gaussian(rng, par, 40.0), valid=index == 0 or rng.random() < 0.8)
    await bench.reset(3, traffic=lambda: gaussian(rng, par, 40.0)[0])
    for index in range(12):
        got = await bench.cycle(*gaussian(rng, par, 40.0), valid=1)
        assert not got["valid"] and not got["power_valid"], "valid before the first block could leave"
        assert got["gain"] == 4096
    for _ in range(100):
        await bench.cycle(*gaussian(rng, par, 40.0), valid=rng.random() < 0.8)
    assert bench.checked > 150


def level_block(rng, par, power):
    """Random-sign block of one constant magnitude, the smallest whose model power equals `power`."""
    zero = np.zeros((LANES, par), dtype=bool)
    for magnitude in range(1, 512):
        data = np.full((LANES, par), magnitude, dtype=np.int64)
        if block_power(data, zero, par) == power:
            signs = np.where(rng.random((LANES, par)) < 0.5, -1, 1)
            return data * signs, zero
    raise AssertionError(f"no constant-magnitude block has power {power}")


@cocotb.test()
async def test_settle_tolerance_edges(dut):
    """From a cold gain, blocks 16 steps off target give |e| = 1024 at the first update, which counts
    toward settled; 17 steps off give 1088, which does not."""
    rng = np.random.default_rng(27)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    await bench.idle(4)
    target_power = log_power(bench.agc_target ** 2, 0)

    # Updates needed before settled: the first one counts only when |e| <= 1024
    for offset, updates in ((16, 8), (-16, 8), (17, 9), (-17, 9)):
        bench.cold_start = 1
        await bench.idle(1)
        bench.cold_start = 0
        await bench.idle(14)
        start = len(bench.outputs)
        data, sat = level_block(rng, par, target_power + offset)
        for _ in range(40):
            await bench.cycle(data, sat)
        await bench.idle(20)

        # settled shows a cycle after the output power of the block that completes the run
        trace = bench.outputs[start:]
        power_cycles = [i for i, o in enumerate(trace) if o["power_valid"]]
        assert all(trace[i]["power"] == target_power + offset for i in power_cycles)
        first = next(i for i, o in enumerate(trace) if o["settled"])
        assert first == power_cycles[updates - 1] + 1, (
            f"offset {offset}: settled in cycle {first}, expected after update {updates}")
        assert all(o["settled"] for o in trace[first:]), f"offset {offset}: settled dropped"


async def pulse(bench, name, data_source):
    setattr(bench, name, 1)
    got = await bench.cycle(*data_source())
    setattr(bench, name, 0)
    return got


@cocotb.test()
async def test_agc_warm_start(dut):
    """Snapshot, promote and warm start of the gain: the saved copy survives a cold start and a later
    snapshot, a warm start loads it and clears settled, and only rst_n clears it."""
    rng = np.random.default_rng(28)
    bench = Bench(dut)
    par = bench.par

    def quiet():
        return gaussian(rng, par, 20.0)

    def loud():
        return gaussian(rng, par, 150.0)

    await bench.reset()
    for _ in range(200):
        await bench.cycle(*quiet())
    quiet_gain = bench.outputs[-1]["gain"]
    await pulse(bench, "snapshot", quiet)
    await pulse(bench, "promote", quiet)
    for _ in range(200):
        await bench.cycle(*loud())
    loud_gain = bench.outputs[-1]["gain"]
    assert loud_gain < 4096 < quiet_gain

    # Both pulses in one cycle: the saved copy keeps the older snapshot
    bench.snapshot = bench.promote = 1
    await bench.cycle(*loud())
    bench.snapshot = bench.promote = 0
    await pulse(bench, "cold_start", loud)
    bench.hold = 1
    for _ in range(20):
        await bench.cycle(*loud())
    await pulse(bench, "warm_start", loud)
    for _ in range(3):
        got = await bench.cycle(*loud())
    assert abs(got["gain"] - quiet_gain) <= quiet_gain // 16, "warm start did not load the saved gain"
    assert not got["settled"]
    for _ in range(30):
        await bench.cycle(*loud())
    assert bench.outputs[-1]["gain"] == got["gain"], "gain moved on hold after the warm start"
    bench.hold = 0

    # A second promote takes the loud snapshot, and reset clears the saved copy
    await pulse(bench, "promote", loud)
    await pulse(bench, "warm_start", loud)
    for _ in range(3):
        got = await bench.cycle(*quiet())
    assert abs(got["gain"] - loud_gain) <= loud_gain // 16, "warm start did not load the newer snapshot"
    await bench.reset(2)
    await pulse(bench, "warm_start", quiet)
    for _ in range(3):
        got = await bench.cycle(*quiet())
    assert got["gain"] == 4096, "reset did not clear the saved gain"
    assert bench.checked > 400


def fold(frequency):
    """Frequency in cycles per sample folded into -0.5 .. 0.5."""
    return (frequency + 0.5) % 1.0 - 0.5


def tone_amplitude(samples, frequency):
    """Least-squares amplitude of a tone of known frequency in a run of samples of one lane."""
    n = np.arange(len(samples))
    basis = np.stack([np.cos(2 * np.pi * frequency * n), np.sin(2 * np.pi * frequency * n), np.ones(len(n))], 1)
    coefficients = np.linalg.lstsq(basis, samples.astype(float), rcond=None)[0]
    return math.hypot(coefficients[0], coefficients[1])


async def tone_response(bench, rng, rate, frequencies, blocks, amplitude=480.0, skip=12, dither=1.0):
    """Gain in dB of each input tone at its decimated frequency, from one segment of input per tone.
    A little noise is added so that output rounding does not correlate with a small aliased tone,
    and the power is averaged over the four lanes, which carry the tone at different phases."""
    par = bench.par
    factor = 2 if rate == 1 else 4
    responses = []
    sample = 0
    for frequency in frequencies:
        start = len(bench.outputs)
        for _ in range((blocks + 2 * skip) * factor):
            n = sample + np.arange(par)
            tone = np.stack([amplitude * np.cos(2 * np.pi * frequency * n + 0.9 * lane) for lane in range(LANES)])
            data = np.rint(tone + rng.normal(0.0, dither, tone.shape)).astype(np.int64)
            sample += par
            await bench.cycle(data, np.zeros((LANES, par), dtype=bool))
        kept = [o["data"] for o in bench.outputs[start:] if o["valid"]][skip:]
        assert len(kept) >= blocks, f"only {len(kept)} blocks at {frequency}"
        gains = [tone_amplitude(np.concatenate([block[lane] for block in kept]), fold(frequency * factor))
                 for lane in range(LANES)]
        responses.append(10 * math.log10(np.mean(np.square(gains)) / amplitude ** 2))
    return responses


@cocotb.test()
async def test_tone_sweep(dut):
    """Passband ripple within 0.1 dB and alias rejection of at least 40 dB in both decimated modes,
    measured on the output, which is compared sample by sample with the model."""
    rng = np.random.default_rng(30)
    bench = Bench(dut)
    bench.agc_run = 0
    await bench.reset()
    for rate, passband, aliases in (
            (1, np.linspace(0.005, 0.15, 7), np.linspace(0.35, 0.49, 7)),
            (2, np.linspace(0.005, 0.075, 6),
             np.concatenate([np.linspace(0.175, 0.24, 3), np.linspace(0.26, 0.325, 3), np.linspace(0.425, 0.49, 3)]))):
        bench.rate = rate
        await bench.idle(30)
        passed = await tone_response(bench, rng, rate, passband, 24)
        rejected = await tone_response(bench, rng, rate, aliases, 64)
        dut._log.info("rate code %d: passband %.3f to %.3f dB, worst alias %.1f dB", rate, min(passed),
                      max(passed), max(rejected))
        assert max(abs(value) for value in passed) <= 0.1, f"rate code {rate}: passband {passed}"
        assert max(rejected) <= -40.0, f"rate code {rate}: alias rejection {rejected}"
    assert bench.checked > 300


def random_block(rng, par, rms, sat_rate=0.02):
    data, sat = gaussian(rng, par, rms)
    return data, sat | (rng.random((LANES, par)) < sat_rate)


async def random_traffic(bench, rng, cycles, bubble=0.15, rms_choices=(12.0, 40.0, 150.0)):
    rms = rms_choices[0]
    for index in range(cycles):
        if index % 97 == 0:
            rms = rms_choices[int(rng.integers(len(rms_choices)))]
        await bench.cycle(*random_block(rng, bench.par, rms), valid=rng.random() >= bubble)


@cocotb.test()
async def test_half_rate_random(dut):
    """Random blocks with saturated samples and bubbles at /2, gain control running, against the model."""
    rng = np.random.default_rng(31)
    bench = Bench(dut)
    bench.rate = 1
    await bench.reset()
    await random_traffic(bench, rng, 700)
    await bench.idle(20)
    assert bench.checked > 250


@cocotb.test()
async def test_quarter_rate_random(dut):
    """Random blocks with saturated samples and bubbles at /4 and with the unused rate code 3."""
    rng = np.random.default_rng(32)
    bench = Bench(dut)
    bench.rate = 2
    await bench.reset()
    await random_traffic(bench, rng, 700)
    bench.rate = 3
    await random_traffic(bench, rng, 300)
    await bench.idle(25)
    assert bench.checked > 200


@cocotb.test()
async def test_decimated_gain_settling(dut):
    """After steps in input level the gain settles within the cycle budget of the full rate."""
    rng = np.random.default_rng(33)
    bench = Bench(dut)
    await bench.reset()
    for rate in (1, 2):
        bench.rate = rate
        for rms in (30.0, 120.0, 8.0):
            start = len(bench.outputs)
            for _ in range(300):
                await bench.cycle(*gaussian(rng, bench.par, rms))
            trace = bench.outputs[start:]
            settled_at = next(i for i in range(24, len(trace)) if trace[i]["settled"])
            level = output_rms([o for o in trace[-100:] if o["valid"]])
            dut._log.info("rate code %d, input RMS %.0f: settled %d cycles after the step, output RMS %.1f",
                          rate, rms, settled_at, level)
            assert settled_at < 128, f"rate code {rate}: settled {settled_at} cycles after the step"
            assert abs(20 * math.log10(level / bench.agc_target)) < 0.6


@cocotb.test()
async def test_mode_change(dut):
    """Mode changes between the modes at several phases of the assembly, so that some land on a block
    boundary and some drop a partly filled block, with bubbles, against the model."""
    rng = np.random.default_rng(34)
    bench = Bench(dut)
    await bench.reset()
    counts = []
    segments = ((0, 40), (1, 41), (2, 70), (1, 33), (0, 30), (2, 61), (3, 40), (0, 25), (1, 60), (0, 40))
    for index, (rate, cycles) in enumerate(segments):
        bench.rate = rate
        start = len(bench.outputs)
        for _ in range(cycles):
            await bench.cycle(*random_block(rng, bench.par, 40.0), valid=rng.random() >= 0.05)
        counts.append(sum(o["valid"] for o in bench.outputs[start:]))

        # the blocks in flight at a change never leave
        dropped = bench.outputs[start + 1:start + 1 + LATENCY]
        assert index == 0 or not any(o["valid"] or o["power_valid"] for o in dropped), \
            f"a block left in the {LATENCY} cycles after the change to rate code {rate}"
    await bench.idle(25)
    dut._log.info("blocks out per mode segment: %s", counts)
    assert bench.checked > 150


@cocotb.test()
async def test_decimated_reset_mid_stream(dut):
    """Reset under traffic in the /2 and /4 modes: no output until the first blocks after the reset
    have gone through the latency of their mode, 17 or 20 cycles after the block that completes them."""
    rng = np.random.default_rng(35)
    bench = Bench(dut)
    await bench.reset()
    for rate, first_out in ((1, 18), (2, 23)):
        bench.rate = rate
        for _ in range(60):
            await bench.cycle(*random_block(rng, bench.par, 40.0))
        await bench.reset(3, traffic=lambda: random_block(rng, bench.par, 40.0)[0])
        start = len(bench.outputs)
        for _ in range(40):
            await bench.cycle(*random_block(rng, bench.par, 40.0))
        trace = bench.outputs[start:]
        first = next(i for i, o in enumerate(trace) if o["valid"])
        assert first == first_out, f"rate code {rate}: first block after reset in cycle {first}"
    assert bench.checked > 40


@cocotb.test()
async def test_gain_limits(dut):
    """The accumulator clamps at both ends: a full-scale clipped input with a target of 4 takes the
    gain to 1/16 (256), and an input near zero with a target of 255 takes it to 15.66 (64,128)."""
    rng = np.random.default_rng(36)
    bench = Bench(dut)
    await bench.reset()
    bench.agc_target = 4
    full = np.where(rng.random((LANES, bench.par)) < 0.5, 511, -512)
    for _ in range(80):
        await bench.cycle(full, np.ones((LANES, bench.par), dtype=bool))
    assert bench.outputs[-1]["gain"] == 256, f"gain {bench.outputs[-1]['gain']} at the lower limit"
    bench.agc_target = 255
    for _ in range(120):
        await bench.cycle(*gaussian(rng, bench.par, 0.6))
    assert bench.outputs[-1]["gain"] == 64128, f"gain {bench.outputs[-1]['gain']} at the upper limit"
