"""Cycle model of the ingest unit, written from its specification."""

import numpy as np

LANES = 4
LATENCY = 6
HISTORY = 18
SAMPLE_MIN, SAMPLE_MAX = -512, 511
DC_SHIFT = 7
ORTHO_SHIFT = 21
COEF_FRAC = 11

# Interpolator coefficients in 1/128, taps oldest first, per quarter-sample delay
COEFFICIENTS = {
    0: (0, 0, 128, 0),
    1: (-5, 35, 105, -7),
    2: (-8, 72, 72, -8),
    3: (-7, 105, 35, -5),
}


def wrap(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def saturated(codes):
    return (codes == -128) | (codes == 127)


class IngestModel:
    def __init__(self, par):
        self.par = par
        self.log2_par = par.bit_length() - 1
        self.dc_frac = self.log2_par + DC_SHIFT
        self.ortho_frac = self.log2_par + ORTHO_SHIFT
        self.cycle = 0
        self.reset()

    def reset(self):
        self.history = np.zeros((LANES, HISTORY), dtype=np.int64)
        self.history_sat = np.zeros((LANES, HISTORY), dtype=bool)
        self.dc_acc = [0] * LANES
        self.dc_applied = [0] * LANES
        self.coef_acc = [0, 0]
        self.coef = [0, 0]
        self.clip_count = [0] * LANES
        self.clip_event = 0
        self.pending = {}
        self.accepted = None

    def _at(self, cycle):
        return self.pending.setdefault(cycle, {})

    def _interpolate(self, codes, sat, skew_int, skew_frac):
        sums = np.zeros((LANES, self.par), dtype=np.int64)
        flags = np.zeros((LANES, self.par), dtype=bool)
        for lane in range(LANES):
            extended = np.concatenate([self.history[lane], codes[lane]])
            extended_sat = np.concatenate([self.history_sat[lane], sat[lane]])
            index = np.arange(self.par) + HISTORY - 1 - skew_int[lane]
            taps = [extended[index + offset] for offset in (-2, -1, 0, 1)]
            weights = COEFFICIENTS[skew_frac[lane]]
            sums[lane] = sum(w * t for w, t in zip(weights, taps))
            flags[lane] = extended_sat[index]
            if skew_frac[lane]:
                flags[lane] |= extended_sat[index - 1]
            self.history[lane] = extended[-HISTORY:]
            self.history_sat[lane] = extended_sat[-HISTORY:]
        return sums, flags

    def _orthogonalize(self, y):
        out = np.zeros_like(y)
        for pol in range(2):
            in_phase, quadrature = y[2 * pol], y[2 * pol + 1]
            product = self.coef[pol] * in_phase
            rounded = (product + (1 << (COEF_FRAC - 1))) >> COEF_FRAC
            out[2 * pol] = np.clip(in_phase, SAMPLE_MIN, SAMPLE_MAX)
            out[2 * pol + 1] = np.clip(quadrature - rounded, SAMPLE_MIN, SAMPLE_MAX)
        return out

    def step(self, rst_n, valid, codes, skew_int, skew_frac, hold):
        """Advance one cycle and return the outputs visible in it."""
        cycle = self.cycle
        self.cycle += 1
        slot = self.pending.pop(cycle, {})
        output = {
            "valid": "out" in slot,
            "data": slot.get("out", (None, None))[0],
            "sat": slot.get("out", (None, None))[1],
            "clip_count": list(self.clip_count),
            "clip_event": self.clip_event,
        }
        if not rst_n:
            self.reset()
            return output

        # Deskew of the block accepted last cycle with the skew of that cycle, and its clip counts
        if self.accepted is not None:
            block_codes, block_sat, block_skew_int, block_skew_frac = self.accepted
            sums, flags = self._interpolate(block_codes, block_sat, block_skew_int, block_skew_frac)
            self._at(cycle + 2)["sums"] = (sums, flags)
            self._at(cycle + 4)["clip"] = block_sat.sum(axis=1)
        # DC subtraction
        if "sums" in slot:
            sums, flags = slot["sums"]
            dc = np.array(self.dc_applied, dtype=np.int64)[:, None]
            y = (sums + 16 - (dc << 5)) >> 5
            self._at(cycle + 1)["y"] = (y, flags)
            self._at(cycle + 5)["dc"] = y.sum(axis=1)
        # Orthogonalization
        if "y" in slot:
            y, flags = slot["y"]
            out = self._orthogonalize(y)
            self._at(cycle + 2)["out"] = (out, flags)
            correlation = [int((out[2 * pol] * out[2 * pol + 1]).sum()) for pol in range(2)]
            self._at(cycle + 10)["corr"] = correlation
        # Accept
        self.accepted = None
        if valid:
            codes = np.asarray(codes, dtype=np.int64)
            self.accepted = (codes, saturated(codes), list(skew_int), list(skew_frac))

        # Register updates at the end of the cycle
        dc_applied = [wrap((acc + (1 << (self.dc_frac - 1))) >> self.dc_frac, 12) for acc in self.dc_acc]
        if "dc" in slot and not hold:
            self.dc_acc = [acc + int(s) for acc, s in zip(self.dc_acc, slot["dc"])]
        self.dc_applied = dc_applied
        coef = [min((acc + (1 << (self.ortho_frac - COEF_FRAC - 1))) >> (self.ortho_frac - COEF_FRAC),
                    (1 << COEF_FRAC) - 1) for acc in self.coef_acc]
        if "corr" in slot and not hold:
            limit = 1 << self.ortho_frac
            self.coef_acc = [min(max(acc + c, -limit), limit - 1)
                             for acc, c in zip(self.coef_acc, slot["corr"])]
        self.coef = coef
        if "clip" in slot:
            counts = slot["clip"]
            self.clip_count = [(c + int(n)) & 0xFFFF for c, n in zip(self.clip_count, counts)]
            self.clip_event = int(any(counts))
        else:
            self.clip_event = 0
        return output
