"""One-way jumps near the ends of pilot intervals on the floating-point model, by fold and place."""

import argparse
import collections
import json
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "top"))
import channel  # noqa: E402
import frame  # noqa: E402
import receiver  # noqa: E402
import test_top_slips as slips  # noqa: E402
from slip_curve import _Output  # noqa: E402

ANGLES = (20, -30, 40, 60, -70, 110, 135, -150, 160, 45, -45, -20, 15, -110, 70, -135, 25, -160, -40, 30, -60, 105,
          -15, 50)
OFFSETS = tuple(range(0, 7)) + (8, 10) + tuple(range(24, 32))
# Six jumps every other frame, from frame 16 on, after the model has locked
JUMPS_PER_FRAME = 6
FIRST_FRAME = 16
# An interval counts as corrupted on an output from this many erased symbols, or one wrong symbol. At 14 dB a
# noise flag can erase a few symbols anywhere.
CLEAN_ERASED, NOISY_ERASED = 1, 16


class _Stepped(int):
    """A symbol index whose phase step the channel places half a symbol before the symbol's centre, at the start
    of its period."""

    def __mul__(self, other):
        return int(self) * other - round(0.5 * other)

    __rmul__ = __mul__


def _place(rng, count):
    events = []
    for number in range(count):
        degrees = ANGLES[number % len(ANGLES)]
        offset = int(rng.choice(OFFSETS))
        frame_index = FIRST_FRAME + 2 * (number // JUMPS_PER_FRAME)
        pilot = 8 + 20 * (number % JUMPS_PER_FRAME) + int(rng.integers(0, 4))
        events.append((degrees, offset, frame_index * frame.FRAME_LEN + frame.TRAIN_LEN
                       + frame.PILOT_SPACING * pilot + offset))
    return events


def _place_name(offset):
    return "pilot" if offset == 0 else "early" if offset <= 10 else "late"


def run_point(snr_db, seed, count, cpe_n):
    """Rows of (place, fold, corrupted intervals of the worse output, wrong symbols) for one run."""
    rng = np.random.default_rng(seed + 5)
    config = channel.ChannelConfig(snr_db=snr_db, seed=seed, jones=channel.jones_matrix(*rng.uniform(0, np.pi / 2, 3)),
                                   freq_offset=float(rng.uniform(-2e9, 2e9)), loading=6.0)
    source = frame.FrameSource(seed=seed + 1000)
    events = _place(rng, count)
    for degrees, _, symbol in events:
        config.events.append(channel.Event(_Stepped(symbol), "phase_jump", float(np.radians(degrees))))
    link = channel.Channel(config, source)
    model = receiver.ReceiverModel(receiver.ReceiverConfig(cpe_n=cpe_n))
    model.run(link.samples(2 * (events[-1][2] + 3 * frame.FRAME_LEN)))
    outputs = [_Output(pol, model.rerun_frames("specified"), source) for pol in range(2)]
    tables = [slips.interval_table(output) or {} for output in outputs]
    least = CLEAN_ERASED if snr_db >= 30 else NOISY_ERASED
    rows = []
    for degrees, offset, symbol in events:
        interval = slips.interval_id(symbol)
        around = range(interval - 2, interval + 3)
        corrupted = [sum(1 for i in around if i in table and (table[i][0] >= least or table[i][1]))
                     for table in tables]
        wrong = sum(table.get(i, (0, 0))[1] for table in tables for i in around)
        missing = sum(1 for table in tables for i in around if i not in table)
        fold = abs(degrees - 90 * round(degrees / 90))
        rows.append((_place_name(offset), fold, max(corrupted), wrong, missing))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--snr", type=float, nargs="+", default=[60.0, 14.0])
    parser.add_argument("--seeds", type=int, nargs="+", default=[11, 12, 13, 31, 32])
    parser.add_argument("--events", type=int, default=96)
    parser.add_argument("--cpe-n", type=int, default=4)
    parser.add_argument("--output", default=None)
    args = parser.parse_args()

    summary = {"cpe_n": args.cpe_n, "points": []}
    status = 0
    for snr_db in args.snr:
        table = collections.defaultdict(lambda: [0, 0, 0])
        for seed in args.seeds:
            for place, fold, corrupted, wrong, missing in run_point(snr_db, seed, args.events, args.cpe_n):
                row = table[(place, fold)]
                row[0] += 1
                row[1] += corrupted > 1
                row[2] += wrong > 0
                status |= bool(missing)
        print(f"one-way jumps at {snr_db} dB, N = {args.cpe_n}, seeds {args.seeds}")
        print(f" {'place':6s} {'fold':>4s} {'events':>6s} {'two intervals':>13s} {'wrong':>5s}")
        for (place, fold), (events, two, wrong) in sorted(table.items()):
            print(f" {place:6s} {fold:4d} {events:6d} {two:13d} {wrong:5d}")
        totals = np.sum([row for row in table.values()], axis=0)
        print(f" all {totals[0]} events, {totals[1]} erase two intervals, {totals[2]} leave a wrong symbol")
        summary["points"].append({"snr_db": snr_db, "rows": [{"place": place, "fold": fold, "events": row[0],
                                                              "two_intervals": row[1], "wrong": row[2]}
                                                             for (place, fold), row in sorted(table.items())]})
    if args.output:
        pathlib.Path(args.output).write_text(json.dumps(summary, indent=1))
    sys.exit(status)


if __name__ == "__main__":
    main()
