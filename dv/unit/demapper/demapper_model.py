"""Reference model of the soft demapper, written from its specification section."""

import importlib.util
import pathlib

import numpy as np

_here = pathlib.Path(__file__).resolve().parent
_spec = importlib.util.spec_from_file_location("rotation_table", _here / "rotation_table.py")
rotation_table = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(rotation_table)
COS, SIN = rotation_table.table()

LLR_MAX = 7
DM_LAT = 6


def rotate(re, im, phase):
    """Symbol rotated back by its phase field (1024 a turn), in symbol units, rounded half up."""
    quarter, fine = phase >> 8, phase & 255
    a, b = [(re, im), (im, -re), (-re, -im), (-im, re)][quarter]
    c, s = COS[fine], SIN[fine]
    return (c * a + s * b + 512) >> 10, (c * b - s * a + 512) >> 10


def llr(value, scale):
    level = (value * scale + 512) >> 10
    if level == 0:
        return -1 if value < 0 else 1
    return max(-LLR_MAX, min(LLR_MAX, level))


def symbol_llrs(re, im, phase, scale, erased, bpsk):
    if erased:
        return (0, 0), 1
    x, y = rotate(re, im, phase)
    return (llr(x, scale), 0 if bpsk else llr(y, scale)), 0


QUADRANT = {(0, 0): 0, (1, 0): 1, (1, 1): 2, (0, 1): 3}


def differential(current, previous, bpsk):
    """LLRs of symbol k from its own absolute LLRs and those of symbol k - 1."""
    (llrs, erased), (before, erased_before) = current, previous
    if erased or erased_before:
        return (0, 0), 1
    if bpsk:
        bit = int(llrs[0] < 0) ^ int(before[0] < 0)
        size = min(abs(llrs[0]), abs(before[0]))
        return (-size if bit else size, 0), 0
    q = QUADRANT[(int(llrs[0] < 0), int(llrs[1] < 0))]
    q_before = QUADRANT[(int(before[0] < 0), int(before[1] < 0))]
    d = (q - q_before) & 3
    bits = ((d >> 1) ^ (d & 1), d >> 1)
    size = min(abs(llrs[0]), abs(llrs[1]), abs(before[0]), abs(before[1]))
    return tuple(-size if b else size for b in bits), 0


class DemapperModel:
    def __init__(self, lanes, out_lanes, bpsk=False):
        self.lanes = lanes
        self.out_lanes = out_lanes
        self.bpsk = bpsk

    def run(self, schedule, scales, diff=lambda cycle: False):
        """schedule: list of (cycle, block). Returns [(output cycle, frame_start, llr, erasure)].

        A block presented in cycle c joins the packing buffer in cycle c + DM_LAT - 1 and a word
        leaves in that cycle when the buffer holds a full word or the end of a frame.
        """
        arrivals = {c + DM_LAT - 1: (c, b) for c, b in schedule}
        buffer = []
        mode = False
        previous = [((0, 0), 1), ((0, 0), 1)]
        pending_first = False
        words = []
        last = max(arrivals) + 64
        for cycle in range(last):
            arrival = arrivals.get(cycle)
            if arrival is not None:
                arrived, block = arrival
                for j in range(self.lanes):
                    flags = block["flags"][0][j]
                    if flags["first"]:
                        pending_first = True
                        mode = bool(diff(arrived))
                    values = []
                    for p in range(2):
                        f = block["flags"][p][j]
                        erased = f["sat"] or f["burst"] or f["low_power"] or f["erased"]
                        absolute = symbol_llrs(int(block["re"][p, j]), int(block["im"][p, j]),
                                               int(block["phase"][p, j]), scales[p], erased, self.bpsk)
                        values.append(differential(absolute, previous[p], self.bpsk) if mode else absolute)
                        previous[p] = absolute
                    if not flags["payload"]:
                        continue
                    buffer.append({"first": pending_first, "last": flags["last"], "values": values})
                    pending_first = False
            end = next((i for i, e in enumerate(buffer[:self.out_lanes]) if e["last"]), None)
            if end is None and len(buffer) < self.out_lanes:
                continue
            used = self.out_lanes if end is None else end + 1
            word = buffer[:used]
            buffer = buffer[used:]
            llrs = np.zeros((2, self.out_lanes, 2), dtype=np.int64)
            erasure = np.ones((2, self.out_lanes), dtype=np.int64)
            for i, entry in enumerate(word):
                for p in range(2):
                    llrs[p, i] = entry["values"][p][0]
                    erasure[p, i] = entry["values"][p][1]
            words.append((cycle + 1, word[0]["first"], llrs, erasure))
        return words
