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


async def run_scenario(dut, make_scenario, snr_db=CLEAN_SNR_DB):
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
    # no payload bit is wrong at the clean SNR, so any error is data the pilots let through
    if snr_db == CLEAN_SNR_DB:
        failures += [f"pol {pol}: {score.bit_errors} bit errors at {snr_db} dB" for pol, score in enumerate(scores)
                     if score.bit_errors]
    if causes["LOCK_LOST"] != scenario.lock_loss:
        failures.append(f"LOCK_LOST {'missing' if scenario.lock_loss else 'raised'}")
    dut._log.info("%s: SLIP %s, LOCK_LOST %s, slip count +%d", scenario.name, causes["SLIP"], causes["LOCK_LOST"], slips)
    assert not failures, "; ".join(failures)
    watchdog.stop()


@cocotb.test()
async def slip_pi_wrapped_errors(dut):
    """A half-turn slip whose first two pilot errors wrap to opposite signs erases only its own interval."""
    await run_scenario(dut, scenarios.pi_slip)


@cocotb.test()
async def slip_quarter_edge_pilots(dut):
    """A quarter-turn slip with its first two pilots near the decision edge is confirmed by the window of four."""
    await run_scenario(dut, scenarios.quarter_slip_edge)


@cocotb.test()
async def slip_noise_on_second_pilot(dut):
    """A quarter-turn slip whose second pilot reads offset 0: confirmed, and three intervals erased."""
    await run_scenario(dut, scenarios.noise_on_second_pilot)


@cocotb.test()
async def slip_window_slides(dut):
    """A wrong pilot ahead of a slip opens a window that does not confirm and slides onto the slip."""
    await run_scenario(dut, scenarios.window_slides)


@cocotb.test()
async def slip_at_frame_end(dut):
    """A slip ahead of pilot 124 is still open at the next training word, which confirms it."""
    await run_scenario(dut, scenarios.frame_end_slip)


@cocotb.test()
async def suspect_exit_one_of_sixteen(dut):
    """Wrong pilots 30 and 32: intervals 29 to 45 erased, the suspect state ends at one of sixteen."""
    await run_scenario(dut, scenarios.suspect_exit)


@cocotb.test()
async def isolated_pilot_errors(dut):
    """Two wrong pilots in every eight near BER 1e-3: the intervals around them are erased, lock is never lost."""
    await run_scenario(dut, scenarios.isolated_errors, NOISY_SNR_DB)


@cocotb.test()
async def pilot_burst_loses_lock(dut):
    """Ten wrong pilots in a row: every interval they bound is erased and lock is lost."""
    await run_scenario(dut, scenarios.burst)
