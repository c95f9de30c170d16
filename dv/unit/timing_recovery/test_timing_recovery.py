"""Timing recovery against its bit-exact model, every output compared in every cycle."""

import os
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, with_timeout

sys.path.insert(0, os.path.dirname(__file__))
from tr_model import TimingRecoveryModel, integ_shift, prop_shift  # noqa: E402
from tr_stimulus import QpskSource  # noqa: E402

CLOCK_NS = 2
SAMPLE_W = 10
SAMPLE_MASK = (1 << SAMPLE_W) - 1
FLAG_SAT = 1
FLAG_LOW_POWER = 2
FLAGS_W = 9
LONG = os.environ.get("SCV_TR_LONG", "0") == "1"
BASE_CYCLES = int(os.environ.get("SCV_TR_CYCLES", 25000 if LONG else 3000))


def pack(values, width):
    """Pack a flat sequence of unsigned fields, element 0 in the low bits."""
    word = 0
    for value in reversed(values):
        word = (word << width) | int(value)
    return word


def unpack(word, width, count):
    mask = (1 << width) - 1
    out = np.empty(count, dtype=np.int64)
    for index in range(count):
        out[index] = word & mask
        word >>= width
    return out


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.par = int(dut.ADC_PAR.value)
        self.lanes = self.par // 2 + 1
        self.model = TimingRecoveryModel(self.par)
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.compared = 0
        self.valid_blocks = 0
        self.locked_cycles = 0
        self.compare_from = None

    async def start(self):
        self.drive_idle()
        self.dut.rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        for _ in range(3):
            await self.step(rst_n=False, valid=False)

    def drive_idle(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.in_sat.value = 0
        dut.in_low_power.value = 0
        dut.timing_gain.value = 6
        dut.agc_target.value = 64
        dut.rate.value = 0
        dut.timing_run.value = 1
        dut.hold.value = 0
        dut.cold_start.value = 0
        dut.warm_start.value = 0
        dut.snapshot.value = 0
        dut.promote.value = 0

    def check_outputs(self):
        dut = self.dut
        valid, tag, data, sat, low, locked = self.model.outputs()
        got_valid = int(dut.out_valid.value)
        where = f"cycle {self.cycle}"
        assert got_valid == int(valid), f"{where}: out_valid {got_valid}, model {int(valid)}"
        assert int(dut.timing_locked.value) == int(locked), f"{where}: timing_locked differs from model"
        assert int(dut.out_extra_zero.value) == 1, f"{where}: phase or decision not zero"
        got_step = dut.step.value.to_signed()
        assert got_step == self.model.step, f"{where}: step {got_step}, model {self.model.step}"
        self.locked_cycles += int(locked)
        if not valid:
            return
        self.valid_blocks += 1
        assert int(dut.out_tag.value) == tag, f"{where}: tag {int(dut.out_tag.value)}, model {tag}"
        fields = unpack(dut.out_data.value.to_unsigned(), SAMPLE_W, 2 * self.lanes * 4)
        fields = np.where(fields >= 512, fields - 1024, fields).reshape(2, self.lanes, 2, 2)
        if not np.array_equal(fields, data):
            bad = np.argwhere(fields != data)[0]
            raise AssertionError(f"{where}: sample {tuple(bad)} is {fields[tuple(bad)]}, model {data[tuple(bad)]}")
        flags = unpack(dut.out_flags.value.to_unsigned(), FLAGS_W, 2 * self.lanes).reshape(2, self.lanes)
        assert np.array_equal((flags & FLAG_SAT) != 0, sat), f"{where}: sat flags differ"
        assert np.array_equal((flags & FLAG_LOW_POWER) != 0, low), f"{where}: low-power flags differ"
        assert np.all((flags & ~(FLAG_SAT | FLAG_LOW_POWER)) == 0), f"{where}: unexpected flags"
        self.compared += 1

    async def step(self, rst_n=True, valid=False, code=None, sat=None, low=None, run=True, hold=False,
                   cold=False, gain=6, rate=0, warm=False, snapshot=False, promote=False, target=64):
        """One cycle: compare the outputs, drive the inputs, advance the model, wait for the next cycle."""
        await FallingEdge(self.dut.clk)
        if self.compare_from is not None and self.cycle >= self.compare_from:
            self.check_outputs()
        dut = self.dut
        dut.rst_n.value = int(rst_n)
        dut.in_valid.value = int(valid)
        if valid:
            dut.in_data.value = pack((code & SAMPLE_MASK).reshape(-1), SAMPLE_W)
            dut.in_sat.value = pack(sat.reshape(-1), 1)
            dut.in_low_power.value = pack(low, 1)
        dut.timing_run.value = int(run)
        dut.hold.value = int(hold)
        dut.cold_start.value = int(cold)
        dut.warm_start.value = int(warm)
        dut.snapshot.value = int(snapshot)
        dut.promote.value = int(promote)
        dut.timing_gain.value = gain
        dut.agc_target.value = target
        dut.rate.value = rate
        self.model.cycle(self.cycle, rst_n, valid, code, sat, low, run=run, hold=hold, cold=cold, gain=gain,
                         rate=rate, warm=warm, snapshot=snapshot, promote=promote, agc_target=target)
        if not rst_n and self.compare_from is None:
            self.compare_from = self.cycle + 1
        self.cycle += 1

    def report(self, name):
        self.dut._log.info(
            f"{name}: {self.cycle} cycles, {self.compared} output blocks compared, "
            f"{self.model.symbols_in} symbols in, {self.model.symbols_out} out, "
            f"locked in {self.locked_cycles} cycles, counts {np.bincount(self.model.block_counts)[-3:]}")


def expected_symbols(source, samples):
    """Symbols the transmitter sent during the given number of samples."""
    return samples * 0.5 * (1.0 + source.ppm * 1e-6)


async def run_traffic(bench, source, cycles, cadence=1, rate=0, controls=None, low_rate=0.0):
    """Drive valid blocks every cadence cycles; controls(t) returns a dict of control overrides."""
    start_in = bench.model.symbols_in
    blocks = 0
    for local in range(cycles):
        valid = local % cadence == 0
        kwargs = {"rate": rate}
        if controls is not None:
            kwargs.update(controls(local))
        if valid and kwargs.get("rst_n", True):
            code, sat = source.samples(bench.par)
            low = bench.rng.random(bench.par) < low_rate
            await bench.step(valid=True, code=code, sat=sat, low=low, **kwargs)
            blocks += 1
        else:
            await bench.step(valid=False, **kwargs)
    return bench.model.symbols_in - start_in, blocks


async def ppm_case(dut, name, seed, ppm, delay, jitter=0.0):
    bench = Bench(dut, seed)
    await bench.start()
    source = QpskSource(bench.rng, ppm=ppm, delay=delay, jitter=jitter, jitter_period=20000.0, noise_rms=8.0)

    # Acquire, then count symbols against the transmitter over the rest of the run
    await run_traffic(bench, source, 600)
    fill_before = bench.model.fill
    symbols, blocks = await run_traffic(bench, source, BASE_CYCLES - 600)
    sent = expected_symbols(source, blocks * bench.par)
    bench.report(name)
    dut._log.info(f"{name}: {symbols} symbols placed against {sent:.2f} sent")
    assert abs(symbols - sent) < 1.5, f"{name}: {symbols} symbols placed, {sent:.2f} sent (slip)"
    in_flight = sum(block.data.shape[1] for block in bench.model.arrivals.values())
    assert bench.model.symbols_out + bench.model.fill + in_flight == bench.model.symbols_in
    pending = bench.lanes if bench.model.out_valid else 0
    assert bench.valid_blocks * bench.lanes == bench.model.symbols_out - pending, \
        "symbol count of the design differs from the model"
    assert bench.model.symbols_out >= fill_before
    assert bench.locked_cycles > 0, f"{name}: never locked"


def watchdog(cycles):
    return (cycles + 2000) * CLOCK_NS


@cocotb.test()
async def ppm_zero(dut):
    await with_timeout(ppm_case(dut, "ppm_zero", 11, 0.0, 0.37), watchdog(BASE_CYCLES), "ns")


@cocotb.test()
async def ppm_plus(dut):
    await with_timeout(ppm_case(dut, "ppm_plus", 12, 50.0, 0.81), watchdog(BASE_CYCLES), "ns")


@cocotb.test()
async def ppm_minus(dut):
    await with_timeout(ppm_case(dut, "ppm_minus", 13, -50.0, 0.12), watchdog(BASE_CYCLES), "ns")


@cocotb.test()
async def jitter(dut):
    await with_timeout(ppm_case(dut, "jitter", 14, 30.0, 0.55, jitter=0.05), watchdog(BASE_CYCLES), "ns")


async def controls_case(dut):
    bench = Bench(dut, 21)
    await bench.start()
    source = QpskSource(bench.rng, ppm=-40.0, delay=0.3, noise_rms=8.0, amplitude=150.0, clip=260)

    def controls(t):
        return {
            "hold": 800 <= t < 1200,
            "cold": 1400 <= t < 1403 or t == 2500,
            "run": not (1800 <= t < 2000),
            "gain": 7 if t >= 2200 else 6,
        }

    await run_traffic(bench, source, 3000, controls=controls, low_rate=0.02)
    bench.report("controls")
    assert bench.compared > 2000


@cocotb.test()
async def controls(dut):
    await with_timeout(controls_case(dut), watchdog(3000), "ns")


async def reset_case(dut):
    bench = Bench(dut, 31)
    await bench.start()
    source = QpskSource(bench.rng, ppm=50.0, delay=0.6, noise_rms=8.0)

    def controls(t):
        return {"rst_n": not (1000 <= t < 1004)}

    await run_traffic(bench, source, 3000, controls=controls)
    bench.report("reset_mid")
    assert bench.compared > 2000


@cocotb.test()
async def reset_mid(dut):
    await with_timeout(reset_case(dut), watchdog(3000), "ns")


async def half_rate_case(dut):
    bench = Bench(dut, 41)
    await bench.start()
    source = QpskSource(bench.rng, ppm=25.0, delay=0.2, noise_rms=8.0)
    await run_traffic(bench, source, 3000, cadence=2, rate=1)
    bench.report("half_rate")
    assert bench.compared > 1000
    assert bench.locked_cycles > 0


@cocotb.test()
async def half_rate(dut):
    await with_timeout(half_rate_case(dut), watchdog(3000), "ns")


async def warm_start_case(dut):
    bench = Bench(dut, 51)
    await bench.start()
    source = QpskSource(bench.rng, ppm=50.0, delay=0.45, noise_rms=8.0)
    trace = []

    def controls(t):
        trace.append((t, bench.model.integ, bench.model.saved_integ, bench.model.step, bench.model.locked))
        return {
            "snapshot": t in (1500, 1700),
            "promote": t in (1600, 1700),
            "cold": t == 1800,
            "hold": 1900 <= t < 1950,
            "warm": t in (2000, 2600),
            "run": not (2600 <= t < 2700),
        }

    await run_traffic(bench, source, 3000, controls=controls)
    bench.report("warm_start")
    at = {t: (integ, saved, step, locked) for t, integ, saved, step, locked in trace}

    # The saved copy is the snapshot of cycle 1500, promoted in 1600 and kept through 1700 and the cold start
    integ_1500 = at[1500][0]
    assert abs(integ_1500) > 1000, f"integrator {integ_1500} has not learned the +50 ppm offset"
    assert at[1601][1] == integ_1500 and at[1701][1] == integ_1500 and at[1999][1] == integ_1500
    assert at[1801][0] == 0 and at[1801][2] == 0, "cold start did not clear the loop"
    assert at[2001][0] == integ_1500 and at[2001][2] == integ_1500 >> 8, "warm start did not load the saved copy"
    assert not at[2001][3], "lock flag survived the warm start"
    assert at[2601][0] == integ_1500, "second warm start did not reload the saved copy"
    relock = next(t for t in range(2001, 2600) if at[t][3]) - 2000
    dut._log.info(f"warm_start: locked {relock} cycles after the warm start")
    assert relock <= 384, f"timing lock {relock} cycles after a warm start"
    assert bench.compared > 2000


@cocotb.test()
async def warm_start(dut):
    await with_timeout(warm_start_case(dut), watchdog(3000), "ns")


# Budgets in cycles of the full-size build. The reduced build keeps 32-update lock windows in every
# mode (256 symbols at least), so its warm lock at /2 and /4 is held only to the cold budget.
COLD_BUDGET = 2048
WARM_BUDGET = 384
FULL_SIZE_PAR = 128


async def lock_time_case(dut, name, rate, seed, ppm, delay, carrier=0.0):
    """Cold lock, then a fade under hold after which the symbol phase has moved by 0.4 symbol, and
    a warm start from the integrator saved in lock. Both lock times are counted in cycles."""
    bench = Bench(dut, seed)
    await bench.start()
    cadence = 1 << rate
    source = QpskSource(bench.rng, ppm=ppm, delay=delay, noise_rms=8.0, carrier=carrier)

    async def run_until_locked(budget, **controls):
        for local in range(budget):
            valid = bench.cycle % cadence == 0
            if valid:
                code, sat = source.samples(bench.par)
                await bench.step(valid=True, code=code, sat=sat, low=np.zeros(bench.par, bool), rate=rate,
                                 **controls)
            else:
                await bench.step(valid=False, rate=rate, **controls)
            controls = {}
            if bench.model.locked:
                return local + 1
        return None

    cold = await run_until_locked(COLD_BUDGET + 1)
    assert cold is not None, f"{name}: no timing lock within {COLD_BUDGET} cycles of the cold start"
    await run_traffic(bench, source, 256, cadence=cadence, rate=rate)
    await run_traffic(bench, source, 2, cadence=cadence, rate=rate,
                      controls=lambda t: {"snapshot": t == 0, "promote": t == 1})
    await run_traffic(bench, source, 300, cadence=cadence, rate=rate, controls=lambda t: {"hold": True})
    source.delay += 0.4
    warm_budget = WARM_BUDGET if bench.par == FULL_SIZE_PAR or rate == 0 else COLD_BUDGET
    warm = await run_until_locked(warm_budget + 1, warm=True)
    bench.report(name)
    dut._log.info(f"{name}: cold lock after {cold} cycles, warm lock after {warm} cycles")
    assert warm is not None, f"{name}: no timing lock within {warm_budget} cycles of the warm start"
    assert bench.compared > 100


@cocotb.test()
async def lock_time_full(dut):
    await with_timeout(lock_time_case(dut, "lock_time_full", 0, 61, 40.0, 0.3), watchdog(5000), "ns")


@cocotb.test()
async def lock_time_half(dut):
    await with_timeout(lock_time_case(dut, "lock_time_half", 1, 62, -40.0, 0.7), watchdog(5000), "ns")


@cocotb.test()
async def lock_time_quarter(dut):
    await with_timeout(lock_time_case(dut, "lock_time_quarter", 2, 63, 40.0, 0.1), watchdog(5000), "ns")


@cocotb.test()
async def lock_time_quarter_offset(dut):
    """The /4 lock times with a 2.5 GHz carrier offset at 7.68 GBd, where the detector gain is about halved."""
    await with_timeout(lock_time_case(dut, "lock_time_quarter_offset", 2, 64, -40.0, 0.5, carrier=2.5e9 / 7.68e9),
                       watchdog(5000), "ns")


async def quarter_rate_case(dut):
    bench = Bench(dut, 42)
    await bench.start()
    source = QpskSource(bench.rng, ppm=-25.0, delay=0.6, noise_rms=8.0)
    await run_traffic(bench, source, 3000, cadence=4, rate=2)
    bench.report("quarter_rate")
    assert bench.compared > 500
    assert bench.locked_cycles > 0


@cocotb.test()
async def quarter_rate(dut):
    await with_timeout(quarter_rate_case(dut), watchdog(3000), "ns")


async def rate_change_case(dut):
    bench = Bench(dut, 71)
    await bench.start()
    source = QpskSource(bench.rng, ppm=20.0, delay=0.45, noise_rms=8.0)

    # each change comes with a cold start, as in the chain, except the last
    segments = ((0, 300, True), (2, 500, True), (1, 400, True), (0, 300, True), (1, 400, False))
    for rate, cycles, cold in segments:
        def controls(t, cold=cold):
            return {"cold": cold and t == 0}

        await run_traffic(bench, source, cycles, cadence=1 << rate, rate=rate, controls=controls)
    await run_traffic(bench, source, 40, cadence=2, rate=1)
    bench.report("rate_change")

    # blocks in flight at each change never reached the buffer
    in_flight = sum(block.data.shape[1] for block in bench.model.arrivals.values())
    dropped = bench.model.symbols_in - bench.model.symbols_out - bench.model.fill - in_flight
    dut._log.info(f"rate_change: {dropped} symbols dropped over four changes")
    assert dropped > 0
    assert bench.compared > 900


@cocotb.test()
async def rate_change(dut):
    """Rate changes with and without a cold start under traffic, against the model in every cycle."""
    await with_timeout(rate_change_case(dut), watchdog(2000), "ns")


async def tracking_gains_case(dut):
    bench = Bench(dut, 81)
    await bench.start()
    source = QpskSource(bench.rng, ppm=30.0, delay=0.65, noise_rms=20.0)

    # step in lock at full rate, then at /4 after a cold start, over the same cycles
    spread = {}
    for rate in (0, 2):
        steps = []

        def controls(t):
            return {"cold": t == 0}

        await run_traffic(bench, source, 1200, cadence=1 << rate, rate=rate, controls=controls)
        assert bench.model.locked, f"rate code {rate}: not locked after 1,200 cycles"
        for local in range(1600):
            valid = local % (1 << rate) == 0
            if valid:
                code, sat = source.samples(bench.par)
                await bench.step(valid=True, code=code, sat=sat, low=np.zeros(bench.par, bool), rate=rate)
            else:
                await bench.step(valid=False, rate=rate)
            if bench.model.locked:
                steps.append(bench.model.step)
        spread[rate] = float(np.std(steps))
    bench.report("tracking_gains")
    dut._log.info(f"tracking_gains: rms of d in lock {spread[0]:.0f} at full rate, {spread[2]:.0f} at /4")
    assert spread[2] < 1.5 * spread[0], f"d in lock at /4 spreads {spread[2]:.0f} against {spread[0]:.0f} at full rate"


@cocotb.test()
async def tracking_gains(dut):
    """In lock the loop runs at the full-rate gains, so d spreads no more at /4 than at full rate."""
    await with_timeout(tracking_gains_case(dut), watchdog(6000), "ns")


# Gain targets with the timing gains either side of the default: both ends of the target range and
# the rounding bounds either side of 76.5. Source amplitude 110 stands for target 64.
TARGET_CASES = [(45, 5), (45, 7), (76, 5), (76, 7), (77, 5), (77, 7), (90, 5), (90, 7)]


async def target_gains_case(dut):
    bench = Bench(dut, 91)
    await bench.start()
    nominal = bench.par // 2
    base = 2 * (nominal.bit_length() - 1) + 5
    for target, gain in TARGET_CASES:
        k = {45: -1, 76: 0, 77: 1, 90: 1}[target]
        assert prop_shift(nominal, gain, 0, target) == base - gain + k
        assert integ_shift(nominal, gain, 0, target) == base + 5 - 2 * gain + k
        source = QpskSource(bench.rng, ppm=40.0, delay=0.35, noise_rms=8.0, amplitude=110.0 * target / 64)

        def controls(t, gain=gain, target=target):
            return {"cold": t == 0, "gain": gain, "target": target}

        await run_traffic(bench, source, 500, controls=controls)
    bench.report("target_gains")


@cocotb.test()
async def target_gains(dut):
    """Loop shifts follow the gain target at gains either side of the default, step for step."""
    await with_timeout(target_gains_case(dut), watchdog(4000 + 500 * len(TARGET_CASES)), "ns")

