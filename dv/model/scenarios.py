"""Slip and lock-quality stimulus at chosen pilots of a transmit frame, and the checks of what comes out."""

import dataclasses
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import channel  # noqa: E402
import frame  # noqa: E402
import pilots  # noqa: E402

QUARTER = np.pi / 2
POINTS = frame.PILOTS + 1
# alternating offsets make every window of the burst sum to zero, far from either limit
BURST_OFFSETS = (1, 3)
BURST_LENGTH = 10
ISOLATED_PERIOD = 8
ISOLATED_PHASES = (1, 3)


@dataclasses.dataclass
class Scenario:
    """Stimulus in transmit frame `frame`: a phase jump ahead of pilot `jump_pilot` and extra pilot rotations.

    With exact set, the erased intervals of the frame and the one after it must be exactly those the pilot
    rules predict from the clean pilot angles. Otherwise the prediction is a lower bound, for runs whose
    noise adds pilot errors of its own.
    """
    name: str
    frame: int
    jump_pilot: int = None
    jump: float = 0.0
    rotations: dict = dataclasses.field(default_factory=dict)
    exact: bool = True

    def angles(self):
        """Clean angle errors of the frame before, this frame, the frame after and its closing word."""
        angles = np.zeros(3 * POINTS + 1)
        if self.jump_pilot is not None:
            angles[POINTS + 1 + self.jump_pilot:] += self.jump
        for pilot, angle in self.rotations.items():
            angles[POINTS + 1 + pilot] += angle
        return angles

    def rules(self):
        return pilots.run(self.angles(), frame_points=POINTS, leaning=True)

    def expected(self, offset):
        """Intervals that the rules erase in the frame `offset` frames after this one (0 or 1).

        Both outputs read the same clean angles, so a disagreeing pilot at which the correction changes, and
        stays at the next pilot, is a jump on that pilot on both outputs and keeps the interval after it.
        """
        rules = self.rules()
        points = rules.points
        disagrees = np.array([point.disagrees or point.leans or point.unvouched for point in points])
        correction = np.array([point.correction for point in points])
        change = np.mod(np.diff(correction, prepend=correction[0]), 4)
        upcoming = np.append(change[1:], 0)
        opens = disagrees & ~((change != 0) & (upcoming == 0))
        suspect = np.array([point.suspect for point in points])
        erased = (opens[:-1] | disagrees[1:] | suspect[:-1] | suspect[1:] | (correction[:-1] != correction[1:])
                  | (rules.erased() & ~(disagrees[:-1] | disagrees[1:])))
        first = (1 + offset) * POINTS + 1
        return [k for k in range(frame.PILOTS) if erased[first + k]]

    @property
    def slip(self):
        return bool(self.rules().slips)

    @property
    def lock_loss(self):
        return bool(self.rules().lock_lost_at)


def _jump(link_config, scenario, pilot, angle):
    scenario.jump_pilot = pilot
    scenario.jump = angle
    symbol = scenario.frame * frame.FRAME_LEN + frame.PILOT_POSITIONS[pilot] - frame.PILOT_SPACING // 2
    link_config.events.append(channel.Event(int(symbol), "phase_jump", angle))


def _rotate(source, scenario, pilot, angle):
    scenario.rotations[pilot] = angle
    for pol in range(2):
        source.pilot_rotation[(scenario.frame, pol, pilot)] = angle


def pi_slip(link_config, source, frame_index, pilot=40):
    """Half-turn jump whose first two pilots carry +0.25 and -0.25 rad, so their errors wrap to both signs."""
    scenario = Scenario("pi_slip", frame_index)
    _jump(link_config, scenario, pilot, np.pi)
    _rotate(source, scenario, pilot, 0.25)
    _rotate(source, scenario, pilot + 1, -0.25)
    return scenario


def quarter_slip_edge(link_config, source, frame_index, pilot=40):
    """Quarter-turn jump whose first pilot sits 0.6 rad short of it, about as far inside the decision edge as below
    the strong limit, so that it vouches for neither of its intervals, and whose second sits 0.3 rad short."""
    scenario = Scenario("quarter_slip_edge", frame_index)
    _jump(link_config, scenario, pilot, QUARTER)
    _rotate(source, scenario, pilot, -0.6)
    _rotate(source, scenario, pilot + 1, -0.3)
    return scenario


def noise_on_second_pilot(link_config, source, frame_index, pilot=40):
    """Quarter-turn jump whose second pilot reads offset 0 (0.6 rad past the old correction)."""
    scenario = Scenario("noise_on_second_pilot", frame_index)
    _jump(link_config, scenario, pilot, QUARTER)
    _rotate(source, scenario, pilot + 1, 0.6 - QUARTER)
    return scenario


def window_slides(link_config, source, frame_index, pilot=40):
    """A pilot 1.0 rad off two pilots ahead of a quarter-turn jump opens a window that slides onto the jump."""
    scenario = Scenario("window_slides", frame_index)
    _rotate(source, scenario, pilot - 2, 1.0)
    _jump(link_config, scenario, pilot, QUARTER)
    return scenario


def frame_end_slip(link_config, source, frame_index, pilot=124):
    """Quarter-turn jump ahead of pilot 124: the window is still open at the next training word, which decides it."""
    scenario = Scenario("frame_end_slip", frame_index)
    _jump(link_config, scenario, pilot, QUARTER)
    return scenario


def suspect_exit(link_config, source, frame_index, first=30):
    """Wrong pilots 30 and 32: suspect from the second until only one of the last 16 is unexplained."""
    scenario = Scenario("suspect_exit", frame_index)
    _rotate(source, scenario, first, QUARTER)
    _rotate(source, scenario, first + 2, 3 * QUARTER)
    return scenario


def isolated_errors(link_config, source, frame_index, first=8, last=118):
    """Two wrong pilots in every eight, never neighbours: suspect, never a slip or loss of lock."""
    scenario = Scenario("isolated_errors", frame_index, exact=False)
    for pilot in range(first, last):
        if pilot % ISOLATED_PERIOD in ISOLATED_PHASES:
            _rotate(source, scenario, pilot, (1 + pilot % 3) * QUARTER)
    return scenario


def burst(link_config, source, frame_index, pilot=40):
    """Ten wrong pilots in a row: every window slides, and the eighth unexplained pilot ends the lock."""
    scenario = Scenario("burst", frame_index, exact=False)
    for number in range(BURST_LENGTH):
        _rotate(source, scenario, pilot + number, BURST_OFFSETS[number % 2] * QUARTER)
    return scenario


def interval_erasure(erasure):
    """Share of erased payload symbols of each of the 126 pilot intervals of one frame."""
    return np.bincount(frame.PAYLOAD_INTERVAL, weights=erasure.astype(float), minlength=frame.PILOTS) / (
        frame.PILOT_SPACING - 1)


def _erased(score, index):
    if index not in score.frame_index:
        return None
    share = interval_erasure(score.erasures[score.frame_index.index(index)])
    return [k for k in range(frame.PILOTS) if share[k] > 0.99]


def check(scenario, scores):
    """Failures of the erasure rules for one scenario, from the FEC-side scores of both polarizations."""
    failures = []
    frames = (0,) if scenario.lock_loss else (0, 1)
    for pol, score in enumerate(scores):
        if score.rotated_spans:
            failures.append(f"{scenario.name}: pol {pol} has {score.rotated_spans} rotated spans left unerased")
        for offset in frames:
            seen = _erased(score, scenario.frame + offset)
            expected = scenario.expected(offset)
            if seen is None:
                failures.append(f"{scenario.name}: pol {pol} never delivered transmit frame {scenario.frame + offset}")
                continue
            missing = sorted(set(expected) - set(seen))
            extra = sorted(set(seen) - set(expected))
            if missing:
                failures.append(f"{scenario.name}: pol {pol} frame +{offset} left intervals {missing} unerased")
            if scenario.exact and extra:
                failures.append(f"{scenario.name}: pol {pol} frame +{offset} erased intervals {extra}, "
                                f"expected only {expected}")
    return failures


PLAN = (pi_slip, quarter_slip_edge, noise_on_second_pilot, window_slides, frame_end_slip, suspect_exit, burst,
        isolated_errors)


# Fades, acquisition and polarization: link events placed in transmit symbol time

# loss-of-signal defaults of the registers (CFG_LOS, CFG_LOS_FLOOR)
LOS_DROP = 16
LOS_BLOCKS = 16
LOS_FLOOR = 64
LOS_RETURN = 16
RETURN_BLOCKS = 4
# power of a saturated sample (10-bit full scale squared) and the scale of an 8-bit code at ingest
SATURATED_SQUARE = 2 ** 18
CODE_TO_SAMPLE = 4
DEEP_FADE_DB = 30.0
BURST_GAIN_DB = 40.0
DOPPLER_STEP_HZ = 20e6
DOPPLER_RAMP_HZ_PER_S = 100e6
SOP_RATE_RAD_PER_S = 0.5e6
TRACKING_PDL_DB = 3.0
# requirement targets in cycles of the full build; the reduced build scales them as the supervisor
# scales its timeouts
FADE_RETURN_CYCLES = 4096
COLD_LOCK_CYCLES = 32768
FULL_ADC_PAR = 128
GRADUAL_FADE_CYCLES = 48000
FFT_POINTS = 256


def timeout_scale(adc_par):
    """2^TIMEOUT_SHIFT of the supervisor: 1 in the full build and 8 in the reduced one."""
    return FULL_ADC_PAR // adc_par


def symbols_per_cycle(adc_par):
    return adc_par // 2


def fft_bin_edge(bin_index, symbol_rate=channel.SYMBOL_RATES["full"]):
    """Offset halfway between two bins of the 256-point fourth-power FFT over one symbol per point.

    The fourth power multiplies the offset by four, so one bin is Rs/1024 of carrier offset.
    """
    return (bin_index + 0.5) * symbol_rate / (4 * FFT_POINTS)


def random_jones(rng):
    """Jones matrix uniform on the Poincaré sphere, with a random common phase left to the phase events."""
    axis = rng.standard_normal(3)
    axis /= np.linalg.norm(axis)
    theta = np.arccos(axis[2]) / 2
    retardance = np.arctan2(axis[1], axis[0]) / 2
    return channel.jones_matrix(theta, retardance, rng.uniform(-np.pi, np.pi))


# The 45-degree mixture with a real rotation: every output holds both sources at equal power and their
# crosstalk constellation is symmetric, so the averaged correlation with the decisions is identity
# (chapter 5.7 of the reference, figure 5.2). The same mixture with an eighth-turn retardance has the
# same power split but no such symmetry, and is the singular start.
FALSE_LOCK_JONES = channel.jones_matrix(np.pi / 4)
SINGULAR_JONES = channel.jones_matrix(np.pi / 4, 0.0, np.pi / 8)


@dataclasses.dataclass
class LinkEvent:
    """A fade or a polarization event in the channel, with what the tests expect of it.

    start and back are transmit symbols: the envelope leaves clear sky at start and is back at back.
    clipped holds the transmit symbols of a full-scale burst as (first, stop).
    """
    name: str
    start: int
    back: int
    loss_of_signal: bool = True
    clipped: tuple = None
    steps: list = dataclasses.field(default_factory=list)

    @property
    def bound_full(self):
        return FADE_RETURN_CYCLES if self.loss_of_signal else COLD_LOCK_CYCLES


def _after_fade(link_config, symbol, rng, doppler_hz, jones=None):
    """Doppler step, new polarization and new phase, all at one symbol inside the fade."""
    jones = random_jones(rng) if jones is None else jones
    steps = [channel.Event(symbol, "freq_step", doppler_hz), channel.Event(symbol, "jones", jones),
             channel.Event(symbol, "phase_jump", rng.uniform(-np.pi, np.pi))]
    link_config.events.extend(steps)
    return steps


def abrupt_fade(link_config, at, adc_par, seed=1, doppler_hz=DOPPLER_STEP_HZ):
    """A 30 dB fade of 64 blocks with 2-symbol edges, Doppler step, new polarization and phase inside."""
    rng = np.random.default_rng(seed)
    hold = 4 * LOS_BLOCKS * adc_par // 2
    fade = channel.Fade(at, hold, DEEP_FADE_DB, edge=2)
    link_config.fades.append(fade)
    steps = _after_fade(link_config, at + hold // 2, rng, doppler_hz)
    return LinkEvent("abrupt_fade", at, fade.back, steps=steps)


def gradual_fade(link_config, at, adc_par, seed=2, doppler_hz=-DOPPLER_STEP_HZ):
    """The signal sinks 10 dB over 48,000 cycles (from Es/N0 10 dB to 0 dB), holds and returns at once.

    The return brings a Doppler step, a new polarization and a new phase.
    """
    rng = np.random.default_rng(seed)
    edge = GRADUAL_FADE_CYCLES * symbols_per_cycle(adc_par)
    hold = 4 * LOS_BLOCKS * adc_par // 2
    fade = channel.Fade(at, hold, 10.0, edge=edge, rise=2)
    link_config.fades.append(fade)
    steps = _after_fade(link_config, at + edge + hold // 2, rng, doppler_hz)
    return LinkEvent("gradual_fade", at, fade.back, steps=steps)


def short_fade(link_config, at, adc_par, seed=3):
    """A 30 dB fade four blocks shorter than the loss-of-signal window that returns rotated 45 degrees."""
    rng = np.random.default_rng(seed)
    hold = (LOS_BLOCKS - 4) * adc_par // 2
    fade = channel.Fade(at, hold, DEEP_FADE_DB, edge=2)
    link_config.fades.append(fade)
    jones = channel.jones_matrix(np.pi / 4) @ np.asarray(link_config.jones)
    steps = _after_fade(link_config, at + hold // 2, rng, 0.0, jones)
    return LinkEvent("short_fade", at, fade.back, loss_of_signal=False, steps=steps)


def false_lock_step(link_config, at):
    """In lock, the polarization jumps by the identity-K mixture, with no fade and no power change."""
    jones = FALSE_LOCK_JONES @ np.asarray(link_config.jones)
    step = channel.Event(at, "jones", jones)
    link_config.events.append(step)
    return LinkEvent("false_lock_step", at, at, loss_of_signal=False, steps=[step])


def clipped_burst_on_return(link_config, at, adc_par):
    """A 30 dB fade that returns through a full-scale burst of 8 blocks before the clear-sky level."""
    hold = 4 * LOS_BLOCKS * adc_par // 2
    fade = channel.Fade(at, hold, DEEP_FADE_DB, edge=2)
    burst_blocks = 8 * adc_par // 2
    burst = channel.Fade(fade.back - 1, burst_blocks, -BURST_GAIN_DB, edge=1)
    link_config.fades.extend([fade, burst])
    return LinkEvent("clipped_burst_on_return", at, burst.back, clipped=(burst.start, burst.back))


def clipped_burst_before_dip(link_config, at, adc_par):
    """In lock, a full-scale burst of 4 blocks runs straight into a 30 dB dip shorter than the window."""
    burst = channel.Fade(at, 4 * adc_par // 2, -BURST_GAIN_DB, edge=1)
    dip = channel.Fade(burst.back - 1, (LOS_BLOCKS - 6) * adc_par // 2, DEEP_FADE_DB, edge=2)
    link_config.fades.extend([burst, dip])
    return LinkEvent("clipped_burst_before_dip", at, dip.back, loss_of_signal=False,
                     clipped=(burst.start, burst.back))


def block_power(codes, adc_par):
    """Power of every ADC block in the format of the specification, and whether it held a saturated sample."""
    blocks = codes.shape[1] // adc_par
    samples = codes[:, : blocks * adc_par].reshape(4, blocks, adc_par).astype(np.int64)
    saturated = (samples == -128) | (samples == 127)
    squares = np.where(saturated, SATURATED_SQUARE, (CODE_TO_SAMPLE * samples) ** 2)
    mean = squares.sum(axis=(0, 2)) / (4 * adc_par)
    power = np.where(mean >= 1, np.round(16 * np.log2(np.maximum(mean, 1))), 0)
    return np.clip(power, 0, 511).astype(int), saturated.any(axis=(0, 2))


def fade_spans(power, saturated, reference, drop=LOS_DROP, blocks=LOS_BLOCKS, floor=LOS_FLOOR, back=LOS_RETURN,
               locked=True):
    """Loss-of-signal rule of the supervisor on block powers from lock on, starting from a reference.

    Returns the first and last block of every fade (the last is None while the fade lasts) and the longest
    run of low blocks outside a fade. Before the first fade the reference follows clean blocks at or above
    the threshold, as in lock, or with locked false only moves up, as after a loss of lock. After a return
    it is the first clean block and then follows clean blocks both ways, as until lock. A fade returns at
    back above its noise floor, the lowest value of a 1/16 filter of its clean blocks (in 1/16 steps,
    rounded down, as the supervisor keeps it), and at the floor register. The filter starts from a 1/4
    filter of the low run that declared the fade.
    """
    spans, longest, run = [], 0, 0
    fading, returned, high, level, lowest, run_level = False, False, 0, 0, 0, 0
    for index, (value, sat) in enumerate(zip(power, saturated)):
        if fading:
            high = high + 1 if value >= lowest + back and value >= floor else 0
            lowest = min(lowest, level >> 4)
            if not sat:
                level += ((int(value) << 4) - level) >> 4
            if high >= RETURN_BLOCKS:
                fading, returned, reference = False, True, None if sat else float(value)
                spans[-1] = (spans[-1][0], index)
            continue
        if reference is None and not sat:
            reference = float(value)
        threshold = floor if reference is None else max(floor, int(reference) - drop)
        if value < threshold:
            run_level = int(value) << 4 if run == 0 else run_level + (((int(value) << 4) - run_level) >> 2)
        run = run + 1 if value < threshold else 0
        longest = max(longest, run)
        if run >= blocks:
            spans.append((index, None))
            fading, high, run, level, lowest = True, 0, 0, run_level, run_level >> 4
        elif reference is not None and not sat and (returned or (value >= threshold and (locked or value > reference))):
            reference += np.floor(value - reference) / 16
    return spans, longest


def loss_of_signal(power, saturated, reference, locked=True, **rule):
    """Blocks at which the loss-of-signal rule declares a fade, and the longest run of low blocks outside one."""
    spans, longest = fade_spans(power, saturated, reference, locked=locked, **rule)
    return [start for start, _ in spans], longest


def correlation_matrix(matrix, snr_db=30.0, count=40000, seed=5):
    """Averaged correlation K = <y d^H> of QPSK sources through matrix, each output's phase taken from its
    fourth power and its decisions its own, normalized to the mean of the diagonal."""
    rng = np.random.default_rng(seed)
    sent = frame.map_qpsk(rng.integers(0, 4, size=(2, count)))
    noise = np.sqrt(10 ** (-snr_db / 10) / 2) * (rng.standard_normal((2, count)) + 1j * rng.standard_normal((2, count)))
    output = np.asarray(matrix) @ sent + noise
    output *= np.exp(-1j * np.angle(np.sum(output ** 4, axis=1, keepdims=True)) / 4)
    decisions = frame.map_qpsk(frame.QUADRANT_TO_GRAY[frame.quadrant_of(output)])
    correlation = output @ decisions.conj().T / count
    return correlation / np.mean(np.abs(np.diag(correlation)))


def _phase_slope(codes, source, first, last):
    rx = channel._matched(codes, 0, 2)[first:last]
    sent = channel._sent(source, 0)[first:last]
    return np.mean(np.diff(np.unwrap(np.angle(rx * np.conj(sent))))) * channel.SYMBOL_RATES["full"] / (2 * np.pi)


def _jones_fit(codes, source, first, last):
    rx = np.stack([channel._matched(codes, pol, 2)[first:last] for pol in range(2)])
    sent = np.stack([channel._sent(source, pol)[first:last] for pol in range(2)])
    return rx @ np.linalg.pinv(sent)


def _link_self_test():
    # the identity-K state: both sources at equal power in each output, yet K is identity
    for jones, identity in ((FALSE_LOCK_JONES, True), (np.eye(2), True), (channel.jones_matrix(np.pi / 8), False),
                            (SINGULAR_JONES, False)):
        correlation = correlation_matrix(jones)
        off = max(abs(correlation[0, 1]), abs(correlation[1, 0]))
        assert (off < 0.03) == identity, (jones, correlation)
    for jones in (FALSE_LOCK_JONES, SINGULAR_JONES):
        assert np.allclose(np.abs(jones) ** 2, 0.5)

    # fades against the loss-of-signal rule, reduced build blocks, at 20 dB and the default loading
    adc_par = 16
    cases = ((abrupt_fade, 1, None), (short_fade, 0, None), (clipped_burst_on_return, 1, 8),
             (clipped_burst_before_dip, 0, 4))
    for make, fades, burst_blocks in cases:
        config = channel.ChannelConfig(snr_db=20, seed=41)
        event = make(config, 2048, adc_par)
        link = channel.Channel(config)
        codes = link.samples(2 * (event.back + 2048))
        power, saturated = block_power(codes, adc_par)
        clear = int(np.median(power[:200]))
        assert abs(clear - 224) <= 3, clear
        declared, longest = loss_of_signal(power, saturated, clear)
        assert len(declared) == fades == int(event.loss_of_signal), (event.name, declared)
        if not fades:
            assert longest < LOS_BLOCKS, (event.name, longest)
        if burst_blocks:
            first, stop = (2 * symbol // adc_par for symbol in event.clipped)
            inside = codes[:, 2 * event.clipped[0] + 8: 2 * event.clipped[1] - 8]
            assert np.mean((inside == 127) | (inside == -128)) > 0.5, event.name
            assert np.sum(saturated[first:stop + 1]) >= burst_blocks, event.name

    # the gradual fade sinks 10 dB over 48,000 cycles and returns at once
    config = channel.ChannelConfig(snr_db=10, seed=42)
    event = gradual_fade(config, 1000, adc_par)
    edge = GRADUAL_FADE_CYCLES * symbols_per_cycle(adc_par)
    gain = 20 * np.log10(channel.Channel(config)._envelope(
        np.array([999.0, 1000 + edge / 2, 1000 + edge, event.back - 3, event.back])))
    assert np.allclose(gain, [0, -5, -10, -10, 0], atol=0.01), gain

    # a Doppler step of 20 MHz shows in the phase slope
    config = channel.ChannelConfig(snr_db=80, seed=43, loading=6.0, freq_offset=1e9,
                                   events=[channel.Event(6000, "freq_step", DOPPLER_STEP_HZ)])
    link = channel.Channel(config)
    codes = link.samples(2 * 12000)
    step = _phase_slope(codes, link.source, 6100, 11900) - _phase_slope(codes, link.source, 100, 5900)
    assert abs(step - DOPPLER_STEP_HZ) < 0.5e6, step

    # a Doppler ramp moves the frequency at its rate (scaled up to be seen in a short run)
    rate = 1e14
    link = channel.Channel(channel.ChannelConfig(snr_db=80, seed=44, loading=6.0, doppler_rate=rate))
    codes = link.samples(2 * 40000)
    moved = _phase_slope(codes, link.source, 30000, 39000) - _phase_slope(codes, link.source, 1000, 10000)
    expected = rate * 29000 / channel.SYMBOL_RATES["full"]
    assert abs(moved / expected - 1) < 0.02, (moved, expected)

    # a new Jones matrix at an event, and SOP rotation at 0.5 Mrad/s on the Poincaré sphere
    jones = random_jones(np.random.default_rng(7))
    config = channel.ChannelConfig(snr_db=60, seed=45, loading=6.0, events=[channel.Event(3000, "jones", jones)])
    link = channel.Channel(config)
    codes = link.samples(2 * 6000)
    fitted = _jones_fit(codes, link.source, 3100, 5900)
    assert np.max(np.abs(fitted / fitted[0, 0] - jones / jones[0, 0])) < 0.02
    config = channel.ChannelConfig(snr_db=60, seed=46, loading=6.0, sop_rate=SOP_RATE_RAD_PER_S, sop_axis=(0.3, 1, 0.5))
    link = channel.Channel(config)
    codes = link.samples(2 * 62000)
    before, after = _jones_fit(codes, link.source, 500, 1500), _jones_fit(codes, link.source, 60500, 61500)
    rotation = after @ np.linalg.inv(before)
    angle = 2 * np.arccos(min(1.0, abs(np.trace(rotation)) / 2 / np.sqrt(abs(np.linalg.det(rotation)))))
    assert abs(angle / (SOP_RATE_RAD_PER_S * 60000 / channel.SYMBOL_RATES["full"]) - 1) < 0.03, angle

    # bin edges of the FFT search and the scaled bounds
    assert abs(fft_bin_edge(0) - 15e6) < 1 and timeout_scale(16) == 8 and timeout_scale(128) == 1


def test_link_events():
    _link_self_test()


def _self_test():
    import receiver

    # predictions of the pilot rules for the clean angles
    expected = {
        "pi_slip": ([39], []), "quarter_slip_edge": ([39], []), "noise_on_second_pilot": ([39, 40, 41], []),
        "window_slides": ([37, 38, 39], []), "frame_end_slip": ([123], []),
        "suspect_exit": (list(range(29, 46)), []),
    }
    config = channel.ChannelConfig(snr_db=22, seed=31, linewidth_t=5e-5, freq_offset=1e9, pdl_db=3,
                                   jones=channel.jones_matrix(0.4, 0.2, 0.1))
    source = frame.FrameSource(seed=config.seed + 1000)
    first = 14
    plan = [make(config, source, first + 2 * number) for number, make in enumerate(PLAN)]
    for scenario in plan:
        if scenario.name in expected:
            assert (scenario.expected(0), scenario.expected(1)) == expected[scenario.name], scenario.name
    assert [s.name for s in plan if s.slip] == ["pi_slip", "quarter_slip_edge", "noise_on_second_pilot",
                                                 "window_slides", "frame_end_slip"]
    assert [s.name for s in plan if s.lock_loss] == ["burst"]

    # the same stimulus through channel and model
    link = channel.Channel(config, source)
    codes = link.samples(2 * frame.FRAME_LEN * (first + 2 * len(PLAN) + 2))
    model = receiver.ReceiverModel(receiver.ReceiverConfig(cpe_n=8))
    scores = receiver.score(model.run(codes), source.frames)
    failures = [failure for scenario in plan for failure in check(scenario, scores)]
    assert not failures, failures
    for judge in model.log["pilot_rules"]:
        assert [slip for _, _, slip in judge.slips] == [2, 1, 1, 1, 1], judge.slips
        assert len(judge.lock_lost_at) == 1


def test_scenarios():
    _self_test()


if __name__ == "__main__":
    _link_self_test()
    _self_test()
    print("scenarios: ok")
