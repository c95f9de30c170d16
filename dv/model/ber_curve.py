"""Counted and kept-bit BER of the floating-point model on the static target channel, and the SNR of 1e-3."""

import argparse
import json
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import channel  # noqa: E402
import frame  # noqa: E402
import receiver  # noqa: E402

TARGET_BER = 1e-3
DEFAULT_RULES = receiver.ReceiverConfig().erasure
STATIC_JONES = (0.6, 0.25, -0.4)
STATIC_PDL_ANGLE = 0.35


def static_channel(snr_db, seed, pdl_before_noise=False):
    """Fixed Jones matrix, 3 dB PDL, 2 GHz offset, linewidth times T of 5e-5."""
    return channel.ChannelConfig(snr_db=snr_db, seed=seed, jones=channel.jones_matrix(*STATIC_JONES), pdl_db=3.0,
                                 pdl_angle=STATIC_PDL_ANGLE, pdl_before_noise=pdl_before_noise, freq_offset=2e9,
                                 linewidth_t=5e-5)


def run_point(job):
    """One point, scored under every set of erasure rules from one run of the chain."""
    snr_db, seed, pdl_before_noise, frames, cpe_n = job
    link = channel.Channel(static_channel(snr_db, seed, pdl_before_noise))
    codes = link.samples(2 * frame.FRAME_LEN * frames)
    model = receiver.ReceiverModel(receiver.ReceiverConfig(cpe_n=cpe_n))
    model.run(codes)
    point = {"snr_db": snr_db, "pdl_before_noise": pdl_before_noise, "cpe_n": cpe_n,
             "theory_ber": float(channel.theory_ber_qpsk(snr_db)), "rules": {}}
    for name in receiver.ERASURE_RULES:
        total = receiver.score(model.rerun_frames(name), link.source.frames)
        score = total[0]
        score.add(total[1])
        point["rules"][name] = {"frames": score.frames, "bits": score.bits, "errors": score.bit_errors,
                                "ber": score.ber, "counted_ber": score.counted_ber, "erased": score.erased_symbols,
                                "erased_share": score.erased_share, "violations": len(score.violations)}
    return point


def snr_at(points, key="ber", ber=TARGET_BER):
    """SNR where a straight line through log10 BER crosses ber."""
    snr = np.array([p["snr_db"] for p in points])
    value = np.array([p[key] for p in points])
    keep = value > 0
    slope, offset = np.polyfit(snr[keep], np.log10(value[keep]), 1)
    return float((np.log10(ber) - offset) / slope)


def snr_interpolated(points, key="ber", ber=TARGET_BER):
    """SNR where log10 BER, interpolated between the two neighbouring points, crosses ber."""
    order = sorted(points, key=lambda p: p["snr_db"])
    snr = np.array([p["snr_db"] for p in order])
    value = np.array([p[key] for p in order])
    for k in range(len(order) - 1):
        if value[k] >= ber > value[k + 1] > 0:
            low, high = np.log10(value[k]), np.log10(value[k + 1])
            return float(snr[k] + (np.log10(ber) - low) / (high - low) * (snr[k + 1] - snr[k]))
    return float("nan")


def theory_snr(ber=TARGET_BER):
    grid = np.linspace(5, 15, 100001)
    return float(np.interp(-np.log10(ber), -np.log10(channel.theory_ber_qpsk(grid)), grid))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--snr", default="9.5,10.0,10.5,11.0,11.5")
    parser.add_argument("--frames", type=int, default=30, help="frames per point, about 12 go to acquisition")
    parser.add_argument("--cpe-n", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--pdl-before-noise", action="store_true", help="also run with PDL ahead of the noise")
    parser.add_argument("--ahead-snr", default="10.0,10.5,11.0,11.5,12.0", help="points with PDL ahead of the noise")
    parser.add_argument("--share-snr", default="9.8,10.2", help="points of the erased share on a clean link")
    parser.add_argument("--share-frames", type=int, default=60)
    parser.add_argument("--output", default=None)
    args = parser.parse_args()

    snrs = [float(x) for x in args.snr.split(",")]
    jobs = [(snr, 300 + number, False, args.frames, args.cpe_n) for number, snr in enumerate(snrs)]
    if args.pdl_before_noise:
        ahead = [float(x) for x in args.ahead_snr.split(",")]
        jobs += [(snr, 400 + number, True, args.frames, args.cpe_n) for number, snr in enumerate(ahead)]
    shares = [float(x) for x in args.share_snr.split(",") if x]
    share_jobs = [(snr, 500 + number, False, args.share_frames, args.cpe_n) for number, snr in enumerate(shares)]
    with multiprocessing.Pool(args.jobs) as pool:
        points = pool.map(run_point, jobs)
        share_points = pool.map(run_point, share_jobs)

    summary = {"theory_snr_db": theory_snr(), "cpe_n": args.cpe_n}
    for before in (False, True):
        chosen = [p for p in points if p["pdl_before_noise"] == before]
        if not chosen:
            continue
        for name in receiver.ERASURE_RULES:
            rows = [dict(p["rules"][name], snr_db=p["snr_db"]) for p in chosen]
            print(f"PDL {'ahead of' if before else 'after'} the noise, N = {args.cpe_n}, {name} erasure rules")
            print(" SNR dB   kept bits  errors  kept BER  counted   theory    erased  violations")
            for p, row in zip(chosen, rows):
                print(f" {row['snr_db']:5.2f}  {row['bits']:9d}  {row['errors']:6d}  {row['ber']:.2e}  "
                      f"{row['counted_ber']:.2e}  {p['theory_ber']:.2e}  {row['erased_share']:6.2%}  {row['violations']}")
            result = {"counted_snr_db": snr_at(rows, "counted_ber"), "kept_snr_db": snr_at(rows, "ber"),
                      "counted_snr_interpolated_db": snr_interpolated(rows, "counted_ber"),
                      "kept_snr_interpolated_db": snr_interpolated(rows, "ber")}
            order = sorted(rows, key=lambda row: row["snr_db"])
            result["erased_share_at_counted_snr"] = float(np.interp(
                result["counted_snr_db"], [row["snr_db"] for row in order], [row["erased_share"] for row in order]))
            summary[f"{'pdl_before_noise' if before else 'pdl_after_noise'}_{name}"] = result
            print(f" SNR at BER 1e-3: counted {result['counted_snr_db']:.2f} dB, kept {result['kept_snr_db']:.2f} dB, "
                  f"theory {summary['theory_snr_db']:.2f} dB, erased there {result['erased_share_at_counted_snr']:.2%}")
            print(f" by interpolation: counted {result['counted_snr_interpolated_db']:.2f} dB, "
                  f"kept {result['kept_snr_interpolated_db']:.2f} dB")

    print(f"Erased share of the payload on the clean link, PDL after the noise, N = {args.cpe_n}")
    for p in share_points:
        text = ", ".join(f"{name} {row['erased_share']:.3%}" for name, row in p["rules"].items())
        print(f" {p['snr_db']:5.2f} dB, {p['rules'][DEFAULT_RULES]['bits']} kept bits: {text}")
    summary["erased_share"] = {str(p["snr_db"]): {name: row["erased_share"] for name, row in p["rules"].items()}
                               for p in share_points}
    if args.output:
        pathlib.Path(args.output).write_text(json.dumps({"summary": summary, "points": points,
                                                         "share_points": share_points}, indent=1))

    # Only the default rules are held to the scoreboard. The other sets are kept for comparison, and the
    # integrity set is known to leave a slipped span at 9.5 dB and N = 4.
    for p in points + share_points:
        for name, row in p["rules"].items():
            if row["violations"]:
                print(f"{p['snr_db']} dB, {name} erasure rules: {row['violations']} violations")
    if any(p["rules"][DEFAULT_RULES]["violations"] for p in points + share_points):
        sys.exit(1)

if __name__ == "__main__":
    main()
