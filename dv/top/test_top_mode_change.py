"""Mode changes committed in mid-frame, back-to-back commits, and both resets in the lower-rate and BPSK modes.

The transmitter changes mode with the first frame that starts after the receiver's commit. Software on
both ends agrees on that frame, and the receiver commits while the frame before it is being received,
so the commit is pending at the frame unit's boundary of that frame. A rate or modulation change then
drains the frame before it and starts cold in the new mode.
"""

import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
from cocotb.simtime import get_sim_time  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge  # noqa: E402

import link  # noqa: E402
import link_events  # noqa: E402
import mode_change  # noqa: E402
import tb  # noqa: E402
from link_events import scenarios  # noqa: E402
from mode_change import Mode  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
LONG = os.environ.get("SCV_MODE_CHANGE_LONG", "0") == "1"
SNR_DB = 20.0
CPE_N = 8
FRAME_LEN = tb.frame.FRAME_LEN
# An interrupt cause passes the monitor's event register, lands in IRQ_STATUS a cycle later and on irq one
# cycle after that. COMMIT_DONE shows in the cycle after the boundary that applies the commit.
IRQ_AFTER_EVENT = 3
IRQ_AFTER_BOUNDARY = IRQ_AFTER_EVENT + 1
# STATUS and the active set are read from the cycle before the first access cycle, a cycle behind the supervisor
STATUS_LAG = 1
# The boundary comes 2 cycles after the frame unit sees frame symbol 0. Ahead of it lie ingest, the rate
# adapter, timing recovery, the equalizer, the derotator and the phase estimator (64 cycles by the budgets)
# plus the elastic buffer and the estimator's look-ahead of one block each. The units may beat their budgets,
# so the window is wide, and every boundary must lie at the same distance within a cycle of bubble jitter.
BOUNDARY_WINDOW = (32, 160)
BOUNDARY_JITTER = 1
MODE_DRAIN_CYCLES = {8: 177, 64: 77}
LINK_MODE = 10
# The boundary moves by a cycle from frame to frame with the elastic buffer's bubbles, so the sweep aims
# again until it has hit the cycle before the boundary, the boundary and the cycle after it
SWEEP_DISTANCES = (-1, 0, 1)
SWEEP_TRIALS = 10
RESET_CYCLES = 8
PRESET_CYCLES = 4
WINDOW_SAMPLES = 0x9400
FADE_DEPTH_DB = 30.0
FADE_BLOCKS = 64


def long_test(function):
    """Tests that run outside CI, in make test-top-mode-change-long."""
    return cocotb.test()(function) if LONG else function


class Link:
    """A locked link in a mode, with a timed APB master, the irq watch on COMMIT_DONE and the scoreboard."""

    async def start(self, dut, mode, watchdog_cycles, cpe_n=CPE_N, seed=SEED):
        self.dut = dut
        self.watchdog = await tb.start(dut, watchdog_cycles)
        self.counter = mode_change.CycleCounter(dut)
        self.apb = tb.Apb(dut, stamp=lambda: self.counter.now)
        self.registers_map = link.registers()
        self.irq = tb.EdgeWatch(dut, dut.irq, stamp=lambda: self.counter.now)
        await self.enable_commit_irq()
        await mode_change.write_mode(self.apb, self.registers_map, mode, cpe_n)
        await link.commit(self.apb, self.registers_map)
        config = link.static_channel(SNR_DB, seed)
        self.transmitter = mode_change.Transmitter(config, mode, config.seed + 1000)
        self.driver = tb.AdcDriver(dut, self.transmitter)
        self.scoreboard = mode_change.Scoreboard(dut, self.transmitter)
        self.driver.start()
        limit = link_events.bound(dut, scenarios.COLD_LOCK_CYCLES)
        await link.wait_frames(dut, self.scoreboard, 2, limit + 16384)
        self.cold_cycles = link.acquisition_cycles(self.scoreboard)
        dut._log.info("%s: first frame_start %d cycles after the rst_n release", mode.describe(), self.cold_cycles)
        await self.clear("COMMIT_DONE", "LOCK_LOST", "FADE", "COLD_START")
        return self

    async def enable_commit_irq(self):
        bits = 1 << self.registers_map.cause("COMMIT_DONE")
        assert not await self.apb.write(self.registers_map["IRQ_ENABLE"].offset, bits)

    async def clear(self, *causes):
        await link.clear_causes(self.apb, self.registers_map, *causes)

    async def causes(self, *names):
        return await link.causes_seen(self.apb, self.registers_map, *names)

    def par(self):
        return self.driver.par

    def frame_cycle(self, index):
        """ADC cycle, counted from the first driven block, that carries symbol 0 of transmit frame index."""
        return self.transmitter.sample_of_symbol(index * FRAME_LEN) // self.par()

    def next_frame(self):
        """The first transmit frame the channel has not made, plus one, so there is time to commit before it."""
        return self.transmitter.frames_made() + 1

    async def reach(self, index, position=FRAME_LEN // 2):
        """Wait until the ADC has been driven up to symbol position of transmit frame index."""
        cycle = self.transmitter.sample_of_symbol(index * FRAME_LEN + position) // self.par() + self.driver_offset()
        while self.counter.now <= cycle:
            await FallingEdge(self.dut.clk)

    def driver_offset(self):
        """Cycle of ADC block 0."""
        return self.counter.cycle_at(self.driver.first_time)

    def boundary_offset(self, boundary, index):
        """Cycles from the ADC block with symbol 0 of frame index to the boundary that applied a commit."""
        return boundary - (self.driver_offset() + self.frame_cycle(index))

    async def commit(self):
        control = self.registers_map["CONTROL"]
        access, _, error = await self.apb.timed(control.offset, True, 1 << control["COMMIT"].low)
        assert not error, "commit answered PSLVERR"
        return access + 1

    async def watch(self, until_rises, extra=16, limit=4 * 4096):
        """Read STATUS and ACTIVE_MODE back to back until irq has risen until_rises times, then extra cycles.

        Returns (access cycle, register name, value) of every read.
        """
        reads = []
        names = ("STATUS", "ACTIVE_MODE")
        stop = None
        for step in range(limit):
            name = names[step % 2]
            access, value, error = await self.apb.timed(self.registers_map[name].offset)
            assert not error and value is not None, f"read of {name} failed"
            reads.append((access, name, value))
            if stop is None and len(self.irq.rises) >= until_rises:
                stop = self.counter.now + extra
            if stop is not None and self.counter.now >= stop:
                return reads
        raise AssertionError(f"irq rose {len(self.irq.rises)} times within {limit} reads, {until_rises} expected")

    def check_reads(self, reads, boundary, old, new, field="CPE_N"):
        """ACTIVE_MODE shows the new value and COMMIT_PENDING is clear in a read whose first access cycle comes
        after the boundary cycle and the status lag, as LINK_STATE does."""
        failures = []
        status, active = self.registers_map["STATUS"], self.registers_map["ACTIVE_MODE"]
        for access, name, value in reads:
            after = access > boundary + STATUS_LAG
            if name == "ACTIVE_MODE":
                seen = active[field].get(value)
                expected = new if after else old
                if seen != expected:
                    failures.append(f"ACTIVE_MODE.{field} {seen} read in cycle {access - boundary:+d} of the boundary, "
                                    f"{expected} expected")
            else:
                pending = status["COMMIT_PENDING"].get(value)
                if pending == after:
                    failures.append(f"COMMIT_PENDING {pending} read in cycle {access - boundary:+d} of the boundary")
        return failures[:4]

    def stop(self):
        self.driver.stop()
        self.irq.stop()
        self.scoreboard.report(self.dut._log)
        for monitor in self.scoreboard.monitors:
            decoded = dict(monitor.fec.decoded_as)
            for seen in monitor.fec.score.frames_seen:
                if seen.erased or seen.bit_errors:
                    self.dut._log.info("pol %d frame %d (sent as %s, decoded as %s): %d erased, %d bit errors in "
                                       "intervals %s", monitor.polarization, seen.index,
                                       self.transmitter.source.modes[seen.index].describe(), decoded.get(seen.index),
                                       seen.erased, seen.bit_errors, seen.wrong_intervals[:12])
        self.watchdog.stop()


def _boundary_checks(run, boundaries, label):
    """Every boundary within the window after its frame's symbol 0, all at one distance within the jitter."""
    failures = []
    offsets = [run.boundary_offset(cycle, index) for cycle, index in boundaries]
    run.dut._log.info("%s: boundaries %s cycles after the ADC block with frame symbol 0", label, offsets)
    for offset in offsets:
        if not BOUNDARY_WINDOW[0] <= offset <= BOUNDARY_WINDOW[1]:
            failures.append(f"{label}: commit applied {offset} cycles after the ADC block with frame symbol 0, "
                            f"window {BOUNDARY_WINDOW}")
    if offsets and max(offsets) - min(offsets) > BOUNDARY_JITTER:
        failures.append(f"{label}: boundaries at {offsets} cycles after their frames' first ADC blocks")
    return failures


async def _lock_held(run, failures):
    causes = await run.causes("LOCK_LOST", "FADE", "COLD_START")
    failures += [f"{name} raised" for name, seen in causes.items() if seen]
    state = await link.read_field(run.apb, run.registers_map, "STATUS", "LINK_STATE")
    if state != link.LOCKED:
        failures.append(f"link state {state} at the end, locked expected")


async def _window_change(run, failures, boundaries):
    """N from 8 to 4 committed in mid-frame: applied at the next boundary, lock held, no frame cut."""
    index = run.next_frame()
    await mode_change.write_mode(run.apb, run.registers_map, Mode(), cpe_n=4)
    await run.reach(index - 1)
    await run.commit()
    rises = len(run.irq.rises)
    reads = await run.watch(rises + 1)
    boundary = run.irq.rises[rises] - IRQ_AFTER_BOUNDARY
    boundaries.append((boundary, index))
    failures += run.check_reads(reads, boundary, CPE_N, 4)
    await link.wait_transmit_frame(run.dut, run.scoreboard, index + 1, 8 * 4096)
    if len(run.irq.rises) != rises + 1:
        failures.append(f"irq rose {len(run.irq.rises) - rises} times for one commit")
    missing = mode_change.frames_delivered(run.scoreboard, index - 2, index + 1)
    if missing:
        failures.append(f"frames not delivered around the N change (polarization, frame): {missing}")
    await run.clear("COMMIT_DONE")


@cocotb.test()
async def diff_decode_change_mid_frame(dut):
    """Differential decoding switched on and off in mid-frame: the frame in progress finishes in the old mode,
    the next frame is decoded in the new one, with the transmitter switching its precoding at that frame."""
    run = await Link().start(dut, Mode(), link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + 40000)
    failures = []
    boundaries = []
    for diff in (True, False):
        index = run.next_frame()
        run.transmitter.switch_at(index, Mode(diff=diff))
        await mode_change.write_mode(run.apb, run.registers_map, Mode(diff=diff), cpe_n=CPE_N)
        await run.reach(index - 1)
        rises = len(run.irq.rises)
        await run.commit()
        reads = await run.watch(rises + 1)
        boundary = run.irq.rises[rises] - IRQ_AFTER_BOUNDARY
        boundaries.append((boundary, index))
        failures += run.check_reads(reads, boundary, int(not diff), int(diff), field="DIFF_DECODE")
        await link.wait_transmit_frame(dut, run.scoreboard, index + 1, 8 * 4096)
        await run.clear("COMMIT_DONE")
        for monitor in run.scoreboard.monitors:
            modes = dict(monitor.fec.decoded_as)
            for frame_index, expected in ((index - 1, not diff), (index, diff), (index + 1, diff)):
                seen = modes.get(frame_index)
                if seen is None or seen.diff != expected:
                    failures.append(f"pol {monitor.polarization}: frame {frame_index} decoded as {seen}, "
                                    f"differential {expected} expected")

    failures += _boundary_checks(run, boundaries, "differential decoding")
    await _lock_held(run, failures)
    failures += mode_change.stream_failures(run.scoreboard)
    first = boundaries[0][1] - 1
    missing = mode_change.frames_delivered(run.scoreboard, first, boundaries[-1][1] + 1)
    if missing:
        failures.append(f"frames not delivered around the changes (polarization, frame): {missing}")
    run.stop()
    assert not failures, "; ".join(failures[:8])


@cocotb.test()
async def back_to_back_commits(dut):
    """On one locked link: N changed in mid-frame, a second commit while one is pending, commits swept across
    a frame boundary cycle by cycle, preset_n with a commit pending, and a commit during a fade."""
    run = await Link().start(dut, Mode(), link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + 100000)
    failures = []
    boundaries = []
    active = run.registers_map["ACTIVE_MODE"]
    await _window_change(run, failures, boundaries)

    # second commit replaces the pending one
    index = run.next_frame()
    await mode_change.write_mode(run.apb, run.registers_map, Mode(), cpe_n=5)
    await run.reach(index - 1, FRAME_LEN // 4)
    rises = len(run.irq.rises)
    await run.commit()
    await mode_change.write_mode(run.apb, run.registers_map, Mode(), cpe_n=6)
    await run.commit()
    reads = await run.watch(rises + 1)
    boundary = run.irq.rises[rises] - IRQ_AFTER_BOUNDARY
    boundaries.append((boundary, index))
    failures += run.check_reads(reads, boundary, 4, 6)
    await ClockCycles(dut.clk, 512)
    if len(run.irq.rises) != rises + 1:
        failures.append(f"irq rose {len(run.irq.rises) - rises} times for a replaced and a replacing commit")
    await run.clear("COMMIT_DONE")

    # A pending commit (N = 7) applies at the boundary. A second one (N = 3) whose pulse comes before the
    # boundary cycle replaces it there; at or after it, it waits for the next boundary.
    hits = set()
    distance_from_adc = run.boundary_offset(boundary, index)
    for _ in range(SWEEP_TRIALS):
        missing = [distance for distance in SWEEP_DISTANCES if distance not in hits]
        if not missing:
            break
        index = run.next_frame()
        predicted = run.driver_offset() + run.frame_cycle(index) + distance_from_adc
        await mode_change.write_mode(run.apb, run.registers_map, Mode(), cpe_n=7)
        await run.reach(index - 1)
        rises = len(run.irq.rises)
        await run.commit()
        await mode_change.write_mode(run.apb, run.registers_map, Mode(), cpe_n=3)
        pulse = await mode_change.commit_at(dut, run.apb, run.registers_map, predicted + missing[0], run.counter)
        while len(run.irq.rises) == rises:
            await FallingEdge(dut.clk)
        boundary = run.irq.rises[rises] - IRQ_AFTER_BOUNDARY
        boundaries.append((boundary, index))
        distance_from_adc = run.boundary_offset(boundary, index)
        applied = active["CPE_N"].get(await link.read(run.apb, run.registers_map, "ACTIVE_MODE"))
        await run.clear("COMMIT_DONE")
        await ClockCycles(dut.clk, run.frame_cycle(index + 1) - run.frame_cycle(index) + 32)
        later = active["CPE_N"].get(await link.read(run.apb, run.registers_map, "ACTIVE_MODE"))
        second = len(run.irq.rises) - rises - 1
        await run.clear("COMMIT_DONE")
        distance = pulse - boundary
        hits.add(distance)
        expected = (3, 3, 0) if distance < 0 else (7, 3, 1)
        dut._log.info("second commit %+d cycles from the boundary: N %d at it, %d a frame later, %d more rises",
                      distance, applied, later, second)
        if (applied, later, second) != expected:
            failures.append(f"second commit {distance:+d} cycles from the boundary: N {applied} at it and {later} a "
                            f"frame later with {second} more COMMIT_DONE, {expected} expected")
    missed = [distance for distance in SWEEP_DISTANCES if distance not in hits]
    if missed:
        failures.append(f"no second commit landed {missed} cycles from a boundary in {SWEEP_TRIALS} frames")

    # preset_n while a commit is pending: the commit applies as written
    index = run.next_frame()
    await mode_change.write_mode(run.apb, run.registers_map, Mode(), cpe_n=2)
    await run.reach(index - 1)
    rises = len(run.irq.rises)
    await run.commit()
    await FallingEdge(dut.clk)
    dut.preset_n.value = 0
    await ClockCycles(dut.clk, PRESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 1
    value, error = await run.apb.read(run.registers_map["CFG_MODE"].offset, immediate=True)
    if error or value != run.registers_map["CFG_MODE"].reset:
        failures.append(f"CFG_MODE 0x{value:08x} (PSLVERR {error}) in the first cycle after preset_n")
    await run.enable_commit_irq()
    reads = await run.watch(rises + 1)
    boundary = run.irq.rises[rises] - IRQ_AFTER_BOUNDARY
    boundaries.append((boundary, index))
    failures += run.check_reads(reads, boundary, 3, 2)
    failures += _boundary_checks(run, boundaries, "back-to-back commits")

    await link.wait_transmit_frame(dut, run.scoreboard, index + 1, 8 * 4096)
    await _lock_held(run, failures)
    if not link.frames_consecutive(run.scoreboard):
        failures.append("a frame was skipped in lock")

    await _commit_during_fade(run, failures)
    failures += mode_change.stream_failures(run.scoreboard)
    run.stop()
    assert not failures, "; ".join(failures[:8])


async def _commit_during_fade(run, failures):
    """Differential decoding committed while fade_detect is high: COMMIT_DONE once, and every frame after the
    return decoded in the mode it was sent in, within the fade budget."""
    dut = run.dut
    index = run.next_frame()
    fade_start = (index - 1) * FRAME_LEN + FRAME_LEN // 4
    hold = FADE_BLOCKS * run.par() // 2
    fade = tb.channel.Fade(fade_start, hold, FADE_DEPTH_DB, edge=2)
    for segment in run.transmitter.segments:
        segment["channel"].config.fades.append(fade)
    run.transmitter.switch_at(index, Mode(diff=True))
    await mode_change.write_mode(run.apb, run.registers_map, Mode(diff=True), cpe_n=CPE_N)
    await run.clear("FADE", "SIGNAL_BACK", "LOCK_LOST", "COMMIT_DONE")

    while not int(dut.fade_detect.value):
        await FallingEdge(dut.clk)
        if run.counter.now > run.driver_offset() + run.frame_cycle(index):
            failures.append("fade_detect did not rise in the fade")
            break
    rises = len(run.irq.rises)
    await run.commit()
    back = run.transmitter.sample_of_symbol(fade.back) // run.par() + run.driver_offset()
    back_time = run.counter.time_of(back)
    limit = link_events.bound(dut, scenarios.FADE_RETURN_CYCLES)
    for _ in range(limit // 16 + 64):
        if mode_change.first_valid_frame(run.scoreboard, index) is not None:
            break
        await ClockCycles(dut.clk, 16)
    resumed = mode_change.first_valid_frame(run.scoreboard, index)
    if resumed is None:
        failures.append(f"no valid frame from frame {index} on within {limit} cycles of the return")
    else:
        cycles = round((resumed - back_time) / tb.CLOCK_PERIOD_PS)
        dut._log.info("valid frames %d cycles after the return (bound %d)", cycles, limit)
        if cycles > limit:
            failures.append(f"valid frames {cycles} cycles after the return, bound {limit}")
    frames = [m.fec.score.frames for m in run.scoreboard.monitors]
    await link.wait_frames(dut, run.scoreboard, max(frames) + 1, 8 * 4096)

    if len(run.irq.rises) != rises + 1:
        failures.append(f"irq rose {len(run.irq.rises) - rises} times for one commit during a fade")
    if not (await run.causes("FADE"))["FADE"]:
        failures.append("FADE not raised")
    if not await link.read_field(run.apb, run.registers_map, "ACTIVE_MODE", "DIFF_DECODE"):
        failures.append("differential decoding not active after the fade")


async def _watch_change(run):
    """Reads of STATUS and ACTIVE_MODE through a mode change, and the cycles in which COMMIT_DONE and
    COLD_START showed. Both causes are enabled. After every rise of irq, IRQ_STATUS tells which came,
    and those are cleared so that the next one raises irq again."""
    registers_map = run.registers_map
    dated = {"COMMIT_DONE": None, "COLD_START": None}
    bits = {name: 1 << registers_map.cause(name) for name in dated}
    status_offset = registers_map["IRQ_STATUS"].offset
    reads = []
    handled = len(run.irq.rises)
    names = ("STATUS", "ACTIVE_MODE")
    for step in range(4 * 4096):
        if len(run.irq.rises) > handled:
            rise = run.irq.rises[handled]
            handled += 1
            _, value, _ = await run.apb.timed(status_offset)
            seen = [name for name in dated if value & bits[name] and dated[name] is None]
            for name in seen:
                dated[name] = rise - IRQ_AFTER_EVENT
            assert not await run.apb.write(status_offset, sum(bits[name] for name in seen))
            continue
        if all(dated.values()) and run.counter.now > dated["COLD_START"] + 16:
            return reads, dated["COMMIT_DONE"], dated["COLD_START"]
        name = names[step % 2]
        access, value, error = await run.apb.timed(registers_map[name].offset)
        assert not error and value is not None, f"read of {name} failed"
        reads.append((access, name, value))
    raise AssertionError(f"COMMIT_DONE and COLD_START not both seen after the mode change: {dated}")


async def _change_and_relock(dut, new, label):
    """A mode change that needs a cold start: committed in mid-frame, LINK_MODE for the drain, relock in time."""
    run = await Link().start(dut, Mode(), 3 * link_events.bound(dut, scenarios.COLD_LOCK_CYCLES))
    failures = []
    drain = MODE_DRAIN_CYCLES[tb.out_lanes(dut)]
    index = run.next_frame()
    run.transmitter.switch_at(index, new)
    dut._log.info("transmitter in %s from frame %d", new.describe(), index)
    await mode_change.write_mode(run.apb, run.registers_map, new, cpe_n=CPE_N)
    causes = sum(1 << run.registers_map.cause(name) for name in ("COMMIT_DONE", "COLD_START"))
    assert not await run.apb.write(run.registers_map["IRQ_ENABLE"].offset, causes)
    await run.reach(index - 1)
    await run.commit()
    reads, done, cold = await _watch_change(run)

    # The boundary starts LINK_MODE in the next cycle, and the cold start comes in the cycle after the
    # drain. The set is applied at the boundary, or with the cold start where the supervisor keeps the old
    # mode through the drain, and ACTIVE_MODE changes with COMMIT_DONE in either case.
    boundary = cold - 1 - drain
    boundary_time = run.counter.time_of(boundary)
    dut._log.info("%s: COMMIT_DONE %d and COLD_START %d cycles after the boundary", label, done - boundary,
                  cold - boundary)
    if done not in (boundary + 1, cold):
        failures.append(f"COMMIT_DONE {done - boundary} cycles after the boundary, 1 or {cold - boundary} expected")
    field = "RATE" if new.rate != "full" else "MODULATION"
    code = mode_change.RATE_CODES[new.rate] if field == "RATE" else mode_change.MODULATION_CODES[new.modulation]
    failures += run.check_reads(reads, done - 1, 0, code, field=field)
    failures += _boundary_checks(run, [(boundary, index)], label)

    # LINK_MODE from the cycle after the boundary for the drain, then the cold start
    state = run.registers_map["STATUS"]["LINK_STATE"]
    for access, name, value in reads:
        if name != "STATUS" or access <= boundary + STATUS_LAG:
            continue
        in_mode = state.get(value) == LINK_MODE
        if in_mode != (access <= boundary + STATUS_LAG + drain):
            failures.append(f"link state {state.get(value)} read {access - boundary} cycles after the boundary, "
                            f"the drain lasts {drain}")
            break

    limit = link_events.bound(dut, scenarios.COLD_LOCK_CYCLES)
    for _ in range(limit // 64 + 64):
        if mode_change.first_valid_frame(run.scoreboard, index) is not None:
            break
        await ClockCycles(dut.clk, 64)
    resumed = mode_change.first_valid_frame(run.scoreboard, index)
    if resumed is None:
        failures.append(f"no valid frame in {new.describe()} within {limit} cycles of the change")
    else:
        cycles = round((resumed - boundary_time) / tb.CLOCK_PERIOD_PS)
        dut._log.info("%s: valid frames %d cycles after the boundary (bound %d)", label, cycles, limit)
        if cycles > limit:
            failures.append(f"valid frames in {new.describe()} {cycles} cycles after the change, bound {limit}")
        frames = [m.fec.score.frames for m in run.scoreboard.monitors]
        await link.wait_frames(dut, run.scoreboard, max(frames) + 1, 4 * 8 * 4096)
    missing = mode_change.frames_delivered(run.scoreboard, index - 2, index - 1)
    if missing:
        failures.append(f"frames before the change not delivered (polarization, frame): {missing}")
    failures += mode_change.stream_failures(run.scoreboard)
    run.stop()
    assert not failures, "; ".join(failures[:8])


@cocotb.test()
async def rate_change_mid_frame(dut):
    """30.72 to 15.36 GBd committed in mid-frame, with the transmitter changing rate at the next frame."""
    await _change_and_relock(dut, Mode(rate="half"), "rate change")


@cocotb.test()
async def modulation_change_mid_frame(dut):
    """QPSK to BPSK committed in mid-frame, with the transmitter changing modulation at the next frame."""
    await _change_and_relock(dut, Mode(modulation="bpsk"), "modulation change")


async def _resets_in_mode(dut, mode):
    """rst_n alone and preset_n alone in mid-traffic in a non-default mode, each followed by an APB access in
    the first cycle after it, with the ADC driving a block in every cycle throughout."""
    limit = link_events.bound(dut, scenarios.COLD_LOCK_CYCLES)
    run = await Link().start(dut, mode, 3 * limit + 60000)
    failures = []
    registers_map = run.registers_map
    committed = await link.read(run.apb, registers_map, "ACTIVE_MODE")
    if mode_change.mode_of_register(registers_map, committed) != Mode(modulation=mode.modulation, diff=mode.diff,
                                                                      rate=mode.rate):
        failures.append(f"ACTIVE_MODE 0x{committed:08x} in lock, {mode.describe()} committed")

    # datapath reset alone in mid-frame
    await link.mid_frame(dut, run.scoreboard.monitors[0])
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        if int(dut.out_x_valid.value) or int(dut.out_y_valid.value) or int(dut.fade_detect.value):
            failures.append("an output high while rst_n is low")
            break
    dut.rst_n.value = 1
    value, error = await run.apb.read(WINDOW_SAMPLES, immediate=True)
    if not error or value:
        failures.append(f"window read in the first cycle after rst_n: 0x{value:08x}, PSLVERR {error}")
    after = await link.read(run.apb, registers_map, "ACTIVE_MODE")
    if after != committed:
        failures.append(f"ACTIVE_MODE 0x{after:08x} after rst_n, 0x{committed:08x} committed")
    released = get_sim_time("ps")
    for monitor in run.scoreboard.monitors:
        monitor.fec.current = None
        monitor.fec.next_index = None
    frames = [m.fec.score.frames for m in run.scoreboard.monitors]
    starts = [len(m.frame_start_times) for m in run.scoreboard.monitors]
    try:
        await link.wait_frames(dut, run.scoreboard, max(frames) + 2, limit + 16384)
        relock = round((min(m.frame_start_times[count] for m, count in zip(run.scoreboard.monitors, starts))
                        - released) / tb.CLOCK_PERIOD_PS)
        dut._log.info("%s: relock %d cycles after the rst_n release (bound %d)", mode.describe(), relock, limit)
    except AssertionError as error:
        failures.append(f"no relock in {mode.describe()} after rst_n: {error}")

    # register reset alone in mid-frame: the mode runs on, the committed set returns to the defaults
    await run.clear("LOCK_LOST", "FADE", "COLD_START")
    await link.mid_frame(dut, run.scoreboard.monitors[0])
    frames = [m.fec.score.frames for m in run.scoreboard.monitors]
    await FallingEdge(dut.clk)
    dut.preset_n.value = 0
    await ClockCycles(dut.clk, PRESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 1
    value, error = await run.apb.read(registers_map["CFG_MODE"].offset, immediate=True)
    if error or value != registers_map["CFG_MODE"].reset:
        failures.append(f"CFG_MODE 0x{value:08x} (PSLVERR {error}) in the first cycle after preset_n")
    after = await link.read(run.apb, registers_map, "ACTIVE_MODE")
    if after != committed:
        failures.append(f"ACTIVE_MODE 0x{after:08x} after preset_n, 0x{committed:08x} before")
    await link.wait_frames(dut, run.scoreboard, max(frames) + 2, 8 * 4 * 4096)
    await _lock_held(run, failures)
    for monitor, count in zip(run.scoreboard.monitors, frames):
        indices = monitor.fec.score.frame_index[max(count - 1, 0):]
        if any(later != earlier + 1 for earlier, later in zip(indices, indices[1:])):
            failures.append(f"pol {monitor.polarization}: frames {indices} across preset_n")

    # the next rst_n loads the defaults that preset_n left in the committed set
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    after = await link.read(run.apb, registers_map, "ACTIVE_MODE")
    if after != registers_map["ACTIVE_MODE"].reset:
        failures.append(f"ACTIVE_MODE 0x{after:08x} after rst_n that followed preset_n, defaults expected")
    failures += mode_change.stream_failures(run.scoreboard)
    run.stop()
    assert not failures, "; ".join(failures[:8])


@long_test
async def resets_quarter_rate_bpsk(dut):
    """Both resets alone at 7.68 GBd DP-BPSK."""
    await _resets_in_mode(dut, Mode(rate="quarter", modulation="bpsk"))


@long_test
async def resets_half_rate_differential(dut):
    """Both resets alone at 15.36 GBd QPSK with differential decoding."""
    await _resets_in_mode(dut, Mode(rate="half", diff=True))
