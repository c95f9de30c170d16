"""Cycle-accurate fixed-point model of the frequency estimator, written from its specification."""

import math
from collections import deque

import numpy as np

POLS = 2
SYM_MAX = 511
SYM_MIN = -512
DEROTATOR_LATENCY = 8
ERROR_LATENCY = 10
COARSE_SHIFT = 3
COARSE_MAX = 63
COARSE_WINDOW = 1024
COARSE_ANGLE_LATENCY = 18
CORDIC_STEPS = 14
GAIN_MIN = 4
LOCK_THRESHOLD = 1024
UNLOCK_THRESHOLD = 4096
LOCK_COUNT = 64
RATE_FULL, RATE_HALF, RATE_QUARTER = 0, 1, 2
QPSK, BPSK = 0, 1
FFT_POINTS = 256
FFT_STAGES = 8
FFT_CAPTURES = 3
FFT_STREAM = POLS * FFT_CAPTURES * FFT_POINTS
FFT_PIPE_LATENCY = 291
FFT_READ_LATENCY = 3
FFT_PEAK_COUNT = FFT_READ_LATENCY + FFT_PIPE_LATENCY + FFT_STREAM + 3
FFT_LOAD_COUNT = FFT_PEAK_COUNT + 3
FFT_POWER_SHIFT = 4
WARM_STEPS = 6
WARM_LIMIT = 1365333
WARM_RATE_LIMIT = 7
AVERAGE_SHIFT = 16
# Doppler-rate readout: window of 2^k cycles, result visible 4 cycles after its last sample
RATE_WINDOW_MIN = 13
RATE_WINDOW_MAX = 26
RATE_WINDOW_DEFAULT = 22
RATE_LATENCY = 4


def wrap(value, bits):
    mask = (1 << bits) - 1
    value &= mask
    return value - (1 << bits) if value >> (bits - 1) else value


def quarter_angle(m, n):
    if m == 0 and n == 0:
        return 0
    return min(255, round(math.atan2(n, m) * 512 / math.pi))


ROTATOR = [(round(2047 * math.cos(2 * math.pi * i / 1024)), round(2047 * math.sin(2 * math.pi * i / 1024)))
           for i in range(256)]
FINE_ATAN = np.array([[quarter_angle(m, n) for n in range(16)] for m in range(16)], dtype=np.int64)
CORDIC_ANGLE = [round(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 20) for i in range(CORDIC_STEPS)]
RECIP = [0] + [round(65536 / n) for n in range(1, 256)]


def rotator(phase):
    """cos and sin of a 10-bit phase from the quarter-turn table (arrays)."""
    phase = np.asarray(phase, dtype=np.int64)
    entry = np.array(ROTATOR, dtype=np.int64)[phase & 0xFF]
    c, s = entry[..., 0], entry[..., 1]
    quadrant = (phase >> 8) & 3
    cos = np.choose(quadrant, [c, -s, -c, s])
    sin = np.choose(quadrant, [s, c, -s, -c])
    return cos, sin


def bit_reverse(index, bits=FFT_STAGES):
    return int(f"{index:0{bits}b}"[::-1], 2)


def fft_fixed(re, im):
    """Radix-2 decimation in frequency with three-multiplier twiddles; result in in-place order."""
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    for stage in range(FFT_STAGES):
        half = FFT_POINTS // 2 >> stage
        re, im = re.reshape(-1, 2, half), im.reshape(-1, 2, half)
        top_re, top_im = re[:, 0] + re[:, 1], im[:, 0] + im[:, 1]
        bottom_re, bottom_im = re[:, 0] - re[:, 1], im[:, 0] - im[:, 1]
        if stage < FFT_STAGES - 1:
            k = np.arange(half, dtype=np.int64) << stage
            cos, sin = rotator(k << 2)
            c, d = cos[None, :], -sin[None, :]
            k1 = c * (bottom_re + bottom_im)
            k2 = bottom_re * (d - c)
            k3 = bottom_im * (c + d)
            rotate = (k != 0)[None, :]
            bottom_re = np.where(rotate, (k1 - k3 + 1024) >> 11, bottom_re)
            bottom_im = np.where(rotate, (k1 + k2 + 1024) >> 11, bottom_im)
        re = np.stack([top_re, bottom_re], axis=1).reshape(-1)
        im = np.stack([top_im, bottom_im], axis=1).reshape(-1)
    return re, im


def fft_codes(theta, odd, excluded, modulation):
    """10-bit capture codes: exclusion bit and power angle in 1/512 turn."""
    angle = ((odd << 8) | theta) if modulation == BPSK else (theta << 1)
    return (excluded.astype(np.int64) << 9) | angle


def fft_peak(words, lanes):
    """Peak bin of the summed power spectra of the captured words (stream order, first maximum)."""
    blocks = -(-FFT_POINTS // lanes)
    total = np.zeros(FFT_POINTS, dtype=np.int64)
    for capture in range(FFT_CAPTURES):
        run = np.stack(words[capture * blocks:(capture + 1) * blocks], axis=1)
        for pol in range(POLS):
            codes = run[pol].reshape(-1)[:FFT_POINTS]
            cos, sin = rotator((codes & 0x1FF) << 1)
            used = (codes >> 9) == 0
            re, im = fft_fixed(np.where(used, cos >> 4, 0), np.where(used, sin >> 4, 0))
            total += (re >> FFT_POWER_SHIFT) ** 2 + (im >> FFT_POWER_SHIFT) ** 2
    return bit_reverse(int(np.argmax(total))), total


def fft_alias(peak, coarse, modulation):
    """Offset of the peak bin with the alias nearest the coarse estimate, in freq_offset units."""
    signed_bin = peak - FFT_POINTS if peak >= FFT_POINTS // 2 else peak
    bin_shift, alias = (15, 23) if modulation == BPSK else (14, 22)
    freq = wrap(signed_bin << bin_shift, 24)
    count = (wrap(coarse, 24) - freq + (1 << (alias - 1))) >> alias
    return (freq + (count << alias)) & 0xFFFFFF


def warm_extrapolate(frequency, average, age, rate):
    """Saved frequency plus the clamped average rate times age, at 2^-40 turn per symbol, within 2.5 GHz."""
    cadence = {RATE_HALF: 1, RATE_QUARTER: 2}.get(rate, 0)
    rate_limit = WARM_RATE_LIMIT << cadence
    rate_read = min(max(average >> AVERAGE_SHIFT, -rate_limit), rate_limit)
    total = (frequency >> 8) + rate_read * age
    limit = WARM_LIMIT << cadence << 16
    return min(max(total, -limit), limit) << 8


def fold(re, im):
    """Quadrant number and first-quadrant coordinates, vectorized."""
    q = np.full(re.shape, 3, dtype=np.int64)
    m = -im
    n = re.copy()
    sel = (re > 0) & (im >= 0)
    q[sel], m[sel], n[sel] = 0, re[sel], im[sel]
    sel = (re <= 0) & (im > 0)
    q[sel], m[sel], n[sel] = 1, im[sel], -re[sel]
    sel = (re < 0) & (im <= 0)
    q[sel], m[sel], n[sel] = 2, -re[sel], -im[sel]
    return q, m, n


def mantissa(value, both, bits):
    top = np.zeros(both.shape, dtype=np.int64)
    nonzero = both > 0
    top[nonzero] = np.floor(np.log2(both[nonzero])).astype(np.int64)
    shift = np.maximum(top - (bits - 1), 0)
    return (value >> shift) & ((1 << bits) - 1)


def coarse_tree_levels(lanes):
    """Levels of the lag-product sum: groups of four for three levels, pairs after them."""
    count, levels = 4 * lanes, 0
    while count > 1:
        count = (count + 3) >> 2 if levels < 3 else (count + 1) >> 1
        levels += 1
    return levels


def reduce_samples(values):
    return np.clip((values + (1 << (COARSE_SHIFT - 1))) >> COARSE_SHIFT, -COARSE_MAX, COARSE_MAX)


def fold_scalar(x, y):
    if x > 0 and y >= 0:
        return 0, x, y
    if x <= 0 and y > 0:
        return 1, y, -x
    if x < 0 and y <= 0:
        return 2, -x, -y
    return 3, -y, x


def coarse_readout(x, y):
    """coarse_freq from the window sum: fold, normalize to 16 bits, CORDIC, twice the lag angle."""
    quadrant, m, n = fold_scalar(x, y)
    shift = max((m | n).bit_length() - 16, 0)
    x, y, z = m >> shift, n >> shift, 0
    for i in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ANGLE[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ANGLE[i]
    angle = wrap((quadrant << 18) + z, 20)
    if angle >= 1 << 18:
        return 0x7FFFFF
    if angle < -(1 << 18):
        return 0x800000
    return (angle << 5) & 0xFFFFFF


class FreqEstModel:
    def __init__(self, lanes):
        self.lanes = lanes
        self.reset()

    def reset(self):
        lanes = self.lanes
        self.in_reg = None
        self.base_phase = 0
        self.block_step = 0
        self.lane_offset = np.zeros(lanes, dtype=np.int64)
        self.out_line = deque([None] * (DEROTATOR_LATENCY - 2))
        self.out_reg = None
        self.last_derotated = np.zeros(POLS, dtype=np.int64)
        self.last_usable = np.zeros(POLS, dtype=bool)
        self.error_line = deque([None] * (ERROR_LATENCY - 2))
        self.error_reg = None
        self.term_valid = False
        self.proportional = 0
        self.integral = 0
        self.update = 0
        self.frequency = 0
        self.doppler = 0
        self.doppler_rate = 0
        self.rate_window = RATE_WINDOW_MIN
        self.rate_count = 0
        self.rate_sums = [0, 0]
        self.rate_primed = False
        self.rate_line = deque([None] * (RATE_LATENCY - 1))
        self.rate_readout = 0
        self.rate_windows = 0
        self.average = 0
        self.average_updated = False
        self.lock_count = 0
        self.freq_locked = False
        self.sample_reg = None
        self.history = np.zeros((POLS, 2), dtype=np.int64)
        self.history_usable = np.zeros(POLS, dtype=bool)
        self.tree_line = deque([None] * (coarse_tree_levels(lanes) + 2))
        self.tree_reg = None
        self.window_count = 0
        self.sum_re = 0
        self.sum_im = 0
        self.window_done = False
        self.window_vector = (0, 0)
        self.angle_line = deque([None] * COARSE_ANGLE_LATENCY)
        self.coarse_freq = 0
        self.fold_stage = None
        self.angle_stage = None
        self.search = "idle"
        self.capture_count = 0
        self.run_count = 0
        self.capture_words = [None] * (FFT_CAPTURES * -(-FFT_POINTS // self.lanes))
        self.fft_result = 0
        self.fft_done = False
        self.snap = (0, 0, 0)
        self.saved = (0, 0, 0)
        self.warm_pipe = [None] * WARM_STEPS
        self.warm_doppler = 0
        self.warm_average = 0
        self.rate_difference = 0
        self.rate_average = 0
        self.search_log = []

    # Visible state
    def nco_freq(self):
        return (self.frequency >> 24) & 0xFFFFFF

    def outputs(self):
        return {
            "out": self.out_reg,
            "freq_offset": self.nco_freq(),
            "doppler_rate": self.rate_readout & 0xFFFFFF,
            "coarse_freq": self.coarse_freq & 0xFFFFFF,
            "freq_locked": int(self.freq_locked),
            "fft_done": int(self.fft_done),
        }

    # Block functions
    def derotate(self, data, lane_phase):
        re, im = data[:, :, 0], data[:, :, 1]
        index = (lane_phase >> 14) & 0xFF
        quadrant = (lane_phase >> 22) & 0x3
        table_cos = np.array([ROTATOR[i][0] for i in index], dtype=np.int64)
        table_sin = np.array([ROTATOR[i][1] for i in index], dtype=np.int64)
        cos_theta = np.choose(quadrant, [table_cos, -table_sin, -table_cos, table_sin])
        sin_theta = np.choose(quadrant, [table_sin, table_cos, -table_sin, -table_cos])
        c, d = cos_theta[None, :], -sin_theta[None, :]
        k1 = c * (re + im)
        k2 = re * (d - c)
        k3 = im * (c + d)
        out_re = np.clip((k1 - k3 + 1024) >> 11, SYM_MIN, SYM_MAX)
        out_im = np.clip((k1 + k2 + 1024) >> 11, SYM_MIN, SYM_MAX)
        return np.stack([out_re, out_im], axis=-1)

    def angles(self, data):
        q, m, n = fold(data[:, :, 0], data[:, :, 1])
        both = m | n
        theta = FINE_ATAN[mantissa(m, both, 4), mantissa(n, both, 4)]
        return theta, q & 1

    def fine_error(self, theta, odd, excluded, lane_phase, modulation):
        if modulation == BPSK:
            derotated = ((((odd << 8) | theta) << 4) - ((lane_phase >> 10) & 0x1FFF)[None, :]) & 0x1FFF
        else:
            derotated = ((theta << 5) - (((lane_phase >> 10) & 0xFFF) << 1)[None, :]) & 0x1FFF
        previous = np.concatenate([self.last_derotated[:, None], derotated[:, :-1]], axis=1)
        previous_usable = np.concatenate([self.last_usable[:, None], ~excluded[:, :-1]], axis=1)
        increment = (derotated - previous) & 0x1FFF
        increment = np.where(increment >= 0x1000, increment - 0x2000, increment)
        if modulation != BPSK:
            increment = increment >> 1
        used = previous_usable & ~excluded
        self.last_derotated = derotated[:, -1].copy()
        self.last_usable = ~excluded[:, -1]
        count = int(used.sum())
        if count == 0:
            return None
        total = int(np.where(used, increment, 0).sum())
        return wrap(total * RECIP[count], 30)

    def lag_block(self, data, excluded):
        """Sum over both polarizations of each T/2 sample times the conjugate of the one before."""
        points = reduce_samples(data).reshape(POLS, -1, 2)
        point_excluded = np.repeat(excluded, 2, axis=1)
        previous = np.concatenate([self.history[:, None, :], points[:, :-1, :]], axis=1)
        previous_usable = np.concatenate([self.history_usable[:, None], ~point_excluded[:, :-1]], axis=1)
        used = previous_usable & ~point_excluded
        a, b = points[..., 0], points[..., 1]
        c, d = previous[..., 0], -previous[..., 1]
        self.history = points[:, -1, :].copy()
        self.history_usable = ~excluded[:, -1]
        return int(np.where(used, a * c - b * d, 0).sum()), int(np.where(used, a * d + b * c, 0).sum())

    # One clock edge
    def rate_step(self, window, take, cold_start):
        """Doppler-rate readout: second-half sum minus first-half sum of freq_offset, scaled to 2^-48.

        The first window after a restart only primes the readout, because it can hold the loop's pull-in.
        """
        window = min(max(window, RATE_WINDOW_MIN), RATE_WINDOW_MAX)
        take = take and window == self.rate_window
        self.rate_window = window
        result = None
        if not take:
            self.rate_count, self.rate_sums, self.rate_primed = 0, [0, 0], False
        else:
            value = self.nco_freq()
            value = value - (1 << 24) if value >> 23 else value
            self.rate_sums[self.rate_count >> (window - 1)] += value
            self.rate_count += 1
            if self.rate_count == 1 << window:
                difference = self.rate_sums[1] - self.rate_sums[0]
                if self.rate_primed:
                    result = min(max(difference >> (2 * window - 26), -(1 << 23)), (1 << 23) - 1)
                self.rate_count, self.rate_sums, self.rate_primed = 0, [0, 0], True
        if cold_start:
            self.rate_line = deque([None] * (RATE_LATENCY - 1))
            self.rate_readout = 0
            return
        self.rate_line.append(result)
        finished = self.rate_line.popleft()
        if finished is not None:
            self.rate_readout = finished
            self.rate_windows += 1

    def step(self, valid, tag, data, flags, cfg, ctrl, samples=(False, None, None), pulses=None,
             window=RATE_WINDOW_DEFAULT):
        """Apply the inputs of this cycle and advance one clock; samples is (valid, data, flags).

        pulses holds fft_start, snapshot, promote, warm_start and saved_age (all zero when None), and window
        is the Doppler-rate window k.
        """
        rate, modulation, freq_gain = cfg
        freq_run, hold, cold_start = ctrl
        pulses = pulses or {}
        fft_start = bool(pulses.get("fft_start", 0))
        snapshot = bool(pulses.get("snapshot", 0))
        promote = bool(pulses.get("promote", 0))
        warm_start = bool(pulses.get("warm_start", 0))
        eq_reseed = bool(pulses.get("eq_reseed", 0))
        saved_age = int(pulses.get("saved_age", 0))
        lanes = self.lanes

        # Block in the input register enters the derotator and the detector
        new_out = None
        new_error = None
        new_block = None
        if self.sample_reg is not None:
            new_block = self.lag_block(*self.sample_reg)
        if self.in_reg is not None:
            in_tag, in_data, in_flags = self.in_reg
            lane_phase = (self.base_phase + self.lane_offset) & 0xFFFFFF
            excluded = (in_flags & 0x3) != 0
            out_data = self.derotate(in_data, lane_phase)
            phase10 = (lane_phase >> 14) & 0x3FF
            new_out = (in_tag, out_data, in_flags, phase10)
            theta, odd = self.angles(in_data)
            new_error = ("v", self.fine_error(theta, odd, excluded, lane_phase, modulation))
        new_fold = (theta, odd, excluded) if self.in_reg is not None else None

        # FFT search
        abort = cold_start or warm_start or eq_reseed or hold
        capture_write = self.search == "capture" and self.angle_stage is not None
        words = len(self.capture_words)
        run_start = capture_write and self.capture_count == words - 1 and not abort and not fft_start
        if capture_write:
            self.capture_words[self.capture_count] = fft_codes(*self.angle_stage, modulation)
        fft_load = self.search == "run" and self.run_count == FFT_LOAD_COUNT and not abort and not fft_start
        if self.search == "run" and self.run_count == FFT_PEAK_COUNT:
            peak, total = fft_peak(self.capture_words, lanes)
            self.fft_result = fft_alias(peak, self.coarse_freq, modulation)
            self.search_log.append((peak, int(total[bit_reverse(peak)]), self.coarse_freq, self.fft_result))
        next_search, next_capture, next_run = self.search, self.capture_count, self.run_count
        if abort:
            next_search = "idle"
        elif fft_start:
            next_search, next_capture = "capture", 0
        elif self.search == "capture":
            if run_start:
                next_search, next_run = "run", 0
            elif capture_write:
                next_capture += 1
        elif self.search == "run":
            if self.run_count == FFT_LOAD_COUNT:
                next_search = "idle"
            else:
                next_run += 1

        # Saved state and warm start
        warm_load = self.warm_pipe[-1] is not None and not cold_start
        warm_value = self.warm_pipe[-1]
        next_pipe = [None if cold_start else slot for slot in self.warm_pipe[:-1]]
        first = None
        if warm_start and not cold_start:
            first = warm_extrapolate(self.saved[0], self.saved[2], saved_age, rate)
        next_pipe = [first] + next_pipe
        next_warm_doppler = self.saved[1] if warm_start else self.warm_doppler
        next_warm_average = self.saved[2] if warm_start else self.warm_average
        next_snap = (self.frequency, self.doppler, self.rate_average) if snapshot else self.snap
        next_saved = self.snap if promote else self.saved

        # Loop registers
        run = freq_run and not hold
        gain = max(freq_gain, GAIN_MIN)
        cadence = {RATE_HALF: 1, RATE_QUARTER: 2}.get(rate, 0)
        error_valid = self.error_reg is not None
        error = self.error_reg if error_valid else 0
        next_term_valid = error_valid
        wide = error << 20
        next_proportional = wrap(wide >> (gain - cadence + 2), 48) if error_valid else 0
        next_integral = wrap(wide >> (2 * gain + 3 - cadence), 44) if error_valid else 0
        next_update = wrap(self.proportional + self.doppler, 48)
        next_frequency, next_doppler = self.frequency, self.doppler
        if cold_start:
            next_frequency, next_doppler = 0, 0
        elif warm_load:
            next_frequency, next_doppler = wrap(warm_value, 48), self.warm_doppler
        elif fft_load:
            next_frequency = wrap(self.fft_result << 24, 48)
        elif run:
            next_frequency = wrap(self.frequency + self.update, 48)
            if self.term_valid:
                next_doppler = wrap(self.doppler + self.integral, 44)
        next_rate = min(max(self.doppler >> 8, -(1 << 23)), (1 << 23) - 1)
        next_difference = wrap((self.doppler_rate << AVERAGE_SHIFT) - self.rate_average, 40)
        next_rate_average = self.rate_average
        if cold_start:
            next_rate_average = 0
        elif warm_load:
            next_rate_average = self.warm_average
        elif self.freq_locked and run:
            next_rate_average = wrap(self.rate_average + (self.rate_difference >> AVERAGE_SHIFT), 40)

        # Lock detector
        next_average = self.average
        next_updated = self.average_updated
        next_count = self.lock_count
        next_locked = self.freq_locked
        in_band = -LOCK_THRESHOLD < self.average < LOCK_THRESHOLD
        out_band = self.average >= UNLOCK_THRESHOLD or self.average <= -UNLOCK_THRESHOLD
        if cold_start or warm_start:
            next_average, next_updated, next_count, next_locked = 0, False, 0, False
        else:
            next_updated = error_valid and run
            if error_valid and run:
                lock_error = wrap(error >> 12, 18)
                next_average = wrap(self.average + ((lock_error - self.average) >> (6 - cadence)), 18)
            if not freq_run:
                next_count, next_locked = 0, False
            elif self.average_updated:
                if not in_band:
                    next_count = 0
                elif self.lock_count != LOCK_COUNT >> cadence:
                    next_count = self.lock_count + 1
                if out_band:
                    next_locked = False
                elif in_band and self.lock_count == (LOCK_COUNT >> cadence) - 1:
                    next_locked = True

        # Doppler-rate readout, from this cycle's frequency and lock flag
        take = run and self.freq_locked and not (cold_start or warm_start or warm_load or fft_load)
        self.rate_step(window, take, cold_start)

        # Coarse window
        add = self.tree_reg if self.tree_reg is not None else (0, 0)
        next_window_count = self.window_count
        next_sums = (self.sum_re, self.sum_im)
        next_window_done = False
        next_window_vector = self.window_vector
        if not hold:
            next_window_count = (self.window_count + 1) % COARSE_WINDOW
            if self.window_count == COARSE_WINDOW - 1:
                next_window_vector = (wrap(self.sum_re + add[0], 32), wrap(self.sum_im + add[1], 32))
                next_sums = (0, 0)
                next_window_done = True
            else:
                next_sums = (wrap(self.sum_re + add[0], 32), wrap(self.sum_im + add[1], 32))
        self.angle_line.append(coarse_readout(*self.window_vector) if self.window_done else None)
        angle = self.angle_line.popleft()
        next_coarse = angle if angle is not None else self.coarse_freq
        if cold_start:
            next_window_count, next_sums, next_window_done = 0, (0, 0), False
            self.angle_line = deque([None] * COARSE_ANGLE_LATENCY)
            next_coarse = 0

        # NCO
        nco = self.nco_freq()
        next_step = (lanes * nco) & 0xFFFFFF
        next_offset = (np.arange(lanes, dtype=np.int64) * nco) & 0xFFFFFF
        next_base = self.base_phase
        if self.in_reg is not None:
            next_base = (self.base_phase + self.block_step) & 0xFFFFFF

        # Commit
        self.out_line.append(new_out)
        self.out_reg = self.out_line.popleft()
        self.error_line.append(new_error)
        popped = self.error_line.popleft()
        self.error_reg = popped[1] if popped is not None else None
        self.tree_line.append(new_block)
        self.tree_reg = self.tree_line.popleft()
        self.term_valid, self.proportional, self.integral = next_term_valid, next_proportional, next_integral
        self.update, self.frequency, self.doppler = next_update, next_frequency, next_doppler
        self.doppler_rate = next_rate
        self.average, self.average_updated = next_average, next_updated
        self.lock_count, self.freq_locked = next_count, next_locked
        self.window_count, (self.sum_re, self.sum_im) = next_window_count, next_sums
        self.window_done, self.window_vector = next_window_done, next_window_vector
        self.coarse_freq = next_coarse
        self.angle_stage, self.fold_stage = self.fold_stage, new_fold
        self.search, self.capture_count, self.run_count = next_search, next_capture, next_run
        self.fft_done = fft_load
        self.warm_pipe, self.warm_doppler, self.warm_average = next_pipe, next_warm_doppler, next_warm_average
        self.rate_difference, self.rate_average = next_difference, next_rate_average
        self.snap, self.saved = next_snap, next_saved
        self.block_step, self.lane_offset, self.base_phase = next_step, next_offset, next_base
        self.in_reg = (tag, np.array(data, dtype=np.int64), np.array(flags, dtype=np.int64)) if valid else None
        sample_valid, sample_data, sample_flags = samples
        self.sample_reg = None
        if sample_valid:
            self.sample_reg = (np.array(sample_data, dtype=np.int64).reshape(POLS, self.lanes, 2, 2),
                               (np.array(sample_flags, dtype=np.int64) & 0x3) != 0)
