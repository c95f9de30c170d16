#!/usr/bin/env python3
"""Slips of the phase estimator's model after clipped bursts whose neighbors carry the burst flag.

Each burst clips L symbols of both polarizations to a diagonal of a frame turned at random, flagged
sat and burst as the equalizer's main taps and reach mark them. The two symbols on each side get a
share of a clipped value added, as the equalizer's outer taps would, and carry burst alone. A burst
slips when the quadrant held after it differs from the one before.
"""

import argparse

import numpy as np

from cpe_model import BURST, LAG, SAT, CpeModel

SETTLE = 300
REACH = 2
AMPLITUDE = 256
CLIP = 400
SHARES = (0.05, 0.1, 0.15, 0.2, 0.3)


def clipped(rng, count):
    turn = np.exp(1j * rng.uniform(0, 2 * np.pi, (2, count)))
    signs = np.sign(rng.normal(size=(2, count))) + 1j * np.sign(rng.normal(size=(2, count)))
    return CLIP * signs / turn


def run(snr_db, window, lanes, seed, linewidth, bursts, lengths, share):
    rng = np.random.default_rng(seed)
    starts = SETTLE + np.cumsum(rng.integers(150, 250, bursts))
    length = rng.integers(lengths[0], lengths[1] + 1, bursts)
    count = (int(starts[-1]) + SETTLE) // lanes * lanes + lanes
    phases = 0.3 + np.cumsum(rng.normal(0, np.sqrt(2 * np.pi * linewidth), count))
    quadrant = rng.integers(0, 4, (2, count))
    sigma = AMPLITUDE / np.sqrt(2 * 10 ** (snr_db / 10))
    z = AMPLITUDE * np.exp(1j * (np.pi / 4 + quadrant * np.pi / 2 + phases))
    z += sigma * (rng.normal(size=z.shape) + 1j * rng.normal(size=z.shape))
    flags = np.zeros((2, count), dtype=np.int64)
    for start, size in zip(starts, length):
        span = slice(start, start + size)
        z[:, span] = clipped(rng, size)
        flags[:, span] |= SAT | BURST
        for side in (slice(start - REACH, start), slice(start + size, start + size + REACH)):
            z[:, side] += share * clipped(rng, REACH)
            flags[:, side] |= BURST
    data = np.clip(np.stack([np.round(z.real), np.round(z.imag)], -1).astype(np.int64), -512, 511)

    model = CpeModel(lanes)
    decisions = []
    for number in range(count // lanes):
        block = slice(number * lanes, (number + 1) * lanes)
        result = model.block(data[:, block], flags[:, block], np.zeros(lanes, dtype=np.int64), number & 255, False,
                             window)
        decisions.append(result["decision"][0])
    # output lane i carries the input symbol LAG symbols earlier
    decision = np.concatenate(decisions)[LAG:]
    offset = (decision - quadrant[0][:len(decision)]) % 4
    slips = 0
    for start, size in zip(starts, length):
        before = np.bincount(offset[start - 60:start - 10], minlength=4).argmax()
        after = np.bincount(offset[start + size + 20:start + size + 80], minlength=4).argmax()
        slips += int(after != before)
    return slips, model.stats


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=120)
    parser.add_argument("--lanes", type=int, default=65)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=float, default=10.5)
    parser.add_argument("--linewidth", type=float, default=5e-5)
    args = parser.parse_args()
    print(f"{args.bursts} bursts of 5 to 7 symbols at {args.snr} dB, linewidth times symbol period {args.linewidth:g}")
    print(f"{'N':>3} {'share':>6} {'slips':>6} {'held outputs':>13}")
    for window in (4, 8):
        for share in SHARES:
            slips, stats = run(args.snr, window, args.lanes, args.seed, args.linewidth, args.bursts, (5, 7), share)
            print(f"{window:>3} {share:>6.2f} {slips:>6} {stats['held']:>13}")


if __name__ == "__main__":
    main()
