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
        return pilots.run(self.angles(), frame_points=POINTS)

    def expected(self, offset):
        """Intervals that the rules erase in the frame `offset` frames after this one (0 or 1)."""
        erased = self.rules().erased()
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
    """Quarter-turn jump whose first two pilots sit 0.49 rad short of it, near the decision edge."""
    scenario = Scenario("quarter_slip_edge", frame_index)
    _jump(link_config, scenario, pilot, QUARTER)
    _rotate(source, scenario, pilot, -0.49)
    _rotate(source, scenario, pilot + 1, -0.49)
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
    _self_test()
    print("scenarios: ok")
