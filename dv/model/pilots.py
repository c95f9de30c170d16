"""Pilot rules of one polarization: slip windows, erasure of intervals, suspect state and loss of lock."""

import dataclasses

import numpy as np

QUARTER = np.pi / 2
WINDOW = 4
# a window confirms when its summed gain passes twice the gain of one clean pilot
WINDOW_LIMIT = {1: np.pi, 2: 2 * np.pi, 3: np.pi}
SUSPECT_WINDOW = 4
SUSPECT_COUNT = 2
SUSPECT_EXIT_WINDOW = 16
SUSPECT_EXIT_COUNT = 1
LOCK_WINDOW = 16
LOCK_COUNT = 8
# A pilot off by more than 192/1024 of a turn (67.5 degrees) is strong. Under the integrity rules a lone
# offset pilot that is neither strong nor repeated in its window reads weak rather than disagreeing.
STRONG_LIMIT = 192 / 1024 * 2 * np.pi
# lean of the pilot before a confirmed slip toward that slip, 64/1024 of a turn
LEAN_LIMIT = 64 / 1024 * 2 * np.pi
# agreeing pilots in a row that end the fade hold
FADE_CLEAR = 16


def wrap(angle):
    """Angle wrapped to (-pi, pi]."""
    wrapped = np.mod(np.asarray(angle, dtype=float) + np.pi, 2 * np.pi) - np.pi
    return np.where(wrapped == -np.pi, np.pi, wrapped)


def gain(error, slip):
    """t(m): how much closer the error lies to a rotation by m quarter turns than to none."""
    return float(np.abs(error) - np.abs(wrap(error - slip * QUARTER)))


@dataclasses.dataclass
class Point:
    """One reference point (training word or pilot) and what the rules made of it."""
    error: float
    offset: int
    training: bool = False
    correction: int = 0
    unexplained: bool = False
    disagrees: bool = False
    decided: bool = False
    suspect: bool = False
    weak: bool = False
    # hard offset and signed error against the correction in force when the point was taken, as its slot keeps it
    taken: int = 0
    read: float = 0.0
    # leans toward the slip confirmed from the next pilot
    leans: bool = False
    # first pilot of a confirmed quarter-turn window that was not strong against the old correction
    unvouched: bool = False
    # taken with a low-power block or first after one, so left out of the lock quality and the hold's count
    excused: bool = False


class PilotRules:
    """Runs over the reference points of one polarization (training word, then 126 pilots, per frame).

    Point k opens interval k, so interval k lies between points k and k + 1 and the interval after the
    training word is empty. Every point is one step. A slot keeps the suspect flag of the last step that
    wrote it, and the whole run is kept so that erasures are read once every window is decided.

    weak_starts_suspect lets weak pilots count toward the start of the suspect state, as in the rules before
    the cross-polarization change. partner is the other output polarization's rules, run in step with these;
    when it is set, a pilot with the same offset there cannot be weak. With leaning, the pilot just before the
    first pilot of a confirmed slip disagrees when its error leans toward the slip by LEAN_LIMIT or more, and
    the first pilot itself disagrees unless it was strong against the old correction.

    A point taken with low_power starts the fade hold, in which every slot written is suspect, until
    FADE_CLEAR agreeing pilots in a row end it. That point and the first pilot after the low-power points are
    excused: they enter neither the lock-quality history nor the hold's count.
    """

    def __init__(self, modulation="qpsk", correction=0, weak_starts_suspect=True, leaning=False):
        self.weak_starts_suspect = weak_starts_suspect
        self.leaning = leaning
        self.partner = None
        self.hold = False
        self.hold_decided = []
        self.excuse_next = False
        self.bpsk = modulation != "qpsk"
        self.candidates = (2,) if self.bpsk else (1, 2, 3)
        self.correction = correction
        self.points = []
        self.pending = []
        self.recent = []
        self.recent_strong = []
        self.suspect = False
        self.slips = []
        self.lock_lost_at = []
        self.frame_erased_from = []
        self._erased = {}

    def _offset(self, error):
        if self.bpsk:
            return 2 * int(np.mod(np.round(error / np.pi), 2))
        return int(np.mod(np.round(error / QUARTER), 4))

    def push(self, angle, training=False, low_power=False):
        """Take the next point's angle error against its table (radians) as one step."""
        if low_power:
            self.hold = True
            self.hold_decided = []
        index = len(self.points)
        error = float(wrap(angle - self.correction * QUARTER))
        excused = low_power or (self.excuse_next and not training)
        point = Point(error, self._offset(error), training, self.correction, excused=excused)
        point.taken, point.read = point.offset, error
        self.points.append(point)
        if low_power or not training:
            self.excuse_next = low_power
        written = [index]

        if training:
            written += self._training(point)
        elif self.pending:
            self.pending.append(index)
            point.disagrees = point.offset != 0
            if len(self.pending) == WINDOW:
                written += self._decide_window()
        elif point.offset:
            self.pending = [index]
            point.disagrees = True
        else:
            self._decide(index, False)

        for k in written:
            self.points[k].suspect = self.suspect or self.hold
        if self.hold and len(self.hold_decided) >= FADE_CLEAR and not any(self.hold_decided[-FADE_CLEAR:]):
            self.hold = False

    def _training(self, point):
        """The training word decides an open window by its own quadrant and sets the correction."""
        written = list(self.pending)
        slip = point.offset
        if len(self.points) == 1:
            self.correction = slip
        elif self.pending:
            if slip in self.candidates:
                self._apply(self.pending[0], slip)
            elif slip == 0:
                for k in self.pending:
                    self._mark_weak(k, self.pending)
            for k in self.pending:
                self._decide(k, self.points[k].offset != 0)
            self.pending = []
        elif slip:
            self.correction = (self.correction + slip) % 4
            self.slips.append((len(self.points) - 1, len(self.points) - 1, slip))
            self._lean(len(self.points) - 2, slip)
        point.correction = self.correction
        point.error = float(wrap(point.error - slip * QUARTER))
        point.offset = 0
        point.decided = True
        return written

    def _decide_window(self):
        """The fourth pilot decides: confirm the best slip, or slide to the next offset pilot."""
        window = list(self.pending)
        sums = {m: sum(gain(self.points[k].error, m) for k in window) for m in self.candidates}
        best = max(self.candidates, key=lambda m: (sums[m], -m))
        confirmed = sums[best] > WINDOW_LIMIT[best]
        if self.bpsk:
            confirmed = confirmed and all(self.points[k].offset == 2 for k in window)

        if confirmed:
            self._apply(window[0], best)
            self.pending = []
            for k in window:
                self._decide(k, self.points[k].offset != 0)
            return window

        self._mark_weak(window[0], window)
        self._decide(window[0], True)
        rest = window[1:]
        while rest and self.points[rest[0]].offset == 0:
            self._decide(rest.pop(0), False)
        self.pending = rest
        return window

    def _mark_weak(self, k, window):
        """An offset pilot that is not strong and shares its offset with no other pilot of its window, nor with
        the same pilot on the other polarization, is weak."""
        point = self.points[k]
        if point.offset == 0 or abs(point.error) > STRONG_LIMIT:
            return
        repeated = any(self.points[j].offset == point.offset for j in window if j != k)
        if self.partner is not None and k < len(self.partner.points):
            repeated |= self.partner.points[k].taken == point.offset
        point.weak = not repeated

    def _apply(self, first, slip):
        """Slip of m quarter turns from point first on: corrections and hard offsets move with it."""
        self.correction = (self.correction + slip) % 4
        self.slips.append((first, len(self.points) - 1, slip))
        self._lean(first - 1, slip)
        # Noise can turn the first pilot toward a slip that comes later in its interval. A pilot that the slip
        # turned reads about a quarter turn off, so one that is not strong does not vouch for its intervals.
        if self.leaning and abs(self.points[first].error) <= STRONG_LIMIT:
            self.points[first].unvouched = True
        for point in self.points[first:]:
            if point.training:
                continue
            point.correction = (point.correction + slip) % 4
            point.error = float(wrap(point.error - slip * QUARTER))
            point.offset = (point.offset - slip) % 4

    def _lean(self, k, slip):
        """The pilot before a confirmed slip disagrees when its error leans toward the slip. Only its class
        changes: its slot keeps its suspect flag and the pilot stays explained."""
        if not self.leaning or k < 0 or self.points[k].training:
            return
        error = self.points[k].error
        if {1: error, 3: -error, 2: abs(error)}[slip] >= LEAN_LIMIT:
            self.points[k].leans = True

    def _decide(self, k, unexplained):
        point = self.points[k]
        point.decided = True
        point.unexplained = unexplained
        point.disagrees = point.offset != 0
        if point.excused:
            return
        if self.hold:
            self.hold_decided.append(unexplained)
        self.recent.append(unexplained)
        self.recent_strong.append(unexplained and (self.weak_starts_suspect or not point.weak))
        if sum(self.recent_strong[-SUSPECT_WINDOW:]) >= SUSPECT_COUNT:
            self.suspect = True
        elif self.suspect and sum(self.recent[-SUSPECT_EXIT_WINDOW:]) <= SUSPECT_EXIT_COUNT:
            self.suspect = False
        if sum(self.recent[-LOCK_WINDOW:]) >= LOCK_COUNT:
            self._lose_lock(k)

    def _lose_lock(self, k):
        """Loss of lock: the frame in progress is completed erased and the next lock starts afresh."""
        self.lock_lost_at.append(k)
        self.frame_erased_from.append(len(self.points) - 1)
        self.recent = []
        self.recent_strong = []
        self.suspect = False
        self.hold = False

    def finish(self):
        """Decide a window still open at the end of the run as if a missed word closed it."""
        for k in self.pending:
            self._decide(k, self.points[k].offset != 0)
        self.pending = []

    def erased(self, weak_pilots=False):
        """Interval k is erased when a bounding slot disagrees or is suspect, or when the corrections differ.

        With weak_pilots, a weak pilot does not count as disagreeing (the integrity rules).
        """
        if weak_pilots in self._erased:
            return self._erased[weak_pilots].copy()
        count = max(len(self.points) - 1, 0)
        erased = np.zeros(count, dtype=bool)
        for k in range(count):
            left, right = self.points[k], self.points[k + 1]
            disagrees = [(point.disagrees and not (weak_pilots and point.weak)) or point.leans or point.unvouched
                         for point in (left, right)]
            erased[k] = (any(disagrees) or left.suspect or right.suspect or left.correction != right.correction)
        for start in self.frame_erased_from:
            stop = next((k for k in range(start + 1, count) if self.points[k].training), count)
            erased[start:stop] = True
        self._erased[weak_pilots] = erased
        return erased.copy()

    def weak_bounded(self):
        """Intervals with a weak pilot at either end."""
        weak = np.array([point.weak for point in self.points], dtype=bool)
        return weak[:-1] | weak[1:]

    def unexplained(self):
        return [k for k, point in enumerate(self.points) if point.unexplained]


def run(angles, modulation="qpsk", frame_points=None, low_power=(), **options):
    """Rules over one list of angles. frame_points: points per frame, the first of each a training word.
    low_power: the points taken with a low-power block."""
    rules = PilotRules(modulation, **options)
    for k, angle in enumerate(angles):
        rules.push(angle, training=bool(frame_points) and k % frame_points == 0, low_power=k in low_power)
    rules.finish()
    return rules


def run_pair(angles, modulation="qpsk", frame_points=None, cross_polarization=True, weak_starts_suspect=False,
             leaning=False):
    """Rules of both output polarizations over their angle lists (two of equal length), taken point by point.

    Each point is pushed to X and then to Y. The decision on a pilot comes with a later point, so the other
    polarization has always taken that pilot by then, whichever goes first.
    """
    pair = [PilotRules(modulation, weak_starts_suspect=weak_starts_suspect, leaning=leaning) for _ in range(2)]
    if cross_polarization:
        pair[0].partner, pair[1].partner = pair[1], pair[0]
    for k in range(len(angles[0])):
        for rules, pol_angles in zip(pair, angles):
            rules.push(pol_angles[k], training=bool(frame_points) and k % frame_points == 0)
    for rules in pair:
        rules.finish()
    if leaning:
        _keep_old_pilots(pair)
        _resolve_splits(pair)
    return pair


def _keep_old_pilots(pair):
    """A quarter-turn slip that both outputs confirm from the same pilot, whose pilot before reads no offset on
    either, is taken as a jump at that pilot's centre: the pilot before stays old and leans on neither output."""
    quarter = (2,) if pair[0].bpsk else (1, 3)
    confirmed = [{(first, slip) for first, _, slip in rules.slips if slip in quarter} for rules in pair]
    for first, slip in confirmed[0] & confirmed[1]:
        before = [rules.points[first - 1] if first > 0 else None for rules in pair]
        if any(point is None or point.training or point.taken for point in before):
            continue
        for point in before:
            point.leans = False


def _resolve_splits(pair):
    """Quarter turns in QPSK that one output confirms from pilot j and the other from pilot j + 1 (the training
    word counts as pilot 126), with pilot j read at offset m on the early output and 0 on the late one, and either
    leaning toward m on the late output or not strong on the early one. The mean of both reads of pilot j toward m
    decides: below 45 degrees pilot j is old on both, from 45 degrees new on both."""
    if pair[0].bpsk:
        return
    for late, early in ((pair[0], pair[1]), (pair[1], pair[0])):
        early_slips = {(first, slip) for first, _, slip in early.slips}
        for first, _, slip in late.slips:
            j = first - 1
            if slip not in (1, 3) or j < 0 or (j, slip) not in early_slips:
                continue
            late_point, early_point = late.points[j], early.points[j]
            if (late_point.training or early_point.training or late_point.taken != 0 or early_point.taken != slip
                    or not (late_point.leans or early_point.unvouched)):
                continue
            toward = (late_point.read + early_point.read) * (1 if slip == 1 else -1)
            if toward >= QUARTER:
                late_point.correction = (late_point.correction + slip) % 4
                late_point.offset = (late_point.taken - slip) % 4
            else:
                early_point.correction = (early_point.correction - slip) % 4
                early_point.offset = 0
                early_point.disagrees = early_point.unvouched = False
                late_point.leans = False


def _intervals(erased):
    return [k for k, value in enumerate(erased) if value]


def _clean(count, rng):
    return list(rng.normal(0, 0.05, count))


def _self_test():
    rng = np.random.default_rng(3)

    # pi slip with errors of both signs after wrapping: the plain angle sum cancels, the gains do not
    angles = _clean(4, rng) + [np.pi + 0.25, np.pi - 0.25] + [np.pi + e for e in _clean(6, rng)]
    rules = run(angles)
    assert rules.slips == [(4, 7, 2)] and rules.correction == 2
    assert _intervals(rules.erased()) == [3] and not rules.unexplained()

    # quarter slip, two pilots near the decision edge: the window of four confirms it from the first
    angles = _clean(4, rng) + [QUARTER - 0.49, QUARTER - 0.49] + [QUARTER + e for e in _clean(6, rng)]
    rules = run(angles)
    assert rules.slips == [(4, 7, 1)] and _intervals(rules.erased()) == [3]

    # noise on the second pilot of a slip: confirmed, that pilot unexplained, three intervals erased
    angles = [0.0] * 4 + [QUARTER, 0.6, QUARTER, QUARTER] + [QUARTER] * 4
    rules = run(angles)
    assert rules.slips == [(4, 7, 1)] and rules.unexplained() == [5]
    assert _intervals(rules.erased()) == [3, 4, 5]

    # all four at 3/8 of a quarter turn past the edge sum exactly to the limit: the window slides
    limit_angle = QUARTER * 0.75
    angles = [0.0] * 4 + [limit_angle] * 4 + [QUARTER] * 6
    rules = run(angles)
    assert rules.slips == [(5, 8, 1)] and rules.unexplained() == [4]
    assert _intervals(rules.erased()) == [3, 4]
    angles[4] += 0.01
    rules = run(angles)
    assert rules.slips == [(4, 7, 1)] and _intervals(rules.erased()) == [3]

    # an isolated wrong pilot just ahead of a slip opens a window that slides onto the slip
    angles = [0.0] * 4 + [1.0, 0.0] + [QUARTER] * 8
    rules = run(angles)
    assert rules.slips == [(6, 9, 1)] and rules.unexplained() == [4]
    assert _intervals(rules.erased()) == [3, 4, 5]

    # suspect from the second unexplained pilot until only one of the last 16 is left
    angles = [0.0] * 30 + [QUARTER] + [0.0] + [3 * QUARTER] + [0.0] * 30
    rules = run(angles)
    assert not rules.slips and rules.unexplained() == [30, 32]
    assert _intervals(rules.erased()) == list(range(29, 46))

    # slips late in a frame, decided by the next training word
    frame_points = 12
    for first in (9, 10, 11, 12):
        angles = [0.0] * first + [QUARTER] * (frame_points - first) + [QUARTER] + [QUARTER] * 4
        rules = run(angles, frame_points=frame_points)
        assert rules.correction == 1 and len(rules.slips) == 1, (first, rules.slips)
        assert _intervals(rules.erased()) == [first - 1], (first, _intervals(rules.erased()))
    angles = [0.0] * 10 + [QUARTER] + [0.0] + [0.0] * 4
    rules = run(angles, frame_points=frame_points)
    assert not rules.slips and rules.unexplained() == [10] and _intervals(rules.erased()) == [9, 10]

    # isolated wrong pilots, two in every eight: suspect, never loss of lock, never a slip
    angles = [(1 + k % 3) * QUARTER if k % 8 in (1, 3) else rng.normal(0, 0.2) for k in range(400)]
    rules = run(angles)
    assert not rules.lock_lost_at and not rules.slips and rules.points[200].suspect

    # natural pilot errors at a symbol error rate of 2e-3: never loss of lock
    angles = np.where(rng.random(200000) < 2e-3, rng.choice((1, 2, 3), 200000) * QUARTER, 0.0)
    assert not run(angles).lock_lost_at

    # 7 unexplained of 16 keep the lock, 8 lose it
    for wrong, lost in ((7, False), (8, True)):
        angles = [0.0] * 8 + [QUARTER if k % 2 == 0 and k < 2 * wrong else 0.0 for k in range(16)] + [0.0] * 8
        rules = run(angles)
        assert bool(rules.lock_lost_at) == lost and not rules.slips

    # burst of wrong pilots with alternating offsets: every window sums to zero, lock lost at the eighth
    angles = [0.0] * 6 + [(1, 3)[k % 2] * QUARTER for k in range(10)] + [0.0] * 6
    rules = run(angles)
    assert not rules.slips and rules.lock_lost_at == [13]
    assert rules.erased()[5:16].all()

    # weak pilots: a lone 55 degree pilot reads weak, erases nothing under the integrity rules and two
    # intervals under the present ones; a lone 80 degree pilot is strong and disagrees under both
    for degrees, weak in ((55, True), (-55, True), (80, False), (100, False)):
        angles = [0.0] * 40 + [np.radians(degrees)] + [0.0] * 20
        rules = run(angles)
        assert not rules.slips and rules.unexplained() == [40] and rules.points[40].weak == weak, degrees
        assert _intervals(rules.erased()) == [39, 40]
        assert _intervals(rules.erased(weak_pilots=True)) == ([] if weak else [39, 40]), degrees
        assert _intervals(rules.weak_bounded()) == ([39, 40] if weak else [])

    # the same offset twice in one window makes the first disagree; both are unexplained, so the suspect
    # state erases intervals 39 to 55 under either rules
    angles = [0.0] * 40 + [np.radians(55), 0.0, np.radians(55)] + [0.0] * 30
    rules = run(angles)
    assert not rules.points[40].weak and rules.unexplained() == [40, 42]
    assert _intervals(rules.erased(weak_pilots=True)) == list(range(39, 56))

    # two different offsets in one window: the first stays weak, and so does the second when its own
    # window slides
    angles = [0.0] * 40 + [np.radians(55), 0.0, 0.0, np.radians(-55)] + [0.0] * 30
    rules = run(angles)
    assert rules.points[40].weak and rules.points[43].weak

    # a weak pilot in a window that the training word closes with its own quadrant
    frame_points = 12
    angles = [0.0] * 10 + [np.radians(55)] + [0.0] + [0.0] * 4
    rules = run(angles, frame_points=frame_points)
    assert rules.points[10].weak and not rules.slips and _intervals(rules.erased(weak_pilots=True)) == []

    # a confirmed slip leaves no weak pilot, and erases its own interval under both rules
    angles = [0.0] * 4 + [QUARTER - 0.49, QUARTER - 0.49] + [QUARTER] * 6
    rules = run(angles)
    assert not any(point.weak for point in rules.points)
    assert _intervals(rules.erased(weak_pilots=True)) == _intervals(rules.erased()) == [3]

    # the other polarization: the same offset there makes a pilot within 67.5 degrees disagree (pilot 30 at 60
    # degrees on both), opposite offsets leave it weak on each (pilot 80 at +58 and -58 degrees)
    angles = np.zeros((2, 120))
    angles[:, 30] = np.radians(60)
    angles[:, 80] = np.radians((58, -58))
    pair = run_pair(angles)
    for rules in pair:
        assert not rules.points[30].weak and rules.points[80].weak and not rules.slips
        assert _intervals(rules.erased(weak_pilots=True)) == [29, 30]
    assert all(rules.points[30].weak for rules in run_pair(angles, cross_polarization=False))

    # two weak pilots with opposite offsets start the suspect state only when weak pilots count toward its start
    angles = np.zeros((2, 80))
    angles[0, 40], angles[0, 42] = np.radians(55), np.radians(-55)
    pair = run_pair(angles)
    assert pair[0].unexplained() == [40, 42] and pair[0].points[42].weak and not pair[0].points[45].suspect
    assert not pair[0].erased(weak_pilots=True).any() and not pair[1].erased(weak_pilots=True).any()
    earlier = run_pair(angles, cross_polarization=False, weak_starts_suspect=True)
    assert _intervals(earlier[0].erased(weak_pilots=True)) == list(range(41, 56))

    # a quarter slip in interval 38 whose next pilot reads 30 degrees agrees at once, and the window confirms from
    # pilot 40; pilot 39 leans toward the slip and erases interval 38 too, while 20 degrees or a lean the other way
    # do not
    for degrees, slip, leans in ((30, 1, True), (20, 1, False), (-30, 1, False), (-30, 3, True)):
        angles = [0.0] * 39 + [np.radians(degrees)] + [slip * QUARTER] * 20
        rules = run(angles, leaning=True)
        assert rules.slips == [(40, 43, slip)] and rules.points[39].leans == leans and not rules.unexplained()
        assert _intervals(rules.erased(weak_pilots=True)) == ([38, 39] if leans else [39]), (degrees, slip)
        assert _intervals(run(angles).erased()) == [39]

    # Both outputs confirm the same quarter turn from pilot 40 with pilot 39 read 30 degrees toward it and no
    # offset on either, so pilot 39 is taken as old on both. With Y's pilot 39 read 50 degrees the outputs split
    # on it with a mean of 40 degrees, which keeps it old too. With a half turn X's pilot 39 leans.
    for y_degrees, slip, leans in ((30, 1, False), (-10, 1, False), (50, 1, False), (30, 2, True)):
        angles = np.zeros((2, 60))
        angles[:, 40:] = slip * QUARTER
        angles[:, 39] = np.radians((30, y_degrees))
        pair = run_pair(angles, leaning=True)
        assert pair[0].slips == [(40, 43, slip)] and pair[0].points[39].leans == leans, (y_degrees, slip)

    # A quarter turn at pilot 20 read 35 degrees on X and 50 on Y: Y confirms from pilot 20 and X from pilot 21.
    # The mean of 42.5 degrees keeps pilot 20 old on both, so Y's slot 20 goes back to the old correction and
    # agrees, and X's pilot 20 does not lean. Read 40 and 60, the mean of 50 degrees makes it new on both. The
    # same holds at the frame end, where the training word decides X and stands for pilot 21.
    frame_points = 12
    for degrees, new in (((35, 50), False), ((40, 60), True), ((-35, -50), False), ((-40, -60), True)):
        slip = 1 if degrees[0] > 0 else 3
        for j, frame_points in ((20, None), (11, 12)):
            angles = np.zeros((2, 40))
            angles[:, j + 1:] = slip * QUARTER
            angles[:, j] = np.radians(degrees)
            pair = run_pair(angles, frame_points=frame_points, leaning=True)
            assert pair[1].slips[0][::2] == (j, slip) and pair[0].slips[0][::2] == (j + 1, slip), (degrees, j)
            corrections = [rules.points[j].correction for rules in pair]
            assert corrections == [slip if new else 0] * 2, (degrees, j, corrections)
            assert (new or not pair[0].points[j].leans) and not pair[1].points[j].disagrees, (degrees, j)
            assert new or not pair[1].points[j].unvouched, (degrees, j)

    # X reads pilot 20 below the lean limit: with Y's read not strong the split still takes the pilot as old on
    # both (10 and 55 degrees, -5 and -60), while Y at 80 degrees reads like a pilot a whole quarter turn off on
    # one output and leaves the outputs apart
    for degrees, kept in (((10, 55), True), ((-5, 60), True), ((-10, -55), True), ((15, 80), False)):
        slip = 1 if degrees[1] > 0 else 3
        angles = np.zeros((2, 40))
        angles[:, 21:] = slip * QUARTER
        angles[:, 20] = np.radians(degrees)
        pair = run_pair(angles, leaning=True)
        corrections = [rules.points[20].correction for rules in pair]
        assert corrections == ([0, 0] if kept else [0, slip]), (degrees, corrections)
        assert not (pair[1].points[20].unvouched or pair[0].points[20].leans), degrees

    # no split for a half turn
    angles = np.zeros((2, 40))
    angles[:, 21:] = np.pi
    angles[:, 20] = np.radians((30, 150))
    pair = run_pair(angles, leaning=True)
    assert [rules.points[20].correction for rules in pair] == [0, 2]

    # a slip taken at the training word with no window open checks the last pilot of the frame
    frame_points = 12
    for degrees, leans in ((30, True), (20, False)):
        angles = [0.0] * 11 + [np.radians(degrees)] + [QUARTER] * 5
        rules = run(angles, frame_points=frame_points, leaning=True)
        assert rules.slips == [(12, 12, 1)] and rules.points[11].leans == leans
        assert _intervals(rules.erased(weak_pilots=True)) == ([10, 11] if leans else [11]), degrees

    # a quarter slip late in interval 40 whose pilot noise reads 55 degrees toward it confirms from pilot 40,
    # which is not strong and so erases intervals 39 and 40; at 80 degrees it vouches for them. The same holds
    # for a window that the training word decides.
    for degrees, unvouched in ((55, True), (80, False)):
        angles = [0.0] * 40 + [np.radians(degrees)] + [QUARTER] * 20
        rules = run(angles, leaning=True)
        assert rules.slips == [(40, 43, 1)] and rules.points[40].unvouched == unvouched
        assert _intervals(rules.erased(weak_pilots=True)) == ([39, 40] if unvouched else [39]), degrees
        assert _intervals(run(angles).erased()) == [39]
        angles = [0.0] * 10 + [np.radians(degrees)] + [QUARTER] * 6
        rules = run(angles, frame_points=frame_points, leaning=True)
        assert rules.slips == [(10, 12, 1)] and rules.points[10].unvouched == unvouched
        assert _intervals(rules.erased(weak_pilots=True)) == ([9, 10] if unvouched else [9]), degrees

    # fade hold: the pilots from the low-power point on are suspect until 16 in a row agree; pilots taken with
    # a low-power block and the first after them are excused from the lock quality and the hold's count
    rules = run([0.0] * 40, low_power=(10,))
    assert _intervals(rules.erased()) == list(range(9, 28))
    angles = [0.0] * 12 + [(1, 3)[k // 2 % 2] * QUARTER if k % 2 == 0 else 0.0 for k in range(16)] + [0.0] * 40
    assert run(angles).lock_lost_at and run(angles, low_power=(10,)).lock_lost_at
    rules = run(angles, low_power=range(10, 27))
    assert not rules.lock_lost_at and not rules.slips and [k for k in range(60) if rules.points[k].excused] == list(range(10, 28))
    assert rules.points[43].suspect and not rules.points[44].suspect

    # BPSK takes half turns only, and only when all four pilots show them
    angles = [0.0, np.pi + 0.1, np.pi - 0.1, np.pi, np.pi, QUARTER + 0.1]
    assert run(angles, "bpsk").slips == [(1, 4, 2)]
    angles = [0.0, np.pi + 0.1, 0.3, np.pi, np.pi, np.pi, np.pi, np.pi]
    assert run(angles, "bpsk").slips == [(3, 6, 2)]


def test_pilots():
    _self_test()


if __name__ == "__main__":
    _self_test()
    print("pilots: ok")
