"""Top-level functional tests on the reduced build: registers, interrupts, commits, preset_n, a locked link, a mode
change drain and a slip. The datapath reset in traffic is tested in test_top_regs."""

import os
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.simtime import get_sim_time  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge  # noqa: E402

import link  # noqa: E402
import mode_change  # noqa: E402
import regmap  # noqa: E402
import session  # noqa: E402
import tb  # noqa: E402
import test_top_histogram  # noqa: E402
import test_top_pilots  # noqa: E402
from test_top_pilots import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
UNLISTED_REGISTER = 0x018
UNMAPPED = 0x0200
RESERVED = 0x0100
WINDOW = 0x8000
FULL_ADC_PAR = 128
# link_static hands its link on to the commit tests and preset_n, and the drain test ends it
LINK_KEY = ("top", SEED)
LINK_MODE = 10
# fields that refuse some values: a write outside the legal range leaves them unchanged
LEGAL = {"RATE": range(0, 3), "CPE_N": range(2, 9), ("CFG_DOPPLER", "WINDOW"): range(13, 27),
         "AGC_TARGET": range(45, 91), "TIMING_GAIN": range(6, 7), "CMA_STEP": range(8, 9), "DD_STEP": range(8, 11),
         "FREQ_GAIN": range(4, 9), "BPSK_GATE": range(32, 65)}


def _writable(registers_map, register):
    if register.name == "IRQ_ENABLE":
        return {name: regmap.Field(name, bit, 1) for name, bit in registers_map.causes.items()}
    return register.fields


def _expected(fields, old, written, strobe, register_name=None):
    """Register value after a write, from the field rules of the interface."""
    value = old
    for field in fields.values():
        new = old
        for byte in range(4):
            if strobe >> byte & 1:
                mask = field.mask & (0xFF << (8 * byte))
                new = (new & ~mask) | (written & mask)
        legal = LEGAL.get((register_name, field.name), LEGAL.get(field.name, range(1 << field.width)))
        if field.get(new) in legal:
            value = field.put(value, field.get(new))
    return value


@cocotb.test()
async def register_reset_values(dut):
    """With rst_n still low, every register reads its reset value; after the release the active set equals the shadow."""
    watchdog = await tb.start(dut, 20000, release_datapath=False)
    registers_map = link.registers()
    apb = tb.Apb(dut)
    wrong = []
    for register in registers_map.by_offset():
        value, error = await apb.read(register.offset)
        if error:
            wrong.append(f"{register.name}: PSLVERR on read")
        elif value != register.reset:
            wrong.append(f"{register.name}: 0x{value:08x}, reset value 0x{register.reset:08x}")

    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4)
    for name in ("MODE", "SKEW", "LOOP", "LOS", "LOS_FLOOR"):
        shadow = await link.read(apb, registers_map, "CFG_" + name)
        active = await link.read(apb, registers_map, "ACTIVE_" + name)
        if shadow != active:
            wrong.append(f"ACTIVE_{name} 0x{active:08x} after rst_n, CFG_{name} 0x{shadow:08x}")
    assert not wrong, "; ".join(wrong)
    watchdog.stop()


@cocotb.test()
async def register_access_types(dut):
    """Field rules under random strobes, read-only and write-only registers, reserved, unmapped and window space."""
    watchdog = await tb.start(dut, 40000, release_datapath=False)
    registers_map = link.registers()
    apb = tb.Apb(dut)
    rng = random.Random(SEED)
    wrong = []

    # writable registers against the field rules
    for register in registers_map.by_offset():
        if register.access != "RW":
            continue
        fields = _writable(registers_map, register)
        value = register.reset
        patterns = [(0xFFFFFFFF, 0xF), (0, 0xF)] + [(rng.getrandbits(32), rng.getrandbits(4)) for _ in range(12)]
        for written, strobe in patterns:
            await apb.write(register.offset, written, strobe)
            value = _expected(fields, value, written, strobe, register.name)
            seen, _ = await apb.read(register.offset)
            if seen != value:
                wrong.append(f"{register.name}: 0x{seen:08x} after writing 0x{written:08x} with strobes "
                             f"{strobe:04b}, 0x{value:08x} expected")
        await apb.write(register.offset, register.reset)

    # read-only registers ignore writes without an error, CONTROL reads zero
    for register in registers_map.by_offset():
        if register.access == "RO":
            before, _ = await apb.read(register.offset)
            error = await apb.write(register.offset, ~before & 0xFFFFFFFF)
            after, _ = await apb.read(register.offset)
            if error or after != before:
                wrong.append(f"{register.name}: write answered PSLVERR {error}, 0x{before:08x} became 0x{after:08x}")
    value, error = await apb.read(registers_map["CONTROL"].offset)
    if error or value:
        wrong.append(f"CONTROL read 0x{value:08x}, PSLVERR {error}")

    # reserved space is quiet, unlisted and unmapped offsets and the closed window answer PSLVERR
    for address, expect_error in ((RESERVED, False), (RESERVED + 0xFC, False), (UNLISTED_REGISTER, True),
                                  (UNMAPPED, True), (0x7FFC, True), (WINDOW, True), (0xFFFC, True)):
        value, read_error = await apb.read(address)
        write_error = await apb.write(address, 0x5A5A5A5A)
        if read_error != expect_error or write_error != expect_error or value:
            wrong.append(f"0x{address:04x}: read 0x{value:08x}, PSLVERR read {read_error} write {write_error}")
    assert not wrong, "; ".join(wrong[:12])
    watchdog.stop()


@cocotb.test()
async def interrupt_set_mask_clear(dut):
    """A commit without frame lock is applied at once and raises COMMIT_DONE, masked, unmasked and cleared."""
    watchdog = await tb.start(dut, 20000)
    registers_map = link.registers()
    apb = tb.Apb(dut)
    status = registers_map["IRQ_STATUS"].offset
    enable = registers_map["IRQ_ENABLE"].offset
    bit = 1 << registers_map.cause("COMMIT_DONE")

    assert not await apb.write(enable, 0)
    await apb.write(status, 0xFFFFFFFF)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 6)
    await link.commit(apb, registers_map)
    await ClockCycles(dut.clk, 8)
    value, _ = await apb.read(status)
    assert value & bit, f"COMMIT_DONE not set, IRQ_STATUS 0x{value:08x}"
    assert await link.read_field(apb, registers_map, "ACTIVE_MODE", "CPE_N") == 6, "commit without lock not applied"
    assert not await link.read_field(apb, registers_map, "STATUS", "COMMIT_PENDING"), "commit still pending"
    assert int(dut.irq.value) == 0, "irq raised with the cause masked"

    # unmask raises the line, write one to clear drops it
    await apb.write(enable, bit)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 1, "irq low with the cause set and enabled"
    await apb.write(status, bit)
    await ClockCycles(dut.clk, 2)
    value, _ = await apb.read(status)
    assert not value & bit, f"cause still set after write one to clear, IRQ_STATUS 0x{value:08x}"
    assert int(dut.irq.value) == 0, "irq still high after clearing its cause"

    # writing zero clears nothing
    await link.commit(apb, registers_map)
    await ClockCycles(dut.clk, 8)
    await apb.write(status, 0)
    value, _ = await apb.read(status)
    assert value & bit, "writing zero cleared a cause"
    watchdog.stop()


@cocotb.test()
async def link_static(dut):
    """Random initial state, cold start on the static channel, frames with frame_start and no rotated span, and a
    correlation histogram whose mean and spread follow the channel's Es/N0."""
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 25000)
    for _ in range(64):
        await FallingEdge(dut.clk)
        assert int(dut.out_x_valid.value) == 0 and int(dut.out_y_valid.value) == 0, "output valid before any input"
    registers_map, apb, driver, scoreboard, config, source = await link.locked_link(dut, seed=SEED)
    acquisition = link.acquisition_cycles(scoreboard)
    dut._log.info("cold start: first frame_start %d cycles after the rst_n release (ADC_PAR %d)", acquisition,
                  tb.adc_par(dut))
    # the cold-start budget holds on the full-size build only
    if tb.adc_par(dut) == FULL_ADC_PAR:
        assert acquisition <= link.COLD_START_CYCLES, f"cold start took {acquisition} cycles"

    # The correlation histogram is cleared now and fills while the frames below are scored, to keep the test short
    assert not await apb.write(registers_map["HIST_COMMAND"].offset, 1)
    cleared = get_sim_time("ps")
    await link.wait_frames(dut, scoreboard, 6, 8 * 4096)
    score = link.check_stream(scoreboard, dut._log)
    assert link.frames_consecutive(scoreboard), "a frame was skipped or repeated"
    assert score.ber < 1e-3, f"BER {score.ber:.3g} at 14 dB"
    assert all(m.unknown == 0 for m in scoreboard.monitors), "unknown output bits while valid"
    assert await link.read_field(apb, registers_map, "STATUS", "LINK_STATE") == link.LOCKED

    # correlation histogram spread
    elapsed = int(get_sim_time("ps") - cleared) // tb.CLOCK_PERIOD_PS
    remaining = test_top_histogram.SWEEP_CYCLES + test_top_histogram.FILL_CYCLES - elapsed
    if remaining > 0:
        await ClockCycles(dut.clk, remaining)
    before, correlation, after = await test_top_histogram.read_correlation(apb)
    failures = test_top_histogram.spread_failures(correlation, config.snr_db, dut._log)
    if not before <= correlation.sum() <= after:
        failures.append(f"correlation bins sum to {correlation.sum()}, HIST_SAMPLES read {before} and {after}")
    assert not failures, "; ".join(failures)

    watchdog.stop()
    await session.hand_on(dut, session.Session(LINK_KEY, registers_map, apb, driver, scoreboard, config, source))


async def _pending_until_boundary(dut, apb, registers_map, scoreboard, expected):
    """Poll until COMMIT_PENDING clears; the active N must never show anything but the old value or expected."""
    monitor = scoreboard.monitors[0]
    words_before = monitor.words
    seen = []
    for _ in range(4 * 4096):
        pending = await link.read_field(apb, registers_map, "STATUS", "COMMIT_PENDING")
        active = await link.read_field(apb, registers_map, "ACTIVE_MODE", "CPE_N")
        seen.append(active)
        if not pending:
            break
    else:
        raise AssertionError("commit still pending after a frame")
    assert active == expected, f"active N {active} after the boundary, {expected} expected (seen {sorted(set(seen))})"
    assert monitor.words > words_before, "commit in lock applied before the frame boundary"
    return set(seen)


@cocotb.test()
async def commit_pending_rules(dut):
    """In lock: commit at the boundary, shadow write after a commit, preset_n while pending, second commit while pending."""
    watchdog, link_session = await session.locked_link(dut, LINK_KEY, link.COLD_START_CYCLES + 60000, seed=SEED)
    registers_map, apb, scoreboard = link_session.registers_map, link_session.apb, link_session.scoreboard
    monitor = scoreboard.monitors[0]

    # a shadow write after the commit is not applied
    await link.mid_frame(dut, monitor)
    await link.clear_causes(apb, registers_map, "COMMIT_DONE")
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 7)
    await link.commit(apb, registers_map)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 5)
    assert await link.read_field(apb, registers_map, "STATUS", "COMMIT_PENDING"), "commit in lock not pending"
    assert await link.read_field(apb, registers_map, "ACTIVE_MODE", "CPE_N") == 8, "active N changed in mid-frame"
    seen = await _pending_until_boundary(dut, apb, registers_map, scoreboard, 7)
    assert 5 not in seen, "a shadow write after the commit reached the active configuration"
    assert (await link.causes_seen(apb, registers_map, "COMMIT_DONE"))["COMMIT_DONE"], "no COMMIT_DONE"

    # preset_n while a commit is pending changes nothing that it applies
    await link.mid_frame(dut, monitor)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 6)
    await link.commit(apb, registers_map)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 1
    value, error = await apb.read(registers_map["CFG_MODE"].offset, immediate=True)
    assert not error and value == registers_map["CFG_MODE"].reset, f"CFG_MODE 0x{value:08x} after preset_n"
    await _pending_until_boundary(dut, apb, registers_map, scoreboard, 6)

    # a second commit while one is pending replaces it
    await link.mid_frame(dut, monitor)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 5)
    await link.commit(apb, registers_map)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 8)
    await link.commit(apb, registers_map)
    seen = await _pending_until_boundary(dut, apb, registers_map, scoreboard, 8)
    assert 5 not in seen, "the replaced commit was applied"

    await link.wait_frames(dut, scoreboard, monitor.fec.score.frames + 2, 8 * 4096)
    link.check_stream(scoreboard, dut._log)
    assert link.frames_consecutive(scoreboard), "a commit or preset_n cut or repeated a frame"
    watchdog.stop()
    await session.hand_on(dut, link_session)


@cocotb.test()
async def register_reset_in_traffic(dut):
    """preset_n alone mid-frame: output and active configuration unchanged, shadow back to reset."""
    watchdog, link_session = await session.locked_link(dut, LINK_KEY, link.COLD_START_CYCLES + 30000, seed=SEED)
    registers_map, apb, scoreboard = link_session.registers_map, link_session.apb, link_session.scoreboard
    shadow = registers_map["CFG_MODE"]
    await link.mid_frame(dut, scoreboard.monitors[0])
    frames_before = [m.fec.score.frames for m in scoreboard.monitors]

    dut.preset_n.value = 0
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 1
    value, error = await apb.read(shadow.offset, immediate=True)
    assert not error and value == shadow.reset, f"CFG_MODE 0x{value:08x} after preset_n, reset 0x{shadow.reset:08x}"
    assert await link.read_field(apb, registers_map, "ACTIVE_MODE", "CPE_N") == 8, "preset_n changed the active set"

    await link.wait_frames(dut, scoreboard, max(frames_before) + 3, 8 * 4096)
    link.check_stream(scoreboard, dut._log)
    assert link.frames_consecutive(scoreboard), "preset_n cut or repeated a frame"
    watchdog.stop()
    await session.hand_on(dut, link_session)


@cocotb.test()
async def status_through_mode_drain(dut):
    """STATUS read every third cycle through the drain of a modulation change committed in mid-frame: COMMIT_PENDING
    is set in every read that shows link state 10, and clears with the state's change."""
    watchdog, link_session = await session.locked_link(dut, LINK_KEY, link.COLD_START_CYCLES + 30000, seed=SEED)
    registers_map = link_session.registers_map
    counter = mode_change.CycleCounter(dut)
    apb = tb.Apb(dut, stamp=lambda: counter.now)
    status = registers_map["STATUS"]
    await mode_change.write_mode(apb, registers_map, mode_change.Mode(modulation="bpsk"))
    await link.mid_frame(dut, link_session.scoreboard.monitors[0])
    await link.commit(apb, registers_map)

    # Each read starts its setup phase at the falling edge on which the one before ends
    reads = []
    after = 0
    for _ in range(4096 // 3):
        access, value, error = await apb.transfer(status.offset, False, immediate=bool(reads))
        assert not error, "STATUS read answered PSLVERR"
        reads.append((access, status["LINK_STATE"].get(value), status["COMMIT_PENDING"].get(value)))
        if any(state == LINK_MODE for _, state, _ in reads) and reads[-1][1] != LINK_MODE:
            after += 1
            if after == 8:
                break
    link_session.driver.stop()

    drain = [access for access, state, _ in reads if state == LINK_MODE]
    failures = []
    if not drain:
        failures.append("status: no read showed the drain (link state 10)")
    else:
        dut._log.info("link state 10 read from cycle %d to %d", drain[0], drain[-1])
        for access, state, pending in reads:
            if access >= drain[0] and (state == LINK_MODE) != bool(pending):
                failures.append(f"status: read at cycle {access} ({access - drain[-1]:+d} from the last read in the "
                                f"drain): LINK_STATE {state}, COMMIT_PENDING {pending}")
        if reads[-1][2]:
            failures.append("status: COMMIT_PENDING still set after the drain")
    watchdog.stop()
    assert not failures, "\n".join(failures)


@cocotb.test()
async def slip_in_lock(dut):
    """A half-turn slip on the locked chain: SLIP raised, one interval erased, no rotated span."""
    await test_top_pilots.run_scenario(dut, scenarios.pi_slip)
