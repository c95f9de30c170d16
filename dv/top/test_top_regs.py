"""Resets, registers, monitor readouts and the C header at the top level, checked against the channel and the spec."""

import os
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge  # noqa: E402

import link  # noqa: E402
import tb  # noqa: E402

tb.sys.path.insert(0, str(tb.ROOT / "dv" / "model"))
import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
HEADER = tb.ROOT / "sw" / "include" / "scv_regs.h"
WINDOW_SAMPLES = 0x9400
CONSTELLATION = 0x8000
CORRELATION = 0x9000
CLIP_LOG = 0xC000
FADE_LOG = 0xC100
SWEEP_CYCLES = 1024
COMMITTED_N = 6
SHADOW_ONLY_LOOP = 0x40598640
ENABLED_CAUSES = ("LOCK", "SLIP", "COMMIT_DONE")
LANE_NAMES = ("XI", "XQ", "YI", "YQ")
READOUT_SNR_DB = 10.0
# readouts against the channel: SNR per component within this band of Es/N0, offset within this many hertz
SNR_BELOW_DB, SNR_ABOVE_DB = 1.0, 0.5
OFFSET_TOLERANCE_HZ = 5e6
FREQUENCY_READS = 64
FREQUENCY_READ_GAP = 40
PILOT_WINDOW = 4096
# about -14 dB of the other polarization left after the snapshot's inverse of the channel
JONES_CROSSTALK = 0.2
HISTOGRAM_SNR_TOLERANCE_DB = 1.5
SLIP_RATE_SNR_DB = 22.0
SLIP_RATE_LIMIT = 2
SLIPS_PER_FRAME = (1, 2, 0, 3, 1)
FADE_SNR_DB = 20.0
FADE_BLOCKS = 64
FADE_SETTLE_CYCLES = 2048
# the entry's edges both lag the ADC block by the same pipeline, so its length matches the rule to a few cycles
FADE_LENGTH_TOLERANCE = 4
FADE_START_LATENCY = 64


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def halves(value):
    return value & 0xFFFF, value >> 16


async def _drop(dut, signal, cycles, check=None):
    """Hold one reset low for cycles, calling check() at every falling edge, then release it at a falling edge."""
    await FallingEdge(dut.clk)
    signal.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        if check is not None:
            check()
    signal.value = 1


async def _snapshot(apb, registers_map, names):
    return {name: await link.read(apb, registers_map, name) for name in names}


def _writable_names(registers_map):
    return [r.name for r in registers_map.by_offset() if r.access == "RW"]


async def _configure(dut, apb, registers_map):
    """A committed N, an enabled mask, a shadow-only loop value and the Y histogram."""
    bits = sum(1 << registers_map.cause(name) for name in ENABLED_CAUSES)
    assert not await apb.write(registers_map["IRQ_ENABLE"].offset, bits)
    assert not await apb.write(registers_map["CFG_LOOP"].offset, SHADOW_ONLY_LOOP)
    assert not await apb.write(registers_map["HIST_CONTROL"].offset, 1)


@cocotb.test()
async def datapath_reset_alone(dut):
    """rst_n alone in mid-traffic: no output, datapath readouts cleared, register block untouched, committed set
    loaded, a window read in the first cycle after refused, a commit in the first cycle after applied at once."""
    watchdog = await tb.start(dut, 3 * link.COLD_START_CYCLES + 40000)
    registers_map, apb, driver, scoreboard, _, _ = await link.locked_link(dut, seed=SEED, cpe_n=COMMITTED_N)
    await _configure(dut, apb, registers_map)
    kept = _writable_names(registers_map)
    before = await _snapshot(apb, registers_map, kept)
    await link.mid_frame(dut, scoreboard.monitors[0])
    failures = []

    def quiet():
        for name in ("out_x_valid", "out_y_valid", "fade_detect"):
            if int(getattr(dut, name).value) != 0:
                failures.append(f"{name} high while rst_n is low")

    # registers answer during the reset and show the datapath's reset values
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        quiet()
    during = await _snapshot(apb, registers_map, ["ACTIVE_MODE", "FRAME_COUNTS", "PILOT_COUNTS", "JONES_STATUS",
                                                   "STATUS"])
    if during["ACTIVE_MODE"] != registers_map["ACTIVE_MODE"].reset:
        failures.append(f"ACTIVE_MODE 0x{during['ACTIVE_MODE']:08x} during rst_n")
    for name in ("FRAME_COUNTS", "PILOT_COUNTS", "JONES_STATUS"):
        if during[name]:
            failures.append(f"{name} 0x{during[name]:08x} during rst_n")
    if registers_map["STATUS"]["DATAPATH_READY"].get(during["STATUS"]):
        failures.append("DATAPATH_READY set during rst_n")
    commit_error = await apb.write(registers_map["CONTROL"].offset, 1)
    if not commit_error:
        failures.append("commit during rst_n completed without PSLVERR")
    quiet()
    dut.rst_n.value = 1

    # window read in the first cycle after the release
    value, error = await apb.read(WINDOW_SAMPLES, immediate=True)
    if not error or value:
        failures.append(f"window read in the first cycle after rst_n: 0x{value:08x}, PSLVERR {error}")
    after = await _snapshot(apb, registers_map, kept)
    for name in kept:
        if after[name] != before[name]:
            failures.append(f"{name} 0x{after[name]:08x} after rst_n, 0x{before[name]:08x} before")
    active_n = await link.read_field(apb, registers_map, "ACTIVE_MODE", "CPE_N")
    active_loop = await link.read(apb, registers_map, "ACTIVE_LOOP")
    if active_n != COMMITTED_N or active_loop != registers_map["ACTIVE_LOOP"].reset:
        failures.append(f"active set after rst_n: N {active_n}, loop 0x{active_loop:08x}; committed N {COMMITTED_N} "
                        f"and the reset loop value")

    # the sweep ends in cycle 1,025 after the release
    await ClockCycles(dut.clk, SWEEP_CYCLES + 16)
    if not await link.read_field(apb, registers_map, "STATUS", "DATAPATH_READY"):
        failures.append("DATAPATH_READY still low after the sweep")
    value, error = await apb.read(WINDOW_SAMPLES)
    if error:
        failures.append("window read refused after the sweep")

    # a second reset, and a commit in the first cycle after it applies at once
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 7)
    await link.clear_causes(apb, registers_map, "COMMIT_DONE")
    await _drop(dut, dut.rst_n, 6, quiet)
    error = await apb.write(registers_map["CONTROL"].offset, 1, immediate=True)
    await ClockCycles(dut.clk, 4)
    applied = await link.read_field(apb, registers_map, "ACTIVE_MODE", "CPE_N")
    pending = await link.read_field(apb, registers_map, "STATUS", "COMMIT_PENDING")
    done = (await link.causes_seen(apb, registers_map, "COMMIT_DONE"))["COMMIT_DONE"]
    if error or applied != 7 or pending or not done:
        failures.append(f"commit in the first cycle after rst_n: PSLVERR {error}, active N {applied}, pending "
                        f"{pending}, COMMIT_DONE {done}")

    # relock with new frames only
    for monitor in scoreboard.monitors:
        monitor.fec.current = None
        monitor.fec.next_index = None
    frames = [m.fec.score.frames for m in scoreboard.monitors]
    await link.wait_frames(dut, scoreboard, max(frames) + 2, link.COLD_START_CYCLES + 8192)
    counts = await link.read(apb, registers_map, "FRAME_COUNTS")
    if not 1 <= counts >> 16 <= 6:
        failures.append(f"frame count {counts >> 16} two frames after the relock")
    driver.stop()
    scoreboard.report(dut._log)
    failures += [v for m in scoreboard.monitors for v in m.fec.score.violations][:4]
    assert not failures, "; ".join(failures[:8])
    watchdog.stop()


async def _wait_applied(apb, registers_map):
    """A commit in lock waits for the next frame boundary."""
    for _ in range(4 * 4096):
        if not await link.read_field(apb, registers_map, "STATUS", "COMMIT_PENDING"):
            return
    raise AssertionError("commit still pending after a frame")


@cocotb.test()
async def register_reset_alone(dut):
    """preset_n alone in mid-traffic, once during an access: registers to reset, datapath and output untouched, a
    window read in the first cycle after served, and a commit in the first cycle after commits the reset shadow."""
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 40000)
    registers_map, apb, driver, scoreboard, _, _ = await link.locked_link(dut, seed=SEED, cpe_n=COMMITTED_N)
    await _configure(dut, apb, registers_map)
    await link.write_field(apb, registers_map, "CFG_MODE", "CPE_N", 5)
    assert not await apb.write(registers_map["IRQ_STATUS"].offset, 0xFFFFFFFF)
    await link.commit(apb, registers_map)
    await _wait_applied(apb, registers_map)
    monitor = scoreboard.monitors[0]
    await link.mid_frame(dut, monitor)
    frames_before = [m.fec.score.frames for m in scoreboard.monitors]
    time_before = await link.read(apb, registers_map, "TIME")
    failures = []

    def quiet():
        for name in ("pready", "irq"):
            if int(getattr(dut, name).value) != 0:
                failures.append(f"{name} high while preset_n is low")
        if int(dut.prdata.value) != 0:
            failures.append("prdata nonzero while preset_n is low")

    # an access in progress when preset_n falls ends without pready
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.pwrite.value = 0
    dut.paddr.value = registers_map["ID"].offset
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    dut.preset_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        quiet()
    dut.psel.value = 0
    dut.penable.value = 0
    dut.preset_n.value = 1

    # window read in the first cycle after the release is served from the untouched datapath
    value, error = await apb.read(WINDOW_SAMPLES, immediate=True)
    if error or value == 0:
        failures.append(f"window read in the first cycle after preset_n: 0x{value:08x}, PSLVERR {error}")
    for register in registers_map.by_offset():
        if register.access in ("RW",) or register.name in ("IRQ_STATUS",):
            seen = await link.read(apb, registers_map, register.name)
            if seen != register.reset:
                failures.append(f"{register.name} 0x{seen:08x} after preset_n, reset 0x{register.reset:08x}")
    active_n = await link.read_field(apb, registers_map, "ACTIVE_MODE", "CPE_N")
    if active_n != 5:
        failures.append(f"active N {active_n} after preset_n, 5 committed before it")
    time_after = await link.read(apb, registers_map, "TIME")
    if time_after <= time_before:
        failures.append(f"TIME went from {time_before} to {time_after} over preset_n")

    # a commit in the first cycle after a second preset_n commits the reset shadow at the next boundary
    await _drop(dut, dut.preset_n, 3, quiet)
    error = await apb.write(registers_map["CONTROL"].offset, 1, immediate=True)
    if error:
        failures.append("commit in the first cycle after preset_n answered PSLVERR")
    await _wait_applied(apb, registers_map)
    reset_n = registers_map["CFG_MODE"]["CPE_N"].get(registers_map["CFG_MODE"].reset)
    active_n = await link.read_field(apb, registers_map, "ACTIVE_MODE", "CPE_N")
    if active_n != reset_n:
        failures.append(f"active N {active_n} after committing the reset shadow, {reset_n} expected")

    await link.wait_frames(dut, scoreboard, max(frames_before) + 3, 8 * 4096)
    driver.stop()
    link.check_stream(scoreboard, dut._log)
    if not link.frames_consecutive(scoreboard):
        failures.append("preset_n cut or repeated an output frame")
    assert not failures, "; ".join(failures[:8])
    watchdog.stop()


def _expected_runs(codes, par, cycles):
    """Runs of ADC cycles with a saturated code, and saturated codes per lane, over the first cycles blocks."""
    blocks = codes[:, :cycles * par].reshape(4, cycles, par)
    saturated = (blocks == 127) | (blocks == -128)
    per_lane = saturated.sum(axis=(1, 2))
    active = saturated.any(axis=(0, 2))
    runs = []
    start = None
    for cycle, flag in enumerate(active):
        if flag and start is None:
            start = cycle
        elif not flag and start is not None:
            runs.append((start, cycle - start))
            start = None
    if start is not None:
        runs.append((start, len(active) - start))
    return runs, per_lane


def _histogram_snr(correlation):
    """SNR per component from the correlation histogram: r = |x| + |y| has mean 2m and variance 2 sigma^2."""
    centers = 4 * np.arange(len(correlation)) + 1.5
    total = correlation.sum()
    mean = float(np.dot(centers, correlation) / total)
    variance = float(np.dot((centers - mean) ** 2, correlation) / total) - 4 * 4 / 12
    return 10 * np.log10(mean ** 2 / (2 * variance))


async def snr_and_jones_failures(dut, apb, registers_map, config):
    """SNR readout against the channel's Es/N0 and one Jones snapshot against its polarization matrix."""
    failures = []
    # SNR per component against Es/N0 of the channel
    for pol, raw in enumerate(halves(await link.read(apb, registers_map, "SNR"))):
        snr = signed(raw, 16) / 16
        dut._log.info("SNR readout pol %d: %.2f dB, channel Es/N0 %.2f dB", pol, snr, config.snr_db)
        if not config.snr_db - SNR_BELOW_DB <= snr <= config.snr_db + SNR_ABOVE_DB:
            failures.append(f"SNR pol {pol} reads {snr:.2f} dB, channel {config.snr_db:.2f} dB")

    # Jones snapshot times the channel's polarization matrix is diagonal, or anti-diagonal for a swapped lock
    assert not await apb.write(registers_map["JONES_CONTROL"].offset, 1)
    taps = np.zeros((2, 2), dtype=complex)
    for p in range(2):
        for q in range(2):
            word = await link.read(apb, registers_map, "JONES_" + "XY"[p] + "XY"[q])
            taps[p, q] = signed(word, 16) + 1j * signed(word >> 16, 16)
    status = await link.read(apb, registers_map, "JONES_STATUS")
    if status & 1 != 1 or (status >> 8) & 0xFF != 1:
        failures.append(f"JONES_STATUS 0x{status:08x} after one capture")
    product = np.abs(taps @ tb.channel.pdl_matrix(config.pdl_db, config.pdl_angle) @ np.asarray(config.jones))
    crosstalk = min(max(product[0, 1] / product[0, 0], product[1, 0] / product[1, 1]),
                    max(product[0, 0] / product[0, 1], product[1, 1] / product[1, 0]))
    dut._log.info("Jones snapshot %s, crosstalk left on the channel %.3f", taps.tolist(), crosstalk)
    if crosstalk > JONES_CROSSTALK:
        failures.append(f"Jones snapshot leaves crosstalk {crosstalk:.3f} on the channel matrix, {taps.tolist()}")
    return failures


@cocotb.test()
async def monitor_readouts(dut):
    """SNR, pilot error window, offset, Doppler rate, Jones snapshot, histograms, clip counts and logs against the
    channel generator's own figures."""
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 120000)
    registers_map, apb, driver, scoreboard, config, _ = await link.locked_link(dut, snr_db=READOUT_SNR_DB, seed=SEED)
    failures = []
    symbol_rate = tb.channel.SYMBOL_RATES["full"]

    # FREQ_OFFSET in 2^-24 turn per symbol follows the loop's frequency register, so we compare the mean of many
    # reads with its own scatter. DOPPLER_RATE publishes only the second full window of 2^22 cycles after lock on,
    # which this test does not reach, so it still reads its reset value; test_top_doppler checks its slope.
    offsets, rates = [], []
    for _ in range(FREQUENCY_READS):
        offsets.append(signed(await link.read(apb, registers_map, "FREQ_OFFSET"), 32) / 2 ** 24 * symbol_rate)
        rates.append(await link.read(apb, registers_map, "DOPPLER_RATE"))
        await ClockCycles(dut.clk, FREQUENCY_READ_GAP)
    offset, offset_error = np.mean(offsets), np.std(offsets) / np.sqrt(len(offsets))
    dut._log.info("FREQ_OFFSET mean %.3f MHz (rms %.3f MHz over %d reads), channel %.3f MHz", offset / 1e6,
                  np.std(offsets) / 1e6, len(offsets), config.freq_offset / 1e6)
    if abs(offset - config.freq_offset) > 4 * offset_error + OFFSET_TOLERANCE_HZ:
        failures.append(f"FREQ_OFFSET mean {offset / 1e6:.2f} MHz, channel {config.freq_offset / 1e6:.2f} MHz")
    if any(rates):
        failures.append(f"DOPPLER_RATE read {max(rates):#x} before a full window")

    failures += await snr_and_jones_failures(dut, apb, registers_map, config)

    # pilot errors and the error window against the payload symbol error ratio at the output
    pilots_before = halves(await link.read(apb, registers_map, "PILOT_COUNTS"))
    frames_before = (await link.read(apb, registers_map, "FRAME_COUNTS")) >> 16
    delivered_before = [m.fec.score.frames for m in scoreboard.monitors]
    wrong_before = [(m.fec.score.wrong_symbols, m.fec.score.payload_symbols - m.fec.score.erased_symbols)
                    for m in scoreboard.monitors]
    frames_needed = PILOT_WINDOW // tb.frame.PILOTS + 2
    await link.wait_frames(dut, scoreboard, max(delivered_before) + frames_needed, 3 * frames_needed * 4096)
    pilot_ber = halves(await link.read(apb, registers_map, "PILOT_BER"))
    pilots_after = halves(await link.read(apb, registers_map, "PILOT_COUNTS"))
    frames_after = (await link.read(apb, registers_map, "FRAME_COUNTS")) >> 16
    delivered = [m.fec.score.frames - d for m, d in zip(scoreboard.monitors, delivered_before)]
    for pol, monitor in enumerate(scoreboard.monitors):
        wrong = monitor.fec.score.wrong_symbols - wrong_before[pol][0]
        kept = monitor.fec.score.payload_symbols - monitor.fec.score.erased_symbols - wrong_before[pol][1]
        expected = wrong / max(kept, 1) * PILOT_WINDOW
        spread = 3 * np.sqrt(expected) + 3
        dut._log.info("pol %d: PILOT_BER %d, payload symbol errors give %.1f per %d pilots", pol, pilot_ber[pol],
                      expected, PILOT_WINDOW)
        if abs(pilot_ber[pol] - expected) > spread:
            failures.append(f"PILOT_BER pol {pol} {pilot_ber[pol]}, payload gives {expected:.1f}")
        judged = (pilots_after[pol] - pilots_before[pol]) & 0xFFFF
        if abs(judged - tb.frame.PILOTS * delivered[pol]) > 3 * tb.frame.PILOTS:
            failures.append(f"pol {pol}: {judged} pilots judged over {delivered[pol]} delivered frames")
    frames_counted = (frames_after - frames_before) & 0xFFFF
    if abs(frames_counted - delivered[0]) > 2:
        failures.append(f"frame count rose by {frames_counted} over {delivered[0]} delivered frames")

    # histograms over a window after a clear, with the driver stopped so the counts stand still
    assert not await apb.write(registers_map["HIST_COMMAND"].offset, 1)
    await ClockCycles(dut.clk, SWEEP_CYCLES + 4 * 4096 // tb.out_lanes(dut))
    driver.stop()
    await ClockCycles(dut.clk, 512)
    samples, error = await apb.read(WINDOW_SAMPLES)
    constellation = np.zeros(1024)
    correlation = np.zeros(256)
    for index in range(1024):
        constellation[index], _ = await apb.read(CONSTELLATION + 4 * index)
    for index in range(256):
        correlation[index], _ = await apb.read(CORRELATION + 4 * index)
    grid = constellation.reshape(32, 32)
    quadrants = np.array([grid[16:, 16:].sum(), grid[16:, :16].sum(), grid[:16, :16].sum(), grid[:16, 16:].sum()])
    histogram_snr = _histogram_snr(correlation) if correlation.sum() else float("nan")
    dut._log.info("histograms: %d samples, constellation %d, correlation %d, quadrant shares %s, SNR from the "
                  "correlation spread %.2f dB", samples, constellation.sum(), correlation.sum(),
                  np.round(quadrants / max(quadrants.sum(), 1), 3), histogram_snr)
    if error or samples == 0 or constellation.sum() != samples or correlation.sum() != samples:
        failures.append(f"HIST_SAMPLES {samples} (PSLVERR {error}), constellation sum {constellation.sum()}, "
                        f"correlation sum {correlation.sum()}")
    elif np.any(np.abs(quadrants / samples - 0.25) > 4 * np.sqrt(0.25 * 0.75 / samples) + 0.01):
        failures.append(f"quadrant shares {quadrants / samples}")
    if not abs(histogram_snr - config.snr_db) <= HISTOGRAM_SNR_TOLERANCE_DB:
        failures.append(f"correlation histogram gives {histogram_snr:.2f} dB, channel {config.snr_db:.2f} dB")

    # clip counters and the clip log against the saturated codes the channel produced; no fade, no fade entry
    runs, per_lane = _expected_runs(driver.codes(), driver.par, driver.cycles)
    counts = halves(await link.read(apb, registers_map, "CLIP_COUNT_X")) + \
        halves(await link.read(apb, registers_map, "CLIP_COUNT_Y"))
    for lane, name in enumerate(LANE_NAMES):
        if counts[lane] != per_lane[lane] % 65536:
            failures.append(f"clip count {name} {counts[lane]}, channel {per_lane[lane]}")
    fill, _ = await apb.read(CLIP_LOG)
    entries = []
    for _ in range(min(len(runs), 64)):
        start, start_error = await apb.read(CLIP_LOG + 4)
        length, length_error = await apb.read(CLIP_LOG + 8)
        if start_error or length_error:
            break
        entries.append((start, length))
    expected_overflow = len(runs) > 64
    dut._log.info("clip log: %d runs in the channel codes, fill 0x%x, entries %s", len(runs), fill, entries[:6])
    if (fill & 0x7F) != min(len(runs), 64) or bool(fill >> 8 & 1) != expected_overflow:
        failures.append(f"clip log status 0x{fill:x}, {len(runs)} runs of clipped cycles in the channel")
    if [length for _, length in entries] != [length for _, length in runs[:len(entries)]]:
        failures.append(f"clip log lengths {[e[1] for e in entries[:8]]}, channel {[r[1] for r in runs[:8]]}")
    if len(entries) > 1 and np.any(np.diff([e[0] for e in entries]) != np.diff([r[0] for r in runs[:len(entries)]])):
        failures.append("clip log times do not follow the channel's clipped cycles")
    fade_fill, _ = await apb.read(FADE_LOG)
    if fade_fill:
        failures.append(f"fade log status 0x{fade_fill:x} on a link without a fade")
    assert not failures, "; ".join(failures[:10])
    watchdog.stop()


def _header_defines():
    if not HEADER.exists():
        raise AssertionError("sw/include/scv_regs.h is missing")
    defines = {}
    for name, value in re.findall(r"^#define\s+(SCV_\w+)\s+(0x[0-9a-fA-F]+|\d+)u?\s*$", HEADER.read_text(), re.M):
        defines[name] = int(value, 0)
    return defines


@cocotb.test()
async def header_against_interface(dut):
    """Every offset, reset value, field and cause of doc/interface.rst in sw/include/scv_regs.h, and the design's
    reset values through the bus."""
    watchdog = await tb.start(dut, 20000, release_datapath=False)
    registers_map = link.registers()
    defines = _header_defines()
    failures = []

    def expect(name, value):
        if name not in defines:
            failures.append(f"{name} missing from the header")
        elif defines[name] != value:
            failures.append(f"{name} is 0x{defines[name]:x}, interface.rst gives 0x{value:x}")

    for register in registers_map.by_offset():
        expect(f"SCV_{register.name}", register.offset)
        expect(f"SCV_{register.name}_RESET", register.reset)
        # the active copies share the layout of their shadow registers, whose fields the header names
        if register.name.startswith("ACTIVE_"):
            continue
        for field in register.fields.values():
            name = field.name
            lane = re.fullmatch(r"(SKEW_INT|SKEW_FRAC)(\d)", name)
            if lane:
                name = f"{lane.group(1)}_{LANE_NAMES[int(lane.group(2))]}"
            prefix = f"SCV_{register.name}_{name.removeprefix(register.name.removeprefix('CFG_') + '_')}"
            if prefix + "_SHIFT" not in defines:
                prefix = f"SCV_{register.name}_{name}"
            expect(prefix + "_SHIFT", field.low)
            expect(prefix + "_MASK", field.mask)
    for cause, bit in registers_map.causes.items():
        expect(f"SCV_IRQ_{cause}_SHIFT", bit)
    links = sorted(value for key, value in defines.items() if key.startswith("SCV_LINK_"))
    if links != sorted(registers_map.link_states.values()):
        failures.append(f"link states {links} in the header, {sorted(registers_map.link_states.values())} specified")

    apb = tb.Apb(dut)
    for register in registers_map.by_offset():
        value, error = await apb.read(defines.get(f"SCV_{register.name}", register.offset))
        if error or value != defines.get(f"SCV_{register.name}_RESET", -1):
            failures.append(f"{register.name} reads 0x{value:08x} at reset, header 0x"
                            f"{defines.get(f'SCV_{register.name}_RESET', -1):08x}")
    assert not failures, "; ".join(failures[:12])
    watchdog.stop()


# CFG_LOOP words with every field refused (each one past a bound of its range) and with every field at
# a bound: AGC_TARGET 45 to 90, TIMING_GAIN 6, CMA_STEP 8, DD_STEP 8 to 10, FREQ_GAIN 4 to 8, BPSK_GATE 32 to 64
LOOP_REFUSED = (0x00000000, 0xFFFFFFFF, 0x419B975B, 0x1F37752C)
LOOP_ACCEPTED = (0x2048862D, 0x408A865A)


@cocotb.test()
async def loop_field_limits(dut):
    """CFG_LOOP keeps every field that a write takes out of its range, and takes every field at a bound."""
    watchdog = await tb.start(dut, 20000, release_datapath=False)
    offset = link.registers()["CFG_LOOP"].offset
    apb = tb.Apb(dut)
    failures = []
    held, _ = await apb.read(offset)
    for word in LOOP_REFUSED + LOOP_ACCEPTED:
        assert not await apb.write(offset, word), f"PSLVERR writing 0x{word:08x}"
        value, _ = await apb.read(offset)
        expected = word if word in LOOP_ACCEPTED else held
        if value != expected:
            failures.append(f"0x{word:08x} written, 0x{value:08x} read, 0x{expected:08x} expected")
        held = value
    assert not failures, "; ".join(failures)
    watchdog.stop()


@cocotb.test()
async def slip_rate_interrupt(dut):
    """SLIP_RATE with a one-frame window and a limit of two: raised once in each frame that holds two or more
    clean quarter-turn slips, never in a frame with one, and the slip count rises by every slip."""
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 16384 + 12 * 4096 // tb.out_lanes(dut) * 4)
    registers_map, apb, driver, scoreboard, config, source = await link.locked_link(dut, snr_db=SLIP_RATE_SNR_DB,
                                                                                    seed=SEED)
    register = registers_map["CFG_SLIP_RATE"]
    value = register["LIMIT"].put(register["WINDOW"].put(0, 0), SLIP_RATE_LIMIT)
    assert not await apb.write(register.offset, value)
    await link.commit(apb, registers_map)
    await _wait_applied(apb, registers_map)

    # slips per frame from the frame two ahead of the channel on, each in mid-frame with its own interval
    first = len(source.frames) + 2
    rng = np.random.default_rng(SEED + 5)
    for offset, count in enumerate(SLIPS_PER_FRAME):
        intervals = sorted(rng.choice(np.arange(12, 100, 12), size=count, replace=False)) if count else []
        for interval in intervals:
            symbol = (first + offset) * tb.frame.FRAME_LEN + tb.frame.PILOT_POSITIONS[interval] + 15
            config.events.append(tb.channel.Event(int(symbol), "phase_jump", float(rng.choice([-1, 1]) * np.pi / 2)))
    slips_before = (await link.read(apb, registers_map, "FRAME_COUNTS")) & 0xFFFF
    await link.clear_causes(apb, registers_map, "SLIP_RATE", "LOCK_LOST")

    # count the raises by clearing the cause whenever it is seen
    raises = 0
    last = first + len(SLIPS_PER_FRAME)
    while not all(m.fec.score.frame_index and m.fec.score.frame_index[-1] >= last for m in scoreboard.monitors):
        if (await link.causes_seen(apb, registers_map, "SLIP_RATE"))["SLIP_RATE"]:
            raises += 1
            await link.clear_causes(apb, registers_map, "SLIP_RATE")
        await ClockCycles(dut.clk, 64)
    slips = ((await link.read(apb, registers_map, "FRAME_COUNTS")) - slips_before) & 0xFFFF
    lost = (await link.causes_seen(apb, registers_map, "LOCK_LOST"))["LOCK_LOST"]
    driver.stop()
    expected = sum(1 for count in SLIPS_PER_FRAME if count >= SLIP_RATE_LIMIT)
    dut._log.info("SLIP_RATE raised %d times, %d expected; slip count +%d for %d injected slips", raises, expected,
                  slips, sum(SLIPS_PER_FRAME))
    failures = []
    if raises != expected:
        failures.append(f"SLIP_RATE raised {raises} times, {expected} frames hold {SLIP_RATE_LIMIT} or more slips")
    if slips != sum(SLIPS_PER_FRAME):
        failures.append(f"slip count rose by {slips}, {sum(SLIPS_PER_FRAME)} slips injected")
    if lost:
        failures.append("lock lost during the slips")
    failures += [v for m in scoreboard.monitors for v in m.fec.score.violations][:4]
    assert not failures, "; ".join(failures)
    watchdog.stop()


def _fade_span(power, saturated, reference):
    """First and last block of the fade that the loss-of-signal rule declares, as the supervisor section gives it."""
    spans, _ = scenarios.fade_spans(power, saturated, reference, locked=True)
    return spans[0] if spans else None


@cocotb.test()
async def fade_log_readout(dut):
    """A 30 dB fade in lock: one fade log entry whose length and start time follow the loss-of-signal rule on the
    channel's block powers, STATUS.FADE during it, and FADE and SIGNAL_BACK raised."""
    watchdog = await tb.start(dut, link.COLD_START_CYCLES + 80000)
    registers_map, apb, driver, scoreboard, config, source = await link.locked_link(dut, snr_db=FADE_SNR_DB, seed=SEED)
    at = (len(source.frames) + 2) * tb.frame.FRAME_LEN
    fade = tb.channel.Fade(at, FADE_BLOCKS * driver.par // 2, scenarios.DEEP_FADE_DB, edge=2)
    config.fades.append(fade)
    await link.clear_causes(apb, registers_map, "FADE", "SIGNAL_BACK")
    failures = []

    # The fade is declared some 16 blocks and the unit latencies into the dip and ends some blocks after it, so
    # the read goes seven eighths of the way in, well inside both ends of the declared span
    middle = 2 * (fade.start + fade.hold * 7 // 8) // driver.par
    while driver.cycles < middle:
        await ClockCycles(dut.clk, 16)
    if not await link.read_field(apb, registers_map, "STATUS", "FADE"):
        failures.append("STATUS.FADE low in the middle of the fade")
    back = 2 * fade.back // driver.par
    while driver.cycles < back + FADE_SETTLE_CYCLES:
        await ClockCycles(dut.clk, 16)
    causes = await link.causes_seen(apb, registers_map, "FADE", "SIGNAL_BACK")
    status, _ = await apb.read(FADE_LOG)
    start, start_error = await apb.read(FADE_LOG + 4)
    length, length_error = await apb.read(FADE_LOG + 8)
    driver.stop()

    codes = driver.codes()
    power, saturated = scenarios.block_power(codes, driver.par)
    first = 2 * fade.start // driver.par
    reference = float(np.median(power[first - 256:first]))
    span = _fade_span(power[first:], saturated[first:], reference)
    dut._log.info("fade log status 0x%x, entry start %d length %d; rule on the channel's powers: %s blocks after the "
                  "fade start, driver began %d cycles after the release, causes %s", status, start, length, span,
                  tb.cycles_since_release(driver.first_time), causes)
    if span is None or span[1] is None:
        failures.append(f"the loss-of-signal rule declares no complete fade on the channel's powers: {span}")
    else:
        expected_length = span[1] - span[0]
        expected_start = tb.cycles_since_release(driver.first_time) + first + span[0]
        if status & 0x7F != 1 or start_error or length_error:
            failures.append(f"fade log status 0x{status:x}, PSLVERR {start_error} {length_error}")
        if abs(length - expected_length) > FADE_LENGTH_TOLERANCE:
            failures.append(f"fade entry of {length} cycles, the rule gives {expected_length}")
        if not 0 <= start - expected_start <= FADE_START_LATENCY:
            failures.append(f"fade entry starts at TIME {start}, the rule's block arrives at {expected_start}")
    if not (causes["FADE"] and causes["SIGNAL_BACK"]):
        failures.append(f"causes after the fade {causes}")
    assert not failures, "; ".join(failures)
    watchdog.stop()
