"""T/2 sample stream of a dual-polarization QPSK or BPSK signal through a Jones matrix with PDL, and DD errors."""

import numpy as np

SAMPLE_MAX = 511
DECISION_RADIUS = 256


def raised_cosine(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t) * np.cos(np.pi * beta * t)
    den = 1.0 - (2.0 * beta * t) ** 2
    edge = np.abs(den) < 1e-9
    out = np.where(edge, np.pi / 4.0 * np.sinc(1.0 / (2.0 * beta)), out / np.where(edge, 1.0, den))
    return out


def jones(rng, pdl_db):
    """Random unitary, PDL along a random axis, random unitary."""
    def unitary():
        a = rng.standard_normal(2) + 1j * rng.standard_normal(2)
        a /= np.linalg.norm(a)
        phase = np.exp(1j * rng.uniform(0, 2 * np.pi))
        return phase * np.array([[a[0], a[1]], [-np.conj(a[1]), np.conj(a[0])]])
    loss = np.diag([1.0, 10.0 ** (-pdl_db / 20.0)])
    return unitary() @ loss @ unitary()


class Channel:
    def __init__(self, rng, matrix=None, snr_db=30.0, amplitude=100.0, beta=0.2, span=8, bpsk=False,
                 offset=0.0):
        self.rng = rng
        self.bpsk = bpsk
        self.offset = offset
        self.sample_count = 0
        self.matrix = np.eye(2) if matrix is None else matrix
        self.snr_db = snr_db
        self.amplitude = amplitude
        self.beta = beta
        self.span = span
        self.tail = np.zeros((2, 2 * span), dtype=complex)

    def symbols(self, count):
        if self.bpsk:
            return (2.0 * self.rng.integers(0, 2, size=(2, count)) - 1.0).astype(complex)
        bits = self.rng.integers(0, 4, size=(2, count))
        return np.exp(1j * (np.pi / 4 + bits * np.pi / 2))

    def samples(self, count):
        """Return 2*count T/2 samples per polarization and the transmitted symbols."""
        sym = self.symbols(count)
        span = self.span
        full = np.concatenate([self.tail, sym], axis=1)
        self.tail = full[:, -2 * span:]
        out = np.zeros((2, 2 * count), dtype=complex)
        taps0 = raised_cosine(np.arange(-span, span + 1), self.beta)
        taps1 = raised_cosine(np.arange(-span, span + 1) + 0.5, self.beta)
        for p in range(2):
            on_time = np.convolve(full[p], taps0, mode='full')
            half = np.convolve(full[p], taps1, mode='full')
            start = 2 * span
            out[p, 0::2] = on_time[start:start + count]
            out[p, 1::2] = half[start:start + count]
        mixed = self.matrix @ out
        if self.offset:
            # Carrier offset in radians per symbol, continuous across calls
            index = self.sample_count + np.arange(2 * count)
            mixed = mixed * np.exp(0.5j * self.offset * index)[None, :]
        self.sample_count += 2 * count
        noise_rms = np.sqrt(10.0 ** (-self.snr_db / 10.0) / 2.0)
        mixed += noise_rms * (self.rng.standard_normal(mixed.shape) + 1j * self.rng.standard_normal(mixed.shape))
        scaled = mixed * self.amplitude
        re = np.clip(np.round(scaled.real), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
        im = np.clip(np.round(scaled.imag), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
        return np.stack([re, im], axis=-1), full[:, span:span + count]


def dd_errors(y, phase):
    """Decision-directed error as the cpe forms it, for a known carrier phase per polarization."""
    z = (y[..., 0] + 1j * y[..., 1]) * np.exp(-1j * phase)[:, None]
    d = DECISION_RADIUS * np.exp(1j * (np.pi / 4 + np.pi / 2 * np.floor(np.angle(z * np.exp(-1j * np.pi / 4)) / (np.pi / 2) + 0.5)))
    err = d * np.exp(1j * phase)[:, None] - (y[..., 0] + 1j * y[..., 1])
    out = np.stack([np.round(err.real), np.round(err.imag)], axis=-1)
    return np.clip(out, -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)


def dd_errors_bpsk(y, phase):
    """BPSK decision-directed error: the decision lies on the real axis of the carrier phase."""
    z = (y[..., 0] + 1j * y[..., 1]) * np.exp(-1j * phase)[:, None]
    d = DECISION_RADIUS * np.where(z.real >= 0, 1.0, -1.0)
    err = d * np.exp(1j * phase)[:, None] - (y[..., 0] + 1j * y[..., 1])
    out = np.stack([np.round(err.real), np.round(err.imag)], axis=-1)
    return np.clip(out, -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
