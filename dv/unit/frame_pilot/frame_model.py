"""Reference model of the frame and pilot unit, written from its specification section.

The model takes the same blocks as the unit, with the input cycle of each, and returns the blocks
the unit must emit. Lock decisions are taken at the chain stage, CHAIN_STAGE + 1 cycles after a
block is presented, and the output side sees the chain and slip table as they stand when the block
that releases it is presented plus one cycle.
"""

import importlib.util
import pathlib

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
_spec = importlib.util.spec_from_file_location("frame_tables", ROOT / "dv/model/frame_tables.py")
frame_tables = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(frame_tables)

FRAME_LEN = 4096
TRAIN_LEN = 64
SPACING = 32
PILOTS = 126
TH_COLD = 96
TH_WARM = 120
QUARTER_LIMIT = 512
HALF_LIMIT = 1024
STRONG_LIMIT = 192
LEAN_LIMIT = 64
DOUBT_GUARD = 2
EXCURSION_SPAN = 8
LEAN_BACK = 9
LEAN_RUN = 4
MOVED_LIMIT = 72
RETURN_LIMIT = 51
SHIFT_LIMIT = 36
LEAD_LIMIT = 18
MIXED_LIMIT = 96
SPLIT_LIMIT = 256
WINDOW = 4
CHAIN_STAGE = 11
SLOTS = 64
HIST = 16
SUSPECT_COUNT = 2
CLEAR_COUNT = 1
LOST_COUNT = 8
FADE_CLEAR = 16
ATAN = [512, 302, 160, 81, 41, 20, 10, 5]

GRAY_TO_QUADRANT = {0b00: 0, 0b10: 1, 0b11: 2, 0b01: 3}
TRAINING, PILOT = frame_tables.tables()


def label_quadrant(label, bpsk):
    return 2 * (label >> 1) if bpsk else GRAY_TO_QUADRANT[label]


def training_quadrants(word, bpsk):
    return np.array([label_quadrant(x, bpsk) for x in TRAINING[word]], dtype=np.int64)


def pilot_quadrant(pol, k, bpsk):
    return label_quadrant(PILOT[pol][k], bpsk) if 0 <= k < PILOTS else 0


def decide_span():
    """Symbols from the first payload symbol behind pilot 121 to the end of the next training word. A
    window opened at pilot 123 is decided by that word and can mark pilot 122, which bounds interval
    121, as disagreeing."""
    return FRAME_LEN + TRAIN_LEN - 1 - (TRAIN_LEN + SPACING * (PILOTS - WINDOW - 1) + 1)


def delay_blocks(lanes):
    return (lanes - 1 + decide_span()) // lanes + CHAIN_STAGE


def index_slot(index):
    return 0 if index < TRAIN_LEN else (((index - TRAIN_LEN) >> 5) + 1) % SLOTS


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def off_quarter(value, limit):
    """Whether a phase value lies at least limit from the nearest quarter turn."""
    return abs(signed(value, 8)) >= limit


def cordic(re, im):
    """Angle of (re, im) in 1/4096 turn: fold to the right half plane, eight vectoring steps."""
    if re < 0:
        x, y, z = -re, -im, 2048
    else:
        x, y, z = re, im, 0
    for i in range(8):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return z & 4095


def pilot_measure(re, im, phase, decision, expected, bpsk):
    """Hard offset h0 against correction 0 and the wrapped signed errors e(c) for c = 0..3."""
    angle = ((cordic(re, im) + 2) >> 2) & 1023
    reference = (phase + 256 * expected + (0 if bpsk else 128)) & 1023
    error = (angle - reference) & 1023
    return (decision - expected) & 3, [signed(error - 256 * c, 10) for c in range(4)]


def leans(error, m):
    """Whether a signed pilot error leans toward slip m by LEAN_LIMIT or more."""
    if m == 1:
        return error >= LEAN_LIMIT
    if m == 3:
        return error <= -LEAN_LIMIT
    return abs(error) >= LEAN_LIMIT


class Chain:
    """Per-polarization slip chain state."""

    def __init__(self, correction):
        self.correction = correction
        # open window: (pilot, offset against the correction, signed errors, excused), oldest first
        self.window = []
        self.before = None  # last pilot decided before the window: (pilot, signed error against its final correction)
        self.history = []
        self.recent = []  # last four decided pilots, weak ones counted as explained
        self.suspect = False
        self.lost = False
        self.fade = False
        self.since = 0

    def marked(self):
        """Suspect flag written into a slot: the suspect state or the fade hold."""
        return self.suspect or self.fade

    def push(self, unexplained, weak=False, excused=False):
        """One decided pilot into the lock-quality history, with both tests after it. A weak pilot counts
        toward lost and toward the suspect exit, but not toward the suspect entry. An excused pilot
        (taken in a hold or next to a low-power symbol) counts toward nothing."""
        if excused:
            return
        self.since = min(self.since + 1, FADE_CLEAR)
        self.history = (self.history + [int(unexplained)])[-HIST:]
        self.recent = (self.recent + [int(unexplained and not weak)])[-4:]
        if sum(self.recent) >= SUSPECT_COUNT:
            self.suspect = True
        elif sum(self.history) <= CLEAR_COUNT:
            self.suspect = False
        if sum(self.history) >= LOST_COUNT:
            self.lost = True


class FrameModel:
    def __init__(self, lanes, bpsk=False, miss_limit=3, diff=False, cpe_n=4):
        self.lanes = lanes
        self.reach = EXCURSION_SPAN + max(cpe_n, 4)
        # the lean rule's flags follow a jump by less than the estimate it compares with, N and its longest run
        self.lean_reach = LEAN_BACK + max(cpe_n, 4) + LEAN_RUN - 1
        self.bpsk = bpsk
        self.diff = diff
        self.frame_diff = False
        self.hold = False
        self.frame_modes = []
        self.miss_limit = miss_limit
        self.delay = delay_blocks(lanes)
        self.expected = [training_quadrants(0, bpsk), training_quadrants(1, bpsk)]
        # chain state
        self.state = "search"
        self.misses = 0
        self.swap = 0
        self.next_pos = 0
        self.next_block = 0
        self.chains = [Chain(0), Chain(0)]
        # slot entries: correction, disagree, suspect, weak
        self.table = [[[0, 0, 0, 0] for _ in range(2)] for _ in range(SLOTS)]
        # hard offset of every judged pilot against the correction of its own polarization
        self.offsets = [[0, 0] for _ in range(SLOTS)]
        # doubt entries per input polarization: flagged, first and last flagged offset
        self.doubt = [[[False, 0, 0], [False, 0, 0]] for _ in range(SLOTS)]
        # excursion entries per input polarization: flagged, first and last flagged offset. Slot 63 also
        # takes the first 32 symbols of the training word, the interval after pilot 126.
        self.excursion = [[[False, 0, 0], [False, 0, 0]] for _ in range(SLOTS)]
        # step entries per input polarization: a step flag in the interval, and one on its pilot
        self.step = [[[False, False], [False, False]] for _ in range(SLOTS)]
        # per input polarization, whether the estimate moved between the grid points around an interval, by
        # MOVED_LIMIT and by SHIFT_LIMIT
        self.moved = [[False, False] for _ in range(SLOTS)]
        self.shifted = [[False, False] for _ in range(SLOTS)]
        # per input polarization, the change of the phase field between the grid points that bound an
        # interval
        self.change = [[0, 0] for _ in range(SLOTS)]
        self.grid_phase = [[0, 0], [0, 0]]
        # per output polarization, whether the pilot reads far from every quarter turn
        self.mixed = [[False, False] for _ in range(SLOTS)]
        # per slot, whether the two outputs' errors of the pilot, each against its correction when taken,
        # sum to 45 degrees or more up, and down
        self.pair = [[False, False] for _ in range(SLOTS)]
        # per slot and output polarization, the first pilot of a confirmed window that was not strong against
        # the old correction
        self.unvouched = [[False, False] for _ in range(SLOTS)]
        self.taken = [None, None]
        self.fades = 0
        # slips confirmed, and leaning pilots before them, in the pilot or word step being taken
        self.confirmed = []
        self.leaning = []
        self.history = np.zeros((2, TRAIN_LEN - 1), dtype=np.int64)
        # output side
        self.active = False
        self.position = 0
        self.erase_rest = False
        self.frame_swap = 0
        # events
        self.slips = 0
        self.lock_lost = 0
        self.locks = 0
        self.decisions = []
        self.pilot_count = [0, 0]
        self.pilot_errors = [0, 0]
        self.pilot_events = [0, 0]
        self.aligned_once = False
        self.after_low = False

    # Correlation of one block at every lane
    def correlate(self, decision):
        window = np.concatenate([self.history, decision], axis=1)
        self.history = window[:, -(TRAIN_LEN - 1):]
        result = []
        for j in range(self.lanes):
            segment = window[:, j:j + TRAIN_LEN]
            best = np.zeros((2, 2), dtype=np.int64)
            offset = np.zeros((2, 2), dtype=np.int64)
            for p in range(2):
                for w in range(2):
                    diff = (segment[p] - self.expected[w]) & 3
                    counts = [int(np.sum(diff == o)) for o in range(4)]
                    best[p, w] = max(counts)
                    offset[p, w] = counts.index(best[p, w])
            scores = [best[0, 0] + best[1, 1], best[1, 0] + best[0, 1]]
            offsets = [(offset[0, 0], offset[1, 1]), (offset[1, 0], offset[0, 1])]
            result.append((scores, offsets))
        return result

    def window_sums(self, window, c):
        """Sum over the window of |e_k(c)| - |e_k(c + m)| for every candidate m."""
        candidates = (2,) if self.bpsk else (1, 2, 3)
        return {m: sum(abs(e[c]) - abs(e[(c + m) % 4]) for _, _, e, _ in window) for m in candidates}

    def weak(self, p, window, k, c):
        """Pilot k of a window that confirms no slip: its offset is neither strong nor repeated, and the
        same pilot on the other polarization does not show the same offset."""
        pilot, offset, errors, _ = window[k]
        repeated = any(o == offset for i, (_, o, _, _) in enumerate(window) if i != k)
        both = self.offsets[(pilot + 1) % SLOTS][1 - p] == offset
        return offset != 0 and abs(errors[c]) <= STRONG_LIMIT and not repeated and not both

    def quarter(self, m):
        """A quarter turn of the modulation: 1 or 3 in QPSK, 2 in BPSK."""
        return m == 2 if self.bpsk else m in (1, 3)

    def note_leaning(self, p, m, first):
        """A slip m confirmed from pilot `first` (126 for the training word) is noted, with the pilot
        before the window when its error against its final correction leans toward m."""
        chain = self.chains[p]
        self.confirmed.append((p, first, m))
        if chain.before is not None and leans(chain.before[1], m):
            self.leaning.append((p, first, m, (chain.before[0] + 1) % SLOTS))

    def split(self, q, first, m):
        """Output q confirmed quarter turn m from pilot `first` and the other output's correction changed by
        the same m at the pilot before it, which reads h = 0 on q and h = m on the other, and either q's read
        leans toward m or the other output's read is not strong. That keeps out a pilot that one output reads a
        whole quarter turn off alone. The mean of both outputs' errors of that pilot toward m decides: from 45
        degrees q takes the new correction from that pilot on, below it the other output keeps its old
        correction there and the pilot agrees. Returns whether the pilot was taken as old."""
        if self.bpsk or m not in (1, 3):
            return False
        other = 1 - q
        before, at, after = (first - 1) % SLOTS, first % SLOTS, (first + 1) % SLOTS
        leaning = any(entry[:3] == (q, first, m) for entry in self.leaning)
        if ((self.table[at][other][0] - self.table[before][other][0]) % 4 != m
                or self.offsets[at][q] != 0 or self.offsets[at][other] != m
                or not (leaning or self.unvouched[at][other])):
            return False
        if self.pair[at][0 if m == 1 else 1]:
            self.table[at][q][0] = self.table[after][q][0]
            return False
        self.table[at][other][0] = self.table[before][other][0]
        self.table[at][other][1] = 0
        self.table[at][other][3] = 0
        return True

    def mark_leaning(self):
        """After both polarizations took the same pilot or training word, outputs that split on the pilot
        before a window are resolved, and a leaning pilot disagrees, unless both confirmed the same quarter
        turn from the same pilot and the pilot before reads offset 0 on both, or the pilot was taken as old
        in a split."""
        old = {(q, first % SLOTS) for q, first, m in self.confirmed if self.split(q, first, m)}
        for p, first, m, slot in self.leaning:
            joint = (self.quarter(m) and (1 - p, first, m) in self.confirmed
                     and all(self.offsets[first % SLOTS][q] == 0 for q in range(2)))
            if not joint and (p, slot) not in old:
                self.table[slot][p][1] = 1
                self.table[slot][p][3] = 0
        self.confirmed = []
        self.leaning = []

    def note_pair(self, slot):
        """Both outputs took the pilot of a slot: the sum of their errors against 45 degrees each way."""
        if None in self.taken:
            self.pair[slot] = [False, False]
        else:
            total = sum(self.taken)
            self.pair[slot] = [total >= SPLIT_LIMIT, total <= -SPLIT_LIMIT]
        self.taken = [None, None]

    def decided(self, p, pilot, errors):
        """Pilot decided in its final correction, the candidate before a later window."""
        chain = self.chains[p]
        chain.before = (pilot, errors[chain.correction]) if errors is not None else (pilot, 0)

    def close(self, p, m, missed=False):
        """Decide the open window with slip m (0 for none) from its first pilot on."""
        chain = self.chains[p]
        c = chain.correction
        new = (c + m) % 4
        if m:
            self.slips_block = True
            first = chain.window[0][0] if chain.window else PILOTS
            self.decisions.append((p, first, int(m)))
            self.note_leaning(p, m, first)
        weak = [not missed and m == 0 and self.weak(p, chain.window, k, c) for k in range(len(chain.window))]
        for k, (_, offset, _, excused) in enumerate(chain.window):
            chain.push(offset != m, weak[k], excused)
        for k, (pilot, offset, errors, _) in enumerate(chain.window):
            # a first pilot within 67.5 degrees of the old correction may have been taken before the slip
            unsure = k == 0 and m != 0 and abs(errors[c]) <= STRONG_LIMIT
            self.unvouched[(pilot + 1) % SLOTS][p] = unsure
            self.table[(pilot + 1) % SLOTS][p] = [new, int((offset != m and not weak[k]) or unsure), chain.marked(),
                                                  int(weak[k])]
        chain.correction = new
        if chain.window:
            self.decided(p, *chain.window[-1][::2])
        chain.window = []

    def step_word(self, hit, offsets):
        for p in range(2):
            chain = self.chains[p]
            self.close(p, (offsets[p] - chain.correction) % 4 if hit else 0, missed=not hit)
            for slot in (SLOTS - 1, 0):
                self.table[slot][p] = [chain.correction, 0 if hit else 1, chain.marked(), 0]
                self.unvouched[slot][p] = False
            chain.before = None
        self.mark_leaning()

    def step_pilot(self, p, pilot, judged, h0, errors, excused=False):
        chain = self.chains[p]
        slot = (pilot + 1) % SLOTS
        c = chain.correction
        self.taken[p] = errors[c] if judged else None
        self.unvouched[slot][p] = False
        if not judged:
            self.table[slot][p] = [c, 1, chain.marked(), 0]
            self.offsets[slot][p] = 0
            if not chain.window:
                self.decided(p, pilot, None)
            return
        offset = (h0 - c) % 4
        self.offsets[slot][p] = offset
        self.event_block[p] = True
        self.pilot_count[p] += 1
        self.pilot_errors[p] += int(offset != 0)
        if not chain.window and offset == 0:
            chain.push(False, excused=excused)
            self.table[slot][p] = [c, 0, chain.marked(), 0]
            self.decided(p, pilot, errors)
            return
        chain.window.append((pilot, offset, errors, excused))
        if len(chain.window) < WINDOW:
            self.table[slot][p] = [c, int(offset != 0), chain.marked(), 0]
            return
        sums = self.window_sums(chain.window, c)
        best = max(sums, key=lambda m: (sums[m], -m))
        limit = HALF_LIMIT if best == 2 else QUARTER_LIMIT
        confirmed = sums[best] > limit
        if self.bpsk and any(o != 2 for _, o, _, _ in chain.window):
            confirmed = False
        if confirmed:
            self.close(p, best)
            return
        # slide to the next offset pilot
        window = chain.window
        first_weak = self.weak(p, window, 0, c)
        chain.push(True, first_weak, window[0][3])
        self.decided(p, *window[0][::2])
        rest = window[1:]
        while rest and rest[0][1] == 0:
            chain.push(False, excused=rest[0][3])
            self.decided(p, *rest[0][::2])
            rest = rest[1:]
        chain.window = rest
        for number, (k, o, _, _) in enumerate(window):
            weak = number == 0 and first_weak
            self.table[(k + 1) % SLOTS][p] = [c, int(o != 0 and not weak), chain.marked(), int(weak)]

    def note_low(self, block, block_pos):
        """Whether pilots of this block are excused by a low-power symbol in it or since the pilot before."""
        low_power = bool(block["low_power"].any())
        excused = low_power or self.after_low
        if low_power:
            self.after_low = True
        elif any((block_pos + j) % FRAME_LEN >= TRAIN_LEN and (block_pos + j) % SPACING == 0
                 for j in range(self.lanes)):
            self.after_low = False
        return excused

    def chain_block(self, block, frame_warm, hold=False):
        """One block at the chain stage. Returns (delta, swap) when the input alignment moves."""
        lanes = self.lanes
        corr = block["corr"]
        aligned = block["aligned"]
        pos = self.next_pos
        block_pos = pos
        self.next_pos = (self.next_pos + lanes) % FRAME_LEN
        self.next_block = (block["number"] + 1) % 256
        self.slips_block = False
        self.event_block = [False, False]
        expect = (TRAIN_LEN - 1 - pos) % FRAME_LEN
        here = expect < lanes
        hit = False
        offsets = None
        if here and aligned:
            scores, offs = corr[expect]
            hit = scores[self.swap] >= TH_COLD
            offsets = offs[self.swap]
        start = stop = word = missed = False
        realign = None
        if self.state == "search":
            found = [j for j in range(lanes) if max(corr[j][0]) >= TH_COLD]
            if found:
                j = found[0]
                scores, offs = corr[j]
                swap = 1 if scores[1] > scores[0] else 0
                block_pos = (TRAIN_LEN - 1 - j) % FRAME_LEN
                delta = (block_pos - block["carried_pos"]) % FRAME_LEN
                if not (self.aligned_once and delta == 0 and swap == self.swap):
                    realign = (delta, swap)
                    self.aligned_once = True
                self.swap = swap
                self.next_pos = (block_pos + lanes) % FRAME_LEN
                offsets = offs[swap]
                if frame_warm and scores[swap] >= TH_WARM:
                    self.state = "locked"
                    start = True
                else:
                    self.state = "confirm"
        elif self.state == "confirm":
            if here:
                if hit:
                    self.state = "locked"
                    start = True
                else:
                    self.state = "search"
        else:
            if here:
                if hit:
                    self.misses = 0
                    word = True
                elif self.misses + 1 >= self.miss_limit:
                    self.state = "search"
                    stop = True
                else:
                    self.misses += 1
                    word = True
                    missed = True
        if start:
            self.locks += 1
            self.misses = 0
            self.chains = [Chain(offsets[0]), Chain(offsets[1])]
            for p in range(2):
                self.table[0][p] = [offsets[p], 0, False, 0]
                self.table[SLOTS - 1][p] = [offsets[p], 0, False, 0]
        if (self.state == "locked" or start) and not stop and block["low_power"].any():
            self.fades += 1
            for chain in self.chains:
                chain.fade = True
                chain.since = 0
        if word:
            self.step_word(not missed, offsets if not missed else (0, 0))
        excused = self.note_low(block, block_pos) or hold
        if (self.state == "locked" or start) and not stop:
            judged = aligned and realign is None
            for j in range(lanes):
                index = (block_pos + j) % FRAME_LEN
                if index % SPACING or index < TRAIN_LEN:
                    continue
                pilot = (index - TRAIN_LEN) // SPACING
                for p in range(2):
                    h0, errors = block["pilots"][j][p] if judged else (0, None)
                    self.step_pilot(p, pilot, judged, h0, errors, excused)
                self.note_pair((pilot + 1) % SLOTS)
                self.mark_leaning()
            # the fade hold ends once a step, after its slots are written
            for chain in self.chains:
                if chain.fade and chain.since >= FADE_CLEAR and sum(chain.history[-HIST:]) == 0:
                    chain.fade = False
        self.slips += int(self.slips_block)
        for p in range(2):
            self.pilot_events[p] += int(self.event_block[p])
        return realign

    def measure_factory(self, block, pos, swap):
        """Pilot measurements of a block on the grid the input side holds."""
        lanes = self.lanes
        pilots = {}
        for j in range(lanes):
            index = (pos + j) % FRAME_LEN
            if index % SPACING:
                continue
            k = (index - TRAIN_LEN) >> 5 if index >= TRAIN_LEN else -1
            results = []
            for p in range(2):
                source = p ^ swap
                expected = pilot_quadrant(p, k, self.bpsk)
                results.append(pilot_measure(int(block["re"][source, j]), int(block["im"][source, j]),
                                             int(block["phase"][source, j]), int(block["decision"][source, j]),
                                             expected, self.bpsk))
            pilots[j] = results
        return pilots

    def write_doubt(self, block, pos, aligned):
        """Doubt flags of a block into the table of its intervals, on the input side's grid."""
        if not aligned:
            return
        flags = block["doubt"] | block["excursion"]
        touched = {}
        for j in range(self.lanes):
            index = (pos + j) % FRAME_LEN
            if TRAIN_LEN > index >= SPACING:
                continue
            # the first 32 training symbols take the excursion entry of slot 63 only
            slot = index_slot(index) if index >= TRAIN_LEN else SLOTS - 1
            opened, flagged, excursion, step = touched.get((slot, index < TRAIN_LEN),
                                                           (False, [[], []], [[], []], [[], []]))
            opened = opened or index % SPACING == 0
            for r in range(2):
                if flags[r, j]:
                    flagged[r].append(index % SPACING)
                if block["excursion"][r, j]:
                    excursion[r].append(index % SPACING)
                if block["doubt"][r, j]:
                    step[r].append(index % SPACING)
            touched[(slot, index < TRAIN_LEN)] = (opened, flagged, excursion, step)
        for (slot, word), (opened, flagged, excursion, step) in sorted(touched.items(), key=lambda item: item[0][1]):
            for r in range(2):
                if not word:
                    entry = self.doubt[slot][r]
                    if opened or not entry[0]:
                        entry = [False, 0, 0]
                    if flagged[r]:
                        entry = [True, entry[1] if entry[0] else flagged[r][0], flagged[r][-1]]
                    self.doubt[slot][r] = entry
                    if opened:
                        self.step[slot][r] = [bool(step[r]), 0 in step[r]]
                    elif step[r]:
                        self.step[slot][r][0] = True
                entry = self.excursion[slot][r]
                if opened or not entry[0]:
                    entry = [False, 0, 0]
                if excursion[r]:
                    entry = [True, entry[1] if entry[0] else excursion[r][0], excursion[r][-1]]
                self.excursion[slot][r] = entry
        # the estimate's movement across every interval whose closing grid point is in this block
        for j in range(self.lanes):
            index = (pos + j) % FRAME_LEN
            if index % SPACING:
                continue
            for r in range(2):
                older, newer = self.grid_phase[r]
                phase = int(block["phase"][r, j])
                target = index_slot(index) - 1 if index >= TRAIN_LEN + SPACING else (PILOTS % SLOTS if index == 0 else None)
                if target is not None:
                    # a movement that the last interval took back by RETURN_LIMIT or more is no one-way move,
                    # with the signs read within half a turn rather than folded to a quarter turn (a half
                    # turn in BPSK)
                    movement = signed(phase - older, 9 if self.bpsk else 8)
                    travel, last = signed(phase - older, 10), signed(phase - newer, 10)
                    returned = (travel < 0) != (last < 0) and abs(last) >= RETURN_LIMIT
                    self.moved[target][r] = abs(movement) >= MOVED_LIMIT and not returned
                    # a late jump has moved it by the middle grid point already
                    lead = signed(newer - older, 10)
                    ahead = (lead < 0) == (travel < 0) and abs(lead) >= LEAD_LIMIT
                    leading = abs(movement) >= SHIFT_LIMIT and ahead
                    self.shifted[target][r] = (abs(movement) >= MOVED_LIMIT or leading) and not returned
                if index >= TRAIN_LEN or index == 0:
                    self.change[(index_slot(index) - 1) % SLOTS if index else PILOTS % SLOTS][r] = phase - newer
                self.grid_phase[r] = [newer, phase]

    def write_mixed(self, block, realign):
        """Whether each judged pilot reads far from every quarter turn, on the grid the input side held."""
        if not block["aligned"] or realign is not None:
            return
        for j, results in block["pilots"].items():
            index = (block["carried_pos"] + j) % FRAME_LEN
            if index < TRAIN_LEN:
                continue
            for p in range(2):
                self.mixed[index_slot(index)][p] = off_quarter(results[p][1][0], MIXED_LIMIT)

    def changes(self, slot, pol):
        """Whether the correction of a polarization changes between a slot and the next one."""
        return self.table[slot % SLOTS][pol][0] != self.table[(slot + 1) % SLOTS][pol][0]

    def step_between(self, slot, pol, before=True, on_pilot=True):
        """Step flag of an output polarization's input in the interval of a slot or on the next slot's pilot."""
        source = pol ^ self.frame_swap
        return ((before and self.step[slot % SLOTS][source][0])
                or (on_pilot and self.step[(slot + 1) % SLOTS][source][1]))

    def turned(self, slot, pol):
        """Whether the phase field of an output polarization's input turned across the interval of a slot by
        the quarter turns s = -m that the change of correction m at the next pilot takes back, while the
        other input's field stayed within MOVED_LIMIT of a quarter turn. The demapper turns by
        phase + 256 c, which an estimator slip leaves where it was."""
        m = (self.table[(slot + 1) % SLOTS][pol][0] - self.table[slot % SLOTS][pol][0]) % 4
        source = pol ^ self.frame_swap
        own = self.change[slot % SLOTS][source]
        other = self.change[slot % SLOTS][1 - source]
        return abs(signed(own - 256 * (-m), 10)) <= MOVED_LIMIT and abs(signed(other, 8)) < MOVED_LIMIT

    def unexplained(self, slot, pol, before=True, on_pilot=True):
        """A change of correction at the pilot after a slot that no estimator slip of that output explains:
        a step flag and the phase field's turn must both be there."""
        return self.changes(slot, pol) and not (self.step_between(slot, pol, before, on_pilot)
                                                and self.turned(slot, pol))

    def joint_change(self, slot):
        """Both outputs change their correction at the pilot of a slot by the same nonzero quarter turns."""
        at = [(self.table[slot % SLOTS][q][0] - self.table[(slot - 1) % SLOTS][q][0]) % 4 for q in range(2)]
        return at[0] != 0 and at[0] == at[1]

    def decided_new(self, slot):
        """Outside a differential frame always true. In one, both outputs read the pilot of a slot at the
        offset m by which their correction changes there, so that the difference after it has a reference
        in the new quadrant."""
        if not self.frame_diff:
            return True
        at = [(self.table[slot % SLOTS][q][0] - self.table[(slot - 1) % SLOTS][q][0]) % 4 for q in range(2)]
        return all(self.offsets[slot % SLOTS][q] == at[q] for q in range(2))

    def carried(self, slot, source):
        """Flags of the interval of a slot that a one-way jump late in the interval before, or just before its
        pilot, left there: the estimate shifted for good across the interval on both inputs, the interval before
        holds a flag within the excursion reach of its end or, holding no flag at all, both outputs change their
        correction at the pilot by the same quarter turns (decided_new), and this interval's flags continue that
        run: the first at offset 0 or 1, and
        the last no farther from the last flag of the interval before, or from the pilot when that interval
        holds no flag within the reach, than a jump's flags reach."""
        before = self.doubt[(slot - 1) % SLOTS][source]
        own = self.doubt[slot % SLOTS][source]
        excursion = self.excursion[slot % SLOTS][source]
        past = SPACING - before[2]
        late = before[0] and past < self.reach
        if not late:
            past = 0
        return (all(self.shifted[slot % SLOTS]) and (late or (self.joint_change(slot) and not before[0]
                                                             and self.decided_new(slot)))
                and (not excursion[0] or excursion[2] + past < self.reach)
                and (not own[0] or (own[1] <= 1 and own[2] + past < self.lean_reach)))

    def turned_on_pilot(self, slot):
        """Both outputs change their correction at a slot's pilot by the same quarter turn m of the modulation and
        keep it at the next pilot, and the pilot's hard offset is 0 or m on both."""
        entries = [self.table[(slot + d) % SLOTS] for d in (-1, 0, 1)]
        at = [(entries[1][q][0] - entries[0][q][0]) % 4 for q in range(2)]
        next_ = [(entries[2][q][0] - entries[1][q][0]) % 4 for q in range(2)]
        offsets = self.offsets[slot % SLOTS]
        between = self.quarter(at[0]) and all(offsets[q] in (0, at[0]) for q in range(2))
        return at[0] == at[1] and between and next_ == [0, 0]

    def first_joint(self, slot):
        """A slot's pilot disagrees on an output, both outputs change their correction at it by the same m and
        keep it at the next pilot, m is a quarter turn of the modulation and the pilot's hard offset is 0 or m on
        both."""
        entries = [self.table[(slot + d) % SLOTS] for d in (-1, 0, 1)]
        at = [(entries[1][q][0] - entries[0][q][0]) % 4 for q in range(2)]
        next_ = [(entries[2][q][0] - entries[1][q][0]) % 4 for q in range(2)]
        offsets = self.offsets[slot % SLOTS]
        between = self.quarter(at[0]) and all(offsets[q] in (0, at[0]) for q in range(2))
        return any(entries[1][q][1] for q in range(2)) and at[0] == at[1] and between and next_ == [0, 0]

    def mark(self, block):
        """Output side for one block leaving the delay line."""
        lanes = self.lanes
        distance = (self.next_block - block["number"]) % 256
        lock_pos = (self.next_pos - distance * lanes) % FRAME_LEN
        locked = self.state == "locked"
        end_lane = (FRAME_LEN - 1 - self.position) % FRAME_LEN
        ends_here = self.active and end_lane < lanes
        start_lane = (-lock_pos) % FRAME_LEN
        starts_here = (locked and not self.hold and start_lane < lanes
                       and (not self.active or (ends_here and start_lane > end_lane)))
        erase_now = self.erase_rest or (self.active and (not locked or lock_pos != self.position))
        out = {"role": [], "erased": np.zeros((2, lanes), dtype=bool), "correction": np.zeros((2, lanes), dtype=np.int64),
               "swap": np.zeros(lanes, dtype=np.int64), "index": [-1] * lanes}
        for j in range(lanes):
            in_old = self.active and j <= end_lane
            in_new = starts_here and j >= start_lane
            if not (in_old or in_new):
                out["role"].append(None)
                continue
            index = (self.position + j) % FRAME_LEN if in_old else j - start_lane
            out["index"][j] = index
            out["swap"][j] = self.frame_swap if in_old else self.swap
            if index < TRAIN_LEN:
                role = "training"
            elif index % SPACING == 0:
                role = "pilot"
            else:
                role = "payload"
            out["role"].append(role)
            slot = index_slot(index)
            for p in range(2):
                if in_new:
                    out["correction"][p, j] = 0 if self.diff else self.table[0][p][0]
                    continue
                entry = self.table[slot][p]
                after = self.table[(slot + 1) % SLOTS][p]
                out["correction"][p, j] = 0 if self.frame_diff else entry[0]
                erased = erase_now
                source = p ^ self.frame_swap
                # a suspect flag on either polarization erases both outputs, and so does a disagreeing pilot
                suspect = any(self.table[slot][q][2] or self.table[(slot + 1) % SLOTS][q][2] for q in range(2))
                bounds = (self.table[slot], self.table[(slot + 1) % SLOTS])
                # a pilot read between two corrections, which both outputs then confirm the same slip from,
                # vouches for the interval after it
                disagree = ((any(bounds[0][q][1] and not bounds[0][q][3] for q in range(2))
                             and not self.first_joint(slot))
                            or any(bounds[1][q][1] and not bounds[1][q][3] for q in range(2)))
                last_interval = index >= TRAIN_LEN + SPACING * (PILOTS - 1)
                # a doubt flag of one output erases the interval on both where the other output supports
                # it, with a mixed pilot after it or a flag in the next interval
                interval = (index - TRAIN_LEN) // SPACING
                opening = TRAIN_LEN <= index < TRAIN_LEN + SPACING
                # flags that a one-way jump late in the interval before ran on across the pilot erase
                # nothing here, neither whole, nor by span, nor with the other output's support
                carried = [not opening and self.carried(slot, q ^ self.frame_swap) for q in range(2)]
                flagged = [self.doubt[slot][q ^ self.frame_swap][0] and not carried[q] for q in range(2)]
                support = [(interval + 1 < PILOTS and (self.mixed[(slot + 1) % SLOTS][q]
                                                       or self.doubt[(slot + 1) % SLOTS][q ^ self.frame_swap][0]))
                           or (interval + 2 < PILOTS and self.mixed[(slot + 2) % SLOTS][q]) for q in range(2)]
                mixed_step = not last_interval and ((flagged[0] and support[1]) or (flagged[1] and support[0]))
                if role == "payload" and self.frame_diff:
                    flag_here = block["doubt"][source, j] or block["excursion"][source, j]
                    flagged_here, first, last = self.doubt[slot][source]
                    in_span = flagged_here and first - DOUBT_GUARD <= index % SPACING <= last + DOUBT_GUARD
                    erased = erased or suspect or ((flag_here or in_span) and not carried[p])
                    # a change of correction that no estimator slip explains is a carrier jump, whose
                    # difference is wrong somewhere in the interval. Pilot 0 has the training word before it
                    # and the word itself no step entry, so each is explained from its other side only.
                    # A pilot that disagrees before such a change on its output can be a read-back pilot
                    # after the jump, so the interval before it goes too (the word never leans).
                    word_next = interval == PILOTS - 2
                    if last_interval:
                        changed = (any(self.unexplained(slot, q, on_pilot=False) for q in range(2))
                                   or any(self.unexplained(slot - 1, q) and self.unexplained(0, 1 - q, before=False)
                                          for q in range(2)))
                    else:
                        changed = (any(self.unexplained(slot, q) for q in range(2))
                                   or any(self.unexplained(slot - 1, q, before=not opening)
                                          and self.unexplained(slot + 1, 1 - q, on_pilot=not word_next)
                                          for q in range(2))
                                   or any(self.table[(slot + 1) % SLOTS][q][1] and not self.table[(slot + 1) % SLOTS][q][3]
                                          and self.unexplained(slot + 1, q, on_pilot=not word_next)
                                          for q in range(2)))
                    erased = erased or changed or mixed_step
                elif role == "payload":
                    # a change of correction on either output at pilot k + 1 erases interval k on both, and so do
                    # changes on the two outputs at pilots k and k + 2; slots 63 and 0 both hold the training word,
                    # so interval 125 takes the next frame's pilot 0 (slots 0 and 1) as pilot k + 2
                    later = 0 if last_interval else slot + 1
                    changed = (any(self.changes(slot, q) for q in range(2))
                               or any(self.changes(slot - 1, q) and self.changes(later, 1 - q) for q in range(2)))
                    erased = erased or disagree or suspect or changed
                    flagged, first, last = self.doubt[slot][p ^ self.frame_swap]
                    in_span = first - DOUBT_GUARD <= index % SPACING <= last + DOUBT_GUARD
                    before = not opening and self.doubt[(slot - 1) % SLOTS][p ^ self.frame_swap][0]
                    beyond = self.doubt[(slot + 1) % SLOTS][p ^ self.frame_swap][0]
                    # a flag on the pilot alone, where both outputs turn their correction at that pilot, is
                    # the step of the carrier inside the pilot's period
                    on_turned_pilot = self.turned_on_pilot(slot) and first == 0 and last == 0
                    erased = erased or (flagged and in_span and not carried[p] and not on_turned_pilot)
                    erased = erased or (entry[3] and (flagged or before)) or (after[3] and (flagged or beyond))
                    erased = erased or (opening and bool(self.table[0][p][1]))
                    # an excursion flag erases its interval, and the interval before when it comes within the
                    # estimator's reach of the interval's start, or anywhere in the training word after interval 125
                    next_flagged, next_first, _ = self.excursion[(slot + 1) % SLOTS][source]
                    moved = all(self.moved[(slot + 1) % SLOTS]) and not last_interval
                    erased = erased or (self.excursion[slot][source][0] and not carried[p])
                    erased = erased or (next_flagged and (next_first < self.reach or last_interval) and not moved)
                    erased = erased or mixed_step
                out["erased"][p, j] = bool(erased)
        if starts_here:
            self.active = True
            self.position = lanes - start_lane
            self.erase_rest = False
            self.frame_swap = self.swap
            self.frame_diff = self.diff
            self.frame_modes.append(self.diff)
        elif ends_here:
            self.active = False
            self.erase_rest = False
        elif self.active:
            self.position = (self.position + lanes) % FRAME_LEN
            self.erase_rest = erase_now
        return out

    def run(self, schedule, controls):
        """schedule: list of (cycle, block) with block arrays re, im, phase, decision (pol, lane).

        controls(cycle) returns (frame_run, frame_warm), optionally followed by ctrl.hold and
        cfg.diff_decode. Returns the expected output blocks in order.
        """
        lanes = self.lanes
        input_pos = 0
        input_swap = 0
        input_aligned = False
        blocks = []
        for number, (cycle, block) in enumerate(schedule):
            entry = dict(block)
            entry["cycle"] = cycle
            entry["number"] = number % 256
            blocks.append(entry)
        chain_at = {b["cycle"] + CHAIN_STAGE + 1: b for b in blocks}
        by_cycle = {b["cycle"]: b for b in blocks}
        outputs = []
        next_output = 0
        self.status_trace = []
        for cycle in range(blocks[-1]["cycle"] + CHAIN_STAGE + 2):
            # chain stage, with the control inputs registered on entry
            registered = controls(cycle - 1) if cycle > 0 else (False, False)
            frame_run, frame_warm = registered[:2]
            hold = bool(registered[2]) if len(registered) > 2 else False
            lost_now = self.state == "locked" and any(c.lost for c in self.chains)
            block = chain_at.get(cycle)
            realign = None
            if not frame_run or lost_now:
                self.lock_lost += int(lost_now)
                self.state = "search"
                if block is not None:
                    self.note_low(block, self.next_pos)
                    self.next_pos = (self.next_pos + lanes) % FRAME_LEN
                    self.next_block = (block["number"] + 1) % 256
            elif block is not None:
                realign = self.chain_block(block, frame_warm, hold)
            if block is not None:
                self.write_mixed(block, realign)
            self.status_trace.append((int(self.state == "locked"), self.swap))
            # input side
            b = by_cycle.get(cycle)
            if b is not None:
                b["corr"] = self.correlate(b["decision"])
                b["aligned"] = input_aligned and realign is None
                b["carried_pos"] = input_pos
                b["pilots"] = self.measure_factory(b, input_pos, input_swap)
                self.write_doubt(b, input_pos, b["aligned"])
            if realign is not None:
                delta, swap = realign
                input_pos = (input_pos + delta) % FRAME_LEN
                input_swap = swap
                input_aligned = True
                for other in blocks:
                    if block["cycle"] < other["cycle"] < cycle:
                        other["aligned"] = False
            if b is not None:
                input_pos = (input_pos + lanes) % FRAME_LEN
            # marking sees the chain state registered at the end of this cycle
            while next_output + self.delay < len(blocks) and blocks[next_output + self.delay]["cycle"] + 1 == cycle:
                registered = controls(cycle)
                self.hold = bool(registered[2]) if len(registered) > 2 else False
                self.diff = bool(registered[3]) if len(registered) > 3 else self.diff
                marked = self.mark(blocks[next_output])
                marked["block"] = blocks[next_output]
                outputs.append(marked)
                next_output += 1
        return outputs
