"""Channel generator: transmit frames through the optical link and the receiver front end to 8-bit ADC codes."""

import dataclasses
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import frame  # noqa: E402

ADC_RATE = 61.44e9
SYMBOL_RATES = {"full": 30.72e9, "half": 15.36e9, "quarter": 7.68e9}
ROLL_OFF = 0.2
FILTER_SPAN = 32
FRONT_END_PASS = 0.75
FRONT_END_STOP = 1.0
FRONT_END_INSET = 0.05
FRONT_END_KAISER = 5.0
FINE_PER_ADC_SAMPLE = 8
FINE_CHUNK = 16384
LANE_NAMES = ("XI", "XQ", "YI", "YQ")


def rrc_taps(oversampling, roll_off=ROLL_OFF, span=FILTER_SPAN):
    """Root-raised-cosine taps over span symbols, unit energy."""
    t = np.arange(-span * oversampling // 2, span * oversampling // 2 + 1) / oversampling
    b = roll_off
    taps = np.empty_like(t)
    for index, x in enumerate(t):
        if abs(x) < 1e-12:
            taps[index] = 1 - b + 4 * b / np.pi
        elif abs(abs(4 * b * x) - 1) < 1e-9:
            taps[index] = b / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * b))
                                            + (1 - 2 / np.pi) * np.cos(np.pi / (4 * b)))
        else:
            taps[index] = (np.sin(np.pi * x * (1 - b)) + 4 * b * x * np.cos(np.pi * x * (1 + b))) / (
                np.pi * x * (1 - (4 * b * x) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def front_end_taps(points_per_full_symbol=2 * FINE_PER_ADC_SAMPLE, span=FILTER_SPAN):
    """Receiver front-end low-pass at unit DC gain, on the fine grid of points_per_full_symbol per full-rate symbol.

    The edges are fixed in hertz at FRONT_END_PASS and FRONT_END_STOP times the full symbol rate, as in a
    real front end, so at the lower rates the filter is wider than the signal and the decimators do the rest.
    """
    # Design the cosine edge 0.05 Rs inside both limits, because the window spreads it by about that
    # much. The result stays within 1e-4 dB up to 0.75 Rs and below -90 dB from Rs on.
    passband = FRONT_END_PASS + FRONT_END_INSET
    stopband = FRONT_END_STOP - FRONT_END_INSET
    center = (passband + stopband) / 2
    excess = (stopband - passband) / 2
    t = np.arange(-span * points_per_full_symbol // 2, span * points_per_full_symbol // 2 + 1) / points_per_full_symbol
    edge = 4 * excess * t
    near_pole = np.abs(np.abs(edge) - 1) < 1e-9
    shaping = np.where(near_pole, np.pi / 4, np.cos(np.pi * edge / 2) / np.where(near_pole, 1, 1 - edge ** 2))
    taps = 2 * center * np.sinc(2 * center * t) * shaping * np.kaiser(len(t), FRONT_END_KAISER)
    return taps / np.sum(taps)


def jones_matrix(theta, phi=0.0, psi=0.0):
    """Unitary Jones matrix from a rotation angle theta and two retardances."""
    rotation = np.array([[np.cos(theta), -np.sin(theta)], [np.sin(theta), np.cos(theta)]])
    return np.diag([np.exp(1j * phi), np.exp(-1j * phi)]) @ rotation @ np.diag([np.exp(1j * psi), np.exp(-1j * psi)])


def pdl_matrix(pdl_db, angle=0.0):
    """PDL element with the given loss ratio along an axis at angle, mean power gain one."""
    ratio = 10 ** (-pdl_db / 10)
    gains = np.sqrt(np.array([2 / (1 + ratio), 2 * ratio / (1 + ratio)]))
    rotation = np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])
    return rotation.T @ np.diag(gains) @ rotation


@dataclasses.dataclass
class Event:
    """A step at a transmit symbol index: phase jump (rad), frequency step (Hz) or new Jones matrix."""
    symbol: int
    kind: str
    value: object


@dataclasses.dataclass
class Fade:
    """Power envelope: ramps down over edge symbols to depth_db, holds, and ramps back over rise symbols.

    A negative depth is a rise in power, which the clipped bursts use.
    """
    start: int
    hold: int
    depth_db: float
    edge: int = 64
    rise: int = None

    @property
    def back(self):
        """First transmit symbol at which the envelope is back at clear sky."""
        return self.start + self.edge + self.hold + (self.edge if self.rise is None else self.rise)


@dataclasses.dataclass
class ChannelConfig:
    rate: str = "full"
    modulation: str = "qpsk"
    snr_db: float = 30.0
    seed: int = 1
    roll_off: float = ROLL_OFF
    # polarization
    jones: np.ndarray = dataclasses.field(default_factory=lambda: np.eye(2, dtype=complex))
    sop_rate: float = 0.0
    sop_axis: tuple = (0.0, 0.0, 1.0)
    pdl_db: float = 0.0
    pdl_angle: float = 0.0
    pdl_before_noise: bool = False
    # carrier
    linewidth_t: float = 0.0
    freq_offset: float = 0.0
    doppler_rate: float = 0.0
    initial_phase: float = 0.0
    # timing
    timing_ppm: float = 0.0
    timing_phase: float = 0.0
    jitter_rms: float = 0.0
    # front end
    skew: tuple = (0.0, 0.0, 0.0, 0.0)
    dc_offset: tuple = (0.0, 0.0, 0.0, 0.0)
    iq_gain: tuple = (0.0, 0.0)
    iq_phase: tuple = (0.0, 0.0)
    loading: float = 4.0
    fades: list = dataclasses.field(default_factory=list)
    events: list = dataclasses.field(default_factory=list)


class Channel:
    """Streams ADC codes (lanes XI, XQ, YI, YQ) for a frame source, in order, sample by sample.

    Times on the transmit side are counted in transmit symbol periods. ADC sample n of lane l is taken
    at transmit time (n - skew[l]) * (1 + ppm) / sps + timing_phase, plus jitter.
    """

    def __init__(self, config, source=None):
        self.config = config
        # one stream per random quantity, so the codes do not depend on how the caller splits its requests
        streams = np.random.SeedSequence(config.seed).spawn(9)
        self.phase_rng = np.random.default_rng(streams[0])
        self.noise_rng = [np.random.default_rng(stream) for stream in streams[1:5]]
        self.jitter_rng = [np.random.default_rng(stream) for stream in streams[5:9]]
        self.source = source or frame.FrameSource(seed=config.seed + 1000, modulation=config.modulation)
        if self.source.modulation != config.modulation:
            raise ValueError(f"frame source sends {self.source.modulation}, channel is set to {config.modulation}")
        self.symbol_rate = SYMBOL_RATES[config.rate]
        self.adc_per_symbol = int(round(ADC_RATE / self.symbol_rate))
        self.oversampling = self.adc_per_symbol * FINE_PER_ADC_SAMPLE
        self.fine_period = 1.0 / (self.symbol_rate * self.oversampling)
        self.taps = rrc_taps(self.oversampling, config.roll_off)
        self.front_end = front_end_taps()
        # Events and fades are placed in transmit symbol time, which the shaping filter delays on the fine grid
        self.shaping_delay = (len(self.taps) - 1) // 2
        self.delay = self.shaping_delay + (len(self.front_end) - 1) // 2
        self.noise_var = 10 ** (-config.snr_db / 10)
        self.sigma_phase = np.sqrt(2 * np.pi * config.linewidth_t / self.oversampling)

        # loading from the clear-sky signal and noise power at the ADC, so the scale ignores fades
        signal_power = np.sum(np.convolve(self.taps, self.front_end) ** 2) / self.oversampling
        noise_power = self.noise_var * np.sum(self.front_end ** 2)
        rms = np.sqrt((signal_power + noise_power) / 2)
        self.scale = 128.0 / (config.loading * rms)

        self.symbols = np.zeros((2, 0), dtype=complex)
        self.symbol_base = 0
        self.tx_history = np.zeros((2, len(self.taps) - 1), dtype=complex)
        self.rx_history = np.zeros((2, len(self.front_end) - 1), dtype=complex)
        self.fine = np.zeros((2, 0), dtype=complex)
        self.fine_base = 0
        self.fine_made = 0
        self.phase = config.initial_phase
        self.adc_index = 0

    # transmit side
    def _more_symbols(self):
        labels = self.source.next_frame()
        return self.source.modulate(labels, len(self.source.frames) - 1)

    def _channel_fine(self, count):
        cfg = self.config
        first = self.fine_made
        index = first + np.arange(count)

        while self.symbols.shape[1] * self.oversampling < count + (first - self.symbol_base * self.oversampling):
            self.symbols = np.concatenate([self.symbols, self._more_symbols()], axis=1)
        start = first // self.oversampling - self.symbol_base
        stop = (first + count + self.oversampling - 1) // self.oversampling - self.symbol_base
        upsampled = np.zeros((2, (stop - start) * self.oversampling), dtype=complex)
        upsampled[:, :: self.oversampling] = self.symbols[:, start:stop]
        offset = first - (start + self.symbol_base) * self.oversampling
        upsampled = upsampled[:, offset:offset + count]
        extended = np.concatenate([self.tx_history, upsampled], axis=1)
        shaped = np.stack([np.convolve(extended[p], self.taps, mode="valid") for p in range(2)])
        self.tx_history = extended[:, -(len(self.taps) - 1):]
        drop = first // self.oversampling + 1 - self.symbol_base - FILTER_SPAN - 2
        if drop > 0:
            self.symbols = self.symbols[:, drop:]
            self.symbol_base += drop

        # jones and sop rotation
        symbol_index = (index - self.shaping_delay) // self.oversampling
        jones = np.broadcast_to(np.asarray(cfg.jones, dtype=complex), (count, 2, 2)).copy()
        for event in sorted(cfg.events, key=lambda item: item.symbol):
            if event.kind == "jones":
                jones[symbol_index >= event.symbol] = np.asarray(event.value)
        if cfg.sop_rate:
            angle = cfg.sop_rate * index * self.fine_period
            axis = np.asarray(cfg.sop_axis, dtype=float)
            axis = axis / np.linalg.norm(axis)
            pauli = np.array([[[1, 0], [0, -1]], [[0, 1], [1, 0]], [[0, -1j], [1j, 0]]])
            generator = np.tensordot(axis, pauli, axes=1)
            sop = (np.cos(angle / 2)[:, None, None] * np.eye(2)
                   - 1j * np.sin(angle / 2)[:, None, None] * generator)
            jones = sop @ jones
        field = np.einsum("kij,jk->ik", jones, shaped)

        # laser phase noise, carrier offset, doppler ramp and steps
        time = index * self.fine_period
        frequency = cfg.freq_offset + cfg.doppler_rate * time
        steps = np.zeros(count)
        for event in cfg.events:
            if event.kind == "freq_step":
                frequency = frequency + event.value * (symbol_index >= event.symbol)
            elif event.kind == "phase_jump":
                at = event.symbol * self.oversampling + self.shaping_delay - first
                if 0 <= at < count:
                    steps[at] += event.value
        increments = (self.sigma_phase * self.phase_rng.standard_normal(count)
                      + 2 * np.pi * frequency * self.fine_period + steps)
        phase = self.phase + np.cumsum(increments)
        self.phase = phase[-1]
        field = field * np.exp(1j * phase)

        if cfg.fades:
            field = field * self._envelope((index - self.shaping_delay) / self.oversampling)[None, :]

        if cfg.pdl_db and cfg.pdl_before_noise:
            field = pdl_matrix(cfg.pdl_db, cfg.pdl_angle) @ field

        # noise at the receiver input
        noise = np.sqrt(self.noise_var / 2) * np.stack(
            [self.noise_rng[2 * p].standard_normal(count) + 1j * self.noise_rng[2 * p + 1].standard_normal(count)
             for p in range(2)])
        field = field + noise

        if cfg.pdl_db and not cfg.pdl_before_noise:
            field = pdl_matrix(cfg.pdl_db, cfg.pdl_angle) @ field

        # front-end low-pass
        extended = np.concatenate([self.rx_history, field], axis=1)
        received = np.stack([np.convolve(extended[p], self.front_end, mode="valid") for p in range(2)])
        self.rx_history = extended[:, -(len(self.front_end) - 1):]
        self.fine_made += count
        return received

    def _ensure_fine(self, last_index):
        if last_index >= self.fine_base + self.fine.shape[1]:
            need = last_index - (self.fine_base + self.fine.shape[1]) + 1
            need = -(-need // FINE_CHUNK) * FINE_CHUNK
            self.fine = np.concatenate([self.fine, self._channel_fine(need)], axis=1)

    def _envelope(self, symbol_time):
        gain_db = np.zeros_like(symbol_time)
        for fade in self.config.fades:
            rise = fade.edge if fade.rise is None else fade.rise
            down = np.clip((symbol_time - fade.start) / max(fade.edge, 1), 0, 1)
            up = np.clip((fade.back - symbol_time) / max(rise, 1), 0, 1)
            gain_db = gain_db - fade.depth_db * np.minimum(down, up)
        return 10 ** (gain_db / 20)

    def samples(self, count):
        """Next count ADC codes per lane, shape (4, count), int8."""
        cfg = self.config
        sample = self.adc_index + np.arange(count)
        ratio = 1.0 + cfg.timing_ppm * 1e-6
        out = np.empty((4, count))
        for lane in range(4):
            when = (sample - cfg.skew[lane]) * ratio / self.adc_per_symbol + cfg.timing_phase
            if cfg.jitter_rms:
                when = when + cfg.jitter_rms * self.symbol_rate * self.jitter_rng[lane].standard_normal(count)
            position = when * self.oversampling + self.delay
            base = np.floor(position).astype(np.int64)
            frac = position - base
            self._ensure_fine(int(base.max()) + 3)
            pol = lane // 2
            offset = base - self.fine_base
            if offset.min() < 1:
                raise ValueError("channel asked for a sample before its history")
            points = [self.fine[pol, offset + k] for k in (-1, 0, 1, 2)]
            weights = (-frac * (frac - 1) * (frac - 2) / 6, (frac + 1) * (frac - 1) * (frac - 2) / 2,
                       -(frac + 1) * frac * (frac - 2) / 2, (frac + 1) * frac * (frac - 1) / 6)
            value = sum(w * p for w, p in zip(weights, points))
            out[lane] = value.real if lane % 2 == 0 else value.imag

        codes = out * self.scale + np.asarray(cfg.dc_offset, dtype=float)[:, None]

        # i/q imbalance on the Q lane of each polarization
        for pol in range(2):
            gain = 1.0 + cfg.iq_gain[pol]
            skew = cfg.iq_phase[pol]
            i_lane, q_lane = codes[2 * pol].copy(), codes[2 * pol + 1].copy()
            codes[2 * pol + 1] = gain * (q_lane * np.cos(skew) + i_lane * np.sin(skew))

        codes = np.clip(np.round(codes), -128, 127).astype(np.int8)

        keep = int(np.floor((sample[0] - max(cfg.skew) - 4) * ratio / self.adc_per_symbol
                            * self.oversampling)) - 64
        if keep > self.fine_base:
            self.fine = self.fine[:, keep - self.fine_base:]
            self.fine_base = keep
        self.adc_index += count
        return codes

    def cycles(self, count, adc_par):
        """Next count cycles of ADC data, shape (count, 4, adc_par)."""
        codes = self.samples(count * adc_par)
        return codes.reshape(4, count, adc_par).transpose(1, 0, 2)

    def symbols_sent(self):
        return len(self.source.frames) * frame.FRAME_LEN


def theory_ber_qpsk(snr_db):
    """Gray-coded QPSK bit error rate at Es/N0 per polarization in dB."""
    from math import erfc, sqrt
    snr = 10 ** (np.asarray(snr_db, dtype=float) / 10)
    return np.vectorize(lambda s: 0.5 * erfc(sqrt(s / 2)))(snr)


def theory_ber_bpsk(snr_db):
    """BPSK bit error rate at Es/N0 per polarization in dB."""
    from math import erfc, sqrt
    snr = 10 ** (np.asarray(snr_db, dtype=float) / 10)
    return np.vectorize(lambda s: 0.5 * erfc(sqrt(s)))(snr)


def theory_ber(snr_db, modulation):
    return theory_ber_qpsk(snr_db) if modulation == "qpsk" else theory_ber_bpsk(snr_db)


def _sent(source, pol):
    return source.map(np.concatenate(source.labels, axis=1))[pol]


def _matched(codes, pol, per_symbol, roll_off=ROLL_OFF, offset=0.0):
    """Matched RRC on one polarization's ADC samples, taken at the symbol instants; offset in Hz is removed first."""
    samples = codes[2 * pol].astype(float) + 1j * codes[2 * pol + 1].astype(float)
    samples = samples * np.exp(-2j * np.pi * offset / ADC_RATE * np.arange(len(samples)))
    return np.convolve(samples, rrc_taps(per_symbol, roll_off), mode="same")[::per_symbol]


def _fit(rx, sent):
    """Complex gain and SNR of rx against the sent symbols, skipping the filter's start-up."""
    rx, sent = rx[FILTER_SPAN:-FILTER_SPAN], sent[FILTER_SPAN:len(rx) - FILTER_SPAN]
    gain = np.vdot(sent, rx) / np.vdot(sent, sent)
    error = rx / gain - sent
    return gain, error, 10 * np.log10(1 / np.mean(np.abs(error) ** 2))


def _self_test():
    # front end flat to 0.75 Rs and closed from Rs on
    taps = front_end_taps()
    grid = np.arange(len(taps)) - len(taps) // 2
    for edge, low, high in ((0.75, -1e-3, 1e-3), (1.0, -400, -80), (4.0, -400, -80)):
        gain = np.abs(np.sum(taps * np.exp(-2j * np.pi * edge * grid / (2 * FINE_PER_ADC_SAMPLE))))
        assert low < 20 * np.log10(gain + 1e-30) < high, (edge, gain)

    # symbol instants of a clean channel carry the symbols after a matched filter
    channel = Channel(ChannelConfig(snr_db=60, loading=6.0, seed=5))
    codes = channel.samples(2 * 8192)
    for pol in range(2):
        _, error, _ = _fit(_matched(codes, pol, 2), _sent(channel.source, pol))
        assert np.max(np.abs(error)) < 0.1

    # SNR is Es/N0 per polarization, seen after a matched filter
    channel = Channel(ChannelConfig(snr_db=10, loading=12.0, seed=6))
    codes = channel.samples(2 * 16384)
    measured = _fit(_matched(codes, 0, 2), _sent(channel.source, 0))[2]
    assert abs(measured - 10) < 0.3, measured

    # fade scales the signal ahead of the noise
    config = ChannelConfig(snr_db=20, loading=6.0, seed=12, fades=[Fade(2000, 4000, 10, edge=16)])
    channel = Channel(config)
    codes = channel.samples(2 * 8192)
    rx, sent = _matched(codes, 0, 2), _sent(channel.source, 0)
    clear = _fit(rx[:1900], sent[:1900])[2]
    faded = _fit(rx[2200:5800], sent[2200:5800])[2]
    assert abs(clear - faded - 10) < 0.5, (clear, faded)

    # wiener phase noise: increment variance over lag symbols is 2 pi linewidth T lag
    channel = Channel(ChannelConfig(snr_db=80, linewidth_t=1e-3, seed=7, loading=6.0))
    rx = _matched(channel.samples(2 * 40000), 0, 2)
    phase = np.unwrap(np.angle(rx * np.conj(_sent(channel.source, 0)[:len(rx)])))
    lag = 100
    variance = np.mean((phase[lag:] - phase[:-lag]) ** 2)
    assert abs(variance / (2 * np.pi * 1e-3 * lag) - 1) < 0.15, variance

    # carrier offset shows as the expected phase slope
    channel = Channel(ChannelConfig(snr_db=80, freq_offset=2e9, seed=8, loading=6.0))
    rx = _matched(channel.samples(2 * 8192), 0, 2)[FILTER_SPAN:]
    sent = _sent(channel.source, 0)[FILTER_SPAN:FILTER_SPAN + len(rx)]
    slope = np.mean(np.diff(np.unwrap(np.angle(rx * np.conj(sent)))))
    assert abs(slope / (2 * np.pi * 2e9 / 30.72e9) - 1) < 0.01, slope

    # clipping at the set loading
    codes = Channel(ChannelConfig(snr_db=12, loading=2.5, seed=9)).samples(200000)
    saturated = np.mean((codes == 127) | (codes == -128))
    assert 1e-4 < saturated < 2e-3, saturated

    # streaming in pieces gives the same codes as one call
    config = ChannelConfig(snr_db=15, linewidth_t=5e-5, freq_offset=2e9, pdl_db=3, timing_ppm=50,
                           jones=jones_matrix(0.3, 0.2, 0.1), skew=(0, 1.25, 3, 0.5), seed=10,
                           events=[Event(700, "phase_jump", np.pi / 2)], fades=[Fade(500, 100, 10)])
    whole = Channel(config).samples(3000)
    pieces = Channel(config)
    split = np.concatenate([pieces.samples(1000), pieces.samples(500), pieces.samples(1500)], axis=1)
    assert np.array_equal(whole, split)

    # lower rates run at 4 and 8 ADC samples per symbol, the front end passes them at 2.5 GHz
    for rate, per in (("half", 4), ("quarter", 8)):
        channel = Channel(ChannelConfig(rate=rate, snr_db=60, loading=6.0, seed=11))
        _, error, _ = _fit(_matched(channel.samples(per * 1024), 0, per), _sent(channel.source, 0))
        assert np.max(np.abs(error)) < 0.1
        channel = Channel(ChannelConfig(rate=rate, snr_db=60, loading=6.0, seed=11, freq_offset=2.5e9))
        rx = _matched(channel.samples(per * 1024), 0, per, offset=2.5e9)
        assert _fit(rx, _sent(channel.source, 0))[2] > 30

    # Es/N0 holds at the lower rates too, where the front end lets in two and four times the noise band
    for rate, per in (("half", 4), ("quarter", 8)):
        channel = Channel(ChannelConfig(rate=rate, snr_db=10, loading=12.0, seed=13))
        measured = _fit(_matched(channel.samples(per * 16384), 0, per), _sent(channel.source, 0))[2]
        assert abs(measured - 10) < 0.3, (rate, measured)

    # BPSK sends b1 on the in-phase axis at unit energy, and its theory needs 3 dB less than QPSK
    channel = Channel(ChannelConfig(modulation="bpsk", snr_db=60, loading=6.0, seed=14))
    _, error, _ = _fit(_matched(channel.samples(2 * 4096), 1, 2), _sent(channel.source, 1))
    assert np.max(np.abs(error)) < 0.1 and np.all(np.isin(_sent(channel.source, 1).real, (-1, 1)))
    assert abs(theory_ber_bpsk(6.79) - 1e-3) < 2e-5 and abs(theory_ber_qpsk(9.80) - 1e-3) < 2e-5
    try:
        Channel(ChannelConfig(modulation="bpsk"), frame.FrameSource(seed=1))
    except ValueError:
        pass
    else:
        raise AssertionError("a QPSK source was taken by a BPSK channel")


def test_channel():
    _self_test()


if __name__ == "__main__":
    _self_test()
    print("channel: ok")
