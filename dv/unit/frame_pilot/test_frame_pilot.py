"""Unit tests of the frame and pilot unit against its reference model."""

import math
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from frame_model import CHAIN_STAGE, DOUBT_GUARD, FRAME_LEN, SPACING, TRAIN_LEN, FrameModel, delay_blocks
from frame_stimulus import (FLAG_BURST, FLAG_ERASED, FLAG_FIRST, FLAG_LAST, FLAG_LOW_POWER, FLAG_PAYLOAD,
                            FLAG_PILOT, FLAG_SAT, FLAG_TRAINING, Stream, cadence, pilot_symbol, rate_cadence)

SYM_W = 10
PHASE_W = 10
FLAGS_W = 9
WATCHDOG = int(os.environ.get("SCV_TIMEOUT_CYCLES", "200000"))


def pack(values, width):
    """Pack a (pol, lane[, iq]) array, last index fastest, into one integer."""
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


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.lanes = int(dut.LANES.value)
        self.cycle = 0
        self.events = {}
        self.locked_trace = []
        self.status_trace = []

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
        dut.frame_run.value = 0
        dut.frame_warm.value = 0
        dut.bpsk.value = 0
        dut.miss_limit.value = 3
        dut.diff_decode.value = 0
        dut.hold.value = 0
        dut.in_tag.value = 0
        dut.in_data.value = 0
        dut.in_phase.value = 0
        dut.in_decision.value = 0
        dut.in_flags.value = 0
        dut.in_doubt.value = 0
        dut.in_excursion.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.out_valid.value) == 0, "output valid during reset"
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, stream, schedule_cycles, controls, bpsk=False, miss_limit=3, diff=False):
        """Drive the stream's blocks on the given cycles and return the output blocks."""
        dut = self.dut
        lanes = self.lanes
        blocks = stream.blocks(lanes)[:len(schedule_cycles)]
        by_cycle = dict(zip(schedule_cycles, range(len(blocks))))
        outputs = []
        last = schedule_cycles[len(blocks) - 1] + CHAIN_STAGE + 4
        dut.bpsk.value = int(bpsk)
        dut.miss_limit.value = miss_limit
        dut.diff_decode.value = int(diff)
        self.events = {"slip": 0, "lost": 0, "boundary": 0, "pilot": [0, 0], "error": [0, 0], "count": [0, 0],
                       "error_count": [0, 0]}
        self.locked_trace = []
        self.status_trace = []
        assert last < WATCHDOG, "watchdog"
        for cycle in range(last):
            values = controls(cycle)
            run, warm = values[:2]
            dut.frame_run.value = int(run)
            dut.frame_warm.value = int(warm)
            dut.hold.value = int(values[2]) if len(values) > 2 else 0
            if len(values) > 3:
                dut.diff_decode.value = int(values[3])
            number = by_cycle.get(cycle)
            if number is None:
                dut.in_valid.value = 0
            else:
                b = blocks[number]
                data = np.stack([b["re"], b["im"]], axis=-1)
                dut.in_valid.value = 1
                dut.in_tag.value = number & 0xFF
                dut.in_data.value = pack(data, SYM_W)
                dut.in_phase.value = pack(b["phase"], PHASE_W)
                dut.in_decision.value = pack(b["decision"], 2)
                dut.in_flags.value = pack((b["low_power"] << FLAG_LOW_POWER) | b["marks"], FLAGS_W)
                dut.in_doubt.value = pack(b["doubt"], 1)
                dut.in_excursion.value = pack(b["excursion"], 1)
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.out_valid.value):
                outputs.append({
                    "tag": int(dut.out_tag.value),
                    "data": unpack(int(dut.out_data.value), 2 * lanes * 2, SYM_W, True).reshape(2, lanes, 2),
                    "phase": unpack(int(dut.out_phase.value), 2 * lanes, PHASE_W).reshape(2, lanes),
                    "decision": unpack(int(dut.out_decision.value), 2 * lanes, 2).reshape(2, lanes),
                    "flags": unpack(int(dut.out_flags.value), 2 * lanes, FLAGS_W).reshape(2, lanes),
                })
            self.events["slip"] += int(dut.slip_event.value)
            self.events["lost"] += int(dut.lock_lost.value)
            self.events["boundary"] += int(dut.frame_boundary.value)
            for p in range(2):
                self.events["pilot"][p] += (int(dut.pilot_event.value) >> p) & 1
                self.events["error"][p] += (int(dut.pilot_error.value) >> p) & 1
                self.events["count"][p] += (int(dut.pilot_count.value) >> (2 * p)) & 3
                self.events["error_count"][p] += (int(dut.pilot_error_count.value) >> (2 * p)) & 3
            self.locked_trace.append(int(dut.frame_locked.value))
            self.status_trace.append((int(dut.frame_locked.value), int(dut.pol_swap.value)))
            await FallingEdge(dut.clk)
        dut.in_valid.value = 0
        model = FrameModel(lanes, bpsk=bpsk, miss_limit=miss_limit, diff=diff)
        expected = model.run(list(zip(schedule_cycles, blocks)), controls)
        return model, outputs, expected, blocks


def compare(bench, stream, model, outputs, expected, blocks, diff=False):
    """Every output block against the model, then against the transmitted symbols. Returns the count of
    rotated payload symbols left without an erasure mark."""
    lanes = bench.lanes
    delay = delay_blocks(lanes)
    assert len(outputs) == len(expected) == len(blocks) - delay, (len(outputs), len(expected), len(blocks))
    rotated = 0
    for o, (got, want) in enumerate(zip(outputs, expected)):
        assert got["tag"] == (o + delay) & 0xFF, f"block {o}: tag {got['tag']}"
        b = blocks[o]
        for j in range(lanes):
            role = want["role"][j]
            for p in range(2):
                flags = got["flags"][p, j]
                source = p ^ int(want["swap"][j])
                corr = int(want["correction"][p, j])
                where = f"block {o} lane {j} pol {p} index {want['index'][j]}"
                assert bool(flags >> FLAG_TRAINING & 1) == (role == "training"), where
                assert bool(flags >> FLAG_PILOT & 1) == (role == "pilot"), where
                assert bool(flags >> FLAG_PAYLOAD & 1) == (role == "payload"), where
                assert bool(flags >> FLAG_FIRST & 1) == (want["index"][j] == 0), where
                assert bool(flags >> FLAG_LAST & 1) == (want["index"][j] == FRAME_LEN - 1), where
                assert bool(flags >> FLAG_ERASED & 1) == bool(want["erased"][p, j]), where
                for bit, name in ((FLAG_SAT, "sat"), (FLAG_BURST, "burst")):
                    sent = int(b["marks"][source, j]) >> bit & 1
                    assert flags >> bit & 1 == sent, f"{where}: {name}"
                assert flags >> FLAG_LOW_POWER & 1 == int(b["low_power"][source, j]), f"{where}: low_power"
                assert got["decision"][p, j] == (int(b["decision"][source, j]) - corr) & 3, where
                assert got["phase"][p, j] == (int(b["phase"][source, j]) + 256 * corr) & 1023, where
                assert got["data"][p, j, 0] == b["re"][source, j] and got["data"][p, j, 1] == b["im"][source, j], where
                if role == "payload" and not flags >> FLAG_ERASED & 1:
                    n = b["first"] + j
                    if diff:
                        # the demapper erases a difference whose reference symbol is erased
                        before = outputs[o - 1] if j == 0 else got
                        lane = lanes - 1 if j == 0 else j - 1
                        if before["flags"][p, lane] >> FLAG_ERASED & 1:
                            continue
                        step = (int(got["decision"][p, j]) - int(before["decision"][p, lane])) & 3
                        if step != (stream.tx[p, n] - stream.tx[p, n - 1]) & 3:
                            rotated += 1
                    elif got["decision"][p, j] != stream.tx[p, n]:
                        rotated += 1
    return rotated


def erased_intervals(outputs, expected, pol):
    """(frame number, interval) pairs with an erased payload symbol on one output polarization."""
    seen = set()
    frame = 0
    for got, want in zip(outputs, expected):
        for j, index in enumerate(want["index"]):
            if index == 0:
                frame += 1
            if want["role"][j] == "payload" and got["flags"][pol, j] >> FLAG_ERASED & 1:
                seen.add((frame, (index - TRAIN_LEN) // SPACING))
    return seen


def erased_symbols(outputs, expected, pol):
    """(frame number, frame index) pairs of the erased payload symbols of one output polarization."""
    seen = set()
    frame = 0
    for got, want in zip(outputs, expected):
        for j, index in enumerate(want["index"]):
            if index == 0:
                frame += 1
            if want["role"][j] == "payload" and got["flags"][pol, j] >> FLAG_ERASED & 1:
                seen.add((frame, index))
    return seen


def always_run(cycle):
    return True, False


def frames_cycles(rng, stream, lanes):
    return cadence(rng, stream.length // lanes)


async def scenario(dut, seed, frames=3.3, start=None, controls=always_run, bpsk=False, miss_limit=3, bench=None,
                   diff=False, step=1, **kwargs):
    if bench is None:
        bench = Bench(dut)
        await bench.start()
    else:
        await bench.reset()
    rng = np.random.default_rng(seed)
    lanes = bench.lanes
    if start is None:
        start = FRAME_LEN - 300
    stream = Stream(rng, int(frames * FRAME_LEN), start, bpsk=bpsk, **kwargs)
    cycles = frames_cycles(rng, stream, lanes) if step == 1 else rate_cadence(stream.length // lanes, step)
    if callable(getattr(controls, "place", None)):
        controls.place(cycles, lanes)
    model, outputs, expected, blocks = await bench.run(stream, cycles, controls, bpsk=bpsk, miss_limit=miss_limit,
                                                       diff=diff)
    rotated = compare(bench, stream, model, outputs, expected, blocks, diff=diff)
    assert any(0 in want["index"] for want in expected), "no frame left the unit"
    assert bench.events["slip"] == model.slips, (bench.events["slip"], model.slips)
    assert bench.events["lost"] == model.lock_lost, (bench.events["lost"], model.lock_lost)
    assert bench.events["count"] == model.pilot_count, (bench.events["count"], model.pilot_count)
    assert bench.events["error_count"] == model.pilot_errors, (bench.events["error_count"], model.pilot_errors)
    assert bench.events["pilot"] == model.pilot_events, (bench.events["pilot"], model.pilot_events)
    assert rotated == 0, f"wrong-data: {rotated} rotated payload symbols left without an erasure mark"
    return bench, stream, model, outputs, expected


def symbol_of(start, frame, index):
    """Stream position of frame index `index` in the `frame`-th frame after the stream start."""
    return (FRAME_LEN - start) % FRAME_LEN + frame * FRAME_LEN + index


@cocotb.test()
async def test_training_every_lane(dut):
    """Lock at every lane offset of the last training symbol, with swap and each quadrant offset."""
    lanes = int(dut.LANES.value)
    # every lane in the reduced build, the lanes around the pilot grid and the block edges otherwise
    chosen = range(lanes) if lanes <= 16 else (0, 1, 2, 31, 32, 33, 62, 63, 64)
    for lane in chosen:
        start = (FRAME_LEN - 4 * lanes - (TRAIN_LEN - 1 - lane)) % FRAME_LEN
        swap = bool(lane & 1)
        offsets = (lane % 4, (lane + 1 + lane // 4) % 4)
        bench, stream, model, outputs, expected = await scenario(
            dut, 100 + lane, frames=2.2, start=start, swap=swap, offsets=offsets)
        assert model.locks == 1 and bench.locked_trace[-1] == 1
        assert bench.events["boundary"] >= 1
        assert int(dut.pol_swap.value) == int(swap)
        assert int(dut.quadrant_x.value) == offsets[int(swap)]
        assert int(dut.quadrant_y.value) == offsets[1 - int(swap)]
        assert not erased_intervals(outputs, expected, 0) and not erased_intervals(outputs, expected, 1)


@cocotb.test()
async def test_slip_mid_interval(dut):
    """A +1 slip on X and a -1 slip on Y, each in the middle of one interval. The change of correction
    erases each slip's interval on both outputs."""
    start = FRAME_LEN - 300
    slips = [(symbol_of(start, 1, pilot_symbol(20) + 13), 0, 1), (symbol_of(start, 1, pilot_symbol(57) + 5), 1, -1)]
    bench, stream, model, outputs, expected = await scenario(dut, 2, frames=2.2, start=start, slips=slips)
    assert model.slips == 2
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 20), (1, 57)}, p


@cocotb.test()
async def test_unflagged_jump(dut):
    """One-way quarter-turn jumps at offset 8 of an interval that raise no doubt flag, as the
    fourth-power estimate does not move. The next pilot opens the window that confirms the slip, and
    the interval of the jump leaves erased whole, offsets 8 to 31 included, on both outputs."""
    start = FRAME_LEN - 300
    jumps = [(symbol_of(start, 1, pilot_symbol(40) + 8), 0, math.radians(90)),
             (symbol_of(start, 1, pilot_symbol(90) + 8), 1, math.radians(-90))]
    bench, stream, model, outputs, expected = await scenario(dut, 12, frames=2.2, start=start, jumps=jumps)
    assert not stream.doubt.any()
    assert model.slips == 2
    wanted = {(1, index) for k in (40, 90) for index in range(pilot_symbol(k) + 1, pilot_symbol(k + 1))}
    for pol in range(2):
        assert erased_symbols(outputs, expected, pol) == wanted, pol


@cocotb.test()
async def test_slip_and_back(dut):
    """A slip from symbol 100 to 139 spans pilot 128 only: the two intervals around it are erased on both
    outputs, since that pilot disagrees."""
    start = FRAME_LEN - 300
    slips = [(symbol_of(start, 1, 100), 0, 1), (symbol_of(start, 1, 140), 0, -1)]
    bench, stream, model, outputs, expected = await scenario(dut, 3, frames=2.2, start=start, slips=slips)
    assert model.slips == 0
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 1), (1, 2)}, p


@cocotb.test()
async def test_slip_back_between_pilots(dut):
    """A half-turn slip from symbol 2000 to 2009 touches no pilot. The estimator's doubt flags on its
    two steps erase the one interval that holds it."""
    start = FRAME_LEN - 300
    slips = [(symbol_of(start, 1, 2000), 1, 2), (symbol_of(start, 1, 2010), 1, -2)]
    bench, stream, model, outputs, expected = await scenario(dut, 3, frames=2.2, start=start, slips=slips)
    assert model.slips == 0
    assert erased_intervals(outputs, expected, 1) == {(1, 60)}
    assert not erased_intervals(outputs, expected, 0)


@cocotb.test()
async def test_jump_back_between_pilots(dut):
    """A carrier jump of 100 degrees and back within one interval. The estimator follows it modulo a
    quarter turn with steps far below its doubt limit, and both pilots agree, so the symbols between
    leave rotated by a quarter turn without an erasure mark (known failure)."""
    start = FRAME_LEN - 300
    jumps = [(symbol_of(start, 1, 1990), 0, math.radians(100)), (symbol_of(start, 1, 2008), 0, -math.radians(100))]
    await scenario(dut, 17, start=start, jumps=jumps)


@cocotb.test()
async def test_doubt_flags(dut):
    """Doubt flags on a pilot, on the first and last payload symbols of an interval and in the training
    word, with the polarizations swapped, erase exactly the intervals that hold them."""
    start = FRAME_LEN - 300
    marks = [(TRAIN_LEN - 5, 0), (pilot_symbol(7), 0), (pilot_symbol(20) + 1, 1), (pilot_symbol(33) - 1, 1),
             (pilot_symbol(90) + 17, 0), (pilot_symbol(125) + 31, 1)]
    doubts = [(symbol_of(start, 1, index), pol) for index, pol in marks]
    bench, stream, model, outputs, expected = await scenario(dut, 14, frames=2.4, start=start, swap=True, doubts=doubts)
    for p in range(2):
        wanted = {(1, (index - TRAIN_LEN) // SPACING) for index, pol in marks if pol == p ^ 1 and index >= TRAIN_LEN}
        assert erased_intervals(outputs, expected, p) == wanted, (p, erased_intervals(outputs, expected, p))


@cocotb.test()
async def test_fade_new_polarization(dut):
    """A short fade that returns with the polarizations rotated by 45 degrees: every interval from the
    fade on is erased until the lock is lost, and no wrong symbol leaves unerased."""
    start = FRAME_LEN - 300
    first = symbol_of(start, 1, 1500)
    bench, stream, model, outputs, expected = await scenario(dut, 15, start=start, fade=(first, first + 40),
                                                             mix=(first + 40, np.pi / 4))
    assert model.fades >= 1 and model.lock_lost == 1
    for p in range(2):
        erased = {k for frame, k in erased_intervals(outputs, expected, p) if frame == 1}
        assert set(range((1500 - TRAIN_LEN) // SPACING, 126)) <= erased


@cocotb.test()
async def test_fade_hold_ends(dut):
    """A short fade with no change behind it: the hold erases the fade and the intervals up to the
    sixteenth agreeing pilot after it, then the frame leaves clean."""
    start = FRAME_LEN - 300
    first = symbol_of(start, 1, 1500)
    bench, stream, model, outputs, expected = await scenario(dut, 16, start=start, fade=(first, first + 40))
    assert model.fades >= 1 and model.lock_lost == 0
    fade_first = (1500 - TRAIN_LEN) // SPACING
    fade_last = (1540 - TRAIN_LEN) // SPACING
    for p in range(2):
        erased = sorted(k for frame, k in erased_intervals(outputs, expected, p) if frame == 1)
        assert erased == list(range(erased[0], erased[-1] + 1)), erased
        assert erased[0] <= fade_first and erased[-1] >= fade_last + 14, erased
        assert erased[-1] <= fade_last + 19, erased
        assert not {k for frame, k in erased_intervals(outputs, expected, p) if frame == 2}


@cocotb.test()
async def test_isolated_pilot_errors(dut):
    """Single strong wrong pilots erase the two intervals around them on both outputs and confirm nothing."""
    start = FRAME_LEN - 300
    errors = {}
    for k, pol, angle in ((10, 0, 1.2), (40, 1, -1.3), (90, 0, 2.9)):
        errors[(symbol_of(start, 1, pilot_symbol(k)), pol)] = angle
    bench, stream, model, outputs, expected = await scenario(dut, 4, frames=2.2, start=start, errors=errors)
    assert model.slips == 0
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 9), (1, 10), (1, 39), (1, 40), (1, 89), (1, 90)}, p


@cocotb.test()
async def test_weak_pilot_errors(dut):
    """Wrong pilots whose error stays within 67.5 degrees of the correction erase nothing on their own. A doubt
    flag on either side of such a pilot erases both of its intervals whole on its own output, and a strong
    one erases both of its intervals on both outputs."""
    start = FRAME_LEN - 300
    errors = {}
    for k, pol, angle in ((12, 0, 55), (30, 1, -60), (50, 0, 62), (70, 1, 75), (124, 0, 58)):
        errors[(symbol_of(start, 1, pilot_symbol(k)), pol)] = math.radians(angle)
    # the flag of pilot 50's interval sits on input polarization 0, the one that output 0 reads
    doubts = [(symbol_of(start, 1, pilot_symbol(50) + 6), 0)]
    bench, stream, model, outputs, expected = await scenario(dut, 18, start=start, errors=errors, doubts=doubts)
    assert model.slips == 0
    assert erased_intervals(outputs, expected, 0) == {(1, 49), (1, 50), (1, 69), (1, 70)}
    assert erased_intervals(outputs, expected, 1) == {(1, 69), (1, 70)}
    # the weak pilot erases both intervals whole, not only the span around the flag
    assert len(erased_symbols(outputs, expected, 0)) == 4 * (SPACING - 1)


@cocotb.test()
async def test_weak_pilot_repeated(dut):
    """Two weak pilots two apart with the same offset. The first disagrees because the second repeats its
    offset and erases its two intervals on both outputs. The second stays weak, and a weak pilot does not
    count toward the suspect state, so no suspect run follows."""
    start = FRAME_LEN - 300
    errors = {(symbol_of(start, 1, pilot_symbol(k)), 1): math.radians(55) for k in (40, 42)}
    bench, stream, model, outputs, expected = await scenario(dut, 19, frames=2.2, start=start, errors=errors)
    assert model.slips == 0
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 39), (1, 40)}, p


@cocotb.test()
async def test_weak_pilots_not_suspect(dut):
    """Two weak pilots with opposite offsets two apart on one polarization. Both stay weak and erase
    nothing, and together they start no suspect state."""
    start = FRAME_LEN - 300
    errors = {(symbol_of(start, 1, pilot_symbol(40)), 1): math.radians(55),
              (symbol_of(start, 1, pilot_symbol(42)), 1): -math.radians(55)}
    bench, stream, model, outputs, expected = await scenario(dut, 21, start=start, errors=errors)
    assert model.slips == 0
    assert not erased_intervals(outputs, expected, 1)
    assert not erased_intervals(outputs, expected, 0)


@cocotb.test()
async def test_weak_pilot_both_polarizations(dut):
    """A pilot that reads the same weak offset on both polarizations, as a carrier excursion over it does,
    disagrees and erases its two intervals on both. Opposite weak offsets on the two polarizations stay
    weak. Pilot 124 is decided by the training word."""
    start = FRAME_LEN - 300
    errors = {}
    for k, angles in ((30, (60, 60)), (80, (58, -58)), (124, (-57, -57))):
        for pol in range(2):
            errors[(symbol_of(start, 1, pilot_symbol(k)), pol)] = math.radians(angles[pol])
    bench, stream, model, outputs, expected = await scenario(dut, 22, start=start, errors=errors)
    assert model.slips == 0
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 29), (1, 30), (1, 123), (1, 124)}, p


@cocotb.test()
async def test_weak_pilot_doubt_before(dut):
    """A weak pilot with a doubt flag only in the interval before it, as an estimator slip that crosses
    the pilot and returns on the next pilot leaves it. Both intervals of the weak pilot are erased."""
    start = FRAME_LEN - 300
    errors = {(symbol_of(start, 1, pilot_symbol(50)), 0): math.radians(55),
              (symbol_of(start, 1, pilot_symbol(90)), 1): -math.radians(55)}
    doubts = [(symbol_of(start, 1, pilot_symbol(49) + 20), 0), (symbol_of(start, 1, pilot_symbol(90) + 5), 1)]
    bench, stream, model, outputs, expected = await scenario(dut, 23, start=start, errors=errors, doubts=doubts)
    assert model.slips == 0
    assert erased_intervals(outputs, expected, 0) == {(1, 49), (1, 50)}
    assert erased_intervals(outputs, expected, 1) == {(1, 89), (1, 90)}


@cocotb.test()
async def test_weak_pilot_doubt_before_mid_frame(dut):
    """The same at pilot 64, whose interval reads slot 1 of the table as interval 0 does, since the slot
    index wraps. Only interval 0 drops the doubt flag of the slot before it, so intervals 63 and 64 are
    erased."""
    start = FRAME_LEN - 300
    errors = {(symbol_of(start, 1, pilot_symbol(64)), 0): math.radians(55)}
    doubts = [(symbol_of(start, 1, pilot_symbol(63) + 20), 0)]
    bench, stream, model, outputs, expected = await scenario(dut, 23, start=start, errors=errors, doubts=doubts)
    assert model.slips == 0
    assert erased_intervals(outputs, expected, 0) == {(1, 63), (1, 64)}, erased_intervals(outputs, expected, 0)


@cocotb.test()
async def test_doubt_span(dut):
    """Doubt flags erase the span from the first to the last flag of their interval and two symbols on each
    side, clipped to the interval, on the output polarization that reads them."""
    start = FRAME_LEN - 300
    marks = [(pilot_symbol(20) + 10, 0), (pilot_symbol(20) + 14, 0), (pilot_symbol(45) + 1, 1),
             (pilot_symbol(60) + 30, 1), (pilot_symbol(61) + 3, 1), (pilot_symbol(61) + 9, 1)]
    doubts = [(symbol_of(start, 1, index), pol) for index, pol in marks]
    bench, stream, model, outputs, expected = await scenario(dut, 20, start=start, doubts=doubts)
    want = {0: set(range(pilot_symbol(20) + 8, pilot_symbol(20) + 17)),
            1: set(range(pilot_symbol(45) + 1, pilot_symbol(45) + 4)) | set(range(pilot_symbol(60) + 28, pilot_symbol(61)))
            | set(range(pilot_symbol(61) + 1, pilot_symbol(61) + 12))}
    for p in range(2):
        got = erased_symbols(outputs, expected, p)
        wanted = {(1, index) for index in want[p]}
        assert got == wanted, (p, sorted(got - wanted), sorted(wanted - got))


@cocotb.test()
async def test_excursion_reach(dut):
    """Carrier excursions of 50 and 135 degrees that return before the next pilot, flagged only by the
    excursion rule and only some symbols after they start or only on their return. Each erases its
    flagged interval whole, and the interval before when its first flag lies within 8 + N symbols of its
    interval's start, also across the training word, on the output that reads the flag. No rotated
    symbol leaves unerased."""
    start = FRAME_LEN - 300
    # (pol, angle, first, end, flag) as frame indices of frame 1, or of frame 2 past its end
    events = [(0, 50, pilot_symbol(20) + 1, pilot_symbol(20) + 13, pilot_symbol(20) + 14),
              (0, 50, pilot_symbol(60) + 27, pilot_symbol(60) + 30, pilot_symbol(61) + 2),
              (0, 135, pilot_symbol(125) + 26, pilot_symbol(125) + 29, FRAME_LEN + 4),
              (1, 135, pilot_symbol(80) + 1, pilot_symbol(80) + 11, pilot_symbol(80) + 6),
              (1, 50, pilot_symbol(100) + 22, pilot_symbol(100) + 28, pilot_symbol(101) + 1)]
    excursions = [(symbol_of(start, 1, first), symbol_of(start, 1, end), pol, math.radians(angle))
                  for pol, angle, first, end, _ in events]
    flags = [(symbol_of(start, 1, flag), pol) for pol, _, _, _, flag in events]
    bench, stream, model, outputs, expected = await scenario(dut, 26, frames=2.4, start=start, excursions=excursions,
                                                             excursion_flags=flags)
    assert model.slips == 0

    assert erased_intervals(outputs, expected, 0) == {(1, k) for k in (20, 60, 61, 125)}
    assert erased_intervals(outputs, expected, 1) == {(1, k) for k in (79, 80, 100, 101)}


@cocotb.test()
async def test_excursion_both_polarizations(dut):
    """Carrier excursions of 130 degrees on both polarizations that end on the next pilot and are flagged
    only on their return, two to five symbols after that pilot on one input and three to six on the
    other. Both intervals around the pilot leave erased on both outputs, with the polarizations swapped
    too and across the training word. sat and burst marks leave with their symbols."""
    start = FRAME_LEN - 300
    # (flagged input polarization, interval of the excursion); interval 125 returns on the training word
    events = [(0, 40), (1, 70), (0, 125)]
    excursions, flags = [], []
    for pol, k in events:
        first, end = pilot_symbol(k) + 21, pilot_symbol(k + 1)
        excursions += [(symbol_of(start, 1, first), symbol_of(start, 1, end), r, math.radians(130))
                       for r in range(2)]
        flags += [(symbol_of(start, 1, end + offset + (r != pol)), r) for offset in range(2, 6) for r in range(2)]
    rng = np.random.default_rng(31)
    marks = [(int(symbol), int(rng.integers(2)), bit) for bit in (0, 8)
             for symbol in rng.choice(np.arange(symbol_of(start, 1, 100), symbol_of(start, 1, 4000)), 20)]
    for swap in (False, True):
        bench, stream, model, outputs, expected = await scenario(dut, 32, frames=2.4, start=start, swap=swap,
                                                                 excursions=excursions, excursion_flags=flags,
                                                                 marks=marks)
        assert model.slips == 0
        for p in range(2):
            assert erased_intervals(outputs, expected, p) == {(1, k) for _, e in events for k in (e, e + 1)
                                                              if k < 126}, (swap, p)


@cocotb.test()
async def test_excursion_into_training_word(dut):
    """A 130 degree excursion on both polarizations from offset 22 of interval 125 to training symbol 12 of
    the next frame, flagged only on its return at word offsets 14 to 19. The word still hits and no pilot
    is turned, so interval 125 is erased whole on both outputs from the word's flags."""
    start = FRAME_LEN - 300
    first, end = pilot_symbol(125) + 22, FRAME_LEN + 12
    excursions = [(symbol_of(start, 1, first), symbol_of(start, 1, end), r, math.radians(130)) for r in range(2)]
    flags = [(symbol_of(start, 1, FRAME_LEN + offset), r) for offset in range(14, 20) for r in range(2)]
    bench, stream, model, outputs, expected = await scenario(dut, 34, frames=2.4, start=start, excursions=excursions,
                                                             excursion_flags=flags)
    assert model.slips == 0
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 125)}, p


@cocotb.test()
async def test_late_one_way_jump(dut):
    """One-way carrier jumps on both polarizations at offsets 24 to 31 of an interval: +45, +135, +60,
    -150, -30, +40, -30 and +40 degrees. The excursion flags run from the symbol before the jump to seven
    after it and the lean flags from the jump to five after it, across the next pilot. The estimate stays
    moved, so the flags after the pilot are the jump's own and only the jump's interval is erased, on
    both outputs, in absolute and in differential frames."""
    start = FRAME_LEN - 300
    events = [(10, 24, 45), (20, 25, 135), (30, 26, 60), (40, 27, -150), (50, 28, -30), (60, 29, 40),
              (70, 30, -30), (80, 31, 40)]
    jumps, flags, doubts = [], [], []
    for k, offset, angle in events:
        jump = symbol_of(start, 1, pilot_symbol(k) + offset)
        for r in range(2):
            jumps.append((jump, r, math.radians(angle)))
            flags += [(jump + d + r, r) for d in range(-1, 7)]
            doubts += [(jump + d + r, r) for d in range(5)]
    bench = None
    for diff in (False, True):
        bench, stream, model, outputs, expected = await scenario(dut, 43, frames=2.2, start=start, jumps=jumps,
                                                                 excursion_flags=flags, doubts=doubts, drift=0.0,
                                                                 bench=bench, diff=diff)
        assert len(model.decisions) == 6, (diff, model.decisions)
        for p in range(2):
            assert erased_intervals(outputs, expected, p) == {(1, k) for k, _, _ in events}, (diff, p)


@cocotb.test()
async def test_late_jump_then_excursion(dut):
    """A +60 degree one-way jump on both polarizations at offset 28 of interval 40, excursion-flagged on
    offsets 27 to 31 only, then a +50 degree excursion on offsets 6 to 8 of interval 41 that the lean rule
    flags there. The estimate moved for good and the flags lie within a jump's reach of pilot 41, but
    interval 41's first flag at offset 6 does not continue the jump's run, so they are not carried and
    offsets 4 to 10 are erased. In interval 79 a jump at offset 26 is flagged on offsets 26 to 29 and
    again on offsets 0 and 1 of interval 80, where a +50 degree excursion on offsets 12 to 14 is flagged
    on 12 and 13. Offset 13 lies 16 symbols past the last flag of interval 79, and a jump's lean flags
    reach 15 at N = 4, so interval 80 is erased for its flags, whole in absolute frames and over its
    span in differential ones. Both outputs, no turned symbol left."""
    start = FRAME_LEN - 300
    never = 10 * FRAME_LEN
    # (interval of the jump, its offset, excursion-flagged offsets of its interval and of the next,
    #  excursion offsets in the next interval, step-flagged offsets there)
    events = [(40, 28, range(27, 32), (), (6, 9), (6, 7, 8)), (79, 26, range(26, 30), (0, 1), (12, 15), (12, 13))]
    excursions, flags, doubts = [], [], []
    for k, offset, before, after, (first, end), steps in events:
        for r in range(2):
            excursions.append((symbol_of(start, 1, pilot_symbol(k) + offset), never, r, math.radians(60)))
            excursions.append((symbol_of(start, 1, pilot_symbol(k + 1) + first),
                               symbol_of(start, 1, pilot_symbol(k + 1) + end), r, math.radians(50)))
            flags += [(symbol_of(start, 1, pilot_symbol(k) + o), r) for o in before]
            flags += [(symbol_of(start, 1, pilot_symbol(k + 1) + o), r) for o in after]
            doubts += [(symbol_of(start, 1, pilot_symbol(k + 1) + o), r) for o in steps]
    span = {(1, pilot_symbol(41) + o) for o in range(4, 11)}
    whole = {(1, index) for k in (40, 79) for index in range(pilot_symbol(k) + 1, pilot_symbol(k + 1))}
    bench = None
    for diff in (False, True):
        # a differential frame erases interval 80 over its flags, offsets 0 to 13, and two more
        bench, stream, model, outputs, expected = await scenario(dut, 45, frames=2.2, start=start,
                                                                 excursions=excursions, excursion_flags=flags,
                                                                 doubts=doubts, drift=0.0, bench=bench, diff=diff)
        assert sorted(model.decisions) == [(0, 41, 1), (0, 80, 1), (1, 41, 1), (1, 80, 1)], (diff, model.decisions)
        last = 13 + DOUBT_GUARD + 1 if diff else SPACING
        wanted = whole | span | {(1, pilot_symbol(80) + o) for o in range(1, last)}
        for p in range(2):
            assert erased_symbols(outputs, expected, p) == wanted, (diff, p)


@cocotb.test()
async def test_returning_excursion_on_walk(dut):
    """A +40 degree carrier excursion on both polarizations from offset 26 of interval 50 to offset 2 of
    interval 51, excursion-flagged on offsets 27 to 31 and 0 to 4, on a carrier that walks +28 degrees
    between pilots 50 and 52. The walk alone moves the estimate by 72 units or more across the two
    intervals, but pilot 51 stands 40 degrees ahead, and pilot 52 lies 24 degrees back from it, against the
    direction of the movement. The estimate has not moved for good, so interval 51's flags are not carried
    across pilot 51. In absolute frames intervals 50 and 51 are erased whole on both outputs. In
    differential frames interval 50 is erased whole, since each output's flags there have the other's
    flags in interval 51 for support, and interval 51 loses offsets 1 to 6."""
    start = FRAME_LEN - 300
    excursions = [(symbol_of(start, 1, pilot_symbol(50) + 26), symbol_of(start, 1, pilot_symbol(51) + 3), r,
                   math.radians(40)) for r in range(2)]
    walk = [pilot_symbol(50) + 5, pilot_symbol(50) + 12, pilot_symbol(50) + 19, pilot_symbol(51) + 8,
            pilot_symbol(51) + 14, pilot_symbol(51) + 20, pilot_symbol(51) + 26]
    jumps = [(symbol_of(start, 1, index), r, math.radians(4)) for index in walk for r in range(2)]
    flags = [(symbol_of(start, 1, pilot_symbol(50) + o), r) for o in range(27, 32) for r in range(2)]
    flags += [(symbol_of(start, 1, pilot_symbol(51) + o), r) for o in range(5) for r in range(2)]
    bench = None
    for diff in (False, True):
        bench, stream, model, outputs, expected = await scenario(dut, 46, frames=2.2, start=start, jumps=jumps,
                                                                 excursions=excursions, excursion_flags=flags,
                                                                 drift=0.0, bench=bench, diff=diff)
        assert model.slips == 0
        whole = {(1, index) for index in range(pilot_symbol(50) + 1, pilot_symbol(51))}
        if diff:
            want = whole | {(1, pilot_symbol(51) + o) for o in range(1, 7)}
        else:
            want = whole | {(1, index) for index in range(pilot_symbol(51) + 1, pilot_symbol(52))}
        for p in range(2):
            assert erased_symbols(outputs, expected, p) == want, (diff, p)


@cocotb.test()
async def test_slip_on_block_boundary(dut):
    """The fourth pilot of the window, which confirms the slip, sits in the first and in the last lane of a
    block."""
    lanes = int(dut.LANES.value)
    start = FRAME_LEN - 300
    offset0 = (FRAME_LEN - start) % FRAME_LEN
    for wanted in (0, lanes - 1):
        k = next(k for k in range(30, 120) if (offset0 + FRAME_LEN + pilot_symbol(k + 3)) % lanes == wanted)
        slip = symbol_of(start, 1, pilot_symbol(k) - 1)
        bench, stream, model, outputs, expected = await scenario(dut, 5 + wanted, start=start, slips=[(slip, 0, 1)])
        assert model.slips == 1
        assert erased_intervals(outputs, expected, 0) == {(1, k - 1)}


@cocotb.test()
async def test_consecutive_slips(dut):
    """Slips in two neighbouring intervals erase those two intervals and no others."""
    start = FRAME_LEN - 300
    slips = [(symbol_of(start, 1, pilot_symbol(30) + 10), 0, 1), (symbol_of(start, 1, pilot_symbol(31) + 10), 0, 1)]
    bench, stream, model, outputs, expected = await scenario(dut, 6, frames=2.2, start=start, slips=slips)
    assert erased_intervals(outputs, expected, 0) == {(1, 30), (1, 31)}


@cocotb.test()
async def test_pi_slip_both_signs(dut):
    """A half-turn slip whose pilot errors wrap to both signs is confirmed."""
    start = FRAME_LEN - 300
    slip = symbol_of(start, 1, pilot_symbol(50) + 7)
    errors = {(symbol_of(start, 1, pilot_symbol(51)), 1): 0.3, (symbol_of(start, 1, pilot_symbol(52)), 1): -0.3}
    bench, stream, model, outputs, expected = await scenario(dut, 7, frames=2.2, start=start, slips=[(slip, 1, 2)],
                                                             errors=errors)
    assert model.slips == 1
    assert erased_intervals(outputs, expected, 1) == {(1, 50)}


@cocotb.test()
async def test_third_pilot(dut):
    """A quarter-turn slip with small margins on its first three pilots still confirms from the first. That
    pilot reads 63 degrees from the old correction, so it vouches for neither interval and both are
    erased."""
    start = FRAME_LEN - 300
    slip = symbol_of(start, 1, pilot_symbol(70) + 3)
    errors = {}
    # residual t = 2 e - pi/2 on each pilot: 0.20 pi, 0.25 pi, 0.35 pi against pi/2
    for k, t in ((71, 0.20), (72, 0.25), (73, 0.35)):
        target = (t * math.pi + math.pi / 2) / 2
        errors[(symbol_of(start, 1, pilot_symbol(k)), 0)] = target - math.pi / 2
    bench, stream, model, outputs, expected = await scenario(dut, 8, frames=2.2, start=start, slips=[(slip, 0, 1)],
                                                             errors=errors, drift=0.0)
    assert model.slips == 1
    assert erased_intervals(outputs, expected, 0) == {(1, 70), (1, 71)}


@cocotb.test()
async def test_slip_after_noisy_pilot(dut):
    """Quarter turns at offset 27 of intervals 16 (X, +1) and 123 (Y, -1), with the pilot that opens each
    interval read 55 degrees toward the slip by noise. The window opens at that pilot and confirms from
    it, on the training word for interval 123. The pilot is within 67.5 degrees of the old correction,
    so its two intervals are erased on both outputs and the symbols before the slip leave erased, not
    rotated."""
    start = FRAME_LEN - 300
    slips = [(symbol_of(start, 1, pilot_symbol(16) + 27), 0, 1), (symbol_of(start, 1, pilot_symbol(123) + 27), 1, -1)]
    errors = {(symbol_of(start, 1, pilot_symbol(16)), 0): math.radians(55),
              (symbol_of(start, 1, pilot_symbol(123)), 1): -math.radians(55)}
    bench, stream, model, outputs, expected = await scenario(dut, 33, frames=2.4, start=start, slips=slips,
                                                             errors=errors)
    assert model.decisions == [(0, 16, 1), (1, 123, 3)]
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 15), (1, 16), (1, 122), (1, 123)}, p


@cocotb.test()
async def test_early_change_other_output(dut):
    """One-way -110 degree jumps on both polarizations at offset 23 of intervals 40, 80 and 125, which
    move no estimate by a flag. Noise reads Y's pilot 40 (and pilot 125) 80 degrees toward the jump, so
    Y confirms from that pilot and applies the new correction to the symbols before the jump, while X
    confirms one pilot later (from the training word after interval 125). X reads the pilot at its old
    quadrant, which is no lean toward the slip, so the split rule stays out, and intervals 39, 40, 124 and
    125 leave erased on both outputs. At interval 80 noise reads X's pilot 80 80 degrees
    toward the jump and Y's pilot 81 back to -7 degrees, so X confirms from pilot 80 and Y from pilot 82,
    two pilots apart: intervals 79, 80 and 81 are erased on both. No rotated symbol leaves unerased."""
    start = FRAME_LEN - 300
    jumps = [(symbol_of(start, 1, pilot_symbol(k) + 23), r, math.radians(-110))
             for k in (40, 80, 125) for r in range(2)]
    # both outputs hold a correction of 3 after the first jump and 2 after the second
    exact = {**window_errors(start, 1, 1, 40, (-227,), 0), **window_errors(start, 1, 0, 80, (-227,), 3),
             **window_errors(start, 1, 1, 81, (-20,), 3), **window_errors(start, 1, 1, 125, (-227,), 2)}
    bench, stream, model, outputs, expected = await scenario(dut, 36, frames=2.4, start=start, jumps=jumps,
                                                             exact=exact)
    assert not stream.doubt.any()
    assert sorted(model.decisions) == [(0, 41, 3), (0, 80, 3), (0, 126, 3), (1, 40, 3), (1, 82, 3), (1, 125, 3)], \
        model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, k) for k in (39, 40, 79, 80, 81, 124, 125)}, p


@cocotb.test()
async def test_late_change_other_output(dut):
    """One-way -110 degree jumps on both polarizations at offset 20 of interval 39 of frame 1 and at
    training symbol 56 of frame 3. X confirms from pilot 40 (and pilot 0), while noise reads Y's pilot 40
    (and pilot 0) back to -7 degrees, within the lean limit, so Y confirms one pilot later and keeps the
    old correction on the symbols after the jump. Y's read does not lean toward the slip, so the split rule
    stays out. Intervals 39 and 40 are erased on both outputs, and interval 0 of frame 3, since X's change
    at pilot 0 bounds no payload. In between, a jump on X alone
    late in interval 124 of frame 1 changes X's correction at pilot 125, and one on Y alone at training
    symbol 60 changes Y's at pilot 0 of frame 2, two pilots later across the word: intervals 124 and 125
    are erased on both outputs."""
    start = FRAME_LEN - 300
    jumps = [(symbol_of(start, frame, index), r, math.radians(-110))
             for frame, index in ((1, pilot_symbol(39) + 20), (3, 56)) for r in range(2)]
    jumps += [(symbol_of(start, 1, pilot_symbol(124) + 20), 0, math.radians(-110)),
              (symbol_of(start, 2, 60), 1, math.radians(-110))]
    # Y's correction is 3 after the first jump and 2 after the second
    exact = {**window_errors(start, 1, 1, 40, (-20,), 0), **window_errors(start, 3, 1, 0, (-20,), 2)}
    bench, stream, model, outputs, expected = await scenario(dut, 37, frames=3.4, start=start, jumps=jumps,
                                                             exact=exact)
    assert not stream.doubt.any()
    assert sorted(model.decisions) == [(0, 0, 3), (0, 40, 3), (0, 125, 3), (1, 0, 3), (1, 1, 3), (1, 41, 3)], \
        model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 39), (1, 40), (1, 124), (1, 125), (3, 0)}, p


@cocotb.test()
async def test_phase_jump(dut):
    """A 100 degree carrier jump that the estimator follows modulo a quarter turn."""
    start = FRAME_LEN - 300
    jump = symbol_of(start, 1, pilot_symbol(33) + 12)
    bench, stream, model, outputs, expected = await scenario(dut, 9, frames=2.2, start=start,
                                                             jumps=[(jump, 0, math.radians(100))])
    assert model.slips == 1
    assert erased_intervals(outputs, expected, 0) == {(1, 33)}


@cocotb.test()
async def test_one_way_jump_near_edge(dut):
    """One-way carrier jumps of -30 degrees at offset 1 of interval 69 and +45 degrees at offset 6 of
    interval 26, flagged by the excursion rule from three symbols after the jump on both polarizations.
    The first flag lies within 8 + N of its interval's start, but the estimate stays where the jump took
    it, so the interval before is not erased: one interval each, on both outputs. A 50 degree excursion on
    offsets 27 to 30 of interval 60, flagged only at offset 2 of interval 61 on input 0, rides on a carrier
    that walks 24 degrees between pilots 60 and 62, which stays below the moved limit: output 0 keeps the
    reach-back and erases intervals 60 and 61."""
    start = FRAME_LEN - 300
    events = [(pilot_symbol(69) + 1, -30), (pilot_symbol(26) + 6, 45)]
    jumps = [(symbol_of(start, 1, index), r, math.radians(angle)) for index, angle in events for r in range(2)]
    walk = [pilot_symbol(60) + 5, pilot_symbol(60) + 12, pilot_symbol(60) + 20, pilot_symbol(61) + 10,
            pilot_symbol(61) + 18, pilot_symbol(61) + 26]
    jumps += [(symbol_of(start, 1, index), r, math.radians(4)) for index in walk for r in range(2)]
    excursions = [(symbol_of(start, 1, pilot_symbol(60) + 27), symbol_of(start, 1, pilot_symbol(60) + 30), 0,
                   math.radians(50))]
    flags = [(symbol_of(start, 1, index + offset), r) for index, _ in events for offset in range(3, 7)
             for r in range(2)]
    flags.append((symbol_of(start, 1, pilot_symbol(61) + 2), 0))
    bench, stream, model, outputs, expected = await scenario(dut, 38, frames=2.2, start=start, jumps=jumps, drift=0.0,
                                                             excursions=excursions, excursion_flags=flags)
    assert model.slips == 0
    assert erased_intervals(outputs, expected, 0) == {(1, 26), (1, 60), (1, 61), (1, 69)}
    assert erased_intervals(outputs, expected, 1) == {(1, 26), (1, 69)}


@cocotb.test()
async def test_jump_on_one_polarization(dut):
    """A -30 degree one-way turn at offset 1 of interval 90 on input 0 only, flagged from three symbols after it
    on input 0, as an equalizer that walks on one polarization can leave. A carrier jump moves both estimates,
    so with input 1 unmoved the reach-back stays: output 0 erases intervals 89 and 90."""
    start = FRAME_LEN - 300
    index = pilot_symbol(90) + 1
    jumps = [(symbol_of(start, 1, index), 0, math.radians(-30))]
    flags = [(symbol_of(start, 1, index + offset), 0) for offset in range(3, 7)]
    bench, stream, model, outputs, expected = await scenario(dut, 49, frames=2.2, start=start, jumps=jumps, drift=0.0,
                                                             excursion_flags=flags)
    assert model.slips == 0
    assert {(1, 89), (1, 90)} <= erased_intervals(outputs, expected, 0)


@cocotb.test()
async def test_jump_on_pilot(dut):
    """Quarter-turn jumps of -90 degrees on both polarizations right at pilots 34 and 50, each pilot read
    between the two corrections and more than 45 degrees toward the slip on both outputs. Both outputs
    confirm from the pilot, and only the interval before it is erased, on both outputs: pilot 34 reads
    -50 degrees on both, pilot 50 -70 degrees on output 0 (strong) and -60 on output 1."""
    start = FRAME_LEN - 300
    reads = {34: (-142, -142), 50: (-199, -171)}
    jumps = [(symbol_of(start, 1, pilot_symbol(k)), r, math.radians(-90)) for k in reads for r in range(2)]
    exact = {}
    for n, (k, errors) in enumerate(reads.items()):
        for r in range(2):
            exact.update(window_errors(start, 1, r, k, (errors[r],), -n % 4))
    bench, stream, model, outputs, expected = await scenario(dut, 39, frames=2.2, start=start, jumps=jumps,
                                                             exact=exact)
    assert sorted(model.decisions) == sorted((r, k, 3) for r in range(2) for k in (34, 50)), model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 33), (1, 49)}, p


@cocotb.test()
async def test_quarter_turns_consecutive_intervals(dut):
    """Two one-way quarter turns on both polarizations in consecutive intervals k and k + 1, at offsets 6
    to 26, no flag: +90 then +90 degrees in intervals 112 and 113 and -90 then -90 in intervals 20 and
    21, where pilot k + 1 reads offset 1 (or 3) and the pilots after it offset 2, so both outputs confirm
    a half turn from pilot k + 1, which disagrees. +90 then -90 in intervals 50 and 51 and -90 then +90
    in 80 and 81 confirm nothing. Each pair erases intervals k and k + 1 on both outputs, no more, and
    leaves no rotated symbol."""
    start = FRAME_LEN - 300
    pairs = [(20, 6, -90, 26, -90), (50, 26, 90, 6, -90), (80, 16, -90, 12, 90), (112, 10, 90, 22, 90)]
    jumps = []
    for k, first, first_angle, second, second_angle in pairs:
        for r in range(2):
            jumps.append((symbol_of(start, 1, pilot_symbol(k) + first), r, math.radians(first_angle)))
            jumps.append((symbol_of(start, 1, pilot_symbol(k + 1) + second), r, math.radians(second_angle)))
    bench, stream, model, outputs, expected = await scenario(dut, 43, frames=2.4, start=start, jumps=jumps)
    assert not stream.doubt.any()
    assert sorted(model.decisions) == sorted((r, k, 2) for r in range(2) for k in (21, 113)), model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, k + d) for k, *_ in pairs for d in range(2)}, p


@cocotb.test()
async def test_polarization_step_mixed_pilot(dut):
    """A 45 degree polarization step at offset 16 of interval 91. Output 0's estimator flags the step,
    while output 1 has no flag in interval 91 and reads pilots 92 and 93 in the right quadrant, pilot 92
    40 degrees off. Output 0's flags erase interval 91 of both outputs, because output 1's pilot 92 reads
    mixed. Both estimators flag every interval after it. Earlier, a flag on output 0 alone in interval
    50, with clean pilots around it, erases nothing on output 1. The same stream decoded differentially
    erases interval 91 on both outputs as well."""
    start = FRAME_LEN - 300
    step = symbol_of(start, 1, pilot_symbol(91) + 16)
    doubts = [(symbol_of(start, 1, pilot_symbol(91) + offset), 0) for offset in (17, 30)]
    doubts += [(symbol_of(start, 1, pilot_symbol(k) + offset), r) for k in range(92, 111) for r, offset in
               ((0, 10), (1, 20))]
    doubts.append((symbol_of(start, 1, pilot_symbol(50) + 10), 0))
    exact = {(symbol_of(start, 1, pilot_symbol(k)), 0): 0 for k in (92, 93)}
    for k, error in ((92, 114), (93, -284), (94, 284), (95, 0), (96, 0)):
        exact[(symbol_of(start, 1, pilot_symbol(k)), 1)] = error % 1024
    bench = None
    for diff in (False, True):
        bench, stream, model, outputs, expected = await scenario(dut, 40, frames=2.2, start=start, exact=exact,
                                                                 doubts=doubts, mix=(step, np.pi / 4), bench=bench,
                                                                 diff=diff)
        erased = erased_intervals(outputs, expected, 1)
        assert (1, 91) in erased and (1, 50) not in erased and (1, 90) not in erased, (diff, sorted(erased))
        assert (1, 91) in erased_intervals(outputs, expected, 0), diff
        assert (1, 50) in erased_intervals(outputs, expected, 0), diff
    mixed = [n for n in range(step, symbol_of(start, 1, pilot_symbol(92)))
             if stream.decision[1, n] != (stream.tx[1, n] + stream.offset[1, n]) % 4]
    assert mixed, "the step left interval 91 of output 1 right"


@cocotb.test()
async def test_differential_jump(dut):
    """Differential frames with quarter-turn carrier jumps that raise no flag: +90 degrees at frame index
    1000 and -90 degrees at offset 1 of interval 70 on both polarizations, and +90 degrees on input 1 alone
    in interval 100, as an estimator slip without a flag shows. Each turns one difference and changes a
    correction at the next pilot with no step flag to explain it, so its interval is erased on both
    outputs. A flagged slip in interval 40 still costs only its flag and two symbols on each side."""
    start = FRAME_LEN - 300
    jumps = [(symbol_of(start, 1, index), r, math.radians(angle))
             for index, angle in ((1000, 90), (pilot_symbol(70) + 1, -90)) for r in range(2)]
    jumps.append((symbol_of(start, 1, pilot_symbol(100) + 20), 1, math.radians(90)))
    slip = pilot_symbol(40) + 13
    bench, stream, model, outputs, expected = await scenario(dut, 41, frames=2.2, start=start, jumps=jumps,
                                                             slips=[(symbol_of(start, 1, slip), 0, 1)], diff=True)
    assert not stream.doubt[:, :symbol_of(start, 1, slip)].any()
    assert erased_intervals(outputs, expected, 1) == {(1, 29), (1, 70), (1, 100)}
    assert erased_symbols(outputs, expected, 0) - {(1, i) for k in (29, 70, 100)
                                                   for i in range(pilot_symbol(k) + 1, pilot_symbol(k + 1))} \
        == {(1, slip + d) for d in range(-DOUBT_GUARD, DOUBT_GUARD + 1)}


@cocotb.test()
async def test_differential_jump_late_flags(dut):
    """Differential frames with one-way carrier jumps on both polarizations whose step flags start one or
    two symbols after the jump: +50, -50, +60, -60, +135, -135 and -150 degrees mid-frame and +60 in
    interval 125, which the training word after it confirms. A +90 degree jump in interval 80 raises no
    flag of its own, but noise flags offset 24 on input 0 and offset 3 on input 1. The phase field turns
    by the jump's distance to a quarter turn, never by the quarter turns that the change of correction
    takes back, so no flag explains the change and each jump's interval is erased on both outputs. An
    estimator slip of +1 on input 0 and of -1 on input 1, each with its flag, still costs only the flag
    and two symbols on each side."""
    start = FRAME_LEN - 300
    events = [(10, 12, 50, 1), (20, 9, -50, 2), (30, 15, 60, 1), (40, 7, -60, 2), (50, 11, 135, 1),
              (60, 14, -135, 2), (70, 10, -150, 1), (125, 13, 60, 2)]
    jumps, doubts = [], []
    for k, offset, angle, late in events:
        jump = symbol_of(start, 1, pilot_symbol(k) + offset)
        for r in range(2):
            jumps.append((jump, r, math.radians(angle)))
            doubts += [(jump + late + d, r) for d in range(2)]
    jumps += [(symbol_of(start, 1, pilot_symbol(80) + 6), r, math.radians(90)) for r in range(2)]
    doubts += [(symbol_of(start, 1, pilot_symbol(80) + 24), 0), (symbol_of(start, 1, pilot_symbol(80) + 3), 1)]
    slips = [(pilot_symbol(90) + 13, 0, 1), (pilot_symbol(100) + 20, 1, -1)]
    bench, stream, model, outputs, expected = await scenario(
        dut, 42, frames=2.4, start=start, jumps=jumps, doubts=doubts, diff=True,
        slips=[(symbol_of(start, 1, index), pol, m) for index, pol, m in slips])
    intervals = [k for k, _, _, _ in events] + [80]
    for p in range(2):
        wanted = {(1, k) for k in intervals + [90 + 10 * p]}
        erased = erased_intervals(outputs, expected, p)
        assert erased == wanted, (p, sorted(erased - wanted), sorted(wanted - erased))
        whole = {(1, i) for k in intervals for i in range(pilot_symbol(k) + 1, pilot_symbol(k + 1))}
        guard = {(1, slips[p][0] + d) for d in range(-DOUBT_GUARD, DOUBT_GUARD + 1)}
        assert erased_symbols(outputs, expected, p) - whole == guard, p


@cocotb.test()
async def test_differential_jump_read_as_slip(dut):
    """Differential frames with +50 degree carrier jumps on both polarizations at offset 12 of an
    interval, their step flags starting two symbols late, on an estimate of input 0 that walks -35
    degrees across the interval. Input 0's phase field then turns by about -90 degrees, the signature of
    an estimator slip m = 1. In interval 30 input 1's estimate takes the jump as +50 degrees, changes no
    correction and ends 40 degrees off a quarter turn, so output 0's change is not explained and interval
    30 is erased on both outputs. In interval 60 input 1 walks with input 0, both fields read the slip and
    both changes stay explained: only the flags and two symbols on each side are erased, which takes in
    the jump's own difference."""
    start = FRAME_LEN - 300
    jumps, doubts, slips = [], [], []
    for k, walked in ((30, (0,)), (60, (0, 1))):
        jump = symbol_of(start, 1, pilot_symbol(k) + 12)
        for r in range(2):
            jumps.append((jump, r, math.radians(50)))
            doubts += [(jump + 2, r), (jump + 3, r)]
        for r in walked:
            jumps += [(symbol_of(start, 1, pilot_symbol(k) + o), r, math.radians(-5)) for o in (2, 5, 8, 18, 21, 24, 27)]
        if walked == (0,):
            slips.append((jump + 4, 1, -1))
    bench, stream, model, outputs, expected = await scenario(dut, 47, frames=2.2, start=start, jumps=jumps,
                                                             doubts=doubts, slips=slips, drift=0.0, diff=True)
    assert sorted(model.decisions) == [(0, 31, 1), (0, 61, 1), (1, 61, 1)], model.decisions
    jump = pilot_symbol(60) + 12
    for p in range(2):
        whole = {(1, index) for index in range(pilot_symbol(30) + 1, pilot_symbol(31))}
        assert erased_symbols(outputs, expected, p) == whole | {(1, jump + d) for d in range(7)}, p


@cocotb.test()
async def test_differential_read_back(dut):
    """Differential frames with +50 degree carrier jumps on both polarizations at offset 31 of intervals
    39 and 124, flagged only where the estimate catches up, after the pilot. Input 1's estimate takes
    each jump as +50 degrees and changes no correction. Both outputs read the next pilot (40 or 125) back
    to 35 degrees, so output 0 confirms the jump one pilot later, from pilot 41 or by the training word,
    and its read-back pilot leans toward it and disagrees. The change is not explained, so the interval
    before the read-back pilot, which holds the jump's difference, is erased with the one after it on
    both outputs: intervals 39, 40, 124 and 125."""
    start = FRAME_LEN - 300
    jumps, slips = [], []
    for k in (40, 125):
        jump = symbol_of(start, 1, pilot_symbol(k) - 1)
        jumps += [(jump, r, math.radians(50)) for r in range(2)]
        slips.append((jump + 4, 1, -1))
    exact = {}
    for pol, k, correction in ((0, 40, 0), (1, 40, 0), (0, 125, 1), (1, 125, 0)):
        exact.update(window_errors(start, 1, pol, k, (100,), correction))
    bench, stream, model, outputs, expected = await scenario(dut, 48, frames=2.4, start=start, jumps=jumps,
                                                             slips=slips, exact=exact, drift=0.0, diff=True)
    assert sorted(model.decisions) == [(0, 41, 1), (0, 126, 1)], model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, k) for k in (39, 40, 124, 125)}, p


@cocotb.test()
async def test_noise_keeps_lock(dut):
    """Isolated pilot errors just past the decision boundary, one in twelve pilots, never lose lock."""
    start = FRAME_LEN - 300
    rng = np.random.default_rng(10)
    errors = {}
    for k in range(0, 126):
        for pol in range(2):
            if rng.random() < 1 / 12:
                errors[(symbol_of(start, 1, pilot_symbol(k)), pol)] = rng.choice([-1, 1]) * (math.pi / 4 + 0.1)
                errors[(symbol_of(start, 2, pilot_symbol(k)), pol)] = rng.choice([-1, 1]) * (math.pi / 4 + 0.1)
    bench, stream, model, outputs, expected = await scenario(dut, 10, frames=3.3, start=start, errors=errors)
    assert bench.events["lost"] == 0 and model.slips == 0
    assert bench.locked_trace[-1] == 1


@cocotb.test()
async def test_burst_loses_lock(dut):
    """A burst of wrong pilots causes loss of lock, and the frame is completed with erasures."""
    start = FRAME_LEN - 300
    errors = {}
    for k in range(40, 56):
        errors[(symbol_of(start, 1, pilot_symbol(k)), 0)] = (1 if k % 2 else -1) * 1.0
    bench, stream, model, outputs, expected = await scenario(dut, 11, frames=3.3, start=start, errors=errors)
    assert bench.events["lost"] == 1
    indices = [i for want in expected for i in want["index"]]
    assert indices.count(0) - indices.count(FRAME_LEN - 1) in (0, 1) and indices.count(FRAME_LEN - 1) >= 1
    # the frame that lost lock runs to its end, erased from the loss on
    tail = [got["flags"][0, j] for got, want in zip(outputs, expected) for j in range(bench.lanes)
            if want["role"][j] == "payload" and want["index"][j] > FRAME_LEN - 32]
    assert tail and all(f >> FLAG_ERASED & 1 for f in tail)


@cocotb.test()
async def test_warm_lock(dut):
    """With frame_warm one strong training word locks; the pilots picked on the old grid are erased."""
    def warm(cycle):
        return True, True
    bench, stream, model, outputs, expected = await scenario(dut, 12, frames=2.3, controls=warm, swap=True,
                                                             offsets=(2, 1))
    assert model.locks == 1


@cocotb.test()
async def test_frame_run_drop(dut):
    """frame_run low in mid-frame: the frame that has begun is completed with erasures."""
    def controls(cycle):
        return not (1000 <= cycle < 1100), False
    bench, stream, model, outputs, expected = await scenario(dut, 13, frames=3.3, controls=controls)
    indices = [i for want in expected for i in want["index"]]
    assert indices.count(FRAME_LEN - 1) == indices.count(0) or indices.count(FRAME_LEN - 1) + 1 == indices.count(0)


@cocotb.test()
async def test_bpsk(dut):
    """BPSK: half-turn offsets and a half-turn slip."""
    start = FRAME_LEN - 300
    slip = symbol_of(start, 1, pilot_symbol(80) + 9)
    bench, stream, model, outputs, expected = await scenario(dut, 14, start=start, bpsk=True, offsets=(2, 0),
                                                             slips=[(slip, 0, 2)])
    assert model.slips == 1
    assert erased_intervals(outputs, expected, 0) == {(1, 80)}


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset while locked drops every output, and traffic in the first cycle after it starts afresh."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(15)
    stream = Stream(rng, int(1.5 * FRAME_LEN), FRAME_LEN - 300)
    cycles = frames_cycles(rng, stream, bench.lanes)
    await bench.run(stream, cycles, always_run)
    await scenario(dut, 16, frames=2.2, bench=bench)


def window_errors(start, frame, pol, first, errors, correction):
    """Exact pilot errors against the correction in force, from pilot `first` on."""
    return {(symbol_of(start, frame, pilot_symbol(first + k)), pol): (e + 256 * correction) % 1024
            for k, e in enumerate(errors)}


@cocotb.test()
async def test_window_threshold(dut):
    """Window sums at the limit and one pilot LSB either side. The sum moves in steps of 2, because
    |e(c)| and |e(c + m)| always have the same parity. X takes quarter turns against 512, Y half
    turns against 1024. A window at the limit fails and the slip is confirmed one pilot later, from a first
    pilot at 67.5 degrees, which erases its interval too, on both outputs. The half
    turns at the limit leave unexplained pilots whose suspect runs erase both outputs, so the two
    polarizations run apart."""
    start = FRAME_LEN - 300
    bench = None
    for pol, m, errors in ((0, 1, (192, 192, 192, 192)), (1, 2, (448, -448, 320, -320))):
        slips = []
        exact = {}
        for n, (first, delta) in enumerate(((10, -1), (40, 0), (70, 1))):
            slips.append((symbol_of(start, 1, pilot_symbol(first) - 5), pol, m))
            shifted = (errors[0] + delta * (pol == 1),) + errors[1:3] + (errors[3] + delta * (pol == 0),)
            exact.update(window_errors(start, 1, pol, first, shifted, m * n))
        bench, stream, model, outputs, expected = await scenario(dut, 20, frames=2.4, start=start, slips=slips,
                                                                 exact=exact, bench=bench)
        assert sorted(model.decisions) == [(pol, 11, m), (pol, 41, m), (pol, 70, m)]
        if pol == 0:
            for p in range(2):
                assert erased_intervals(outputs, expected, p) == {(1, k) for k in (9, 10, 11, 39, 40, 41, 69, 70)}, p


@cocotb.test()
async def test_noise_on_second_pilot(dut):
    """A quarter-turn slip whose second pilot is hit by noise: confirmed from the first pilot, the noisy
    pilot is unexplained and erases its two intervals, on the other output as well, which also loses the
    interval of the slip."""
    start = FRAME_LEN - 300
    slip = symbol_of(start, 1, pilot_symbol(29) + 20)
    errors = {(symbol_of(start, 1, pilot_symbol(31)), 0): -1.0}
    bench, stream, model, outputs, expected = await scenario(dut, 21, frames=2.4, start=start, slips=[(slip, 0, 1)],
                                                             errors=errors)
    assert model.decisions == [(0, 30, 1)]
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 29), (1, 30), (1, 31)}, p


@cocotb.test()
async def test_window_slides(dut):
    """An isolated pilot error opens a window that fails, and it slides to the slip two pilots later."""
    start = FRAME_LEN - 300
    slip = symbol_of(start, 1, pilot_symbol(21) + 9)
    errors = {(symbol_of(start, 1, pilot_symbol(20)), 0): 1.0}
    bench, stream, model, outputs, expected = await scenario(dut, 22, frames=2.4, start=start, slips=[(slip, 0, 1)],
                                                             errors=errors)
    assert model.decisions == [(0, 22, 1)]
    assert erased_intervals(outputs, expected, 0) == {(1, 19), (1, 20), (1, 21)}


@cocotb.test()
async def test_slip_at_frame_end(dut):
    """Windows still open at the frame end are decided by the next training word: a slip in interval 122
    (window of pilots 123 to 125), one in interval 124 (pilot 125 alone), and one in interval 125 that no
    pilot sees. Each erases its own interval on both outputs, and since X changes its correction at pilot
    123 and Y at pilot 125, interval 123 between them is erased on both as well."""
    start = FRAME_LEN - 300
    slips = [(symbol_of(start, 1, pilot_symbol(122) + 10), 0, 1), (symbol_of(start, 1, pilot_symbol(124) + 10), 1, -1),
             (symbol_of(start, 2, pilot_symbol(125) + 10), 0, 2)]
    bench, stream, model, outputs, expected = await scenario(dut, 23, frames=3.4, start=start, slips=slips)
    assert model.decisions == [(0, 123, 1), (1, 125, 3), (0, 126, 2)]
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 122), (1, 123), (1, 124), (2, 125)}, p


@cocotb.test()
async def test_slip_read_back(dut):
    """One-way quarter turns at offset 8 of intervals 30 (X, +1) and 70 (Y, -1) whose next pilot is
    read back to 35 degrees, so that the window opens one pilot later. The read-back pilot leans toward
    the confirmed slip, disagrees, and the interval of the slip leaves erased whole with the one after
    it, on the other output too."""
    start = FRAME_LEN - 300
    slips = [(symbol_of(start, 1, pilot_symbol(30) + 8), 0, 1), (symbol_of(start, 1, pilot_symbol(70) + 8), 1, -1)]
    exact = {(symbol_of(start, 1, pilot_symbol(31)), 0): 100, (symbol_of(start, 1, pilot_symbol(71)), 1): -100 % 1024}
    bench, stream, model, outputs, expected = await scenario(dut, 27, frames=2.4, start=start, slips=slips,
                                                             exact=exact)
    assert model.decisions == [(0, 32, 1), (1, 72, 3)]
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 30), (1, 31), (1, 70), (1, 71)}, p


@cocotb.test()
async def test_read_back_frame_end(dut):
    """Slips at offset 8 of intervals 121 (X) and 122 (Y) whose next pilot reads back. Their windows
    open at pilots 123 and 124 and are decided by the next training word, which then marks pilot 122 or
    123 on both outputs. Interval 121 must still be in the delay line at that point."""
    start = FRAME_LEN - 300
    slips = [(symbol_of(start, 1, pilot_symbol(121) + 8), 0, 1), (symbol_of(start, 1, pilot_symbol(122) + 8), 1, -1)]
    exact = {(symbol_of(start, 1, pilot_symbol(122)), 0): 100, (symbol_of(start, 1, pilot_symbol(123)), 1): -100 % 1024}
    bench, stream, model, outputs, expected = await scenario(dut, 28, frames=2.4, start=start, slips=slips,
                                                             exact=exact)
    assert model.decisions == [(0, 123, 1), (1, 124, 3)]
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 121), (1, 122), (1, 123)}, p


@cocotb.test()
async def test_lean_limit(dut):
    """Slips at offset 31 of an interval, with the pilot before them at a lean of 63, 64 and 65 units
    toward the slip, up and down, and 65 away from it. From 64 on the pilot disagrees, and its two
    intervals are erased on both outputs. The interval of each slip is erased on both as well."""
    start = FRAME_LEN - 300
    # (pol, interval, slip, lean of pilot `interval` against the correction in force)
    cases = [(0, 10, 1, 63), (0, 30, -1, -64), (0, 50, 1, 65), (0, 70, -1, 65), (0, 90, 1, -65),
             (1, 10, -1, -63), (1, 30, 1, 64), (1, 50, -1, -65), (1, 70, 1, -65), (1, 90, -1, 65)]
    slips = []
    exact = {}
    correction = [0, 0]
    want = {0: set(), 1: set()}
    for pol, k, m, lean in cases:
        slips.append((symbol_of(start, 1, pilot_symbol(k + 1) - 1), pol, m))
        exact.update(window_errors(start, 1, pol, k, (lean,), correction[pol]))
        for p in range(2):
            want[p].add((1, k))
        if lean * m >= 64:
            for p in range(2):
                want[p] |= {(1, k - 1), (1, k)}
        correction[pol] = (correction[pol] + m) % 4
    bench, stream, model, outputs, expected = await scenario(dut, 29, frames=2.4, start=start, slips=slips,
                                                             exact=exact)
    assert len(model.decisions) == len(cases)
    for pol in range(2):
        assert erased_intervals(outputs, expected, pol) == want[pol], pol


@cocotb.test()
async def test_quarter_turn_at_pilot(dut):
    """One-way quarter turns on both polarizations right at a pilot that both outputs read less than 45
    degrees toward the slip, so that both confirm it from the next pilot or by the training word: +90
    degrees at pilot 30 of frame 1 read +35 on both, -90 at pilot 60 read -40 and -25, +90 at pilot 125
    read +30 and confirmed by the word with no pilot pending, and -90 at pilot 123 of frame 2 read -35 and
    confirmed by the word from pilot 124. The pilot leans toward the slip but stays agreeing, and only
    the interval after it is erased, on both outputs. A +90 turn at pilot 90 read +35 on output 0 and +50
    on output 1 is confirmed from different pilots, and the mean of 42.5 degrees takes pilot 90 as old, so
    interval 90 alone is erased."""
    start = FRAME_LEN - 300
    # (frame, pilot, angle, read on output 0 and 1 in phase units, correction in force)
    cases = [(1, 30, 90, (100, 100), 0), (1, 60, -90, (-114, -71), 1), (1, 90, 90, (100, 142), 0),
             (1, 125, 90, (85, 85), 1), (2, 123, -90, (-100, -100), 2)]
    jumps = []
    exact = {}
    for frame, k, angle, reads, correction in cases:
        for r in range(2):
            jumps.append((symbol_of(start, frame, pilot_symbol(k)), r, math.radians(angle)))
            exact.update(window_errors(start, frame, r, k, (reads[r],), correction))
    bench, stream, model, outputs, expected = await scenario(dut, 44, frames=3.4, start=start, jumps=jumps,
                                                             exact=exact)
    assert sorted(model.decisions) == sorted([(0, 31, 1), (1, 31, 1), (0, 61, 3), (1, 61, 3), (0, 91, 1), (1, 90, 1),
                                              (0, 126, 1), (1, 126, 1), (0, 124, 3), (1, 124, 3)]), model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 30), (1, 60), (1, 90), (1, 125), (2, 123)}, p


async def split_scenario(dut, seed, frames, cases, readback=()):
    """Quarter turns on both polarizations at the centre of the pilots of `cases`, (frame, pilot, angle,
    reads of output 0 and 1 in phase units against the correction in force, None to leave one as it
    comes), and turns at offset 8 of the interval before the pilots of `readback`, given the same way."""
    start = FRAME_LEN - 300
    jumps = []
    exact = {}
    correction = 0
    for frame, k, angle, reads, at_pilot in sorted([c + (True,) for c in cases] + [c + (False,) for c in readback]):
        symbol = symbol_of(start, frame, pilot_symbol(k) if at_pilot else pilot_symbol(k - 1) + 8)
        for r in range(2):
            jumps.append((symbol, r, math.radians(angle)))
            if reads[r] is not None:
                exact.update(window_errors(start, frame, r, k, (reads[r],), correction))
        correction = (correction + round(angle / 90)) % 4
    return await scenario(dut, seed, frames=frames, start=start, jumps=jumps, exact=exact)


@cocotb.test()
async def test_split_pilot(dut):
    """Quarter turns at the centre of a pilot that one output reads 45 degrees or more toward the slip and
    the other less, so that the first confirms from that pilot and the second from the next one. The mean
    of both reads decides. Below 45 degrees the pilot is old and only the interval after it is erased: +90
    read at 35 and 50 degrees at pilot 20, -90 read at -54 and -35 (a sum of -254 units) at pilot 80. From
    45 degrees the pilot is new and only the interval before it is erased: -90 read at -60 and -40 at pilot
    40, +90 read at 35 and 55 (a sum of 256) at pilot 61. A +90 turn at offset 8 of interval 99 whose pilot
    100 output 1 reads back to 40 degrees and output 0 at 90 has a mean of about 65 degrees, so interval 99
    alone is erased and none of its symbols leaves rotated."""
    cases = [(1, 20, 90, (100, 142)), (1, 40, -90, (-171, -114)), (1, 61, 90, (100, 156)), (1, 80, -90, (-154, -100))]
    bench, stream, model, outputs, expected = await split_scenario(dut, 45, 2.4, cases,
                                                                   readback=[(1, 100, 90, (None, 114))])
    assert sorted(model.decisions) == sorted([(1, 20, 1), (0, 21, 1), (0, 40, 3), (1, 41, 3), (1, 61, 1), (0, 62, 1),
                                              (0, 80, 3), (1, 81, 3), (0, 100, 1), (1, 101, 1)]), model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 20), (1, 39), (1, 60), (1, 80), (1, 99)}, p


@cocotb.test()
async def test_split_pilot_one_output_turned(dut):
    """A +90 turn at offset 8 of interval 99 whose pilot 100 output 0 reads at 88 degrees and output 1 at its old
    quadrant, as a pilot error of a whole quarter turn on one output reads. The sum of 250 units puts the mean just
    below 45 degrees, but output 1's pilot does not lean toward the slip, so the split rule stays out and
    intervals 99 and 100 are erased with none of their symbols rotated."""
    bench, stream, model, outputs, expected = await split_scenario(dut, 50, 2.4, [], readback=[(1, 100, 90, (250, 0))])
    assert sorted(model.decisions) == [(0, 100, 1), (1, 101, 1)], model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 99), (1, 100)}, p


@cocotb.test()
async def test_split_pilot_frame_end(dut):
    """Split reads decided by the training word. +90 at pilot 125 read at 35 and 50 degrees (old, output 0
    confirmed by the word with no pilot pending) erases interval 125, and read at 60 and 40 (new) interval
    124. -90 at pilot 123 read at -40 and -60 (new, both confirmed by the word) erases interval 122. +90 at
    pilot 122 read at 50 and 35 degrees (old), output 0 confirmed at pilot 125 and output 1 by the word
    from pilot 123, erases interval 122."""
    cases = [(1, 125, 90, (100, 142)), (2, 125, 90, (171, 114)), (3, 123, -90, (-114, -171)), (4, 122, 90, (142, 100))]
    bench, stream, model, outputs, expected = await split_scenario(dut, 46, 5.4, cases)
    assert sorted(model.decisions) == sorted([(1, 125, 1), (0, 126, 1), (0, 125, 1), (1, 126, 1), (1, 123, 3),
                                              (0, 124, 3), (0, 122, 1), (1, 123, 1)]), model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 125), (2, 124), (3, 122), (4, 122)}, p


@cocotb.test()
async def test_half_turn_at_pilot(dut):
    """Half turns on both polarizations at the centre of a pilot, confirmed as m = 2 from that pilot on both
    outputs, read at +100 and -100 degrees at pilot 30, 160 and 110 at pilot 60 and 100 on both at pilot 90. A
    half turn in QPSK is never taken as a jump on the pilot, because two quarter turns in consecutive intervals
    with noise on the middle pilot read the same way, so both intervals around each pilot are erased and no
    symbol leaves rotated."""
    start = FRAME_LEN - 300
    cases = [(30, (284, -284), 0), (60, (455, 313), 2), (90, (284, 284), 0)]
    jumps = []
    exact = {}
    for k, reads, correction in cases:
        for r in range(2):
            jumps.append((symbol_of(start, 1, pilot_symbol(k)), r, math.pi))
            exact.update(window_errors(start, 1, r, k, (reads[r],), correction))
    bench, stream, model, outputs, expected = await scenario(dut, 47, frames=2.4, start=start, jumps=jumps,
                                                             exact=exact)
    assert sorted(model.decisions) == sorted((r, k, 2) for r in range(2) for k in (30, 60, 90)), model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 29), (1, 30), (1, 59), (1, 60), (1, 89), (1, 90)}, p


@cocotb.test()
async def test_suspect_exit(dut):
    """Unexplained pilots 30 and 32 start the suspect state. It holds past four agreeing pilots and ends
    once only one of the last 16 pilots is unexplained, after pilot 46. The other output loses the same
    intervals, from the disagreeing pilot 30 up to the first slot written with the suspect flag, pilot
    32's, and by the suspect flag from there on."""
    start = FRAME_LEN - 300
    errors = {(symbol_of(start, 1, pilot_symbol(k)), 0): 1.2 for k in (30, 32)}
    bench, stream, model, outputs, expected = await scenario(dut, 24, frames=2.4, start=start, errors=errors)
    assert not model.decisions and bench.events["lost"] == 0
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, k) for k in range(29, 46)}, p


@cocotb.test()
async def test_polarization_step_other_output(dut):
    """A 45 degree polarization step at offset 16 of interval 60. Output 0 reads pilots 61 and 62 right
    by chance, while output 1 reads them strongly wrong and turns suspect only when pilot 65 decides its
    window. Output 1's disagreeing pilot 61 erases interval 60 on output 0 as well, so the mixed symbols
    after the step leave erased."""
    start = FRAME_LEN - 300
    step = symbol_of(start, 1, pilot_symbol(60) + 16)
    exact = {(symbol_of(start, 1, pilot_symbol(k)), 0): 0 for k in (61, 62)}
    for k, error in ((61, -284), (62, 284), (63, 0), (64, 0), (65, 0)):
        exact[(symbol_of(start, 1, pilot_symbol(k)), 1)] = error % 1024
    bench, stream, model, outputs, expected = await scenario(dut, 35, frames=2.4, start=start, exact=exact,
                                                             mix=(step, np.pi / 4))
    erased = erased_intervals(outputs, expected, 0)
    assert (1, 60) in erased and (1, 59) not in erased, sorted(erased)
    mixed = [n for n in range(step, symbol_of(start, 1, pilot_symbol(61)))
             if stream.decision[0, n] != (stream.tx[0, n] + stream.offset[0, n]) % 4]
    assert mixed, "the step left interval 60 of output 0 right"


@cocotb.test()
async def test_lock_loss_count(dut):
    """Seven unexplained pilots in 16 keep the lock (frame 1), eight lose it (frame 2)."""
    start = FRAME_LEN - 300
    errors = {}
    for frame, last in ((1, 52), (2, 54)):
        for n, k in enumerate(range(40, last + 1, 2)):
            errors[(symbol_of(start, frame, pilot_symbol(k)), 0)] = 1.0 if n % 2 == 0 else -1.0
    bench, stream, model, outputs, expected = await scenario(dut, 25, start=start, errors=errors)
    assert not model.decisions and bench.events["lost"] == 1
    erased = erased_intervals(outputs, expected, 0)
    assert all((1, k) not in erased for k in range(70, 126)), "frame 1 lost its lock"
    # the stream ends before the last intervals of frame 2 leave the full build
    assert all((2, k) in erased for k in range(60, 120)), "frame 2 kept its lock"


@cocotb.test()
async def test_status_after_reset(dut):
    """frame_locked and pol_swap follow the model in every cycle, from reset through a swapped lock,
    a reset while locked and a straight lock after it."""
    bench = Bench(dut)
    await bench.start()
    for seed, swap in ((17, True), (18, False)):
        _, _, model, _, _ = await scenario(dut, seed, frames=2.2, bench=bench, swap=swap, offsets=(1, 3))
        assert model.locks >= 1 and bench.status_trace[-1] == (1, int(swap))
        length = min(len(bench.status_trace), len(model.status_trace))
        for cycle in range(length):
            assert bench.status_trace[cycle] == model.status_trace[cycle], (
                f"cycle {cycle}: locked, swap {bench.status_trace[cycle]} expected {model.status_trace[cycle]}")


@cocotb.test()
async def test_differential_slips(dut):
    """Differential frames: a confirmed slip, a slip back between pilots and a slip on a pilot each
    cost the span of their flags with two symbols on each side within the interval, no correction is
    applied, and every difference that the demapper keeps matches the transmitted one. The slip and its
    return at offsets 16 and 26 of interval 60 erase offsets 14 to 28, and the slip on pilot 90 erases
    offsets 1 and 2."""
    start = FRAME_LEN - 300
    slips = [(symbol_of(start, 1, pilot_symbol(20) + 13), 0, 1), (symbol_of(start, 1, 2000), 1, 2),
             (symbol_of(start, 1, 2010), 1, -2), (symbol_of(start, 1, pilot_symbol(90)), 0, -1)]
    bench, stream, model, outputs, expected = await scenario(dut, 18, start=start, slips=slips, diff=True)
    assert model.slips == 2
    erased = [sum(1 for got, want in zip(outputs, expected) for j in range(bench.lanes)
                  if want["role"][j] == "payload" and got["flags"][p, j] >> FLAG_ERASED & 1) for p in range(2)]
    span = 2 * DOUBT_GUARD + 1
    assert erased == [span + DOUBT_GUARD, 26 - 16 + span], erased
    assert all(not np.any(want["correction"]) for want in expected)


@cocotb.test()
async def test_rate_cadences(dut):
    """The /2 and /4 rates, a valid block every second or fourth cycle with the elastic buffer's bubbles:
    slips, doubt flags and a slip on a pilot are judged and marked as at full rate, in QPSK and BPSK."""
    start = FRAME_LEN - 300
    bench = None
    for step in (2, 4):
        slips = [(symbol_of(start, 1, pilot_symbol(20) + 13), 0, 1), (symbol_of(start, 1, pilot_symbol(70)), 1, -1)]
        doubts = [(symbol_of(start, 1, pilot_symbol(40) + 3), 0), (symbol_of(start, 2, pilot_symbol(9) + 30), 1)]
        bench, stream, model, outputs, expected = await scenario(dut, 30 + step, start=start, slips=slips,
                                                                 doubts=doubts, step=step, bench=bench)
        assert model.slips == 2
        assert len(model.frame_modes) >= 2, model.frame_modes
        bench, stream, model, outputs, expected = await scenario(
            dut, 40 + step, start=start, bpsk=True, step=step, bench=bench,
            slips=[(symbol_of(start, 1, pilot_symbol(50) + 9), 0, 2)])
        assert model.slips == 1


class FrameControls:
    """frame_run high throughout, with ctrl.hold and cfg.diff_decode set by frame: hold from late in the
    frame before until just after the output side reaches a frame's first symbol, and diff_decode
    switched in the middle of the frame before the one it is meant for."""

    def __init__(self, start, held=(), differential=()):
        self.start = start
        self.held = held
        self.differential = differential
        self.hold_spans = []
        self.diff_spans = []

    def place(self, cycles, lanes):
        delay = delay_blocks(lanes)

        def output_cycle(frame, index):
            return cycles[symbol_of(self.start, frame, index) // lanes + delay] + 1

        self.hold_spans = [(output_cycle(frame - 1, 3000), output_cycle(frame, 100)) for frame in self.held]
        self.diff_spans = [(output_cycle(frame - 1, 2000), output_cycle(frame, 2000)) for frame in self.differential]

    def __call__(self, cycle):
        hold = any(first <= cycle < last for first, last in self.hold_spans)
        diff = any(first <= cycle < last for first, last in self.diff_spans)
        return True, False, hold, diff


@cocotb.test()
async def test_hold_stops_frame_start(dut):
    """ctrl.hold high across the first symbol of frame 2 at the output: frame 1 completes, frame 2 is not
    started at all, and frame 3 starts as usual. This is what a mode change committed in mid-frame sees."""
    start = FRAME_LEN - 300
    controls = FrameControls(start, held=(2,))
    bench, stream, model, outputs, expected = await scenario(dut, 21, frames=3.4, start=start, controls=controls)
    firsts = [o for o, want in enumerate(expected) for j in range(bench.lanes) if want["index"][j] == 0]
    lasts = [o for o, want in enumerate(expected) for j in range(bench.lanes) if want["index"][j] == FRAME_LEN - 1]
    assert len(firsts) == 2 and len(lasts) == 1, (firsts, lasts)
    assert firsts[1] - lasts[0] >= FRAME_LEN // bench.lanes - 1, "frame 2 was started"


class ChainHold:
    """frame_run high throughout, and ctrl.hold high while the chain takes the blocks that hold the pilots
    `first` to `last` of a frame. The chain reads the hold registered on entry, one cycle late."""

    def __init__(self, start, frame, first, last):
        self.symbols = (symbol_of(start, frame, pilot_symbol(first)), symbol_of(start, frame, pilot_symbol(last)))
        self.span = (0, 0)

    def place(self, cycles, lanes):
        first, last = (cycles[symbol // lanes] + CHAIN_STAGE for symbol in self.symbols)
        self.span = (first, last + 1)

    def __call__(self, cycle):
        return True, False, self.span[0] <= cycle < self.span[1]


@cocotb.test()
async def test_excused_pilots(dut):
    """Twelve wrong pilots in a row while ctrl.hold is high, and a fade over twelve pilots with low-power
    symbols, count toward neither the suspect state nor loss of lock. The same runs of wrong pilots
    would reach 8 of 16."""
    start = FRAME_LEN - 300
    errors = {(symbol_of(start, 1, pilot_symbol(k)), pol): (1.3 if k % 2 else -1.3) for k in range(60, 72) for pol in range(2)}
    controls = ChainHold(start, 1, 60, 71)
    bench, stream, model, outputs, expected = await scenario(dut, 30, frames=2.4, start=start, controls=controls,
                                                             errors=errors)
    assert bench.events["lost"] == 0 and bench.locked_trace[-1] == 1
    erased = erased_intervals(outputs, expected, 0)
    wanted = {(1, k) for k in range(59, 72)}
    assert erased == wanted, (sorted(erased - wanted), sorted(wanted - erased))

    first = symbol_of(start, 1, pilot_symbol(20) - 3)
    bench, stream, model, outputs, expected = await scenario(dut, 31, frames=2.4, start=start, bench=bench,
                                                             fade=(first, first + 12 * SPACING))
    assert model.fades >= 1
    assert bench.events["lost"] == 0 and bench.locked_trace[-1] == 1


@cocotb.test()
async def test_diff_change_at_boundary(dut):
    """cfg.diff_decode set in the middle of frame 1 and cleared in the middle of frame 2: frame 1 leaves
    absolute, frame 2 differential and frame 3 absolute again, each whole. An excursion flag at offset 5
    of interval 30 in every frame shows the mode by what it erases: intervals 29 and 30 whole in an
    absolute frame, offsets 3 to 7 in a differential one."""
    start = FRAME_LEN - 300
    controls = FrameControls(start, differential=(2,))
    flags = [(symbol_of(start, frame, pilot_symbol(30) + 5), 0) for frame in (1, 2, 3)]
    bench, stream, model, outputs, expected = await scenario(dut, 22, frames=3.6, start=start, controls=controls,
                                                             excursion_flags=flags)
    assert model.frame_modes == [False, True, False], model.frame_modes
    whole = {index for k in (29, 30) for index in range(pilot_symbol(k) + 1, pilot_symbol(k + 1))}
    span = {pilot_symbol(30) + 5 + d for d in range(-DOUBT_GUARD, DOUBT_GUARD + 1)}
    want = {(frame, index) for frame in (1, 3) for index in whole} | {(2, index) for index in span}
    assert erased_symbols(outputs, expected, 0) == want
    assert not erased_symbols(outputs, expected, 1)


@cocotb.test()
async def test_missed_word_erases_first_interval(dut):
    """A training word missed in lock disagrees, so it erases the last interval of the frame before it
    and, since pilot 0 alone cannot vouch for it, the first interval of its own frame."""
    start = FRAME_LEN - 300
    errors = {(symbol_of(start, 2, index), p): math.pi / 2 for index in range(40) for p in range(2)}
    bench, stream, model, outputs, expected = await scenario(dut, 23, start=start, errors=errors)
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 125), (2, 0)}, erased_intervals(outputs, expected, p)


@cocotb.test()
async def test_late_edge_jumps(dut):
    """One-way jumps on both polarizations near an interval's ends, each flagged across a pilot, erase one
    interval on both outputs, in absolute and in differential frames:

    * +20 degrees at offset 28 of interval 30, flagged on offsets 28 to 31 and 0 to 3 of interval 31. The
      estimate shifts by 57 units, below the moved limit, and the flags after pilot 31 are carried.
    * -70 degrees at offset 28 of interval 50, flagged only on offsets 0 to 4 of interval 51. Both outputs
      change their correction at pilot 51 by -1, which stands for the flag before the pilot.
    * +45 degrees at offset 6 of interval 70, excursion-flagged from offset 7, after the carrier walked -4
      degrees in interval 69. The estimate moves by 116 across intervals 69 and 70 and by 128 across
      interval 70, which fold to opposite signs. The move is still one way, so interval 69 is kept.

    Four cases must stay erased. +22 degrees at offset 8 of interval 120, excursion-flagged from offset 9,
    moves the estimate by 63 units, below the moved limit, so the flag reaches back to interval 119 in
    absolute frames. Step flags on offsets 0 to 3 of interval 111 after a -90 degree jump at
    offset 10 of interval 110, with a 50 degree excursion on offsets 1 to 3, are not carried, because the
    estimate did not shift: a change of correction alone carries nothing. The same excursion at the start
    of interval 101 after a -70 degree jump at offset 10 of interval 100, flagged on offsets 11 to 15 there,
    is not carried either: the estimate shifted and both corrections change at pilot 101, but the jump's
    flags ended early in interval 100, so those of interval 101 continue no run. A step flag at offset 31 of
    interval 89 followed by a 50 degree excursion on offsets 1 to 3 of interval 90, flagged on offsets 1 to
    4, on a carrier that walks +16 degrees later in interval 90: the estimate shifts by 45 units, but all
    of it after pilot 90, so the flags are not carried."""
    start = FRAME_LEN - 300

    def at(k, offset):
        return symbol_of(start, 1, pilot_symbol(k) + offset)

    jumps, excursions, flags, doubts = [], [], [], []
    for r in range(2):
        jumps += [(at(30, 28), r, math.radians(20)), (at(50, 28), r, math.radians(-70)),
                  (at(69, 10), r, math.radians(-4)), (at(70, 6), r, math.radians(45)),
                  (at(110, 10), r, math.radians(-90)), (at(120, 8), r, math.radians(22)),
                  (at(100, 10), r, math.radians(-70))]
        jumps += [(at(90, offset), r, math.radians(4)) for offset in (8, 14, 20, 26)]
        excursions += [(at(k, 1), at(k, 4), r, math.radians(50)) for k in (90, 101, 111)]
        doubts += [(at(30, offset), r) for offset in range(28, 32)] + [(at(31, offset), r) for offset in range(4)]
        doubts += [(at(51, offset), r) for offset in range(5)]
        doubts += [(at(111, offset), r) for offset in range(4)] + [(at(101, offset), r) for offset in range(5)]
        doubts += [(at(100, offset), r) for offset in range(11, 16)]
        doubts += [(at(89, 31), r)] + [(at(90, offset), r) for offset in range(1, 5)]
        flags += [(at(70, offset), r) for offset in range(7, 13)] + [(at(120, offset), r) for offset in range(9, 13)]
    bench = None
    for diff in (False, True):
        bench, stream, model, outputs, expected = await scenario(dut, 53, frames=2.2, start=start, jumps=jumps,
                                                                 excursions=excursions, excursion_flags=flags,
                                                                 doubts=doubts, drift=0.0, bench=bench, diff=diff)
        assert sorted(model.decisions) == sorted((r, k, 3) for r in range(2) for k in (51, 101, 111)), model.decisions
        for p in range(2):
            wanted = {(1, k) for k in (30, 50, 70, 89, 90, 100, 101, 110, 111, 120)}
            if not diff:
                wanted.add((1, 119))
            assert erased_intervals(outputs, expected, p) == wanted, (diff, p)


@cocotb.test()
async def test_centre_split_weak_early(dut):
    """Quarter turns at the centre of a pilot that the late output reads below the lean limit and the early
    output 45 to 67.5 degrees toward the slip, as a step inside the pilot's period leaves them: +90 at pilot 20
    read at 20 and 53 degrees, -90 at pilot 40 read at -4 and -60, +90 at pilot 61 read at 55 and 9.5. The
    early read is not strong, so the sum stays below 45 degrees, the pilot is old on both and only the interval
    after it is erased. The same at the frame end, decided by the training word with no pilot pending on the
    late output (pilot 125 of frame 2) and with the early output confirmed at pilot 125 (pilot 122 of frame 3).
    +90 at pilot 80 read at 17 and 78 degrees has a strong early read, which a pilot a whole quarter turn off on
    one output also gives, so intervals 79 and 80 stay erased."""
    cases = [(1, 20, 90, (56, 151)), (1, 40, -90, (-12, -172)), (1, 61, 90, (158, 27)), (1, 80, 90, (48, 223)),
             (2, 125, 90, (27, 158)), (3, 122, 90, (158, 27))]
    bench, stream, model, outputs, expected = await split_scenario(dut, 48, 4.4, cases)
    assert sorted(model.decisions) == sorted([(1, 20, 1), (0, 21, 1), (1, 40, 3), (0, 41, 3), (0, 61, 1), (1, 62, 1),
                                              (1, 80, 1), (0, 81, 1), (1, 125, 1), (0, 126, 1), (0, 122, 1),
                                              (1, 123, 1)]), model.decisions
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 20), (1, 40), (1, 61), (1, 79), (1, 80), (2, 125),
                                                          (3, 122)}, p


@cocotb.test()
async def test_centre_flag_on_pilot(dut):
    """Quarter turns at the centre of a pilot with the estimator's step flag on that pilot alone, on both inputs,
    as the mixed pilot symbol raises it: +90 at pilot 20 read at 62 and 63 degrees and -90 at pilot 40 read at -65
    and -85, both confirmed from the pilot, and +90 at pilot 61 read at 40 and 57 degrees, a split with a mean of
    49 degrees that takes the pilot as new. Both outputs change at the pilot, so the flag erases nothing after it
    and only the interval before the pilot is erased. An estimator slip on input 0 alone at pilot 80, flagged
    there, changes output 0 only, and its span keeps offsets 1 and 2 of interval 80 erased on output 0."""
    start = FRAME_LEN - 300
    cases = [(1, 20, 90, (176, 179), 0), (1, 40, -90, (-185, -242), 1), (1, 61, 90, (115, 163), 0)]
    jumps = []
    exact = {}
    doubts = []
    for frame, k, angle, reads, correction in cases:
        symbol = symbol_of(start, frame, pilot_symbol(k))
        for r in range(2):
            jumps.append((symbol, r, math.radians(angle)))
            exact.update(window_errors(start, frame, r, k, (reads[r],), correction))
            doubts.append((symbol, r))
    slips = [(symbol_of(start, 1, pilot_symbol(80)), 0, 1)]
    bench, stream, model, outputs, expected = await scenario(dut, 49, frames=2.4, start=start, jumps=jumps,
                                                             exact=exact, doubts=doubts, slips=slips)
    assert sorted(model.decisions) == sorted([(0, 20, 1), (1, 20, 1), (0, 40, 3), (1, 40, 3), (1, 61, 1), (0, 62, 1),
                                              (0, 80, 1)]), model.decisions
    assert erased_intervals(outputs, expected, 0) == {(1, 19), (1, 39), (1, 60), (1, 79), (1, 80)}
    assert erased_intervals(outputs, expected, 1) == {(1, 19), (1, 39), (1, 60), (1, 79)}
    span = {pilot_symbol(80) + offset for offset in (1, 2)}
    assert {index for frame, index in erased_symbols(outputs, expected, 0) if frame == 1
            and pilot_symbol(80) < index < pilot_symbol(81)} == span


@cocotb.test()
async def test_excursion_returned_before_pilot(dut):
    """A +130 degree excursion on both polarizations over offsets 21 to 31 of interval 40 that steps back at pilot
    41, flagged only on its return at offset 3 of interval 41. A walk leaves the phase field at pilots 40, 41 and
    42 at 130, 144 and 49 on input 0 and at 112, 123 and 58 on input 1. Input 1 has moved by 54 units only, 65 of
    them after pilot 41, which is below the moved limit, so the excursion flag reaches back and intervals 40 and 41
    are erased whole on both outputs, with the eleven turned symbols of interval 40."""
    start = FRAME_LEN - 300
    fields = {}
    exact = {}
    excursions = []
    flags = []
    for r, values in enumerate(((130, 144, 49), (112, 123, 58))):
        for k, value in zip((40, 41, 42), values):
            fields[(symbol_of(start, 1, pilot_symbol(k)), r)] = value
        exact.update(window_errors(start, 1, r, 40, (0, 0, 0), 0))
        excursions.append((symbol_of(start, 1, pilot_symbol(40) + 21), symbol_of(start, 1, pilot_symbol(41)), r,
                           math.radians(130)))
        flags.append((symbol_of(start, 1, pilot_symbol(41) + 3), r))
    bench, stream, model, outputs, expected = await scenario(dut, 54, frames=2.2, start=start, fields=fields,
                                                             exact=exact, excursions=excursions,
                                                             excursion_flags=flags)
    assert model.slips == 0
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, 40), (1, 41)}, p


@cocotb.test()
async def test_differential_jump_at_pilot_centre(dut):
    """A +70 degree jump on both polarizations at the centre of pilot 41 in a differential frame, read at 50
    degrees on output 0 and 42 on output 1. The sum resolves the split new, so both corrections change by +1 at
    pilot 41, but output 1 decided the pilot in the old quadrant. The jump is flagged on offsets 0 to 3 of
    interval 41, with no flag in interval 40, and the phase field moves by -57 units, -28 of them by pilot 41.
    The difference at offset 1 of output 1 takes the pilot as its reference and is a quarter turn off, so the
    common change does not carry the flags and their span erases offsets 1 to 5. The change of correction,
    which no estimator slip explains, erases interval 40."""
    start = FRAME_LEN - 300
    fields = {}
    exact = {}
    jumps = []
    doubts = []
    for r, read in enumerate((142, 119)):
        for k, value in zip((40, 41, 42), (300, 272, 243)):
            fields[(symbol_of(start, 1, pilot_symbol(k)), r)] = value
        exact.update(window_errors(start, 1, r, 40, (0, read), 0))
        exact.update(window_errors(start, 1, r, 42, (0,), 1))
        jumps.append((symbol_of(start, 1, pilot_symbol(41)), r, math.radians(70)))
        doubts += [(symbol_of(start, 1, pilot_symbol(41) + offset), r) for offset in range(4)]
    bench, stream, model, outputs, expected = await scenario(dut, 55, frames=2.2, start=start, fields=fields,
                                                             exact=exact, jumps=jumps, doubts=doubts, drift=0.0,
                                                             diff=True)
    assert sorted(model.decisions) == [(0, 41, 1), (1, 42, 1)], model.decisions
    whole = {(1, index) for index in range(pilot_symbol(40) + 1, pilot_symbol(41))}
    span = {(1, pilot_symbol(41) + offset) for offset in range(1, 6)}
    for p in range(2):
        assert erased_symbols(outputs, expected, p) == whole | span, p


@cocotb.test()
async def test_late_edge_jumps_bpsk(dut):
    """One-way jumps on both polarizations in DP-BPSK, whose estimate follows by half turns, so the phase field
    moves by the whole jump folded to a half turn (228 units for +80 and -80 for +100). Late jumps at offset 29
    of intervals 30 (+80) and 50 (+100), flagged on offsets 29 to 31 and 0 to 3 of the next interval, erase only
    their own interval. Early jumps at offset 6 of intervals 70 (+100) and 90 (+80), excursion-flagged from offset
    7, erase only their own interval, because the estimate has moved."""
    start = FRAME_LEN - 300

    def at(k, offset):
        return symbol_of(start, 1, pilot_symbol(k) + offset)

    jumps, flags, doubts = [], [], []
    for r in range(2):
        jumps += [(at(30, 29), r, math.radians(80)), (at(50, 29), r, math.radians(100)),
                  (at(70, 6), r, math.radians(100)), (at(90, 6), r, math.radians(80))]
        for k in (30, 50):
            doubts += [(at(k, offset), r) for offset in range(29, 32)] + [(at(k + 1, offset), r) for offset in range(4)]
        flags += [(at(k, offset), r) for k in (70, 90) for offset in range(7, 13)]
    bench, stream, model, outputs, expected = await scenario(dut, 56, frames=2.2, start=start, bpsk=True,
                                                             jumps=jumps, excursion_flags=flags, doubts=doubts,
                                                             drift=0.0)
    for p in range(2):
        assert erased_intervals(outputs, expected, p) == {(1, k) for k in (30, 50, 70, 90)}, p
