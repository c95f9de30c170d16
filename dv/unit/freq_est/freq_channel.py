"""Symbol-block source for the frequency estimator tests: QPSK or BPSK with offset, ramp and noise."""

import numpy as np

CLOCK_HZ = 480e6
SYMBOL_RATES = {0: 30.72e9, 1: 15.36e9, 2: 7.68e9}


class Channel:
    def __init__(self, lanes, seed, offset_hz=0.0, ramp_hz_per_s=0.0, esn0_db=12.0, amplitude=160.0,
                 rate=0, modulation=0, sat_probability=0.0):
        self.lanes = lanes
        self.rng = np.random.default_rng(seed)
        self.symbol_rate = SYMBOL_RATES[rate]
        self.offset = offset_hz / self.symbol_rate
        self.ramp = ramp_hz_per_s / CLOCK_HZ / self.symbol_rate
        self.sigma = amplitude / np.sqrt(2 * 10 ** (esn0_db / 10)) if esn0_db is not None else 0.0
        self.amplitude = amplitude
        self.modulation = modulation
        self.sat_probability = sat_probability
        self.phase = self.rng.uniform(0, 1)
        self.cycle = 0

    def frequency(self):
        """True offset in turns per symbol at the current cycle."""
        return self.offset + self.ramp * self.cycle

    def tick(self):
        self.cycle += 1

    def block(self):
        """One block of symbols (POLS x LANES x IQ int) and flags (POLS x LANES)."""
        lanes = self.lanes
        step = self.frequency()
        phases = self.phase + step * np.arange(1, lanes + 1)
        self.phase = phases[-1] % 1.0
        if self.modulation == 0:
            quadrant = self.rng.integers(0, 4, size=(2, lanes))
            symbol = np.exp(1j * (np.pi / 4 + quadrant * np.pi / 2))
        else:
            symbol = np.where(self.rng.integers(0, 2, size=(2, lanes)) == 0, 1.0, -1.0).astype(complex)
        value = self.amplitude * symbol * np.exp(2j * np.pi * phases)[None, :]
        value = value + self.sigma * (self.rng.standard_normal((2, lanes)) + 1j * self.rng.standard_normal((2, lanes)))
        data = np.stack([np.round(value.real), np.round(value.imag)], axis=-1)
        data = np.clip(data, -512, 511).astype(np.int64)
        flags = np.zeros((2, lanes), dtype=np.int64)
        if self.sat_probability > 0:
            sat = self.rng.random((2, lanes)) < self.sat_probability
            flags[sat] = 1
            wild = self.rng.integers(-512, 512, size=(2, lanes, 2))
            data[sat] = wild[sat]
        return data, flags


def cadence_valid(rate, cycle, rng, bubble_probability):
    """Valid pattern: every cycle at full rate less random bubbles, every 2nd or 4th cycle otherwise."""
    period = {0: 1, 1: 2, 2: 4}[rate]
    if cycle % period:
        return False
    return rng.random() >= bubble_probability
