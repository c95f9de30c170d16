"""Slips and lock quality at the top level: stimulus at chosen pilots once the chain is locked."""

import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402

import link  # noqa: E402
import tb  # noqa: E402

tb.sys.path.insert(0, str(tb.ROOT / "dv" / "model"))
import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
# Clean enough that the injected pilot angles, not noise, decide every rule
CLEAN_SNR_DB = 22.0
# Near the model's BER of 1e-3 on the static channel
NOISY_SNR_DB = 10.5
FRAMES_AHEAD = 2
FRAME_CYCLES_MARGIN = 4


async def _run(dut, make_scenario, snr_db):
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 80000)
    registers_map, apb, driver, scoreboard, config, source = await link.locked_link(dut, snr_db=snr_db, seed=SEED)

    # place the stimulus in a frame the channel has not made yet
    target = len(source.frames) + FRAMES_AHEAD
    scenario = make_scenario(config, source, target)
    await link.clear_causes(apb, registers_map, "SLIP", "LOCK_LOST", "LOCK", "COLD_START")
    counts = await link.read(apb, registers_map, "FRAME_COUNTS")
    slips_before = counts & 0xFFFF

    frame_cycles = tb.frame.FRAME_LEN // tb.out_lanes(dut)
    limit = (FRAMES_AHEAD + FRAME_CYCLES_MARGIN) * frame_cycles * 2
    if scenario.lock_loss:
        limit += link.COLD_START_CYCLES
    await link.wait_transmit_frame(dut, scoreboard, scenario.frame, limit)
    causes = await link.causes_seen(apb, registers_map, "SLIP", "LOCK_LOST")
    slips = ((await link.read(apb, registers_map, "FRAME_COUNTS")) - slips_before) & 0xFFFF
    driver.stop()

    scoreboard.report(dut._log)
    scores = [monitor.fec.score for monitor in scoreboard.monitors]
    failures = scenarios.check(scenario, scores)
    framing = [v for s in scores for v in s.violations if "rotated" not in v]
    failures += framing[:4]
    if scenario.slip and not causes["SLIP"]:
        failures.append("no SLIP cause after a confirmed slip")
    if scenario.slip and slips == 0:
        failures.append("slip count unchanged")
    if not scenario.slip and slips:
        failures.append(f"slip count rose by {slips} without a slip")
    if causes["LOCK_LOST"] != scenario.lock_loss:
        failures.append(f"LOCK_LOST {'missing' if scenario.lock_loss else 'raised'}")
    dut._log.info("%s: SLIP %s, LOCK_LOST %s, slip count +%d", scenario.name, causes["SLIP"], causes["LOCK_LOST"], slips)
    assert not failures, "; ".join(failures)
    watchdog.stop()


@cocotb.test()
async def slip_pi_wrapped_errors(dut):
    """A pi slip whose first two pilot errors wrap to opposite signs is confirmed on two pilots and erases one interval."""
    await _run(dut, lambda config, source, index: scenarios.pi_slip(config, source, index), CLEAN_SNR_DB)


@cocotb.test()
async def slip_quarter_third_pilot(dut):
    """A pi/2 slip with two pilots near the decision edge is confirmed by the third and erases one interval."""
    await _run(dut, lambda config, source, index: scenarios.quarter_slip_third_pilot(config, source, index),
               CLEAN_SNR_DB)


@cocotb.test()
async def isolated_pilot_errors(dut):
    """Two wrong pilots in every eight near BER 1e-3: the intervals around them are erased, lock is never lost."""
    await _run(dut, lambda config, source, index: scenarios.isolated_errors(config, source, index), NOISY_SNR_DB)


@cocotb.test()
async def pilot_burst_loses_lock(dut):
    """Ten wrong pilots in a row with changing offsets: every interval they bound is erased and lock is lost."""
    await _run(dut, lambda config, source, index: scenarios.burst(config, source, index), CLEAN_SNR_DB)
