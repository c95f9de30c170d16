"""Unit tests of scv_ingest against the cycle model."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ingest_model import LANES, IngestModel

SAMPLE_W = 10
MAX_CYCLES = int(os.environ.get("SCV_TIMEOUT_CYCLES", "20000"))


def pack_codes(codes):
    return int.from_bytes(np.asarray(codes, dtype=np.int64).astype(np.uint8).tobytes(), "little")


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
        self.model = IngestModel(self.par)
        self.cycles = 0
        self.checked = 0
        self.compare = False
        self.skew_int = [0] * LANES
        self.skew_frac = [0] * LANES
        self.hold = 0
        self.outputs = []
        dut.rst_n.value = 0
        dut.adc_valid.value = 0
        dut.hold.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))

    def read_outputs(self):
        dut = self.dut
        valid = int(dut.out_valid.value)
        data = unpack(dut.out_data.value.to_unsigned(), LANES * self.par, SAMPLE_W, True)
        sat = unpack(dut.out_sat.value.to_unsigned(), LANES * self.par, 1, False)
        counts = unpack(dut.clip_count.value.to_unsigned(), LANES, 16, False)
        return {
            "valid": valid,
            "data": data.reshape(LANES, self.par),
            "sat": sat.reshape(LANES, self.par).astype(bool),
            "low_power": int(dut.out_low_power.value.to_unsigned()),
            "clip_count": [int(c) for c in counts],
            "clip_event": int(dut.clip_event.value),
        }

    async def cycle(self, codes=None, valid=None, rst_n=1):
        """Drive one cycle; returns the DUT outputs visible in it."""
        self.cycles += 1
        assert self.cycles <= MAX_CYCLES, "cycle watchdog expired"
        await FallingEdge(self.dut.clk)
        got = self.read_outputs()
        if codes is None:
            codes = np.zeros((LANES, self.par), dtype=np.int64)
        valid = int(codes is not None) if valid is None else int(valid)
        dut = self.dut
        dut.rst_n.value = rst_n
        dut.adc_valid.value = valid
        dut.adc_data.value = pack_codes(codes)
        dut.skew_int.value = sum(s << (4 * lane) for lane, s in enumerate(self.skew_int))
        dut.skew_frac.value = sum(f << (2 * lane) for lane, f in enumerate(self.skew_frac))
        dut.hold.value = self.hold
        expected = self.model.step(rst_n, valid, codes, self.skew_int, self.skew_frac, self.hold)
        if self.compare:
            self.check(got, expected)
        if not rst_n:
            self.compare = True
        self.outputs.append(got)
        return got

    def check(self, got, expected):
        cycle = self.cycles
        assert got["valid"] == expected["valid"], f"cycle {cycle}: out_valid {got['valid']}"
        assert got["low_power"] == 0, f"cycle {cycle}: low_power set"
        assert got["clip_count"] == expected["clip_count"], (
            f"cycle {cycle}: clip_count {got['clip_count']} expected {expected['clip_count']}")
        assert got["clip_event"] == expected["clip_event"], f"cycle {cycle}: clip_event"
        if expected["valid"]:
            mismatch = np.argwhere(got["data"] != expected["data"])
            assert mismatch.size == 0, (
                f"cycle {cycle}: {len(mismatch)} samples differ, first at lane/sample "
                f"{mismatch[0]}: {got['data'][tuple(mismatch[0])]} expected "
                f"{expected['data'][tuple(mismatch[0])]}")
            assert np.array_equal(got["sat"], expected["sat"]), f"cycle {cycle}: sat flags differ"
            self.checked += 1

    async def reset(self, cycles=4, traffic=None):
        for _ in range(cycles):
            await self.cycle(traffic() if traffic else None, valid=1 if traffic else 0, rst_n=0)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle(None, valid=0)


def random_codes(rng, par, scale=30.0, dc=(0, 0, 0, 0), skew=(0.0, 0.0)):
    noise = rng.normal(0.0, scale, size=(LANES, par))
    for pol in range(2):
        noise[2 * pol + 1] = skew[pol] * noise[2 * pol] + np.sqrt(1 - skew[pol] ** 2) * noise[2 * pol + 1]
    codes = np.rint(noise + np.asarray(dc, dtype=float)[:, None])
    return np.clip(codes, -128, 127).astype(np.int64)


def valid_blocks(bench, first, last):
    return [o for o in bench.outputs[first:last] if o["valid"]]


@cocotb.test()
async def test_reset_and_first_cycle(dut):
    """Random start, reset under traffic, a valid block in the first cycle after each reset."""
    rng = np.random.default_rng(11)
    bench = Bench(dut)
    par = bench.par
    await bench.reset(4, traffic=lambda: random_codes(rng, par))
    for index in range(200):
        await bench.cycle(random_codes(rng, par), valid=rng.random() < 0.8 or index == 0)
    await bench.reset(3, traffic=lambda: random_codes(rng, par))
    for index in range(4):
        got = await bench.cycle(random_codes(rng, par), valid=1)
        assert not got["valid"], "output valid right after reset"
        if index == 0:
            assert got["clip_count"] == [0] * LANES, "clip counters not cleared by reset"
    for _ in range(100):
        await bench.cycle(random_codes(rng, par), valid=rng.random() < 0.8)
    assert bench.checked > 200


@cocotb.test()
async def test_deskew(dut):
    """Every integer and quarter delay, across block boundaries, with the loops held at zero."""
    rng = np.random.default_rng(12)
    bench = Bench(dut)
    par = bench.par
    bench.hold = 1
    await bench.reset()
    combos = [(delay, frac) for delay in range(16) for frac in range(4)]
    rng.shuffle(combos)
    for segment in range(16):
        chosen = combos[4 * segment: 4 * segment + 4]
        bench.skew_int = [c[0] for c in chosen]
        bench.skew_frac = [c[1] for c in chosen]
        stream = []
        first = len(bench.outputs)
        for index in range(12):
            codes = random_codes(rng, par, scale=25.0)
            codes[rng.random(codes.shape) < 0.01] = 127
            valid = index < 2 or rng.random() < 0.8
            if valid:
                stream.append(codes)
            await bench.cycle(codes, valid=valid)
        await bench.idle(7)
        # Independent check on the stream: sample k of a lane is x(k - 1 - d - f/4), four
        # times the code, from a cubic Lagrange fit over the four nearest samples
        outputs = np.concatenate([o["data"] for o in valid_blocks(bench, first, None)], axis=1)
        codes = np.concatenate(stream, axis=1).astype(float)
        for lane, (delay, frac) in enumerate(chosen):
            mu = 1.0 - frac / 4.0
            weights = [-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                       -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6]
            for k in range(delay + 3 + par, codes.shape[1]):
                base = k - 1 - delay
                reference = 4 * sum(w * codes[lane, base - 2 + j] for j, w in enumerate(weights))
                reference = min(max(reference, -512), 511)
                assert abs(outputs[lane, k] - reference) <= 0.5, (
                    f"lane {lane} delay {delay} frac {frac} sample {k}: "
                    f"{outputs[lane, k]} against {reference:.2f}")
    assert bench.checked >= 16 * 9


@cocotb.test()
async def test_dc_removal(dut):
    """DC loop converges on every lane, freezes on hold, and converges again after it."""
    rng = np.random.default_rng(13)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    offsets = np.array([20, -15, 7, -30])
    for _ in range(1200):
        await bench.cycle(random_codes(rng, par, scale=20.0, dc=offsets))
    means = np.mean([o["data"] for o in bench.outputs[-400:]], axis=(0, 2))
    assert np.all(np.abs(means) < 4), f"DC not removed: {means}"

    bench.hold = 1
    mark = len(bench.outputs)
    for _ in range(200):
        await bench.cycle(random_codes(rng, par, scale=20.0, dc=offsets + 10))
    means = np.mean([o["data"] for o in valid_blocks(bench, mark + 20, None)], axis=(0, 2))
    assert np.all(np.abs(means - 40) < 6), f"DC estimate moved on hold: {means}"

    bench.hold = 0
    for _ in range(1000):
        await bench.cycle(random_codes(rng, par, scale=20.0, dc=offsets + 10))
    means = np.mean([o["data"] for o in bench.outputs[-400:]], axis=(0, 2))
    assert np.all(np.abs(means) < 4), f"DC not removed after hold: {means}"
    dut._log.info("residual DC per lane in quarter codes: %s", np.round(means, 2))


@cocotb.test()
async def test_orthogonalization(dut):
    """Q is made uncorrelated with I from a given skew, and the coefficient freezes on hold."""
    rng = np.random.default_rng(14)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    skew = (0.35, -0.25)

    def correlation(blocks):
        data = np.concatenate([o["data"] for o in blocks], axis=1).astype(float)
        return [np.corrcoef(data[2 * pol], data[2 * pol + 1])[0, 1] for pol in range(2)]

    for _ in range(1500):
        await bench.cycle(random_codes(rng, par, scale=30.0, skew=skew))
    settled = correlation(bench.outputs[-300:])
    assert all(abs(c) < 0.03 for c in settled), f"I/Q still correlated: {settled}"

    bench.hold = 1
    mark = len(bench.outputs)
    for _ in range(300):
        await bench.cycle(random_codes(rng, par, scale=30.0, skew=(0.0, 0.0)))
    held = correlation(bench.outputs[mark + 20:])
    assert held[0] < -0.25 and held[1] > 0.15, f"coefficient moved on hold: {held}"
    dut._log.info("correlation settled %s, held with the skew removed %s", settled, held)


@cocotb.test()
async def test_clip(dut):
    """Clip flags and counts, a full-scale clipped burst at the edge of a fade, counter wrap."""
    rng = np.random.default_rng(15)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    accepted = np.zeros(LANES, dtype=np.int64)

    async def send(codes, valid=1):
        if valid:
            accepted[:] += ((codes == 127) | (codes == -128)).sum(axis=1)
        await bench.cycle(codes, valid=valid)

    for _ in range(100):
        codes = random_codes(rng, par, scale=40.0)
        await send(codes, valid=rng.random() < 0.8)
    for _ in range(50):
        await send(random_codes(rng, par, scale=1.0))
    mark = len(bench.outputs)
    for _ in range(60):
        await send(np.where(rng.random((LANES, par)) < 0.5, 127, -128))
    await bench.idle(8)
    burst_blocks = valid_blocks(bench, mark + 8, mark + 60)
    assert all(o["sat"].all() for o in burst_blocks), "sample inside the burst not flagged"
    assert bench.outputs[-1]["clip_count"] == [int(a) & 0xFFFF for a in accepted]

    # Wrap: one lane clipped on every sample until its counter passes 2**16
    lane_codes = np.zeros((LANES, par), dtype=np.int64)
    lane_codes[2] = 127
    for _ in range((1 << 16) // par + 16):
        await send(lane_codes)
    await bench.idle(8)
    counts = bench.outputs[-1]["clip_count"]
    assert counts == [int(a) & 0xFFFF for a in accepted], f"{counts} against {accepted}"
    assert accepted[2] > 1 << 16


@cocotb.test()
async def test_random_traffic(dut):
    """Bubbles, hold, skew changes, clipping, DC and I/Q skew together, with a reset midway."""
    rng = np.random.default_rng(16)
    bench = Bench(dut)
    par = bench.par
    await bench.reset()
    for index in range(1600):
        if index % 100 == 0:
            bench.skew_int = [int(v) for v in rng.integers(0, 16, LANES)]
            bench.skew_frac = [int(v) for v in rng.integers(0, 4, LANES)]
        if index % 37 == 0:
            bench.hold = int(rng.random() < 0.3)
        if index == 800:
            await bench.reset(2, traffic=lambda: random_codes(rng, par))
        codes = random_codes(rng, par, scale=50.0, dc=(10, -5, 3, 0), skew=(0.2, 0.1))
        await bench.cycle(codes, valid=rng.random() < 0.7)
    assert bench.checked > 1000
