"""Sample blocks for the timing-recovery testbench: RRC-shaped dual-polarization QPSK at 2 samples per symbol."""

import numpy as np

SAMPLE_MAX = 511
SAMPLE_MIN = -512


def raised_cosine(t, beta):
    """Raised-cosine pulse (RRC at both ends) at time t in symbols."""
    t = np.asarray(t, dtype=np.float64)
    out = np.sinc(t) * np.cos(np.pi * beta * t)
    denom = 1.0 - (2.0 * beta * t) ** 2
    near = np.abs(denom) < 1e-8
    out = np.where(near, np.pi / 4.0 * np.sinc(1.0 / (2.0 * beta)), out / np.where(near, 1.0, denom))
    return out


class QpskSource:
    """Continuous-time QPSK of both polarizations, sampled at chosen instants.

    Sample m is taken at symbol time (m / 2) * (1 + ppm * 1e-6) + delay + jitter(m), so a positive ppm
    means the transmit symbol clock runs fast against the ADC clock. A carrier offset, in turns per symbol,
    rotates both polarizations.
    """

    def __init__(self, rng, ppm=0.0, delay=0.0, jitter=0.0, jitter_period=5000.0, noise_rms=0.0,
                 amplitude=110.0, beta=0.2, span=12, clip=SAMPLE_MAX, carrier=0.0):
        self.rng = rng
        self.ppm = ppm
        self.delay = delay
        self.jitter = jitter
        self.jitter_period = jitter_period
        self.noise_rms = noise_rms
        self.amplitude = amplitude
        self.beta = beta
        self.span = span
        self.clip = clip
        self.carrier = carrier
        self.symbols = np.zeros((2, 0), dtype=np.complex128)
        self.sample_index = 0

    def _symbols_upto(self, count):
        if count > self.symbols.shape[1]:
            extra = count - self.symbols.shape[1] + 4096
            bits = self.rng.integers(0, 2, size=(2, extra, 2))
            new = ((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1])) / np.sqrt(2.0)
            self.symbols = np.concatenate([self.symbols, new], axis=1)

    def samples(self, count):
        """Next count samples as int arrays (4, count) in XI, XQ, YI, YQ order, and their sat flags."""
        m = np.arange(self.sample_index, self.sample_index + count, dtype=np.float64)
        self.sample_index += count
        t = 0.5 * m * (1.0 + self.ppm * 1e-6) + self.delay + self.span
        if self.jitter:
            t = t + self.jitter * np.sin(2.0 * np.pi * m / self.jitter_period)
        k0 = np.floor(t).astype(np.int64)
        self._symbols_upto(int(k0.max()) + self.span + 2)
        out = np.zeros((2, count), dtype=np.complex128)
        for offset in range(-self.span, self.span + 1):
            k = k0 + offset
            pulse = raised_cosine(t - k, self.beta)
            out += self.symbols[:, k] * pulse[None, :]
        out *= self.amplitude * np.sqrt(2.0)
        if self.carrier:
            out *= np.exp(2j * np.pi * self.carrier * t)[None, :]
        if self.noise_rms:
            out += self.noise_rms * (self.rng.standard_normal(out.shape) + 1j * self.rng.standard_normal(out.shape))
        real = np.stack([out[0].real, out[0].imag, out[1].real, out[1].imag])
        code = np.round(real).astype(np.int64)
        sat = (code >= self.clip) | (code <= -self.clip - 1)
        code = np.clip(code, -self.clip - 1, self.clip)
        return code, sat
