"""Pilot rules of one polarization: slip confirmation, erasure of intervals, suspect state and loss of lock."""

import dataclasses

import numpy as np

QUARTER = np.pi / 2
PAIR_MARGIN = np.pi / 2
TRIPLE_MARGIN = 3 * np.pi / 4
SUSPECT_WINDOW = 4
SUSPECT_COUNT = 2
SUSPECT_CLEAR = 4
LOCK_WINDOW = 16
LOCK_COUNT = 8


def wrap(angle):
    """Angle wrapped to (-pi, pi]."""
    wrapped = np.mod(np.asarray(angle, dtype=float) + np.pi, 2 * np.pi) - np.pi
    return np.where(wrapped == -np.pi, np.pi, wrapped)


def margin(error, offset):
    """t(m): how much closer the error lies to a rotation by m quarter turns than to none."""
    return float(np.abs(error) - np.abs(wrap(error - offset * QUARTER)))


@dataclasses.dataclass
class Outcome:
    """Per reference point: hard offset against the correction in force, and how it was decided."""
    offset: int = 0
    unexplained: bool = False
    decided_at: int = -1


class PilotRules:
    """Runs over the reference points of one polarization (training word, then pilots) in order.

    Point k opens interval k, so interval k lies between points k and k + 1. The whole run is kept, so
    the correction applied to every interval is known once the later points are decided.
    """

    def __init__(self, modulation="qpsk", correction=0):
        self.candidates = (1, 2, 3) if modulation == "qpsk" else (2,)
        self.bpsk = modulation != "qpsk"
        self.correction = correction
        self.pending = []
        self.errors = []
        self.outcomes = []
        self.applied = []
        self.recent = []
        self.suspect = False
        self.agree_run = 0
        self.suspect_at = []
        self.slips = []
        self.lock_lost_at = []

    def _offset(self, error):
        if self.bpsk:
            return 2 * int(np.mod(np.round(error / np.pi), 2))
        return int(np.mod(np.round(error / QUARTER), 4))

    def push(self, angle):
        """Add the next point's angle error against the table (radians)."""
        index = len(self.outcomes)
        error = float(wrap(angle - self.correction * QUARTER))
        offset = self._offset(error)
        self.errors.append(error)
        self.outcomes.append(Outcome(offset))
        self.applied.append(self.correction)

        if self.pending:
            first = self.pending[0]
            same = offset != 0 and offset == self.outcomes[first].offset
            if same:
                self.pending.append(index)
                total = sum(margin(self.errors[k], offset) for k in self.pending)
                if len(self.pending) == 2 and total > PAIR_MARGIN:
                    self._confirm(index)
                elif len(self.pending) == 3:
                    if total > TRIPLE_MARGIN:
                        self._confirm(index)
                    else:
                        self._decide_pending(index)
                self._suspect_flag(index)
                return
            self._decide_pending(index)

        if offset and offset in self.candidates:
            self.pending = [index]
        else:
            self._decide(index, unexplained=offset != 0)
        self._suspect_flag(index)

    def _confirm(self, index):
        offset = self.outcomes[self.pending[0]].offset
        self.correction = (self.correction + offset) % 4
        self.slips.append((self.pending[0], index, offset))
        for k in self.pending:
            self.applied[k] = self.correction
            self.outcomes[k].offset = 0
            self.errors[k] = float(wrap(self.errors[k] - offset * QUARTER))
        for k in self.pending:
            self._decide(k, unexplained=False, at=index)
        self.pending = []

    def _decide_pending(self, index):
        for k in self.pending:
            self._decide(k, unexplained=True, at=index)
        self.pending = []

    def _decide(self, k, unexplained, at=None):
        outcome = self.outcomes[k]
        outcome.unexplained = unexplained
        outcome.decided_at = k if at is None else at
        self.recent.append(unexplained)
        self.agree_run = 0 if unexplained else self.agree_run + 1
        if sum(self.recent[-SUSPECT_WINDOW:]) >= SUSPECT_COUNT:
            self.suspect = True
        elif self.agree_run >= SUSPECT_CLEAR:
            self.suspect = False
        if sum(self.recent[-LOCK_WINDOW:]) >= LOCK_COUNT and (
                not self.lock_lost_at or len(self.recent) - self.lock_lost_at[-1][1] >= LOCK_WINDOW):
            self.lock_lost_at.append((outcome.decided_at, len(self.recent)))

    def _suspect_flag(self, index):
        self.suspect_at.append(self.suspect)

    def finish(self):
        """Decide what is still pending at the end of the run, as unexplained."""
        if self.pending:
            self._decide_pending(len(self.outcomes) - 1)

    def erased_by_pilots(self):
        """Interval k is erased when point k or point k + 1 disagrees with the correction applied to interval k."""
        count = len(self.outcomes) - 1
        erased = np.zeros(max(count, 0), dtype=bool)
        for k in range(count):
            applied = self.applied[k]
            for point in (k, k + 1):
                error = wrap(self.errors[point] + (self.applied[point] - applied) * QUARTER)
                if self._offset(float(error)):
                    erased[k] = True
        return erased

    def erased_when_suspect(self):
        """Intervals closed while the polarization is suspect."""
        count = len(self.outcomes) - 1
        return np.array([self.suspect_at[k + 1] for k in range(max(count, 0))], dtype=bool)


def _self_test():
    rng = np.random.default_rng(3)

    # pi slip with errors of both signs after wrapping: the plain angle sum cancels, the margins do not
    rules = PilotRules()
    for angle in [0.05, -0.03, np.pi + 0.25, np.pi - 0.25, np.pi + 0.02, np.pi - 0.01]:
        rules.push(angle)
    assert rules.slips == [(2, 3, 2)] and rules.correction == 2
    assert list(rules.erased_by_pilots()) == [False, True, False, False, False]
    assert not any(o.unexplained for o in rules.outcomes)

    # pi/2 slip whose first two pilots sit near the decision edge: the third pilot decides
    rules = PilotRules()
    for angle in [0.0, 0.02, QUARTER - 0.49, QUARTER - 0.49, QUARTER, QUARTER + 0.01]:
        rules.push(angle)
    assert rules.slips == [(2, 4, 1)], rules.slips
    assert list(rules.erased_by_pilots()) == [False, True, False, False, False]

    # three edge pilots without enough margin: no slip, all three unexplained, suspect, intervals erased
    rules = PilotRules()
    for angle in [0.0, QUARTER - 0.7, QUARTER - 0.7, QUARTER - 0.7, 0.0, 0.0, 0.0, 0.0, 0.0]:
        rules.push(angle)
    assert not rules.slips and [o.unexplained for o in rules.outcomes[1:4]] == [True] * 3
    assert rules.erased_by_pilots()[:4].all() and any(rules.suspect_at) and not rules.suspect

    # isolated wrong pilots, two in every eight: suspect now and then, never loss of lock
    rules = PilotRules()
    for k in range(400):
        rules.push((1 + k % 3) * QUARTER if k % 8 in (1, 3) else rng.normal(0, 0.2))
    rules.finish()
    assert not rules.lock_lost_at and not rules.slips and any(rules.suspect_at)

    # natural pilot errors at a symbol error rate of 2e-3: never loss of lock
    rules = PilotRules()
    for k in range(200000):
        rules.push(rng.choice((1, 2, 3)) * QUARTER if rng.random() < 2e-3 else 0.0)
    rules.finish()
    assert not rules.lock_lost_at

    # burst of wrong pilots with changing offsets: loss of lock at the eighth, every interval erased
    rules = PilotRules()
    offsets = [1, 3, 2, 1, 3, 2, 1, 3]
    for angle in [0.0] * 6 + [m * QUARTER for m in offsets] + [0.0] * 6:
        rules.push(angle)
    assert not rules.slips and rules.lock_lost_at and rules.lock_lost_at[0][0] == 14
    assert rules.erased_by_pilots()[5:14].all()

    # BPSK takes pi only
    rules = PilotRules("bpsk")
    for angle in [0.0, np.pi + 0.1, np.pi - 0.1, np.pi, QUARTER + 0.1]:
        rules.push(angle)
    assert rules.slips == [(1, 2, 2)]


def test_pilots():
    _self_test()


if __name__ == "__main__":
    _self_test()
    print("pilots: ok")
