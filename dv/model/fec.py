"""FEC-side model: takes the output words of one polarization, checks framing and scores the payload."""

import dataclasses
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import frame  # noqa: E402

# LLR slot of each Gray bit in an output lane; BPSK sends b1 only and leaves slot 1 at zero
LLR_SLOT_B1 = 0
LLR_SLOT_B0 = 1
ROTATION_SHARE = 0.6
# a later frame replaces the expected one only when it matches this well, so a rotated frame is still
# scored against the frame it should have been
RESYNC_AGREEMENT = 0.75
# symbol shifts tried when an interval is checked for a slip
SLIP_SHIFTS = (-2, -1, 1, 2)


@dataclasses.dataclass
class Word:
    frame_start: bool
    erasure: np.ndarray
    llr: np.ndarray
    time: int = None


@dataclasses.dataclass
class Score:
    frames: int = 0
    bits: int = 0
    bit_errors: int = 0
    erased_bits: int = 0
    erased_symbols: int = 0
    payload_symbols: int = 0
    rotated_spans: int = 0
    swapped_spans: int = 0
    slipped_spans: int = 0
    # unerased symbols with a wrong bit, and those of them in a rotated, swapped or slipped span
    wrong_symbols: int = 0
    misplaced_symbols: int = 0
    violations: list = dataclasses.field(default_factory=list)
    frame_index: list = dataclasses.field(default_factory=list)
    erasures: list = dataclasses.field(default_factory=list)
    frames_seen: list = dataclasses.field(default_factory=list)

    @property
    def ber(self):
        """BER of the kept bits."""
        return self.bit_errors / self.bits if self.bits else float("nan")

    @property
    def payload_bits(self):
        return self.bits + self.erased_bits

    @property
    def counted_ber(self):
        """BER as the FEC decoder sees it: an erased bit arrives as LLR 0 and counts as half an error."""
        if not self.payload_bits:
            return float("nan")
        return (self.bit_errors + self.erased_bits / 2) / self.payload_bits

    @property
    def erased_share(self):
        return self.erased_symbols / self.payload_symbols if self.payload_symbols else float("nan")

    def add(self, other):
        for name in ("frames", "bits", "bit_errors", "erased_bits", "erased_symbols", "payload_symbols", "rotated_spans",
                     "swapped_spans", "slipped_spans", "wrong_symbols", "misplaced_symbols"):
            setattr(self, name, getattr(self, name) + getattr(other, name))
        self.violations += other.violations


def words_per_frame(out_lanes):
    return -(-frame.PAYLOAD_LEN // out_lanes)


def unpack_word(value, out_lanes, llr_w=4):
    """Split the packed LLR vector [lane][slot][bit] into signed values, shape (out_lanes, 2)."""
    raw = np.frombuffer(int(value).to_bytes(out_lanes * 2 * llr_w // 8, "little"), dtype=np.uint8)
    nibbles = np.stack([raw & 0xF, raw >> 4], axis=-1).reshape(out_lanes, 2).astype(np.int8)
    return np.where(nibbles >= 8, nibbles - 16, nibbles)


def unpack_bits(value, count):
    return np.array([(int(value) >> index) & 1 for index in range(count)], dtype=bool)


@dataclasses.dataclass
class FrameSeen:
    """One closed frame: the time of its first word, the transmitted frame it matched and what was wrong."""
    time: int
    index: int
    erased: int
    bits: int
    bit_errors: int
    misplaced: int
    wrong_intervals: list = dataclasses.field(default_factory=list)


class FecModel:
    """Collects the words of one polarization, cuts them into frames and scores each frame.

    With labels (the transmitted frames' Gray labels of both polarizations, indexed like transmitted),
    an interval is also checked for the other polarization's data and for a slip of up to two symbols.
    """

    def __init__(self, polarization, out_lanes, transmitted, modulation="qpsk", labels=None):
        self.polarization = polarization
        self.out_lanes = out_lanes
        self.transmitted = transmitted
        self.modulation = modulation
        self.labels = labels
        self.words = []
        self.current = None
        self.frames = []
        self.score = Score()
        self.next_index = None

    def push(self, word):
        per_frame = words_per_frame(self.out_lanes)
        if word.frame_start:
            if self.current is not None:
                self.score.violations.append(
                    f"pol {self.polarization}: frame_start after {len(self.current)} of {per_frame} words")
            self.current = [word]
        elif self.current is None:
            self.score.violations.append(f"pol {self.polarization}: valid word outside a frame")
            return
        else:
            self.current.append(word)
        if len(self.current) == per_frame:
            self._close(self.current)
            self.current = None

    def _close(self, words):
        erasure = np.concatenate([w.erasure for w in words])
        llr = np.concatenate([w.llr for w in words])
        pad = slice(frame.PAYLOAD_LEN, None)
        if not np.all(erasure[pad]):
            self.score.violations.append(f"pol {self.polarization}: padding lane not erased")
        if np.any(llr[erasure] != 0):
            self.score.violations.append(f"pol {self.polarization}: erased lane with nonzero LLR")
        if self.modulation == "bpsk" and np.any(llr[:, LLR_SLOT_B0] != 0):
            self.score.violations.append(f"pol {self.polarization}: BPSK word with a nonzero b0 LLR")
        self.frames.append((erasure[: frame.PAYLOAD_LEN], llr[: frame.PAYLOAD_LEN]))
        self._score(erasure[: frame.PAYLOAD_LEN], llr[: frame.PAYLOAD_LEN], words[0].time)

    def _score(self, erasure, llr, time=None):
        bits_per_symbol = 2 if self.modulation == "qpsk" else 1
        slots = [LLR_SLOT_B1, LLR_SLOT_B0][:bits_per_symbol]
        hard = (llr[:, slots] < 0).astype(np.int8)
        undecided = llr[:, slots] == 0

        # match the frame to a transmitted one, the next in order once the first is found. A frame that
        # hardly matches the next one is searched for among all, because a relock skips frames.
        best, best_agree = self._match(hard, erasure, None if self.next_index is None else [self.next_index])
        if self.next_index is not None and best_agree < RESYNC_AGREEMENT:
            other, other_agree = self._match(hard, erasure, None)
            if other_agree >= RESYNC_AGREEMENT:
                best, best_agree = other, other_agree
        if best is None:
            self.score.violations.append(f"pol {self.polarization}: frame beyond the transmitted data")
            return
        self.next_index = best + 1
        sent = self.transmitted[best][self.polarization]
        keep = ~erasure
        wrong = (hard != sent) | undecided
        self.score.frames += 1
        self.score.frame_index.append(best)
        self.score.erasures.append(erasure.copy())
        self.score.bits += int(np.sum(keep)) * bits_per_symbol
        self.score.bit_errors += int(np.sum(wrong[keep]))
        self.score.erased_bits += int(np.sum(erasure)) * bits_per_symbol
        self.score.erased_symbols += int(np.sum(erasure))
        self.score.payload_symbols += frame.PAYLOAD_LEN
        wrong_symbol = np.any(wrong, axis=1) & keep
        self.score.wrong_symbols += int(np.sum(wrong_symbol))

        # a pilot interval that a rotation, the other polarization or a slip explains better than the
        # identity must be erased
        candidates = self._candidates(best)
        misplaced = 0
        for interval in range(frame.PILOTS):
            members = np.flatnonzero((frame.PAYLOAD_INTERVAL == interval) & keep)
            if len(members) < 8:
                continue
            cause, turn, share = None, 0, 0.0
            for name, reference in candidates:
                for candidate_turn in range(4):
                    if name == "own" and candidate_turn == 0:
                        continue
                    value = np.mean(np.all(_rotate(reference[members], candidate_turn, self.modulation)
                                           == hard[members], axis=1))
                    if value > share:
                        cause, turn, share = name, candidate_turn, value
            identity = np.mean(np.all(sent[members] == hard[members], axis=1))
            if share < ROTATION_SHARE or share <= identity:
                continue
            misplaced += int(np.sum(wrong_symbol[members]))
            if cause == "own":
                self.score.rotated_spans += 1
                self.score.violations.append(
                    f"pol {self.polarization}: frame {best} interval {interval} rotated by {turn} quadrants, not erased")
            elif cause == "other":
                self.score.swapped_spans += 1
                self.score.violations.append(
                    f"pol {self.polarization}: frame {best} interval {interval} carries the other polarization, "
                    f"not erased")
            else:
                self.score.slipped_spans += 1
                self.score.violations.append(
                    f"pol {self.polarization}: frame {best} interval {interval} slipped by {cause} symbols, not erased")
        self.score.misplaced_symbols += misplaced
        self.score.frames_seen.append(FrameSeen(time, best, int(np.sum(erasure)), int(np.sum(keep)) * bits_per_symbol,
                                                int(np.sum(wrong[keep])), misplaced,
                                                sorted(set(frame.PAYLOAD_INTERVAL[wrong_symbol].tolist()))))

    def _candidates(self, index):
        """Payload bits of this polarization, of the other one, and of this one slipped by each shift."""
        bits_per_symbol = 2 if self.modulation == "qpsk" else 1
        own = self.transmitted[index][self.polarization]
        if self.labels is None:
            return [("own", own)]
        labels = self.labels[index]
        result = [("own", own), ("other", self.transmitted[index][1 - self.polarization])]
        for shift in SLIP_SHIFTS:
            positions = np.clip(frame.PAYLOAD_POSITIONS + shift, 0, frame.FRAME_LEN - 1)
            shifted = frame.label_bits(labels[self.polarization, positions])[:, :bits_per_symbol]
            result.append((f"{shift:+d}", shifted))
        return result

    def _match(self, hard, erasure, candidates):
        best, best_agree = None, -1.0
        for index in range(len(self.transmitted)) if candidates is None else candidates:
            if index >= len(self.transmitted):
                continue
            sent = self.transmitted[index][self.polarization]
            agree = np.mean(hard[~erasure] == sent[~erasure]) if np.any(~erasure) else 0.0
            if agree > best_agree:
                best, best_agree = index, agree
        return best, best_agree

    def finish(self):
        """Count an open frame at the end of the run as incomplete only if it is still growing."""
        return self.current is not None and len(self.current) > 0


def _rotate(bits, turn, modulation):
    if modulation == "bpsk":
        return bits ^ (turn == 2) if turn in (0, 2) else np.full_like(bits, -1)
    labels = (bits[:, 0] << 1) | bits[:, 1]
    quadrant = (frame.GRAY_TO_QUADRANT[labels] + turn) % 4
    return frame.label_bits(frame.QUADRANT_TO_GRAY[quadrant])


def words_from_payload(bits, out_lanes, erased=None, flip=None, scale=5):
    """Pack one frame of payload bits (PAYLOAD_LEN, 2) into output words, as the design should."""
    count = words_per_frame(out_lanes) * out_lanes
    llr = np.zeros((count, 2), dtype=np.int8)
    llr[: frame.PAYLOAD_LEN, LLR_SLOT_B1] = np.where(bits[:, 0], -scale, scale)
    llr[: frame.PAYLOAD_LEN, LLR_SLOT_B0] = np.where(bits[:, 1], -scale, scale)
    if flip is not None:
        llr[: frame.PAYLOAD_LEN][flip] *= -1
    erasure = np.ones(count, dtype=bool)
    erasure[: frame.PAYLOAD_LEN] = False if erased is None else erased
    llr[erasure] = 0
    return [Word(index == 0, erasure[index * out_lanes:(index + 1) * out_lanes],
                 llr[index * out_lanes:(index + 1) * out_lanes]) for index in range(count // out_lanes)]


def _self_test():
    source = frame.FrameSource(seed=4)
    for _ in range(3):
        source.next_frame()
    transmitted = source.frames
    for lanes in (64, 8):
        model = FecModel(0, lanes, transmitted)
        for index in range(3):
            for word in words_from_payload(transmitted[index][0], lanes):
                model.push(word)
        assert model.score.frames == 3 and model.score.bit_errors == 0 and not model.score.violations

    # flipped bits count, erased ones do not
    model = FecModel(1, 64, transmitted)
    flip = np.zeros((frame.PAYLOAD_LEN, 2), dtype=bool)
    flip[10, 0] = flip[20, 1] = True
    erased = np.zeros(frame.PAYLOAD_LEN, dtype=bool)
    erased[100:131] = True
    for word in words_from_payload(transmitted[0][1], 64, erased=erased, flip=flip):
        model.push(word)
    assert model.score.bit_errors == 2 and model.score.erased_symbols == 31

    # counted BER: 2 wrong kept bits and 62 erased bits at half an error each, over every payload bit
    score = model.score
    assert score.erased_bits == 62 and score.payload_bits == 2 * frame.PAYLOAD_LEN
    assert score.bits == 2 * (frame.PAYLOAD_LEN - 31)
    assert np.isclose(score.counted_ber, (2 + 31) / (2 * frame.PAYLOAD_LEN))
    assert np.isclose(score.ber, 2 / (2 * (frame.PAYLOAD_LEN - 31)))

    # a wholly erased frame counts as a coin toss, and BPSK erases one bit a symbol
    model = FecModel(0, 64, transmitted)
    for word in words_from_payload(transmitted[0][0], 64, erased=np.ones(frame.PAYLOAD_LEN, dtype=bool)):
        model.push(word)
    assert model.score.counted_ber == 0.5 and model.score.bits == 0 and np.isnan(model.score.ber)
    bpsk = [[bits[:, :1] for bits in pair] for pair in transmitted]
    model = FecModel(0, 64, bpsk, "bpsk")
    erased = np.zeros(frame.PAYLOAD_LEN, dtype=bool)
    erased[:100] = True
    words = words_from_payload(transmitted[0][0], 64, erased=erased)
    for word in words:
        word.llr[:, LLR_SLOT_B0] = 0
        model.push(word)
    assert model.score.erased_bits == 100 and model.score.payload_bits == frame.PAYLOAD_LEN, model.score
    assert np.isclose(model.score.counted_ber, 50 / frame.PAYLOAD_LEN)

    # the sum of two scores counts alike
    total = Score()
    total.add(score)
    total.add(model.score)
    assert total.erased_bits == 162 and np.isclose(total.counted_ber, (2 + 81) / (3 * frame.PAYLOAD_LEN))

    # a rotated interval left unerased is flagged
    model = FecModel(0, 64, transmitted)
    bits = transmitted[1][0].copy()
    members = frame.PAYLOAD_INTERVAL == 40
    bits[members] = _rotate(bits[members], 1, "qpsk")
    for word in words_from_payload(bits, 64):
        model.push(word)
    assert model.score.rotated_spans == 1 and model.score.frame_index == [1]

    # with the labels, the other polarization's data and a slipped span are flagged too
    model = FecModel(0, 64, transmitted, labels=source.labels)
    bits = transmitted[2][0].copy()
    swapped = frame.PAYLOAD_INTERVAL == 50
    bits[swapped] = transmitted[2][1][swapped]
    slipped = frame.PAYLOAD_INTERVAL == 70
    bits[slipped] = frame.label_bits(source.labels[2][0, frame.PAYLOAD_POSITIONS[slipped] + 1])
    for word in words_from_payload(bits, 64):
        model.push(word)
    score = model.score
    assert score.swapped_spans == 1 and score.slipped_spans == 1 and score.rotated_spans == 0, score
    assert score.misplaced_symbols == score.wrong_symbols > 31, score
    assert score.frames_seen[0].misplaced == score.misplaced_symbols

    # framing faults
    model = FecModel(0, 8, transmitted)
    words = words_from_payload(transmitted[0][0], 8)
    for word in words[:10] + words:
        model.push(word)
    words[-1].erasure[:] = False
    model.push(Word(False, np.zeros(8, dtype=bool), np.zeros((8, 2), dtype=np.int8)))
    assert any("frame_start after" in v for v in model.score.violations)

    value = sum(((lane * 2 + slot) % 16) << (4 * (2 * lane + slot)) for lane in range(8) for slot in range(2))
    unpacked = unpack_word(value, 8)
    expected = np.array([[(lane * 2 + slot) % 16 for slot in range(2)] for lane in range(8)])
    assert np.array_equal(unpacked, np.where(expected >= 8, expected - 16, expected))


def test_fec():
    _self_test()


if __name__ == "__main__":
    _self_test()
    print("fec: ok")
