"""Bit-exact cycle model of the polarization demultiplexer, written from its specification section."""

import numpy as np

TAPS = 9
CENTER = 4
LOOK_AHEAD = 2
REACH_BACK = 3
HISTORY = 4
OLDER = REACH_BACK - LOOK_AHEAD + 1
PD_LAT = 10
CPE_LAG = 8
TAG_MOD = 256
BUF_WORDS = 64

SYM_MAX = 511
COEF_SHORT_MAX = 2047
COEF_LONG_MAX = (1 << 17) - 1
LONG_TO_SHORT = 6
ROUND_SHIFT_OUT = 9
CMA_RADIUS2 = 1 << 16
CMA_ERR_SHIFT = 17
CONV_PERIODS = 16
CONV_LEVEL_SHIFT = 15
PERIOD = 8

ISSUE_TO_RAM = 4
GRAD_LAT = 11
STAT_LAT = 7
KCORR_LAT = 11

FLAG_SAT = 1
FLAG_LOW_POWER = 2
FLAG_BURST = 1 << 8
FLAG_SKIP = FLAG_SAT | FLAG_BURST

# Center-tap start matrices, X row then Y row, in long-tap units (1.0 = 2^15)
ONE = 1 << 15


# X row of each start matrix (xx, xy) as (re, im); the Y row is (-conj(xy), conj(xx))
SEED_X = [((ONE, 0), (0, 0)),
          ((18919, 0), (26755, 0)),
          ((18919, 0), (-13377, 23171)),
          ((18919, 0), (-13377, -23171)),
          ((29797, 0), (-8649, 10538)),
          ((21148, 0), (23226, 9330)),
          ((8680, 0), (-31552, -1705)),
          ((27148, 0), (1487, -18290)),
          ((14104, 0), (-3473, -29373)),
          ((24300, 0), (-19549, 10055)),
          ((18500, 0), (19424, 18819)),
          ((31871, 0), (5166, -5592)),
          ((31050, 0), (-9909, 3386)),
          ((13150, 0), (-21750, -20682)),
          ((26244, 0), (16101, -11215)),
          ((17938, 0), (9541, 25709))]

# Update shift and gain target
STEP_MAX = 15
AGC_TARGET_DEFAULT = 64

# DP-BPSK square-law term and gate
MOD_BPSK = 1
BPSK_GATE_DEFAULT = 64
BPSK_DELAY = 2
BPSK_STAT_LAT = 9
BPSK_SAMPLE_LAT = 1
BPSK_MH_LAT = 10
BPSK_GATE_LAT = 5
BPSK_SCALE_SHIFT = 8
BPSK_ERR_SHIFT = 10
BPSK_M_MAX = 511
BPSK_GAIN_MAX = 5
BPSK_LEAK_SHIFT = 3
BPSK_H_MAX = (1 << 12) - 1

# Detector windows
WINDOW_PERIODS = 16
JUDGE_LAT = 7
DET_DELAY = 8
PILOT_MIN_EVENTS = 8


def _seed_table():
    table = []
    for (xx, xy) in SEED_X:
        xx = complex(*xx)
        xy = complex(*xy)
        table.append([[xx, xy], [complex(-xy.real, xy.imag), complex(xx.real, -xx.imag)]])
    return table


SEEDS = _seed_table()


def sat(value, limit):
    return np.clip(value, -limit - 1, limit)


def round_shift(value, shift):
    """Round half up and shift right (floor), elementwise on int64 arrays or ints."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def gain_shift(agc_target):
    """round(log2(target^2 / 64^2)) in integers: the largest k with 4^(k + 12) <= 2 * target^4.

    A tie would need target^4 to be an odd power of two, which no integer target is. Target 0 counts as 1.
    """
    target = max(int(agc_target), 1)
    return ((2 * target ** 4).bit_length() - 1 - 24) >> 1


def update_shift(step, agc_target):
    """CMA or DD update shift: the step plus the gain target's k, clamped to 0..15."""
    return min(max(int(step) + gain_shift(agc_target), 0), STEP_MAX)


def dd_shift(dd_step, agc_target):
    return update_shift(dd_step, agc_target)


def cma_shift(cma_step, agc_target):
    return update_shift(cma_step, agc_target)


def rate_factor(rate):
    return {0: 1, 1: 2, 2: 4}.get(int(rate), 1)


def lane_of(lanes, grad_lanes, factor, slot):
    return (slot * lanes) // (factor * grad_lanes)


def default_grad_lanes(lanes):
    return 8 if lanes >= 33 else 2


def buffer_address(tag, factor, group):
    return (tag * factor + group) % BUF_WORDS


def long_to_short(long_taps):
    return sat(round_shift(long_taps, LONG_TO_SHORT), COEF_SHORT_MAX)


def seed_taps(index):
    taps = np.zeros((2, 2, TAPS, 2), dtype=np.int64)
    for p in range(2):
        for q in range(2):
            value = SEEDS[index][p][q]
            taps[p, q, CENTER, 0] = int(value.real)
            taps[p, q, CENTER, 1] = int(value.imag)
    return taps


def cmul(a_re, a_im, b_re, b_im):
    return a_re * b_re - a_im * b_im, a_re * b_im + a_im * b_re


class PolDemuxModel:
    """One call of step() is one clock cycle: it returns what the outputs show in that cycle."""

    def __init__(self, lanes, grad_lanes=None):
        self.lanes = lanes
        self.grad_lanes = grad_lanes or default_grad_lanes(lanes)
        assert 4 * self.grad_lanes <= lanes
        self.cycle = 0
        self.reset()

    # State ------------------------------------------------------------------------------------------

    def reset(self):
        lanes = self.lanes
        self.long = seed_taps(0)
        self.long_prev = self.long.copy()
        self.short = long_to_short(self.long)
        self.history_z = np.zeros((2, HISTORY * 2, 2), dtype=np.int64)
        self.history_flags = np.zeros((2, HISTORY), dtype=np.int64)
        self.older_sat = np.zeros((2, OLDER), dtype=bool)
        self.block_z = np.zeros((2, lanes * 2, 2), dtype=np.int64)
        self.block_flags = np.zeros((2, lanes), dtype=np.int64)
        self.block_tag = 0
        self.write_group = None
        self.events = {}
        self.out_reg = None
        self.out_group = None
        self.ram_window = {}
        self.ram_y = {}
        self.pend = None
        self.comp = None
        self.dd_group = None
        self.phase = 0
        self.kill_before = self.cycle + 1
        self.clear_accumulators()
        self.dump = None
        self.delta = None
        self.conv_count = 0
        self.converged_status = False
        self.stat_dump = None
        self.kcorr = np.zeros((2, 2, 2), dtype=np.int64)
        self.xcorr = np.zeros(2, dtype=np.int64)
        self.power = np.zeros(2, dtype=np.int64)
        self.epow = 0
        self.snapshot = seed_taps(0)
        self.saved = seed_taps(0)
        self.detector = Detector()
        self.long_history = {}
        self.bpsk = False
        self.bpsk_m = (0, 0)
        self.bpsk_h = 0
        self.bpsk_avg = np.zeros(2, dtype=np.int64)
        self.bpsk_avg_q = 0
        self.gate_count = 0

    def clear_accumulators(self):
        self.acc = np.zeros((2, 2, TAPS, 2), dtype=np.int64)
        self.acc_k = np.zeros((2, 2, 2), dtype=np.int64)
        self.acc_e = 0
        self.acc_x = np.zeros(2, dtype=np.int64)
        self.acc_p = np.zeros(2, dtype=np.int64)
        self.acc_disp = 0
        self.acc_count = 0
        self.acc_bm = np.zeros((2, 2), dtype=np.int64)
        self.acc_bq = np.zeros(2, dtype=np.int64)

    def schedule(self, cycle, kind, payload):
        self.events.setdefault(cycle, []).append((kind, payload))

    # Datapath pieces --------------------------------------------------------------------------------

    def extended(self):
        z = np.concatenate([self.history_z, self.block_z], axis=1)
        flags = np.concatenate([self.history_flags, self.block_flags], axis=1)
        return z, flags

    def window(self, z, lane):
        return z[:, 2 * lane:2 * lane + TAPS, :]

    def filter_block(self, short):
        z, flags = self.extended()
        lanes = self.lanes
        idx = 2 * np.arange(lanes)[:, None] + np.arange(TAPS)[None, :]
        win = z[:, idx, :]
        y = np.zeros((2, lanes, 2), dtype=np.int64)
        for p in range(2):
            acc_re = np.zeros(lanes, dtype=np.int64)
            acc_im = np.zeros(lanes, dtype=np.int64)
            for q in range(2):
                w_re = short[p, q, :, 0][None, :]
                w_im = short[p, q, :, 1][None, :]
                re, im = cmul(w_re, w_im, win[q, :, :, 0], win[q, :, :, 1])
                acc_re += re.sum(axis=1)
                acc_im += im.sum(axis=1)
            y[p, :, 0] = sat(round_shift(acc_re, ROUND_SHIFT_OUT), SYM_MAX)
            y[p, :, 1] = sat(round_shift(acc_im, ROUND_SHIFT_OUT), SYM_MAX)
        merged = np.array([self.lane_flags(flags, lane) for lane in range(lanes)], dtype=np.int64)
        out_flags = np.stack([merged, merged])
        return y, out_flags

    def lane_flags(self, flags, lane):
        """Flags of output lane: sat and low_power from the main taps of both polarizations, and
        burst for a burst symbol in reach.

        A burst symbol is saturated on one polarization while the other is saturated on it or on a
        neighbour. The newest symbol of the block counts its missing later neighbour as saturated.
        The reach is symbols n - 3 to n + 2.
        """
        main = flags[:, lane + 1] | flags[:, lane + 2]
        merged = int((main[0] | main[1]) & (FLAG_SAT | FLAG_LOW_POWER))
        # two older symbols, then the history and the block; the oldest is only a neighbour
        sat = np.concatenate([self.older_sat, (flags & FLAG_SAT) != 0], axis=1)
        earlier = np.concatenate([np.zeros((2, 1), dtype=bool), sat[:, :-1]], axis=1)
        later = np.concatenate([sat[:, 1:], np.ones((2, 1), dtype=bool)], axis=1)
        near = earlier | sat | later
        burst = (sat[0] & near[1]) | (sat[1] & near[0])
        first = lane + OLDER + LOOK_AHEAD - REACH_BACK
        if burst[first:first + REACH_BACK + LOOK_AHEAD + 1].any():
            merged |= FLAG_BURST
        return merged

    def write_word(self, group, factor):
        z, flags = self.extended()
        slots = range(group * self.grad_lanes, (group + 1) * self.grad_lanes)
        lanes = [lane_of(self.lanes, self.grad_lanes, factor, m) for m in slots]
        windows = np.stack([self.window(z, lane) for lane in lanes])
        sats = [int((self.lane_flags(flags, lane) & FLAG_SKIP) != 0) for lane in lanes]
        address = buffer_address(self.block_tag, factor, group)
        self.ram_window[address] = dict(tag=self.block_tag, factor=factor, group=group,
                                        windows=windows, sat=np.array(sats, dtype=np.int64))

    def cma_error(self, y):
        power = y[..., 0] * y[..., 0] + y[..., 1] * y[..., 1]
        dev = CMA_RADIUS2 - power
        err = sat(round_shift(y * dev[..., None], CMA_ERR_SHIFT), SYM_MAX)
        return err, power, dev

    # One cycle --------------------------------------------------------------------------------------

    def step(self, inp):
        x = self.cycle
        shown = self.visible()
        self.long_history[x] = self.long
        self.long_history.pop(x - 2 * DET_DELAY, None)

        # cma_converged is registered: this cycle's count, gate and restart show in the next cycle
        converged = self.conv_count >= CONV_PERIODS
        if int(inp.get('modulation', 0)) == MOD_BPSK and self.gate_count < CONV_PERIODS:
            converged = False
        if inp['cold_start'] or inp['eq_reseed'] or inp.get('warm_start', 0):
            converged = False
        self.converged_status = converged
        if not inp['rst_n']:
            self.reset()
            self.cycle += 1
            return shown
        factor = rate_factor(inp['rate'])
        self.bpsk = int(inp.get('modulation', 0)) == MOD_BPSK
        seeding = inp['cold_start'] or inp['eq_reseed']
        warm = bool(inp.get('warm_start', 0)) and not seeding
        restart = seeding or warm

        # Detectors see the registered period sums and center taps of this cycle
        self.detector.step(x, inp, restart, self.phase == PERIOD - 1,
                           dict(power=self.power.copy(), xcorr=self.xcorr.copy(), kcorr=self.kcorr.copy(),
                                epow=self.epow),
                           det_small(self.long_history.get(x - DET_DELAY, seed_taps(0))))

        # Events that land in this cycle
        terms = []
        stat_terms = []
        k_terms = []
        reads = []
        bpsk_terms = []
        samples = []
        gate_verdicts = []
        for kind, payload in self.events.pop(x, []):
            if kind == 'out':
                self.out_reg = payload
                self.out_group = 0
            elif kind == 'read':
                reads.append(payload)
            elif kind == 'grad':
                terms.append(payload)
            elif kind == 'stat':
                stat_terms.append(payload)
            elif kind == 'kcorr':
                k_terms.append(payload)
            elif kind == 'bstat':
                bpsk_terms.append(payload)
            elif kind == 'mh':
                if payload['dump'] >= self.kill_before:
                    self.bpsk_m, self.bpsk_h = payload['m'], payload['h']
            elif kind == 'bsample':
                samples.append(payload)
            elif kind == 'bgate':
                if payload['dump'] >= self.kill_before:
                    self.schedule(x + BPSK_GATE_LAT - BPSK_SAMPLE_LAT, 'gate',
                                  dict(dump=payload['dump'], pass_=self.gate_verdict(payload, inp)))
            elif kind == 'gate':
                if payload['dump'] >= self.kill_before:
                    gate_verdicts.append(payload['pass_'])

        # BPSK slots take m and h as shown one cycle after their issue
        for slot in samples:
            self.bpsk_error(slot)

        # A late CMA read that meets a DD read is dropped
        if any(not slot.get('late') for slot in reads):
            reads = [slot for slot in reads if not slot.get('late')]

        # Buffer reads see the words written before this cycle
        for slot in reads:
            word = self.ram_window.get(slot['address'])
            yword = self.ram_y.get(slot['address'])
            slot['word'] = word
            slot['yword'] = yword
            self.pair(slot, x)

        # Output-side issue: one group per cycle from the output register
        if self.out_reg is not None and self.out_group is not None and self.out_group < factor:
            self.issue_output(self.out_reg, self.out_group, factor, x, inp['eq_dd'])
            self.out_group += 1
        else:
            self.out_group = None

        # Decision-directed issue
        if self.comp is not None and self.dd_group is not None and self.dd_group < factor:
            self.issue_dd(self.dd_group, factor, x, inp['eq_dd'])
            self.dd_group += 1
        else:
            self.dd_group = None

        # Buffer write of the window register
        if self.write_group is not None and self.write_group < factor:
            self.write_word(self.write_group, factor)
            self.write_group += 1
        else:
            self.write_group = None

        # Accumulators and period
        for term in terms:
            if term['issue'] >= self.kill_before:
                self.acc += term['value']
        for term in k_terms:
            if term['issue'] >= self.kill_before:
                self.acc_k += term['value']
                self.acc_e += term['epow']
        for term in stat_terms:
            if term['issue'] >= self.kill_before:
                self.acc_x += term['xcorr']
                self.acc_p += term['power']
                self.acc_disp += term['disp']
                self.acc_count += term['count']
        for term in bpsk_terms:
            if term['issue'] >= self.kill_before:
                self.acc_bm += term['m']
                self.acc_bq += term['q']

        # Update stages (registered values from the previous cycles)
        long_next = self.long.copy()
        if self.delta is not None and self.delta['apply'] and not inp['hold']:
            long_next = self.apply_delta(self.delta)
        delta_next = None
        if self.dump is not None:
            sh = self.dump['shift']
            delta_next = dict(value=round_shift(self.dump['acc'], sh), apply=self.dump['apply'],
                              dd=self.dump['dd'])
        conv_next = self.conv_count
        gate_next = self.gate_count
        for verdict in gate_verdicts:
            gate_next = min(self.gate_count + 1, CONV_PERIODS) if verdict else 0
        if self.stat_dump is not None:
            ok = self.stat_dump['count'] > 0 and \
                self.stat_dump['disp'] < (self.stat_dump['count'] << CONV_LEVEL_SHIFT)
            conv_next = min(self.conv_count + 1, CONV_PERIODS) if ok else 0
        dump_next = None
        stat_dump_next = None
        if self.phase == PERIOD - 1:
            step = dd_shift(inp['dd_step'], inp['agc_target']) if inp['eq_dd'] else cma_shift(inp['cma_step'], inp['agc_target'])
            dump_next = dict(acc=self.acc.copy(), shift=int(step),
                             apply=bool(inp['eq_run'] and not inp['hold']), dd=bool(inp['eq_dd']))
            stat_dump_next = dict(disp=self.acc_disp, count=self.acc_count)
            self.kcorr = self.acc_k.copy()
            self.xcorr = self.acc_x.copy()
            self.power = self.acc_p.copy()
            self.epow = self.acc_e
            self.bpsk_period(x)
            self.clear_accumulators()

        # Decision-directed error arrival
        if inp['dd_valid']:
            self.receive_errors(inp, factor)

        # Input block
        if inp['in_valid']:
            self.capture(inp)
            y, flags = self.filter_block(long_to_short(self.long_prev))
            self.schedule(x + PD_LAT, 'out', dict(tag=self.block_tag, y=y, flags=flags))
            self.write_group = 0

        # Snapshot and saved copy
        saved_shown = self.saved
        snapshot_next = self.long.copy() if inp.get('snapshot', 0) else self.snapshot
        if inp.get('promote', 0):
            self.saved = self.snapshot
        self.snapshot = snapshot_next

        # Register transfers
        self.long_prev = self.long
        self.long = long_next
        self.delta = delta_next
        self.dump = dump_next
        self.stat_dump = stat_dump_next
        self.conv_count = conv_next
        self.gate_count = gate_next
        self.phase = (self.phase + 1) % PERIOD
        if restart:
            self.long = seed_taps(int(inp['eq_seed'])) if seeding else saved_shown.copy()
            self.delta = None
            self.dump = None
            self.stat_dump = None
            self.conv_count = 0
            self.gate_count = 0
            self.bpsk_m = (0, 0)
            self.bpsk_h = 0
            self.bpsk_avg = np.zeros(2, dtype=np.int64)
            self.bpsk_avg_q = 0
            self.phase = 0
            self.kill_before = x + 1
            self.clear_accumulators()
        self.cycle += 1
        return shown

    def capture(self, inp):
        self.history_z = self.block_z[:, -2 * HISTORY:, :].copy()
        self.older_sat = (self.block_flags[:, -HISTORY - OLDER:-HISTORY] & FLAG_SAT) != 0
        self.history_flags = self.block_flags[:, -HISTORY:].copy()
        z = np.asarray(inp['in_z'], dtype=np.int64)
        self.block_z = z.reshape(2, self.lanes * 2, 2).copy()
        self.block_flags = np.asarray(inp['in_flags'], dtype=np.int64).copy()
        self.block_tag = int(inp['in_tag'])

    def apply_delta(self, delta):
        value = sat(self.long + delta['value'], COEF_LONG_MAX)
        if not delta['dd']:
            value[1, 0] = sat(-value[0, 1, ::-1] * np.array([1, -1]), COEF_LONG_MAX)
            value[1, 1] = sat(value[0, 0, ::-1] * np.array([1, -1]), COEF_LONG_MAX)
        return value

    def issue_output(self, out, group, factor, x, eq_dd):
        g = self.grad_lanes
        lanes = [lane_of(self.lanes, g, factor, m) for m in range(group * g, (group + 1) * g)]
        y = out['y'][:, lanes, :].transpose(1, 0, 2)
        sats = np.array([(out['flags'][0, lane] & FLAG_SKIP) != 0 for lane in lanes])
        address = buffer_address(out['tag'], factor, group)
        self.ram_y[address] = y.copy()
        err, power, dev = self.cma_error(y)
        keep = (~sats)[:, None]
        xc_re, xc_im = cmul(y[:, 0, 0], y[:, 0, 1], y[:, 1, 0], -y[:, 1, 1])
        stat = dict(issue=x,
                    xcorr=np.array([(xc_re * keep[:, 0]).sum(), (xc_im * keep[:, 0]).sum()]),
                    power=(power * keep).sum(axis=0),
                    disp=int((np.abs(dev[:, 0]) * keep[:, 0]).sum()),
                    count=int(keep.sum()))
        self.schedule(x + STAT_LAT, 'stat', stat)
        following = [lane + 1 for lane in lanes]
        y_next = out['y'][:, following, :].transpose(1, 0, 2)
        sats_next = np.array([(out['flags'][0, lane] & FLAG_SKIP) != 0 for lane in following])
        use = ~(sats | sats_next)
        t_scaled, v, q, power = square_law(y, y_next)
        self.schedule(x + BPSK_STAT_LAT, 'bstat',
                      dict(issue=x, m=(v * use[:, None, None]).sum(axis=0), q=(q * use[:, None]).sum(axis=0)))
        if not eq_dd and self.bpsk:
            slot = dict(issue=x, address=address, err=err, mask=np.ones((g, 2), dtype=bool), dd=False,
                        late=True, y=y, y_next=y_next, t=t_scaled, power=power, use=use)
            self.schedule(x + BPSK_SAMPLE_LAT, 'bsample', slot)
            self.schedule(x + ISSUE_TO_RAM + BPSK_DELAY, 'read', slot)
        elif not eq_dd:
            self.schedule(x + ISSUE_TO_RAM, 'read',
                          dict(issue=x, address=address, err=err, mask=np.ones((g, 2), dtype=bool),
                               dd=False))

    def issue_dd(self, group, factor, x, eq_dd):
        g = self.grad_lanes
        comp = self.comp
        slots = slice(group * g, (group + 1) * g)
        address = buffer_address(comp['tag'], factor, group)
        if eq_dd:
            self.schedule(x + ISSUE_TO_RAM, 'read',
                          dict(issue=x, address=address, err=comp['err'][slots].copy(),
                               mask=comp['mask'][slots].copy(), dd=True,
                               src_tag=comp['src_tag'][slots].copy(),
                               src_lane=comp['src_lane'][slots].copy()))

    def pair(self, slot, x):
        """Buffer data arrive: form gradient and correlator terms."""
        word = slot['word']
        g = self.grad_lanes
        if word is None:
            windows = np.zeros((g, 2, TAPS, 2), dtype=np.int64)
            sats = np.zeros(g, dtype=np.int64)
        else:
            windows = word['windows']
            sats = word['sat']
        mask = slot['mask'] & (sats[:, None] == 0)
        err = slot['err'] * mask[:, :, None]
        # e_p * conj(z_q) for every tap
        value = np.zeros((2, 2, TAPS, 2), dtype=np.int64)
        for p in range(2):
            for q in range(2):
                re, im = cmul(err[:, p, 0][:, None], err[:, p, 1][:, None],
                              windows[:, q, :, 0], -windows[:, q, :, 1])
                value[p, q, :, 0] = re.sum(axis=0)
                value[p, q, :, 1] = im.sum(axis=0)
        delay = BPSK_DELAY if slot.get('late') else 0
        self.schedule(slot['issue'] + GRAD_LAT + delay, 'grad', dict(issue=slot['issue'], value=value))
        if slot['dd']:
            y = slot['yword'] if slot['yword'] is not None else np.zeros((g, 2, 2), dtype=np.int64)
            d = y + slot['err']
            kval = np.zeros((2, 2, 2), dtype=np.int64)
            epow = int((err[:, :, 0] ** 2 + err[:, :, 1] ** 2).sum())
            for p in range(2):
                for q in range(2):
                    use = mask[:, p] & mask[:, q]
                    re, im = cmul(y[:, p, 0], y[:, p, 1], d[:, q, 0], -d[:, q, 1])
                    kval[p, q, 0] = (re * use).sum()
                    kval[p, q, 1] = (im * use).sum()
            self.schedule(slot['issue'] + KCORR_LAT, 'kcorr', dict(issue=slot['issue'], value=kval, epow=epow))

    def bpsk_error(self, slot):
        """X error of a BPSK CMA slot: the CMA error plus the square-law term."""
        mr, mi = self.bpsk_m
        yk = slot['y'][:, 0, :]
        yn = slot['y_next'][:, 0, :]
        s_re = round_shift(mr * yn[:, 0] + mi * yn[:, 1], BPSK_SCALE_SHIFT)
        s_im = round_shift(mr * yn[:, 1] - mi * yn[:, 0], BPSK_SCALE_SHIFT)
        t_re = slot['t'][:, 0, 0]
        t_im = slot['t'][:, 0, 1]
        p_re = s_re * t_re - s_im * t_im
        p_im = s_re * t_im + s_im * t_re
        power = slot['power'][:, 0]
        r_re = round_shift(self.bpsk_h * yk[:, 0], BPSK_SCALE_SHIFT) * power
        r_im = round_shift(self.bpsk_h * yk[:, 1], BPSK_SCALE_SHIFT) * power
        e_re = (p_re - r_re + (1 << (BPSK_ERR_SHIFT - 1))) >> BPSK_ERR_SHIFT
        e_im = (p_im - r_im + (1 << (BPSK_ERR_SHIFT - 1))) >> BPSK_ERR_SHIFT
        err = slot['err'].copy()
        use = slot['use']
        err[:, 0, 0] = sat(err[:, 0, 0] + e_re * use, SYM_MAX)
        err[:, 0, 1] = sat(err[:, 0, 1] + e_im * use, SYM_MAX)
        slot['err'] = err

    def bpsk_period(self, x):
        """Period sums of the square-law statistic: m and h for the error, and the gate verdict."""
        sums = dict(dump=x, m=self.acc_bm.copy(), q=self.acc_bq.copy())
        self.bpsk_avg = self.bpsk_avg + ((sums['m'][0] - self.bpsk_avg) >> BPSK_LEAK_SHIFT)
        self.bpsk_avg_q = self.bpsk_avg_q + ((int(sums['q'][0]) - self.bpsk_avg_q) >> BPSK_LEAK_SHIFT)
        shift = BPSK_SCALE_SHIFT + (PERIOD * self.grad_lanes).bit_length() - 1
        m = tuple(int(v) for v in sat(round_shift(self.bpsk_avg, shift), BPSK_M_MAX))
        q = int(round_shift(self.bpsk_avg_q, shift))
        h = radius_coefficient(int(round_shift(m[0] * m[0] + m[1] * m[1], BPSK_SCALE_SHIFT)), q)
        top = max(abs(m[0]), abs(m[1])).bit_length() - 1
        gain = min(max(BPSK_SCALE_SHIFT - top, 0), BPSK_GAIN_MAX) if top >= 0 else BPSK_GAIN_MAX
        self.schedule(x + BPSK_MH_LAT, 'mh', dict(dump=x, m=(m[0] << gain, m[1] << gain),
                                                  h=min(h << gain, BPSK_H_MAX)))
        self.schedule(x + BPSK_SAMPLE_LAT, 'bgate', sums)

    @staticmethod
    def gate_verdict(sums, inp):
        gate = int(inp.get('bpsk_gate', BPSK_GATE_DEFAULT))
        ok = True
        for p in range(2):
            q = int(sums['q'][p])
            ok = ok and q > 0 and 256 * magnitude(sums['m'][p][0], sums['m'][p][1]) >= gate * q
        return ok

    def receive_errors(self, inp, factor):
        g = self.grad_lanes
        lanes = self.lanes
        tag = int(inp['dd_tag'])
        err = np.asarray(inp['dd_err'], dtype=np.int64)
        valid = np.asarray(inp['dd_err_valid'], dtype=bool)
        slots = 4 * g
        if self.pend is not None and (self.pend['tag'] + 1) % TAG_MOD == tag:
            comp = dict(tag=self.pend['tag'], err=self.pend['err'].copy(), mask=self.pend['mask'].copy(),
                        src_tag=self.pend['src_tag'].copy(), src_lane=self.pend['src_lane'].copy())
            for m in range(factor * g):
                lane = lane_of(lanes, g, factor, m)
                if lane >= lanes - CPE_LAG:
                    j = lane - (lanes - CPE_LAG)
                    comp['err'][m] = err[:, j, :]
                    comp['mask'][m] = valid[:, j]
                    comp['src_tag'][m] = tag
                    comp['src_lane'][m] = j
            self.comp = comp
            self.dd_group = 0
        pend = dict(tag=tag, err=np.zeros((slots, 2, 2), dtype=np.int64),
                    mask=np.zeros((slots, 2), dtype=bool),
                    src_tag=np.zeros(slots, dtype=np.int64), src_lane=np.zeros(slots, dtype=np.int64))
        for m in range(factor * g):
            lane = lane_of(lanes, g, factor, m)
            if lane < lanes - CPE_LAG:
                j = lane + CPE_LAG
                pend['err'][m] = err[:, j, :]
                pend['mask'][m] = valid[:, j]
                pend['src_tag'][m] = tag
                pend['src_lane'][m] = j
        self.pend = pend

    def visible(self):
        out = self.events.get(self.cycle, [])
        shown = dict(out_valid=False, cma_converged=self.converged_status,
                     long=self.long.copy(), cycle=self.cycle, center=long_to_short(self.long_prev)[:, :, CENTER, :],
                     singular=self.detector.singular, false_lock=self.detector.false_lock)
        for kind, payload in out:
            if kind == 'out':
                shown.update(out_valid=True, out_tag=payload['tag'], out_y=payload['y'],
                             out_flags=payload['flags'])
        return shown


def square_law(y, y_next):
    """Scaled t = y_next conj(y), its square v and the squared scaled power q, per lane and output."""
    a, b = y[..., 0], y[..., 1]
    an, bn = y_next[..., 0], y_next[..., 1]
    t = np.stack([round_shift(an * a + bn * b, BPSK_SCALE_SHIFT),
                  round_shift(bn * a - an * b, BPSK_SCALE_SHIFT)], axis=-1)
    v = np.stack([t[..., 0] * t[..., 0] - t[..., 1] * t[..., 1], 2 * t[..., 0] * t[..., 1]], axis=-1)
    power = round_shift(a * a + b * b, BPSK_SCALE_SHIFT)
    return t, v, power * power, power


def reciprocal(index):
    """Table entry: 2^17 over the center of mantissa bin index (mantissas 256 to 511 in bins of 4)."""
    center = 258 + 4 * index
    return ((1 << 17) + center // 2) // center


def radius_coefficient(square, q):
    """|m|^2 / q in units of 1/256 through the reciprocal table: square is |m|^2 / 256."""
    if q == 0:
        return 0
    top = q.bit_length() - 1
    mantissa = (q << BPSK_SCALE_SHIFT) >> top
    value = (square * reciprocal((mantissa >> 2) & 63) + (1 << top)) >> (top + 1)
    return min(value, BPSK_H_MAX)


def magnitude(re, im):
    """Stand-in for the magnitude: the larger part plus half the smaller."""
    a, b = abs(int(re)), abs(int(im))
    return max(a, b) + (min(a, b) >> 1)


def det_small(long_taps):
    """Normalized center-tap determinant below 1/4: 8 mag(D) < S on the short center taps."""
    short = long_to_short(long_taps)[:, :, CENTER, :].astype(object)
    w = [[complex(int(short[p, q, 0]), int(short[p, q, 1])) for q in range(2)] for p in range(2)]
    det = w[0][0] * w[1][1] - w[0][1] * w[1][0]
    norm = int(sum(int(v) ** 2 for v in short.ravel()))
    return 8 * magnitude(det.real, det.imag) < norm


def window_verdict(total, bpsk=False):
    """Singularity and false-lock verdicts of one window from its sums."""
    k = total['kcorr']
    trace = int(k[0, 0, 0]) + int(k[1, 1, 0])
    off = (abs(int(k[0, 1, 0])) + abs(int(k[0, 1, 1])) + abs(int(k[1, 0, 0])) + abs(int(k[1, 0, 1]))
           + abs(int(k[0, 0, 1])) + abs(int(k[1, 1, 1])) + abs(int(k[0, 0, 0]) - int(k[1, 1, 0])))
    near = 4 * off < trace
    error_high = (2 if bpsk else 4) * int(total['epow']) > trace
    pilot_high = total['events'] >= PILOT_MIN_EVENTS and 4 * total['errors'] > total['events']
    power = int(total['power'][0]) + int(total['power'][1])
    xcorr_high = 4 * magnitude(total['xcorr'][0], total['xcorr'][1]) > power
    return bool(total['det_all'] or xcorr_high), bool(near and (error_high or pilot_high))


class Detector:
    """Window sums, verdict pipeline and flags of the singularity and false-lock detectors."""

    def __init__(self):
        self.singular = False
        self.false_lock = False
        self.wipe()

    def wipe(self):
        self.sample = False
        self.count = 0
        self.sums = self.empty()
        self.det_all = False
        self.events = 0
        self.errors = 0
        self.pending = []
        self.judge = None
        self.singular_run = False
        self.false_lock_run = False

    @staticmethod
    def empty():
        return dict(power=np.zeros(2, dtype=object), xcorr=np.zeros(2, dtype=object),
                    kcorr=np.zeros((2, 2, 2), dtype=object), epow=0)

    def step(self, x, inp, restart, period_end, period, small):
        hold = bool(inp['hold'])

        # The modulation of the cycle after the close picks the error test
        if self.judge is not None:
            when, total = self.judge
            self.pending.append((when, window_verdict(total, int(inp.get('modulation', 0)) == MOD_BPSK)))
            self.judge = None

        # Verdict of a window that closed JUDGE_LAT cycles ago
        verdict = None
        if self.pending and self.pending[0][0] == x:
            verdict = self.pending.pop(0)[1]
        if verdict is not None and not restart and not hold:
            singular, false_lock = verdict
            self.singular = self.singular or (self.singular_run and singular)
            self.false_lock = self.false_lock or (self.false_lock_run and false_lock)

        # Window sums and pilot counts
        close = self.sample and self.count == WINDOW_PERIODS - 1
        sums = self.sums
        det_next = self.det_all
        if self.sample:
            sums = dict(power=self.sums['power'] + period['power'], xcorr=self.sums['xcorr'] + period['xcorr'],
                        kcorr=self.sums['kcorr'] + period['kcorr'], epow=self.sums['epow'] + period['epow'])
            det_next = (self.det_all or self.count == 0) and small
        locked = bool(inp.get('frame_locked', 0))
        events = self.events + (sum(int(v) for v in inp.get('pilot_event', (0, 0))) if locked else 0)
        errors = self.errors + (sum(int(v) for v in inp.get('pilot_error', (0, 0))) if locked else 0)

        if restart or hold:
            if restart:
                self.singular = False
                self.false_lock = False
            self.wipe()
            return
        if verdict is not None:
            self.singular_run, self.false_lock_run = verdict
        if close:
            total = dict(sums, det_all=det_next, events=events, errors=errors)
            self.judge = (x + JUDGE_LAT, total)
            self.sums = self.empty()
            self.det_all = False
            self.events = 0
            self.errors = 0
            self.count = 0
        else:
            if self.sample:
                self.sums = sums
                self.det_all = det_next
                self.count += 1
            self.events = events
            self.errors = errors
        self.sample = period_end
