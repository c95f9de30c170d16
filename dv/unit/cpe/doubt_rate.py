#!/usr/bin/env python3
"""Doubt-flag overhead, slip catch ratio and carrier-excursion catch ratio of the phase estimator's model.

The first table runs QPSK symbols with Wiener phase noise and AWGN through the model, counts the
32-symbol intervals that hold a flag of the step rule and of both rules, the share of symbols that the
frame unit's span rule erases (first to last flag of an interval, two more on each side), the share
erased when an interval with an excursion-only flag goes whole and only step flags keep the span, and
finds every slip as a move of the unwrapped estimate error to a new quadrant. A slip is caught when a step flag lies within 16
symbols of where the error crossed the midpoint between the old and the new quadrant, counted for the
step rule alone and for both rules.

The second table puts carrier excursions that return after a few symbols into the same channel, 800
symbols apart so that they hardly raise the excursion limit. An excursion is harmful when 3 or more
decisions around it are off the quadrant held before it, and caught when a flag lies between 8 symbols
before it and 24 after its end. The limit column gives the median excursion limit of the clean link.

The third table clips bursts of 1 to 16 symbols to full scale. A clipped symbol lies on a diagonal of
the ADC frame, which the frequency offset turns from symbol to symbol against the estimator frame.
A burst is flagged when a flag lies within 12 symbols of it, and slips when the quadrant held after
it differs from the one before.

With --short it measures the lean rule alone. The first table gives the share of symbols that the frame unit
erases on both outputs with and without its flags, with equal noise on both polarizations (PDL after the
noise) and with Y 3 dB noisier than X (PDL ahead of the noise). The second counts its flags on a link without
excursions at high SNR, where only the laser walk and the noise move the residuals. The last tables give the
returning excursions of 1 to 6 symbols it catches on a clean link and at 14 dB. These excursions go through
root-raised-cosine shaping and matched filtering, so the symbols at their edges are turned only in part. Such
an excursion is caught when every wrong decision around it lies within 2 symbols of a step flag, or, when the
estimate keeps another quadrant after it, when it carries a flag. The 14 dB tables run more events, and also count
the runs that carry no flag at all within 2 symbols.
"""

import argparse

import numpy as np

from cpe_model import LAG, SAT, CpeModel

SETTLE = 300
INTERVAL = 32
NEAR = 16
GUARD = 2
SIZES = (3, 10, 25, 40, 45, 50, 60, 65, 70, 90, 110, 135, 160, 180)
LENGTHS = (2, 3, 5, 8, 12, 19)
SPACING = 800
HARMFUL = 3
SHORT_SIZES = (40, 50, 60, 65, 100, 110, 120, 125, 140, 150)
SHORT_LENGTHS = (1, 2, 3, 4, 5, 6)
ROLL_OFF = 0.2
SHAPING_POINTS = 8
SHAPING_SPAN = 32
SHORT_LEAD = 3000
SHORT_SPACING = 300
PDL_DB = 3.0
LARGE_FOLD = 25
COST_AFTER = (9.8, 10.2, 10.5, 10.8, 11.0, 11.3, 12.0, 14.0)
COST_AHEAD = (10.5, 11.0, 11.5, 12.0)
WALK_SNR = (20.0, 22.0, 25.0, 30.0)


def noise_sigma(snr_db, pdl_ahead=False):
    """Noise of each polarization at amplitude 256. With PDL ahead of the noise the equalizer brings X down and Y
    up to the same amplitude, so X gains and Y loses SNR, 3 dB apart."""
    if snr_db is None:
        return np.zeros((2, 1))
    ratio = 10 ** (-PDL_DB / 10)
    gains = np.array([2 / (1 + ratio), 2 * ratio / (1 + ratio)]) if pdl_ahead else np.ones(2)
    return (256 / np.sqrt(2 * gains * 10 ** (snr_db / 10)))[:, None]


def estimator(snr_db, window, lanes, phases, rng, bursts=(), turn=None, pdl_ahead=False):
    """X polarization of the model over a carrier phase track: f, n_j, both flags, step flags, quadrant offset.
    turn multiplies every symbol of both polarizations, for excursions through the pulse shaping."""
    model = CpeModel(lanes)
    sigma = noise_sigma(snr_db, pdl_ahead)
    blocks = len(phases) // lanes
    quadrant = rng.integers(0, 4, (2, blocks * lanes))
    z = 256 * np.exp(1j * (np.pi / 4 + quadrant * np.pi / 2 + phases[:blocks * lanes]))
    if turn is not None:
        z *= turn[:blocks * lanes]
    z += sigma * (rng.normal(size=z.shape) + 1j * rng.normal(size=z.shape))
    flags = np.zeros((2, blocks * lanes), dtype=np.int64)
    for start, length in bursts:
        turn = np.exp(1j * rng.uniform(0, 2 * np.pi, length))
        turned = z[:, start:start + length] * turn
        z[:, start:start + length] = 400 * (np.sign(turned.real) + 1j * np.sign(turned.imag)) / turn
        flags[:, start:start + length] |= SAT
    data = np.clip(np.stack([np.round(z.real), np.round(z.imag)], -1).astype(np.int64), -512, 511)
    fields = {"f": [], "nj": [], "doubt": [], "step": [], "step_rule": [], "lean": [], "decision": []}
    both = {"step": [], "decision": [], "step_rule": [], "excursion": [], "lean": []}
    limits = []
    lean_limits = []
    for number in range(blocks):
        span = slice(number * lanes, (number + 1) * lanes)
        result = model.block(data[:, span], flags[:, span], np.zeros(lanes, dtype=np.int64), number & 255, False,
                             window)
        for name, values in fields.items():
            values.append(result[name][0])
        for name, values in both.items():
            values.append(np.array(result[name]))
        limits.append(int(model.limit[0]))
        lean_limits.append(model.lean_limit.copy())
    # output lane i carries the input symbol LAG symbols earlier
    out = {name: np.concatenate(values)[LAG:] for name, values in fields.items()}
    # the first tables keep to the step and excursion rules, the lean rule is measured on its own
    out["step"], out["doubt"] = out["step_rule"], out["doubt"] & ~out["lean"]
    out["limit"] = np.array(limits)
    out["lean_limit"] = np.array(lean_limits)
    out["offset"] = (out["decision"] - quadrant[0][:len(out["decision"])]) % 4
    both_step = np.concatenate(both["step"], axis=1)[:, LAG:]
    both_decision = np.concatenate(both["decision"], axis=1)[:, LAG:]
    out["both_step"] = both_step
    for name in ("step_rule", "excursion", "lean"):
        out[f"both_{name}"] = np.concatenate(both[name], axis=1)[:, LAG:]
    out["both_offset"] = (both_decision - quadrant[:, :both_decision.shape[1]]) % 4
    return out


def wiener(rng, count, linewidth):
    return 0.3 + np.cumsum(rng.normal(0, np.sqrt(2 * np.pi * linewidth), count))


def clean_link(snr_db, window, blocks, lanes, seed, linewidth):
    rng = np.random.default_rng(seed)
    phases = wiener(rng, blocks * lanes, linewidth)
    out = estimator(snr_db, window, lanes, phases, rng)
    true_phase = phases[:len(out["f"])]
    nj = np.where(out["nj"] == 3, -1, out["nj"])
    estimate = (np.cumsum(nj) * 512 + out["f"]) / 512 * np.pi / 2 - np.pi / 4
    error = estimate - true_phase
    error = error[SETTLE:] - error[SETTLE]
    step = out["step"][SETTLE:]
    level = 0
    slips = []
    for k in range(len(error)):
        if abs(error[k] - level * np.pi / 2) > 0.8 * np.pi / 2:
            start = k
            while start > 0 and abs(error[start] - level * np.pi / 2) > np.pi / 4:
                start -= 1
            slips.append(start + 1)
            level = int(np.round(error[k] / (np.pi / 2)))
    doubt = out["doubt"][SETTLE:]
    caught = sum(1 for s in slips if step[max(s - NEAR, 0):s + NEAR].any())
    caught_both = sum(1 for s in slips if doubt[max(s - NEAR, 0):s + NEAR].any())
    count = len(step) // INTERVAL

    def share(flags):
        return flags[:count * INTERVAL].reshape(count, INTERVAL).any(axis=1).mean()

    limit = np.median(out["limit"][len(out["limit"]) // 4:]) * 90 / 512
    return (share(step), share(doubt), span_share(doubt, count), whole_share(doubt, step, count), len(slips), caught,
            caught_both, len(step), limit)


def span_share(flags, count):
    """Share of the symbols that the span rule erases, each interval taken from its first flag to its last."""
    erased = 0
    for row in flags[:count * INTERVAL].reshape(count, INTERVAL):
        marked = np.flatnonzero(row)
        if len(marked):
            erased += min(marked[-1] + GUARD, INTERVAL - 1) - max(marked[0] - GUARD, 0) + 1
    return erased / (count * INTERVAL)


def whole_share(flags, step, count):
    """Share erased when an interval with an excursion-only flag is erased whole and the span rule is kept
    for intervals whose flags all come from the step rule."""
    erased = 0
    rows = flags[:count * INTERVAL].reshape(count, INTERVAL)
    steps = step[:count * INTERVAL].reshape(count, INTERVAL)
    for row, step_row in zip(rows, steps):
        marked = np.flatnonzero(row)
        if (row & ~step_row).any():
            erased += INTERVAL
        elif len(marked):
            erased += min(marked[-1] + GUARD, INTERVAL - 1) - max(marked[0] - GUARD, 0) + 1
    return erased / (count * INTERVAL)


def excursions(snr_db, window, lanes, seed, linewidth, repeats):
    rng = np.random.default_rng(seed)
    events = [(size, length, sign) for size in SIZES for length in LENGTHS for sign in (1, -1)] * repeats
    rng.shuffle(events)
    count = (SPACING * (len(events) + 2) // lanes + 1) * lanes
    phases = wiener(rng, count, linewidth)
    starts = []
    for number, (size, length, sign) in enumerate(events):
        start = SPACING * (number + 1) + int(rng.integers(0, 40))
        phases[start:start + length] += sign * np.radians(size)
        starts.append(start)
    out = estimator(snr_db, window, lanes, phases, rng)
    table = {size: [0, 0, 0, 0] for size in SIZES}
    for (size, length, _), start in zip(events, starts):
        held = np.bincount(out["offset"][start - 60:start - 10], minlength=4).argmax()
        wrong = np.count_nonzero((out["offset"][start - 10:start + length + 20] - held) % 4)
        row = table[size]
        row[0] += 1
        if wrong >= HARMFUL:
            row[1] += 1
            near = slice(start - 8, start + length + 24)
            row[2] += bool(out["step"][near].any())
            row[3] += bool(out["doubt"][near].any())
    return table


def clipped_bursts(snr_db, window, lanes, seed, linewidth, blocks):
    rng = np.random.default_rng(seed)
    count = blocks * lanes
    bursts = []
    start = SETTLE
    while start < count - SETTLE:
        bursts.append((start, int(rng.integers(1, 17))))
        start += int(rng.integers(150, 250))
    out = estimator(snr_db, window, lanes, wiener(rng, count, linewidth), rng, bursts)
    table = {"1 to 8": [0, 0, 0], "9 to 16": [0, 0, 0]}
    for start, length in bursts:
        before = np.bincount(out["offset"][start - 60:start - 10], minlength=4).argmax()
        after = np.bincount(out["offset"][start + length + 20:start + length + 80], minlength=4).argmax()
        row = table["1 to 8" if length <= 8 else "9 to 16"]
        row[0] += 1
        row[1] += bool(out["doubt"][start - 12:start + length + 12].any())
        row[2] += int(after != before)
    return table


def rrc(points, roll_off=ROLL_OFF, span=SHAPING_SPAN):
    """Root-raised-cosine taps over span symbols, unit energy."""
    t = np.arange(-span * points // 2, span * points // 2 + 1) / points
    near_pole = np.abs(np.abs(4 * roll_off * t) - 1) < 1e-9
    t_safe = np.where((np.abs(t) < 1e-12) | near_pole, 0.1234, t)
    taps = (np.sin(np.pi * t_safe * (1 - roll_off)) + 4 * roll_off * t_safe * np.cos(np.pi * t_safe * (1 + roll_off))) / (
        np.pi * t_safe * (1 - (4 * roll_off * t_safe) ** 2))
    taps = np.where(np.abs(t) < 1e-12, 1 - roll_off + 4 * roll_off / np.pi, taps)
    pole = roll_off / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * roll_off))
                                    + (1 - 2 / np.pi) * np.cos(np.pi / (4 * roll_off)))
    taps = np.where(near_pole, pole, taps)
    return taps / np.sqrt(np.sum(taps ** 2))


def shaped_turn(count, events, rng):
    """Factor by which excursions (start, length, radians) turn each symbol after transmit shaping and the
    matched filter. Each excursion steps at the start of its first symbol's period and back at the start of
    the period after its last symbol, so its edge symbols are turned in part and its neighbours a little."""
    symbols = np.exp(1j * (np.pi / 4 + rng.integers(0, 4, count) * np.pi / 2))
    taps = rrc(SHAPING_POINTS)
    upsampled = np.zeros(count * SHAPING_POINTS, dtype=complex)
    upsampled[::SHAPING_POINTS] = symbols
    sent = np.convolve(upsampled, taps, mode="same")
    phase = np.zeros(count * SHAPING_POINTS)
    half = SHAPING_POINTS // 2
    for start, length, angle in events:
        phase[start * SHAPING_POINTS - half:(start + length) * SHAPING_POINTS - half] += angle
    received = np.convolve(sent * np.exp(1j * phase), taps, mode="same")[::SHAPING_POINTS]
    return received / symbols


def short_excursions(snr_db, window, lanes, seed, linewidth, repeats):
    """Catch table of returning excursions of SHORT_LENGTHS symbols through the pulse shaping, after a lead
    that settles the levels, on both polarizations. Each harmful excursion also gives the largest effective
    fold among its wrong decisions, the distance of their rotation at the symbol centre from a quarter turn, and
    whether no step flag lies within GUARD symbols of it on either output."""
    rng = np.random.default_rng(seed)
    events = [(size, length, sign) for size in SHORT_SIZES for length in SHORT_LENGTHS for sign in (1, -1)] * repeats
    rng.shuffle(events)
    count = ((SHORT_LEAD + SHORT_SPACING * (len(events) + 2)) // lanes + 1) * lanes
    phases = wiener(rng, count, linewidth)
    starts = []
    for number, (size, length, sign) in enumerate(events):
        starts.append(SHORT_LEAD + SHORT_SPACING * number + int(rng.integers(0, 40)))
    turn = shaped_turn(count, [(start, length, sign * np.radians(size))
                               for (size, length, sign), start in zip(events, starts)], rng)
    rotation = np.degrees(np.angle(turn))
    fold = np.abs(rotation - 90 * np.round(rotation / 90))
    out = estimator(snr_db, window, lanes, phases, rng, turn=turn)
    table = {(size, length): [0, 0] for size in SHORT_SIZES for length in SHORT_LENGTHS}
    folds = []
    offset, step = out["both_offset"], out["both_step"]
    for (size, length, _), start in zip(events, starts):
        harmful = False
        caught = True
        largest = 0.0
        bare = not step[:, start - GUARD:start + length + GUARD].any()
        for pol in range(2):
            held = np.bincount(offset[pol, start - 60:start - 10], minlength=4).argmax()
            after = np.bincount(offset[pol, start + length + 20:start + length + 40], minlength=4).argmax()
            wrong = np.flatnonzero(offset[pol, start - 10:start + length + 20] != held) + start - 10
            if len(wrong):
                largest = max(largest, fold[wrong].max())
            if after != held:
                harmful = True
                caught &= bool(step[pol, start - 2:start + length + 20].any())
                continue
            if len(wrong):
                harmful = True
                flagged = np.flatnonzero(step[pol, start - 12:start + length + 24]) + start - 12
                caught &= all(np.abs(flagged - symbol).min(initial=99) <= GUARD for symbol in wrong)
        row = table[(size, length)]
        row[0] += harmful
        row[1] += harmful and caught
        if harmful:
            folds.append((size, length, largest, caught, bare))
    return table, folds


def erased_share(flags, excursion, count):
    """Share of the symbols of both outputs that the frame unit erases without help from the pilots: an interval
    whole when it holds an excursion flag of its output, or a flag of one output with a flag of the other in
    the next interval, and otherwise from its first flag to its last, two more on each side."""
    rows = [flag[:count * INTERVAL].reshape(count, INTERVAL) for flag in flags]
    marked = [row.any(axis=1) for row in rows]
    support = np.zeros(count, dtype=bool)
    support[:-1] = (marked[0][:-1] & marked[1][1:]) | (marked[1][:-1] & marked[0][1:])
    erased = 0
    for pol in range(2):
        whole = excursion[pol][:count * INTERVAL].reshape(count, INTERVAL).any(axis=1) | support
        erased += INTERVAL * np.count_nonzero(whole)
        for row in rows[pol][~whole & marked[pol]]:
            flagged = np.flatnonzero(row)
            erased += min(flagged[-1] + GUARD, INTERVAL - 1) - max(flagged[0] - GUARD, 0) + 1
    return erased / (2 * count * INTERVAL)


def lean_cost(snr_db, window, blocks, lanes, seed, linewidth, pdl_ahead):
    """Erased share without and with the lean flags, lean flags per 10^5 symbols and the median limits."""
    rng = np.random.default_rng(seed)
    out = estimator(snr_db, window, lanes, wiener(rng, blocks * lanes, linewidth), rng, pdl_ahead=pdl_ahead)
    step = out["both_step_rule"][:, SETTLE:]
    excursion = out["both_excursion"][:, SETTLE:]
    lean = out["both_lean"][:, SETTLE:]
    count = step.shape[1] // INTERVAL
    without = erased_share(step | excursion, excursion, count)
    with_lean = erased_share(step | excursion | lean, excursion, count)
    rate = 1e5 * np.count_nonzero(lean.any(axis=0)) / step.shape[1]
    limits = np.median(out["lean_limit"][len(out["lean_limit"]) // 4:], axis=0)
    return without, with_lean, rate, limits


def walk_flags(snr_db, window, blocks, lanes, seed, linewidth):
    """Lean flags per 10^5 symbols on a link without excursions, and the flagged runs (flags less than 5 symbols
    apart counted once)."""
    rng = np.random.default_rng(seed)
    out = estimator(snr_db, window, lanes, wiener(rng, blocks * lanes, linewidth), rng)
    flagged = np.flatnonzero(out["both_lean"][:, SETTLE:].any(axis=0))
    runs = 1 + np.count_nonzero(np.diff(flagged) > 4) if len(flagged) else 0
    symbols = out["both_lean"].shape[1] - SETTLE
    return 1e5 * len(flagged) / symbols, 1e5 * runs / symbols


def lean_rule(args):
    print("Erased share of both outputs under the frame unit's rules without pilots, with and without the lean flags")
    print(f"{'channel':>10} {'Es/N0':>8} {'N':>3} {'without':>9} {'with':>9} {'lean adds':>10} {'flags/1e5':>10} "
          f"{'limits T1 to T4':>22}")
    points = [(False, snr_db) for snr_db in COST_AFTER] + [(True, snr_db) for snr_db in COST_AHEAD]
    for pdl_ahead, snr_db in points:
        for window in (4, 8):
            without, with_lean, rate, limits = lean_cost(snr_db, window, args.blocks, args.lanes, args.seed,
                                                         args.linewidth, pdl_ahead)
            print(f"{'PDL ahead' if pdl_ahead else 'PDL after':>10} {snr_db:>6.1f}dB {window:>3} {100 * without:>8.3f}% "
                  f"{100 * with_lean:>8.3f}% {100 * (with_lean - without):>9.3f}% {rate:>10.1f} "
                  f"{' '.join(f'{value:>5.0f}' for value in limits):>22}")
    print()
    print(f"Lean flags on a link without excursions, {args.walk_blocks * args.lanes} symbols a point")
    print(f"{'Es/N0':>8} {'N':>3} {'flags/1e5':>10} {'runs/1e5':>9} ")
    for snr_db in WALK_SNR:
        for window in (4, 8):
            flags, runs = walk_flags(snr_db, window, args.walk_blocks, args.lanes, args.seed, args.linewidth)
            print(f"{snr_db:>6.1f}dB {window:>3} {flags:>10.2f} {runs:>9.2f}")
    for snr_db, name, repeats in ((None, "clean link", args.repeats), (14.0, "14 dB", args.noisy_repeats)):
        for window in (2, 4, 8):
            print()
            print(f"Short excursions, {name}, N = {window}, {2 * repeats} of each size and length: harmful, caught")
            print(f"{'size':>5} " + " ".join(f"{length:>9}" for length in SHORT_LENGTHS))
            table, folds = short_excursions(snr_db, window, args.lanes, args.seed, args.linewidth, repeats)
            for size in SHORT_SIZES:
                cells = " ".join(f"{table[(size, length)][0]:>4},{table[(size, length)][1]:>4}"
                                 for length in SHORT_LENGTHS)
                print(f"{size:>5} {cells}")
            large = [caught for _, _, largest, caught, _ in folds if largest >= LARGE_FOLD]
            small = [caught for _, _, largest, caught, _ in folds if largest < LARGE_FOLD]
            print(f"effective fold {LARGE_FOLD} degrees or more: {sum(large)} of {len(large)} caught, "
                  f"below: {sum(small)} of {len(small)} caught")
            for lengths in ((1, 2), (3, 4, 5, 6)):
                runs = [(caught, bare) for size, length, _, caught, bare in folds
                        if length in lengths and abs(size - 90 * round(size / 90)) >= 30]
                print(f"runs of {lengths[0]} to {lengths[-1]} symbols 30 degrees or more from a quarter turn: "
                      f"{sum(caught for caught, _ in runs)} of {len(runs)} caught, "
                      f"{sum(bare for _, bare in runs)} without a flag")
            missed = [(size, length, round(float(largest), 1)) for size, length, largest, caught, _ in folds
                      if not caught and largest >= LARGE_FOLD]
            if missed and len(missed) <= 20:
                print(f"missed with an effective fold of {LARGE_FOLD} degrees or more (size, length, fold): {missed}")


def sweep(args):
    print(f"{'linewidth':>9} {'Es/N0':>8} {'N':>3} {'step rule':>10} {'both rules':>11} {'span':>8} {'whole':>8} "
          f"{'slips':>6} {'caught':>7} {'by both':>8} {'limit':>6}")
    points = [(5e-5, snr_db, window) for snr_db in (9.8, 10.5) for window in range(2, 9)]
    points += [(2e-4, 10.2, 4), (2e-4, 10.2, 8), (1e-4, 14.0, 4), (2e-4, 14.0, 4), (2e-4, 20.0, 4)]
    for linewidth, snr_db, window in points:
        step, both, span, whole, slips, caught, caught_both, _, limit = clean_link(snr_db, window, 1200, args.lanes,
                                                                                   args.seed, linewidth)
        print(f"{linewidth:>9.0e} {snr_db:>6.1f}dB {window:>3} {100 * step:>9.2f}% {100 * both:>10.2f}% "
              f"{100 * span:>7.3f}% {100 * whole:>7.3f}% {slips:>6} {caught:>7} {caught_both:>8} {limit:>5.1f}")
    for window in (2, 6, 8):
        print()
        print(f"Carrier excursions at 10.5 dB, N = {window}")
        print(f"{'size':>5} {'events':>7} {'harmful':>8} {'step rule':>10} {'both rules':>11}")
        for size, (events, harmful, step, both) in excursions(10.5, window, args.lanes, args.seed, 5e-5, 3).items():
            print(f"{size:>5} {events:>7} {harmful:>8} {step:>10} {both:>11}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--blocks", type=int, default=3000)
    parser.add_argument("--lanes", type=int, default=65)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--linewidth", type=float, default=5e-5)
    parser.add_argument("--repeats", type=int, default=6)
    parser.add_argument("--noisy-repeats", type=int, default=40, help="events of each kind at 14 dB with --short")
    parser.add_argument("--walk-blocks", type=int, default=8000)
    parser.add_argument("--sweep", action="store_true", help="every N at 9.8 and 10.5 dB, and excursions at N = 6, 8")
    parser.add_argument("--short", action="store_true", help="cost and catch of the lean rule")
    args = parser.parse_args()
    if args.sweep:
        sweep(args)
        return
    if args.short:
        lean_rule(args)
        return
    print(f"{'Es/N0':>8} {'N':>3} {'step rule':>10} {'both rules':>11} {'span':>8} {'whole':>8} {'slips':>6} "
          f"{'caught':>7} {'by both':>8} {'symbols':>8} {'limit':>6}")
    points = ((14.0, 4), (12.0, 4), (10.5, 4), (10.5, 8), (10.2, 4), (10.2, 8), (9.8, 4), (9.8, 8), (8.0, 4), (6.5, 8))
    for snr_db, window in points:
        step, both, span, whole, slips, caught, caught_both, symbols, limit = clean_link(
            snr_db, window, args.blocks, args.lanes, args.seed, args.linewidth)
        print(f"{snr_db:>6.1f}dB {window:>3} {100 * step:>9.2f}% {100 * both:>10.2f}% {100 * span:>7.3f}% "
              f"{100 * whole:>7.3f}% {slips:>6} {caught:>7} {caught_both:>8} {symbols:>8} {limit:>5.1f}")
    for snr_db in (10.5, 12.0, 14.0):
        print()
        print(f"Carrier excursions at {snr_db} dB, N = 4")
        print(f"{'size':>5} {'events':>7} {'harmful':>8} {'step rule':>10} {'both rules':>11}")
        table = excursions(snr_db, 4, args.lanes, args.seed, args.linewidth, args.repeats)
        for size, (events, harmful, step, both) in table.items():
            print(f"{size:>5} {events:>7} {harmful:>8} {step:>10} {both:>11}")
    for window in (4, 8):
        print()
        print(f"Clipped bursts at 10.5 dB, N = {window}")
        print(f"{'length':>8} {'bursts':>7} {'flagged':>8} {'slips':>6}")
        for length, (bursts, flagged, slips) in clipped_bursts(10.5, window, args.lanes, args.seed + 4,
                                                               args.linewidth, 1200).items():
            print(f"{length:>8} {bursts:>7} {flagged:>8} {slips:>6}")


if __name__ == "__main__":
    main()
