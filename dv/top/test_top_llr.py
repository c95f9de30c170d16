"""LLR integrity at the output: clipped bursts leave as erasures symbol by symbol, and no kept bit loses its sign."""

import os
import pathlib
import sys
import types

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import tb  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
SNR_DB = 10.5
BURSTS = int(os.environ.get("SCV_LLR_BURSTS", "8"))
BURST_GAIN_DB = 40.0
FRAME_LEN = tb.frame.FRAME_LEN
# symbols before and after a saturated sample that the equalizer and interpolator taps can still reach
# (the equalizer's burst reach n - 3 to n + 2 runs one symbol further after a burst)
REACH_BEFORE = 3
REACH_AFTER = 4
# kept bits that rounded to zero leave as +1 or -1 by their sign, so both must come about equally often
SIGN_SIGMAS = 4


def _bursts(first_frame, rng):
    """Full-scale bursts of 1 to 16 symbols, each inside the payload of one pilot interval."""
    spans = []
    for number in range(BURSTS):
        index = first_frame + number // 2
        interval = int(rng.integers(4, tb.frame.PILOTS - 8)) if number % 2 == 0 else int(rng.integers(64, 120))
        length = int(rng.integers(1, 17))
        start = tb.frame.PILOT_POSITIONS[interval] + 4 + int(rng.integers(0, 31 - length - 8))
        spans.append((index * FRAME_LEN + start, length))
    return spans


@cocotb.test()
async def clipped_bursts_and_signs(dut):
    """Full-scale bursts in lock: every clipped payload symbol erased, the interval around it kept, no rotated span,
    no kept lane with LLR 0, and the bits that round to zero keep their signs."""
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 16384 + 12 * (BURSTS // 2 + 4) * FRAME_LEN
                              // tb.out_lanes(dut))
    registers_map, apb, driver, scoreboard, config, source = await link.locked_link(dut, snr_db=SNR_DB, seed=SEED)
    for monitor in scoreboard.monitors:
        monitor.record = []
    rng = np.random.default_rng(SEED + 41)
    spans = _bursts(len(source.frames) + 2, rng)
    for start, length in spans:
        config.fades.append(tb.channel.Fade(start, length, -BURST_GAIN_DB, edge=1))
    await link.clear_causes(apb, registers_map, "LOCK_LOST", "FADE")
    last = max(start for start, _ in spans) // FRAME_LEN
    await link.wait_transmit_frame(dut, scoreboard, last, 12 * (BURSTS // 2 + 4) * FRAME_LEN // tb.out_lanes(dut))
    causes = await link.causes_seen(apb, registers_map, "LOCK_LOST", "FADE")
    driver.stop()
    scoreboard.report(dut._log)

    run = types.SimpleNamespace(driver=driver, scoreboard=scoreboard)
    failures = link_events.stream_failures(run, allow_wrong=True)
    clipped_total = 0
    codes = driver.codes()
    saturated = ((codes == 127) | (codes == -128)).any(axis=0)
    for start, length in spans:
        clipped = link_events.clipped_symbols(run, (start - 1, start + length + 2))
        clipped_total += len(clipped)
        unerased = link_events.unerased_clipped(run, clipped)
        if unerased:
            failures.append(f"missed-erasure: burst at {start}: {len(unerased)} of {len(clipped)} clipped symbols "
                            f"left unerased")

        # payload of the burst's interval with no saturated code within the taps' reach keeps its LLRs
        index, position = divmod(start, FRAME_LEN)
        payload = np.searchsorted(tb.frame.PAYLOAD_POSITIONS, position)
        interval = tb.frame.PAYLOAD_INTERVAL == tb.frame.PAYLOAD_INTERVAL[payload]
        far = np.zeros(tb.frame.PAYLOAD_LEN, dtype=bool)
        for member in np.flatnonzero(interval):
            sample = 2 * (index * FRAME_LEN + tb.frame.PAYLOAD_POSITIONS[member])
            far[member] = not saturated[sample - 2 * REACH_AFTER:sample + 2 * REACH_BEFORE + 2].any()
        for monitor in scoreboard.monitors:
            score = monitor.fec.score
            if index not in score.frame_index:
                failures.append(f"stream: pol {monitor.polarization}: the frame of the burst at {start} was not "
                                f"delivered")
                continue
            erasure = score.erasures[score.frame_index.index(index)]
            lost = tb.frame.PAYLOAD_POSITIONS[erasure & far] - position
            if len(lost):
                failures.append(f"over-erasure: pol {monitor.polarization}: burst at {start} of {length} symbols "
                                f"erased symbols {lost.tolist()} from its start, with no saturated sample in the "
                                f"taps' reach")
    if not clipped_total:
        failures.append("stimulus: the bursts clipped no whole symbol")

    # LLR values of kept lanes
    ones = {+1: 0, -1: 0}
    zero_kept = 0
    for monitor in scoreboard.monitors:
        for word in monitor.record:
            kept = ~word.erasure
            zero_kept += int(np.sum(word.llr[kept, 0] == 0) + np.sum(word.llr[kept, 1] == 0))
            for level in ones:
                ones[level] += int(np.sum(word.llr[kept] == level))
    total = ones[1] + ones[-1]
    dut._log.info("%d bursts, %d clipped symbols, kept bits at +1 / -1: %d / %d, kept lanes with LLR 0: %d, "
                  "causes %s", len(spans), clipped_total, ones[1], ones[-1], zero_kept, causes)
    if zero_kept:
        failures.append(f"wrong-data: {zero_kept} kept bits with LLR 0")
    if total and abs(ones[1] - ones[-1]) > SIGN_SIGMAS * np.sqrt(total) + 2:
        failures.append(f"llr: bits at +1 and -1 are {ones[1]} and {ones[-1]}, so small values lose their sign")
    if causes["LOCK_LOST"] or causes["FADE"]:
        failures.append(f"lock: the bursts cost the lock or declared a fade: {causes}")
    watchdog.stop()
    link_events.raise_failures(failures)
