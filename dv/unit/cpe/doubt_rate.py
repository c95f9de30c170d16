#!/usr/bin/env python3
"""Doubt-flag overhead and slip catch ratio of the phase estimator's bit-exact model.

Each point runs QPSK symbols with Wiener phase noise and AWGN through the model, counts the 32-symbol
intervals that hold a doubt flag, and finds every slip as a move of the unwrapped estimate error to a
new quadrant. A slip is caught when a flag lies within 16 symbols of where the error crossed the
midpoint between the old and the new quadrant.
"""

import argparse

import numpy as np

from cpe_model import LAG, CpeModel

SETTLE = 300
INTERVAL = 32
NEAR = 16


def run(snr_db, window, blocks, lanes, seed, linewidth):
    rng = np.random.default_rng(seed)
    model = CpeModel(lanes)
    sigma = 256 / np.sqrt(2 * 10 ** (snr_db / 10))
    phase = 0.3
    fractions, jumps, doubts, truth = [], [], [], []
    for number in range(blocks):
        steps = rng.normal(0, np.sqrt(2 * np.pi * linewidth), lanes)
        phases = phase + np.cumsum(steps)
        phase = phases[-1]
        quadrant = rng.integers(0, 4, (2, lanes))
        z = 256 * np.exp(1j * (np.pi / 4 + quadrant * np.pi / 2 + phases))
        z += sigma * (rng.normal(size=z.shape) + 1j * rng.normal(size=z.shape))
        data = np.clip(np.stack([np.round(z.real), np.round(z.imag)], -1).astype(np.int64), -512, 511)
        result = model.block(data, np.zeros((2, lanes), dtype=np.int64), np.zeros(lanes, dtype=np.int64),
                             number & 255, False, window)
        truth.append(phases)
        fractions.append(result["f"][0])
        jumps.append(result["nj"][0])
        doubts.append(result["doubt"][0])
    f = np.concatenate(fractions)
    nj = np.concatenate(jumps)
    doubt = np.concatenate(doubts)[SETTLE:]
    # output lane i carries the input symbol LAG symbols earlier
    true_phase = np.concatenate([np.zeros(LAG), np.concatenate(truth)[:-LAG]])
    nj = np.where(nj == 3, -1, nj)
    estimate = (np.cumsum(nj) * 512 + f) / 512 * np.pi / 2 - np.pi / 4
    error = estimate - true_phase
    error = error[SETTLE:] - error[SETTLE]
    level = 0
    slips = []
    for k in range(len(error)):
        if abs(error[k] - level * np.pi / 2) > 0.8 * np.pi / 2:
            start = k
            while start > 0 and abs(error[start] - level * np.pi / 2) > np.pi / 4:
                start -= 1
            slips.append(start + 1)
            level = int(np.round(error[k] / (np.pi / 2)))
    caught = sum(1 for s in slips if doubt[max(s - NEAR, 0):s + NEAR].any())
    count = len(doubt) // INTERVAL
    flagged = doubt[:count * INTERVAL].reshape(count, INTERVAL).any(axis=1).mean()
    return flagged, len(slips), caught, len(doubt)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--blocks", type=int, default=1500)
    parser.add_argument("--lanes", type=int, default=65)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--linewidth", type=float, default=5e-5)
    args = parser.parse_args()
    print(f"{'Es/N0':>8} {'N':>3} {'flagged intervals':>18} {'slips':>6} {'caught':>7} {'symbols':>8}")
    for snr_db, window in ((10.2, 4), (10.2, 8), (8.0, 4), (6.5, 8)):
        flagged, slips, caught, symbols = run(snr_db, window, args.blocks, args.lanes, args.seed,
                                              args.linewidth)
        print(f"{snr_db:>6.1f}dB {window:>3} {100 * flagged:>17.2f}% {slips:>6} {caught:>7} {symbols:>8}")


if __name__ == "__main__":
    main()
