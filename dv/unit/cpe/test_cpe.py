"""Carrier-phase estimator against its bit-exact model."""

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from cpe_model import BURST, LAG, LOW_POWER, SAT, CpeModel

CPE_LAT = 16
CPE_ERR_LAT = 24
SYM_W = 10
ERR_W = 10
PHASE_W = 10
FLAGS_W = 9
TAG_W = 8
QPSK = 0
BPSK = 1
TIMEOUT_US = int(os.environ.get("SCV_TIMEOUT_US", "2000"))
REACH = 2
SHORT_ANGLES = (40, 50, 60, 140)
SHORT_LENGTHS = (2, 3, 5, 8)
TRAIL = 12


def pack(values, width):
    word = 0
    mask = (1 << width) - 1
    for index, value in enumerate(np.asarray(values).ravel().tolist()):
        word |= (int(value) & mask) << (index * width)
    return word


def unpack(word, width, count, signed=False):
    mask = (1 << width) - 1
    values = [(word >> (index * width)) & mask for index in range(count)]
    if signed:
        values = [v - (1 << width) if v >= (1 << (width - 1)) else v for v in values]
    return np.array(values, dtype=np.int64)


class Channel:
    """Symbols of both polarizations with carrier phase noise, offset, noise and clipping."""

    def __init__(self, rng, lanes, bpsk, linewidth=2e-3, offset=1e-3, noise=0.15, sat_rate=0.01, burst_rate=0.0):
        self.amplitude = 256
        self.rng = rng
        self.lanes = lanes
        self.bpsk = bpsk
        self.linewidth = linewidth
        self.offset = offset
        self.noise = noise
        self.sat_rate = sat_rate
        self.phase = rng.uniform(0, 2 * np.pi)
        self.jump_next = 0.0
        self.jump_lane = 0
        self.sat_run = 0
        self.sat_runs = sat_rate > 0
        self.burst_rate = burst_rate
        self.spans = []
        self.ties = False
        self.symbol = 0
        self.steps = []
        self.turns = []
        self.bursts = []
        self.track = []
        self.quadrants = []
        self.loose_flags = True
        self.low_power = False

    def block(self):
        lanes = self.lanes
        steps = self.rng.normal(0, np.sqrt(2 * np.pi * self.linewidth), lanes) + 2 * np.pi * self.offset
        phases = self.phase + np.cumsum(steps)
        phases[self.jump_lane:] += self.jump_next
        self.jump_next = 0.0
        self.jump_lane = 0
        for symbol, angle in self.steps:
            if self.symbol <= symbol < self.symbol + lanes:
                phases[symbol - self.symbol:] += angle
        first = self.symbol
        self.symbol += lanes
        self.phase = phases[-1]
        self.track.append(phases)
        if self.bpsk:
            quadrant = 2 * self.rng.integers(0, 2, (2, lanes))
            angle = quadrant * np.pi / 2 + phases
        else:
            quadrant = self.rng.integers(0, 4, (2, lanes))
            angle = np.pi / 4 + quadrant * np.pi / 2 + phases
        self.quadrants.append(quadrant)
        for symbol, turn in self.turns:
            if first <= symbol < first + lanes:
                angle[:, symbol - first] += turn
        z = self.amplitude * np.exp(1j * angle)
        z += self.amplitude * self.noise * (self.rng.normal(size=z.shape) + 1j * self.rng.normal(size=z.shape))
        data = np.stack([np.round(z.real), np.round(z.imag)], axis=-1).astype(np.int64)
        flags = np.zeros((2, lanes), dtype=np.int64)
        clip = (data > 511) | (data < -512)
        data = np.clip(data, -512, 511)
        flags[clip.any(axis=-1)] |= SAT
        flags[self.rng.random((2, lanes)) < self.sat_rate] |= SAT
        for lane in range(lanes):
            if self.sat_run > 0:
                flags[:, lane] |= SAT
                self.sat_run -= 1
            elif self.sat_runs and self.rng.random() < 0.01:
                self.sat_run = 20
        if self.loose_flags:
            flags |= self.rng.integers(0, 2, (2, lanes)) << 1
        if self.low_power:
            flags |= LOW_POWER
        if self.ties and self.rng.random() < 0.5:
            self._insert_tie(data, flags)
        nco = self.rng.integers(0, 1 << PHASE_W, lanes)
        if self.burst_rate > 0:
            flags[:, self.rng.random(lanes) < self.burst_rate] |= BURST
        for start, length, marks in self.spans:
            self._mark_span(data, flags, start - first, length, marks)
        for start, length in self.bursts:
            self._clip_burst(data, flags, start - first, length)
        return data, flags, nco

    def _mark_span(self, data, flags, start, length, marks):
        """Flag a span of symbols on both polarizations and put them on a diagonal at full scale, as a
        clip of all four lanes does."""
        low = max(start, 0)
        high = min(start + length, self.lanes)
        if low >= high:
            return
        signs = 2 * self.rng.integers(0, 2, (2, high - low, 2)) - 1
        data[:, low:high] = np.where(signs > 0, 511, -512)
        flags[:, low:high] = (flags[:, low:high] & ~(SAT | BURST)) | marks

    def _clip_burst(self, data, flags, start, length):
        """A burst clipped on both polarizations, flagged sat and burst, with the two symbols on each side
        flagged burst as the equalizer marks its reach. The frequency offset turns the diagonal of a
        clipped sample against the estimator frame, so a clipped symbol lies at a random angle."""
        for offset in range(-REACH, length + REACH):
            lane = start + offset
            if not 0 <= lane < self.lanes:
                continue
            flags[:, lane] |= BURST
            if 0 <= offset < length:
                corner = 500 * np.exp(1j * self.rng.uniform(0, 2 * np.pi, 2))
                data[:, lane, 0] = np.round(corner.real)
                data[:, lane, 1] = np.round(corner.imag)
                flags[:, lane] |= SAT

    def _insert_tie(self, data, flags):
        """Two neighbors exactly half a period apart in the leaf domain."""
        pol = int(self.rng.integers(0, 2))
        lane = int(self.rng.integers(0, self.lanes - 1))
        if self.bpsk:
            data[pol, lane] = (300, 0)
            data[pol, lane + 1] = (0, 300)
        else:
            data[pol, lane] = (300, 0)
            data[pol, lane + 1] = (212, 212)
        flags[pol, lane:lane + 2] &= ~SAT


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lanes = len(dut.in_phase) // PHASE_W
        self.model = CpeModel(self.lanes)
        self.cycle = 0
        self.expected_out = []
        self.expected_err = []
        self.expected_rounded = []
        self.expected_jump = []
        self.expected_reference = []
        self.checked = {"out": 0, "err": 0, "rounded": 0, "jump": 0, "reference": 0}
        self.valid_history = {}
        self.lane_zero_jumps = 0
        self.doubts = 0
        self.lane_zero_doubts = 0
        self.ties_seen = 0
        self.sent_flags = []
        self.seen = []
        self.jumps = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.in_valid.value = 0
        self.dut.in_tag.value = 0
        self.dut.in_data.value = 0
        self.dut.in_flags.value = 0
        self.dut.in_phase.value = 0
        self.dut.cfg_modulation.value = QPSK
        self.dut.cfg_cpe_n.value = 4
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        self.dut.in_valid.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.expected_out.clear()
        self.expected_err.clear()
        self.expected_rounded.clear()
        self.expected_jump.clear()
        self.expected_reference.clear()
        self.valid_history.clear()
        self.sent_flags.clear()
        self.seen.clear()
        self.jumps.clear()

    async def step(self, block=None, tag=0, bpsk=0, cpe_n=4):
        """Drive one cycle (a block or a bubble) and check what the unit puts out in it."""
        dut = self.dut
        dut.cfg_modulation.value = bpsk
        dut.cfg_cpe_n.value = cpe_n
        if block is None:
            dut.in_valid.value = 0
        else:
            data, flags, nco = block
            dut.in_valid.value = 1
            dut.in_tag.value = tag
            dut.in_data.value = pack(data, SYM_W)
            dut.in_flags.value = pack(flags, FLAGS_W)
            dut.in_phase.value = pack(nco, PHASE_W)
            result = self.model.block(data, flags, nco, tag, bpsk, cpe_n)
            self.sent_flags.append(np.asarray(flags))
            self.expected_out.append(result)
            self.expected_err.append(result)
            self.expected_rounded.append(result)
            self.expected_jump.append(result)
            self.expected_reference.append(result)
            self.lane_zero_jumps += int(np.count_nonzero(np.array(result["nj"])[:, 0]))
        self.valid_history[self.cycle] = block is not None
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.check_outputs()
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def drain(self, cycles=CPE_ERR_LAT + 2):
        for _ in range(cycles):
            await self.step(None)
        assert not self.expected_out, f"{len(self.expected_out)} output blocks never came"
        assert not self.expected_err, f"{len(self.expected_err)} error blocks never came"

    def check_outputs(self):
        dut = self.dut
        lanes = self.lanes
        count = 2 * lanes
        out_valid = int(dut.out_valid.value)
        assert out_valid == int(self.valid_history.get(self.cycle - CPE_LAT + 1, False)), \
            f"out_valid {out_valid} at cycle {self.cycle} does not follow the input"
        err_valid = int(dut.err_block_valid.value)
        assert err_valid == int(self.valid_history.get(self.cycle - CPE_ERR_LAT + 1, False)), \
            f"dd_err valid {err_valid} at cycle {self.cycle} does not follow the input"

        if int(dut.rounded_valid.value):
            want = self.expected_rounded.pop(0)
            got = unpack(dut.rounded.value.to_unsigned(), 9, count).reshape(2, lanes)
            assert np.array_equal(got, np.array(want["f"])), f"rounded estimate\n{got}\n{np.array(want['f'])}"
            self.checked["rounded"] += 1
        if int(dut.jump_valid.value):
            want = self.expected_jump.pop(0)
            got = unpack(dut.jump.value.to_unsigned(), 2, count).reshape(2, lanes)
            assert np.array_equal(got, np.array(want["nj"])), f"jump numbers\n{got}\n{np.array(want['nj'])}"
            self.jumps.append(got)
            self.checked["jump"] += 1
        if int(dut.quadrant_reference_valid.value):
            want = self.expected_reference.pop(0)
            got = unpack(dut.quadrant_reference.value.to_unsigned(), 2, count).reshape(2, lanes)
            assert np.array_equal(got, np.array(want["nb"])), f"reference numbers\n{got}\n{np.array(want['nb'])}"
            self.checked["reference"] += 1

        if out_valid:
            want = self.expected_out.pop(0)
            assert int(dut.out_tag.value) == want["tag"], "output tag"
            data = unpack(dut.out_data.value.to_unsigned(), SYM_W, count * 2, signed=True).reshape(2, lanes, 2)
            assert np.array_equal(data, want["data"]), f"output data\n{data}\n{want['data']}"
            flags = unpack(dut.out_flags.value.to_unsigned(), FLAGS_W, count).reshape(2, lanes)
            assert np.array_equal(flags, want["flags"]), f"output flags\n{flags}\n{want['flags']}"
            phase = unpack(dut.out_phase.value.to_unsigned(), PHASE_W, count).reshape(2, lanes)
            assert np.array_equal(phase, np.array(want["phase"])), f"phase\n{phase}\n{np.array(want['phase'])}"
            decision = unpack(dut.out_decision.value.to_unsigned(), 2, count).reshape(2, lanes)
            assert np.array_equal(decision, np.array(want["decision"])), \
                f"decision\n{decision}\n{np.array(want['decision'])}"
            step = unpack(dut.out_step.value.to_unsigned(), 1, count).reshape(2, lanes)
            assert np.array_equal(step, np.array(want["step"]).astype(np.int64)), \
                f"step flags\n{step}\n{np.array(want['step'])}"
            excursion = unpack(dut.out_excursion.value.to_unsigned(), 1, count).reshape(2, lanes)
            assert np.array_equal(excursion, np.array(want["excursion"]).astype(np.int64)), \
                f"excursion flags\n{excursion}\n{np.array(want['excursion'])}"
            doubt = step | excursion
            self.seen.append({"phase": phase, "decision": decision, "step": step, "excursion": excursion})
            self.doubts += int(np.count_nonzero(doubt))
            self.lane_zero_doubts += int(np.count_nonzero(doubt[:, 0]))
            self.checked["out"] += 1

        if err_valid:
            want = self.expected_err.pop(0)
            assert int(dut.err_tag.value) == want["tag"], "error tag"
            err = unpack(dut.err_data.value.to_unsigned(), ERR_W, count * 2, signed=True).reshape(2, lanes, 2)
            assert np.array_equal(err, np.array(want["err"])), f"error\n{err}\n{np.array(want['err'])}"
            usable = unpack(dut.err_valid.value.to_unsigned(), 1, count).reshape(2, lanes)
            assert np.array_equal(usable, np.array(want["err_valid"]).astype(np.int64)), "err_valid"
            self.checked["err"] += 1


def seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def block_count(bench, short, long):
    return short if bench.lanes > 16 else long


async def run_traffic(bench, rng, channel, blocks, bpsk, cpe_n, tag=0, bubble_rate=0.3):
    sent = 0
    while sent < blocks:
        if rng.random() < bubble_rate:
            await bench.step(None, bpsk=bpsk, cpe_n=cpe_n)
        else:
            await bench.step(channel.block(), tag=tag % 256, bpsk=bpsk, cpe_n=cpe_n)
            tag = (tag + 1) % (1 << TAG_W)
            sent += 1
    return tag


async def window_sweep(dut, bpsk):
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 17 * bpsk)
    blocks = block_count(bench, 30, 40)
    for cpe_n in range(2, 9):
        channel = Channel(rng, bench.lanes, bpsk, burst_rate=0.05)
        channel.ties = True
        await run_traffic(bench, rng, channel, blocks, bpsk, cpe_n)
        await bench.drain()
        await bench.reset()
    stats = bench.model.stats
    dut._log.info(f"checked {bench.checked}, model {stats}")
    assert bench.checked["out"] == 7 * blocks
    assert stats["ties"] > 0, "no cell saw inputs exactly half a period apart"
    assert stats["unreliable_windows"] > 0, "no window had R = 0 throughout"
    assert stats["partial_windows"] > 0, "no window held absent symbols"
    assert stats["unsupported"] > 0, "no average of saturated symbols came out of its cell with R = 1"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_windows_qpsk(dut):
    """Every N from 2 to 8 in QPSK with bubbles, saturated runs and half-period ties."""
    await window_sweep(dut, QPSK)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_windows_bpsk(dut):
    """Every N from 2 to 8 in BPSK with bubbles, saturated runs and half-period ties."""
    await window_sweep(dut, BPSK)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_all_unreliable(dut):
    """A stretch in which every symbol is saturated, so whole windows have R = 0."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 5)
    for bpsk in (QPSK, BPSK):
        channel = Channel(rng, bench.lanes, bpsk, sat_rate=1.0)
        tag = await run_traffic(bench, rng, channel, block_count(bench, 4, 8), bpsk, 8)
        channel.sat_rate = 0.0
        await run_traffic(bench, rng, channel, block_count(bench, 3, 6), bpsk, 3, tag=tag)
        await bench.drain()
        await bench.reset()
    assert bench.model.stats["unreliable_windows"] > 0


def clean_windows(bench, cpe_n):
    """Output k of the run since reset has a clean window when some symbol within N of input k - LAG carries
    neither sat nor burst."""
    flags = np.concatenate(bench.sent_flags, axis=1)
    clean = (flags & (SAT | BURST)) == 0
    count = sum(block["phase"].shape[1] for block in bench.seen)
    windows = np.zeros((2, count), dtype=bool)
    for k in range(count):
        x = k - LAG
        windows[:, k] = clean[:, max(x - cpe_n, 0):max(x + cpe_n + 1, 0)].any(axis=1)
    return windows


def check_hold(bench, cpe_n, bpsk):
    """Independent of the model: an output whose window holds no symbol free of sat and burst repeats the
    phase of the nearest earlier output that had one and raises no step flag. Before any such output after
    reset the phase is that of a zero estimate."""
    outputs = {name: np.concatenate([block[name] for block in bench.seen], axis=1) for name in ("phase", "step")}
    clean = clean_windows(bench, cpe_n)
    empty_phase = 0 if bpsk else 1024 - 128
    held = 0
    for pol in range(2):
        last = None
        for k in range(outputs["phase"].shape[1]):
            phase = outputs["phase"][pol, k]
            if clean[pol, k]:
                last = phase
                continue
            held += 1
            assert outputs["step"][pol, k] == 0, f"step flag on held output {k} of polarization {pol}"
            want = empty_phase if last is None else last
            assert phase == want, f"held output {k} of polarization {pol} has phase {phase}, not {want}"
    return held


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_hold_without_clean_leaf(dut):
    """Windows with every reliability bit zero hold the last clean estimate: right after reset, inside a
    block, across block boundaries and over a whole block, with bubbles between the blocks."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 47)
    lanes = bench.lanes
    held = 0
    for bpsk, cpe_n in ((QPSK, 4), (BPSK, 8), (QPSK, 2)):
        channel = Channel(rng, lanes, bpsk, linewidth=1e-3, offset=2e-3, noise=0.1, sat_rate=0.0)
        blocks = 2 + 32 // lanes
        # Saturated from reset on, then clean
        channel.spans.append((0, blocks * lanes, SAT))
        # A run across block boundaries, and one over a whole block starting on lane 0
        start = (blocks + 3) * lanes - 6
        length = 2 * cpe_n + 13 + (18 if lanes < 16 else 0)
        channel.spans.append((start, length, SAT))
        channel.steps.append((start + length // 2, np.pi / 5))
        start = ((start + length) // lanes + 3) * lanes
        channel.spans.append((start, lanes + 2 * cpe_n + 3, SAT))
        total = start // lanes + 4
        await run_traffic(bench, rng, channel, total, bpsk, cpe_n, bubble_rate=0.3)
        await bench.drain()
        held += check_hold(bench, cpe_n, bpsk)
        await bench.reset()
    stats = bench.model.stats
    dut._log.info(f"held outputs {held}, model {stats}")
    assert stats["held_before_reliable"] > 0, "no window without a reliable leaf before the first estimate"
    assert stats["held"] > 0, "no estimate held"
    assert stats["held_across_blocks"] > 0, "no run of held estimates across a block boundary"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_burst_clears_reliability(dut):
    """Symbols flagged as within the equalizer's reach of a burst leave the averages as saturated ones do, so
    a run of them gives windows with R = 0 throughout, and those hold the last clean estimate."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 53)
    lanes = bench.lanes
    for bpsk, marks in ((QPSK, BURST), (QPSK, SAT), (BPSK, BURST), (QPSK, SAT | BURST)):
        channel = Channel(rng, lanes, bpsk, linewidth=1e-3, offset=2e-3, noise=0.1, sat_rate=0.0)
        start = 3 * lanes + lanes // 2
        channel.spans.append((start, 20, marks))
        before = dict(bench.model.stats)
        await run_traffic(bench, rng, channel, start // lanes + 4, bpsk, 4, bubble_rate=0.2)
        await bench.drain()
        check_hold(bench, 4, bpsk)
        stats = bench.model.stats
        assert stats["held"] > before["held"], "run without a clean symbol held no estimate"
        assert stats["unreliable_windows"] > before["unreliable_windows"], "no window with R = 0 throughout"
        if marks == BURST:
            assert stats["burst_leaves"] > before["burst_leaves"], "no leaf with the burst flag alone"
        await bench.reset()


def check_no_flags_when_held(bench, cpe_n):
    """Independent of the model: no step or excursion flag on a held output (no clean symbol within N), nor on
    one whose earlier estimate (one symbol back for the step rule, 8 for the excursion rule) was held."""
    held = ~clean_windows(bench, cpe_n)
    step = np.concatenate([block["step"] for block in bench.seen], axis=1)
    excursion = np.concatenate([block["excursion"] for block in bench.seen], axis=1)
    for pol in range(2):
        for k in np.flatnonzero(step[pol]):
            assert not (held[pol, k] or held[pol, k - 1]), f"step flag on a held output {k}, polarization {pol}"
        for k in np.flatnonzero(excursion[pol]):
            assert not (held[pol, k] or held[pol, k - 8]), f"excursion flag on a held output {k}, polarization {pol}"


def quadrant_offsets(bench, channel, bpsk):
    """Multiple of the period by which each output phase stands off the carrier of its symbol."""
    phase = np.concatenate([block["phase"] for block in bench.seen], axis=1)
    track = np.concatenate(channel.track)[:phase.shape[1] - LAG]
    period = 512 if bpsk else 256
    error = phase[:, LAG:] - np.round(track * 512 / np.pi)
    return np.round(error / period).astype(np.int64) % (1024 // period)


def short_excursions(rng, channel, symbol, spacing, angles=SHORT_ANGLES, lengths=SHORT_LENGTHS):
    """Returning excursions of every size in angles and length in lengths, both signs, in random order from
    symbol on. They are spaced well apart, since each lifts the lean level a little and a dense train would
    hold the limit above its floor. Returns the events as (start, length, angle) and the first symbol after
    them."""
    events = [(angle, length, sign) for angle in angles for length in lengths for sign in (1, -1)]
    rng.shuffle(events)
    placed = []
    for angle, length, sign in events:
        symbol += spacing + int(rng.integers(0, 9))
        channel.steps += [(symbol, sign * np.radians(angle)), (symbol + length, -sign * np.radians(angle))]
        placed.append((symbol, length, angle))
    return placed, symbol + spacing


def turns_and_flags(bench, channel):
    """Quarter turns of every output decision against the sent symbol, and the step flags, aligned by the
    estimator's lag (input symbol s leaves on output index s + LAG)."""
    decision = np.concatenate([block["decision"] for block in bench.seen], axis=1)
    step = np.concatenate([block["step"] for block in bench.seen], axis=1)
    sent = np.concatenate(channel.quadrants, axis=1)
    count = min(decision.shape[1] - LAG, sent.shape[1])
    return (decision[:, LAG:LAG + count] - sent[:, :count]) % 4, step[:, LAG:LAG + count]


def excursion_quadrants(offset, start, length):
    """The quadrant an output held before an excursion and after it, and the symbols around it that left the
    quadrant held before."""
    held = np.bincount(offset[start - 30:start - 6], minlength=4).argmax()
    after = np.bincount(offset[start + length + 20:start + length + 30], minlength=4).argmax()
    wrong = np.flatnonzero(offset[start - 6:start + length + 20] != held) + start - 6
    return held, after, wrong

def check_short_excursions(bench, channel, events, cpe_n):
    """Independent of the model: every wrong decision of an excursion folded 40 degrees from a quarter turn
    and 2 or more symbols long, or folded 30 degrees and 3 or more long, lies within 2 symbols of a step flag,
    which the frame unit erases. No step flag lies in the 8 symbols before it, nor TRAIL or more after its
    end. An excursion after which the estimate keeps another quadrant has made the estimator slip, which is
    the pilots' to mend, so it only has to carry a flag. Returns the count of
    excursions that left wrong decisions and of those that slipped."""
    offset, flagged = turns_and_flags(bench, channel)
    harmful = 0
    slipped = 0
    for start, length, angle in events:
        folded = abs(angle - 90 * round(angle / 90))
        required = (folded >= 40 and length >= 2) or (folded >= 30 and length >= 3)
        for pol in range(2):
            held, after, wrong = excursion_quadrants(offset[pol], start, length)
            harmful += bool(len(wrong))
            if after != held:
                slipped += 1
                assert flagged[pol, start - 2:start + length + 20].any(), \
                    f"slip after {angle} degrees over {length} from {start} unflagged, polarization {pol}, N = {cpe_n}"
                continue
            assert not flagged[pol, start - 8:start].any(), \
                f"step flag ahead of {angle} degrees over {length} from {start}, polarization {pol}, N = {cpe_n}"
            assert not flagged[pol, start + length + TRAIL:start + length + 30].any(), \
                f"step flag trails {angle} degrees over {length} from {start}, polarization {pol}, N = {cpe_n}"
            if not required:
                continue
            for symbol in wrong:
                assert flagged[pol, symbol - 2:symbol + 3].any(), \
                    f"wrong decision at symbol {symbol} unflagged, {angle} degrees over {length} from {start}, " \
                    f"polarization {pol}, N = {cpe_n}"
    return harmful, slipped


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_burst_neighbours(dut):
    """Clipped bursts of 2N - 3 to 2N + 4 symbols at random angles, with the burst flag on the two symbols on
    each side, leave at least one window without a clean symbol. Exactly those windows hold the last clean
    estimate, and the quadrant of the estimate against the carrier never moves."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 59)
    lanes = bench.lanes
    for bpsk, cpe_n in ((QPSK, 4), (QPSK, 8), (BPSK, 4)):
        channel = Channel(rng, lanes, bpsk, linewidth=1e-4, offset=1e-3, noise=0.1, sat_rate=0.0)
        symbol = 2 * lanes
        expected = 2 * max(LAG - cpe_n, 0)
        for length in list(range(2 * cpe_n - 3, 2 * cpe_n + 5)) * 2:
            symbol += int(rng.integers(2 * cpe_n + 8, 2 * cpe_n + 20))
            channel.bursts.append((symbol, length))
            expected += 2 * (length + 2 * REACH - 2 * cpe_n)
            symbol += length
        before = dict(bench.model.stats)
        await run_traffic(bench, rng, channel, symbol // lanes + 4, bpsk, cpe_n, bubble_rate=0.2)
        await bench.drain()
        held = check_hold(bench, cpe_n, bpsk)
        assert held == expected, f"{held} outputs held at N = {cpe_n}, not {expected}"
        check_no_flags_when_held(bench, cpe_n)
        offsets = quadrant_offsets(bench, channel, bpsk)
        for pol in range(2):
            moved = np.flatnonzero(offsets[pol] != offsets[pol, 0])
            assert not len(moved), f"estimate slipped at output {moved[0] + LAG} of polarization {pol}, N = {cpe_n}"
        stats = bench.model.stats
        assert stats["unreliable_windows"] > before["unreliable_windows"], "no window with R = 0 throughout"
        assert stats["burst_leaves"] > before["burst_leaves"], "no leaf with the burst flag alone"
        await bench.reset()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_slip_on_block_boundary(dut):
    """Estimate wraps at output lane 0, and quadrant slips on input block boundaries."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 11)
    lanes = bench.lanes
    for bpsk in (QPSK, BPSK):
        channel = Channel(rng, lanes, bpsk, linewidth=0.0, offset=0.0, noise=0.02, sat_rate=0.0)
        period = np.pi if bpsk else np.pi / 2
        below_edge = 0.95 * period - (0.0 if bpsk else np.pi / 4)
        tag = 0
        for repeat in range(block_count(bench, 2, 4)):
            cpe_n = 2 + (3 * repeat + 4 * bpsk) % 7
            for shift in (-1, 0, 1):
                # Output lane 0 holds input lane LANES - 8 of the previous block
                channel.phase = below_edge
                for _ in range(2):
                    await bench.step(channel.block(), tag=tag % 256, bpsk=bpsk, cpe_n=cpe_n)
                    tag += 1
                channel.jump_lane = lanes - 8 + shift
                channel.jump_next = 0.1 * period
                await bench.step(channel.block(), tag=tag % 256, bpsk=bpsk, cpe_n=cpe_n)
                await bench.step(None, bpsk=bpsk, cpe_n=cpe_n)
                tag += 1
                for _ in range(2):
                    await bench.step(channel.block(), tag=tag % 256, bpsk=bpsk, cpe_n=cpe_n)
                    tag += 1
            # A quadrant slip exactly on an input block boundary, and back
            for jump in (np.pi / 2, -np.pi / 2):
                channel.jump_next = jump
                await bench.step(channel.block(), tag=tag % 256, bpsk=bpsk, cpe_n=cpe_n)
                await bench.step(None, bpsk=bpsk, cpe_n=cpe_n)
                await bench.step(channel.block(), tag=(tag + 1) % 256, bpsk=bpsk, cpe_n=cpe_n)
                tag += 2
        await bench.drain()
        await bench.reset()
    dut._log.info(f"jumps at lane 0: {bench.lane_zero_jumps}")
    assert bench.lane_zero_jumps > 0, "no jump number landed on lane 0"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_doubt_flags(dut):
    """Noise far below lock SNR makes large estimate steps, so doubt flags appear, also on output lane 0
    where the step is taken against the previous block."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 37)
    for bpsk in (QPSK, BPSK):
        channel = Channel(rng, bench.lanes, bpsk, noise=0.5, sat_rate=0.0)
        tag = 0
        for cpe_n in (2, 3, 4):
            tag = await run_traffic(bench, rng, channel, block_count(bench, 8, 30), bpsk, cpe_n, tag=tag)
        await bench.drain()
        await bench.reset()
    dut._log.info(f"doubt flags: {bench.doubts}, on lane 0: {bench.lane_zero_doubts}")
    assert bench.doubts > 0 and bench.lane_zero_doubts > 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_carrier_excursions(dut):
    """Carrier excursions that return within 20 symbols, some of which the estimate follows by a large net
    movement but in steps below a quarter period, so only the excursion rule flags them."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 43)
    for bpsk in (QPSK, BPSK):
        channel = Channel(rng, bench.lanes, bpsk, linewidth=1e-5, offset=0.0, noise=0.05, sat_rate=0.0)
        degrees = (100, 135, 180) if bpsk else (50, 135, 90)
        symbol = 3 * bench.lanes
        for angle in degrees:
            for length in (5, 12, 19):
                for sign in (1, -1):
                    symbol += int(rng.integers(40, 60))
                    channel.steps += [(symbol, sign * np.radians(angle)), (symbol + length, -sign * np.radians(angle))]
        blocks = symbol // bench.lanes + 3
        await run_traffic(bench, rng, channel, blocks, bpsk, 4, bubble_rate=0.2)
        await bench.drain()
        await bench.reset()
    stats = bench.model.stats
    dut._log.info(f"doubt flags: {bench.doubts}, model {stats}")
    assert stats["excursions"] > 0, "no excursion flag without a step flag"
    assert stats["early_excursions"] > 0, "no excursion flag against the previous block"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_excursion_limit(dut):
    """The excursion limit follows the noise. On a quiet link it comes down to its floor, where excursions of
    -60 and +60 degrees over 18 symbols (30 degrees from a quarter turn) are flagged, at N = 4 and, through the
    estimate that N = 4 gives, at N = 2. A fade of 256 blocks of noise with low_power leaves the level alone, so
    such an excursion 100 blocks after it is flagged too. With more noise the limit rises above the floor."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 61)
    lanes = bench.lanes
    tag = 0
    for cpe_n in (4, 2):
        channel = Channel(rng, lanes, QPSK, linewidth=1e-5, offset=0.0, noise=0.05, sat_rate=0.0)
        channel.loose_flags = False
        symbol = 500 * lanes
        starts = []
        for sign in (1, -1, 1, -1):
            symbol += int(rng.integers(150, 200))
            starts.append(symbol)
            symbol += 18
        fade = (symbol // lanes + 4, symbol // lanes + 4 + 256)
        symbol = (fade[1] + 100) * lanes
        for sign in (1, -1):
            symbol += int(rng.integers(150, 200))
            starts.append(symbol)
            symbol += 18
        for start, sign in zip(starts, (1, -1, 1, -1, 1, -1)):
            channel.steps += [(start, sign * np.radians(60)), (start + 18, -sign * np.radians(60))]
        sent = 0
        while sent < symbol // lanes + 4:
            channel.low_power = fade[0] <= sent < fade[1]
            channel.noise = 1.0 if channel.low_power else 0.05
            if rng.random() < 0.1:
                await bench.step(None, cpe_n=cpe_n)
            await bench.step(channel.block(), tag=tag, cpe_n=cpe_n)
            tag = (tag + 1) % (1 << TAG_W)
            sent += 1
        await bench.drain()
        excursion = np.concatenate([block["excursion"] for block in bench.seen], axis=1)
        for start in starts:
            # output index k carries input symbol k - LAG
            near = excursion[:, start + LAG - 4:start + LAG + 18 + 12]
            assert near.any(axis=1).all(), f"excursion at symbol {start} unflagged at N = {cpe_n}"

        # Short returning excursions on the settled link, which only the lean rule sees
        events, symbol = short_excursions(rng, channel, channel.symbol, 80)
        before = bench.model.stats["lean_only"]
        tag = await run_traffic(bench, rng, channel, (symbol - channel.symbol) // lanes + 4, QPSK, cpe_n, tag=tag,
                                bubble_rate=0.1)
        await bench.drain()
        harmful, slipped = check_short_excursions(bench, channel, events, cpe_n)
        dut._log.info(f"N = {cpe_n}: {harmful} short excursions left wrong decisions, {slipped} slipped")
        assert harmful > 0 and bench.model.stats["lean_only"] > before, "no flag of the lean rule alone"
        before = bench.model.stats["scaled_limits"]
        channel.noise = 0.2
        tag = await run_traffic(bench, rng, channel, 300, QPSK, cpe_n, tag=tag, bubble_rate=0.1)
        await bench.drain()
        assert bench.model.stats["scaled_limits"] > before, f"limit never between floor and ceiling at N = {cpe_n}"
        await bench.reset()
    stats = bench.model.stats
    dut._log.info(f"model {stats}")
    assert stats["floor_limits"] > 0, "limit never at its floor"
    assert stats["quiet_levels"] > 0, "level never held over low power"
    assert stats["near_excursions"] > 0, "no excursion flag from the estimate of N = 4"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_excursions(dut):
    """At the SNR of BER 10^-3 (10.2 dB) and N = 8 the lean rule, once its level has settled, flags at most
    one symbol in 1,000 where no other rule flags. On a quiet link afterwards, returning excursions of 2 to 8
    symbols at 40 to 140 degrees leave no wrong decision more than 2 symbols from a step flag (N = 2 and 4
    run in the excursion limit test)."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 67)
    lanes = bench.lanes
    cpe_n = 8
    channel = Channel(rng, lanes, QPSK, linewidth=5e-5, offset=0.0, noise=np.sqrt(0.5 / 10 ** 1.02),
                      sat_rate=0.0)
    channel.loose_flags = False
    tag = await run_traffic(bench, rng, channel, 300, QPSK, cpe_n, bubble_rate=0.1)
    before = bench.model.stats["lean_only"]
    tag = await run_traffic(bench, rng, channel, 300, QPSK, cpe_n, tag=tag, bubble_rate=0.1)
    lean_only = bench.model.stats["lean_only"] - before
    dut._log.info(f"lean flags alone at 10.2 dB: {lean_only} in {2 * 300 * lanes} symbols")
    assert lean_only <= 2 * 300 * lanes // 1000, f"{lean_only} flags of the lean rule alone at 10.2 dB"
    await bench.drain()
    await bench.reset()

    channel = Channel(rng, lanes, QPSK, linewidth=1e-5, offset=0.0, noise=0.05, sat_rate=0.0)
    channel.loose_flags = False
    events, symbol = short_excursions(rng, channel, 300 * lanes, 96)
    await run_traffic(bench, rng, channel, symbol // lanes + 4, QPSK, cpe_n, tag=tag, bubble_rate=0.1)
    await bench.drain()
    harmful, slipped = check_short_excursions(bench, channel, events, cpe_n)
    stats = bench.model.stats
    dut._log.info(f"{harmful} short excursions left wrong decisions, {slipped} slipped, model {stats}")
    assert stats["lean_floor"] > 0, "lean limit never at its floor"
    assert stats["lean_early"] > 0, "no lean flag from a run that started in the previous block"


def unflagged_wrong(bench, channel, events):
    """Independent of the model: the wrong decisions of each excursion that lie more than 2 symbols from a step
    flag of their output, as (symbol, angle, length, polarization). An excursion after which the estimate
    keeps another quadrant only has to carry a flag. Also returns how many excursion and polarization pairs
    left wrong decisions."""
    offset, flagged = turns_and_flags(bench, channel)
    missed = []
    harmful = 0
    for start, length, angle in events:
        for pol in range(2):
            held, after, wrong = excursion_quadrants(offset[pol], start, length)
            harmful += bool(len(wrong))
            if after != held:
                if not flagged[pol, start - 2:start + length + 20].any():
                    missed.append((start, angle, length, pol))
                continue
            missed += [(symbol, angle, length, pol) for symbol in wrong if not flagged[pol, symbol - 2:symbol + 3].any()]
    return missed, harmful


# Noise of each quadrature at Es/N0 = 14 dB
NOISE_14_DB = np.sqrt(0.5 / 10 ** 1.4)


async def start_strict(dut, offset, linewidth=5e-5, noise=NOISE_14_DB):
    """The bench started, with its generator and a QPSK channel whose flags are strict."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + offset)
    channel = Channel(rng, bench.lanes, QPSK, linewidth=linewidth, offset=0.0, noise=noise, sat_rate=0.0)
    channel.loose_flags = False
    return bench, rng, channel


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_single_symbol_excursions(dut):
    """On a clean link, returning excursions of 1 and 2 symbols at 50, 60 and 140 degrees, both signs, leave
    no wrong decision more than 2 symbols from a step flag, and no step flag in the 8 symbols before them."""
    bench, rng, channel = await start_strict(dut, 71, noise=0.0)
    lanes = bench.lanes
    events, symbol = short_excursions(rng, channel, 300 * lanes, 40, angles=(50, 60, 140), lengths=(1, 2))
    await run_traffic(bench, rng, channel, symbol // lanes + 4, QPSK, 4, bubble_rate=0.05)
    await bench.drain()
    missed, harmful = unflagged_wrong(bench, channel, events)
    step = np.concatenate([block["step"] for block in bench.seen], axis=1)
    for start, length, angle in events:
        assert not step[:, start + LAG - 8:start + LAG].any(), f"step flag ahead of {angle} degrees from {start}"
    stats = bench.model.stats
    dut._log.info(f"{harmful} of {2 * len(events)} left wrong decisions, unflagged {missed}, model {stats}")
    assert harmful == 2 * len(events), "an excursion left no wrong decision"
    assert not missed, f"wrong decisions far from a step flag: {missed}"
    assert stats["lean_single"] > 0, "no run of one symbol reached its limit"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_three_symbol_runs_at_14_db(dut):
    """At 14 dB, once the lean levels have settled, returning excursions of 3 symbols at 60 and 120 degrees (30
    degrees from a quarter turn), both signs, leave no wrong decision more than 2 symbols from a step flag."""
    bench, rng, channel = await start_strict(dut, 73)
    lanes = bench.lanes
    events, symbol = short_excursions(rng, channel, 600 * lanes, 60, angles=(60, 120), lengths=(3,))
    events += short_excursions(rng, channel, symbol, 60, angles=(60, 120), lengths=(3,))[0]
    symbol = events[-1][0] + 60
    await run_traffic(bench, rng, channel, symbol // lanes + 4, QPSK, 4, bubble_rate=0.05)
    await bench.drain()
    missed, harmful = unflagged_wrong(bench, channel, events)
    dut._log.info(f"{harmful} of {2 * len(events)} left wrong decisions, unflagged {missed}")
    assert harmful > len(events), "too few excursions left wrong decisions"
    assert not missed, f"wrong decisions far from a step flag: {missed}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_runs_across_the_boundary_at_14_db(dut):
    """At 14 dB, runs of 3 symbols that the pulse shaping leaves on both sides of the decision boundary, 37 degrees
    from a quarter turn one way and then the other (turned by 127, 143 and 127 degrees, or 53, 37 and 53, either
    sign), and runs of 3 at 34 degrees whose middle symbol stands past the boundary on one polarization only (56,
    70 and 56 degrees on one, 56, 42 and 56 on the other), leave no wrong decision more than 2 symbols from a step
    flag. The runs lie 200 symbols apart, so that they hardly lift the lean levels."""
    bench, rng, channel = await start_strict(dut, 83)
    lanes = bench.lanes
    across = [(127, 143, 127), (53, 37, 53)]
    runs = [[(angle, angle) for angle in run] for run in across] * 6
    runs += [list(zip((56, 70, 56), (56, 42, 56))), list(zip((56, 42, 56), (56, 70, 56)))] * 3
    runs = [[(sign * x, sign * y) for x, y in run] for run in runs for sign in (1, -1)]
    rng.shuffle(runs)
    symbol = 600 * lanes
    events = []
    for run in runs:
        symbol += 200 + int(rng.integers(0, 9))
        channel.turns += [(symbol + k, np.radians(pair)) for k, pair in enumerate(run)]
        events.append((symbol, len(run), run[1][0]))
    await run_traffic(bench, rng, channel, (symbol + 200) // lanes + 4, QPSK, 4, bubble_rate=0.05)
    await bench.drain()
    missed, harmful = unflagged_wrong(bench, channel, events)
    stats = bench.model.stats
    dut._log.info(f"{harmful} of {2 * len(events)} left wrong decisions, unflagged {missed}, model {stats}")
    assert harmful > len(events), "too few runs left wrong decisions"
    assert not missed, f"wrong decisions far from a step flag: {missed}"
    assert stats["lean_apart"] > 0, "no pair stood more than half a period apart"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_echo_at_n2(dut):
    """At N = 2 on a quiet link, returning excursions of 4 symbols at 54 to 57 degrees leave no step flag more than
    2 symbols past their last turned symbol. The estimate follows such an excursion within a couple of symbols, so
    the symbols after the return read it 33 to 36 degrees off, past the fold of the lean sums, as an echo of the
    excursion's own sign. Their wrong decisions lie within 2 symbols of a step flag as well."""
    bench, rng, channel = await start_strict(dut, 89, linewidth=1e-5, noise=0.05)
    lanes = bench.lanes
    angles = [sign * angle for angle in (54, 55, 56, 57) for sign in (1, -1)] * 4
    rng.shuffle(angles)
    length = 4
    symbol = 600 * lanes
    events = []
    for angle in angles:
        symbol += 200 + int(rng.integers(0, 9))
        channel.steps += [(symbol, np.radians(angle)), (symbol + length, -np.radians(angle))]
        events.append((symbol, length, angle))
    await run_traffic(bench, rng, channel, (symbol + 200) // lanes + 4, QPSK, 2, bubble_rate=0.1)
    await bench.drain()
    missed, harmful = unflagged_wrong(bench, channel, events)
    _, flagged = turns_and_flags(bench, channel)
    late = [(start, angle, pol) for start, length, angle in events for pol in range(2)
            if flagged[pol, start + length + 2:start + length + 30].any()]
    dut._log.info(f"{harmful} of {2 * len(events)} left wrong decisions, late flags {late}, unflagged {missed}")
    assert harmful > len(events), "too few excursions left wrong decisions"
    assert not late, f"step flags more than 2 symbols after the excursion: {late}"
    assert not missed, f"wrong decisions far from a step flag: {missed}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_opposed_polarizations(dut):
    """On a quiet link, pairs of symbols turned differently on X and Y. A pair at -18 and +30 degrees (either
    way round, either sign) is noise to the lean rule and raises no step flag. A pair at +42 and -42 degrees
    stands near the half period on both polarizations, so Y moves by a period and both symbols are flagged."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 79)
    lanes = bench.lanes
    channel = Channel(rng, lanes, QPSK, linewidth=5e-5, offset=0.0, noise=0.0, sat_rate=0.0)
    channel.loose_flags = False
    apart = [(-18, 30), (30, -18), (18, -30), (-30, 18)]
    opposed = [(42, -42), (-42, 42)]
    events = [(pair, False) for pair in apart] * 2 + [(pair, True) for pair in opposed] * 2
    rng.shuffle(events)
    symbol = 300 * lanes
    placed = []
    for (x_angle, y_angle), near_half in events:
        symbol += 64 + int(rng.integers(0, 9))
        turn = np.radians([x_angle, y_angle])
        channel.turns += [(symbol, turn), (symbol + 1, turn)]
        placed.append((symbol, (x_angle, y_angle), near_half))
    await run_traffic(bench, rng, channel, (symbol + 64) // lanes + 4, QPSK, 4, bubble_rate=0.05)
    await bench.drain()
    step = np.concatenate([block["step"] for block in bench.seen], axis=1)
    for start, pair, near_half in placed:
        near = step[:, start + LAG - 8:start + LAG + 12]
        if near_half:
            assert step[:, start + LAG:start + LAG + 2].all(), f"pair at {pair} degrees from {start} unflagged"
        else:
            assert not near.any(), f"step flag around the pair at {pair} degrees from {start}"
    stats = bench.model.stats
    dut._log.info(f"{len(placed)} pairs, model {stats}")
    assert stats["lean_moved"] > 0, "Y never moved by a period"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_clipped_burst(dut):
    """A full-scale clipped burst at the edge of a fade, with saturating errors and tiny symbols."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 31)
    largest = 0
    for bpsk in (QPSK, BPSK):
        channel = Channel(rng, bench.lanes, bpsk, noise=0.3)
        tag = 0
        for amplitude, blocks in ((256, 3), (900, 4), (12, 4), (256, 3)):
            channel.amplitude = amplitude
            for _ in range(blocks):
                await bench.step(channel.block(), tag=tag, bpsk=bpsk, cpe_n=5)
                largest = max(largest, int(np.abs(np.array(bench.expected_err[-1]["err"])).max()))
                tag += 1
        await bench.drain()
        await bench.reset()
    assert largest >= 511, f"no error reached full scale (largest {largest})"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_change(dut):
    """N and modulation changed between blocks without reset."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 23)
    channel = Channel(rng, bench.lanes, QPSK)
    tag = 0
    for index in range(block_count(bench, 10, 40)):
        bpsk = int(index // 10) % 2
        channel.bpsk = bpsk
        cpe_n = int(rng.integers(0, 16))
        if rng.random() < 0.3:
            await bench.step(None, bpsk=bpsk, cpe_n=cpe_n)
        await bench.step(channel.block(), tag=tag % 256, bpsk=bpsk, cpe_n=cpe_n)
        tag = (tag + 1) % (1 << TAG_W)
    await bench.drain()
    assert bench.model.stats["restarted_levels"] > 0, "no change of setting restarted the excursion level"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_under_traffic(dut):
    """A reset in mid-stream drops the blocks in flight and starts from an empty history and an empty held
    estimate, at every pipeline depth and carrier start phase."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 29)
    channel = Channel(rng, bench.lanes, QPSK)
    tag = await run_traffic(bench, rng, channel, block_count(bench, 5, 20), QPSK, 6, bubble_rate=0.0)
    await bench.reset(cycles=1)
    await bench.step(channel.block(), tag=tag, bpsk=QPSK, cpe_n=6)
    await run_traffic(bench, rng, channel, block_count(bench, 5, 20), QPSK, 6, tag=tag + 1)
    await bench.drain()
    assert bench.checked["out"] > 0

    # Reset with blocks in flight at every depth of the pipeline, then a saturated lead of varying length
    # and a carrier phase anywhere on the turn. The first output whose window reaches a clean symbol has
    # no earlier estimate to step from, and the excursion rule has none until LAG outputs later, so
    # nothing is counted against the empty value held before it.
    quiet = Channel(rng, bench.lanes, QPSK, noise=0.05, sat_rate=0.0)
    starts = CPE_ERR_LAT
    tag = 0
    for index in range(starts):
        bpsk = int(index % 4 == 3)
        cpe_n = (4, 8, 2, 6)[index % 4]
        quiet.bpsk = bpsk
        for _ in range(2):
            await bench.step(quiet.block(), tag=tag, bpsk=bpsk, cpe_n=cpe_n)
            tag = (tag + 1) % (1 << TAG_W)
        for _ in range(index % CPE_ERR_LAT):
            await bench.step(None, bpsk=bpsk, cpe_n=cpe_n)
        await bench.reset(cycles=1)
        quiet.phase = index * 2 * np.pi / starts + rng.uniform(0, 0.05)
        lead = (5 * index) % (2 * bench.lanes)
        quiet.spans = [(quiet.symbol, lead, SAT)]
        for _ in range((lead + 3 * LAG) // bench.lanes + 2):
            await bench.step(quiet.block(), tag=tag, bpsk=bpsk, cpe_n=cpe_n)
            tag = (tag + 1) % (1 << TAG_W)
        await bench.drain()
        check_hold(bench, cpe_n, bpsk)
        clean = clean_windows(bench, cpe_n)
        jumps = np.concatenate(bench.jumps, axis=1)
        step = np.concatenate([block["step"] for block in bench.seen], axis=1)
        excursion = np.concatenate([block["excursion"] for block in bench.seen], axis=1)
        for pol in range(2):
            first = int(np.argmax(clean[pol]))
            assert clean[pol, first], f"no clean window after reset {index}"
            assert not jumps[pol, :first + 1].any(), f"jump number before the first clean estimate, reset {index}"
            assert not step[pol, :first + 1].any(), f"step flag before the first clean estimate, reset {index}"
            assert not excursion[pol, :first + LAG].any(), f"excursion flag against an empty estimate, reset {index}"
    quiet.spans = []
