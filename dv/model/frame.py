"""Frame layout, symbol mapping and the transmit frame source."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import frame_tables  # noqa: E402

FRAME_LEN = 4096
TRAIN_LEN = frame_tables.TRAIN_LEN
PILOT_SPACING = 32
PILOTS = frame_tables.PILOTS
PAYLOAD_LEN = FRAME_LEN - TRAIN_LEN - PILOTS
INTERVAL_LEN = PILOT_SPACING - 1

# Roles of the symbols of one frame
PILOT_POSITIONS = TRAIN_LEN + PILOT_SPACING * np.arange(PILOTS)
ROLE_TRAINING, ROLE_PILOT, ROLE_PAYLOAD = 0, 1, 2
ROLES = np.full(FRAME_LEN, ROLE_PAYLOAD, dtype=np.int8)
ROLES[:TRAIN_LEN] = ROLE_TRAINING
ROLES[PILOT_POSITIONS] = ROLE_PILOT
PAYLOAD_POSITIONS = np.flatnonzero(ROLES == ROLE_PAYLOAD)
# Pilot interval of every payload symbol (interval i follows pilot i)
PAYLOAD_INTERVAL = (PAYLOAD_POSITIONS - TRAIN_LEN) // PILOT_SPACING

_TRAINING, _PILOTS = frame_tables.tables()
TRAINING_LABELS = np.array(_TRAINING, dtype=np.int8)
PILOT_LABELS = np.array(_PILOTS, dtype=np.int8)

GRAY_TO_QUADRANT = np.array([0, 3, 1, 2], dtype=np.int8)
QUADRANT_TO_GRAY = np.array([0, 2, 3, 1], dtype=np.int8)

assert PAYLOAD_LEN == 3906 and len(PAYLOAD_POSITIONS) == PAYLOAD_LEN


def label_bits(labels):
    """Gray labels to bit pairs (b1, b0), shape (..., 2)."""
    labels = np.asarray(labels)
    return np.stack([(labels >> 1) & 1, labels & 1], axis=-1).astype(np.int8)


def map_qpsk(labels):
    """Gray label to a unit-energy QPSK point, b1 on the sign of I and b0 on the sign of Q."""
    bits = label_bits(labels)
    return ((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1])) / np.sqrt(2)


def map_bpsk(labels):
    """BPSK carries b1 only, on the sign of I."""
    return (1 - 2 * label_bits(labels)[..., 0]).astype(complex)


def quadrant_of(points):
    """Quadrant number q of a QPSK point, q = 0 for (+,+) and counting counterclockwise."""
    angle = np.angle(points) - np.pi / 4
    return np.mod(np.round(angle / (np.pi / 2)), 4).astype(np.int8)


class FrameSource:
    """Frames of both polarizations with random payload, kept for scoring."""

    def __init__(self, seed=1, modulation="qpsk"):
        self.rng = np.random.default_rng(seed)
        self.modulation = modulation
        self.bits_per_symbol = 2 if modulation == "qpsk" else 1
        self.frames = []
        self.labels = []
        # extra rotation (radians) of chosen pilots, keyed by (frame, polarization, pilot)
        self.pilot_rotation = {}

    def next_frame(self):
        """Return labels (2, FRAME_LEN) and store payload bits (2, PAYLOAD_LEN, bits_per_symbol)."""
        labels = np.empty((2, FRAME_LEN), dtype=np.int8)
        labels[:, :TRAIN_LEN] = TRAINING_LABELS
        labels[:, PILOT_POSITIONS] = PILOT_LABELS
        payload = self.rng.integers(0, 4, size=(2, PAYLOAD_LEN), dtype=np.int8)
        if self.modulation == "bpsk":
            payload &= 2
        labels[:, PAYLOAD_POSITIONS] = payload
        bits = label_bits(payload)[..., : self.bits_per_symbol]
        self.frames.append(bits)
        self.labels.append(labels)
        return labels

    def map(self, labels):
        return map_qpsk(labels) if self.modulation == "qpsk" else map_bpsk(labels)

    def modulate(self, labels, index):
        """Symbols of frame index, with the pilot rotations asked for that frame."""
        symbols = self.map(labels)
        for (frame_index, pol, pilot), angle in self.pilot_rotation.items():
            if frame_index == index:
                symbols[pol, PILOT_POSITIONS[pilot]] *= np.exp(1j * angle)
        return symbols


def _self_test():
    source = FrameSource(seed=3)
    labels = source.next_frame()
    points = map_qpsk(labels)
    assert np.allclose(np.abs(points), 1)
    assert np.array_equal(QUADRANT_TO_GRAY[quadrant_of(points)], labels)
    assert np.array_equal(GRAY_TO_QUADRANT[QUADRANT_TO_GRAY], np.arange(4))
    assert np.array_equal(labels[:, PILOT_POSITIONS[5]], PILOT_LABELS[:, 5])
    assert PAYLOAD_INTERVAL[0] == 0 and PAYLOAD_INTERVAL[-1] == PILOTS - 1
    assert np.all(np.bincount(PAYLOAD_INTERVAL) == INTERVAL_LEN)


def test_frame():
    _self_test()


if __name__ == "__main__":
    _self_test()
    print("frame: ok")
