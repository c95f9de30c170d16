"""cocotb tests of scv_freq_est against the cycle-accurate model."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from freq_channel import Channel, SampleChannel, cadence_valid
from freq_est_model import (BPSK, FFT_LOAD_COUNT, QPSK, RATE_FULL, RATE_HALF, RATE_QUARTER,
                            RATE_WINDOW_DEFAULT, FreqEstModel, warm_extrapolate)

SYM_W = 10
SAMPLE_W = 10
FLAGS_W = 9
PHASE_W = 10
CLOCK_NS = 2
LANES_DEFAULT = 9
FULL_RATE_BUBBLES = 1 / 65
SYMBOL_RATE = {RATE_FULL: 30.72e9, RATE_HALF: 15.36e9, RATE_QUARTER: 7.68e9}
COARSE_TOLERANCE = 1 / 32


def pack(values, width):
    values = np.asarray(values, dtype=np.int64).ravel() & ((1 << width) - 1)
    bits = ((values[:, None] >> np.arange(width)) & 1).astype(np.uint8).ravel()
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def unpack(value, count, width, signed):
    raw = value.to_bytes((count * width + 7) // 8, "little")
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")[:count * width]
    values = bits.reshape(count, width).astype(np.int64) @ (1 << np.arange(width, dtype=np.int64))
    if signed:
        values = np.where(values >= 1 << (width - 1), values - (1 << width), values)
    return values


def read(signal):
    value = signal.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class Bench:
    """Drives the wrapper and the model in lockstep and compares every output in every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.lanes = int(dut.LANES.value)
        self.model = FreqEstModel(self.lanes)
        self.cycle = 0
        self.tag = 0
        self.cfg = (RATE_FULL, QPSK, 6)
        self.window = RATE_WINDOW_DEFAULT
        self.ctrl = (True, False, False)
        self.history = []
        self.pulses = {}
        self.age = 0
        self.done_cycles = []
        self.limit = int(os.environ.get("SCV_TIMEOUT_CYCLES", "200000"))

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        dut.rst_n.value = 0
        self.drive(False, None, None, False, None, None)
        for _ in range(4):
            await RisingEdge(dut.clk)
        self.model.reset()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.step(False, self.tag, None, None, self.cfg, self.ctrl, window=self.window)

    def drive(self, valid, data, flags, sample_valid, sample_data, sample_flags):
        dut = self.dut
        dut.in_valid.value = int(valid)
        dut.in_tag.value = self.tag
        if valid:
            dut.in_data.value = pack(data, SYM_W)
            dut.in_flags.value = pack(flags, FLAGS_W)
        dut.samples_valid.value = int(sample_valid)
        dut.samples_tag.value = self.tag
        if sample_valid:
            dut.samples_data.value = pack(sample_data, SAMPLE_W)
            dut.samples_flags.value = pack(sample_flags, FLAGS_W)
        rate, modulation, gain = self.cfg
        dut.cfg_rate.value = rate
        dut.cfg_modulation.value = modulation
        dut.cfg_freq_gain.value = gain
        dut.cfg_doppler_window.value = self.window
        freq_run, hold, cold_start = self.ctrl
        dut.freq_run.value = int(freq_run)
        dut.hold.value = int(hold)
        dut.cold_start.value = int(cold_start)
        for name in ("fft_start", "snapshot", "promote", "warm_start", "eq_reseed"):
            getattr(dut, name).value = int(self.pulses.get(name, 0))
        dut.saved_age.value = self.age

    def compare(self):
        dut = self.dut
        lanes = self.lanes
        expected = self.model.outputs()
        out = expected["out"]
        assert read(dut.out_valid) == int(out is not None), f"cycle {self.cycle}: out_valid"
        if out is not None:
            tag, data, flags, phase = out
            assert read(dut.out_tag) == tag, f"cycle {self.cycle}: out_tag"
            got = unpack(read(dut.out_data), 2 * lanes * 2, SYM_W, True).reshape(2, lanes, 2)
            assert np.array_equal(got, data), f"cycle {self.cycle}: out_data\n{got}\n{data}"
            got_flags = unpack(read(dut.out_flags), 2 * lanes, FLAGS_W, False).reshape(2, lanes)
            assert np.array_equal(got_flags, flags), f"cycle {self.cycle}: out_flags"
            got_phase = unpack(read(dut.out_phase), 2 * lanes, PHASE_W, False).reshape(2, lanes)
            assert np.array_equal(got_phase[0], phase) and np.array_equal(got_phase[1], phase), \
                f"cycle {self.cycle}: out_phase"
            assert read(dut.out_decision) == 0, f"cycle {self.cycle}: out_decision"
        for name in ("freq_offset", "doppler_rate", "coarse_freq", "freq_locked", "fft_done"):
            got = read(getattr(dut, name))
            assert got == expected[name], f"cycle {self.cycle}: {name} {got:#x} expected {expected[name]:#x}"
        if expected["fft_done"]:
            self.done_cycles.append(self.cycle)

    async def run(self, cycles, channel=None, bubbles=FULL_RATE_BUBBLES, rng=None, control=None, reset=None,
                  samples=None):
        """Run cycles with blocks from channel and T/2 pairs from samples on the same valid pattern.

        control(bench, cycle) may change cfg and ctrl before each cycle.
        """
        dut = self.dut
        rng = rng or np.random.default_rng(17)
        for _ in range(cycles):
            assert self.cycle < self.limit, "cycle watchdog"
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.compare()
            self.history.append((self.cycle, self.model.frequency / 2.0 ** 48,
                                 channel.frequency() if channel else 0.0, self.model.doppler,
                                 self.model.freq_locked))
            await FallingEdge(dut.clk)
            self.pulses = {}
            if control:
                control(self, self.cycle)
            block = cadence_valid(self.cfg[0], self.cycle, rng, bubbles)
            valid = channel is not None and block
            data, flags = channel.block() if valid else (None, None)
            sample_valid = samples is not None and block
            sample_data, sample_flags = samples.block() if sample_valid else (None, None)
            in_reset = reset is not None and reset(self.cycle)
            dut.rst_n.value = 0 if in_reset else 1
            self.drive(valid, data, flags, sample_valid, sample_data, sample_flags)
            if in_reset:
                self.model.reset()
            else:
                self.model.step(valid, self.tag, data, flags, self.cfg, self.ctrl,
                                samples=(sample_valid, sample_data, sample_flags),
                                pulses=dict(self.pulses, saved_age=self.age), window=self.window)
            if valid or sample_valid:
                self.tag = (self.tag + 1) & 0xFF
            if channel:
                channel.tick()
            self.cycle += 1

    def lock_cycle(self, since=0):
        for cycle, _, _, _, locked in self.history:
            if cycle >= since and locked:
                return cycle
        return None

    def tracking(self, first, last, symbol_rate):
        """Mean and rms of loop frequency minus true offset, in MHz, over a cycle range."""
        rows = [(f - t) for c, f, t, _, _ in self.history if first <= c < last]
        error = (np.array(rows) + 0.5) % 1.0 - 0.5
        return np.mean(error) * symbol_rate / 1e6, np.sqrt(np.mean(error ** 2)) * symbol_rate / 1e6


def coarse_turns(bench):
    """coarse_freq as a signed offset in turns per symbol."""
    value = bench.model.coarse_freq
    return (value - (1 << 24) if value >> 23 else value) / 2.0 ** 24


def per_symbol_offset_hz(hz_at_full_rate, rate):
    """The same offset in turns per symbol, as Hz at another symbol rate."""
    return hz_at_full_rate / {RATE_FULL: 1, RATE_HALF: 2, RATE_QUARTER: 4}[rate]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pull_in_2ghz(dut):
    """Static 2 GHz offset at 30.72 GBd: lock, settle and coarse estimate."""
    bench = Bench(dut)
    await bench.start()
    channel = Channel(bench.lanes, seed=1, offset_hz=2e9, esn0_db=12.0)
    samples = SampleChannel(bench.lanes, seed=1, offset_per_symbol=2e9 / 30.72e9, esn0_db=12.0)
    await bench.run(3000, channel, samples=samples)
    lock = bench.lock_cycle()
    assert lock is not None and lock < 1500, f"locked at {lock}"
    mean, rms = bench.tracking(2000, 3000, 30.72e9)
    dut._log.info("lock at cycle %s, residual mean %.2f MHz rms %.2f MHz", lock, mean, rms)
    assert abs(mean) < 10 and rms < 40
    coarse = coarse_turns(bench) * 30.72e9
    dut._log.info("coarse %.1f MHz", coarse / 1e6)
    assert abs(coarse - 2e9) < COARSE_TOLERANCE * 30.72e9, f"coarse {coarse / 1e6:.1f} MHz"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def doppler_ramp(dut):
    """100 MHz/s ramp tracked without lag; an accelerated ramp checks the rate register."""
    bench = Bench(dut)
    await bench.start()
    channel = Channel(bench.lanes, seed=2, offset_hz=300e6, ramp_hz_per_s=100e6, esn0_db=12.0)
    await bench.run(3000, channel)
    mean, rms = bench.tracking(1500, 3000, 30.72e9)
    dut._log.info("100 MHz/s: residual mean %.2f MHz rms %.2f MHz", mean, rms)
    assert abs(mean) < 5 and rms < 40

    fast = Channel(bench.lanes, seed=3, offset_hz=300e6, ramp_hz_per_s=1e13, esn0_db=20.0)
    fast.cycle = 0
    await bench.run(3000, fast)
    expected = 1e13 / 480e6 / 30.72e9 * 2.0 ** 48
    rates = [d for c, _, _, d, _ in bench.history if c >= 4500]
    mean, rms = bench.tracking(4500, 6000, 30.72e9)
    dut._log.info("10 THz/s: rate %.4g expected %.4g, residual mean %.3f MHz", np.mean(rates), expected, mean)
    assert abs(np.mean(rates) / expected - 1) < 0.1
    assert abs(mean) < 2


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def hold_freezes_loop(dut):
    """Hold freezes frequency and rate while the channel moves, and the loop resumes after it."""
    bench = Bench(dut)
    await bench.start()
    channel = Channel(bench.lanes, seed=4, offset_hz=500e6, esn0_db=12.0)
    await bench.run(1500, channel)
    held = bench.model.frequency
    held_rate = bench.model.doppler
    channel.offset += 40e6 / 30.72e9

    def hold_window(b, cycle):
        b.ctrl = (True, 1500 <= cycle < 2300, False)

    await bench.run(800, channel, control=hold_window)
    frozen = [f for c, f, _, _, _ in bench.history if 1502 <= c < 2300]
    assert all(f == held / 2.0 ** 48 for f in frozen), "frequency moved during hold"
    assert bench.model.doppler == held_rate
    await bench.run(1700, channel, control=hold_window)
    mean, _ = bench.tracking(3000, 4000, 30.72e9)
    dut._log.info("after hold: residual mean %.2f MHz", mean)
    assert abs(mean) < 15, f"after hold {mean:.1f} MHz"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def cold_start_and_run(dut):
    """Cold start clears the loop and lock; freq_run low stops it and drops lock."""
    bench = Bench(dut)
    await bench.start()
    channel = Channel(bench.lanes, seed=5, offset_hz=-1.5e9, esn0_db=12.0)
    await bench.run(1500, channel)
    assert bench.model.freq_locked

    def sequence(b, cycle):
        b.ctrl = (not 2400 <= cycle < 2600, False, 1500 <= cycle < 1503)

    await bench.run(1200, channel, control=sequence)
    assert bench.lock_cycle(since=1504) is not None
    cleared = [row for row in bench.history if row[0] == 1503][0]
    assert cleared[1] == 0.0 and cleared[3] == 0 and not cleared[4]
    stopped = [row for row in bench.history if 2402 <= row[0] < 2600]
    assert all(row[1] == stopped[0][1] and not row[4] for row in stopped)
    await bench.run(800, channel, control=sequence)
    assert bench.lock_cycle(since=2600) is not None


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def cadences_and_bubbles(dut):
    """The /2 and /4 cadences and heavy bubbles pull in within the full-rate cycle budget."""
    bench = Bench(dut)
    await bench.start()
    first = 0
    for rate in (RATE_HALF, RATE_QUARTER):
        bench.cfg = (rate, QPSK, 6)
        bench.ctrl = (True, False, True)
        await bench.run(4, None)
        bench.ctrl = (True, False, False)
        channel = Channel(bench.lanes, seed=6 + rate, offset_hz=per_symbol_offset_hz(2e9, rate), esn0_db=12.0,
                          rate=rate)
        start = bench.cycle
        await bench.run(1800, channel, bubbles=0.05)
        lock = bench.lock_cycle(since=start)
        dut._log.info("rate mode %d: locked %s cycles after start", rate, None if lock is None else lock - start)
        assert lock is not None and lock - start < 1500
        first = bench.cycle
    bench.cfg = (RATE_FULL, QPSK, 6)
    channel = Channel(bench.lanes, seed=9, offset_hz=2e9, esn0_db=12.0)
    await bench.run(1500, channel, bubbles=0.3)
    mean, _ = bench.tracking(first + 1000, first + 1500, 30.72e9)
    assert abs(mean) < 15


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def saturated_symbols(dut):
    """Saturated symbols with random values are left out and the loop still locks."""
    bench = Bench(dut)
    await bench.start()
    channel = Channel(bench.lanes, seed=10, offset_hz=1e9, esn0_db=12.0, sat_probability=0.1)
    await bench.run(2000, channel)
    lock = bench.lock_cycle()
    assert lock is not None and lock < 1500
    mean, _ = bench.tracking(1500, 2000, 30.72e9)
    assert abs(mean) < 10


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def bpsk_square_domain(dut):
    """BPSK uses the square domain, so an offset beyond the QPSK range still locks."""
    bench = Bench(dut)
    bench.cfg = (RATE_FULL, BPSK, 6)
    await bench.start()
    channel = Channel(bench.lanes, seed=11, offset_hz=5e9, esn0_db=10.0, modulation=1)
    samples = SampleChannel(bench.lanes, seed=11, offset_per_symbol=5e9 / 30.72e9, esn0_db=10.0, modulation=1)
    await bench.run(2500, channel, samples=samples)
    lock = bench.lock_cycle()
    assert lock is not None and lock < 2000
    mean, _ = bench.tracking(2000, 2500, 30.72e9)
    assert abs(mean) < 10
    coarse = coarse_turns(bench) * 30.72e9
    dut._log.info("coarse %.1f MHz", coarse / 1e6)
    assert abs(coarse - 5e9) < COARSE_TOLERANCE * 30.72e9, f"coarse {coarse / 1e6:.1f} MHz"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """A reset in mid-traffic returns every register to its cold value, and traffic resumes at once."""
    bench = Bench(dut)
    await bench.start()
    channel = Channel(bench.lanes, seed=12, offset_hz=800e6, esn0_db=12.0)
    await bench.run(900, channel, reset=lambda cycle: 700 <= cycle < 703)
    assert bench.lock_cycle(since=703) is None or bench.lock_cycle(since=703) > 703
    await bench.run(600, channel)
    assert bench.lock_cycle(since=703) is not None


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def coarse_t2_offsets(dut):
    """T/2-lag estimate at -2.5 to +2.5 GHz at 30.72 GBd and at +-2.5 GHz at 15.36 and 7.68 GBd."""
    bench = Bench(dut)
    await bench.start()
    cases = [(RATE_FULL, hz) for hz in (-2.5e9, -1e9, 0.0, 1e9, 2.5e9)]
    cases += [(rate, hz) for rate in (RATE_HALF, RATE_QUARTER) for hz in (-2.5e9, 2.5e9)]
    worst = 0.0
    for index, (rate, hz) in enumerate(cases):
        bench.cfg = (rate, QPSK, 6)
        offset = hz / SYMBOL_RATE[rate]
        samples = SampleChannel(bench.lanes, seed=20 + index, offset_per_symbol=offset, esn0_db=12.0)
        start = bench.cycle

        def restart(b, cycle, start=start):
            b.ctrl = (True, False, cycle < start + 16)

        # One full window after the cold start, then the angle pipeline
        await bench.run(16 + 1024 + 20, samples=samples, bubbles=0.0, control=restart)
        error = coarse_turns(bench) - offset
        worst = max(worst, abs(error))
        dut._log.info("%.2f GBd, %+.1f GHz: error %+.4f Rs (%+.1f MHz)", SYMBOL_RATE[rate] / 1e9, hz / 1e9,
                      error, error * SYMBOL_RATE[rate] / 1e6)
        assert abs(error) < COARSE_TOLERANCE, f"coarse error {error:.4f} Rs at {hz / 1e9} GHz, rate mode {rate}"
    dut._log.info("largest coarse error %.4f Rs", worst)


FFT_BIN = 1 / 1024
FFT_WAIT = 2600


def signed_offset(value):
    return (value - (1 << 24) if value >> 23 else value) / 2.0 ** 24


async def fft_acquire(bench, hz, rate=RATE_FULL, modulation=QPSK, esn0_db=12.0, seed=40, bubbles=FULL_RATE_BUBBLES,
                      warmup=1100):
    """Cold start, one coarse window with the loop stopped, then one FFT search; returns (error, cycles)."""
    dut = bench.dut
    bench.cfg = (rate, modulation, 6)
    offset = hz / SYMBOL_RATE[rate]
    channel = Channel(bench.lanes, seed=seed, offset_hz=hz, esn0_db=esn0_db, rate=rate, modulation=modulation)
    samples = SampleChannel(bench.lanes, seed=seed, offset_per_symbol=offset, esn0_db=esn0_db,
                            modulation=modulation)
    start = bench.cycle + 4 + warmup

    def sequence(b, cycle):
        b.ctrl = (False, False, cycle < start - warmup)
        if cycle == start:
            b.pulses = {"fft_start": 1}

    first_done = len(bench.done_cycles)
    await bench.run(4 + warmup + 1, channel, samples=samples, bubbles=bubbles, control=sequence)
    waited = 0
    while len(bench.done_cycles) == first_done and waited < FFT_WAIT * (1 << rate):
        await bench.run(50, channel, samples=samples, bubbles=bubbles, control=sequence)
        waited += 50
    assert len(bench.done_cycles) > first_done, f"no fft_done at {hz / 1e9:+.3f} GHz"
    cycles = bench.done_cycles[first_done] - start
    error = signed_offset(bench.model.nco_freq()) - offset
    error = (error + 0.5) % 1.0 - 0.5
    peak, power, coarse, _ = bench.model.search_log[-1]
    dut._log.info("%.2f GBd %s %+.4f GHz: bin %d, coarse %+.1f MHz, error %+.2f MHz, %d cycles to fft_done",
                  SYMBOL_RATE[rate] / 1e9, "BPSK" if modulation else "QPSK", hz / 1e9, peak,
                  signed_offset(coarse) * SYMBOL_RATE[rate] / 1e6, error * SYMBOL_RATE[rate] / 1e6, cycles)
    return error, cycles


def bin_width(modulation):
    return FFT_BIN * (2 if modulation == BPSK else 1)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def fft_offsets_full_rate(dut):
    """Search across -2.5 to +2.5 GHz at 30.72 GBd, zero offset included: the bin nearest the tone."""
    bench = Bench(dut)
    await bench.start()
    for index, hz in enumerate((-2.5e9, -1.73e9, -0.52e9, 0.0, 0.77e9, 1.9e9, 2.5e9)):
        error, cycles = await fft_acquire(bench, hz, seed=40 + index)
        assert abs(error) <= 0.5 * FFT_BIN + 0.1 * FFT_BIN, f"{hz / 1e9} GHz: error {error / FFT_BIN:.2f} bins"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def fft_bin_and_band_edges(dut):
    """A tone half way between two bins, a tone on a bin, and tones on the edge of the fourth-power range."""
    bench = Bench(dut)
    await bench.start()
    between = (37.5 * FFT_BIN) * 30.72e9
    on_bin = (-90 * FFT_BIN) * 30.72e9
    for index, hz in enumerate((between, on_bin)):
        error, _ = await fft_acquire(bench, hz, seed=50 + index)
        assert abs(error) <= 0.5 * FFT_BIN + 0.05 * FFT_BIN, f"{hz / 1e9} GHz: error {error / FFT_BIN:.2f} bins"
    # Rs/8 at 15.36 GBd lies on the alias boundary of the fourth power
    for index, hz in enumerate((15.36e9 / 8, -15.36e9 / 8)):
        error, _ = await fft_acquire(bench, hz, rate=RATE_HALF, seed=52 + index, bubbles=0.05)
        assert abs(error) <= 0.6 * FFT_BIN, f"{hz / 1e9} GHz: error {error / FFT_BIN:.2f} bins"


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def fft_lower_rates(dut):
    """+-2.5 GHz at 15.36 and 7.68 GBd, beyond the fourth-power range, resolved by the coarse estimate."""
    bench = Bench(dut)
    await bench.start()
    for index, (rate, hz) in enumerate([(RATE_HALF, -2.5e9), (RATE_HALF, 2.5e9),
                                        (RATE_QUARTER, -2.5e9), (RATE_QUARTER, 2.5e9)]):
        error, _ = await fft_acquire(bench, hz, rate=rate, seed=60 + index, bubbles=0.05)
        assert abs(error) <= 0.6 * FFT_BIN, f"rate {rate}, {hz / 1e9} GHz: error {error / FFT_BIN:.2f} bins"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def fft_noise_and_bpsk(dut):
    """A noisy QPSK search at 7 dB, and BPSK at +-2.5 GHz at 30.72 and 7.68 GBd."""
    bench = Bench(dut)
    await bench.start()
    error, _ = await fft_acquire(bench, 1.21e9, esn0_db=7.0, seed=70)
    assert abs(error) <= 1.5 * FFT_BIN, f"noisy search: error {error / FFT_BIN:.2f} bins"
    for index, (rate, hz) in enumerate([(RATE_FULL, 2.5e9), (RATE_QUARTER, -2.5e9), (RATE_QUARTER, 2.5e9)]):
        error, _ = await fft_acquire(bench, hz, rate=rate, modulation=BPSK, esn0_db=10.0, seed=71 + index,
                                     bubbles=0.05 if rate else FULL_RATE_BUBBLES)
        assert abs(error) <= 0.6 * bin_width(BPSK), f"BPSK {hz / 1e9} GHz: error {error / bin_width(BPSK):.2f} bins"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def fft_start_rules(dut):
    """fft_start during hold is ignored, a second fft_start restarts, hold abandons, reset mid-search."""
    bench = Bench(dut)
    await bench.start()
    channel = Channel(bench.lanes, seed=80, offset_hz=1.1e9, esn0_db=12.0)
    samples = SampleChannel(bench.lanes, seed=80, offset_per_symbol=1.1e9 / 30.72e9, esn0_db=12.0)
    base = bench.cycle
    events = {}

    def sequence(b, cycle):
        t = cycle - base
        b.ctrl = (False, 1200 <= t < 1300 or 6000 <= t < 6010, False)
        if t in (1250, 1500, 2400, 5000, 8000):
            b.pulses = {"fft_start": 1}
            events.setdefault("starts", []).append(cycle)

    # Start in hold at 1250: ignored. Start at 1500, restart at 2400: done from the restart only.
    await bench.run(5000, channel, samples=samples, control=sequence)
    dones = [c - base for c in bench.done_cycles]
    dut._log.info("fft_done at %s (starts at 1250 in hold, 1500, 2400)", dones)
    assert len(dones) == 1 and dones[0] > 2400 + 1838, f"done cycles {dones}"
    assert abs(signed_offset(bench.model.nco_freq()) - 1.1e9 / 30.72e9) < FFT_BIN

    # Start at 5000, hold at 6000 abandons it. Start at 8000, reset at 9000, start again after reset.
    await bench.run(3500, channel, samples=samples, control=sequence)
    assert [c - base for c in bench.done_cycles] == dones, "a held search finished"
    reset_at = bench.cycle + 500

    def after_reset(b, cycle):
        b.ctrl = (False, False, False)
        if cycle == reset_at + 3:
            b.pulses = {"fft_start": 1}

    await bench.run(500, channel, samples=samples, control=sequence)
    await bench.run(4000, channel, samples=samples, control=after_reset,
                    reset=lambda cycle: reset_at <= cycle < reset_at + 3)
    late = [c for c in bench.done_cycles if c >= reset_at]
    dut._log.info("after reset: fft_done at %s", [c - reset_at for c in late])
    assert len(late) == 1 and late[0] > reset_at + 3 + 1838

    # A re-seed abandons a search, and a start in the cycle of the load drops the load and restarts
    origin = bench.cycle
    restarted = []

    def reseed_and_restart(b, cycle):
        b.ctrl = (False, False, False)
        if cycle in (origin + 10, origin + 1500):
            b.pulses = {"fft_start": 1}
        if cycle == origin + 1000:
            b.pulses = {"eq_reseed": 1}
        if not restarted and b.model.search == "run" and b.model.run_count == FFT_LOAD_COUNT:
            b.pulses = {"fft_start": 1}
            restarted.append(cycle)

    await bench.run(6000, channel, samples=samples, control=reseed_and_restart)
    late = [c - origin for c in bench.done_cycles if c >= origin]
    dut._log.info("re-seed at 1000, starts at 10 and 1500, restart at the load %s: fft_done at %s",
                  [c - origin for c in restarted], late)
    assert len(restarted) == 1 and len(late) == 1 and late[0] > restarted[0] - origin + 1838


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def warm_start_extrapolation(dut):
    """Snapshot, promote and warm start with the extrapolation over the saved age, saturated and clamped."""
    bench = Bench(dut)
    await bench.start()
    # The ramp ends above 2.5 GHz, so the saturated age is clamped whatever the sign of the average rate
    channel = Channel(bench.lanes, seed=90, offset_hz=2.45e9, ramp_hz_per_s=1e13, esn0_db=20.0)
    await bench.run(3000, channel)
    assert bench.model.freq_locked and bench.model.doppler > 0
    snap_at = bench.cycle + 10
    rows = []

    def pulses(plan):
        def control(b, cycle):
            b.ctrl = (True, False, False)
            for at, names, age in plan:
                if cycle == at:
                    b.pulses = {name: 1 for name in names}
                    if age is not None:
                        b.age = age
        return control

    # Snapshot and promote in one cycle keep the older snapshot in the saved copy
    plan = [(snap_at, ("snapshot",), None), (snap_at + 5, ("promote",), None),
            (snap_at + 20, ("snapshot", "promote"), None)]
    await bench.run(40, channel, control=pulses(plan))
    saved = bench.model.saved
    assert saved != bench.model.snap

    # Warm start with a small age and with the saturated age, both clamped, and one cancelled by a cold start
    for age, cancel in ((1000, False), ((1 << 24) - 1, False), ((1 << 24) - 1, True)):
        start = bench.cycle + 5
        plan = [(start, ("warm_start",), age)]
        if cancel:
            plan.append((start + 3, ("warm_start",), None))
        control = pulses(plan)

        def with_cold(b, cycle, control=control, start=start, cancel=cancel):
            control(b, cycle)
            if cancel and cycle >= start + 3:
                b.pulses = {}
                b.ctrl = (False, False, cycle == start + 3)

        await bench.run(12, channel, control=with_cold)
        value = bench.model.nco_freq()
        expected = warm_extrapolate(saved[0], saved[2], age, RATE_FULL) >> 24 & 0xFFFFFF
        dut._log.info("age %d%s: freq_offset %#x, extrapolated %#x", age, " then cold start" if cancel else "",
                      value, expected)
        rows.append(value)
        if cancel:
            assert value == 0 and not bench.model.freq_locked
        else:
            assert value == expected
    assert rows[0] == 0x14D555 and rows[1] == 0x14D555, "not clamped to 2.5 GHz"

    # A cold start leaves the saved copy, and a warm start during hold still loads it
    def held(b, cycle, at=bench.cycle + 5):
        b.ctrl = (True, True, False)
        if cycle == at:
            b.pulses = {"warm_start": 1}
            b.age = 0

    await bench.run(12, channel, control=held)
    assert bench.model.saved == saved
    assert bench.model.nco_freq() == warm_extrapolate(saved[0], saved[2], 0, RATE_FULL) >> 24 & 0xFFFFFF


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def warm_start_static_offset(dut):
    """Warm starts after ages of 1e4 and 1e6 cycles on a static offset land within 20 MHz and relock."""
    bench = Bench(dut)
    await bench.start()
    for rate, hz in ((RATE_FULL, 1.3e9), (RATE_QUARTER, 0.7e9)):
        bench.cfg = (rate, QPSK, 6)
        offset = hz / SYMBOL_RATE[rate]
        channel = Channel(bench.lanes, seed=95 + rate, offset_hz=hz, esn0_db=12.0, rate=rate)
        origin = bench.cycle

        def lock(b, cycle, origin=origin):
            b.ctrl = (True, False, cycle < origin + 4)
            if cycle == origin + 2500:
                b.pulses = {"snapshot": 1}
            if cycle == origin + 2501:
                b.pulses = {"promote": 1}

        await bench.run(2510, channel, bubbles=0.05 if rate else FULL_RATE_BUBBLES, control=lock)
        assert bench.model.freq_locked
        for age in (10 ** 4, 10 ** 6):
            start = bench.cycle + 100

            def fade(b, cycle, start=start, age=age):
                b.ctrl = (cycle >= start, cycle < start, False)
                if cycle == start:
                    b.pulses = {"warm_start": 1}
                    b.age = age

            await bench.run(108, channel, bubbles=0.05 if rate else FULL_RATE_BUBBLES, control=fade)
            error = (signed_offset(bench.model.nco_freq()) - offset) * SYMBOL_RATE[rate]
            await bench.run(256, channel, bubbles=0.05 if rate else FULL_RATE_BUBBLES, control=fade)
            lock_at = bench.lock_cycle(since=start)
            dut._log.info("%.2f GBd, age %d: loaded %+.2f MHz from the offset, locked %s cycles after warm_start",
                          SYMBOL_RATE[rate] / 1e9, age, error / 1e6, None if lock_at is None else lock_at - start)
            assert abs(error) < 20e6 and lock_at is not None and lock_at - start <= 256


# Warm budget of fine frequency and the DD switch, in cycles
STEP_PULL_IN_BUDGET = 384
STEP_HZ = 20e6


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def pull_in_20mhz_step(dut):
    """A 20 MHz step in lock settles to within a tenth of the step in the same cycles at every rate."""
    bench = Bench(dut)
    await bench.start()
    settled = {}
    for rate in (RATE_FULL, RATE_HALF, RATE_QUARTER):
        bench.cfg = (rate, QPSK, 6)
        bubbles = 0.05 if rate else FULL_RATE_BUBBLES
        channel = Channel(bench.lanes, seed=120 + rate, offset_hz=300e6, esn0_db=None, rate=rate)
        origin = bench.cycle

        def cold_then_run(b, cycle, origin=origin):
            b.ctrl = (True, False, cycle < origin + 4)

        await bench.run(3000, channel, bubbles=bubbles, control=cold_then_run)
        assert bench.model.freq_locked, f"rate mode {rate}: not locked before the step"

        # noise-free symbols, so that the response itself is measured
        step = bench.cycle
        channel.offset += STEP_HZ / SYMBOL_RATE[rate]
        await bench.run(1024, channel, bubbles=bubbles)
        residual = np.array([((f - t + 0.5) % 1.0 - 0.5) * SYMBOL_RATE[rate]
                             for c, f, t, _, _ in bench.history if c >= step])
        outside = np.nonzero(np.abs(residual) > STEP_HZ / 10)[0]
        settled[rate] = int(outside[-1]) + 1 if len(outside) else 0
        dut._log.info("%.2f GBd: 20 MHz step settled within 2 MHz %d cycles after the step, peak residual %.1f MHz",
                      SYMBOL_RATE[rate] / 1e9, settled[rate], np.max(np.abs(residual)) / 1e6)
    late = {rate: cycles for rate, cycles in settled.items() if cycles > STEP_PULL_IN_BUDGET}
    assert not late, f"settled after the {STEP_PULL_IN_BUDGET}-cycle budget: {late}"


# Doppler-rate readout in 2^-48 turn per symbol per cycle, on windows of 2^13 cycles here
RATE_LSB = 2.0 ** -48
SHORT_WINDOW = 13
RATE_READ_MAX = (1 << 23) - 1


def readout(bench):
    value = read(bench.dut.doppler_rate)
    return value - (1 << 24) if value >> 23 else value


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def doppler_readout_ramp(dut):
    """A falling ramp of 200 GHz/s reads its slope within 2% from the second window after lock on."""
    bench = Bench(dut)
    bench.window = SHORT_WINDOW
    await bench.start()
    channel = Channel(bench.lanes, seed=130, offset_hz=300e6, ramp_hz_per_s=-2e11, esn0_db=20.0)
    expected = channel.ramp / RATE_LSB
    reads = []

    def collect(b, cycle):
        if b.model.rate_windows > len(reads):
            reads.append((cycle, readout(b)))

    await bench.run(1500 + 3 * (1 << SHORT_WINDOW), channel, control=collect)
    lock = bench.lock_cycle()
    dut._log.info("lock at %s, readouts %s, expected %.0f", lock, reads, expected)
    assert lock is not None and lock < 1500
    assert len(reads) >= 2, "fewer than two readouts"
    assert reads[0][0] >= lock + 2 * (1 << SHORT_WINDOW), "a readout from the priming window"
    for cycle, value in reads:
        assert abs(value / expected - 1) < 0.02, f"cycle {cycle}: readout {value}, expected {expected:.0f}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def doppler_readout_rules(dut):
    """Saturation, a hold that abandons the window, a window change, freq_run low and a cold start."""
    bench = Bench(dut)
    bench.window = SHORT_WINDOW
    await bench.start()

    # 1 THz/s lies beyond the 24-bit range (4.4e11 Hz/s at 30.72 GBd)
    channel = Channel(bench.lanes, seed=131, offset_hz=300e6, ramp_hz_per_s=1e12, esn0_db=20.0)
    while bench.model.rate_windows == 0:
        await bench.run(256, channel)
        assert bench.cycle < 1500 + 2 * (1 << SHORT_WINDOW) + 256, "no readout"
    assert readout(bench) == RATE_READ_MAX

    # a hold early in a window abandons it: nothing is published at its end, and the value is kept
    start = bench.cycle + 512
    window_end = start - 512 - bench.model.rate_count + (1 << SHORT_WINDOW)

    def hold(b, cycle):
        b.ctrl = (True, start <= cycle < start + 300, False)

    await bench.run(window_end + 64 - bench.cycle, channel, control=hold)
    assert bench.model.rate_windows == 1 and readout(bench) == RATE_READ_MAX
    assert not bench.model.rate_primed

    # a new window length restarts, and so does freq_run low; values out of range are clamped
    bench.window = SHORT_WINDOW + 1
    await bench.run(2, channel)
    assert bench.model.rate_count <= 1
    bench.window = SHORT_WINDOW
    await bench.run(600, channel)
    count = bench.model.rate_count
    bench.window = 3
    await bench.run(2, channel)
    assert bench.model.rate_count == count + 2, "a window below 13 is not taken as 13"
    bench.window = 31
    await bench.run(2, channel)
    assert bench.model.rate_count <= 1 and bench.model.rate_window == 26
    bench.window = SHORT_WINDOW
    await bench.run(600, channel)
    stop = bench.cycle

    def stopped(b, cycle):
        b.ctrl = (not stop <= cycle < stop + 3, False, False)

    await bench.run(4, channel, control=stopped)
    assert bench.model.rate_count == 0

    # a cold start clears the readout
    cold = bench.cycle

    def cold_start(b, cycle):
        b.ctrl = (True, False, cycle == cold)

    await bench.run(4, channel, control=cold_start)
    assert readout(bench) == 0
