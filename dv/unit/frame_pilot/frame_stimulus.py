"""Symbol streams for the frame unit tests: frames, quadrant slips, phase jumps and pilot errors."""

import math

import numpy as np

from frame_model import FRAME_LEN, PILOT, SPACING, TRAIN_LEN, TRAINING, cordic, label_quadrant

AMPLITUDE = 200
FLAG_SAT = 0
FLAG_LOW_POWER = 1
FLAG_TRAINING = 2
FLAG_PILOT = 3
FLAG_PAYLOAD = 4
FLAG_ERASED = 5
FLAG_FIRST = 6
FLAG_LAST = 7
FLAG_BURST = 8


def exact_point(target):
    """The measurable angle nearest to `target` (1/1024 turn) and a symbol of nominal amplitude on it."""
    for distance in range(8):
        for angle in ((target + distance) & 1023, (target - distance) & 1023):
            ideal = AMPLITUDE * np.exp(2j * math.pi * angle / 1024)
            for dre in range(-2, 3):
                for dim in range(-2, 3):
                    re, im = int(round(ideal.real)) + dre, int(round(ideal.imag)) + dim
                    if ((cordic(re, im) + 2) >> 2) & 1023 == angle:
                        return angle, re, im
    raise ValueError(f"no measurable angle near {target}")


def pilot_symbol(index):
    """Frame index of pilot k is 64 + 32 k."""
    return TRAIN_LEN + SPACING * index


class Stream:
    """Transmitted frames on both polarizations and what the carrier-phase estimator hands on.

    offsets: starting quadrant offset of each received polarization. slips: (symbol, pol, m), the
    estimator's quadrant reference moves by m from that symbol on. errors: {(symbol, pol): angle}, an
    extra angle on one symbol. jumps: (symbol, pol, angle), the carrier jumps and the estimate follows
    modulo a quarter turn (a half turn in BPSK) four symbols later. exact: {(symbol, pol): e}, a pilot whose measured angle
    error against correction 0 is exactly e in phase units. fade: (first, end), symbols that arrive
    with low power and little amplitude on both polarizations. mix: (symbol, angle), the polarizations
    are rotated into each other by angle from that symbol on. doubts: (symbol, pol), extra symbols
    that the estimator flags. excursions: (first, end, pol, angle), a carrier excursion from first up to
    end that the estimate follows like a jump but without flags of its own. excursion_flags: (symbol,
    pol), symbols that the estimator's excursion rule flags. marks: (symbol, pol, flag bit), symbols
    that arrive with sat or burst set, which the unit only passes on. fields: {(symbol, pol): value}, the
    phase field set outright on a symbol, as a centred estimator's window can leave it at a grid symbol.

    The estimator flags the symbol where its quadrant reference moves (every slip), and the symbol
    where it catches up with a jump when the jump leaves a step of a quarter period or more (an eighth
    of a turn, in QPSK) on the estimate.
    """

    def __init__(self, rng, length, start, swap=False, offsets=(0, 0), slips=(), errors=None, jumps=(),
                 bpsk=False, drift=0.002, exact=None, fade=None, mix=None, doubts=(), excursions=(),
                 excursion_flags=(), marks=(), fields=None):
        self.length = length
        self.start = start
        self.bpsk = bpsk
        index = (start + np.arange(length)) % FRAME_LEN
        self.index = index
        tx = np.zeros((2, length), dtype=np.int64)
        for p in range(2):
            payload = rng.integers(0, 4, length)
            if bpsk:
                payload = 2 * (payload & 1)
            for n in range(length):
                f = index[n]
                if f < TRAIN_LEN:
                    tx[p, n] = label_quadrant(TRAINING[p][f], bpsk)
                elif f % SPACING == 0:
                    tx[p, n] = label_quadrant(PILOT[p][(f - TRAIN_LEN) // SPACING], bpsk)
                else:
                    tx[p, n] = payload[n]
        self.tx = tx
        errors = errors or {}
        # received polarization r carries transmitted polarization r ^ swap
        self.re = np.zeros((2, length), dtype=np.int64)
        self.im = np.zeros((2, length), dtype=np.int64)
        self.phase = np.zeros((2, length), dtype=np.int64)
        self.decision = np.zeros((2, length), dtype=np.int64)
        self.offset = np.zeros((2, length), dtype=np.int64)
        self.doubt = np.zeros((2, length), dtype=np.int64)
        self.low_power = np.zeros((2, length), dtype=np.int64)
        self.excursion = np.zeros((2, length), dtype=np.int64)
        self.marks = np.zeros((2, length), dtype=np.int64)
        for symbol, pol, bit in marks:
            self.marks[pol, symbol] |= 1 << bit
        period = math.pi if bpsk else math.pi / 2
        for symbol, pol, _ in slips:
            self.doubt[pol, symbol] = 1
        for symbol, pol, angle in jumps:
            step = abs(angle - period * round(angle / period))
            if step >= period / 4:
                self.doubt[pol, symbol + 4] = 1
        for symbol, pol in doubts:
            self.doubt[pol, symbol] = 1
        for symbol, pol in excursion_flags:
            self.excursion[pol, symbol] = 1
        jumps = list(jumps)
        for first, end, pol, angle in excursions:
            jumps += [(first, pol, angle), (end, pol, -angle)]
        # received baseband before the carrier phase, with the polarization mixing and the fade
        base_angle = [(math.pi / 2) * tx[r ^ int(swap)] + (0 if bpsk else math.pi / 4) for r in range(2)]
        baseband = [np.exp(1j * a) for a in base_angle]
        if mix is not None:
            symbol, angle = mix
            first, second = baseband[0].copy(), baseband[1].copy()
            baseband[0][symbol:] = math.cos(angle) * first[symbol:] + math.sin(angle) * second[symbol:]
            baseband[1][symbol:] = -math.sin(angle) * first[symbol:] + math.cos(angle) * second[symbol:]
        if fade is not None:
            first, end = fade
            self.low_power[:, first:end] = 1
            for r in range(2):
                baseband[r][first:end] = 0.1 * np.exp(1j * rng.uniform(0, 2 * math.pi, end - first))
        base = rng.uniform(0, 2 * math.pi, 2)
        for r in range(2):
            source = r ^ int(swap)
            quadrant = np.full(length, offsets[r], dtype=np.int64)
            true_phase = base[r] + drift * np.arange(length)
            for symbol, pol, m in slips:
                if pol == r:
                    quadrant[symbol:] += m
            for symbol, pol, angle in jumps:
                if pol == r:
                    true_phase[symbol:] += angle
                    m = int(round(angle / period)) * (2 if bpsk else 1)
                    quadrant[symbol + 4:] += m
            self.offset[r] = quadrant & 3
            noise = np.array([errors.get((n, r), 0.0) for n in range(length)])
            angle = np.angle(baseband[r]) + true_phase + noise
            amplitude = AMPLITUDE * np.abs(baseband[r])
            self.re[r] = np.round(amplitude * np.cos(angle)).astype(np.int64)
            self.im[r] = np.round(amplitude * np.sin(angle)).astype(np.int64)
            estimate = true_phase - (math.pi / 2) * quadrant
            # before the estimate catches up with a jump it still holds the old phase
            for symbol, pol, a in jumps:
                if pol == r:
                    estimate[symbol:symbol + 4] -= a
            field = np.round(estimate / (2 * math.pi) * 1024).astype(np.int64) & 1023
            for (n, pol), value in (fields or {}).items():
                if pol == r:
                    field[n] = value & 1023
            # the CORDIC measures only about a third of the phase codes, so the phase field of an
            # exact pilot moves to the nearest code it can measure
            for (n, pol), error in (exact or {}).items():
                if pol == r:
                    point = 256 * tx[source, n] + (0 if bpsk else 128)
                    angle, self.re[r, n], self.im[r, n] = exact_point((int(field[n]) + point + error) & 1023)
                    field[n] = (angle - point - error) & 1023
            self.phase[r] = field
            seen = np.arctan2(self.im[r], self.re[r]) - field * (2 * math.pi / 1024)
            if bpsk:
                self.decision[r] = np.where(np.cos(seen) >= 0, 0, 2)
            else:
                self.decision[r] = np.floor(np.mod(seen, 2 * math.pi) / (math.pi / 2)).astype(np.int64) & 3

    def blocks(self, lanes):
        """Split into blocks of lanes symbols; a trailing partial block is dropped."""
        result = []
        for b in range(self.length // lanes):
            part = slice(b * lanes, (b + 1) * lanes)
            result.append({
                "re": self.re[:, part], "im": self.im[:, part], "phase": self.phase[:, part],
                "decision": self.decision[:, part], "first": b * lanes,
                "doubt": self.doubt[:, part], "excursion": self.excursion[:, part],
                "low_power": self.low_power[:, part], "marks": self.marks[:, part],
            })
        return result


def cadence(rng, count, period=9, extra=0.03):
    """Input cycles of count blocks: one bubble every period cycles and a few random ones."""
    cycles = []
    cycle = 0
    while len(cycles) < count:
        if cycle % period != period - 1 and rng.random() >= extra:
            cycles.append(cycle)
        cycle += 1
    return cycles


def rate_cadence(count, step, period=9):
    """Input cycles of count blocks at the /2 or /4 rate: a valid block every step cycles, with a bubble
    from the elastic buffer in every period-th of those slots."""
    cycles = []
    slot = 0
    while len(cycles) < count:
        if slot % period != period - 1:
            cycles.append(slot * step)
        slot += 1
    return cycles
