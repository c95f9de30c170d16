"""Cycle model of the rate adapter in every rate mode, written from its specification."""

import math

import numpy as np

LANES = 4
LATENCY = 13
SAMPLE_MIN, SAMPLE_MAX = -512, 511
FULL_SCALE_SQUARE = 1 << 18
GAIN_ONE = 4096
ACC_FRAC = 6
STEP_SHIFT = 3
ACC_MIN, ACC_MAX = -(1 << 13), (1 << 13) - 1
SETTLE_TOLERANCE = 16
SETTLE_BLOCKS = 8

RATE_FULL, RATE_HALF, RATE_QUARTER = 0, 1, 2
HALFBAND = {0: 64, 1: 39, 3: -9, 5: 2}
HALFBAND_SHIFT = 7
HALFBAND_HISTORY = 10
HALFBAND_LATENCY = 3
MAIN_TAPS = 2

LOG_FRACTION = [round(16 * math.log2(1 + (k + 0.5) / 32)) for k in range(32)]
GAIN_MANTISSA = [round(4096 * 2 ** (k / 32)) for k in range(32)]


def log_power(value, offset):
    """16 * log2(value / 2**offset) in the power format: leading one plus a table, 0 below 1."""
    if value <= 0:
        return 0
    lead = value.bit_length() - 1
    if lead < offset:
        return 0
    mantissa = ((value << 5) >> lead) & 31
    return 16 * (lead - offset) + LOG_FRACTION[mantissa]


def block_power(data, sat, par):
    squares = np.where(sat, FULL_SCALE_SQUARE, data.astype(np.int64) ** 2)
    return log_power(int(squares.sum()), (LANES * par).bit_length() - 1)


def linear_gain(acc):
    gain_log = acc >> ACC_FRAC
    exponent = gain_log >> 5
    mantissa = GAIN_MANTISSA[gain_log & 31]
    return (mantissa << exponent) if exponent >= 0 else (mantissa >> -exponent)


def rate_parts(rate):
    """Parts per output block and the stage that feeds the assembler, for a rate code."""
    return (2, 1) if rate == RATE_HALF else (4, 2)


class HalfBand:
    """One decimate-by-2 stage with its own history of input samples."""

    def __init__(self):
        self.history = np.zeros((LANES, HALFBAND_HISTORY), dtype=np.int64)
        self.history_sat = np.zeros((LANES, HALFBAND_HISTORY), dtype=bool)

    def run(self, data, sat):
        window = np.concatenate([self.history, data], axis=1)
        window_sat = np.concatenate([self.history_sat, sat], axis=1)
        count = data.shape[1] // 2
        centers = 2 * np.arange(count) + HALFBAND_HISTORY // 2
        total = np.full((LANES, count), 1 << (HALFBAND_SHIFT - 1), dtype=np.int64)
        for offset, coefficient in HALFBAND.items():
            if offset == 0:
                total += coefficient * window[:, centers]
            else:
                total += coefficient * (window[:, centers - offset] + window[:, centers + offset])
        out = np.clip(total >> HALFBAND_SHIFT, SAMPLE_MIN, SAMPLE_MAX)
        out_sat = np.zeros((LANES, count), dtype=bool)
        for offset in range(-MAIN_TAPS, MAIN_TAPS + 1):
            out_sat |= window_sat[:, centers + offset]
        self.history = window[:, -HALFBAND_HISTORY:].copy()
        self.history_sat = window_sat[:, -HALFBAND_HISTORY:].copy()
        return out, out_sat


class RateAdapterModel:
    def __init__(self, par):
        self.par = par
        self.cycle = 0
        self.rate_held = RATE_FULL
        self.reset()

    def reset(self):
        self.power = 0
        self.power_valid = 0
        self.low = 0
        self.target_square = 0
        self.target_power = 0
        self.diff = 0
        self.diff_valid = 0
        self.acc = 0
        self.snapshot_acc = 0
        self.saved_acc = 0
        self.settle_count = 0
        self.gain = GAIN_ONE
        self.pending = {}
        self.stages = (HalfBand(), HalfBand())
        self.rate_before = RATE_FULL
        self.part_count = 0
        self.part_data = None
        self.part_sat = None
        self.flush_count = 0
        self.registered = {"valid": False, "data": None, "sat": None, "low_power": 0, "power_valid": 0,
                           "power": 0}

    def _at(self, cycle):
        return self.pending.setdefault(cycle, {})

    def decimate(self, cycle, slot, valid, data, sat, rate):
        """Half-band stages and assembler; returns the block that enters power and gain in this cycle."""
        if valid:
            self._at(cycle + HALFBAND_LATENCY)["part1"] = self.stages[0].run(data, sat)
        if "part1" in slot:
            self._at(cycle + HALFBAND_LATENCY)["part2"] = self.stages[1].run(*slot["part1"])

        if rate == RATE_FULL:
            self.part_count = 0
        else:
            parts, stage = rate_parts(rate)
            index = 0 if rate != self.rate_before else self.part_count
            part = slot.get(f"part{stage}")
            if part is not None:
                if index == 0:
                    self.part_data = np.zeros((LANES, self.par), dtype=np.int64)
                    self.part_sat = np.zeros((LANES, self.par), dtype=bool)
                size = self.par // parts
                self.part_data[:, index * size:(index + 1) * size] = part[0]
                self.part_sat[:, index * size:(index + 1) * size] = part[1]
                if index == parts - 1:
                    self._at(cycle + 1)["assembled"] = (self.part_data.copy(), self.part_sat.copy())
                    self.part_count = 0
                else:
                    self.part_count = index + 1
            elif rate != self.rate_before:
                self.part_count = 0
        self.rate_before = rate

        if rate == RATE_FULL:
            return valid, data, sat
        if "assembled" in slot:
            return True, slot["assembled"][0], slot["assembled"][1]
        return False, None, None

    def step(self, rst_n, valid, data, sat, agc_target, agc_run, hold, cold_start, los_threshold,
             warm_start=0, snapshot=0, promote=0, rate=RATE_FULL):
        """Advance one cycle and return the outputs visible in it."""
        cycle = self.cycle
        self.cycle += 1
        slot = self.pending.pop(cycle, {})

        # Blocks in flight across a rate change are dropped ahead of the output registers, which
        # every output but the gain and settled passes
        rate_change = rate != self.rate_held
        flushing = rate_change or self.flush_count > 0
        output = dict(self.registered, gain=self.gain, settled=int(self.settle_count == SETTLE_BLOCKS))
        self.registered = {
            "valid": "out" in slot and not flushing,
            "data": slot.get("out", (None, None))[0],
            "sat": slot.get("out", (None, None))[1],
            "low_power": 0 if flushing else self.low,
            "power_valid": 0 if flushing else self.power_valid,
            "power": self.power,
        }
        if not rst_n:
            self.reset()
            self.rate_held = rate
            return output
        if rate_change:
            self.flush_count = LATENCY - 1
        elif self.flush_count:
            self.flush_count -= 1
        self.rate_held = rate

        if valid:
            data = np.asarray(data, dtype=np.int64)
            sat = np.asarray(sat, dtype=bool)
        valid, data, sat = self.decimate(cycle, slot, valid, data, sat, rate)
        if valid:
            self._at(cycle + 11)["power"] = block_power(data, sat, self.par)
            self._at(cycle + 10)["block"] = (data, sat)
        # multiplied a cycle later by a copy of this cycle's gain
        if "block" in slot:
            data, sat = slot["block"]
            scaled = (data * self.gain + (1 << 11)) >> 12
            self._at(cycle + 2)["out"] = (np.clip(scaled, SAMPLE_MIN, SAMPLE_MAX), sat)

        # Register updates at the end of the cycle
        diff = self.target_power - self.power
        diff_valid = self.power_valid and not flushing
        if "power" in slot:
            self.power = slot["power"]
            self.power_valid = 1
            self.low = int(self.power < los_threshold)
        else:
            self.power_valid = 0
            self.low = 0
        self.target_power = log_power(self.target_square, 0)
        self.target_square = agc_target * agc_target
        self.gain = linear_gain(self.acc)
        update = self.diff_valid and agc_run and not hold
        acc, saved = self.acc, self.saved_acc
        if promote:
            self.saved_acc = self.snapshot_acc
        if snapshot:
            self.snapshot_acc = acc
        if cold_start:
            self.acc = 0
            self.settle_count = 0
        elif warm_start:
            self.acc = saved
            self.settle_count = 0
        elif update:
            error = (self.diff << ACC_FRAC) - self.acc
            step_shift = STEP_SHIFT - min(rate, RATE_QUARTER)
            self.acc = min(max(self.acc + (error >> step_shift), ACC_MIN), ACC_MAX)
            if abs(error) <= SETTLE_TOLERANCE << ACC_FRAC:
                self.settle_count = min(self.settle_count + 1, SETTLE_BLOCKS)
            else:
                self.settle_count = 0
        self.diff = diff
        self.diff_valid = diff_valid
        return output
