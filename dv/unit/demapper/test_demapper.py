"""Unit tests of the soft demapper against its reference model."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from demapper_model import DemapperModel

FRAME_LEN = 4096
TRAIN_LEN = 64
SPACING = 32
PAYLOAD = 3906
SYM_W = 10
WATCHDOG = int(os.environ.get("SCV_TIMEOUT_CYCLES", "200000"))
FLAG_BITS = {"sat": 0, "low_power": 1, "training": 2, "pilot": 3, "payload": 4, "erased": 5, "first": 6,
             "last": 7, "burst": 8}
FLAGS_W = 9


def pack(values, width):
    flat = np.asarray(values).reshape(-1)
    word = 0
    mask = (1 << width) - 1
    for k, v in enumerate(flat):
        word |= (int(v) & mask) << (k * width)
    return word


def unpack(word, count, width, signed=False):
    mask = (1 << width) - 1
    out = []
    for k in range(count):
        v = (word >> (k * width)) & mask
        if signed and v >> (width - 1):
            v -= 1 << width
        out.append(v)
    return np.array(out, dtype=np.int64)


def cadence(rng, count, period=9, extra=0.03):
    cycles = []
    cycle = 0
    while len(cycles) < count:
        if cycle % period != period - 1 and rng.random() >= extra:
            cycles.append(cycle)
        cycle += 1
    return cycles


def rate_cadence(count, step, period=9):
    """A valid block every step cycles at the /2 and /4 rates, with a bubble from the elastic buffer in
    every period-th of those slots."""
    slots = [slot for slot in range(2 * count) if slot % period != period - 1][:count]
    return [slot * step for slot in slots]


def make_blocks(rng, lanes, count, start=FRAME_LEN - 200, in_frame=None, erase_rate=0.0, amplitude=160,
                erase_after=None):
    """Blocks in the frame unit's output format. in_frame(n) tells whether stream symbol n belongs to
    a frame that the frame unit emits."""
    blocks = []
    for b in range(count):
        block = {"re": rng.integers(-amplitude, amplitude + 1, (2, lanes)),
                 "im": rng.integers(-amplitude, amplitude + 1, (2, lanes)),
                 "phase": rng.integers(0, 1024, (2, lanes)), "flags": [[None] * lanes for _ in range(2)]}
        for j in range(lanes):
            n = b * lanes + j
            index = (start + n) % FRAME_LEN
            framed = in_frame(n) if in_frame else True
            for p in range(2):
                f = {k: False for k in FLAG_BITS}
                if framed:
                    f["training"] = index < TRAIN_LEN
                    f["pilot"] = index >= TRAIN_LEN and index % SPACING == 0
                    f["payload"] = index >= TRAIN_LEN and index % SPACING != 0
                    f["first"] = index == 0
                    f["last"] = index == FRAME_LEN - 1
                if erase_after is not None and n >= erase_after:
                    f["erased"] = True
                if rng.random() < erase_rate:
                    f[["sat", "burst", "low_power", "erased"][int(rng.integers(0, 4))]] = True
                block["flags"][p][j] = f
        blocks.append(block)
    return blocks


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lanes = int(dut.LANES.value)
        self.out_lanes = int(dut.OUT_LANES.value)

    async def start(self):
        self.dut.rst_n.value = 0
        self.dut.in_valid.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.diff_decode.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.out_x_valid.value) == 0 and int(dut.out_y_valid.value) == 0
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, blocks, cycles, scales, bpsk=False, diff=lambda cycle: False):
        dut = self.dut
        lanes = self.lanes
        dut.bpsk.value = int(bpsk)
        dut.llr_scale.value = scales[0] | (scales[1] << 8)
        by_cycle = dict(zip(cycles, range(len(blocks))))
        words = []
        end = cycles[-1] + 64
        assert end < WATCHDOG, "watchdog"
        for cycle in range(end):
            number = by_cycle.get(cycle)
            dut.diff_decode.value = int(diff(cycle))
            if number is None:
                dut.in_valid.value = 0
            else:
                b = blocks[number]
                flags = [[sum(int(b["flags"][p][j][k]) << bit for k, bit in FLAG_BITS.items())
                          for j in range(lanes)] for p in range(2)]
                dut.in_valid.value = 1
                dut.in_tag.value = number & 0xFF
                dut.in_data.value = pack(np.stack([b["re"], b["im"]], axis=-1), SYM_W)
                dut.in_phase.value = pack(b["phase"], 10)
                dut.in_decision.value = 0
                dut.in_flags.value = pack(flags, FLAGS_W)
            await RisingEdge(dut.clk)
            await ReadOnly()
            x_valid = int(dut.out_x_valid.value)
            assert x_valid == int(dut.out_y_valid.value)
            if x_valid:
                start = int(dut.out_x_frame_start.value)
                assert start == int(dut.out_y_frame_start.value)
                llrs = np.stack([
                    unpack(int(dut.out_x_llr.value), self.out_lanes * 2, 4, True).reshape(self.out_lanes, 2),
                    unpack(int(dut.out_y_llr.value), self.out_lanes * 2, 4, True).reshape(self.out_lanes, 2)])
                erasure = np.stack([unpack(int(dut.out_x_erasure.value), self.out_lanes, 1),
                                    unpack(int(dut.out_y_erasure.value), self.out_lanes, 1)])
                words.append((cycle + 1, start, llrs, erasure))
            else:
                assert int(dut.out_x_frame_start.value) == 0
            await FallingEdge(dut.clk)
        dut.in_valid.value = 0
        model = DemapperModel(lanes, self.out_lanes, bpsk)
        expected = model.run(list(zip(cycles, blocks)), scales, diff)
        return words, expected


def compare(words, expected):
    assert len(words) == len(expected), (len(words), len(expected))
    for k, (got, want) in enumerate(zip(words, expected)):
        assert got[0] == want[0], f"word {k}: cycle {got[0]} against {want[0]}"
        assert got[1] == want[1], f"word {k}: frame_start"
        assert np.array_equal(got[2], want[2]), f"word {k}: LLRs\n{got[2]}\n{want[2]}"
        assert np.array_equal(got[3], want[3]), f"word {k}: erasures"
        assert not np.any((got[3] == 1) & np.any(got[2] != 0, axis=-1)), f"word {k}: erased lane with LLR"


async def scenario(dut, seed, frames=1.3, scales=(200, 90), bpsk=False, bench=None, step=1, **kwargs):
    if bench is None:
        bench = Bench(dut)
        await bench.start()
    else:
        await bench.reset(cycles=1)
    rng = np.random.default_rng(seed)
    count = int(frames * FRAME_LEN) // bench.lanes
    blocks = make_blocks(rng, bench.lanes, count, **kwargs)
    cycles = cadence(rng, count) if step == 1 else rate_cadence(count, step)
    words, expected = await bench.run(blocks, cycles, scales, bpsk)
    compare(words, expected)
    return bench, words


def frame_words(bench, words):
    """Words of each complete frame, counted between frame starts."""
    starts = [k for k, w in enumerate(words) if w[1]]
    return [b - a for a, b in zip(starts, starts[1:])]


@cocotb.test()
async def test_llr_qpsk(dut):
    """Rotation, scaling, rounding and saturation of both LLRs, with bubbles on the input."""
    bench, words = await scenario(dut, 1, frames=2.2, scales=(250, 37))
    per_frame = -(-PAYLOAD // bench.out_lanes)
    counts = frame_words(bench, words)
    assert counts and all(c == per_frame for c in counts)


@cocotb.test()
async def test_full_scale_negative(dut):
    """Components at -512 under every quarter turn, where the turned value needs the full width."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(8)
    count = int(1.3 * FRAME_LEN) // bench.lanes
    blocks = make_blocks(rng, bench.lanes, count, amplitude=511)
    for block in blocks:
        for key in ("re", "im"):
            block[key][rng.random(block[key].shape) < 0.3] = -512
    cycles = cadence(rng, count)
    words, expected = await bench.run(blocks, cycles, (20, 5), False)
    compare(words, expected)
    assert words


@cocotb.test()
async def test_llr_bpsk(dut):
    """BPSK: one LLR from the in-phase part, the second LLR 0."""
    bench, words = await scenario(dut, 2, bpsk=True, scales=(120, 255))
    assert all(not np.any(w[2][:, :, 1]) for w in words)


@cocotb.test()
async def test_erasures(dut):
    """Saturated, low-power and erased symbols give LLR 0 with the erasure bit."""
    bench, words = await scenario(dut, 3, erase_rate=0.2)
    assert any(np.any(w[3]) for w in words)


@cocotb.test()
async def test_frame_start_and_padding(dut):
    """Each frame starts at lane 0 of a new word, and its last word is padded with erased lanes."""
    bench, words = await scenario(dut, 4, frames=3.2, start=FRAME_LEN - 500)
    per_frame = -(-PAYLOAD // bench.out_lanes)
    padding = per_frame * bench.out_lanes - PAYLOAD
    counts = frame_words(bench, words)
    assert len(counts) >= 2 and all(c == per_frame for c in counts)
    starts = [k for k, w in enumerate(words) if w[1]]
    last = words[starts[1] - 1]
    assert np.all(last[3][:, bench.out_lanes - padding:] == 1)


@cocotb.test()
async def test_gap_between_frames(dut):
    """Symbols outside a frame produce no words, and the next frame starts cleanly."""
    gap = range(100 + FRAME_LEN, 100 + 2 * FRAME_LEN)
    bench, words = await scenario(dut, 5, frames=4.2, start=FRAME_LEN - 100, in_frame=lambda n: n not in gap)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-frame drops the partial word; traffic right after it packs from lane 0."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(6)
    blocks = make_blocks(rng, bench.lanes, 300)
    await bench.run(blocks, cadence(rng, 300), (100, 100))
    await scenario(dut, 7, frames=1.2, bench=bench)


@cocotb.test()
async def test_frame_completed_erased(dut):
    """A frame completed after loss of lock arrives erased from some point on and still packs fully."""
    bench, words = await scenario(dut, 8, frames=2.2, start=FRAME_LEN - 300, erase_after=5000)
    per_frame = -(-PAYLOAD // bench.out_lanes)
    counts = frame_words(bench, words)
    assert counts and all(c == per_frame for c in counts)
    assert np.all(words[-1][3] == 1)


def kept_values(words, pol):
    """LLR pairs of the kept lanes of one polarization, in output order."""
    kept = []
    for _, _, llrs, erasure in words:
        for i in range(llrs.shape[1]):
            if not erasure[pol, i]:
                kept.append(llrs[pol, i])
    return kept


def payload_symbols(blocks, pol):
    """Payload symbols of one polarization in input order, as (re, im, phase, flags)."""
    found = []
    for block in blocks:
        for j, flags in enumerate(block["flags"][pol]):
            if flags["payload"]:
                found.append((int(block["re"][pol, j]), int(block["im"][pol, j]), int(block["phase"][pol, j]), flags))
    return found


@cocotb.test()
async def test_zero_scale(dut):
    """With a scale of 0 every kept bit still leaves with the sign of its rotated value."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(9)
    count = int(1.3 * FRAME_LEN) // bench.lanes
    blocks = make_blocks(rng, bench.lanes, count)
    words, expected = await bench.run(blocks, cadence(rng, count), (0, 0), False)
    compare(words, expected)
    for pol in range(2):
        kept = kept_values(words, pol)
        symbols = payload_symbols(blocks, pol)[:len(kept)]
        assert len(kept) > 1000
        checked = 0
        for (re, im, phase, _), pair in zip(symbols, kept):
            angle = 2 * np.pi * phase / 1024
            x = re * np.cos(angle) + im * np.sin(angle)
            y = im * np.cos(angle) - re * np.sin(angle)
            assert set(np.abs(pair).tolist()) == {1}, pair
            for value, bit in ((x, pair[0]), (y, pair[1])):
                if abs(value) > 2:
                    assert bit == (-1 if value < 0 else 1), (re, im, phase, pair)
                    checked += 1
        assert checked > 1000


@cocotb.test()
async def test_clipped_span(dut):
    """A full-scale clipped span on X leaves erased symbol by symbol, and Y around it keeps its LLRs. A
    span marked burst alone on Y is erased in the same way."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(10)
    count = int(1.3 * FRAME_LEN) // bench.lanes
    blocks = make_blocks(rng, bench.lanes, count)
    span = range(1500, 1800)
    for n in span:
        block = blocks[n // bench.lanes]
        j = n % bench.lanes
        block["re"][0, j] = 511 if rng.random() < 0.5 else -512
        block["im"][0, j] = 511 if rng.random() < 0.5 else -512
        block["flags"][0][j]["sat"] = True
    burst = range(2500, 2560)
    for n in burst:
        blocks[n // bench.lanes]["flags"][1][n % bench.lanes]["burst"] = True
    words, expected = await bench.run(blocks, cadence(rng, count), (200, 90), False)
    compare(words, expected)

    def payload(symbols):
        return sum(1 for n in symbols if blocks[n // bench.lanes]["flags"][0][n % bench.lanes]["payload"])

    clipped = payload(span)
    marked = payload(burst)
    erased_x = sum(int(np.sum(w[3][0])) for w in words)
    erased_y = sum(int(np.sum(w[3][1])) for w in words)
    assert clipped > 250 and marked > 50 and erased_x - erased_y == clipped - marked


def differential_source(rng, count, slips=()):
    """Quadrants of a differentially precoded stream: payload carries its information as the quarter
    turns from the symbol before it, pilots and training are absolute. A slip turns every later
    received symbol by a quarter."""
    info = rng.integers(0, 4, count)
    sent = np.zeros(count, dtype=np.int64)
    for n in range(count):
        sent[n] = (sent[n - 1] + info[n]) & 3 if n else info[n]
    turn = np.zeros(count, dtype=np.int64)
    for n in slips:
        turn[n:] += 1
    return info, (sent + turn) & 3


@cocotb.test()
async def test_differential(dut):
    """Differential frames with two slips: the model's LLRs match, and every kept payload bit decodes
    to the transmitted information except the symbols at the slips."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(11)
    lanes = bench.lanes
    count = int(2.3 * FRAME_LEN) // lanes
    blocks = make_blocks(rng, lanes, count)
    total = count * lanes
    slips = (2000, 6000)
    info, received = differential_source(rng, total, slips)
    for n in range(total):
        block = blocks[n // lanes]
        j = n % lanes
        for p in range(2):
            angle = np.pi / 4 + np.pi / 2 * received[n] + rng.normal(0, 0.1)
            block["re"][p, j] = int(round(150 * np.cos(angle)))
            block["im"][p, j] = int(round(150 * np.sin(angle)))
            block["phase"][p, j] = 0
    cycles = cadence(rng, count)
    switch = cycles[300]
    words, expected = await bench.run(blocks, cycles, (200, 90), False, diff=lambda cycle: cycle >= switch)
    compare(words, expected)
    # payload of the frames that started after the switch, in input order
    kept = kept_values(words, 0)
    symbols = []
    mode = False
    for n in range(total):
        flags = blocks[n // lanes]["flags"][0][n % lanes]
        if flags["first"]:
            mode = cycles[n // lanes] >= switch
        if flags["payload"]:
            symbols.append((n, mode))
    assert len(symbols) == len(kept)
    wrong = []
    decoded = 0
    label = {0: (0, 0), 1: (1, 0), 2: (1, 1), 3: (0, 1)}
    for (n, differential_mode), pair in zip(symbols, kept):
        if not differential_mode:
            continue
        decoded += 1
        bits = (int(pair[0] < 0), int(pair[1] < 0))
        if bits != label[int(info[n])]:
            wrong.append(n)
    assert decoded > 3000
    assert set(wrong) <= set(slips), wrong


@cocotb.test()
async def test_differential_bpsk(dut):
    """BPSK decoded differentially from the first frame on, with erasures, against the model."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(12)
    count = int(1.3 * FRAME_LEN) // bench.lanes
    blocks = make_blocks(rng, bench.lanes, count, erase_rate=0.05)
    words, expected = await bench.run(blocks, cadence(rng, count), (120, 255), True, diff=lambda cycle: True)
    compare(words, expected)
    assert all(not np.any(w[2][:, :, 1]) for w in words)


@cocotb.test()
async def test_rate_cadences(dut):
    """The /2 and /4 rates, a valid block every second or fourth cycle with the elastic buffer's bubbles,
    in QPSK and BPSK with erasures: every word and its cycle against the model, and whole frames."""
    bench = None
    for step in (2, 4):
        for bpsk in (False, True):
            bench, words = await scenario(dut, 60 + 2 * step + bpsk, frames=2.2, bpsk=bpsk, bench=bench, step=step,
                                          erase_rate=0.05)
            counts = frame_words(bench, words)
            assert counts and all(count == -(-PAYLOAD // bench.out_lanes) for count in counts), counts


@cocotb.test()
async def test_modulation_change_between_frames(dut):
    """A QPSK frame, a gap as long as the supervisor's drain, then a BPSK frame without a reset, as after
    a modulation change committed in mid-frame: each frame leaves whole and in its own mode."""
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    lead = 50
    count = -(-(FRAME_LEN + 2 * lead) // lanes)
    for number, bpsk in enumerate((False, True)):
        rng = np.random.default_rng(70 + number)
        blocks = make_blocks(rng, lanes, count, start=FRAME_LEN - lead, erase_rate=0.02,
                             in_frame=lambda n: lead <= n < lead + FRAME_LEN)
        words, expected = await bench.run(blocks, cadence(rng, count), (150, 110), bpsk)
        compare(words, expected)
        starts = [k for k, w in enumerate(words) if w[1]]
        assert len(starts) == 1 and len(words) - starts[0] == -(-PAYLOAD // bench.out_lanes), (starts, len(words))
        if bpsk:
            assert all(not np.any(w[2][:, :, 1]) for w in words)
