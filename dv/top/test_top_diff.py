"""Differential decoding at the top level against the frame-level model, with carrier jumps that slip the estimate."""

import json
import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import tb  # noqa: E402

tb.sys.path.insert(0, str(tb.ROOT / "dv" / "model"))
import differential  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SNR_POINTS = [float(x) for x in os.environ.get("SCV_DIFF_SNR_POINTS", "10.5,12.0").split(",")]
FRAMES = int(os.environ.get("SCV_DIFF_FRAMES", "6"))
CPE_N = 8
# the RTL may lose at most 0.3 dB against the model, which near BER 1e-3 is about this ratio of BERs
BER_RATIO = 1.6
FRAME_LEN = tb.frame.FRAME_LEN
# a quarter-turn jump per frame, in the payload between pilots, which no estimator can follow modulo pi/2. A jump
# of 0 degrees leaves the same windows to count the noise in.
JUMP = np.radians(float(os.environ.get("SCV_DIFF_JUMP_DEGREES", "90")))
# A jump can turn the decisions whose estimate window holds it, N symbols either side of the jump, and each
# such decision also spoils the difference of the symbol after it. Wrong symbols there are the jump's cost, except
# those that the model gets wrong on the same codes away from the jump's own difference (offset 0 or 1), which are
# noise.
REACH_BEFORE = CPE_N
REACH_AFTER = CPE_N + 1
# A quarter turn raises no flag but changes the correction of both outputs at the next pilot, and a differential
# frame erases the interval of such a change whole on both outputs. A flag that the jump raises can come up to
# 8 symbols after the reach, because the excursion rule compares the estimate with the one 8 symbols earlier.
ERASURE_AFTER = REACH_AFTER + 8


def model_wrong(frames_out, transmitted, indices):
    """Wrong kept symbols of the model's frames, by transmit frame index and polarization, for the frames given."""
    wrong = {}
    for result in frames_out:
        for pol in range(2):
            bits = tb.frame.label_bits(result["labels"][pol])[:, :2]
            kept = ~result["erased"][pol]
            agreement = {index: np.mean(bits[kept] == transmitted[index][pol][kept]) for index in indices
                         if index < len(transmitted)}
            if agreement and max(agreement.values()) > 0.9:
                index = max(agreement, key=agreement.get)
                wrong[(index, pol)] = np.any(bits != transmitted[index][pol], axis=1) & kept
    return wrong


def _jump_symbols(first_frame, frames, rng):
    symbols = []
    for index in range(first_frame, first_frame + frames):
        interval = int(rng.integers(2, tb.frame.PILOTS - 6))
        offset = int(rng.integers(4, tb.frame.PILOT_SPACING - 4))
        symbols.append(index * FRAME_LEN + tb.frame.PILOT_POSITIONS[interval] + offset)
    return symbols


async def _point(dut, snr_db, seed):
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 16384 + 4 * (FRAMES + 6) * FRAME_LEN // tb.out_lanes(dut))
    registers_map = link.registers()
    apb = tb.Apb(dut)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", CPE_N)
    await link.write_field(apb, registers_map, "CFG_MODE", "DIFF_DECODE", 1)
    await link.commit(apb, registers_map)
    config = link.static_channel(snr_db, seed)
    source = differential.DifferentialSource(seed=config.seed + 1000)
    channel = tb.channel.Channel(config, source)
    driver = tb.AdcDriver(dut, channel)
    scoreboard = tb.Scoreboard(dut, source)
    driver.start()
    await link.wait_frames(dut, scoreboard, 1, link.COLD_START_CYCLES + 16384)

    rng = np.random.default_rng(seed)
    jumps = _jump_symbols(len(source.frames) + 2, FRAMES, rng)
    for symbol in jumps:
        config.events.append(tb.channel.Event(int(symbol), "phase_jump", JUMP if rng.random() < 0.5 else -JUMP))
    last_frame = jumps[-1] // FRAME_LEN
    await link.wait_transmit_frame(dut, scoreboard, last_frame, 4 * (FRAMES + 4) * FRAME_LEN // tb.out_lanes(dut))
    await ClockCycles(dut.clk, 8)
    driver.stop()
    for monitor in scoreboard.monitors:
        monitor.stop()
    rtl = scoreboard.score()
    scoreboard.report(dut._log)

    # the model decodes the same codes
    model = tb.receiver.ReceiverModel(tb.receiver.ReceiverConfig(cpe_n=CPE_N))
    frames_out = differential.model_frames(model.run(driver.codes()))
    model_score = tb.fec.Score()
    for item in tb.receiver.score(frames_out, source.frames, out_lanes=tb.out_lanes(dut)):
        model_score.add(item)

    # what each jump costs at the output
    frame_indices = {symbol // FRAME_LEN for symbol in jumps}
    noise = model_wrong(frames_out, scoreboard.monitors[0].fec.transmitted, frame_indices)
    costs = []
    for monitor in scoreboard.monitors:
        fec = monitor.fec
        for symbol in jumps:
            index, position = divmod(symbol, FRAME_LEN)
            if index not in fec.score.frame_index or len(fec.frames) != len(fec.score.frame_index):
                costs.append(None)
                continue
            erasure, llr = fec.frames[fec.score.frame_index.index(index)]
            sent = fec.transmitted[index][monitor.polarization]
            payload = np.searchsorted(tb.frame.PAYLOAD_POSITIONS, position)
            own = tb.frame.PAYLOAD_INTERVAL[payload]
            interval = tb.frame.PAYLOAD_INTERVAL == own
            distance = tb.frame.PAYLOAD_POSITIONS - position
            near = (distance >= -REACH_BEFORE) & (distance <= REACH_AFTER)
            window = interval | ((distance >= -REACH_BEFORE) & (distance <= ERASURE_AFTER))
            wrong = np.any((llr < 0).astype(np.int8) != sent, axis=1) & ~erasure
            model_errors = noise.get((index, monitor.polarization), np.zeros_like(wrong))
            shared = model_errors & (np.abs(distance - 0.5) > 1)
            costs.append({"pol": monitor.polarization, "frame": int(index), "index": int(position),
                          "interval": int(own),
                          "erased_in_interval": int(np.sum(erasure & interval)),
                          "erased_intervals": sorted({int(k) for k in tb.frame.PAYLOAD_INTERVAL[erasure & window]}),
                          "charged": int(np.sum(wrong & near & ~shared)),
                          "wrong_offsets": distance[wrong & near].tolist(),
                          "model_offsets": distance[model_errors & near].tolist(),
                          "wrong_in_interval_outside_reach": int(np.sum(wrong & interval & ~near))})
    result = {"snr_db": snr_db, "rtl_ber": rtl.ber, "rtl_bits": rtl.bits, "rtl_erased": rtl.erased_symbols,
              "model_ber": model_score.ber, "model_bits": model_score.bits, "jumps": len(jumps), "costs": costs}
    dut._log.info("differential point %s", json.dumps(result))
    failures = [f"stream: {violation}" for violation in rtl.violations[:2]]
    if not rtl.bits or not model_score.bits:
        failures.append(f"stream: {snr_db} dB: no bits scored (RTL {rtl.bits}, model {model_score.bits})")
    elif rtl.ber > BER_RATIO * model_score.ber + 10 / rtl.bits:
        failures.append(f"wrong-data: {snr_db} dB: RTL BER {rtl.ber:.3g}, model {model_score.ber:.3g}")
    for cost in costs:
        if cost is None:
            failures.append(f"stream: {snr_db} dB: a frame with a jump was not delivered")
            continue
        where = f"{snr_db} dB: pol {cost['pol']}: jump at frame {cost['frame']} index {cost['index']}"
        if cost["charged"]:
            failures.append(f"difference-unerased: {where}: {cost['charged']} wrong symbols left unerased at "
                            f"offsets {cost['wrong_offsets']} (model {cost['model_offsets']})")
        if len(cost["erased_intervals"]) > 1:
            failures.append(f"over-erasure: {where}: intervals {cost['erased_intervals']} erased, one allowed")
    watchdog.stop()
    return failures


@cocotb.test()
async def differential_two_points(dut):
    """Differential frames at two SNR points: BER against the model, and every wrong difference of a quarter-turn
    jump erased, with at most one interval erased for it on each output."""
    failures = []
    for number, snr_db in enumerate(SNR_POINTS):
        failures += await _point(dut, snr_db, SEED + 300 + number)
    link_events.raise_failures(failures)
