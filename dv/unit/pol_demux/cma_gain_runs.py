"""Cycles to cma_converged on the full build for loop settings either side of the legal ones, on the bit-exact model."""

import argparse
import itertools
from multiprocessing import Pool

import numpy as np

import pol_demux_model as model
import pol_demux_stimulus as stim

LANES = 65
CYCLES = 2000
SNR_DB = 40.0
# Carrier offsets of the four starts in rad per symbol at full rate, scaled with the rate mode
OFFSETS = (0.41, -0.3, 0.2, -0.41)
# Gain target and CMA step of each row; the channel level follows the target
SETTINGS = ((54, 8), (64, 8), (76, 8), (64, 7), (76, 7))


def component_rms(amplitude):
    channel = stim.Channel(np.random.default_rng(0), np.eye(2), snr_db=60.0, amplitude=amplitude)
    z, _ = channel.samples(20000)
    return float(np.sqrt(np.mean(z.astype(float) ** 2)))


def relative_gain(target, step):
    """CMA gain against the default step at target 64, after the normalization."""
    return (target / 64) ** 2 * 2.0 ** (8 - model.cma_shift(step, target))


def run(args):
    target, step, rate, bpsk, start, scale = args
    rng = np.random.default_rng(1000 + start)
    bench = model.PolDemuxModel(LANES)
    offset = OFFSETS[start % len(OFFSETS)] * (1 << rate)
    channel = stim.Channel(rng, stim.jones(rng, 0.0), snr_db=SNR_DB, amplitude=target * scale, bpsk=bpsk,
                           offset=offset)
    ctrl = dict(rst_n=1, rate=rate, cma_step=step, dd_step=9, agc_target=target, modulation=int(bpsk),
                bpsk_gate=model.BPSK_GATE_DEFAULT, hold=0, cold_start=0, eq_run=1, eq_dd=0, eq_reseed=0,
                eq_seed=0, warm_start=0, snapshot=0, promote=0, frame_locked=0, pilot_event=(0, 0),
                pilot_error=(0, 0), dd_valid=0, in_valid=0)
    for _ in range(4):
        bench.step(dict(ctrl, rst_n=0))
    bench.step(dict(ctrl, cold_start=1))

    # Cycles to the first cma_converged, and the share of cycles after it with the flag high
    first = None
    high = 0
    tag = 0
    for cycle in range(CYCLES):
        inp = dict(ctrl)
        if cycle % (1 << rate) == 0:
            z, _ = channel.samples(LANES)
            zeros = np.zeros((2, LANES), dtype=np.int64)
            inp.update(in_valid=1, in_tag=tag, in_z=z.reshape(2, LANES, 2, 2), in_flags=zeros, sat=zeros,
                       low_power=zeros)
            tag = (tag + 1) % 256
        shown = bench.step(inp)
        if shown['cma_converged']:
            high += 1
            if first is None:
                first = cycle
    share = high / (CYCLES - first) if first is not None else 0.0
    return target, step, rate, bpsk, start, first, share


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--starts", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    scale = 64.0 / component_rms(64.0)
    cases = [(target, step, rate, bpsk, start, scale)
             for (target, step), (bpsk, rate), start in itertools.product(
                 SETTINGS, ((False, 0), (False, 2), (True, 0), (True, 1), (True, 2)), range(args.starts))]
    with Pool(args.jobs) as pool:
        results = pool.map(run, cases)
    print("target step gain  mod   rate  cycles to cma_converged      share of cycles high after it")
    for (target, step), (bpsk, rate) in itertools.product(
            SETTINGS, ((False, 0), (False, 2), (True, 0), (True, 1), (True, 2))):
        rows = [r for r in results if r[:4] == (target, step, rate, bpsk)]
        firsts = [r[5] for r in rows]
        shares = [r[6] for r in rows]
        text = " ".join("none" if f is None else str(f) for f in firsts)
        print(f"{target:6d} {step:4d} {relative_gain(target, step):5.2f} {'BPSK' if bpsk else 'QPSK'} "
              f"{'/' + str(1 << rate) if rate else 'full':>5}  {text:28s} {min(shares):.2f} to {max(shares):.2f}")


if __name__ == "__main__":
    main()
