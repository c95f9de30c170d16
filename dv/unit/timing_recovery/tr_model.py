"""Bit-exact, cycle-exact model of timing recovery and its elastic buffer."""

import numpy as np

POS_FRAC = 20
ONE = 1 << POS_FRAC
STEP_LIMIT = 1 << (POS_FRAC - 7)
MU_W = 8
HISTORY = 4
TERM_SHIFT = 8
INTEG_GUARD = 8
INTEG_LIMIT = STEP_LIMIT << INTEG_GUARD
ERROR_SCALE = 8
LOCK_WINDOW = 32
LOCK_SYMBOLS = 256
LOCK_SHIFT = 4
SAMPLE_MIN = -512
SAMPLE_MAX = 511
TAG_MOD = 256

# Buffer entry is 9 cycles after the input, the output register one more
BUFFER_LAT = 9
# A rate change drops the interpolated blocks of inputs up to and including its own cycle
FLUSH_CYCLES = BUFFER_LAT + 1


def tree_stages(lanes):
    terms = 4 * (lanes - 1)
    levels = int(np.ceil(np.log2(terms)))
    return (levels + 1) // 2


def prop_base(nominal):
    return 2 * (nominal.bit_length() - 1) + 5


def target_shift(agc_target):
    """k = round(log2(target^2 / 64^2)): the largest k with 4^(k + 12) <= 2 * target^4, target 0 as 1."""
    target = max(int(agc_target), 1)
    return ((2 * target ** 4).bit_length() - 1 - 24) >> 1


def prop_shift(nominal, gain, rate, agc_target=64):
    return min(max(prop_base(nominal) - gain - rate + target_shift(agc_target), 0), 31)


def integ_shift(nominal, gain, rate, agc_target=64):
    return min(max(prop_base(nominal) + 5 - 2 * gain - 2 * rate + target_shift(agc_target), 0), 31)


def rate_code(rate):
    return min(rate, 2)


class Block:
    """Symbols of one valid input block: samples (2 pols, n, 2 sps, 2 iq), sat and low-power flags (2, n)."""

    def __init__(self, data, sat, low_power, error, spread):
        self.data = data
        self.sat = sat
        self.low_power = low_power
        self.error = error
        self.spread = spread


class TimingRecoveryModel:
    def __init__(self, adc_par):
        self.par = adc_par
        self.rate_held = 0
        self.flush_count = 0
        self.nominal = adc_par // 2
        self.lanes = self.nominal + 1
        self.ted_lat = BUFFER_LAT + 3 + tree_stages(self.lanes)
        self.loop_lat = self.ted_lat + 4
        self.reset()

    # State after rst_n
    def reset(self):
        self.pos = 0
        self.step_nco = 0
        self.step = 0
        self.integ = 0
        self.snapshot_integ = 0
        self.saved_integ = 0
        self.hist_data = np.zeros((4, HISTORY), dtype=np.int64)
        self.hist_sat = np.zeros((4, HISTORY), dtype=bool)
        self.hist_low = np.zeros(HISTORY, dtype=bool)
        self.fill = 0
        self.carry = []
        self.tag = 0
        self.l1 = None
        self.l2 = None
        self.error_sum = 0
        self.spread_sum = 0
        self.lock_count = 0
        self.window_done = False
        self.lock_last_pass = False
        self.locked = False
        self.tracking = False
        self.arrivals = {}
        self.errors = {}
        self.out_valid = False
        self.out_tag = 0
        self.out_data = None
        self.out_sat = None
        self.out_low = None
        self.symbols_in = 0
        self.symbols_out = 0
        self.block_counts = []

    # Count and next position for one block
    def nco(self):
        for n in (self.nominal - 1, self.nominal, self.nominal + 1):
            candidate = self.pos + n * (2 * ONE + self.step_nco) - self.par * ONE
            if candidate >= 0:
                return n, candidate
        return self.nominal + 1, candidate

    def interpolate(self, data, sat, low_power, n):
        ext_data = np.concatenate([self.hist_data, data], axis=1)
        ext_sat = np.concatenate([self.hist_sat, sat], axis=1)
        ext_low = np.concatenate([self.hist_low, low_power])
        width = ext_data.shape[1]
        pad = 8
        ext_data = np.concatenate([np.zeros((4, 1), np.int64), ext_data, np.zeros((4, pad), np.int64)], axis=1)
        ext_sat = np.concatenate([np.zeros((4, 1), bool), ext_sat, np.zeros((4, pad), bool)], axis=1)
        ext_low = np.concatenate([np.zeros(1, bool), ext_low, np.zeros(pad, bool)])
        assert width == HISTORY + self.par

        lane = np.arange(self.lanes, dtype=np.int64)
        d = self.step_nco
        points = []
        for base in (self.pos, self.pos + (d >> 1) + ONE):
            r = base + lane * d
            offset = r >> POS_FRAC
            mu = (r >> (POS_FRAC - MU_W)) & ((1 << MU_W) - 1)
            first = 2 * lane + offset + 1
            taps = np.stack([ext_data[:, first + k] for k in range(4)])
            x0, x1, x2, x3 = taps
            c0 = x1
            c1 = x2 - x0
            c2 = 2 * x0 - 5 * x1 + 4 * x2 - x3
            c3 = -x0 + 3 * x1 - 3 * x2 + x3
            mu2 = (mu * mu) >> MU_W
            mu3 = (mu2 * mu) >> MU_W
            total = c3 * mu3 + c2 * mu2 + c1 * mu + (c0 << (MU_W + 1))
            y = np.clip((total + (1 << MU_W)) >> (MU_W + 1), SAMPLE_MIN, SAMPLE_MAX)
            main_sat = ext_sat[:, first + 1] | ext_sat[:, first + 2]
            main_low = ext_low[first + 1] | ext_low[first + 2]
            points.append((y, main_sat, main_low))

        (ya, sata, lowa), (yb, satb, lowb) = points
        sym = np.zeros((2, self.lanes, 2, 2), dtype=np.int64)
        for pol in range(2):
            for iq in range(2):
                sym[pol, :, 0, iq] = ya[2 * pol + iq]
                sym[pol, :, 1, iq] = yb[2 * pol + iq]
        sym_sat = np.stack([sata[0] | sata[1] | satb[0] | satb[1], sata[2] | sata[3] | satb[2] | satb[3]])
        low = lowa | lowb
        sym_low = np.stack([low, low])

        # Gardner error over lane pairs inside the block
        error = 0
        spread = 0
        for pol in range(2):
            keep = ~(sym_sat[pol, :n - 1] | sym_sat[pol, 1:n])
            for iq in range(2):
                a = sym[pol, :n, 0, iq]
                b = sym[pol, :n, 1, iq]
                term = (b[:-1] * (a[:-1] - a[1:]) + (1 << (TERM_SHIFT - 1))) >> TERM_SHIFT
                error += int(np.sum(term[keep]))
                spread += int(np.sum(np.abs(term[keep])))

        self.hist_data = ext_data[:, 1 + width - HISTORY:1 + width].copy()
        self.hist_sat = ext_sat[:, 1 + width - HISTORY:1 + width].copy()
        self.hist_low = ext_low[1 + width - HISTORY:1 + width].copy()
        return Block(sym[:, :n], sym_sat[:, :n], sym_low[:, :n], error, spread)

    def outputs(self):
        return self.out_valid, self.out_tag, self.out_data, self.out_sat, self.out_low, self.locked

    def cycle(self, t, rst_n, valid, data=None, sat=None, low_power=None, run=True, hold=False, cold=False,
              gain=6, rate=0, warm=False, snapshot=False, promote=False, agc_target=64):
        """Advance one clock edge at the end of cycle t. Call outputs() before for the values seen in cycle t."""
        if not rst_n:
            self.reset()
            self.rate_held = rate
            self.flush_count = 0
            return

        # Interpolated blocks of inputs up to a rate change are dropped ahead of buffer and detector
        if rate != self.rate_held:
            self.flush_count = FLUSH_CYCLES
        if self.flush_count:
            self.flush_count -= 1
            self.arrivals.pop(t, None)
            self.errors.pop(t - BUFFER_LAT + self.ted_lat, None)
        self.rate_held = rate

        # Elastic buffer and output register
        block = self.arrivals.pop(t, None)
        self.out_valid = False
        if block is not None:
            new = [(block.data[:, i], block.sat[:, i], block.low_power[:, i]) for i in range(block.data.shape[1])]
            joined = self.carry + new
            if len(joined) >= self.lanes:
                emit = joined[:self.lanes]
                self.carry = joined[self.lanes:]
                self.out_valid = True
                self.out_tag = self.tag
                self.tag = (self.tag + 1) % TAG_MOD
                self.out_data = np.stack([s[0] for s in emit], axis=1)
                self.out_sat = np.stack([s[1] for s in emit], axis=1)
                self.out_low = np.stack([s[2] for s in emit], axis=1)
                self.symbols_out += self.lanes
            else:
                self.carry = joined
            self.fill = len(self.carry)

        # Loop filter, last stage first. The gains follow the tracking flag of this cycle.
        run_now = run and not hold and not cold and not warm
        tracking_now = self.tracking
        self.tracking = not cold and not warm and (self.tracking or self.locked)
        step_next = self.step
        if cold:
            step_next = 0
        elif warm:
            step_next = self.saved_integ >> INTEG_GUARD
        elif self.l2 is not None:
            value = (self.integ >> INTEG_GUARD) + self.l2
            step_next = max(-STEP_LIMIT, min(STEP_LIMIT, value))
        l2_next = None
        integ_next = self.integ
        if cold:
            integ_next = 0
        elif warm:
            integ_next = self.saved_integ
        elif self.l1 is not None:
            prop, inc = self.l1
            integ_next = max(-INTEG_LIMIT, min(INTEG_LIMIT, self.integ + inc))
            l2_next = prop
        l1_next = None
        measure = self.errors.pop(t, None)
        if cold or warm:
            self.error_sum = 0
            self.spread_sum = 0
            self.lock_count = 0
            self.window_done = False
            self.lock_last_pass = False
            self.locked = False
        else:
            if self.window_done:
                scaled_sum = self.error_sum << LOCK_SHIFT
                passed = self.spread_sum - scaled_sum >= 0 and self.spread_sum + scaled_sum >= 0
                if passed and self.lock_last_pass:
                    self.locked = True
                elif not passed and not self.lock_last_pass:
                    self.locked = False
                self.lock_last_pass = passed
            error_base = 0 if self.window_done else self.error_sum
            spread_base = 0 if self.window_done else self.spread_sum
            if measure is not None and run_now:
                error, spread = measure
                r = rate_code(rate)
                gear = 0 if tracking_now else r
                scaled = error << ERROR_SCALE
                l1_next = (scaled >> prop_shift(self.nominal, gain, gear, agc_target),
                           scaled >> integ_shift(self.nominal, gain, 0, agc_target))
                self.error_sum = error_base + error
                self.spread_sum = spread_base + spread
                last = max(LOCK_WINDOW >> r, LOCK_SYMBOLS // self.nominal) - 1
                self.window_done = self.lock_count == last
                self.lock_count = 0 if self.lock_count == last else (self.lock_count + 1) % LOCK_WINDOW
            else:
                self.error_sum = error_base
                self.spread_sum = spread_base
                self.window_done = False

        # NCO and interpolation
        step_nco_next = self.step
        if valid:
            n, pos_next = self.nco()
            blk = self.interpolate(np.asarray(data, np.int64), np.asarray(sat, bool), np.asarray(low_power, bool), n)
            self.arrivals[t + BUFFER_LAT] = blk
            self.errors[t + self.ted_lat] = (blk.error, blk.spread)
            self.pos = pos_next
            self.symbols_in += n
            self.block_counts.append(n)

        # Saved integrator: promote takes the snapshot held before this edge
        if promote:
            self.saved_integ = self.snapshot_integ
        if snapshot:
            self.snapshot_integ = self.integ

        self.step_nco = step_nco_next
        self.step = step_next
        self.integ = integ_next
        self.l1 = l1_next
        self.l2 = l2_next
