"""Floating-point frame-level model of the receive chain, from ADC codes to decisions, LLRs and erasures."""

import dataclasses
import functools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import frame  # noqa: E402
import pilots  # noqa: E402

BLOCK = 64
EQ_TAPS = 9
EQ_CENTER = EQ_TAPS // 2
# gradient period and loop latencies in cycles; a valid block arrives every RATE_FACTOR cycles
AVERAGE_CYCLES = 8
# DD error return: FE_LAT + CPE_ERR_LAT, plus one valid block for the lagged lanes
DD_RETURN_CYCLES = 8 + 24
FREQ_LATENCY_CYCLES = 8
RATE_FACTOR = {"full": 1, "half": 2, "quarter": 4}
FULL_SYMBOL_RATE = 30.72e9
QPSK_PERIOD = np.pi / 2
BPSK_PERIOD = np.pi
# Doubt rules of the phase estimator, in periods of the estimate: the shorter arc between neighbours and
# the unwrapped movement over DOUBT_SPAN symbols. Each set of erasure rules has its own thresholds.
DOUBT_SPAN = 8
DOUBT_LIMITS = {"present": (1 / 4, 5 / 16), "integrity": (3 / 8, 7 / 16)}
# Step limits of the specified rules at N >= 4 and at N = 2 and 3. The excursion limit is the estimator's own,
# scaled to its mean movement, unless EXCURSION_LIMIT fixes one (in periods) for a comparison.
STEP_LIMIT, STEP_LIMIT_SHORT, EXCURSION_LIMIT = 3 / 8, 1 / 4, None
# Level of the excursion limit, in units of 512 a period: lanes 0 to 7 of every estimator block feed it, each
# capped, with a leak that gives about LEVEL_SYMBOLS of memory, and the limit is a multiple of it between a
# floor and the ceiling. Below EXCURSION_N the rule runs on the estimate of N = 4.
EXCURSION_N = 4
LEVEL_LANES, LEVEL_CAP, LEVEL_SYMBOLS = 8, 127, 1024
EXCURSION_CEILING = 224
# Lean rule: residuals of a leaf against the estimate LEAN_BACK symbols earlier, in units of 512 a period, summed
# over both polarizations (Y moved by a period when both lie LEAN_MOVE or more from zero on opposite sides) and
# over runs of 1 to LEAN_RUN symbols. A sum past LEAN_FOLD counts on the other branch,
# each term is clamped to LEAN_CLAMP, and a run within LEAN_ECHO symbols after a source of the other sign is its
# echo, as is a run of the source's own sign with a value below LEAN_EDGE folded into its sum. A run with a value
# folded into its own sum, or LEAN_EDGE or more the other way, is no source. Each run length has its limit from the
# sum of both levels: slope, offset and floor.
LEAN_BACK, LEAN_RUN, LEAN_OWN, LEAN_FOLD, LEAN_CLAMP, LEAN_ECHO = 9, 4, 192, 352, 400, 20
LEAN_MOVE, LEAN_EDGE = 144, 464
# a same-sign run counts as an echo only from LEAN_SAME_GAP symbols after its source
LEAN_SAME_GAP = 5
# a pair more than LEAN_APART apart, not moved, offers each sum the value one period on, held to LEAN_APART_TERM
LEAN_APART, LEAN_APART_TERM = 256, 180
LEAN_LIMITS = {1: (48, 0, 192), 2: (110, 676, 384), 3: (131, 765, 576), 4: (143, 695, 768)}
LEAN_CEILING = 1536
# guard in symbols around the flagged span of an interval, integrity rules
DOUBT_GUARD = 2
# half-band decimator of the rate adapter, exact coefficients
HALFBAND = np.array([2, 0, -9, 0, 39, 64, 39, 0, -9, 0, 2]) / 128
# T/2 sample of the first symbol instant after the decimators, whose outputs sit on odd input samples
FIRST_INSTANT = {"full": 2.0, "half": 1.5, "quarter": 1.25}
# start matrices 0 to 3 of the equalizer's list, X row (xx, xy) with 1.0 = 32768
START_MATRICES = ((32768, 0), (18919, 26755), (18919, -13377 + 23171j), (18919, -13377 - 23171j))


@dataclasses.dataclass
class ReceiverConfig:
    rate: str = "full"
    modulation: str = "qpsk"
    cpe_n: int = 4
    skew_int: tuple = (0, 0, 0, 0)
    skew_frac: tuple = (0, 0, 0, 0)
    symbol_rate: float = 30.72e9
    timing_gain: float = 2e-3
    cma_step: float = 0.1
    dd_step: float = 0.05
    cma_blocks: int = 512
    fft_captures: int = 4
    freq_gain: float = 0.05
    freq_rate_gain: float = 5e-4
    dd_after_blocks: int = 256
    frame_threshold: float = 0.75
    # BPSK acquisition: the lowest square-law correlation that ends CMA, low enough for 6 dB
    bpsk_gate: float = 0.25
    gate_blocks: int = 64
    # a key of ERASURE_RULES
    erasure: str = "specified"
    # lanes of a phase-estimator block, which pace its excursion level (9 in the reduced build, 65 in the full)
    cpe_lanes: int = 9

    def __post_init__(self):
        if self.rate not in RATE_FACTOR:
            raise ValueError(f"unknown rate {self.rate}")
        if self.erasure not in ERASURE_RULES:
            raise ValueError(f"unknown erasure rules {self.erasure}")
        if self.rate != "full" and self.symbol_rate == FULL_SYMBOL_RATE:
            self.symbol_rate = FULL_SYMBOL_RATE / RATE_FACTOR[self.rate]


# helpers shared by the stages
def cubic(signal, position):
    """Cubic Lagrange interpolation of signal at fractional positions."""
    base = np.floor(position).astype(np.int64)
    frac = position - base
    base = np.clip(base, 1, len(signal) - 3)
    points = [signal[base + k] for k in (-1, 0, 1, 2)]
    weights = (-frac * (frac - 1) * (frac - 2) / 6, (frac + 1) * (frac - 1) * (frac - 2) / 2,
               -(frac + 1) * frac * (frac - 2) / 2, (frac + 1) * frac * (frac - 1) / 6)
    return sum(w * p for w, p in zip(weights, points))


def average_cell(alpha, r_alpha, beta, r_beta, period):
    """Averaging cell on angles in [0, period), with reliability bits.

    The half period is added only when the distance exceeds half a period, so the tie returns the plain
    mean. R is cleared for distances from 3/8 to 5/8 of a period, both ends included.
    """
    pick_alpha = r_alpha & ~r_beta
    pick_beta = r_beta & ~r_alpha
    a = np.where(pick_beta, beta, alpha)
    b = np.where(pick_alpha, alpha, beta)
    delta = np.abs(a - b)
    mean = (a + b) / 2
    mean = np.where(delta > period / 2, np.mod(mean + period / 2, period), mean)
    reliable = ~((delta >= 3 * period / 8) & (delta <= 5 * period / 8))
    return mean, reliable


def tree_estimate(theta, reliable, n, period):
    """Phase estimate of every symbol k from the window k-n..k+n (valid for n <= k < len-n).

    Every tree value carries a support bit, set when a reliable leaf lies beneath it, and enters the next cell
    with its R and its support bit in place of R. So an average of unreliable leaves that its own cell found
    reliable still loses to a reliable sibling.
    """
    def cell(left, right):
        mean, cell_reliable = average_cell(left[0], left[1] & left[2], right[0], right[1] & right[2], period)
        return mean, cell_reliable, left[2] | right[2]

    def shifted(level, first, last):
        return tuple(values[first:last] for values in level)

    leaves = (theta, reliable, reliable)
    a1 = cell(shifted(leaves, 0, -1), shifted(leaves, 1, None))
    a2 = cell(shifted(a1, 0, -1), shifted(a1, 1, None))
    a3 = cell(shifted(a2, 0, -2), shifted(a2, 2, None))
    count = len(theta)
    estimate = np.zeros(count)
    k = np.arange(n, count - n)
    if n <= 4:
        top, left, right = a3, k - n, k + n - 4
    else:
        top, left, right = cell(shifted(a3, 0, -4), shifted(a3, 4, None)), k - n, k + n - 8
    estimate[k] = cell(tuple(values[left] for values in top), tuple(values[right] for values in top))[0]
    return estimate


def excursion_scale(n):
    """Multiplier of the level and floor of the excursion limit at window N."""
    return (52 if n <= 5 else 64), (160 if n == 8 else 144)


class CarrierPhase:
    """Angle-domain trees and jump-number unwrapping over a symbol stream, kept across calls.

    The output lags the input by max(N, 4) symbols, so that the estimate of N = 4, on which the excursion rule
    runs at N = 2 and 3, has its full window.
    """

    def __init__(self, n, modulation, lanes=9):
        self.n = n
        self.lag = max(n, EXCURSION_N)
        self.lanes = lanes
        self.period = QPSK_PERIOD if modulation == "qpsk" else BPSK_PERIOD
        self.offset = np.pi / 4 if modulation == "qpsk" else 0.0
        # the history starts as unreliable zeros, so every call returns a full block
        self.history = np.zeros(2 * self.lag, dtype=complex)
        self.history_marked = np.ones(2 * self.lag, dtype=bool)
        self.last_estimate = None
        self.last_valid = False
        self.last_clean = False
        # Estimate held for windows without a clean leaf. Until the first clean window it is zero and not
        # valid, so nothing steps or jumps against it.
        self.held = 0.0
        self.held_valid = False
        self.reference = 0
        self.recent_position = np.zeros(0)
        self.recent_clean = np.zeros(0, dtype=bool)
        self.recent_estimate = np.zeros(LEAN_BACK)
        self.recent_usable = np.zeros(LEAN_BACK, dtype=bool)
        self.shift = int(np.ceil(np.log2(LEVEL_SYMBOLS / lanes)))
        self.level = (1 << (10 + self.shift)) - 1
        self.lagged_level = self.level
        self.lane = 0
        self.block_total = 0
        self.block_usable = True
        self.limit_units = EXCURSION_CEILING

    def run(self, symbols, saturated, burst=None):
        """Feed a block, return (phase, decision, symbol, marked, step, movement, limit, residual, residual_usable)
        for the block lag symbols behind it.

        saturated and burst both clear a leaf's reliability. marked is saturated or burst, delayed with the
        symbols. step is the shorter arc from the previous estimate and movement the movement over the last
        DOUBT_SPAN estimates, both in periods and zero unless both estimates were not held, and limit is
        the excursion limit in periods that applied to each symbol. residual is the lean rule's residual of each
        leaf against the estimate LEAN_BACK symbols earlier, in units of 512 a period.
        """
        burst = np.zeros(len(symbols), dtype=bool) if burst is None else burst
        n, lag = self.n, self.lag
        stream = np.concatenate([self.history, symbols])
        marked = np.concatenate([self.history_marked, saturated | burst])
        theta = np.mod(np.angle(stream) - self.offset, self.period)
        core = slice(lag, len(stream) - lag)
        estimate = tree_estimate(theta, ~marked, n, self.period)[core]

        # A window whose leaves are all saturated or burst-marked takes the last estimate from a window that
        # had a clean leaf. Held estimates take no part in the doubt rules.
        clean = self._clean_count(marked, n, len(symbols)) > 0
        latest = np.maximum.accumulate(np.where(clean, np.arange(len(clean)), -1))
        estimate = np.where(latest >= 0, estimate[np.maximum(latest, 0)], self.held)
        valid = (latest >= 0) | self.held_valid
        self.held, self.held_valid = estimate[-1], bool(valid[-1])
        previous = estimate[0] if self.last_estimate is None else self.last_estimate
        step = np.diff(np.concatenate([[previous], estimate]))
        step[~(valid & np.concatenate([[self.last_estimate is not None and self.last_valid], valid[:-1]]))] = 0
        jumps = np.where(step > self.period / 2, -1, np.where(step < -self.period / 2, 1, 0))
        reference = self.reference + np.cumsum(jumps)
        self.reference = reference[-1]
        phase = estimate + self.period * reference
        self.last_estimate, self.last_valid = estimate[-1], bool(valid[-1])

        if n >= EXCURSION_N:
            position, position_clean, turn = phase, clean, 2 * np.pi
        else:
            position = tree_estimate(theta, ~marked, EXCURSION_N, self.period)[core]
            position_clean = self._clean_count(marked, EXCURSION_N, len(symbols)) > 0
            turn = self.period
        step_size, movement, limit = self._doubt_measures(step, clean, position, position_clean, turn)

        earlier = np.concatenate([self.recent_estimate, estimate])
        earlier_usable = np.concatenate([self.recent_usable, clean & valid])
        residual = np.mod(np.round((theta[core] - earlier[:len(estimate)]) / self.period * 512) + 256, 512) - 256
        residual_usable = ~marked[core] & earlier_usable[:len(estimate)]
        self.recent_estimate = earlier[-LEAN_BACK:]
        self.recent_usable = earlier_usable[-LEAN_BACK:]

        out = stream[core]
        wraps = int(round(2 * np.pi / self.period))
        decision = np.mod(np.round((np.angle(out) - self.offset - phase) / self.period), wraps).astype(np.int64)
        if self.period == BPSK_PERIOD:
            decision = 2 * decision
        self.history = stream[-2 * lag:]
        self.history_marked = marked[-2 * lag:]
        return phase, decision, out, marked[core], step_size, movement, limit, residual, residual_usable

    def _clean_count(self, marked, n, count):
        """Clean leaves in the window of n on each side of every output symbol."""
        total = np.convolve((~marked).astype(int), np.ones(2 * n + 1, dtype=int), mode="valid")
        return total[self.lag - n:self.lag - n + count]

    def _doubt_measures(self, step, clean, position, position_clean, turn):
        shorter = np.abs(np.mod(step + self.period / 2, self.period) - self.period / 2) / self.period
        shorter[~(clean & np.concatenate([[self.last_clean], clean[:-1]]))] = 0
        self.last_clean = bool(clean[-1])

        span = np.concatenate([self.recent_position, position])
        span_clean = np.concatenate([self.recent_clean, position_clean])
        index = np.arange(len(position)) + len(span) - len(position)
        usable = (index >= DOUBT_SPAN) & position_clean
        usable[usable] = span_clean[index[usable] - DOUBT_SPAN]
        moved = np.zeros(len(position))
        delta = span[index[usable]] - span[index[usable] - DOUBT_SPAN]
        moved[usable] = np.abs(np.mod(delta + turn / 2, turn) - turn / 2) / self.period
        self.recent_position = span[-DOUBT_SPAN:]
        self.recent_clean = span_clean[-DOUBT_SPAN:]
        return shorter, moved, self._limits(moved, usable)

    def _limits(self, moved, usable):
        """Excursion limit of every symbol, from the level after the estimator block two before its own."""
        capped = np.minimum(np.round(moved * 512), LEVEL_CAP).astype(np.int64)
        scale, floor = excursion_scale(self.n)
        limit = np.empty(len(moved))
        k = 0
        while k < len(moved):
            if self.lane == 0:
                self.limit_units = min(max(((self.lagged_level >> self.shift) * scale) >> 6, floor),
                                       EXCURSION_CEILING)
                self.block_total, self.block_usable = 0, True
            take = min(self.lanes - self.lane, len(moved) - k)
            limit[k:k + take] = self.limit_units / 512
            level_lanes = max(min(LEVEL_LANES - self.lane, take), 0)
            self.block_total += int(capped[k:k + level_lanes].sum())
            self.block_usable &= bool(usable[k:k + level_lanes].all())
            self.lane += take
            k += take
            if self.lane == self.lanes:
                self.lagged_level = self.level
                if self.block_usable:
                    self.level += self.block_total - (self.level >> self.shift)
                self.lane = 0
        return limit


def paced_levels(values, usable, lanes, delay=0):
    """Level of every symbol of a stream taken in blocks of lanes symbols, as the phase estimator paces it.

    After every block whose lanes 0 to 7 are all usable, the level takes their values capped at LEVEL_CAP and
    leaks by its 2^s-th part. A block sees the level, shifted down by s, as it stood after the block two before,
    or delay blocks before that. The level starts at all ones.
    """
    shift = int(np.ceil(np.log2(LEVEL_SYMBOLS / lanes)))
    level = (1 << (10 + shift)) - 1
    history = [level] * (2 + delay)
    capped = np.minimum(np.round(values), LEVEL_CAP).astype(np.int64)
    seen = np.empty(len(values), dtype=np.int64)
    for start in range(0, len(values), lanes):
        seen[start:start + lanes] = history[0] >> shift
        head = slice(start, start + LEVEL_LANES)
        if start + lanes <= len(values) and usable[head].all():
            level += int(capped[head].sum()) - (level >> shift)
        history = history[1:] + [level]
    return seen


def lean_flags(residual, usable, lanes):
    """Lean flags over the residual streams of both polarizations (2, symbols), one flag for both outputs.

    The two residuals add, with Y moved by a period when both lie LEAN_MOVE or more from zero on opposite sides.
    A pair left more than LEAN_APART apart offers each sum the value one period on as well, held to
    LEAN_APART_TERM, and leans both ways.
    A run of usable sums rises when its sum, with values past -LEAN_FOLD taken on the other branch and each
    clamped, reaches its limit, and falls likewise.
    A run with no value folded into its sum and none LEAN_EDGE or more the other way is a source of its sign,
    marked at its last symbol, and a rise that starts within LEAN_ECHO symbols after a falling source (or
    the reverse) is its echo and does not count. From LEAN_SAME_GAP symbols after a source on, a run of the
    source's own sign with a value folded into its sum from below LEAN_EDGE is the echo seen from the far side
    and does not count either. A symbol is flagged when it leans the way of a counted run that covers it.
    """
    rho = np.where(usable, residual, 0).astype(np.int64)
    both = usable[0] & usable[1]
    move = np.where((rho[0] >= LEAN_MOVE) & (rho[1] <= -LEAN_MOVE), 512,
                    np.where((rho[0] <= -LEAN_MOVE) & (rho[1] >= LEAN_MOVE), -512, 0))
    total = rho[0] + rho[1] + move
    apart = both & (move == 0) & (np.abs(rho[0] - rho[1]) > LEAN_APART)
    level = sum(paced_levels(np.abs(rho[pol]), usable[pol], lanes, delay=1) for pol in range(2))
    low, high = both & (total <= -LEAN_FOLD), both & (total >= LEAN_FOLD)
    unclear_rise = both & (low | (total >= LEAN_EDGE))
    unclear_fall = both & (high | (total <= -LEAN_EDGE))
    rising = np.clip(np.where(low, total + 1024, total), -LEAN_CLAMP, LEAN_CLAMP)
    falling = np.clip(np.where(high, total - 1024, total), -LEAN_CLAMP, LEAN_CLAMP)
    rising = np.where(apart, np.maximum(rising, np.minimum(total + 512, LEAN_APART_TERM)), rising)
    falling = np.where(apart, np.minimum(falling, np.maximum(total - 512, -LEAN_APART_TERM)), falling)
    count = len(total)

    runs = {}
    source_rise, source_fall = np.zeros(count, dtype=bool), np.zeros(count, dtype=bool)
    for length, (slope, offset, floor) in LEAN_LIMITS.items():
        limit = np.minimum(np.maximum(((level * slope) >> 6) - offset, floor), LEAN_CEILING)
        last = max(count - length + 1, 0)
        up_sum, down_sum = np.zeros(count, dtype=np.int64), np.zeros(count, dtype=np.int64)
        run_usable = np.zeros(count, dtype=bool)
        any_rise, any_fall = np.zeros(count, dtype=bool), np.zeros(count, dtype=bool)
        folded_rise, folded_fall = np.zeros(count, dtype=bool), np.zeros(count, dtype=bool)
        run_usable[:last] = True
        for j in range(length):
            part = slice(j, j + last)
            up_sum[:last] += rising[part]
            down_sum[:last] += falling[part]
            run_usable[:last] &= both[part]
            any_rise[:last] |= unclear_rise[part]
            any_fall[:last] |= unclear_fall[part]
            folded_rise[:last] |= low[part] & (total[part] > -LEAN_EDGE)
            folded_fall[:last] |= high[part] & (total[part] < LEAN_EDGE)
        raw_rise = run_usable & (up_sum >= limit)
        raw_fall = run_usable & (down_sum <= -limit)
        runs[length] = raw_rise, raw_fall, folded_rise, folded_fall
        source_rise[length - 1:] |= (raw_rise & ~any_rise)[:count - length + 1]
        source_fall[length - 1:] |= (raw_fall & ~any_fall)[:count - length + 1]

    def recent(flags, first, reach):
        """Whether flags holds a mark from first to reach symbols before each symbol."""
        seen = np.zeros(count, dtype=bool)
        for j in range(first, reach + 1):
            seen[j:] |= flags[:count - j]
        return seen

    up = (total >= LEAN_OWN) | low | apart
    down = (total <= -LEAN_OWN) | high | apart
    lean = np.zeros(count, dtype=bool)
    for length, (raw_rise, raw_fall, folded_rise, folded_fall) in runs.items():
        late_rise = recent(source_rise, LEAN_SAME_GAP, LEAN_ECHO)
        late_fall = recent(source_fall, LEAN_SAME_GAP, LEAN_ECHO)
        rise = raw_rise & ~recent(source_fall, 1, LEAN_ECHO) & ~(late_rise & folded_rise)
        fall = raw_fall & ~recent(source_rise, 1, LEAN_ECHO) & ~(late_fall & folded_fall)
        lean |= (up & recent(rise, 0, length - 1)) | (down & recent(fall, 0, length - 1))
    return lean


def quadrant_point(decision):
    return np.exp(1j * (np.pi / 4 + np.pi / 2 * decision))


class ReceiverModel:
    """Runs the chain over ADC codes (4 lanes) and returns per-frame results."""

    def __init__(self, config):
        self.config = config
        self.adc_per_symbol = {"full": 2, "half": 4, "quarter": 8}[config.rate]
        self.log = {}

    # front end
    def ingest(self, codes):
        codes = codes.astype(float)
        saturated = (codes == 127) | (codes == -128)
        delay = np.asarray(self.config.skew_int, dtype=float) + np.asarray(self.config.skew_frac) / 4
        lanes = []
        for lane in range(4):
            position = np.arange(codes.shape[1]) - delay[lane]
            lanes.append(cubic(codes[lane], position) if delay[lane] else codes[lane])
            if delay[lane]:
                saturated[lane] = np.roll(saturated[lane], int(np.round(delay[lane])))
        lanes = np.array(lanes)

        # dc removal and i/q orthogonalization, both slow running estimates
        lanes = lanes - _running_mean(lanes, 4096)
        out = np.empty((2, codes.shape[1]), dtype=complex)
        for pol in range(2):
            i_lane, q_lane = lanes[2 * pol], lanes[2 * pol + 1]
            rho = _running_mean(i_lane * q_lane, 4096) / np.maximum(_running_mean(i_lane ** 2, 4096), 1e-9)
            q_lane = q_lane - rho * i_lane
            q_lane = q_lane * np.sqrt(_running_mean(i_lane ** 2, 4096) / np.maximum(_running_mean(q_lane ** 2, 4096), 1e-9))
            out[pol] = i_lane + 1j * q_lane
        sat = np.stack([saturated[0] | saturated[1], saturated[2] | saturated[3]])
        return out, sat

    def rate_adapt(self, samples, sat):
        """Half-band stages for the /2 and /4 modes, each output centered on an odd input sample."""
        stages = {"full": 0, "half": 1, "quarter": 2}[self.config.rate]
        for _ in range(stages):
            samples = np.stack([np.convolve(samples[p], HALFBAND, mode="same")[1::2] for p in range(2)])
            sat = np.stack([np.convolve(sat[p].astype(float), np.ones(5), mode="same")[1::2] > 0 for p in range(2)])
        power = _running_mean(np.sum(np.abs(samples) ** 2, axis=0) / 2, 2048)
        gain = 1 / np.sqrt(np.maximum(power, 1e-12))
        return samples * gain, sat

    def timing(self, samples, sat):
        """Gardner detector, second-order loop and cubic interpolation, two samples per symbol out."""
        count = samples.shape[1] // 2 - 8
        blocks = count // BLOCK
        out = np.empty((2, blocks * BLOCK * 2), dtype=complex)
        out_sat = np.zeros((2, blocks * BLOCK * 2), dtype=bool)
        tau, integral = FIRST_INSTANT[self.config.rate], 0.0
        # the loop is designed in cycles, so the gains per valid block grow with the decimation
        factor = RATE_FACTOR[self.config.rate]
        gain = self.config.timing_gain * factor
        for block in range(blocks):
            base = tau + 2 * (block * BLOCK + np.arange(BLOCK))
            position = np.stack([base, base + 1]).T.reshape(-1)
            if position[-1] + 3 >= samples.shape[1]:
                out = out[:, : block * BLOCK * 2]
                out_sat = out_sat[:, : block * BLOCK * 2]
                break
            chunk = np.stack([cubic(samples[p], position) for p in range(2)])
            nearest = np.round(position).astype(np.int64)
            out_sat[:, block * BLOCK * 2:(block + 1) * BLOCK * 2] = sat[:, nearest] | sat[:, np.floor(position).astype(np.int64)]
            out[:, block * BLOCK * 2:(block + 1) * BLOCK * 2] = chunk
            on_time = chunk[:, 0::2]
            middle = chunk[:, 1::2]
            error = np.sum(np.real(np.conj(middle[:, :-1]) * (on_time[:, 1:] - on_time[:, :-1])))
            error /= (2 * (BLOCK - 1))
            integral += self.config.timing_gain ** 2 * factor ** 2 / 16 * error
            # this detector reads positive when the points lie late, so the position moves against it
            tau -= gain * error + integral
        self.log["timing"] = tau
        return out, out_sat

    # equalizer, frequency and phase loops
    def carrier(self, samples, sat):
        cfg = self.config
        factor = RATE_FACTOR[cfg.rate]
        period_blocks = AVERAGE_CYCLES // factor
        dd_latency = -(-DD_RETURN_CYCLES // factor) + 1
        freq_latency = FREQ_LATENCY_CYCLES // factor
        blocks = samples.shape[1] // (2 * BLOCK) - 1
        seed = 0
        taps = _start_matrix(seed)
        padded = np.concatenate([np.zeros((2, EQ_CENTER), dtype=complex), samples,
                                 np.zeros((2, EQ_TAPS), dtype=complex)], axis=1)
        padded_sat = np.concatenate([np.zeros((2, EQ_CENTER), dtype=bool), sat,
                                     np.zeros((2, EQ_TAPS), dtype=bool)], axis=1)
        bpsk = cfg.modulation == "bpsk"
        power = 2 if bpsk else 4
        phase_nco, frequency, rate = 0.0, None, 0.0
        gradient = np.zeros_like(taps)
        gradient_count = 0
        freq_queue, dd_queue, capture = [], [], []
        cpe = [CarrierPhase(cfg.cpe_n, cfg.modulation, cfg.cpe_lanes) for _ in range(2)]
        lag = cpe[0].lag
        results = {"symbols": [], "phase": [], "decision": [], "sat": [], "step": [], "movement": [], "limit": [],
                   "residual": [], "residual_usable": []}
        coarse_sum = 0.0
        previous = None
        dd_start = None
        cma_end = cfg.cma_blocks
        gate = []

        for block in range(blocks):
            index = 2 * (block * BLOCK + np.arange(BLOCK))
            window = np.stack([padded[:, index + t] for t in range(EQ_TAPS)], axis=-1)[:, :, ::-1]
            output = np.einsum("pqt,qkt->pk", taps, window)
            symbol_sat = np.any(np.stack([padded_sat[:, index + EQ_CENTER + d] for d in range(-2, 3)]), axis=(0, 1))
            burst = _burst(padded_sat, index)
            skip = symbol_sat | burst
            span = slice(2 * block * BLOCK, 2 * (block + 1) * BLOCK)
            coarse_sum += np.sum(samples[:, span][:, 1:] * np.conj(samples[:, span][:, :-1]))
            dd_mode = dd_start is not None and block >= dd_start

            # cma until the switch to decision-directed updates; in BPSK the separated taps wait for DD,
            # because CMA would let them drift along its flat set of mixes
            if not dd_mode and not (bpsk and frequency is not None):
                error = output * (np.abs(output) ** 2 - 1)
                keep = ~skip
                gradient += np.einsum("pk,qkt->pqt", error[:, keep], np.conj(window[:, keep])) / BLOCK
                gradient_count += 1
                if gradient_count == period_blocks:
                    taps -= cfg.cma_step * gradient / period_blocks
                    taps[1, 0] = -np.conj(taps[0, 1, ::-1])
                    taps[1, 1] = np.conj(taps[0, 0, ::-1])
                    gradient[:] = 0
                    gradient_count = 0

            if frequency is None:
                if block >= cma_end - cfg.fft_captures * 256 // BLOCK:
                    capture.append(output)
                if bpsk and block >= cma_end - cfg.gate_blocks:
                    gate.append(output)
                if block + 1 < cma_end:
                    continue
                # BPSK separates the sources within the CMA solution, or re-seeds when the gate still fails
                if bpsk:
                    first, second = _separating_rotation(np.concatenate(gate, axis=1))
                    rotate = np.array([[first, second], [-np.conj(second), np.conj(first)]])
                    taps = np.einsum("ab,bqt->aqt", rotate, taps)
                    capture = [rotate @ item for item in capture]
                    gate = rotate @ np.concatenate(gate, axis=1)
                    self.log.setdefault("square_correlation", []).append(_square_correlation(gate))
                    if self.log["square_correlation"][-1] < cfg.bpsk_gate:
                        seed += 1
                        self.log.setdefault("reseeds", []).append(block + 1)
                        taps = _start_matrix(seed)
                        gradient[:] = 0
                        gradient_count = 0
                        capture, gate = [], []
                        cma_end += cfg.cma_blocks
                        continue
                frequency = self._fft_search(np.concatenate(capture, axis=1), power, coarse_sum)
                dd_start = block + 1 + cfg.dd_after_blocks
                self.log["first_block"] = block + 1
                continue

            # derotator, lane phase from the block base and the increment
            lane_phase = phase_nco + frequency * np.arange(BLOCK)
            derotated = output * np.exp(-1j * lane_phase)
            phase_nco = np.mod(phase_nco + frequency * BLOCK, 2 * np.pi)

            # fine estimate, applied after the loop latency; the loop gains are per cycle
            increment = np.angle((derotated[:, 1:] * np.conj(derotated[:, :-1])) ** power) / power
            freq_queue.append(np.mean(increment[:, ~(skip[1:] | skip[:-1])]) if np.any(~skip) else 0.0)
            if len(freq_queue) > freq_latency:
                error = freq_queue.pop(0)
                rate += factor * cfg.freq_rate_gain * error
                frequency += factor * (cfg.freq_gain * error + rate)

            # phase estimator and decisions, lag symbols behind the derotator
            outs = [cpe[pol].run(derotated[pol], symbol_sat, burst) for pol in range(2)]
            for key, position in (("phase", 0), ("decision", 1), ("symbols", 2), ("sat", 3), ("step", 4),
                                  ("movement", 5), ("limit", 6), ("residual", 7), ("residual_usable", 8)):
                results[key].append(np.stack([outs[0][position], outs[1][position]]))

            # decision-directed error against the windows that produced the delayed symbols
            if previous is not None:
                win = np.concatenate([previous[0][:, -lag:], window[:, :-lag]], axis=1)
                nco = np.concatenate([previous[1][-lag:], lane_phase[:-lag]])
                decision = results["decision"][-1]
                points = np.exp(1j * np.pi / 2 * decision) if bpsk else quadrant_point(decision)
                target = points * np.exp(1j * (results["phase"][-1] + nco))
                error = target - results["symbols"][-1] * np.exp(1j * nco)
                error[results["sat"][-1]] = 0
                dd_queue.append(np.einsum("pk,qkt->pqt", error, np.conj(win)) / BLOCK)
                if len(dd_queue) > dd_latency:
                    late = dd_queue.pop(0)
                    if dd_mode:
                        gradient += late
                        gradient_count += 1
                        if gradient_count == period_blocks:
                            taps += cfg.dd_step * gradient / period_blocks
                            gradient[:] = 0
                            gradient_count = 0
            previous = (window, lane_phase)

        # The lean rule looks 3 symbols ahead of the output, so it runs over the whole stream once it is known
        results["lean"] = []
        if results["residual"]:
            residual = np.concatenate(results["residual"], axis=1)
            usable = np.concatenate(results["residual_usable"], axis=1)
            lean = np.stack([lean_flags(residual, usable, cfg.cpe_lanes)] * 2)
            results["lean"] = np.split(lean, len(results["residual"]), axis=1)

        self.log["taps"] = taps
        self.log["seed"] = seed
        self.log["frequency"] = None if frequency is None else frequency * cfg.symbol_rate / (2 * np.pi)
        self.log["dd_start"] = dd_start
        return results

    def _fft_search(self, symbols, power, coarse_sum):
        spectrum = np.zeros(256)
        for pol in range(2):
            for start in range(0, symbols.shape[1] - 255, 256):
                spectrum += np.abs(np.fft.fft(symbols[pol, start:start + 256] ** power)) ** 2
        peak = int(np.argmax(spectrum))
        fine = peak if peak < 128 else peak - 256
        frequency = 2 * np.pi * fine / (256 * power)
        coarse = 2 * np.angle(coarse_sum)
        alias = 2 * np.pi / power
        frequency += alias * np.round((coarse - frequency) / alias)
        return frequency

    def run(self, codes):
        """codes: (4, samples) int8. Returns frames of decisions, LLRs and erasures per polarization."""
        samples, sat = self.ingest(codes)
        samples, sat = self.rate_adapt(samples, sat)
        samples, sat = self.timing(samples, sat)
        self.results = self.carrier(samples, sat)
        return self.frames(self.results)

    def rerun_frames(self, erasure):
        """Frames of the last run again under other erasure rules (a key of ERASURE_RULES)."""
        self.config = dataclasses.replace(self.config, erasure=erasure)
        return self.frames(self.results)

    # frame search, pilots, slips and demapping
    def frames(self, results):
        cfg = self.config
        start = cfg.dd_after_blocks
        if len(results["symbols"]) <= start:
            self.log["frame_start"] = None
            return []
        symbols = np.concatenate(results["symbols"][start:], axis=1)
        phase = np.concatenate(results["phase"][start:], axis=1)
        sat = np.concatenate(results["sat"][start:], axis=1)
        measures = np.stack([np.concatenate(results[key][start:], axis=1)
                             for key in ("step", "movement", "limit", "phase", "lean")], axis=1)
        corrected = symbols * np.exp(-1j * phase)
        mapper = frame.map_qpsk if cfg.modulation == "qpsk" else frame.map_bpsk
        reference = mapper(frame.TRAINING_LABELS)

        # training-word correlation of both outputs against both words
        hard = _hard(corrected, cfg.modulation)
        score = np.zeros((2, 2, corrected.shape[1] - frame.TRAIN_LEN + 1))
        for pol in range(2):
            for word in range(2):
                score[pol, word] = np.abs(np.correlate(hard[pol], reference[word], mode="valid")) / frame.TRAIN_LEN
        straight = score[0, 0] + score[1, 1]
        crossed = score[0, 1] + score[1, 0]
        swap = crossed.max() > straight.max()
        strength = crossed if swap else straight
        if swap:
            corrected, sat, measures = corrected[::-1], sat[::-1], measures[::-1]
        found = [k for k in np.flatnonzero(strength > 2 * cfg.frame_threshold)
                 if k + frame.FRAME_LEN < len(strength) and strength[k + frame.FRAME_LEN] > 2 * cfg.frame_threshold]
        self.log["swap"] = swap
        self.log["frame_start"] = found[0] if found else None
        if not found:
            return []
        # Output starts at the confirming training word, because a cold lock delivers no earlier frame
        first = found[0] + frame.FRAME_LEN

        count = (corrected.shape[1] - first - frame.TRAIN_LEN) // frame.FRAME_LEN
        if count <= 0:
            return []
        bodies = [corrected[:, first + index * frame.FRAME_LEN:first + (index + 1) * frame.FRAME_LEN + frame.TRAIN_LEN]
                  for index in range(count)]

        # pilot rules over the whole run, training word and 126 pilots per frame, then the closing word
        points = frame.PILOTS + 1
        angles = [np.concatenate([self._reference_angles(body[pol], pol)[:-1] for body in bodies]
                                 + [self._reference_angles(bodies[-1][pol], pol)[-1:]]) for pol in range(2)]
        runs = PilotRuns(angles, cfg.modulation, points)
        rules = [runs.rules(pol) for pol in range(2)]
        self.log["pilot_rules"] = rules
        erase = ERASURE_RULES[cfg.erasure]
        # A split pilot moves one slot's correction, so the specified sets rotate by their own run of the rules
        specified = getattr(erase, "func", erase) is specified_erasure
        applied_rules = [runs.rules(pol, **SPECIFIED_OPTIONS) for pol in range(2)] if specified else rules

        out = []
        for index, body in enumerate(bodies):
            base = first + index * frame.FRAME_LEN
            body_sat = sat[:, base:base + frame.FRAME_LEN]
            # the next frame's first interval of training symbols belongs to the excursion reach of interval 125
            body_measures = measures[:, :, base:base + frame.FRAME_LEN + frame.PILOT_SPACING]
            labels = np.zeros((2, frame.PAYLOAD_LEN), dtype=np.int8)
            llrs = np.zeros((2, frame.PAYLOAD_LEN, 2))
            erased = np.zeros((2, frame.PAYLOAD_LEN), dtype=bool)
            interval = index * points + 1 + frame.PAYLOAD_INTERVAL
            reasons = [{}, {}]
            for pol in range(2):
                judge = rules[pol]
                applied = np.array([applied_rules[pol].points[k].correction for k in interval])
                payload = body[pol, frame.PAYLOAD_POSITIONS] * np.exp(-1j * np.pi / 2 * applied)
                noise = max(np.mean(np.abs(payload - _hard(payload, cfg.modulation)) ** 2), 1e-6)
                if cfg.modulation == "qpsk":
                    llrs[pol, :, 0] = 2 * np.sqrt(2) * payload.real / noise
                    llrs[pol, :, 1] = 2 * np.sqrt(2) * payload.imag / noise
                    labels[pol] = frame.QUADRANT_TO_GRAY[frame.quadrant_of(payload)]
                else:
                    llrs[pol, :, 0] = 4 * payload.real / noise
                    labels[pol] = 2 * (payload.real < 0)
                traced = {"trace": reasons[pol]} if specified else {}
                erased[pol] = erase(ErasureInputs(judge, index * points, body_measures[pol], body_sat[pol], cfg.cpe_n,
                                                  functools.partial(runs.rules, pol), body_measures[1 - pol],
                                                  functools.partial(runs.rules, 1 - pol)), **traced)
            llrs[erased] = 0
            # corrections of the training word, the 126 pilots, the next word and the next frame's pilot 0
            reach = range(index * points, index * points + points + 2)
            within = [[applied_rules[pol].points[min(k, len(applied_rules[pol].points) - 1)] for k in reach]
                      for pol in range(2)]
            corrections = np.array([[point.correction for point in row] for row in within])
            disagrees = np.array([pilot_disagrees(row) for row in within])
            out.append({"labels": labels, "llr": llrs, "erased": erased,
                        "quadrants": frame.quadrant_of(body[:, :frame.FRAME_LEN]), "sat": body_sat,
                        "doubt_measures": body_measures[:, :, :frame.FRAME_LEN], "reasons": reasons,
                        "grid_phase": body_measures[:, PHASE_ROW, :frame.FRAME_LEN + 1:frame.PILOT_SPACING],
                        "corrections": corrections, "pilot_disagrees": disagrees, "cpe_n": cfg.cpe_n})
        return out

    def _reference_angles(self, body, pol):
        """Angle of the training word, the 126 pilots and the next training word against their tables."""
        mapper = frame.map_qpsk if self.config.modulation == "qpsk" else frame.map_bpsk
        train = mapper(frame.TRAINING_LABELS[pol])
        pilots = mapper(frame.PILOT_LABELS[pol])
        angles = [np.angle(np.sum(body[:frame.TRAIN_LEN] * np.conj(train)))]
        angles += list(np.angle(body[frame.PILOT_POSITIONS] * np.conj(pilots)))
        angles.append(np.angle(np.sum(body[frame.FRAME_LEN:] * np.conj(train))))
        return np.array(angles)


class PilotRuns:
    """Pilot rules of both output polarizations over one run, kept for each set of rule options asked for.

    The options change only how pilots are classed and when the suspect state starts, never a slip or a loss
    of lock. leaning marks the pilot before a confirmed slip as disagreeing when its error leans toward the slip,
    and resolves a pilot that the two outputs split on, which can move the correction of that pilot's slot.
    """

    def __init__(self, angles, modulation, frame_points):
        self.angles = angles
        self.modulation = modulation
        self.frame_points = frame_points
        self._runs = {}

    def rules(self, pol, cross_polarization=False, weak_starts_suspect=True, leaning=False):
        key = (cross_polarization, weak_starts_suspect, leaning)
        if key not in self._runs:
            if key == (False, True, False):
                self._runs[key] = [pilots.run(self.angles[p], self.modulation, self.frame_points) for p in range(2)]
            else:
                self._runs[key] = pilots.run_pair(self.angles, self.modulation, self.frame_points,
                                                  cross_polarization, weak_starts_suspect, leaning)
        return self._runs[key][pol]


@dataclasses.dataclass
class ErasureInputs:
    """What the erasure rules of one output polarization see of one frame.

    judge holds the pilot rules over the whole run, in which the frame's training word is point first_point.
    measures holds the phase estimator's rows (PHASE_ROW, LEAN_ROW) for every symbol of the frame and, where the
    run has them, the first 32 symbols of the next one. sat holds the saturation and burst
    marks. pilot_rules returns this polarization's rules under other options (keywords of PilotRuns.rules), for
    rule sets that class pilots differently. other_measures and other_rules are the same for the other output
    polarization, whose suspect flags, disagreeing pilots and changes of correction erase this one too.
    """
    judge: pilots.PilotRules
    first_point: int
    measures: np.ndarray
    sat: np.ndarray
    cpe_n: int = 8
    pilot_rules: object = None
    other_measures: np.ndarray = None
    other_rules: object = None

    @property
    def intervals(self):
        """Pilot-rule interval of every payload symbol."""
        return self.first_point + 1 + frame.PAYLOAD_INTERVAL

    def doubt(self, limits):
        step_limit, excursion_limit = limits
        return (self.measures[0] >= step_limit) | (self.measures[1] >= excursion_limit)

    def slot_doubt(self, limits):
        """Doubt flags of every pilot slot, by offset: the pilot (0) and the 31 payload symbols behind it."""
        return _by_slot(self.doubt(limits))


def _by_slot(flags):
    return flags[frame.TRAIN_LEN:frame.FRAME_LEN].reshape(frame.PILOTS, frame.PILOT_SPACING)


def _span(flags):
    """Flagged span of every slot, from the first flag to the last with the guard on each side."""
    flagged = flags.any(axis=1)
    offsets = np.arange(frame.PILOT_SPACING)
    first = np.where(flagged, np.argmax(flags, axis=1), frame.PILOT_SPACING)
    last = np.where(flagged, frame.PILOT_SPACING - 1 - np.argmax(flags[:, ::-1], axis=1), -1)
    return (offsets >= first[:, None] - DOUBT_GUARD) & (offsets <= last[:, None] + DOUBT_GUARD)


def present_erasure(inputs):
    """Pilot rules by interval, a doubt flag anywhere in a slot erases its interval, and saturated symbols."""
    slot_doubt = inputs.slot_doubt(DOUBT_LIMITS["present"]).any(axis=1)
    return (inputs.judge.erased()[inputs.intervals] | slot_doubt[frame.PAYLOAD_INTERVAL]
            | inputs.sat[frame.PAYLOAD_POSITIONS])


def integrity_erasure(inputs):
    """Pilot rules with weak pilots, the flagged span of a slot with a guard, a weak pilot next to a flagged
    slot, and saturated symbols."""
    flags = inputs.slot_doubt(DOUBT_LIMITS["integrity"])
    offset = (frame.PAYLOAD_POSITIONS - frame.TRAIN_LEN) % frame.PILOT_SPACING
    weak = inputs.judge.weak_bounded()[inputs.intervals] & flags.any(axis=1)[frame.PAYLOAD_INTERVAL]
    return (inputs.judge.erased(weak_pilots=True)[inputs.intervals] | weak
            | _span(flags)[frame.PAYLOAD_INTERVAL, offset] | inputs.sat[frame.PAYLOAD_POSITIONS])


# Pilot rules under which the frame unit's specified erasure runs
SPECIFIED_OPTIONS = {"cross_polarization": True, "weak_starts_suspect": False, "leaning": True}

# Rows of the phase estimator's measures: step, movement and excursion limit in periods, the unwrapped phase in
# radians and the lean flag. Measures built by hand may stop after the limit.
PHASE_ROW, LEAN_ROW = 3, 4
# A pilot of an output mixed by a polarization step reads 96/1024 of a turn or more from a quarter turn, and an
# estimate that moved by 72/1024 or more over two pilot intervals keeps its reach-back to itself. Flags run on
# across a pilot by a one-way jump are carried with a move of 72/1024, or of 36/1024 with 18/1024 of it at that
# pilot.
MIXED_LIMIT = 96 / 1024 * 2 * np.pi
MOVED_LIMIT = 72 / 1024 * 2 * np.pi
SHIFT_LIMIT = 36 / 1024 * 2 * np.pi
LEAD_LIMIT = 18 / 1024 * 2 * np.pi
# An estimate that moved is taken as a returning excursion when pilot k stands apart from pilot k + 1 by
# RETURN_LIMIT or more against the movement.
RETURN_LIMIT = 51 / 1024 * 2 * np.pi


def excursion_flags(measures):
    limit = measures[2] if EXCURSION_LIMIT is None else EXCURSION_LIMIT
    return (measures[1] > 0) & (measures[1] >= limit)


def step_flags(measures, n, lean=True):
    step = measures[0] >= (STEP_LIMIT if n >= 4 else STEP_LIMIT_SHORT)
    if lean and len(measures) > LEAN_ROW:
        step |= measures[LEAN_ROW] > 0
    return step


def _signed_fold(angle, period=np.pi / 2):
    """Angle in radians from the nearest multiple of period, signed."""
    return np.mod(np.asarray(angle) + period / 2, period) - period / 2


def _fold(angle, period=np.pi / 2):
    """Distance in radians from the nearest multiple of period, a quarter turn unless given."""
    return np.abs(_signed_fold(angle, period))


def _moved(measures, limit=MOVED_LIMIT, lead=None, period=np.pi / 2):
    """Intervals over which the estimate moved one way: the phase at the grid point that closes interval k (pilot
    k + 1, or the next frame's index 0) against the grid point two before it, training symbols 0 and 32 included,
    folded to the estimator's period (a quarter turn, or a half turn in BPSK), at least limit, unless the grid
    point just before it (pilot k) stands apart from it against the movement. The return is read on the
    differences within half a turn, whose signs a move of 45 degrees does not flip. With lead, a move below
    MOVED_LIMIT counts only when pilot k has moved by lead or more the same way as the whole."""
    moved = np.zeros(frame.PILOTS, dtype=bool)
    if len(measures) <= PHASE_ROW:
        return moved
    phase = measures[PHASE_ROW]
    closing = frame.TRAIN_LEN + frame.PILOT_SPACING * (np.arange(frame.PILOTS) + 1)
    known = closing[closing < len(phase)]
    movement = phase[known] - phase[known - 2 * frame.PILOT_SPACING]
    travel = np.angle(np.exp(1j * movement))
    last = np.angle(np.exp(1j * (phase[known] - phase[known - frame.PILOT_SPACING])))
    first = np.angle(np.exp(1j * (phase[known - frame.PILOT_SPACING] - phase[known - 2 * frame.PILOT_SPACING])))
    returning = (np.sign(last) == -np.sign(travel)) & (np.abs(last) >= RETURN_LIMIT)
    size = _fold(movement, period)
    one_way = size >= limit
    if lead:
        one_way = (size >= MOVED_LIMIT) | (one_way & (np.sign(first) == np.sign(travel)) & (np.abs(first) >= lead))
    moved[:len(known)] = one_way & ~returning
    return moved


def _carry_reach(n):
    """How far past a jump its excursion flags, and its flags of either kind, can reach."""
    lag = max(n, EXCURSION_N)
    return DOUBT_SPAN + lag, LEAN_BACK + lag + LEAN_RUN - 1


def _carried(step, excursion, shifted_bits, n, joint=None):
    """Slots whose flags a one-way jump late in the interval before, or on the pilot between them, left past that
    pilot: the estimate shifted for good across the interval, the interval before has its last flag L within the
    excursion reach of its end or, holding no flag at all, both outputs change their correction at the pilot by
    the same quarter turns (joint), the slot's first flag lies at offset 0 or 1, and its last flags lie no farther past L, or past the
    pilot when the interval before has no such flag, than a jump's flags reach past the jump. Slot 0 is never
    carried."""
    excursion_reach, reach = _carry_reach(n)
    flags, excursions = _by_slot(step | excursion), _by_slot(excursion)
    if joint is None:
        joint = np.zeros(frame.PILOTS, dtype=bool)

    def last(slots):
        return np.where(slots.any(axis=1), frame.PILOT_SPACING - 1 - np.argmax(slots[:, ::-1], axis=1), -1)

    last_flag, last_excursion = last(flags), last(excursions)
    first_flag = np.where(flags.any(axis=1), np.argmax(flags, axis=1), frame.PILOT_SPACING)
    crossed = flags.any(axis=1) & (frame.PILOT_SPACING - last_flag < excursion_reach)
    past = np.where(crossed[:-1], frame.PILOT_SPACING - last_flag[:-1], 0)
    within = ((first_flag[1:] <= 1) & (last_excursion[1:] + past < excursion_reach)
              & (last_flag[1:] + past < reach))
    carried = np.zeros(frame.PILOTS, dtype=bool)
    carried[1:] = shifted_bits[1:] & (crossed[:-1] | (joint[1:] & ~flags.any(axis=1)[:-1])) & within
    return carried


def pilot_disagrees(points):
    """Pilots whose slots read disagreeing under the specified rules: offset and not weak, leaning or unvouched."""
    return np.array([(point.disagrees and not point.weak) or point.leans or point.unvouched for point in points],
                    dtype=bool)


def specified_erasure(inputs, trace=None, lean=True, joint=True, mixed=True, moved=True, carry=True):
    """The frame unit's rules as its section gives them, with saturated and burst symbols.

    With a trace dict, every rule's own erasure of the payload symbols is left in it under the rule's name.
    lean, joint, mixed, moved and carry turn single rules off for a comparison: the lean flags among the step
    flags, the pilot that a jump on it leaves between two corrections, a flag that erases both outputs where
    the other output supports it, the excursion reach-back only where the estimate has not moved, and the flags
    of a late jump carried across the next pilot.
    """
    options = SPECIFIED_OPTIONS
    judge = inputs.pilot_rules(**options)
    n = inputs.cpe_n
    step = step_flags(inputs.measures, n, lean)
    excursion = excursion_flags(inputs.measures)
    # A carrier jump moves both estimates, so a move counts only where both polarizations moved.
    period = np.pi if judge.bpsk else np.pi / 2
    moved_bits = _moved(inputs.measures, period=period)
    shifted_bits = _moved(inputs.measures, SHIFT_LIMIT, LEAD_LIMIT, period)
    if inputs.other_measures is not None:
        moved_bits = moved_bits & _moved(inputs.other_measures, period=period)
        shifted_bits = shifted_bits & _moved(inputs.other_measures, SHIFT_LIMIT, LEAD_LIMIT, period)

    # Point k + 1 of the run is pilot k, which opens interval k. Pilot k + 1 closes it (the next training word
    # after interval 125).
    points = inputs.first_point + 1 + np.arange(frame.PILOTS)
    own = judge.points
    other = inputs.other_rules(**options).points if inputs.other_rules is not None else None

    def changes(run):
        correction = np.array([point.correction for point in run])
        return np.mod(np.diff(correction, prepend=correction[0]), 4)

    # Both outputs change their correction at pilot k by the same quarter turns, which a carrier jump before the
    # pilot does and a returning excursion never does.
    joint_change = np.zeros(frame.PILOTS, dtype=bool)
    if other is not None:
        own_change, other_change = changes(own)[points], changes(other)[points]
        joint_change = (own_change != 0) & (own_change == other_change)

    # Flags that a late jump carried across the pilot erase nothing in their own interval, but they still count
    # where they bear on a neighbouring interval or support the other output.
    def kept_slots(step, excursion, shifted_bits):
        if not carry:
            return np.ones((frame.PILOTS, 1), dtype=bool)
        return ~_carried(step, excursion, shifted_bits, n, joint_change)[:, None]

    kept = kept_slots(step, excursion, shifted_bits)
    every_flag = _by_slot(step | excursion).any(axis=1)
    flags = _by_slot(step | excursion) & kept
    flagged = flags.any(axis=1)
    before = np.concatenate([[False], every_flag[:-1]])
    after = np.concatenate([every_flag[1:], [False]])
    whole = {}

    # A carrier jump right at a pilot that both outputs read more than 45 degrees toward it leaves the pilot
    # disagreeing while both confirm from it. A pilot that disagrees on an output, where both outputs change
    # their correction at it by the same quarter turn, read it between the old and the new correction, and
    # keep the correction at the next pilot, is not held against the interval after it, which the new
    # correction puts right.
    own_disagrees = pilot_disagrees(own)
    other_disagrees = pilot_disagrees(other) if other is not None else np.zeros(len(own), dtype=bool)
    keeps_after = np.zeros(len(own), dtype=bool)
    keeps_before = np.zeros(len(own), dtype=bool)
    turned_on_pilot = np.zeros(len(own), dtype=bool)
    if other is not None and joint:
        at = [changes(run) for run in (own, other)]
        upcoming = [np.append(change[1:], 0) for change in at]
        quarter = np.isin(at[0], (2,) if judge.bpsk else (1, 3))
        offsets = [np.array([point.taken for point in run]) for run in (own, other)]
        between = [(offset == 0) | (offset == change) for offset, change in zip(offsets, at)]
        turned_on_pilot = (quarter & (at[0] == at[1]) & between[0] & between[1] & (upcoming[0] == 0)
                           & (upcoming[1] == 0))
        keeps_after = (own_disagrees | other_disagrees) & turned_on_pilot

    def pilot_term(disagrees):
        return (disagrees & ~keeps_after)[points] | (disagrees & ~keeps_before)[points + 1]

    suspect = np.array([point.suspect for point in own])
    correction = np.array([point.correction for point in own])
    completed = np.zeros(len(own), dtype=bool)
    for first in judge.frame_erased_from:
        stop = next((k for k in range(first + 1, len(own)) if own[k].training), len(own))
        completed[first:stop] = True
    whole["own_pilots"] = pilot_term(own_disagrees) | (correction[points] != correction[points + 1])
    whole["own_suspect"] = suspect[points] | suspect[points + 1] | completed[points]
    weak = np.array([point.weak for point in own])
    whole["weak_pilot_flag"] = (weak[points] & (before | flagged)) | (weak[points + 1] & (flagged | after))
    if other is not None:
        # the suspect flag and a disagreeing pilot of the other polarization erase here too, because a
        # polarization step turns both outputs and one of them can read its pilots right by chance
        other_suspect = np.array([point.suspect for point in other])
        whole["other_suspect"] = other_suspect[points] | other_suspect[points + 1]
        whole["other_pilots"] = pilot_term(other_disagrees)

        # A carrier jump turns both outputs alike, but one output can confirm it a pilot early and take the new
        # correction over symbols the jump had not yet turned, or a pilot late, or not at all when the jump undoes
        # an estimator slip of its own. So an interval in which the other output's correction changes is erased
        # here too, and so is one whose outputs change at the pilots on either side of it.
        changed = [np.append(changes(run)[1:], 0) != 0 for run in (own, other)]
        whole["other_correction"] = (changed[1][points] | (changed[0][points - 1] & changed[1][points + 1])
                                     | (changed[1][points - 1] & changed[0][points + 1]))

        # A flag of one polarization erases both outputs where the other output supports it: one of its next two
        # pilots reads mixed, or its own polarization holds a flag in the next interval. Interval 125 is left out.
        other_measures = inputs.other_measures
        other_step, other_excursion = step_flags(other_measures, n, lean), excursion_flags(other_measures)
        other_kept = kept_slots(other_step, other_excursion, shifted_bits)
        other_every_flag = _by_slot(other_step | other_excursion).any(axis=1)
        other_flagged = other_every_flag & other_kept[:, 0]

        def support(run, run_flagged):
            off_axis = _fold([point.error for point in run]) >= MIXED_LIMIT
            backed = np.zeros(frame.PILOTS, dtype=bool)
            backed[:-1] = off_axis[points[:-1] + 1] | run_flagged[1:]
            backed[:-2] |= off_axis[points[:-2] + 2]
            return backed

        across = (flagged & support(other, other_every_flag)) | (other_flagged & support(own, every_flag))
        across[-1] = False
        whole["mixed_flags"] = across & mixed

    # An excursion flag erases its interval whole, and the interval before when it is the interval's first
    # within 8 + max(N, 4) symbols of its start and the estimate has not moved across the two intervals. Any
    # flag in the next frame's first 32 training symbols erases interval 125, because no pilot judges the
    # word's first symbol. Excursion flags stay with their own polarization, as step flags do.
    excursions = _by_slot(excursion)
    reach = (excursions & kept).any(axis=1)
    still = ~moved_bits if moved else np.ones(frame.PILOTS, dtype=bool)
    reach[:-1] |= excursions[1:, :DOUBT_SPAN + max(n, EXCURSION_N)].any(axis=1) & still[1:]
    reach[-1] |= excursion[frame.FRAME_LEN:frame.FRAME_LEN + frame.PILOT_SPACING].any()
    whole["excursion"] = reach

    offset = (frame.PAYLOAD_POSITIONS - frame.TRAIN_LEN) % frame.PILOT_SPACING
    symbols = {name: mask[frame.PAYLOAD_INTERVAL] for name, mask in whole.items()}
    # A flag on the pilot alone, where both outputs turn their correction at that pilot, is the carrier's step
    # inside the pilot's period and erases no span.
    on_pilot = flags[:, 0] & ~flags[:, 1:].any(axis=1) & turned_on_pilot[points]
    symbols["span"] = (_span(flags) & ~on_pilot[:, None])[frame.PAYLOAD_INTERVAL, offset]
    symbols["saturated"] = inputs.sat[frame.PAYLOAD_POSITIONS]
    if trace is not None:
        trace.update(symbols)
        # A differential frame keeps the span of a flag on the pilot, and takes the common change for a flag
        # before the pilot only where both outputs decided that pilot in the new quadrant, because the
        # difference at offset 1 takes the pilot as its reference.
        if other is not None:
            taken = [np.array([point.taken for point in run])[points] for run in (own, other)]
            decided_new = (taken[0] == own_change) & (taken[1] == other_change)
            carried_here = _carried(step, excursion, shifted_bits, n, joint_change & decided_new) & carry
            differential_flags = _by_slot(step | excursion) & ~carried_here[:, None]
        else:
            differential_flags = flags
        trace["differential_span"] = _span(differential_flags)[frame.PAYLOAD_INTERVAL, offset]
    return np.any(np.stack(list(symbols.values())), axis=0)


# The erasure rules the model applies, chosen by ReceiverConfig.erasure. present holds the rules before weak
# pilots, integrity the weak-pilot and span rules as first planned, specified the frame unit's rules as its
# section gives them, and basic the specified rules without the lean flags, the joint-change exemption, the
# other output's flags on a mixed output, and the moved test of the reach-back and of the flags past a pilot.
ERASURE_RULES = {"present": present_erasure, "integrity": integrity_erasure, "specified": specified_erasure,
                 "basic": functools.partial(specified_erasure, lean=False, joint=False, mixed=False, moved=False,
                                            carry=False)}


def _burst(padded_sat, index):
    """Symbols from two before to three after a burst symbol, whose outer taps take its samples.

    The reach runs one symbol further after a burst, because the samples just after its last clip still carry
    its edge through the front end.

    A symbol counts as clipped on a polarization when a sample at its main taps (T/2 samples -1 to +1) is. A
    burst symbol is clipped on one polarization while the other is clipped on it or on a neighbour, because a
    burst edge often clips X a symbol before Y.
    """
    def clipped(shift):
        taps = [padded_sat[:, np.clip(index + EQ_CENTER + 2 * shift + d, 0, padded_sat.shape[1] - 1)]
                for d in (-1, 0, 1)]
        return np.any(np.stack(taps), axis=0)

    near = {shift: clipped(shift) for shift in range(-4, 4)}

    def burst_symbol(shift):
        either = near[shift - 1] | near[shift] | near[shift + 1]
        return (near[shift][0] & either[1]) | (near[shift][1] & either[0])

    return np.any(np.stack([burst_symbol(shift) for shift in range(-3, 3)]), axis=0)


def _start_matrix(seed):
    """Taps of a start matrix: the X row of the list entry in the center taps and its CMA complement."""
    xx, xy = (complex(value) / 32768 for value in START_MATRICES[seed % len(START_MATRICES)])
    taps = np.zeros((2, 2, EQ_TAPS), dtype=complex)
    taps[0, 0, EQ_CENTER], taps[0, 1, EQ_CENTER] = xx, xy
    taps[1, 0, EQ_CENTER], taps[1, 1, EQ_CENTER] = -np.conj(xy), np.conj(xx)
    return taps


def _square_correlation(output):
    """Normalized square-law correlation |<y_k^2 conj(y_(k-1)^2)>| / <|y_k|^4> of the X output."""
    y = output[0]
    product = y[1:] ** 2 * np.conj(y[:-1] ** 2)
    return float(np.abs(np.mean(product)) / max(np.mean(np.abs(y) ** 4), 1e-12))


def _separating_rotation(output, steps=24):
    """Unitary mix of the two CMA outputs that maximizes the square-law correlation of the new X output.

    CMA takes any mix a s1 + b s2 of two BPSK sources with Re(a conj(b)) = 0, so its minima do not
    separate them. The square-law correlation is |a^2 + b^2|^2, largest for a separated output and zero
    for the quadrature mix, so a search over the mixes of the two outputs finds the separated one.
    """
    best, chosen = -1.0, (1.0, 0j)
    for theta in np.linspace(0, np.pi / 2, steps + 1):
        for phi in np.linspace(0, 2 * np.pi, 2 * steps, endpoint=False):
            mix = (np.cos(theta), np.sin(theta) * np.exp(1j * phi))
            value = _square_correlation((mix[0] * output[0] + mix[1] * output[1])[None])
            if value > best:
                best, chosen = value, mix
    return chosen


def _hard(points, modulation):
    if modulation == "qpsk":
        return (np.sign(points.real) + 1j * np.sign(points.imag)) / np.sqrt(2)
    return np.sign(points.real).astype(complex)


def _running_mean(values, length):
    """Causal mean over the last length samples, the first length samples use what there is."""
    values = np.asarray(values)
    total = np.cumsum(values, axis=-1)
    shifted = np.zeros_like(total)
    shifted[..., length:] = total[..., :-length]
    count = np.minimum(np.arange(1, values.shape[-1] + 1), length)
    return (total - shifted) / count


def score(frames_out, transmitted, modulation="qpsk", out_lanes=64):
    """Score the model's frames through the FEC-side model, one score per polarization."""
    import fec

    scores = []
    for pol in range(2):
        model = fec.FecModel(pol, out_lanes, transmitted, modulation)
        for result in frames_out:
            count = fec.words_per_frame(out_lanes) * out_lanes
            llr = np.zeros((count, 2), dtype=np.int8)
            soft = np.clip(np.round(result["llr"][pol]), -7, 7).astype(np.int8)
            soft[(soft == 0) & ~result["erased"][pol][:, None]] = 1
            soft = np.where(result["llr"][pol] < 0, -np.abs(soft), np.abs(soft))
            llr[: frame.PAYLOAD_LEN, fec.LLR_SLOT_B1] = soft[:, 0]
            llr[: frame.PAYLOAD_LEN, fec.LLR_SLOT_B0] = soft[:, 1] if modulation == "qpsk" else 0
            erasure = np.ones(count, dtype=bool)
            erasure[: frame.PAYLOAD_LEN] = result["erased"][pol]
            llr[erasure] = 0
            for index in range(count // out_lanes):
                lanes = slice(index * out_lanes, (index + 1) * out_lanes)
                model.push(fec.Word(index == 0, erasure[lanes], llr[lanes]))
        scores.append(model.score)
    return scores


def _self_test():
    import channel

    # cell: commutative, shorter arc, equal inputs return themselves reliable
    rng = np.random.default_rng(1)
    for period in (QPSK_PERIOD, BPSK_PERIOD):
        a = rng.uniform(0, period, 5000)
        b = rng.uniform(0, period, 5000)
        ones = np.ones(5000, dtype=bool)
        mean_ab, r_ab = average_cell(a, ones, b, ones, period)
        mean_ba, r_ba = average_cell(b, ones, a, ones, period)
        assert np.allclose(mean_ab, mean_ba) and np.array_equal(r_ab, r_ba)
        for x in (a, b):
            distance = np.abs(np.angle(np.exp(1j * 2 * np.pi / period * (mean_ab - x)))) * period / (2 * np.pi)
            assert np.all(distance <= period / 4 + 1e-12)
        same, reliable = average_cell(a, ~ones, a, ~ones, period)
        assert np.allclose(same, a) and np.all(reliable)
        passed, reliable = average_cell(a, ones, b, ~ones, period)
        assert np.allclose(passed, a) and np.all(reliable)
    tie, reliable = average_cell(np.array([0.0]), np.array([True]), np.array([np.pi / 4]), np.array([True]), QPSK_PERIOD)
    assert np.isclose(tie[0], np.pi / 8) and not reliable[0]

    # doubt measures: below both sets of limits on a clean carrier; a 50 degree excursion, which the estimate
    # follows by -40 degrees, moves it by 40/90 of a period over 8 symbols with no large single step, and at
    # N = 2 the excursion rule sees the same movement of the estimate of N = 4
    rng = np.random.default_rng(5)
    points = quadrant_point(rng.integers(0, 4, 64 * 8)) * np.exp(0.02j * rng.standard_normal(64 * 8))
    for n in (2, 4, 8):
        cpe = CarrierPhase(n, "qpsk")
        outs = [cpe.run(points[k:k + 64], np.zeros(64, dtype=bool)) for k in range(0, 256, 64)]
        assert max(np.max(out[4]) for out in outs) < 0.05 and max(np.max(out[5]) for out in outs) < 0.05, n
    bent = points.copy()
    bent[300:310] *= np.exp(1j * np.radians(50))
    measures = {}
    for n in (2, 4):
        cpe = CarrierPhase(n, "qpsk")
        outs = [cpe.run(bent[k:k + 64], np.zeros(64, dtype=bool)) for k in range(0, len(bent), 64)]
        measures[n] = [np.concatenate([out[position] for out in outs]) for position in (4, 5)]
    step, movement = measures[4]
    assert 7 / 16 <= movement[300 - 4 - 8:320].max() < 0.5 and movement[340:].max() < 0.1
    assert step[64:].max() < 1 / 4 and np.allclose(measures[2][1], movement)

    # clean channel: frames found, no bit errors, nothing erased
    link = channel.Channel(channel.ChannelConfig(snr_db=20, linewidth_t=5e-5, freq_offset=1e9, pdl_db=3,
                                                 jones=channel.jones_matrix(0.4, 0.2, 0.1), seed=21))
    codes = link.samples(2 * frame.FRAME_LEN * 18)
    model = ReceiverModel(ReceiverConfig(cpe_n=8))
    frames_out = model.run(codes)
    assert len(frames_out) >= 3, model.log
    for result in score(frames_out, link.source.frames):
        assert result.bit_errors == 0 and not result.violations and result.erased_symbols == 0, result

    # the square-law search separates the quadrature mix that CMA accepts in BPSK
    rng = np.random.default_rng(2)
    sources = 1 - 2 * rng.integers(0, 2, size=(2, 4096)).astype(float)
    mixed = np.array([[1, 1j], [1, -1j]]) @ sources / np.sqrt(2) * np.exp(0.01j * np.arange(4096))
    assert _square_correlation(mixed) < 0.05
    first, second = _separating_rotation(mixed)
    assert _square_correlation((first * mixed[0] + second * mixed[1])[None]) > 0.95

    # the timing loop pulls towards the symbol instants from a tenth of a symbol off
    link = channel.Channel(channel.ChannelConfig(snr_db=20, seed=22, timing_phase=0.1, loading=6.0))
    model = ReceiverModel(ReceiverConfig())
    samples, sat = model.rate_adapt(*model.ingest(link.samples(2 * 40000)))
    model.timing(samples, sat)
    assert 1.8 < model.log["timing"] < 1.9, model.log["timing"]

    # lower rates and BPSK, from the quadrature polarization state whose square-law tone vanishes
    cases = (("quarter", "qpsk", 20.0, channel.jones_matrix(0.4, 0.2, 0.1)),
             ("full", "bpsk", 14.0, channel.jones_matrix(np.pi / 4, 0.0, np.pi / 4)))
    for rate, modulation, snr_db, jones in cases:
        config = channel.ChannelConfig(rate=rate, modulation=modulation, snr_db=snr_db, linewidth_t=5e-5,
                                       freq_offset=2e9, pdl_db=3, jones=jones, seed=23)
        link = channel.Channel(config)
        codes = link.samples(link.adc_per_symbol * frame.FRAME_LEN * 16)
        model = ReceiverModel(ReceiverConfig(rate=rate, modulation=modulation, cpe_n=8))
        frames_out = model.run(codes)
        assert len(frames_out) >= 2, (rate, modulation, model.log)
        assert abs(model.log["frequency"] - 2e9) < 20e6, (rate, modulation, model.log["frequency"])
        for result in score(frames_out, link.source.frames, modulation):
            assert result.bit_errors == 0 and not result.violations, (rate, modulation, result)


def _erasure_self_test():
    # erasure rules over a frame with a strong lone pilot (10), a weak one (40), doubt measures above both
    # sets of limits (slots 20, 30 and 40), above the present ones only (slots 50 and 60) and in the training
    # word, and one saturated symbol
    angles = np.zeros(2 * (frame.PILOTS + 1) + 1)
    angles[frame.PILOTS + 2 + 10] = np.radians(80)
    angles[frame.PILOTS + 2 + 40] = np.radians(55)
    judge = pilots.run(angles, frame_points=frame.PILOTS + 1)
    measures = np.zeros((3, frame.FRAME_LEN))
    measures[2] = 7 / 16
    for slot, offset, kind, value in ((20, 10, 0, 0.5), (20, 12, 0, 0.5), (30, 0, 1, 0.5), (40, 20, 0, 0.5),
                                      (50, 5, 0, 0.3), (60, 7, 1, 0.4)):
        measures[kind, frame.PILOT_POSITIONS[slot] + offset] = value
    measures[0, 5] = 0.5
    sat = np.zeros(frame.FRAME_LEN, dtype=bool)
    sat[frame.PAYLOAD_POSITIONS[1000]] = True
    inputs = ErasureInputs(judge, frame.PILOTS + 1, measures, sat)
    expected = np.isin(frame.PAYLOAD_INTERVAL, (9, 10, 20, 30, 39, 40, 50, 60))
    expected[1000] = True
    assert np.array_equal(present_erasure(inputs), expected)
    offset = (frame.PAYLOAD_POSITIONS - frame.TRAIN_LEN) % frame.PILOT_SPACING
    expected = np.isin(frame.PAYLOAD_INTERVAL, (9, 10, 40))
    expected |= (frame.PAYLOAD_INTERVAL == 20) & (offset >= 8) & (offset <= 14)
    expected |= (frame.PAYLOAD_INTERVAL == 30) & (offset <= 2)
    expected[1000] = True
    assert np.array_equal(integrity_erasure(inputs), expected)
    quiet_runs = PilotRuns([np.zeros(frame.PILOTS + 2)] * 2, "qpsk", frame.PILOTS + 1)
    quiet_measures = np.zeros((3, frame.FRAME_LEN))
    quiet_measures[2] = 7 / 16
    quiet = ErasureInputs(quiet_runs.rules(0), 0, quiet_measures, np.zeros(frame.FRAME_LEN, dtype=bool), 8,
                          functools.partial(quiet_runs.rules, 0), quiet_measures, functools.partial(quiet_runs.rules, 1))
    assert not any(rule(quiet).any() for rule in ERASURE_RULES.values())

    # specified rules on X: a strong pilot (10), a weak one with a flag in the interval before it (40), the same
    # 55 degree offset on both polarizations (70), +58 and -58 degrees (90, weak on each), a step flag alone
    # (slot 39), step and excursion flags (slot 20), an excursion flag on a pilot (slot 30) and at offset 20 of
    # the next frame's training word, and a step of 0.3 periods (slot 50) that only the quarter limit below
    # N = 4 sees.
    # Y has excursion flags of its own (slots 80 and 85), a step flag (slot 95) and two strong pilots (100 and
    # 102) that start its suspect state. Each excursion flag erases its own output's interval, and the
    # interval before when it lies within 8 + max(N, 4) symbols of its interval's start. Y's suspect slots
    # erase X as well, and so do its strong pilots (intervals 99 to 102); its step and excursion flags do not.
    angles = np.zeros((2, 2 * (frame.PILOTS + 1) + 1))
    for pilot, x_degrees, y_degrees in ((10, 80, 0), (40, 55, 0), (70, 55, 55), (90, 58, -58), (100, 0, 80),
                                        (102, 0, 80)):
        angles[:, frame.PILOTS + 2 + pilot] = np.radians((x_degrees, y_degrees))
    runs = PilotRuns(list(angles), "qpsk", frame.PILOTS + 1)
    measures = np.zeros((2, 3, frame.FRAME_LEN + frame.PILOT_SPACING))
    measures[:, 2] = 7 / 16
    for pol, slot, position, kind, value in ((0, 20, 10, 0, 0.4), (0, 20, 12, 1, 0.45), (0, 30, 0, 1, 0.45),
                                             (0, 39, 20, 0, 0.5), (0, 50, 6, 0, 0.3), (1, 80, 3, 1, 0.45),
                                             (1, 85, 20, 1, 0.45), (1, 95, 10, 0, 0.5)):
        measures[pol, kind, frame.PILOT_POSITIONS[slot] + position] = value
    measures[0, 1, frame.FRAME_LEN + 20] = 0.45
    options = SPECIFIED_OPTIONS
    suspect = np.array([point.suspect for point in runs.rules(1, **options).points])[frame.PILOTS + 1:]
    suspect_intervals = np.flatnonzero(suspect[1:-1] | suspect[2:])
    assert 104 in suspect_intervals and not np.isin(suspect_intervals, (79, 80, 84, 85, 94, 95)).any()
    for n in (8, 2):
        inputs = ErasureInputs(runs.rules(0), frame.PILOTS + 1, measures[0], sat, n, functools.partial(runs.rules, 0),
                               measures[1], functools.partial(runs.rules, 1))
        expected = np.isin(frame.PAYLOAD_INTERVAL, (9, 10, 20, 29, 30, 39, 40, 69, 70, 125))
        expected |= np.isin(frame.PAYLOAD_INTERVAL, suspect_intervals)
        expected |= np.isin(frame.PAYLOAD_INTERVAL, (99, 100, 101, 102))
        if n >= 4:
            expected |= frame.PAYLOAD_INTERVAL == 19
        else:
            expected |= (frame.PAYLOAD_INTERVAL == 50) & (offset >= 4) & (offset <= 8)
        expected[1000] = True
        assert np.array_equal(specified_erasure(inputs), expected), n
    pair = runs.rules(0, cross_polarization=True, weak_starts_suspect=False), runs.rules(1, True, False)
    assert [pair[0].points[frame.PILOTS + 2 + k].weak for k in (40, 70, 90)] == [True, False, True]
    assert pair[1].points[frame.PILOTS + 2 + 90].weak and runs.rules(0).points[frame.PILOTS + 2 + 70].weak


def _correction_change_self_test():
    # -110 degree jumps that the two outputs confirm one pilot apart. In the first case X sees the jump from
    # pilot 84, while noise turns Y's pilot 83 by -80 degrees, strong enough to confirm Y from pilot 83. X reads
    # pilot 83 at its old quadrant, no lean toward the slip, so the pilot is no split and intervals 82 and 83 are
    # erased on both outputs. So they are in the mirror, with X reading pilot 83 at -110 and Y at -15 (no lean).
    # A jump that both see from pilot 84 erases interval 83 alone, and so does a slip on X alone, on both
    # outputs. When X confirms from pilot 83 and Y, whose pilot 84 reads -15 degrees, from pilot 85, the changes
    # on either side of interval 83 erase it with 82 and 84 on both.
    # At the frame edges, Y confirms from pilot 125 through the next training word while X takes the word's hit
    # as its slip, which erases intervals 124 and 125. A jump in the training word that X confirms from pilot 0
    # and Y, reading pilot 0 at -7 degrees, from pilot 1 erases interval 0, a jump that X takes at the word and Y
    # from the next frame's pilot 0 erases interval 125 alone, and X confirming from pilot 125 with Y from the
    # next pilot 0 erases 124 and 125.
    first = frame.PILOTS + 1
    closing = 2 * first
    measures = np.zeros((3, frame.FRAME_LEN + frame.PILOT_SPACING))
    measures[2] = 7 / 16
    sat = np.zeros(frame.FRAME_LEN, dtype=bool)
    options = SPECIFIED_OPTIONS
    cases = (((first + 85, first + 85), {1: (83, -80)}, ((82, 83), (82, 83)), ((83,), (82,))),
             ((first + 85, first + 85), {0: (83, -110), 1: (83, -15)}, ((82, 83), (82, 83)), ((82,), (83,))),
             ((first + 85, first + 85), {}, ((83,), (83,)), ((83,), (83,))),
             ((first + 85, None), {}, ((83,), (83,)), ((83,), ())),
             ((first + 85, first + 85), {0: (83, -80), 1: (84, -15)}, ((82, 83, 84), (82, 83, 84)), ((82,), (84,))),
             ((closing, closing), {1: (125, -80)}, ((124, 125), (124, 125)), ((125,), (124,))),
             ((first + 2, first + 2), {0: (0, -110), 1: (0, -7)}, ((0,), (0,)), ((), (0,))),
             ((closing, closing + 1), {}, ((125,), (125,)), ((125,), ())),
             ((closing, closing + 1), {0: (125, -80)}, ((124, 125), (124, 125)), ((124,), ())))
    for jumps, pilot_degrees, expected, own in cases:
        angles = np.zeros((2, closing + 8))
        for pol, jump in enumerate(jumps):
            if jump is not None:
                angles[pol, jump:] = np.radians(-110)
        for pol, (pilot, degrees) in pilot_degrees.items():
            angles[pol, first + 1 + pilot] = np.radians(degrees)
        runs = PilotRuns(list(angles), "qpsk", first)
        for pol in range(2):
            rules = runs.rules(pol, **options)
            assert len(rules.slips) == (jumps[pol] is not None) and not rules.unexplained(), (jumps, pol, rules.slips)
            corrections = np.array([point.correction for point in rules.points])
            changes = np.flatnonzero(corrections[first + 1:closing] != corrections[first + 2:closing + 1])
            assert list(changes) == list(own[pol]), (jumps, pol, changes)
            inputs = ErasureInputs(runs.rules(pol), first, measures, sat, 4, functools.partial(runs.rules, pol),
                                   measures, functools.partial(runs.rules, 1 - pol))
            erased = specified_erasure(inputs)
            assert np.array_equal(erased, np.isin(frame.PAYLOAD_INTERVAL, expected[pol])), (jumps, pol)

    # An estimator slip on Y that the jump undoes: Y's pilots 82 and 83 read 87 and 65 degrees, the jump brings
    # Y back, and Y's windows slide without a change of correction (82 disagrees, 83 is weak). Only X's change
    # at pilot 84 erases Y's interval 83.
    angles = np.zeros((2, closing + 8))
    angles[0, first + 85:] = np.radians(-110)
    angles[1, first + 83:first + 89] = np.radians((87, 65, 9, 30, -20, 13))
    runs = PilotRuns(list(angles), "qpsk", first)
    rules = runs.rules(1, **options)
    assert not rules.slips and rules.unexplained() == [first + 83, first + 84] and rules.points[first + 84].weak
    for pol in range(2):
        inputs = ErasureInputs(runs.rules(pol), first, measures, sat, 4, functools.partial(runs.rules, pol),
                               measures, functools.partial(runs.rules, 1 - pol))
        assert np.array_equal(specified_erasure(inputs), np.isin(frame.PAYLOAD_INTERVAL, (81, 82, 83))), pol


def _middle_of_frame_self_test():
    # Interval 64 takes the rules of any inner interval, although its pilot's slot index wraps to 1 as that of
    # interval 0 does. A weak pilot 64 with a step flag in interval 63 erases intervals 63 and 64, and a strong
    # pilot 63 erases intervals 62 and 63 on both outputs and leaves interval 64 alone.
    first = frame.PILOTS + 1
    sat = np.zeros(frame.FRAME_LEN, dtype=bool)
    for pilot, degrees, step_slot, expected in ((64, 55, 63, ((63, 64), ())), (63, 80, None, ((62, 63), (62, 63)))):
        angles = np.zeros((2, 2 * first + 1))
        angles[0, first + 1 + pilot] = np.radians(degrees)
        runs = PilotRuns(list(angles), "qpsk", first)
        measures = np.zeros((2, 3, frame.FRAME_LEN + frame.PILOT_SPACING))
        measures[:, 2] = 7 / 16
        if step_slot is not None:
            measures[0, 0, frame.PILOT_POSITIONS[step_slot] + 10] = 0.5
        for pol in range(2):
            inputs = ErasureInputs(runs.rules(pol), first, measures[pol], sat, 4, functools.partial(runs.rules, pol),
                                   measures[1 - pol], functools.partial(runs.rules, 1 - pol))
            erased = specified_erasure(inputs)
            assert np.array_equal(erased, np.isin(frame.PAYLOAD_INTERVAL, expected[pol])), (pilot, pol)


def _phase_hold_self_test():
    # a clipped burst of 2N + 5 symbols with random angles: the outputs whose windows hold no reliable leaf
    # keep the last reliable estimate and step by nothing; a burst mark alone leaves the estimate as it is
    rng = np.random.default_rng(9)
    points = quadrant_point(rng.integers(0, 4, 256)) * np.exp(1j * (0.1 + 0.02 * rng.standard_normal(256)))
    for n in (4, 8):
        clipped = np.zeros(256, dtype=bool)
        clipped[100:100 + 2 * n + 5] = True
        hit = points.copy()
        hit[clipped] = np.exp(2j * np.pi * rng.random(int(clipped.sum())))
        cpe = CarrierPhase(n, "qpsk")
        outs = [cpe.run(hit[k:k + 64], clipped[k:k + 64]) for k in range(0, 256, 64)]
        phase, marked, step = (np.concatenate([out[position] for out in outs]) for position in (0, 3, 4))
        # output k of the stream is symbol k - n
        held = slice(100 + 2 * n, 100 + 2 * n + 5)
        assert np.allclose(phase[held], phase[100 + 2 * n - 1]) and not step[held].any(), n
        assert np.array_equal(marked[n:], clipped[:-n])

        # a burst mark clears reliability as saturation does, and a run with no clean leaf in some window holds
        # the estimate
        clear = np.zeros(64, dtype=bool)
        short = np.zeros(256, dtype=bool)
        short[100:105] = True
        saturated, marks, long_marks = (CarrierPhase(n, "qpsk") for _ in range(3))
        alone = np.concatenate([saturated.run(points[k:k + 64], short[k:k + 64])[0] for k in range(0, 256, 64)])
        flagged = [marks.run(points[k:k + 64], clear, short[k:k + 64]) for k in range(0, 256, 64)]
        assert np.array_equal(alone, np.concatenate([out[0] for out in flagged]))
        assert np.array_equal(np.concatenate([out[3] for out in flagged])[n:], short[:-n])
        outs = [long_marks.run(hit[k:k + 64], clear, clipped[k:k + 64]) for k in range(0, 256, 64)]
        phase = np.concatenate([out[0] for out in outs])
        assert np.allclose(phase[held], phase[100 + 2 * n - 1]), n

        # two unreliable leaves close together average to R = 1 in their own cell, but without support they
        # lose to the reliable sibling: the estimate of a window holding them moves by no more than noise
        pair = points.copy()
        pair[120:122] = np.exp(1j * (np.pi / 4 + 0.1 + 0.5))
        pair_sat = np.zeros(256, dtype=bool)
        pair_sat[120:122] = True
        lone = CarrierPhase(n, "qpsk")
        phase = np.concatenate([lone.run(pair[k:k + 64], pair_sat[k:k + 64])[0] for k in range(0, 256, 64)])
        assert np.all(np.abs(phase[120 + n - 2:122 + n + 2] - 0.1) < 0.03), n

    # before the first window with a clean leaf the estimate is zero and invalid: the first clean estimate, a
    # third of a period from zero, takes no jump and raises no step flag
    cpe = CarrierPhase(4, "qpsk")
    marked = np.zeros(128, dtype=bool)
    marked[:70] = True
    tilted = points[:128] * np.exp(1j * 0.4)
    outs = [cpe.run(tilted[k:k + 64], clear, marked[k:k + 64]) for k in (0, 64)]
    phase, step = (np.concatenate([out[position] for out in outs]) for position in (0, 4))
    assert not phase[:70].any() and np.all(np.abs(phase[70:] - (0.4 + 0.1)) < 0.05)
    assert step[70] == 0 and step.max() < 0.05

    # burst marks reach from two symbols before to three after a symbol clipped on both polarizations, and a
    # burst edge clipped on X a symbol before Y, and no further; a lone clip on one polarization marks nothing
    padded = np.zeros((2, 2 * 64 + EQ_TAPS + EQ_CENTER), dtype=bool)
    padded[:, EQ_CENTER + 2 * 30] = True
    padded[0, EQ_CENTER + 2 * 10] = True
    padded[0, EQ_CENTER + 2 * 45] = True
    padded[1, EQ_CENTER + 2 * 46] = True
    burst = _burst(padded, 2 * np.arange(64))
    assert list(np.flatnonzero(burst)) == [28, 29, 30, 31, 32, 33, 43, 44, 45, 46, 47, 48, 49]



def _doubt_rules_self_test():
    rng = np.random.default_rng(12)
    points = quadrant_point(rng.integers(0, 4, 8192)) * np.exp(0.1j)

    # from reset the limit is the ceiling, and with no movement the level decays until the limit is the floor
    for n in (2, 4, 8):
        cpe = CarrierPhase(n, "qpsk")
        clear = np.zeros(64, dtype=bool)
        limit = np.concatenate([cpe.run(points[k:k + 64], clear)[6] for k in range(0, 8192, 64)])
        assert limit[0] == EXCURSION_CEILING / 512 and limit[-1] == excursion_scale(n)[1] / 512, n

    # the limit is the level's multiple between floor and ceiling, and a block whose lanes 0 to 7 all compare
    # adds their capped movement
    cpe = CarrierPhase(4, "qpsk", lanes=9)
    assert cpe.shift == 7 and CarrierPhase(4, "qpsk", lanes=65).shift == 4
    start = 230 << cpe.shift
    cpe.level = cpe.lagged_level = start
    moved = np.full(27, 10 / 512)
    moved[9] = 200 / 512
    usable = np.ones(27, dtype=bool)
    limit = cpe._limits(moved, usable)
    first = start + 80 - 230
    second = first + 127 + 70 - (first >> cpe.shift)
    scale = excursion_scale(4)[0]
    assert np.all(limit[:18] == ((230 * scale) >> 6) / 512)
    assert np.all(limit[18:] == ((first >> cpe.shift) * scale >> 6) / 512)
    assert cpe.level == second + 80 - (second >> cpe.shift)
    cpe.level = start
    usable[3] = False
    cpe._limits(moved[:9], usable[:9])
    assert cpe.level == start

    # a 50 degree excursion over 14 symbols moves the estimate of N = 4 by -40 degrees, past the ceiling, which
    # the rule sees at N = 2 as well; a burst that fills a window holds the estimate, and no held estimate
    # takes part in either rule
    turned = points[:1024].copy()
    turned[500:514] *= np.exp(1j * np.radians(50))
    for n in (2, 4):
        cpe = CarrierPhase(n, "qpsk")
        outs = [cpe.run(turned[k:k + 64], np.zeros(64, dtype=bool)) for k in range(0, 1024, 64)]
        movement = np.concatenate([out[5] for out in outs])
        assert movement[500:530].max() >= EXCURSION_CEILING / 512 and movement[:480].max() < 0.05, n
    burst = np.zeros(1024, dtype=bool)
    burst[600:621] = True
    hit = turned * np.exp(0.02j * rng.standard_normal(1024))
    hit[burst] = np.exp(2j * np.pi * rng.random(21))
    for n in (2, 4, 8):
        cpe = CarrierPhase(n, "qpsk")
        outs = [cpe.run(hit[k:k + 64], np.zeros(64, dtype=bool), burst[k:k + 64]) for k in range(0, 1024, 64)]
        step, movement = (np.concatenate([out[position] for out in outs]) for position in (4, 5))
        # Output k is symbol k - lag. Symbols 600 + n to 620 - n are held, and the excursion rule's estimate
        # (that of N = 4 below 4) is held from 600 + m to 620 - m. The estimates beside them average the few
        # clean leaves left and are compared.
        lag = max(n, EXCURSION_N)
        m = max(n, EXCURSION_N)
        assert not step[600 + n + lag:620 - n + lag + 2].any(), n
        assert not movement[600 + m + lag:620 - m + lag + 1].any(), n
        assert not movement[600 + m + lag + DOUBT_SPAN:620 - m + lag + DOUBT_SPAN + 1].any(), n
        assert step[600 - n + lag:600 + n + lag].all() and step[620 - n + lag + 2:620 + n + lag].all(), n
        assert movement[600 - m + lag:600 + m + lag].all(), n


def _round_rules_self_test():
    # Lean flags on a quiet link once the levels have settled: none on a clean stream, every symbol of a 50 degree
    # excursion over 4 symbols and of a 140 degree one over 2, a single symbol at 50 or 25 degrees, and nothing
    # for a single symbol at 15 degrees. Both outputs take the same flags.
    rng = np.random.default_rng(14)
    points = [quadrant_point(rng.integers(0, 4, 4096)) * np.exp(1j * (0.3 + 0.02 * rng.standard_normal(4096)))
              for _ in range(2)]
    clear = np.zeros(64, dtype=bool)
    cases = ((0, 0, ()), (50, 4, range(3000, 3004)), (140, 2, range(3000, 3002)), (50, 1, (3000,)),
             (25, 1, (3000,)), (15, 1, ()))
    for n in (4, 8):
        for degrees, length, expected in cases:
            streams = [stream.copy() for stream in points]
            residual, usable = [], []
            for stream in streams:
                stream[3000:3000 + length] *= np.exp(1j * np.radians(degrees))
                cpe = CarrierPhase(n, "qpsk")
                outs = [cpe.run(stream[k:k + 64], clear) for k in range(0, len(stream), 64)]
                residual.append(np.concatenate([out[7] for out in outs]))
                usable.append(np.concatenate([out[8] for out in outs]))
            lean = np.flatnonzero(lean_flags(np.array(residual), np.array(usable), 9)) - cpe.lag
            assert set(expected) <= set(lean), (n, degrees, length, lean)
            if not len(expected):
                assert not len(lean), (n, degrees, length, lean)
            else:
                assert lean.min() >= 2990 and lean.max() < 3000 + length + 2 * n + 2, (n, degrees, length, lean)

    first = frame.PILOTS + 1
    sat = np.zeros(frame.FRAME_LEN, dtype=bool)
    options = SPECIFIED_OPTIONS
    offset = (frame.PAYLOAD_POSITIONS - frame.TRAIN_LEN) % frame.PILOT_SPACING

    def erased(angles, measures, pol):
        runs = PilotRuns(list(angles), "qpsk", first)
        inputs = ErasureInputs(runs.rules(pol), first, measures[pol], sat, 4, functools.partial(runs.rules, pol),
                               measures[1 - pol], functools.partial(runs.rules, 1 - pol))
        return specified_erasure(inputs)

    def quiet():
        measures = np.zeros((2, 5, frame.FRAME_LEN + frame.PILOT_SPACING))
        measures[:, 2] = 7 / 16
        return measures

    # A quarter turn on pilot 40 read -50 degrees on both outputs (both confirm from it), or -70 and -60, erases
    # interval 39 alone. Read -35 and -35 or -10, both confirm from pilot 41 and pilot 40 is old, so interval 40
    # alone is erased. Read -35 and -50 or -40 and -49.8, the outputs confirm a pilot apart and the mean lies
    # below 45 degrees, so pilot 40 is old on both. Read -40 and -50.2 or -40 and -60, it is new on both and
    # interval 39 alone is erased. Read -10 and -90 the late output does not lean toward the slip, so there is
    # no split and both intervals are erased, as they are when pilot 40 reads -135 on both, between neither
    # pair of corrections.
    cases = (((-50, -50), (39,)), ((-70, -60), (39,)), ((-35, -35), (40,)), ((-35, -10), (40,)),
             ((-35, -50), (40,)), ((-50, -35), (40,)), ((-40, -49.8), (40,)), ((-40, -50.2), (39,)),
             ((-40, -60), (39,)), ((-10, -90), (39, 40)), ((-135, -135), (39, 40)))
    for degrees, expected in cases:
        angles = np.zeros((2, 2 * first + 1))
        angles[:, first + 1 + 40:] = np.radians(-90)
        angles[:, first + 1 + 40] = np.radians(degrees)
        for pol in range(2):
            assert np.array_equal(erased(angles, quiet(), pol), np.isin(frame.PAYLOAD_INTERVAL, expected)), \
                (degrees, pol)

    # +90 degrees at offset 10 of interval 112 and again at offset 22 of interval 113: pilot 113 reads a quarter
    # turn and the next pilots a half, so both outputs confirm a half turn from pilot 113. It is no quarter turn,
    # and interval 113 is erased with 112.
    angles = np.zeros((2, 2 * first + 1))
    angles[:, first + 1 + 113] = np.radians(90)
    angles[:, first + 1 + 114:] = np.radians(180)
    for pol in range(2):
        assert np.array_equal(erased(angles, quiet(), pol), np.isin(frame.PAYLOAD_INTERVAL, (112, 113))), pol

    # a step flag on X in interval 91 erases interval 91 on both outputs when Y's pilot 92 reads 40 degrees,
    # and only its span on X when it reads 20 or when X's own pilot reads 40
    for degrees, reader, expected in ((40, 1, True), (20, 1, False), (40, 0, False)):
        angles = np.zeros((2, 2 * first + 1))
        angles[reader, first + 1 + 92] = np.radians(degrees)
        measures = quiet()
        measures[0, 0, frame.PILOT_POSITIONS[91] + 10] = 0.5
        whole = (frame.PAYLOAD_INTERVAL == 91) & expected
        span = (frame.PAYLOAD_INTERVAL == 91) & (offset >= 8) & (offset <= 12)
        assert np.array_equal(erased(angles, measures, 0), whole | span), degrees
        assert np.array_equal(erased(angles, measures, 1), whole), degrees

    # an excursion flag at offset 2 of interval 61 reaches back to interval 60 only while the estimate has not
    # moved between pilots 60 and 62 on both polarizations
    for turn, moved_pols, expected in ((0, 2, (60, 61)), (30, 2, (61,)), (30, 1, (60, 61))):
        measures = quiet()
        measures[0, 1, frame.PILOT_POSITIONS[61] + 2] = 0.45
        measures[:moved_pols, PHASE_ROW, frame.PILOT_POSITIONS[61] + 2:] = np.radians(turn)
        angles = np.zeros((2, 2 * first + 1))
        assert np.array_equal(erased(angles, measures, 0), np.isin(frame.PAYLOAD_INTERVAL, expected)), turn

    # A +40 degree carrier jump at offset 28 of interval 77 whose excursion flags run from offset 29 to offset 6
    # of interval 78, with lean flags to offset 9, erases interval 77 alone. At N = 4 an excursion flag of
    # interval 78 may lie up to offset 10 and a lean flag up to offset 14. When the estimate comes back (an excursion across
    # pilot 78), or a flag lies past its reach, interval 78 is erased too.
    cases = ((40, None, 0, np.isin(frame.PAYLOAD_INTERVAL, (77,))),
             (0, None, 0, np.isin(frame.PAYLOAD_INTERVAL, (77, 78))),
             (40, 1, 10, np.isin(frame.PAYLOAD_INTERVAL, (77,))),
             (40, 1, 11, np.isin(frame.PAYLOAD_INTERVAL, (77, 78))),
             (40, LEAN_ROW, 14, np.isin(frame.PAYLOAD_INTERVAL, (77,))),
             (40, LEAN_ROW, 15, np.isin(frame.PAYLOAD_INTERVAL, (77, 78))))
    for turn, row, late_offset, expected in cases:
        measures = quiet()
        start = frame.PILOT_POSITIONS[77]
        measures[0, 1, start + 29:start + 32 + 7] = 0.45
        measures[0, LEAN_ROW, start + 32:start + 32 + 10] = 1
        measures[:, PHASE_ROW, start + 28:] = np.radians(turn)
        if row is not None:
            measures[0, row, start + 32 + late_offset] = 1 if row == LEAN_ROW else 0.45
        angles = np.zeros((2, 2 * first + 1))
        assert np.array_equal(erased(angles, measures, 0), expected), (turn, row, late_offset)
        assert not erased(angles, measures, 1).any(), (turn, row, late_offset)

    # The run crossed pilot 78 only when the last flag L of interval 77 lies less than 12 symbols before it, and
    # the flags of interval 78 continue it from offset 0 or 1 and reach no farther past L than 12 symbols for
    # an excursion flag
    for last, flagged, expected in ((21, (0,), (77,)), (20, (0,), (77, 78)), (21, (0, 1), (77, 78)),
                                    (31, (1, 2), (77,)), (31, (2, 3), (77, 78))):
        measures = quiet()
        start = frame.PILOT_POSITIONS[77]
        measures[0, 1, start + last] = 0.45
        measures[0, 1, [start + 32 + k for k in flagged]] = 0.45
        measures[:, PHASE_ROW, start + 28:] = np.radians(40)
        angles = np.zeros((2, 2 * first + 1))
        assert np.array_equal(erased(angles, measures, 0), np.isin(frame.PAYLOAD_INTERVAL, expected)), \
            (last, flagged)

    # A +40 degree excursion from offset 26 of interval 50 to offset 2 of interval 51 on a carrier that walks 28
    # degrees between pilots 50 and 52 leaves pilot 51 standing 24 degrees back from pilot 52, so interval 51 has
    # not moved and an excursion flag at offset 2 of interval 51 reaches back to interval 50. With pilot 51
    # between the two, interval 51 has moved.
    for middle, expected in ((52, (50, 51)), (14, (51,))):
        measures = quiet()
        start = frame.PILOT_POSITIONS[50]
        measures[:, PHASE_ROW, start + 26:start + 35] = np.radians(middle)
        measures[:, PHASE_ROW, start + 35:] = np.radians(28)
        measures[0, 1, start + 34] = 0.45
        assert _moved(measures[0])[51] == (middle == 14)
        angles = np.zeros((2, 2 * first + 1))
        assert np.array_equal(erased(angles, measures, 0), np.isin(frame.PAYLOAD_INTERVAL, expected)), middle


def test_receiver():
    _self_test()


def test_phase_hold():
    _phase_hold_self_test()


def test_correction_change():
    _correction_change_self_test()


def test_middle_of_frame():
    _middle_of_frame_self_test()


def test_erasure_rules():
    _erasure_self_test()


def test_doubt_rules():
    _doubt_rules_self_test()


def test_round_rules():
    _round_rules_self_test()


if __name__ == "__main__":
    _erasure_self_test()
    _correction_change_self_test()
    _middle_of_frame_self_test()
    _phase_hold_self_test()
    _doubt_rules_self_test()
    _round_rules_self_test()
    _self_test()
    print("receiver: ok")
