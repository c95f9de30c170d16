"""Bit-exact model of the monitor's noise variance and LLR scale, from its specification section."""

import math

PHASE_W = 10
QUARTER = [round(127 * math.cos(2 * math.pi * k / 256)) for k in range(65)]
MEAN_FRAC = 8
AMPLITUDE_FRAC = 6
SCALE_LOG2 = 9
RECIP = [round(1024 / m) for m in range(16, 32)]


def cos256(index):
    index %= 256
    step = index % 64
    quadrant = index // 64
    if quadrant == 0:
        return QUARTER[step]
    if quadrant == 1:
        return -QUARTER[64 - step]
    if quadrant == 2:
        return -QUARTER[step]
    return QUARTER[64 - step]


def rotate_back(re, im, phase):
    """Turn a symbol back by its phase estimate, as the monitor does (8-bit phase, gain 127/128)."""
    index = ((phase + 2) % 1024) >> 2
    c = cos256(index)
    d = -cos256(index - 64)
    k1 = c * (re + im)
    k2 = re * (d - c)
    k3 = im * (c + d)
    return (k1 - k3 + 64) >> 7, (k1 + k2 + 64) >> 7


class NoiseModel:
    def __init__(self, lanes=4, window_log2=8):
        self.lanes = lanes
        self.window_log2 = window_log2
        self.log2n = window_log2 + int(math.log2(lanes))
        self.count = 0
        self.sum_amplitude = 0
        self.sum_energy = 0
        self.results = []
        self.amplitudes = []

    def block(self, symbols, phases, bpsk=False):
        """One valid, unskipped block: lists of (re, im) and phases of the sampled lanes."""
        amplitude = energy = 0
        for (re, im), phase in zip(symbols, phases):
            x, y = rotate_back(re, im, phase)
            if bpsk:
                amplitude += 2 * abs(x)
                energy += 2 * x * x
            else:
                amplitude += abs(x) + abs(y)
                energy += x * x + y * y
        self.sum_amplitude += amplitude
        self.sum_energy += energy
        self.count += 1
        if self.count == 1 << self.window_log2:
            self.results.append(self.finish(self.sum_amplitude, self.sum_energy))
            self.count = self.sum_amplitude = self.sum_energy = 0

    def finish(self, total_amplitude, total_energy):
        mean = total_amplitude >> (self.log2n + 1 - MEAN_FRAC)
        mean_square = total_energy << (2 * MEAN_FRAC - self.log2n - 1)
        variance = max(mean_square - mean * mean, 0)
        self.amplitudes.append(min(mean >> (MEAN_FRAC - AMPLITUDE_FRAC), 0xFFFF))
        noise_var = min(variance >> (2 * MEAN_FRAC), 0xFFFF)
        if variance == 0:
            return noise_var, 255
        position = variance.bit_length() - 1
        mantissa = (variance >> (position - 4)) & 0xF if position >= 4 else (variance << (4 - position)) & 0xF
        product = mean * RECIP[mantissa]
        unity = SCALE_LOG2 + MEAN_FRAC - 6
        if position <= unity:
            scaled = product << (unity - position)
        else:
            scaled = (product + (1 << (position - unity - 1))) >> (position - unity)
        return noise_var, min(scaled, 255)
