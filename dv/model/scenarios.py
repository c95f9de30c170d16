"""Slip and lock-quality stimulus at chosen pilots of a transmit frame, and the checks of what comes out."""

import dataclasses
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import channel  # noqa: E402
import frame  # noqa: E402

QUARTER = np.pi / 2
# Burst offsets change from pilot to pilot, so no two neighbours can confirm a slip
BURST_OFFSETS = (1, 3, 2, 1, 3, 2, 1, 3, 2, 1)
ISOLATED_PERIOD = 8
ISOLATED_PHASES = (1, 3)


@dataclasses.dataclass
class Scenario:
    name: str
    frame: int
    pilot: int
    slip: int = 0
    lock_loss: bool = False
    wrong_pilots: list = dataclasses.field(default_factory=list)

    @property
    def slip_interval(self):
        """Payload interval in which the phase jump lands (the one before the first offset pilot)."""
        return self.pilot - 1


def _jump(link_config, scenario, angle):
    symbol = scenario.frame * frame.FRAME_LEN + frame.PILOT_POSITIONS[scenario.pilot] - frame.PILOT_SPACING // 2
    link_config.events.append(channel.Event(int(symbol), "phase_jump", angle))


def _rotate(source, scenario, pilot, angle):
    for pol in range(2):
        source.pilot_rotation[(scenario.frame, pol, pilot)] = angle


def pi_slip(link_config, source, frame_index, pilot=40):
    """Phase jump of pi, first two pilots after it off by +0.25 and -0.25 rad, so their errors wrap to both signs."""
    scenario = Scenario("pi_slip", frame_index, pilot, slip=2)
    _jump(link_config, scenario, np.pi)
    _rotate(source, scenario, pilot, 0.25)
    _rotate(source, scenario, pilot + 1, -0.25)
    return scenario


def quarter_slip_third_pilot(link_config, source, frame_index, pilot=40):
    """Phase jump of pi/2 whose first two pilots sit 0.49 rad short of it: their margins sum to 1.18 rad,
    under pi/2, so the slip is confirmed only by the third pilot (sum 2.75 rad, over 3 pi/4)."""
    scenario = Scenario("quarter_slip_third_pilot", frame_index, pilot, slip=1)
    _jump(link_config, scenario, QUARTER)
    _rotate(source, scenario, pilot, -0.49)
    _rotate(source, scenario, pilot + 1, -0.49)
    return scenario


def isolated_errors(link_config, source, frame_index, first=8, last=118):
    """Two wrong pilots in every eight, never neighbours: suspect now and then, never loss of lock."""
    scenario = Scenario("isolated_errors", frame_index, first)
    for pilot in range(first, last):
        if pilot % ISOLATED_PERIOD in ISOLATED_PHASES:
            _rotate(source, scenario, pilot, (1 + pilot % 3) * QUARTER)
            scenario.wrong_pilots.append(pilot)
    return scenario


def burst(link_config, source, frame_index, pilot=40, length=len(BURST_OFFSETS)):
    """Consecutive wrong pilots with changing offsets: loss of lock after the eighth."""
    scenario = Scenario("burst", frame_index, pilot, lock_loss=True)
    for number in range(length):
        _rotate(source, scenario, pilot + number, BURST_OFFSETS[number] * QUARTER)
        scenario.wrong_pilots.append(pilot + number)
    return scenario


def interval_erasure(erasure):
    """Share of erased payload symbols of each of the 126 pilot intervals of one frame."""
    return np.bincount(frame.PAYLOAD_INTERVAL, weights=erasure.astype(float), minlength=frame.PILOTS) / (
        frame.PILOT_SPACING - 1)


def check(scenario, scores):
    """Failures of the erasure rules for one scenario, from the FEC-side scores of both polarizations."""
    failures = []
    for pol, score in enumerate(scores):
        if score.rotated_spans:
            failures.append(f"{scenario.name}: pol {pol} has {score.rotated_spans} rotated spans left unerased")
        if scenario.frame not in score.frame_index:
            failures.append(f"{scenario.name}: pol {pol} never delivered transmit frame {scenario.frame}")
            continue
        share = interval_erasure(score.erasures[score.frame_index.index(scenario.frame)])
        erased = share > 0.99
        if scenario.slip:
            span = list(range(scenario.slip_interval - 2, scenario.slip_interval + 4))
            seen = [k for k in span if erased[k]]
            if seen != [scenario.slip_interval]:
                failures.append(f"{scenario.name}: pol {pol} erased intervals {seen} of {span[0]} to {span[-1]}, "
                                f"only {scenario.slip_interval} expected")
        for pilot in scenario.wrong_pilots:
            around = [k for k in (pilot - 1, pilot) if 0 <= k < frame.PILOTS]
            if not all(erased[k] for k in around):
                failures.append(f"{scenario.name}: pol {pol} interval next to wrong pilot {pilot} not erased")
    return failures


def _self_test():
    import receiver

    config = channel.ChannelConfig(snr_db=22, seed=31, linewidth_t=5e-5, freq_offset=1e9, pdl_db=3,
                                   jones=channel.jones_matrix(0.4, 0.2, 0.1))
    source = frame.FrameSource(seed=config.seed + 1000)
    plan = [pi_slip(config, source, 14), quarter_slip_third_pilot(config, source, 15),
            isolated_errors(config, source, 16), burst(config, source, 17)]
    link = channel.Channel(config, source)
    codes = link.samples(2 * frame.FRAME_LEN * 20)
    model = receiver.ReceiverModel(receiver.ReceiverConfig(cpe_n=8))
    scores = receiver.score(model.run(codes), source.frames)
    failures = [failure for scenario in plan for failure in check(scenario, scores)]
    assert not failures, failures

    # both slips confirmed, by two and by three pilots, and loss of lock only in the burst
    for judge in model.log["pilot_rules"]:
        assert [(end - start + 1, offset) for start, end, offset in judge.slips] == [(2, 2), (3, 1)], judge.slips
        assert len(judge.lock_lost_at) == 1


def test_scenarios():
    _self_test()


if __name__ == "__main__":
    _self_test()
    print("scenarios: ok")
