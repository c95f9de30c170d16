"""Bit-exact model of the carrier-phase estimator, one valid block at a time."""

import numpy as np

LAG = 8
HISTORY = 16
SPAN = 8
EXCURSION_N = 4
EXCURSION_CEILING = 224
LEVEL_CAP = 127
LEVEL_LANES = 8
STEP_LOW = 192
STEP_HIGH = 320
NARROW_STEP_LOW = 128
NARROW_STEP_HIGH = 384
LEAN_RUN = 4
LEAN_REFERENCES = 9
LEAN_MIN = 192
LEAN_NEAR = 144
LEAN_ECHO = 20
LEAN_SAME_GAP = 5
LEAN_FOLDED = 352
LEAN_EDGE = 464
LEAN_CLAMP = 400
LEAN_APART = 256
LEAN_APART_TERM = 180
LEAN_SCALES = (48, 110, 131, 143)
LEAN_OFFSETS = (0, 676, 765, 695)
LEAN_FLOORS = (192, 384, 576, 768)
LEAN_CEILING = 1536
ANGLE_W = 8
SAT = 0x01
LOW_POWER = 0x02
ERASED = 0x20
BURST = 0x100


def angle_table():
    m = np.arange(32).reshape(32, 1)
    n = np.arange(32).reshape(1, 32)
    turns = np.arctan2(n, m) / (np.pi / 2)
    table = np.floor(128 * turns + 0.5).astype(np.int64)
    table[0, 0] = 0
    return table


def sine_table():
    index = np.arange(257)
    return np.floor(512 * np.sin(2 * np.pi * index / 1024) + 0.5).astype(np.int64)


ANGLE_TABLE = angle_table()
SINE_TABLE = sine_table()


def phasor(angle):
    """cos and sin of a 10-bit angle, scale 512, from the quarter-wave table."""
    angle = np.asarray(angle, dtype=np.int64) & 1023

    def sine(a):
        quadrant = a >> 8
        offset = a & 255
        index = np.where(quadrant & 1, 256 - offset, offset)
        value = SINE_TABLE[index]
        return np.where(quadrant >= 2, -value, value)

    return sine((angle + 256) & 1023), sine(angle)


def symbol_angle(re, im):
    """Quadrant number and 9-bit symbol angle psi of chapter 3.1 with the bit reduction."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    zero = (re == 0) & (im == 0)
    q0 = ((re > 0) & (im >= 0)) | zero
    q1 = (re <= 0) & (im > 0) & ~zero
    q2 = (re < 0) & (im <= 0)
    q = np.where(q0, 0, np.where(q1, 1, np.where(q2, 2, 3)))
    m = np.select([q == 0, q == 1, q == 2], [re, im, -re], -im)
    n = np.select([q == 0, q == 1, q == 2], [im, -re, -im], re)
    top = m | n
    length = np.zeros_like(top)
    for bit in range(11):
        length = np.where(top >= (1 << bit), bit + 1, length)
    shift = np.maximum(length - 5, 0)
    entry = ANGLE_TABLE[m >> shift, n >> shift]
    return q, (128 * q + entry) & 511


def cell(a, ra, va, b, rb, vb, width, stats=None):
    """Averaging cell: W-bit angles in, W+1-bit angle out, with R and V bits."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    ra, va, rb, vb = (np.asarray(x, dtype=bool) for x in (ra, va, rb, vb))
    total = a + b
    diff = np.abs(a - b)
    wrap = diff > (1 << (width - 1))
    mean = (total + np.where(wrap, 1 << width, 0)) & ((1 << (width + 1)) - 1)
    eighth = 1 << (width - 3)
    cell_r = ~((diff >= 3 * eighth) & (diff <= 5 * eighth))
    pass_a = va & (~vb | (ra & ~rb))
    pass_b = vb & (~va | (rb & ~ra))
    if stats is not None:
        averaged = va & vb & (ra == rb)
        stats["ties"] += int(np.count_nonzero(averaged & (diff == (1 << (width - 1)))))
        stats["one_invalid"] += int(np.count_nonzero(va ^ vb))
    out = np.where(pass_a, a << 1, np.where(pass_b, b << 1, mean))
    r = np.where(pass_a, ra, np.where(pass_b, rb, cell_r & va & vb))
    return out, r, va | vb


def excursion_scale(n):
    """Multiplier of the level (in 1/64) and the floor of the excursion limit for window N."""
    return (52 if n <= 5 else 64), (160 if n == 8 else 144)


def prefix_mod4(values):
    return np.cumsum(values) & 3


def to_signed(value, width):
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >= (1 << (width - 1)), value - (1 << width), value)


class CpeModel:
    """Keeps the 16-symbol history, the held and the previous estimate and the unwrap carry of both
    polarizations."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.stats = {"ties": 0, "one_invalid": 0, "unreliable_windows": 0, "partial_windows": 0, "excursions": 0,
                      "early_excursions": 0, "unsupported": 0, "held": 0, "held_across_blocks": 0,
                      "held_before_reliable": 0, "burst_leaves": 0,
                      "restarted_levels": 0, "quiet_levels": 0, "near_excursions": 0, "floor_limits": 0, "scaled_limits": 0,
                      "ceiling_limits": 0, "lean_flags": 0, "lean_only": 0, "lean_early": 0,
                      "lean_floor": 0, "lean_echoes": 0, "lean_single": 0, "lean_moved": 0,
                      "lean_apart": 0}
        self.reset()

    def reset(self):
        h = HISTORY
        self.hist_data = np.zeros((2, h, 2), dtype=np.int64)
        self.hist_flags = np.full((2, h), ERASED, dtype=np.int64)
        self.hist_nco = np.zeros(h, dtype=np.int64)
        self.hist_psi = np.zeros((2, h), dtype=np.int64)
        self.hist_theta = np.zeros((2, h), dtype=np.int64)
        self.hist_r = np.zeros((2, h), dtype=bool)
        self.hist_v = np.zeros(h, dtype=bool)
        self.held_e = np.zeros(2, dtype=np.int64)
        self.held_v = np.zeros(2, dtype=bool)
        self.last_clean = np.zeros(2, dtype=bool)
        self.prev_f = np.zeros(2, dtype=np.int64)
        self.prev_v = np.zeros(2, dtype=bool)
        self.prev_w = np.zeros(2, dtype=bool)
        # the leak gives a time constant of about 1,000 symbols in either build
        self.level_shift = (1024 // self.lanes - 1).bit_length()
        self.level = np.full(2, (1 << (10 + self.level_shift)) - 1, dtype=np.int64)
        self.setting = [(None, None), (None, None)]
        self.pending = [None, None]
        self.limit = np.full(2, EXCURSION_CEILING, dtype=np.int64)
        self.carry = np.zeros(2, dtype=np.int64)
        self.prev_u = np.zeros((2, SPAN), dtype=np.int64)
        self.prev_uv = np.zeros((2, SPAN), dtype=bool)
        self.prev_ref = np.zeros((2, LEAN_REFERENCES), dtype=np.int64)
        self.prev_ref_usable = np.zeros((2, LEAN_REFERENCES), dtype=bool)
        self.prev_rise = np.zeros((LEAN_RUN, LEAN_RUN - 1), dtype=bool)
        self.prev_fall = np.zeros((LEAN_RUN, LEAN_RUN - 1), dtype=bool)
        self.prev_source_rise = np.zeros(LEAN_ECHO + LEAN_RUN - 1, dtype=bool)
        self.prev_source_fall = np.zeros(LEAN_ECHO + LEAN_RUN - 1, dtype=bool)
        self.lean_level = np.full(2, (1 << (10 + self.level_shift)) - 1, dtype=np.int64)
        self.lean_pending = [None, None]
        self.lean_limit = np.full(LEAN_RUN, LEAN_CEILING, dtype=np.int64)
        self.lean_formed = np.full(LEAN_RUN, LEAN_CEILING, dtype=np.int64)

    def block(self, data, flags, nco, tag, bpsk, cpe_n):
        """data[pol][lane][re/im] signed, flags[pol][lane], nco[lane]; returns one output block."""
        lanes = self.lanes
        n = min(max(cpe_n, 2), 8)
        data = np.asarray(data, dtype=np.int64)
        flags = np.asarray(flags, dtype=np.int64)
        nco = np.asarray(nco, dtype=np.int64)

        # Leaves of the current block
        psi = np.zeros((2, lanes), dtype=np.int64)
        for pol in range(2):
            _, psi[pol] = symbol_angle(data[pol, :, 0], data[pol, :, 1])
        theta = (psi & 255) if bpsk else ((psi & 127) << 1)
        # burst marks the equalizer's reach around a clip, whose outer taps carry clipped samples, so it clears R
        rel = (flags & (SAT | BURST)) == 0
        self.stats["burst_leaves"] += int(np.count_nonzero((flags & (SAT | BURST)) == BURST))

        # History followed by the current block
        x_data = np.concatenate([self.hist_data, data], axis=1)
        x_flags = np.concatenate([self.hist_flags, flags], axis=1)
        x_nco = np.concatenate([self.hist_nco, nco])
        x_psi = np.concatenate([self.hist_psi, psi], axis=1)
        x_theta = np.concatenate([self.hist_theta, theta], axis=1)
        x_r = np.concatenate([self.hist_r, rel], axis=1)
        x_v = np.concatenate([self.hist_v, np.ones(lanes, dtype=bool)])
        x_clean = x_r & x_v & ((x_flags & BURST) == 0)

        out_x = np.arange(lanes) + LAG
        result = {"tag": tag, "f": [], "nj": [], "nb": [], "doubt": [], "step": [], "excursion": [], "lean": [], "step_rule": [],
                  "phase": [], "decision": [], "err": [], "err_valid": []}
        result["data"] = x_data[:, out_x]
        result["flags"] = x_flags[:, out_x]
        unwrapped = []
        for pol in range(2):
            est, est_v, support, clean, near, near_clean = self._tree(x_theta[pol], x_r[pol], x_v, x_clean[pol],
                                                                      out_x, n)
            est, est_v = self._hold(pol, est, est_v, support, clean, x_v[out_x])
            quiet = bool((x_flags[pol, out_x[:SPAN]] & LOW_POWER).any())
            unwrapped.append(self._unwrap(pol, est, est_v, clean, near, near_clean, quiet, bpsk, n) + (quiet,))
        ahead = slice(LAG, LAG + lanes + LEAN_RUN - 1)
        lean = self._lean([u[0] for u in unwrapped], [u[6] for u in unwrapped], x_psi[:, ahead], x_clean[:, ahead],
                          [u[9] for u in unwrapped], bpsk, unwrapped[0][7], unwrapped[0][8])
        for pol in range(2):
            f, nj, nb, step, excursion, gamma, _, _, _, _ = unwrapped[pol]
            self.stats["lean_only"] += int(np.count_nonzero(lean & ~step & ~excursion))
            result["lean"].append(lean & ~step & ~excursion)
            result["step_rule"].append(step)
            step = step | lean
            offset = 256 if bpsk else 128
            phase = (gamma - (0 if bpsk else 128)) & 1023
            d = (2 * x_psi[pol, out_x] - gamma + offset) & 1023
            decision = (d >> 9) << 1 if bpsk else d >> 8
            err = self._error(gamma, decision, x_data[pol, out_x], x_nco[out_x])
            skipped = (x_flags[pol, out_x] & (SAT | BURST)) != 0
            result["f"].append(f)
            result["nj"].append(nj)
            result["nb"].append(nb)
            result["doubt"].append(step | excursion)
            result["step"].append(step)
            result["excursion"].append(excursion)
            result["phase"].append(phase)
            result["decision"].append(decision)
            result["err"].append(err)
            result["err_valid"].append(x_v[out_x] & ~skipped)

        # History keeps the newest 16 symbols
        keep = slice(lanes, lanes + HISTORY)
        self.hist_data = x_data[:, keep].copy()
        self.hist_flags = x_flags[:, keep].copy()
        self.hist_nco = x_nco[keep].copy()
        self.hist_psi = x_psi[:, keep].copy()
        self.hist_theta = x_theta[:, keep].copy()
        self.hist_r = x_r[:, keep].copy()
        self.hist_v = x_v[keep].copy()
        return result

    def _tree(self, theta, rel, valid, clean, out_x, n):
        t = len(theta)
        stats = self.stats
        for x in out_x:
            window = slice(x - n, x + n + 1)
            if valid[window].all() and not rel[window].any():
                stats["unreliable_windows"] += 1
            if valid[x] and not valid[window].all():
                stats["partial_windows"] += 1
        # a partial average with no reliable valid leaf beneath it enters the next cell with R = 0
        s0 = rel & valid
        a1 = cell(theta[0:t - 1], rel[0:t - 1], valid[0:t - 1], theta[1:t], rel[1:t], valid[1:t], 8, stats)
        s1 = s0[0:t - 1] | s0[1:t]
        a2 = cell(a1[0][0:t - 2], a1[1][0:t - 2] & s1[0:t - 2], a1[2][0:t - 2],
                  a1[0][1:t - 1], a1[1][1:t - 1] & s1[1:t - 1], a1[2][1:t - 1], 9, stats)
        s2 = s1[0:t - 2] | s1[1:t - 1]
        a3 = cell(a2[0][0:t - 4], a2[1][0:t - 4] & s2[0:t - 4], a2[2][0:t - 4],
                  a2[0][2:t - 2], a2[1][2:t - 2] & s2[2:t - 2], a2[2][2:t - 2], 10, stats)
        s3 = s2[0:t - 4] | s2[2:t - 2]
        a4 = cell(a3[0][0:t - 8], a3[1][0:t - 8] & s3[0:t - 8], a3[2][0:t - 8],
                  a3[0][4:t - 4], a3[1][4:t - 4] & s3[4:t - 4], a3[2][4:t - 4], 11, stats)
        s4 = s3[0:t - 8] | s3[4:t - 4]
        c1 = clean[0:t - 1] | clean[1:t]
        c2 = c1[0:t - 2] | c1[1:t - 1]
        c3 = c2[0:t - 4] | c2[2:t - 2]
        c4 = c3[0:t - 8] | c3[4:t - 4]
        for level, support in ((a1, s1), (a2, s2), (a3, s3), (a4, s4)):
            stats["unsupported"] += int(np.count_nonzero(level[1] & level[2] & ~support))
        if n <= 4:
            left, right = out_x - n, out_x + n - 4
            level = (a3[0] << 1, a3[1] & s3, a3[2])
        else:
            left, right = out_x - n, out_x + n - 8
            level = (a4[0], a4[1] & s4, a4[2])
        est, _, est_v = cell(level[0][left], level[1][left], level[2][left],
                             level[0][right], level[1][right], level[2][right], 12, stats)
        support = (s4 if n > 4 else s3)
        window_clean = (c4 if n > 4 else c3)
        # the estimate that N = 4 would give, 2 A4(x - 4), for the excursion rule at N = 2 and 3
        near = a4[0][out_x - 4] << 1
        return est, est_v, support[left] | support[right], window_clean[left] | window_clean[right], near, c4[out_x - 4]

    def _hold(self, pol, est, est_v, support, clean, present):
        """An output without a clean leaf takes the nearest earlier clean estimate, from this block or carried
        from earlier valid blocks. Nothing is held after reset, and an absent symbol is never held, so such
        outputs get V = 0."""
        source = np.maximum.accumulate(np.where(clean, np.arange(len(est)), -1))
        found = source >= 0
        held = np.where(found, est[source], self.held_e[pol])
        source_v = found | self.held_v[pol]
        valid = clean | (source_v & present)
        unclean = ~clean
        stats = self.stats
        stats["held"] += int(np.count_nonzero(unclean & valid))
        stats["held_before_reliable"] += int(np.count_nonzero(unclean & present & ~valid))
        stats["held_across_blocks"] += int(unclean[0] and present[0] and self.held_v[pol] and not self.last_clean[pol])
        self.held_e[pol], self.held_v[pol] = held[-1], source_v[-1]
        self.last_clean[pol] = clean[-1]
        return held, valid

    @staticmethod
    def _round(est, bpsk):
        if bpsk:
            return ((est + 8) >> 4) & 511
        return (((est + 16) >> 5) & 255) << 1

    def _unwrap(self, pol, est, est_v, clean, near, near_clean, quiet, bpsk, n):
        f = self._round(est, bpsk)
        prev_f = np.concatenate([[self.prev_f[pol]], f[:-1]])
        prev_v = np.concatenate([[self.prev_v[pol]], est_v[:-1]])
        usable = est_v & clean
        prev_usable = np.concatenate([[self.prev_v[pol] & self.prev_w[pol]], usable[:-1]])
        delta = f - prev_f
        nj = np.where(delta >= 256, 3, np.where(delta <= -256, 1, 0))
        nj = np.where(est_v & prev_v, nj, 0)
        # the doubt rules compare only estimates that were not held
        low, high = (STEP_LOW, STEP_HIGH) if n >= EXCURSION_N else (NARROW_STEP_LOW, NARROW_STEP_HIGH)
        step = usable & prev_usable & (np.abs(delta) >= low) & (np.abs(delta) <= high)
        mask = 1 if bpsk else 3
        nb = (self.carry[pol] + prefix_mod4(nj)) & mask
        self.carry[pol] = nb[-1]
        self.prev_f[pol] = f[-1]
        self.prev_v[pol] = est_v[-1]
        self.prev_w[pol] = clean[-1]
        excursion, unsettled, changed = self._excursion(pol, (nb << 9) | f, usable, self._round(near, bpsk),
                                                        near_clean, quiet, bpsk, n)
        self.stats["excursions"] += int(np.count_nonzero(excursion & ~step))
        self.stats["early_excursions"] += int(np.count_nonzero((excursion & ~step)[:SPAN]))
        gamma = ((nb & 1) << 9 | f) if bpsk else (nb << 8 | f >> 1)
        return f, nj, nb, step, excursion, gamma, usable, unsettled, changed

    def _excursion(self, pol, u, usable, near, near_usable, quiet, bpsk, n):
        """Net movement over SPAN symbols on the shorter arc of a turn (of a period for the N = 4 estimate that
        N = 2 and 3 use), against a limit scaled to the mean movement of earlier blocks. A block with another
        window or modulation than the block before starts the level again from the top."""
        if n < EXCURSION_N:
            position, valid, turn = near, near_usable, 512
        else:
            position, valid, turn = u, usable, 1024 if bpsk else 2048
        all_u = np.concatenate([self.prev_u[pol], position])
        all_v = np.concatenate([self.prev_uv[pol], valid])
        self.prev_u[pol] = all_u[-SPAN:]
        self.prev_uv[pol] = all_v[-SPAN:]
        moved = (position - all_u[:len(position)]) % turn
        moved = np.abs(np.where(moved >= turn // 2, moved - turn, moved))
        pair = valid & all_v[:len(position)]

        scale, floor = excursion_scale(n)
        shift = self.level_shift
        # the limit comes from the level after the valid block two before this one
        last, prior = self.setting[pol]
        changed = last is not None and last != (n, bpsk)
        unsettled = changed or (prior is not None and prior != (n, bpsk))
        self.setting[pol] = ((n, bpsk), last)
        limit = min(max(((self.level[pol] >> shift) * scale) >> 6, floor), EXCURSION_CEILING)
        if unsettled:
            limit = EXCURSION_CEILING
        self._update_level(pol, self.pending[pol])
        if changed:
            self.pending[pol] = "restart"
            self.stats["restarted_levels"] += 1
        elif pair[:LEVEL_LANES].all() and not quiet:
            self.pending[pol] = int(np.minimum(moved[:LEVEL_LANES], LEVEL_CAP).sum())
        else:
            self.pending[pol] = None
            self.stats["quiet_levels"] += int(quiet)
        self.limit[pol] = limit
        self.stats["floor_limits" if limit == floor else "ceiling_limits" if limit == EXCURSION_CEILING
                   else "scaled_limits"] += 1
        flagged = pair & (moved >= limit)
        if n < EXCURSION_N:
            self.stats["near_excursions"] += int(np.count_nonzero(flagged))
        return flagged, unsettled, changed

    def _lean(self, f, usable, psi, clean, quiet, bpsk, unsettled, changed):
        """Residual of each symbol against the estimate LEAN_REFERENCES symbols back, added over both
        polarizations, with Y moved by a period where both residuals stand LEAN_NEAR or more from zero on
        opposite sides, and summed over runs of 1 to LEAN_RUN symbols. A pair left more than LEAN_APART apart
        offers each sum the value one period on as well, held to LEAN_APART_TERM, and leans both ways. A run
        whose sum reaches its limit flags those of its symbols that lean its way by LEAN_MIN or more, on both
        polarizations. The limits come from the sum of the two polarizations' levels of capped
        residuals, kept like the excursion level, and a block takes the limits formed for the valid block
        before it. A run within LEAN_ECHO symbols after the end of one of the other sign is left out, because
        there the earlier estimate has followed a returning excursion, and so is a run of the same sign that
        starts LEAN_SAME_GAP or more symbols after it with a value below LEAN_EDGE folded into its sum. psi and
        clean cover the output lanes and LEAN_RUN - 1 symbols after them, and the symbol angle is taken to the period of this block's
        modulation, also for symbols that arrived under another."""
        lanes = self.lanes
        window = np.lib.stride_tricks.sliding_window_view
        residual = np.zeros((2, lanes + LEAN_RUN - 1), dtype=np.int64)
        valid = np.zeros((2, lanes + LEAN_RUN - 1), dtype=bool)
        for pol in range(2):
            references = np.concatenate([self.prev_ref[pol], f[pol]])
            references_usable = np.concatenate([self.prev_ref_usable[pol], usable[pol]])
            self.prev_ref[pol] = references[-LEAN_REFERENCES:]
            self.prev_ref_usable[pol] = references_usable[-LEAN_REFERENCES:]
            # that estimate's window has not reached the symbol at any N
            residual[pol] = to_signed((psi[pol] << (1 if bpsk else 2)) - references[:len(psi[pol])], 9)
            valid[pol] = clean[pol] & references_usable[:len(psi[pol])]

        # Y to the other period multiple only where both stand near the half period on opposite sides
        high = residual >= LEAN_NEAR
        low = residual <= -LEAN_NEAR
        combined = residual[0] + residual[1] + np.where(high[0] & low[1], 512, np.where(low[0] & high[1], -512, 0))
        moved = high[0] & low[1] | low[0] & high[1]
        self.stats["lean_moved"] += int(np.count_nonzero(moved))
        # a pair left more than half a period apart may have wrapped on one polarization
        apart = ~moved & (np.abs(residual[0] - residual[1]) > LEAN_APART)
        self.stats["lean_apart"] += int(np.count_nonzero(apart & valid[0] & valid[1]))
        both = valid[0] & valid[1]

        # a symbol pushed past the decision boundary folds to the far side, so each direction takes a value at
        # least LEAN_FOLDED the other way as its own, one period on, and a pair apart also offers each direction
        # the sum one period on, held to LEAN_APART_TERM
        upward = np.clip(np.where(combined <= -LEAN_FOLDED, combined + 1024, combined), -LEAN_CLAMP, LEAN_CLAMP)
        downward = np.clip(np.where(combined >= LEAN_FOLDED, combined - 1024, combined), -LEAN_CLAMP, LEAN_CLAMP)
        upward = np.where(apart, np.maximum(upward, np.minimum(combined + 512, LEAN_APART_TERM)), upward)
        downward = np.where(apart, np.minimum(downward, np.maximum(combined - 512, -LEAN_APART_TERM)), downward)

        # limits from both levels, the levels per polarization
        shift = self.level_shift
        limits = np.full(LEAN_RUN, LEAN_CEILING) if unsettled else self.lean_formed.copy()
        total = int(sum(self.lean_level[pol] >> shift for pol in range(2)))
        formed = np.array([min(max(((total * scale) >> 6) - offset, floor), LEAN_CEILING)
                           for scale, offset, floor in zip(LEAN_SCALES, LEAN_OFFSETS, LEAN_FLOORS)])
        self.lean_formed = np.full(LEAN_RUN, LEAN_CEILING) if unsettled else formed
        self.stats["lean_floor"] += int(any(limit == floor for limit, floor in zip(limits, LEAN_FLOORS)))
        self.lean_limit = limits
        for pol in range(2):
            pending = self.lean_pending[pol]
            if pending == "restart":
                self.lean_level[pol] = (1 << (10 + shift)) - 1
            elif pending is not None:
                self.lean_level[pol] += pending - (self.lean_level[pol] >> shift)
            if changed:
                self.lean_pending[pol] = "restart"
            elif valid[pol, :LEVEL_LANES].all() and not quiet[pol]:
                self.lean_pending[pol] = int(np.minimum(np.abs(residual[pol, :LEVEL_LANES]), LEVEL_CAP).sum())
            else:
                self.lean_pending[pol] = None

        # runs starting at lanes 0 .. lanes-1; sources marked at their last symbol, -LEAN_ECHO .. lanes+2
        raw_rise, raw_fall = [], []
        folded_rise, folded_fall = [], []
        source_rise = np.zeros(LEAN_ECHO + lanes + LEAN_RUN - 1, dtype=bool)
        source_fall = np.zeros(LEAN_ECHO + lanes + LEAN_RUN - 1, dtype=bool)
        source_rise[:LEAN_ECHO + LEAN_RUN - 1] = self.prev_source_rise
        source_fall[:LEAN_ECHO + LEAN_RUN - 1] = self.prev_source_fall
        for length, limit in zip(range(1, LEAN_RUN + 1), limits):
            whole = window(both, length).all(axis=1)[:lanes]
            rise = whole & (window(upward, length).sum(axis=1)[:lanes] >= limit)
            fall = whole & (window(downward, length).sum(axis=1)[:lanes] <= -limit)
            # a run tells the direction of an excursion only when none of its values was folded into its sum or
            # lies LEAN_EDGE or more the other way
            unclear_rise = window((combined <= -LEAN_FOLDED) | (combined >= LEAN_EDGE), length).any(axis=1)[:lanes]
            unclear_fall = window((combined >= LEAN_FOLDED) | (combined <= -LEAN_EDGE), length).any(axis=1)[:lanes]
            end = slice(LEAN_ECHO + length - 1, LEAN_ECHO + length - 1 + lanes)
            source_rise[end] |= rise & ~unclear_rise
            source_fall[end] |= fall & ~unclear_fall
            raw_rise.append(rise)
            raw_fall.append(fall)
            folded_rise.append(window((combined <= -LEAN_FOLDED) & (combined > -LEAN_EDGE), length).any(axis=1)[:lanes])
            folded_fall.append(window((combined >= LEAN_FOLDED) & (combined < LEAN_EDGE), length).any(axis=1)[:lanes])
        self.prev_source_rise = source_rise[lanes:].copy()
        self.prev_source_fall = source_fall[lanes:].copy()
        echo_of_rise = window(source_rise[:LEAN_ECHO + lanes - 1], LEAN_ECHO).any(axis=1)
        echo_of_fall = window(source_fall[:LEAN_ECHO + lanes - 1], LEAN_ECHO).any(axis=1)
        reach = LEAN_ECHO - LEAN_SAME_GAP + 1
        late_rise = window(source_rise[:LEAN_ECHO + lanes - LEAN_SAME_GAP], reach).any(axis=1)
        late_fall = window(source_fall[:LEAN_ECHO + lanes - LEAN_SAME_GAP], reach).any(axis=1)

        any_rise = np.zeros(lanes, dtype=bool)
        any_fall = np.zeros(lanes, dtype=bool)
        for length in range(1, LEAN_RUN + 1):
            rise, fall = raw_rise[length - 1], raw_fall[length - 1]
            self.stats["lean_echoes"] += int(np.count_nonzero(rise & echo_of_fall) + np.count_nonzero(fall & echo_of_rise))
            # from LEAN_SAME_GAP symbols after a source, a run of its own sign that holds a value folded from
            # below LEAN_EDGE is the far side of the echo. Nearer runs and values at LEAN_EDGE or beyond can be
            # the excursion itself, its symbols scattered across the half period by the shaping and the noise.
            same_rise = late_rise & folded_rise[length - 1]
            same_fall = late_fall & folded_fall[length - 1]
            kept_rise = np.concatenate([self.prev_rise[length - 1, LEAN_RUN - length:], rise & ~echo_of_fall & ~same_rise])
            kept_fall = np.concatenate([self.prev_fall[length - 1, LEAN_RUN - length:], fall & ~echo_of_rise & ~same_fall])
            self.prev_rise[length - 1] = np.concatenate([np.zeros(LEAN_RUN - 1, dtype=bool), kept_rise])[-(LEAN_RUN - 1):]
            self.prev_fall[length - 1] = np.concatenate([np.zeros(LEAN_RUN - 1, dtype=bool), kept_fall])[-(LEAN_RUN - 1):]
            any_rise |= window(kept_rise, length).any(axis=1)
            any_fall |= window(kept_fall, length).any(axis=1)
        own = combined[:lanes]
        leans_up = (own >= LEAN_MIN) | (own <= -LEAN_FOLDED) | apart[:lanes]
        leans_down = (own <= -LEAN_MIN) | (own >= LEAN_FOLDED) | apart[:lanes]
        flagged = (leans_up & any_rise) | (leans_down & any_fall)
        self.stats["lean_flags"] += int(np.count_nonzero(flagged))
        self.stats["lean_early"] += int(np.count_nonzero(flagged[:LEAN_RUN - 1]))
        self.stats["lean_single"] += int(np.count_nonzero(raw_rise[0] | raw_fall[0]))
        return flagged

    def _update_level(self, pol, update):
        shift = self.level_shift
        if update == "restart":
            self.level[pol] = (1 << (10 + shift)) - 1
        elif update is not None:
            self.level[pol] += update - (self.level[pol] >> shift)

    @staticmethod
    def _error(gamma, decision, z, nco):
        alpha = (gamma + 256 * decision) & 1023
        pc, ps = phasor(alpha)
        a = pc - 2 * z[:, 0]
        b = ps - 2 * z[:, 1]
        c, d = phasor(nco)
        re = a * c - b * d
        im = a * d + b * c
        re = np.clip((re + 512) >> 10, -512, 511)
        im = np.clip((im + 512) >> 10, -512, 511)
        return np.stack([re, im], axis=1)
