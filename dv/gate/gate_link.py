#!/usr/bin/env python3
"""Cold start on the static channel for a netlist bench without cocotb: stimulus files, then the
frames it wrote, scored against the model."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "top"))
import ber_curve  # noqa: E402
import channel  # noqa: E402
import fec  # noqa: E402
import frame  # noqa: E402
import regmap  # noqa: E402

ADC_PAR = 16
OUT_LANES = ADC_PAR // 2
SNR_DB = 14.0
CPE_N = 8
LOCKED = 8
BATCH = 128


def transmitted(seed, cycles):
    """The channel of test_top.link_static: ADC blocks (cycles, 4, ADC_PAR) and the frame source."""
    config = ber_curve.static_channel(SNR_DB, seed)
    source = frame.FrameSource(seed=config.seed + 1000)
    link = channel.Channel(config, source)
    blocks = [link.cycles(BATCH, ADC_PAR) for _ in range(-(-cycles // BATCH))]
    return np.concatenate(blocks)[:cycles], source


def write_stimulus(args):
    blocks, _ = transmitted(args.seed, args.cycles)
    folder = pathlib.Path(args.folder)
    folder.mkdir(parents=True, exist_ok=True)

    # One ADC word a line, lane-major as the port packs it
    with open(folder / "adc.hex", "w") as out:
        for block in blocks:
            value = int.from_bytes(np.ascontiguousarray(block).astype(np.int8).tobytes(), "little")
            out.write(f"{value:0{4 * ADC_PAR * 2}x}\n")

    # Register steps: set N in CFG_MODE, commit, and where LINK_STATE sits in STATUS
    registers = regmap.load(ROOT)
    mode = registers["CFG_MODE"]
    control = registers["CONTROL"]
    status = registers["STATUS"]
    steps = [mode.offset, mode["CPE_N"].mask, mode["CPE_N"].put(0, CPE_N), control.offset,
             1 << control["COMMIT"].low, status.offset, status["LINK_STATE"].mask, status["LINK_STATE"].put(0, LOCKED)]
    (folder / "apb.hex").write_text("".join(f"{value:08x}\n" for value in steps))
    print(f"gate link: {len(blocks)} cycles of ADC data at {SNR_DB} dB in {folder}")


def read_words(path):
    """Output words by polarization, and the count of words with unknown bits."""
    words = ([], [])
    unknown = 0
    for line in pathlib.Path(path).read_text().splitlines():
        polarization, cycle, valid, start, erasure, llr = line.split()
        if valid != "1" or any(mark in (start + erasure + llr).lower() for mark in "xz"):
            unknown += 1
            continue
        word = fec.Word(start == "1", fec.unpack_bits(int(erasure, 16), OUT_LANES),
                        fec.unpack_word(int(llr, 16), OUT_LANES), int(cycle))
        words[int(polarization)].append(word)
    return words, unknown


def check(args):
    words, unknown = read_words(pathlib.Path(args.folder) / "out.txt")
    last = max((w.time for pol in words for w in pol), default=0)
    _, source = transmitted(args.seed, args.cycles)
    frames = [source.frames[index] for index in range(len(source.frames))]
    failures = []
    total = fec.Score()
    for polarization in range(2):
        model = fec.FecModel(polarization, OUT_LANES, frames, "qpsk", source.labels)
        for word in words[polarization]:
            model.push(word)
        score = model.score
        total.add(score)
        starts = [w.time for w in words[polarization] if w.frame_start]
        print(f"pol {polarization}: first frame_start at cycle {starts[0] if starts else 'none'}, {score.frames} frames, "
              f"{score.bits} bits, {score.bit_errors} errors, {score.erased_symbols} of {score.payload_symbols} "
              f"symbols erased, {len(score.violations)} violations")
        for violation in score.violations[:5]:
            print(f"  {violation}")
        indices = np.array(score.frame_index)
        if len(indices) > 1 and np.any(np.diff(indices) != 1):
            failures.append(f"pol {polarization}: a frame was skipped or repeated")
        if score.frames < args.frames:
            failures.append(f"pol {polarization}: {score.frames} frames by cycle {last}, {args.frames} expected")
    if unknown:
        failures.append(f"{unknown} output words with unknown bits while valid")
    if total.violations:
        failures.append(f"{len(total.violations)} framing or rotation violations")
    if total.bits and total.ber >= 1e-3:
        failures.append(f"BER {total.ber:.3g} at {SNR_DB} dB")
    if (pathlib.Path(args.folder) / "status.txt").read_text().split()[0] != "locked":
        failures.append("LINK_STATE not locked at the end")
    for failure in failures:
        print(f"gate link: {failure}")
    print("gate link: pass" if not failures else "gate link: fail")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=["stimulus", "check"])
    parser.add_argument("--folder", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=14336)
    parser.add_argument("--frames", type=int, default=6)
    args = parser.parse_args()
    if args.step == "stimulus":
        write_stimulus(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
