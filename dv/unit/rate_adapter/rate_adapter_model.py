"""Cycle model of the rate adapter at full rate, written from its specification."""

import math

import numpy as np

LANES = 4
LATENCY = 12
SAMPLE_MIN, SAMPLE_MAX = -512, 511
FULL_SCALE_SQUARE = 1 << 18
GAIN_ONE = 4096
ACC_FRAC = 6
STEP_SHIFT = 3
ACC_MIN, ACC_MAX = -(1 << 13), (1 << 13) - 1
SETTLE_TOLERANCE = 16
SETTLE_BLOCKS = 8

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


class RateAdapterModel:
    def __init__(self, par):
        self.par = par
        self.cycle = 0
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
        self.settle_count = 0
        self.gain = GAIN_ONE
        self.pending = {}

    def _at(self, cycle):
        return self.pending.setdefault(cycle, {})

    def step(self, rst_n, valid, data, sat, agc_target, agc_run, hold, cold_start, los_threshold):
        """Advance one cycle and return the outputs visible in it."""
        cycle = self.cycle
        self.cycle += 1
        slot = self.pending.pop(cycle, {})
        output = {
            "valid": "out" in slot,
            "data": slot.get("out", (None, None))[0],
            "sat": slot.get("out", (None, None))[1],
            "low_power": self.low,
            "power_valid": self.power_valid,
            "power": self.power,
            "gain": self.gain,
            "settled": int(self.settle_count == SETTLE_BLOCKS),
        }
        if not rst_n:
            self.reset()
            return output

        if valid:
            data = np.asarray(data, dtype=np.int64)
            sat = np.asarray(sat, dtype=bool)
            self._at(cycle + 11)["power"] = block_power(data, sat, self.par)
            self._at(cycle + 10)["block"] = (data, sat)
        if "block" in slot:
            data, sat = slot["block"]
            scaled = (data * self.gain + (1 << 11)) >> 12
            self._at(cycle + 2)["out"] = (np.clip(scaled, SAMPLE_MIN, SAMPLE_MAX), sat)

        # Register updates at the end of the cycle
        diff = self.target_power - self.power
        diff_valid = self.power_valid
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
        if cold_start:
            self.acc = 0
            self.settle_count = 0
        elif update:
            error = (self.diff << ACC_FRAC) - self.acc
            self.acc = min(max(self.acc + (error >> STEP_SHIFT), ACC_MIN), ACC_MAX)
            if abs(error) <= SETTLE_TOLERANCE << ACC_FRAC:
                self.settle_count = min(self.settle_count + 1, SETTLE_BLOCKS)
            else:
                self.settle_count = 0
        self.diff = diff
        self.diff_valid = diff_valid
        return output
