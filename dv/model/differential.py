"""Differential precoding of the payload and its decoding with jump numbers (reference, equations 2.5, 2.18, 2.19)."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import frame  # noqa: E402

QUARTER = np.pi / 2
ROLE_PAYLOAD = frame.ROLES == frame.ROLE_PAYLOAD


def quadrant_of_label(labels):
    return frame.GRAY_TO_QUADRANT[np.asarray(labels)]


def label_of_quadrant(quadrants):
    return frame.QUADRANT_TO_GRAY[np.asarray(quadrants) % 4]


def precode(labels):
    """Turn the payload labels of one frame (2, FRAME_LEN) into their differential form in place of the labels.

    Each payload symbol takes the quadrant of the symbol before it in the frame, payload, pilot or training,
    plus its own information quadrant (equation 2.5). Training and pilot symbols stay as they are.
    """
    sent = np.array(labels, dtype=np.int8)
    quadrants = quadrant_of_label(sent).astype(np.int64)
    for k in np.flatnonzero(ROLE_PAYLOAD):
        quadrants[:, k] = (quadrants[:, k] + quadrants[:, k - 1]) % 4
    sent[:, ROLE_PAYLOAD] = label_of_quadrant(quadrants[:, ROLE_PAYLOAD])
    return sent


def jump_numbers(phase):
    """Jump numbers of a one-quadrant phase estimate in [0, pi/2), equation 2.18: nonzero where the estimate steps
    by pi/4 or more between neighbours.

    When the carrier passes a quarter period forward the estimate drops by about pi/2 and every later decision
    turns forward by one quadrant, so we give that step the jump number -1, which equation 2.19 then adds back.
    """
    step = np.diff(np.asarray(phase, dtype=float), prepend=phase[0])
    return (np.sign(step) * np.floor(np.abs(step) / (np.pi / 4))).astype(np.int64)


def decode(received, erased=None, jumps=None):
    """Information quadrants of the payload of one frame and polarization, equation 2.19.

    received: quadrant decisions of all FRAME_LEN symbols, erased: erasure of every symbol in the absolute mode,
    jumps: jump numbers of every symbol (zero when the decisions come from an unwrapped phase). A payload symbol
    is erased when it or the symbol before it is erased.
    """
    received = np.asarray(received, dtype=np.int64)
    jumps = np.zeros_like(received) if jumps is None else np.asarray(jumps, dtype=np.int64)
    erased = np.zeros(len(received), dtype=bool) if erased is None else np.asarray(erased, dtype=bool)
    positions = frame.PAYLOAD_POSITIONS
    info = (received[positions] - received[positions - 1] + jumps[positions]) % 4
    return info, erased[positions] | erased[positions - 1]


class DifferentialSource(frame.FrameSource):
    """Frames whose payload is precoded differentially. frames holds the information bits, labels what is sent."""

    def next_frame(self):
        labels = super().next_frame()
        sent = precode(labels)
        self.labels[-1] = sent
        return sent


# Quarter turns by which an estimator slip moves the unwrapped estimate, by the change of correction it brings
SLIP_TURNS = {1: -1, 2: 2, 3: 1}


def unexplained_changes(result):
    """Payload intervals of one frame that a change of correction not explained as an estimator slip erases on
    both outputs.

    A change that erases interval k in the absolute mode (either output at pilot k + 1, or one output at pilot k
    and the other at pilot k + 2) erases it here unless the changing output has a step flag in the interval
    before its pilot or on the pilot itself, its estimate moved from the grid symbol before the pilot to the
    pilot by the quarter turns that the change takes back, and the other output's estimate stayed on a quarter
    turn over the same span. A change at pilot 0 takes only a flag on pilot 0, and one at the next training word
    (pilot 126) only a flag in interval 125. The grid symbol before pilot 0 is training symbol 32, and the
    training word's own is its symbol 0. Interval k is also erased when pilot k + 1 disagrees on an output whose
    correction changes at pilot k + 2 unexplained.
    """
    import receiver

    corrections = result["corrections"]
    change = corrections[:, 1:] != corrections[:, :-1]
    turns = np.mod(corrections[:, 1:] - corrections[:, :-1], 4)
    explained = np.zeros_like(change)
    grid = result["grid_phase"]
    moved = grid[:, 2:] - grid[:, 1:-1]
    for pol in range(2):
        step = receiver.step_flags(result["doubt_measures"][pol], result["cpe_n"])
        slots = step[frame.TRAIN_LEN:frame.FRAME_LEN].reshape(frame.PILOTS, frame.PILOT_SPACING)
        explained[pol, 0] = slots[0, 0]
        explained[pol, 1:frame.PILOTS] = slots[:-1].any(axis=1) | slots[1:, 0]
        explained[pol, frame.PILOTS] = slots[-1].any()

        # the change at the next frame's pilot 0 has no phase here and stays unexplained
        expected = np.array([SLIP_TURNS.get(turn, 0) * QUARTER for turn in turns[pol, :moved.shape[1]]])
        slip_like = np.abs(np.angle(np.exp(1j * (moved[pol] - expected)))) <= receiver.MOVED_LIMIT
        still = receiver._fold(moved[1 - pol]) < receiver.MOVED_LIMIT
        explained[pol, :moved.shape[1]] &= slip_like & still
    unexplained = change & ~explained
    disagrees = result["pilot_disagrees"]
    erased = np.zeros(frame.PILOTS, dtype=bool)
    for k in range(frame.PILOTS):
        erased[k] = unexplained[:, k + 1].any()
        for pol in range(2):
            pair = change[pol, k] and change[1 - pol, k + 2]
            erased[k] |= pair and (unexplained[pol, k] or unexplained[1 - pol, k + 2])
            # a pilot read back after a jump disagrees ahead of the change it delays
            if k < frame.PILOTS - 1:
                erased[k] |= disagrees[pol, k + 2] and unexplained[pol, k + 2]
    return erased


# Rules of the absolute mode whose erasure the differential mode keeps: the doubt span of uncarried flags (as a
# differential frame carries them), flags that the other output supports, and the suspect state of either output
# or a frame being completed
KEPT_REASONS = ("differential_span", "mixed_flags", "own_suspect", "other_suspect")


def model_frames(results, modulation="qpsk"):
    """Decode the frames of the receiver model differentially, from its decisions over every symbol of a frame.

    A symbol is erased when it is saturated, lies in a kept reason of the absolute mode's specified rules, or in
    an interval that an unexplained change of correction erases, and the difference after an erased symbol is
    erased with it.
    """
    out = []
    for result in results:
        labels = np.zeros((2, frame.PAYLOAD_LEN), dtype=np.int8)
        erased = np.zeros((2, frame.PAYLOAD_LEN), dtype=bool)
        changed = np.zeros(frame.FRAME_LEN, dtype=bool)
        if "corrections" in result:
            changed[frame.PAYLOAD_POSITIONS] = unexplained_changes(result)[frame.PAYLOAD_INTERVAL]
        for pol in range(2):
            kept = np.zeros(frame.FRAME_LEN, dtype=bool)
            kept[frame.PAYLOAD_POSITIONS] = np.any([result["reasons"][pol][name] for name in KEPT_REASONS], axis=0)
            info, erased[pol] = decode(result["quadrants"][pol], result["sat"][pol] | changed | kept)
            labels[pol] = label_of_quadrant(info)
        bits = frame.label_bits(labels).astype(float)
        llr = np.where(bits > 0, -4.0, 4.0)
        if modulation == "bpsk":
            llr[..., 1] = 0
        llr[erased] = 0
        out.append({"labels": labels, "llr": llr, "erased": erased})
    return out


def _self_test():
    rng = np.random.default_rng(7)
    source = DifferentialSource(seed=11)
    source.next_frame()
    truth = quadrant_of_label(source.labels[-1])

    # a constant rotation and a slip in mid-frame cost one symbol each, nothing else
    for pol in range(2):
        payload_info = frame.GRAY_TO_QUADRANT[(source.frames[-1][pol][:, 0] << 1) | source.frames[-1][pol][:, 1]]
        received = (truth[pol] + 3) % 4
        decoded, _ = decode(received)
        assert np.array_equal(decoded, payload_info)
        slip_at = 2000
        received[slip_at:] = (received[slip_at:] + 1) % 4
        decoded, _ = decode(received)
        wrong = np.flatnonzero(decoded != payload_info)
        assert list(frame.PAYLOAD_POSITIONS[wrong]) == [slip_at], wrong

    # the one-quadrant phase needs its jump numbers: a phase that wraps past pi/2 turns the decisions back
    phase = np.mod(np.linspace(0.0, 3.0, frame.FRAME_LEN), QUARTER)
    jumps = jump_numbers(phase)
    assert set(np.unique(jumps)) <= {-1, 0, 1} and np.sum(jumps == 1) == 0 and np.sum(jumps == -1) == 1
    turns = np.cumsum(jumps == -1)
    received = (truth[0] + turns) % 4
    decoded, _ = decode(received, jumps=jumps)
    payload_info = frame.GRAY_TO_QUADRANT[(source.frames[-1][0][:, 0] << 1) | source.frames[-1][0][:, 1]]
    assert np.array_equal(decoded, payload_info)

    # an erased symbol erases itself and the one after it
    erased = np.zeros(frame.FRAME_LEN, dtype=bool)
    erased[frame.PAYLOAD_POSITIONS[100]] = True
    _, gone = decode(truth[0], erased)
    assert list(np.flatnonzero(gone)) == [100, 101]

    # precoding against a random reference: pilots and training untouched
    labels = np.zeros((2, frame.FRAME_LEN), dtype=np.int8)
    labels[:, :frame.TRAIN_LEN] = frame.TRAINING_LABELS
    labels[:, frame.PILOT_POSITIONS] = frame.PILOT_LABELS
    labels[:, ROLE_PAYLOAD] = rng.integers(0, 4, size=(2, frame.PAYLOAD_LEN))
    sent = precode(labels)
    assert np.array_equal(sent[:, ~ROLE_PAYLOAD], labels[:, ~ROLE_PAYLOAD])
    decoded, _ = decode(quadrant_of_label(sent[1]))
    assert np.array_equal(label_of_quadrant(decoded), labels[1, ROLE_PAYLOAD])


def _change_self_test():
    import pilots

    # an estimate that slips by s quarter turns turns the pilots by -s, which the pilot rules take back
    for turn, slip in SLIP_TURNS.items():
        angles = [0.0] * 4 + [-slip * QUARTER] * 8
        assert pilots.run(angles).slips[0][2] == turn, turn

    # A quarter turn at pilot 30 on both outputs erases interval 29 unless both outputs have a step flag in
    # interval 29 and an estimate that moved from pilot 29 to pilot 30 by the quarter turn that the correction
    # takes back, give or take MOVED_LIMIT. A flag with the estimate still, or moved the other way or 30 degrees
    # short, explains nothing.
    measures = np.zeros((2, 5, frame.FRAME_LEN))
    measures[:, 2] = 7 / 16
    corrections = np.zeros((2, frame.PILOTS + 3), dtype=np.int64)
    corrections[:, 1 + 30:] = 1
    grid = np.zeros((2, frame.PILOTS + 3))
    disagrees = np.zeros((2, frame.PILOTS + 3), dtype=bool)
    result = {"corrections": corrections, "doubt_measures": measures, "grid_phase": grid, "cpe_n": 4,
              "pilot_disagrees": disagrees}
    assert list(np.flatnonzero(unexplained_changes(result))) == [29]
    measures[:, 0, frame.PILOT_POSITIONS[29] + 12] = 0.5
    for degrees, expected in ((0, [29]), (-90, []), (-70, []), (-60, [29]), (90, [29])):
        grid[:, 2 + 30:] = np.radians(degrees)
        assert list(np.flatnonzero(unexplained_changes(result))) == expected, degrees
    grid[1, 2 + 30:] = 0
    assert list(np.flatnonzero(unexplained_changes(result))) == [29]

    # The change is explained only on an output whose estimate turned while the other's stayed on a quarter turn,
    # as an estimator slip does: here X turns by -90, -70 or -110 degrees and Y by 0 or 20. A carrier jump
    # that turns Y by 30 degrees as well is not explained.
    corrections[1] = 0
    for x_degrees, y_degrees, expected in ((-90, 0, []), (-70, 20, []), (-110, -20, []), (-90, 30, [29]),
                                           (-60, 0, [29])):
        grid[0, 2 + 30:] = np.radians(x_degrees)
        grid[1, 2 + 30:] = np.radians(y_degrees)
        assert list(np.flatnonzero(unexplained_changes(result))) == expected, (x_degrees, y_degrees)

    # A pilot read back after a jump: X's pilot 30 disagrees and X's correction changes at pilot 31 without a
    # flag, so interval 29 is erased with interval 30. Explained, the change erases neither.
    grid[:] = 0
    measures[:] = 0
    measures[:, 2] = 7 / 16
    corrections[:] = 0
    corrections[0, 1 + 31:] = 1
    disagrees[0, 1 + 30] = True
    assert list(np.flatnonzero(unexplained_changes(result))) == [29, 30]
    measures[0, 0, frame.PILOT_POSITIONS[30] + 12] = 0.5
    grid[0, 2 + 31:] = -QUARTER
    assert not unexplained_changes(result).any()
    disagrees[:] = False

    # one output changing at pilot 40 with the other at pilot 42 erases interval 40 with both of its own
    grid[:] = 0
    corrections[:] = 0
    corrections[0, 1 + 40:] = 2
    corrections[1, 1 + 42:] = 2
    assert list(np.flatnonzero(unexplained_changes(result))) == [39, 40, 41]

    # A three-quarter change at pilot 0 on X with one at pilot 2 on Y erases interval 0 unless X has a flag on
    # pilot 0 and an estimate a quarter turn up from training symbol 32. A half turn at the next training word
    # takes a flag in interval 125 and half a turn from pilot 125.
    measures[:] = 0
    grid[:] = 0
    corrections[:] = 0
    corrections[0, 1:] = 3
    corrections[1, 3:] = 3
    measures[0, 0, frame.PILOT_POSITIONS[0]] = 0.5
    measures[1, 0, frame.PILOT_POSITIONS[1] + 5] = 0.5
    grid[1, 4:] = QUARTER
    assert list(np.flatnonzero(unexplained_changes(result))) == [0]
    grid[0, 2:] = QUARTER
    assert not unexplained_changes(result).any()

    measures[:] = 0
    grid[:] = 0
    corrections[:] = 0
    corrections[:, frame.PILOTS + 1:] = 2
    assert list(np.flatnonzero(unexplained_changes(result))) == [frame.PILOTS - 1]
    measures[:, 0, frame.PILOT_POSITIONS[-1] + 9] = 0.5
    grid[:, frame.PILOTS + 2:] = -2 * QUARTER
    assert not unexplained_changes(result).any()


def _kept_reasons_self_test():
    # A flag on payload symbol 2000 erases its span of 1998 to 2002 and the difference after it, and a suspect
    # slot of the other output erases its interval, whose next difference takes the pilot as reference
    rng = np.random.default_rng(9)
    quadrants = rng.integers(0, 4, (2, frame.FRAME_LEN))
    empty = np.zeros(frame.PAYLOAD_LEN, dtype=bool)
    reasons = [{name: empty.copy() for name in KEPT_REASONS} for _ in range(2)]
    reasons[0]["differential_span"][1998:2003] = True
    reasons[1]["other_suspect"][frame.PAYLOAD_INTERVAL == 40] = True
    result = {"quadrants": quadrants, "sat": np.zeros((2, frame.FRAME_LEN), dtype=bool), "reasons": reasons}
    erased = model_frames([result])[0]["erased"]
    assert list(np.flatnonzero(erased[0])) == list(range(1998, 2004))
    assert np.array_equal(erased[1], frame.PAYLOAD_INTERVAL == 40)


def test_differential():
    _self_test()
    _change_self_test()
    _kept_reasons_self_test()


if __name__ == "__main__":
    _self_test()
    _change_self_test()
    _kept_reasons_self_test()
    print("differential model self-test passed")
