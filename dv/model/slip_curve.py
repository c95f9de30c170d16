"""Slip containment of the floating-point model under every set of erasure rules, on the stimulus of the top test."""

import argparse
import json
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "top"))
import channel  # noqa: E402
import fec  # noqa: E402
import frame  # noqa: E402
import receiver  # noqa: E402
import test_top_slips as slips  # noqa: E402
from ber_curve import static_channel  # noqa: E402


class _Output:
    """The FEC-side model of one polarization, fed from the model's frames, as the top test reads a monitor."""

    def __init__(self, polarization, frames_out, source):
        self.polarization = polarization
        self.fec = fec.FecModel(polarization, 64, source.frames, labels=source.labels)
        count = fec.words_per_frame(64) * 64
        for result in frames_out:
            llr = np.zeros((count, 2), dtype=np.int8)
            soft = np.clip(np.round(result["llr"][polarization]), -7, 7).astype(np.int8)
            soft[(soft == 0) & ~result["erased"][polarization][:, None]] = 1
            llr[: frame.PAYLOAD_LEN] = np.where(result["llr"][polarization] < 0, -np.abs(soft), np.abs(soft))
            erasure = np.ones(count, dtype=bool)
            erasure[: frame.PAYLOAD_LEN] = result["erased"][polarization]
            llr[erasure] = 0
            for index in range(count // 64):
                lanes = slice(index * 64, (index + 1) * 64)
                self.fec.push(fec.Word(index == 0, erasure[lanes], llr[lanes]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--events", type=int, default=200)
    parser.add_argument("--snr", type=float, default=10.5)
    parser.add_argument("--cpe-n", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--output", default=None)
    args = parser.parse_args()

    config = static_channel(args.snr, args.seed)
    source = frame.FrameSource(seed=config.seed + 1000)
    rng = np.random.default_rng(args.seed + 77)
    # the model locks within about 12 frames, so the events start after 16
    injections = slips.make_injections(rng, 16 * frame.FRAME_LEN, args.events)
    for injection in injections:
        for symbol, angle in injection.steps:
            config.events.append(channel.Event(int(symbol), "phase_jump", float(angle)))
    link = channel.Channel(config, source)
    last = injections[-1].last + (slips.AFTER + 2) * frame.PILOT_SPACING + 2 * frame.FRAME_LEN
    model = receiver.ReceiverModel(receiver.ReceiverConfig(cpe_n=args.cpe_n))
    model.run(link.samples(2 * last))

    summary = {"snr_db": args.snr, "cpe_n": args.cpe_n, "events": args.events, "rules": {}}
    status = 0
    for name in receiver.ERASURE_RULES:
        outputs = [_Output(pol, model.rerun_frames(name), source) for pol in range(2)]
        tables = [slips.interval_table(output) or {} for output in outputs]
        results, background = slips.assess(injections, tables)
        table = slips.by_kind(results)
        failed = [r["event"] for r in results
                  if r["category"] in slips.CONTAINED and (r["corrupted"] > 1 or r["unerased"])]
        print(f"{name} erasure rules, {args.events} events at {args.snr} dB, N = {args.cpe_n}")
        print(f" {'kind':20s} {'angle':>5s} {'boundary':>8s} {'events':>6s} {'over 1':>6s} {'unerased':>8s}")
        for row in table:
            print(f" {row['kind']:20s} {row['angle']:5d} {'on' if row['boundary'] else 'off':>8s} {row['events']:6d} "
                  f"{row['over_one_interval']:6d} {row['unerased']:8d}{'  (limit)' if row['limit'] else ''}")
        print(f" contained kinds failing: {len(failed)}; background {json.dumps(background)}")
        for event in failed[:10]:
            print("  ", event)
        summary["rules"][name] = {"by_kind": table, "failed": failed, "background": background}
        status |= bool(failed)
    if args.output:
        pathlib.Path(args.output).write_text(json.dumps(summary, indent=1))
    sys.exit(status)


if __name__ == "__main__":
    main()
