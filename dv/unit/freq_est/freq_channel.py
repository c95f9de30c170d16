"""Block sources for the frequency estimator tests: symbols with offset, ramp and noise, and T/2 samples."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from channel import front_end_taps, rrc_taps  # noqa: E402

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


class SampleChannel:
    """T/2 sample pairs from an RRC-shaped signal (roll-off 0.2) with an offset, noise and the front-end low-pass.

    The signal is built on a grid of FINE points per symbol. Noise enters ahead of the low-pass, which keeps
    its response per symbol at every rate (flat to 0.75 Rs, stopped from Rs). At the lower rates it stands in
    for the front end and the half-band decimators together.
    """

    FINE = 4
    CHUNK = 2048

    def __init__(self, lanes, seed, offset_per_symbol, esn0_db=10.0, amplitude=64.0, modulation=0,
                 sat_probability=0.0):
        self.lanes = lanes
        self.rng = np.random.default_rng(seed)
        self.offset = offset_per_symbol
        self.sigma = np.sqrt(10 ** (-esn0_db / 10)) if esn0_db is not None else 0.0
        self.gain = amplitude * np.sqrt(2) / np.sqrt(1 / self.FINE)
        self.modulation = modulation
        self.sat_probability = sat_probability
        self.shaping = rrc_taps(self.FINE)
        self.front_end = front_end_taps(points_per_full_symbol=self.FINE)
        self.phase = self.rng.uniform(0, 1)
        self.fine_index = 0
        self.tx_history = np.zeros((2, len(self.shaping) - 1), dtype=complex)
        self.rx_history = np.zeros((2, len(self.front_end) - 1), dtype=complex)
        self.pending = np.zeros((2, 0), dtype=complex)

    def _chunk(self):
        count = self.CHUNK
        if self.modulation == 0:
            quadrant = self.rng.integers(0, 4, size=(2, count))
            symbols = np.exp(1j * (np.pi / 4 + quadrant * np.pi / 2))
        else:
            symbols = np.where(self.rng.integers(0, 2, size=(2, count)) == 0, 1.0, -1.0).astype(complex)
        upsampled = np.zeros((2, count * self.FINE), dtype=complex)
        upsampled[:, ::self.FINE] = symbols
        extended = np.concatenate([self.tx_history, upsampled], axis=1)
        shaped = np.stack([np.convolve(extended[p], self.shaping, mode="valid") for p in range(2)])
        self.tx_history = extended[:, -(len(self.shaping) - 1):]
        time = (self.fine_index + np.arange(count * self.FINE)) / self.FINE
        self.fine_index += count * self.FINE
        field = shaped * np.exp(2j * np.pi * (self.phase + self.offset * time))[None, :]
        noise = self.sigma / np.sqrt(2) * (self.rng.standard_normal(field.shape)
                                           + 1j * self.rng.standard_normal(field.shape))
        extended = np.concatenate([self.rx_history, field + noise], axis=1)
        received = np.stack([np.convolve(extended[p], self.front_end, mode="valid") for p in range(2)])
        self.rx_history = extended[:, -(len(self.front_end) - 1):]
        return received[:, ::self.FINE // 2]

    def block(self):
        """One block of T/2 pairs (POLS x LANES x 2 x IQ int) and flags (POLS x LANES)."""
        need = 2 * self.lanes
        while self.pending.shape[1] < need:
            self.pending = np.concatenate([self.pending, self._chunk()], axis=1)
        value = self.gain * self.pending[:, :need]
        self.pending = self.pending[:, need:]
        data = np.stack([np.round(value.real), np.round(value.imag)], axis=-1)
        data = np.clip(data, -512, 511).astype(np.int64).reshape(2, self.lanes, 2, 2)
        flags = np.zeros((2, self.lanes), dtype=np.int64)
        if self.sat_probability > 0:
            sat = self.rng.random((2, self.lanes)) < self.sat_probability
            flags[sat] = 1
            wild = self.rng.integers(-512, 512, size=(2, self.lanes, 2, 2))
            data[sat] = wild[sat]
        return data, flags


def cadence_valid(rate, cycle, rng, bubble_probability):
    """Valid pattern: every cycle at full rate less random bubbles, every 2nd or 4th cycle otherwise."""
    period = {0: 1, 1: 2, 2: 4}[rate]
    if cycle % period:
        return False
    return rng.random() >= bubble_probability
