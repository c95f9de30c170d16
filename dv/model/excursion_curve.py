"""Returning carrier excursions on the model, by their distance from the nearest quarter-turn multiple."""

import argparse
import json
import multiprocessing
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
from ber_curve import static_channel  # noqa: E402
from slip_curve import _Output  # noqa: E402

FOLDED = tuple(range(5, 50, 5))
# Excursion limits in periods for comparison, after the estimator's own scaled limit (None)
CANDIDATE_LIMITS = (None, 7 / 16, 3 / 8, 5 / 16, 1 / 4)
# an excursion counts as flagged when a step or excursion flag lies this near it, before its start and after its end
FLAG_BEFORE, FLAG_AFTER = 8, 24
LOCK_FRAMES = 16
# Events of each folded angle in one run of the chain. The model holds about 5 kB a symbol, so runs are kept to
# about 250,000 symbols.
CHUNK_PER_FOLDED = 8


def angles_at(folded):
    """Excursion sizes up to a half turn that lie folded degrees from a multiple of 90 degrees."""
    return sorted(a for a in {folded, 90 - folded, 90 + folded, 180 - folded} if 0 < a <= 180)


def make_excursions(rng, first_symbol, per_folded):
    """Excursions of every folded angle, both signs, 2 to 19 symbols long, each inside one interval."""
    plan = []
    for folded in FOLDED:
        sizes = angles_at(folded)
        plan += [(sizes[k % len(sizes)], 1 if k // len(sizes) % 2 == 0 else -1) for k in range(per_folded)]
    injections = []
    symbol = first_symbol
    for index in rng.permutation(len(plan)):
        size, sign = plan[index]
        symbol += int(rng.integers(*slips.GAP))
        length = int(rng.integers(2, 20))
        start = slips._within_interval(symbol, length)
        angle = sign * np.radians(size)
        injections.append(slips.Injection("jump_and_return", [(start, angle), (start + length, -angle)],
                                          start, start + length))
        symbol = start + length
    return injections


def _no_erasure(inputs):
    return np.zeros(frame.PAYLOAD_LEN, dtype=bool)


def _flags(frames_out, frame_index, total, cpe_n):
    """Step or excursion flag of either output polarization at every transmitted symbol."""
    flags = np.zeros(total, dtype=bool)
    step_limit = receiver.STEP_LIMIT if cpe_n >= 4 else receiver.STEP_LIMIT_SHORT
    for result, index in zip(frames_out, frame_index):
        measures = result["doubt_measures"]
        flagged = np.any([(m[0] >= step_limit) | receiver.excursion_flags(m) for m in measures], axis=0)
        base = index * frame.FRAME_LEN
        if base + frame.FRAME_LEN <= total:
            flags[base:base + frame.FRAME_LEN] |= flagged
    return flags


def _tables(frames_out, source):
    outputs = [_Output(pol, frames_out, source) for pol in range(2)]
    return outputs, [slips.interval_table(output) or {} for output in outputs]


def run_events(job):
    snr_db, cpe_n, per_folded, seed = job
    receiver.ERASURE_RULES["none"] = _no_erasure
    config = static_channel(snr_db, seed)
    source = frame.FrameSource(seed=config.seed + 1000)
    rng = np.random.default_rng(seed + 91)
    injections = make_excursions(rng, LOCK_FRAMES * frame.FRAME_LEN, per_folded)
    for injection in injections:
        for symbol, angle in injection.steps:
            config.events.append(channel.Event(int(symbol), "phase_jump", float(angle)))
    link = channel.Channel(config, source)
    last = injections[-1].last + (slips.AFTER + 2) * frame.PILOT_SPACING + 2 * frame.FRAME_LEN
    model = receiver.ReceiverModel(receiver.ReceiverConfig(cpe_n=cpe_n))
    model.run(link.samples(2 * last))

    _, tables = _tables(model.rerun_frames("none"), source)
    harmful = [bool(r["unerased"]) for r in slips.assess(injections, tables)[0]]
    events = [{"folded": i.folded_degrees, "angle": round(abs(i.turn_degrees)), "first": i.first,
               "length": i.last - i.first, "harmful": h, "rules": {}} for i, h in zip(injections, harmful)]
    specified = receiver.EXCURSION_LIMIT
    try:
        for limit in CANDIDATE_LIMITS:
            receiver.EXCURSION_LIMIT = limit
            frames_out = model.rerun_frames("specified")
            outputs, tables = _tables(frames_out, source)
            results, _ = slips.assess(injections, tables)
            flags = _flags(frames_out, outputs[0].fec.score.frame_index, last, cpe_n)
            for event, injection, result in zip(events, injections, results):
                near = flags[max(injection.first - FLAG_BEFORE, 0):injection.last + FLAG_AFTER + 1]
                event["rules"][str(limit)] = {"flagged": bool(near.any()), "unerased": bool(result["unerased"]),
                                              "wrong": result["wrong"]}
    finally:
        receiver.EXCURSION_LIMIT = specified
    return {"snr_db": snr_db, "cpe_n": cpe_n, "events": events}


def run_clean(job):
    """Erased share of the payload and share of intervals with an excursion flag on a link without events."""
    snr_db, cpe_n, frames, seed = job
    link = channel.Channel(static_channel(snr_db, seed))
    model = receiver.ReceiverModel(receiver.ReceiverConfig(cpe_n=cpe_n))
    model.run(link.samples(2 * frame.FRAME_LEN * frames))
    shares = {}
    specified = receiver.EXCURSION_LIMIT
    try:
        for limit in CANDIDATE_LIMITS:
            receiver.EXCURSION_LIMIT = limit
            frames_out = model.rerun_frames("specified")
            total = receiver.score(frames_out, link.source.frames)
            score = total[0]
            score.add(total[1])
            excursion = np.stack([[receiver.excursion_flags(m)[frame.TRAIN_LEN:] for m in r["doubt_measures"]]
                                  for r in frames_out])
            flagged = excursion.reshape(*excursion.shape[:2], frame.PILOTS, frame.PILOT_SPACING).any(axis=-1)
            shares[str(limit)] = {"erased_share": score.erased_share, "excursion_intervals": float(flagged.mean()),
                                  "counted_ber": score.counted_ber, "frames": score.frames}
    finally:
        receiver.EXCURSION_LIMIT = specified
    return {"snr_db": snr_db, "cpe_n": cpe_n, "clean": shares}


def _degrees(limit):
    return "scaled" if limit is None else f"{limit * 90:.1f} deg"


def report(events_run, clean_run):
    n = events_run["cpe_n"]
    print(f"Returning excursions at {events_run['snr_db']} dB, N = {n}: flagged / wrong symbols left unerased")
    head = " ".join(f"{_degrees(limit):>13s}" for limit in CANDIDATE_LIMITS)
    print(f" folded  sizes            events  harmful  {head}")
    rows = []
    for folded in FOLDED:
        chosen = [e for e in events_run["events"] if e["folded"] == folded]
        cells, row = [], {"folded": folded, "events": len(chosen), "harmful": sum(e["harmful"] for e in chosen)}
        for limit in CANDIDATE_LIMITS:
            flagged = sum(e["rules"][str(limit)]["flagged"] for e in chosen)
            unerased = sum(e["rules"][str(limit)]["unerased"] for e in chosen)
            cells.append(f"{flagged:6d} {unerased:6d}")
            row[str(limit)] = {"flagged": flagged, "unerased": unerased}
        rows.append(row)
        sizes = ",".join(str(a) for a in angles_at(folded))
        print(f" {folded:6d}  {sizes:15s}  {len(chosen):6d}  {row['harmful']:7d}  {' '.join(cells)}")
    clean = clean_run["clean"]
    print(" clean link, erased share of payload: "
          + ", ".join(f"{_degrees(limit)} {clean[str(limit)]['erased_share']:.3%}" for limit in CANDIDATE_LIMITS))
    print(" clean link, intervals with an excursion flag: "
          + ", ".join(f"{_degrees(limit)} {clean[str(limit)]['excursion_intervals']:.3%}" for limit in CANDIDATE_LIMITS))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--snr", type=float, default=10.5)
    parser.add_argument("--cpe-n", default="4,8")
    parser.add_argument("--per-folded", type=int, default=64, help="events of each folded angle")
    parser.add_argument("--clean-frames", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--output", default=None)
    args = parser.parse_args()

    windows = [int(n) for n in args.cpe_n.split(",")]
    chunks = -(-args.per_folded // CHUNK_PER_FOLDED)
    event_jobs = [(args.snr, n, CHUNK_PER_FOLDED, args.seed + 10 * chunk) for n in windows for chunk in range(chunks)]
    with multiprocessing.Pool(args.jobs, maxtasksperchild=1) as pool:
        clean_runs = pool.map_async(run_clean, [(args.snr, n, args.clean_frames, args.seed + 600) for n in windows])
        pieces = pool.map(run_events, event_jobs, chunksize=1)
        clean_runs = clean_runs.get()
    event_runs = [{"snr_db": args.snr, "cpe_n": n, "events": [e for p in pieces if p["cpe_n"] == n for e in p["events"]]}
                  for n in windows]
    summary = []
    for events_run, clean_run in zip(event_runs, clean_runs):
        summary.append({"cpe_n": events_run["cpe_n"], "rows": report(events_run, clean_run),
                        "clean": clean_run["clean"], "events": events_run["events"]})
    if args.output:
        pathlib.Path(args.output).write_text(json.dumps({"snr_db": args.snr, "runs": summary}, indent=1))


if __name__ == "__main__":
    main()
