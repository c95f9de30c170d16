"""Timing lock and tracking on the full-size build for settings either side of the legal ones, on the bit-exact model."""

import argparse
import itertools
from multiprocessing import Pool

import numpy as np

from tr_model import TimingRecoveryModel
from tr_stimulus import QpskSource

PAR = 128
CYCLES = 5000
TAIL = 2000
DELAYS = (0.0, 0.17, 0.33, 0.5, 0.67, 0.83)
# Gain target and timing gain of each row; the source level follows the target
SETTINGS = ((54, 6), (64, 6), (76, 6), (64, 5), (89, 5), (64, 7), (76, 7))


class BpskSource(QpskSource):
    """The same pulse and clock with one random real axis per polarization."""

    def _symbols_upto(self, count):
        if count > self.symbols.shape[1]:
            if not hasattr(self, "axis"):
                self.axis = np.exp(1j * self.rng.uniform(0, 2 * np.pi, size=(2, 1)))
            extra = count - self.symbols.shape[1] + 4096
            bits = self.rng.integers(0, 2, size=(2, extra))
            self.symbols = np.concatenate([self.symbols, (1 - 2 * bits) * self.axis], axis=1)


def component_rms(amplitude):
    source = QpskSource(np.random.default_rng(0), amplitude=amplitude, clip=1 << 20)
    code, _ = source.samples(40000)
    return float(np.sqrt(np.mean(code.astype(float) ** 2)))


def run(args):
    target, gain, rate, bpsk, phase, scale = args
    ppm = 50.0 if phase % 2 == 0 else -50.0
    rng = np.random.default_rng(200 + phase)
    source = (BpskSource if bpsk else QpskSource)(rng, ppm=ppm, delay=DELAYS[phase], amplitude=target * scale)
    loop = TimingRecoveryModel(PAR)
    loop.cycle(0, False, False, rate=rate)
    first = rise = None
    steps = []
    start_symbols = start_blocks = blocks = 0
    for t in range(1, CYCLES):
        if t == CYCLES - TAIL:
            start_symbols, start_blocks = loop.symbols_in, blocks
        was_locked = loop.locked
        if t % (1 << rate) == 0:
            code, sat = source.samples(PAR)
            blocks += 1
            loop.cycle(t, True, True, code, sat, np.zeros(PAR, bool), gain=gain, rate=rate, agc_target=target)
        else:
            loop.cycle(t, True, False, gain=gain, rate=rate, agc_target=target)
        if loop.locked and first is None:
            first = t
        if loop.locked and not was_locked:
            rise = t
        if t >= CYCLES - TAIL:
            steps.append(loop.step)
    sent = (blocks - start_blocks) * PAR * 0.5 * (1 + ppm * 1e-6)
    settled = rise if loop.locked else None
    return target, gain, rate, bpsk, phase, first, settled, float(np.std(steps)), loop.symbols_in - start_symbols - sent


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    scale = 64.0 / component_rms(64.0)
    kinds = ((False, 0), (False, 2), (True, 0), (True, 2))
    cases = [(target, gain, rate, bpsk, phase, scale)
             for (target, gain), (bpsk, rate), phase in itertools.product(SETTINGS, kinds, range(len(DELAYS)))]
    with Pool(args.jobs) as pool:
        results = pool.map(run, cases)
    print("Clock +50 and -50 ppm, six phases. first: cycles to the first timing_locked; held: cycle from which")
    print("it stayed high to the end of 5,000 cycles; rms of d and symbols placed minus sent in the last 2,000.")
    for (target, gain), (bpsk, rate) in itertools.product(SETTINGS, kinds):
        rows = [r for r in results if r[:4] == (target, gain, rate, bpsk)]
        first = " ".join(str(r[5]) if r[5] is not None else "none" for r in rows)
        held = " ".join(str(r[6]) if r[6] is not None else "none" for r in rows)
        rms = max(r[7] for r in rows)
        slip = max(abs(r[8]) for r in rows)
        print(f"target {target} gain {gain} {'BPSK' if bpsk else 'QPSK'} {'/4' if rate else 'full'}: first {first};"
              f" held {held}; rms up to {rms:.0f}; slip up to {slip:.1f}")


if __name__ == "__main__":
    main()
