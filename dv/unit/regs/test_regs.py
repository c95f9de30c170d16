"""Register block tests: map, access types, errors, interrupts, resets and the software header."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from scv_testlib import (CFG, CFG_DEFAULT, IRQ, LINK, STATUS, Apb, cycles, read_header, start_clock,
                         watchdog)

# Register map as the interface document gives it: offset, reset value, access, writable bits
MAP = {
    "ID": (0x000, 0x53435644, "RO", 0),
    "VERSION": (0x004, 0x00010001, "RO", 0),
    "CONTROL": (0x008, 0, "WO", 0x1),
    "STATUS": (0x00C, 0, "RO", 0),
    "IRQ_STATUS": (0x010, 0, "W1C", 0x7FF),
    "IRQ_ENABLE": (0x014, 0, "RW", 0x7FF),
    "CFG_MODE": (0x020, 0x00003400, "RW", 0x0000FF33),
    "CFG_SKEW": (0x024, 0, "RW", 0x00FFFFFF),
    "CFG_LOOP": (0x028, 0x40698640, "RW", 0xFFFFFFFF),
    "CFG_LOS": (0x02C, 0x10100810, "RW", 0x3FFF3F3F),
    "CFG_LOS_FLOOR": (0x030, 0x40, "RW", 0x1FF),
    "CFG_SLIP_RATE": (0x034, 0x00000804, "RW", 0x0000FF0F),
    "CFG_DOPPLER": (0x038, 0x00000016, "RW", 0x0000001F),
    "ACTIVE_MODE": (0x040, 0x00003400, "RO", 0),
    "ACTIVE_SKEW": (0x044, 0, "RO", 0),
    "ACTIVE_LOOP": (0x048, 0x40698640, "RO", 0),
    "ACTIVE_LOS": (0x04C, 0x10100810, "RO", 0),
    "ACTIVE_LOS_FLOOR": (0x050, 0x40, "RO", 0),
    "ACTIVE_SLIP_RATE": (0x054, 0x00000804, "RO", 0),
    "ACTIVE_DOPPLER": (0x058, 0x00000016, "RO", 0),
    "CLIP_COUNT_X": (0x080, 0, "RO", 0),
    "CLIP_COUNT_Y": (0x084, 0, "RO", 0),
    "POWER": (0x088, 0, "RO", 0),
    "AGC_GAIN": (0x08C, 0, "RO", 0),
    "FREQ_OFFSET": (0x090, 0, "RO", 0),
    "DOPPLER_RATE": (0x094, 0, "RO", 0),
    "COARSE_FREQ": (0x098, 0, "RO", 0),
    "NOISE_VAR": (0x09C, 0, "RO", 0),
    "PILOT_ERRORS": (0x0A0, 0, "RO", 0),
    "FRAME_COUNTS": (0x0A4, 0, "RO", 0),
    "FRAME_ALIGN": (0x0A8, 0, "RO", 0),
    "PILOT_COUNTS": (0x0AC, 0, "RO", 0),
    "SIGNAL_AMPLITUDE": (0x0B0, 0, "RO", 0),
    "SNR": (0x0B4, 0, "RO", 0),
    "PILOT_BER": (0x0B8, 0, "RO", 0),
    "TIME": (0x0BC, 0, "RO", 0),
    "JONES_CONTROL": (0x100, 0, "WO", 0x1),
    "JONES_STATUS": (0x104, 0, "RO", 0),
    "JONES_XX": (0x110, 0, "RO", 0),
    "JONES_XY": (0x114, 0, "RO", 0),
    "JONES_YX": (0x118, 0, "RO", 0),
    "JONES_YY": (0x11C, 0, "RO", 0),
    "HIST_COMMAND": (0x1C0, 0, "WO", 0x1),
    "HIST_CONTROL": (0x1C4, 0, "RW", 0x1),
}
CFG_REGISTERS = ("CFG_MODE", "CFG_SKEW", "CFG_LOOP", "CFG_LOS", "CFG_LOS_FLOOR", "CFG_SLIP_RATE", "CFG_DOPPLER")

# Configuration fields: register, shift, width, struct field (lane index for arrays)
CFG_FIELDS = [
    ("CFG_MODE", 0, 2, "rate", None), ("CFG_MODE", 4, 1, "modulation", None),
    ("CFG_MODE", 5, 1, "diff_decode", None), ("CFG_MODE", 8, 4, "cpe_n", None),
    ("CFG_MODE", 12, 4, "frame_miss_limit", None),
    ("CFG_SKEW", 0, 4, "skew_int", 0), ("CFG_SKEW", 4, 4, "skew_int", 1),
    ("CFG_SKEW", 8, 4, "skew_int", 2), ("CFG_SKEW", 12, 4, "skew_int", 3),
    ("CFG_SKEW", 16, 2, "skew_frac", 0), ("CFG_SKEW", 18, 2, "skew_frac", 1),
    ("CFG_SKEW", 20, 2, "skew_frac", 2), ("CFG_SKEW", 22, 2, "skew_frac", 3),
    ("CFG_LOOP", 0, 8, "agc_target", None), ("CFG_LOOP", 8, 4, "timing_gain", None),
    ("CFG_LOOP", 12, 4, "cma_step", None), ("CFG_LOOP", 16, 4, "dd_step", None),
    ("CFG_LOOP", 20, 4, "freq_gain", None), ("CFG_LOOP", 24, 8, "bpsk_gate", None),
    ("CFG_LOS", 0, 6, "los_drop", None), ("CFG_LOS", 8, 6, "los_rise", None),
    ("CFG_LOS", 16, 8, "los_blocks", None), ("CFG_LOS", 24, 6, "los_return", None),
    ("CFG_LOS_FLOOR", 0, 9, "los_floor", None),
    ("CFG_SLIP_RATE", 0, 4, "slip_rate_window", None), ("CFG_SLIP_RATE", 8, 8, "slip_rate_limit", None),
    ("CFG_DOPPLER", 0, 5, "doppler_window", None),
]

HEADER_FIELD_NAMES = {
    ("CFG_MODE", "rate"): "RATE", ("CFG_MODE", "modulation"): "MODULATION",
    ("CFG_MODE", "diff_decode"): "DIFF_DECODE", ("CFG_MODE", "cpe_n"): "CPE_N",
    ("CFG_MODE", "frame_miss_limit"): "FRAME_MISS_LIMIT", ("CFG_LOOP", "agc_target"): "AGC_TARGET",
    ("CFG_LOOP", "timing_gain"): "TIMING_GAIN", ("CFG_LOOP", "cma_step"): "CMA_STEP",
    ("CFG_LOOP", "dd_step"): "DD_STEP", ("CFG_LOOP", "freq_gain"): "FREQ_GAIN",
    ("CFG_LOOP", "bpsk_gate"): "BPSK_GATE",
    ("CFG_LOS", "los_drop"): "DROP", ("CFG_LOS", "los_rise"): "RISE", ("CFG_LOS", "los_blocks"): "BLOCKS",
    ("CFG_LOS", "los_return"): "RETURN",
    ("CFG_LOS_FLOOR", "los_floor"): "FLOOR", ("CFG_SLIP_RATE", "slip_rate_window"): "WINDOW",
    ("CFG_SLIP_RATE", "slip_rate_limit"): "LIMIT", ("CFG_DOPPLER", "doppler_window"): "WINDOW",
}
LANE_NAMES = ["XI", "XQ", "YI", "YQ"]

# Read-only fields as the interface document places them: shift, width
READOUT_FIELDS = {
    "STATUS_LINK_STATE": (0, 4), "STATUS_FRAME_LOCKED": (4, 1), "STATUS_FADE": (5, 1),
    "STATUS_COMMIT_PENDING": (8, 1), "STATUS_DATAPATH_READY": (9, 1), "CONTROL_COMMIT": (0, 1),
    "CLIP_COUNT_X_XI": (0, 16), "CLIP_COUNT_X_XQ": (16, 16), "CLIP_COUNT_Y_YI": (0, 16),
    "CLIP_COUNT_Y_YQ": (16, 16), "POWER_POWER": (0, 9), "AGC_GAIN_GAIN": (0, 16),
    "NOISE_VAR_X": (0, 16), "NOISE_VAR_Y": (16, 16), "PILOT_ERRORS_X": (0, 16),
    "PILOT_ERRORS_Y": (16, 16), "FRAME_COUNTS_SLIPS": (0, 16), "FRAME_COUNTS_FRAMES": (16, 16),
    "FRAME_ALIGN_QUADRANT_X": (0, 2), "FRAME_ALIGN_QUADRANT_Y": (2, 2), "FRAME_ALIGN_POL_SWAP": (4, 1),
    "FREQ_OFFSET_VALUE": (0, 32), "DOPPLER_RATE_VALUE": (0, 32), "COARSE_FREQ_VALUE": (0, 32),
    "PILOT_COUNTS_X": (0, 16), "PILOT_COUNTS_Y": (16, 16), "SIGNAL_AMPLITUDE_X": (0, 16),
    "SIGNAL_AMPLITUDE_Y": (16, 16), "SNR_X": (0, 16), "SNR_Y": (16, 16), "PILOT_BER_X": (0, 16),
    "PILOT_BER_Y": (16, 16), "TIME_VALUE": (0, 32), "JONES_CONTROL_CAPTURE": (0, 1),
    "JONES_STATUS_VALID": (0, 1), "JONES_STATUS_COUNT": (8, 8), "JONES_RE": (0, 16), "JONES_IM": (16, 16),
    "HIST_COMMAND_CLEAR": (0, 1), "HIST_CONTROL_POL": (0, 1),
}
# Window layout of the monitor section: header name, byte address
WINDOW_WORDS = {
    "HIST_CONSTELLATION": 0x8000, "HIST_CORRELATION": 0x9000, "HIST_SAMPLES": 0x9400,
    "CLIP_LOG_STATUS": 0xC000, "CLIP_LOG_TIME": 0xC004, "CLIP_LOG_LENGTH": 0xC008,
    "FADE_LOG_STATUS": 0xC100, "FADE_LOG_TIME": 0xC104, "FADE_LOG_LENGTH": 0xC108,
    "HIST_CONSTELLATION_BINS": 1024, "HIST_CORRELATION_BINS": 256, "HIST_SWEEP_CYCLES": 1024,
    "LOG_DEPTH": 64, "LOG_STATUS_FILL_SHIFT": 0, "LOG_STATUS_FILL_MASK": 0x7F,
    "LOG_STATUS_OVERFLOW_SHIFT": 8, "LOG_STATUS_OVERFLOW_MASK": 0x100, "PILOT_BER_WINDOW": 4096,
    "SNR_FRAC_BITS": 4,
}

# Fields that refuse some values: a write outside the range leaves the field unchanged
LEGAL = {
    "rate": range(0, 3), "cpe_n": range(2, 9), "doppler_window": range(13, 27),
    "agc_target": range(45, 91), "timing_gain": range(6, 7), "cma_step": range(8, 9), "dd_step": range(8, 11),
    "freq_gain": range(4, 9), "bpsk_gate": range(32, 65),
}

UNMAPPED = [0x018, 0x01C, 0x03C, 0x05C, 0x07C, 0x0C0, 0x0FC, 0x200, 0x1000, 0x7FFC]
RESERVED = [0x108, 0x10C, 0x120, 0x140, 0x180, 0x1C8, 0x1FC]


def read_model(field_values):
    """Register words that the shadow fields give, from the field table."""
    words = {name: 0 for name in CFG_REGISTERS}
    for register, shift, width, name, lane in CFG_FIELDS:
        value = field_values[name][lane] if lane is not None else field_values[name]
        words[register] |= (value & ((1 << width) - 1)) << shift
    return words


def write_model(field_values, register, data, strobe):
    """Apply one write to a copy of the shadow fields, with the rules for unsupported values."""
    fields = {k: (list(v) if isinstance(v, list) else v) for k, v in field_values.items()}
    for name, shift, width, field, lane in CFG_FIELDS:
        if name != register:
            continue
        bits = range(shift, shift + width)
        if not all(strobe >> (bit // 8) & 1 for bit in bits):
            if field == "los_floor":
                old = fields[field]
                mask = sum(1 << bit for bit in range(9) if strobe >> (bit // 8) & 1)
                fields[field] = (old & ~mask) | (data & mask)
            continue
        value = (data >> shift) & ((1 << width) - 1)
        if value not in LEGAL.get(field, range(1 << width)):
            continue
        if lane is None:
            fields[field] = value
        else:
            fields[field][lane] = value
    return fields


async def reset_all(dut):
    apb = Apb(dut)
    dut.preset_n.value = 0
    dut.rst_n.value = 0
    dut.pprot.value = 0
    dut.active.value = CFG.pack(CFG_DEFAULT)
    dut.commit_pending.value = 0
    dut.status.value = 0
    dut.event_pulse.value = 0
    dut.datapath_ready.value = 0
    dut.window_ack.value = 0
    dut.window_err.value = 0
    dut.window_rdata.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    start_clock(dut)
    await cycles(dut, 4)
    dut.preset_n.value = 1
    dut.rst_n.value = 1
    await cycles(dut, 1)
    dut.datapath_ready.value = 1
    await cycles(dut, 1)
    return apb


def window_responder(dut, answer="err", data=0):
    """Datapath stand-in: answers every window request in the next cycle."""
    async def run():
        pending = False
        while True:
            await FallingEdge(dut.clk)
            dut.window_ack.value = int(pending and answer == "ack")
            dut.window_err.value = int(pending and answer == "err")
            # Read data is driven in every answer, so that an error or a write must drop it
            dut.window_rdata.value = data if pending else 0
            pending = bool(int(dut.window_req.value))
    return cocotb.start_soon(run())


@cocotb.test()
async def reset_values(dut):
    """Every register reads its documented reset value, with one wait state and no error."""
    watchdog(dut, 5000)
    apb = await reset_all(dut)
    for name, (offset, reset, access, _) in MAP.items():
        data, error, waits = await apb.transfer(offset, False)
        assert error == 0, f"{name}: PSLVERR on read"
        assert waits == 1, f"{name}: {waits} wait states seen"
        expected = reset | (0x200 if name == "STATUS" else 0)
        assert data == expected, f"{name}: read {data:#010x}, expected {expected:#010x}"
    assert CFG.unpack(int(dut.shadow.value)) == CFG.unpack(CFG.pack(CFG_DEFAULT))
    assert int(dut.irq.value) == 0


@cocotb.test()
async def access_types(dut):
    """Read-write fields keep what was written, read-only ignore writes, reserved reads zero."""
    watchdog(dut, 40000)
    apb = await reset_all(dut)
    rng = random.Random(11)
    fields = {k: (list(v) if isinstance(v, list) else v) for k, v in CFG_DEFAULT.items()}
    for _ in range(120):
        register = rng.choice(list(CFG_REGISTERS))
        data = rng.getrandbits(32)
        strobe = rng.choice([0xF, 0xF, rng.getrandbits(4)])
        assert await apb.write(MAP[register][0], data, strobe) == 0
        fields = write_model(fields, register, data, strobe)
        words = read_model(fields)
        read, error = await apb.read(MAP[register][0])
        assert error == 0
        assert read == words[register], f"{register}: read {read:#x}, model {words[register]:#x}"
        shadow = CFG.unpack(int(dut.shadow.value))
        for key, value in fields.items():
            assert shadow[key] == value, f"shadow {key}: {shadow[key]} against {value}"

    # Read-only registers ignore writes without an error
    for name, (offset, reset, access, _) in MAP.items():
        if access != "RO":
            continue
        before, _ = await apb.read(offset)
        assert await apb.write(offset, 0xFFFFFFFF) == 0, f"{name}: PSLVERR on a read-only write"
        after, _ = await apb.read(offset)
        assert after == before, f"{name}: changed by a write"

    # Enable mask
    assert await apb.write(MAP["IRQ_ENABLE"][0], 0xFFFFFFFF) == 0
    assert (await apb.read(MAP["IRQ_ENABLE"][0]))[0] == 0x7FF
    assert await apb.write(MAP["IRQ_ENABLE"][0], 0x00000000, strobe=0x2) == 0
    assert (await apb.read(MAP["IRQ_ENABLE"][0]))[0] == 0x0FF

    # Reserved space reads zero, ignores writes and gives no error
    for offset in RESERVED:
        assert await apb.write(offset, 0xFFFFFFFF) == 0
        data, error = await apb.read(offset)
        assert (data, error) == (0, 0), f"reserved {offset:#x}: {data:#x}, error {error}"

    # The control register reads zero and a commit is one pulse
    seen = []

    async def count_commits():
        while True:
            await FallingEdge(dut.clk)
            seen.append(int(dut.commit.value))
    counter = cocotb.start_soon(count_commits())
    assert await apb.write(MAP["CONTROL"][0], 0x1) == 0
    assert await apb.write(MAP["CONTROL"][0], 0x1, strobe=0x2) == 0
    assert await apb.write(MAP["CONTROL"][0], 0x0) == 0
    await cycles(dut, 2)
    counter.cancel()
    assert sum(seen) == 1, f"{sum(seen)} commit pulses for one commit"
    assert (await apb.read(MAP["CONTROL"][0]))[0] == 0


# CFG_LOOP writes at and past the bounds of every field (AGC_TARGET 45 to 90, TIMING_GAIN 6, CMA_STEP 8,
# DD_STEP 8 to 10, FREQ_GAIN 4 to 8, BPSK_GATE 32 to 64): data, strobes, word read back. Every word also
# changes the fields around the one under test.
LOOP_BOUND_WRITES = [
    (0x215A862D, 0xF, 0x215A862D),  # AGC_TARGET 45
    (0x2A4B862C, 0xF, 0x2A4A862D),  # AGC_TARGET 44, DD_STEP 11
    (0x3F69865A, 0xF, 0x3F69865A),  # AGC_TARGET 90
    (0x3378865B, 0xF, 0x3378865A),  # AGC_TARGET 91, DD_STEP 8
    (0x22598541, 0xF, 0x22598641),  # TIMING_GAIN 5
    (0x23698742, 0xF, 0x23698642),  # TIMING_GAIN 7
    (0x246A7643, 0xF, 0x246A8643),  # CMA_STEP 7
    (0x25789644, 0xF, 0x25788644),  # CMA_STEP 9
    (0x267B8645, 0xF, 0x26788645),  # DD_STEP 11
    (0x27378646, 0xF, 0x27788646),  # DD_STEP 7, FREQ_GAIN 3
    (0x28998647, 0xF, 0x28798647),  # FREQ_GAIN 9
    (0x298A8648, 0xF, 0x298A8648),  # FREQ_GAIN 8, DD_STEP 10
    (0x1F498649, 0xF, 0x29498649),  # BPSK_GATE 31, FREQ_GAIN 4
    (0x41598650, 0xF, 0x29598650),  # BPSK_GATE 65
    (0x20698640, 0xF, 0x20698640),  # BPSK_GATE 32
    (0x40698640, 0xF, 0x40698640),  # BPSK_GATE 64
    (0x00000000, 0xF, 0x40698640),  # every field refused
    (0xFFFFFFFF, 0xF, 0x40698640),
    (0x0000002C, 0x1, 0x40698640),  # single byte lanes
    (0x00007700, 0x2, 0x40698640),
    (0x000A0000, 0x4, 0x406A8640),
    (0x30000000, 0x8, 0x306A8640),
    (0x0000005A, 0x1, 0x306A865A),
]
LOOP_FIELDS = ("agc_target", "timing_gain", "cma_step", "dd_step", "freq_gain", "bpsk_gate")


def loop_word_fields(word):
    return (word & 0xFF, word >> 8 & 0xF, word >> 12 & 0xF, word >> 16 & 0xF, word >> 20 & 0xF, word >> 24 & 0xFF)


@cocotb.test()
async def loop_field_ranges(dut):
    """A CFG_LOOP write outside the range of any of its fields leaves that field alone and still sets
    the others."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)
    failures = []
    for data, strobe, expected in LOOP_BOUND_WRITES:
        assert await apb.write(MAP["CFG_LOOP"][0], data, strobe) == 0, f"PSLVERR writing {data:#010x}"
        read, _ = await apb.read(MAP["CFG_LOOP"][0])
        shadow = CFG.unpack(int(dut.shadow.value))
        fields = tuple(shadow[name] for name in LOOP_FIELDS)
        if read != expected or fields != loop_word_fields(expected):
            failures.append(f"{data:#010x} with strobes {strobe:04b}: read {read:#010x}, shadow {fields}, "
                            f"{expected:#010x} expected")

    # The committed set takes the filtered shadow
    assert await apb.write(MAP["CONTROL"][0], 1) == 0
    await cycles(dut, 1)
    committed = CFG.unpack(int(dut.committed.value))
    if tuple(committed[name] for name in LOOP_FIELDS) != loop_word_fields(LOOP_BOUND_WRITES[-1][2]):
        failures.append(f"committed {tuple(committed[name] for name in LOOP_FIELDS)}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def error_responses(dut):
    """PSLVERR on unmapped addresses and on the window whenever the datapath cannot answer."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)
    for offset in UNMAPPED:
        data, error = await apb.read(offset)
        assert (data, error) == (0, 1), f"unmapped read {offset:#x}: {data:#x}, error {error}"
        assert await apb.write(offset, 0xFFFFFFFF) == 1, f"unmapped write {offset:#x}"
    assert (await apb.read(MAP["CFG_MODE"][0]))[0] == 0x3400

    responder = window_responder(dut, "err", 0x5A5A5A5A)
    for address in (0x8000, 0x9234, 0xC000, 0xFFFC):
        data, error, waits = await apb.transfer(address, False)
        assert (data, error) == (0, 1), f"window {address:#x} answered err but gave {error}"
    responder.cancel()

    responder = window_responder(dut, "ack", 0xCAFEF00D)
    data, error, waits = await apb.transfer(0x8010, False)
    assert (data, error) == (0xCAFEF00D, 0)
    assert waits == 3, f"window read took {waits} wait cycles"
    await FallingEdge(dut.clk)
    data, error, _ = await apb.transfer(0x8010, True, 0x12345678)
    assert (data, error) == (0, 0), f"window write returned {data:#x}, error {error}"
    assert await apb.write(0x8010, 0x12345678, strobe=0x3) == 1, "partial window write accepted"

    dut.datapath_ready.value = 0
    requests = []

    async def watch_requests():
        while True:
            await FallingEdge(dut.clk)
            requests.append(int(dut.window_req.value))
    watcher = cocotb.start_soon(watch_requests())
    assert (await apb.read(0x8010))[1] == 1, "window open while datapath not ready"
    dut.datapath_ready.value = 1
    dut.rst_n.value = 0
    assert (await apb.read(0x8010))[1] == 1, "window open while rst_n low"
    assert (await apb.read(MAP["ID"][0])) == (0x53435644, 0), "registers closed during rst_n"
    watcher.cancel()
    assert sum(requests) == 0, "request sent to a datapath that cannot answer"
    dut.rst_n.value = 1
    responder.cancel()

    # No answer at all ends the access with an error instead of a hang
    dut.window_ack.value = 0
    dut.window_err.value = 0
    assert (await apb.read(0x8000))[1] == 1


@cocotb.test()
async def interrupts(dut):
    """Causes set status, the mask gates the line, write-one clears, and a set beats a clear."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)

    async def pulse(bits):
        await FallingEdge(dut.clk)
        dut.event_pulse.value = bits
        await FallingEdge(dut.clk)
        dut.event_pulse.value = 0

    await pulse((1 << IRQ["LOCK"]) | (1 << IRQ["SLIP"]))
    await cycles(dut, 2)
    assert (await apb.read(MAP["IRQ_STATUS"][0]))[0] == 0x11
    assert int(dut.irq.value) == 0, "irq with every cause masked"

    assert await apb.write(MAP["IRQ_ENABLE"][0], 1 << IRQ["SLIP"]) == 0
    await cycles(dut, 1)
    assert int(dut.irq.value) == 1
    assert await apb.write(MAP["IRQ_STATUS"][0], 1 << IRQ["SLIP"]) == 0
    await cycles(dut, 1)
    assert int(dut.irq.value) == 0
    assert (await apb.read(MAP["IRQ_STATUS"][0]))[0] == 0x01

    # Clear with its byte strobe off does nothing
    assert await apb.write(MAP["IRQ_STATUS"][0], 0x7FF, strobe=0x2) == 0
    assert (await apb.read(MAP["IRQ_STATUS"][0]))[0] == 0x01

    # A cause in the cycle its clear takes effect stays set
    for cause in ("LOCK", "CLIP", "COMMIT_DONE"):
        bit = 1 << IRQ[cause]
        await pulse(bit)
        await FallingEdge(dut.clk)
        apb.setup(MAP["IRQ_STATUS"][0], True, 0x7FF)
        await FallingEdge(dut.clk)
        dut.event_pulse.value = bit
        apb.dut.penable.value = 1
        await FallingEdge(dut.clk)
        dut.event_pulse.value = 0
        assert int(dut.pready.value) == 1
        await FallingEdge(dut.clk)
        apb.idle()
        status, _ = await apb.read(MAP["IRQ_STATUS"][0])
        assert status == bit, f"{cause}: status {status:#x} after set against clear"
        assert await apb.write(MAP["IRQ_STATUS"][0], 0x7FF) == 0

    # Line follows the OR of every enabled cause
    assert await apb.write(MAP["IRQ_ENABLE"][0], 0x7FF) == 0
    for bit in range(11):
        await pulse(1 << bit)
        await cycles(dut, 2)
        assert int(dut.irq.value) == 1, f"cause {bit} did not raise irq"
        assert await apb.write(MAP["IRQ_STATUS"][0], 1 << bit) == 0
        await cycles(dut, 1)
        assert int(dut.irq.value) == 0


@cocotb.test()
async def readouts(dut):
    """Status fields appear at their documented offsets and positions."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)
    rng = random.Random(5)
    for _ in range(10):
        values = {name: ([rng.getrandbits(w) for _ in range(n)] if n > 1 else rng.getrandbits(w))
                  for name, (_, w, n) in STATUS.positions().items()}
        values["link_state"] = rng.randrange(11)
        dut.status.value = STATUS.pack(values)
        pending = rng.getrandbits(1)
        dut.commit_pending.value = pending

        def signed32(value):
            return value - (1 << 24) if value >> 23 else value

        expected = {
            "STATUS": values["link_state"] | values["frame_locked"] << 4 | values["fade"] << 5
            | pending << 8 | 1 << 9,
            "CLIP_COUNT_X": values["clip_count"][0] | values["clip_count"][1] << 16,
            "CLIP_COUNT_Y": values["clip_count"][2] | values["clip_count"][3] << 16,
            "POWER": values["power"],
            "AGC_GAIN": values["agc_gain"],
            "FREQ_OFFSET": signed32(values["freq_offset"]) & 0xFFFFFFFF,
            "DOPPLER_RATE": signed32(values["doppler_rate"]) & 0xFFFFFFFF,
            "COARSE_FREQ": signed32(values["coarse_freq"]) & 0xFFFFFFFF,
            "NOISE_VAR": values["noise_var"][0] | values["noise_var"][1] << 16,
            "PILOT_ERRORS": values["pilot_errors"][0] | values["pilot_errors"][1] << 16,
            "FRAME_COUNTS": values["slip_count"] | values["frame_count"] << 16,
            "FRAME_ALIGN": values["quadrant_x"] | values["quadrant_y"] << 2 | values["pol_swap"] << 4,
            "PILOT_COUNTS": values["pilot_count"][0] | values["pilot_count"][1] << 16,
            "SIGNAL_AMPLITUDE": values["signal_amplitude"][0] | values["signal_amplitude"][1] << 16,
            "SNR": values["snr"][0] | values["snr"][1] << 16,
            "PILOT_BER": values["pilot_ber"][0] | values["pilot_ber"][1] << 16,
            "TIME": values["timestamp"],
            "JONES_STATUS": values["jones_valid"] | values["jones_count"] << 8,
        }

        def signed16(value):
            return (value - (1 << 12) if value >> 11 else value) & 0xFFFF

        # jones[p][q][re/im] at list index 4p + 2q + part
        for name, (p, q) in {"JONES_XX": (0, 0), "JONES_XY": (0, 1), "JONES_YX": (1, 0),
                             "JONES_YY": (1, 1)}.items():
            re = values["jones"][4 * p + 2 * q]
            im = values["jones"][4 * p + 2 * q + 1]
            expected[name] = signed16(re) | signed16(im) << 16
        for name, value in expected.items():
            data, error = await apb.read(MAP[name][0])
            assert (data, error) == (value, 0), f"{name}: {data:#x} against {value:#x}"

        active = {k: (list(v) if isinstance(v, list) else v) for k, v in CFG_DEFAULT.items()}
        for register, shift, width, name, lane in CFG_FIELDS:
            value = rng.getrandbits(width)
            if lane is None:
                active[name] = value
            else:
                active[name][lane] = value
        dut.active.value = CFG.pack(active)
        words = read_model(active)
        for register, word in words.items():
            offset = MAP[register][0] + 0x20
            data, _ = await apb.read(offset)
            assert data == word, f"active copy of {register}: {data:#x} against {word:#x}"


@cocotb.test()
async def register_reset_in_traffic(dut):
    """preset_n mid-access returns shadow, mask and status to defaults, and the next access works."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)
    rng = random.Random(3)
    for round_index in range(6):
        for _ in range(rng.randrange(1, 6)):
            await apb.write(MAP["CFG_LOOP"][0], rng.getrandbits(32))
            await apb.write(MAP["IRQ_ENABLE"][0], 0x7FF)
        dut.event_pulse.value = 0x7FF
        await cycles(dut, 1)
        dut.event_pulse.value = 0
        await cycles(dut, 2)
        assert int(dut.irq.value) == 1

        # Reset lands in the access phase of a write, which the requester holds through it.
        # The write gives CPE_N 1 (out of range, kept at 4) and FRAME_MISS_LIMIT 0.
        await FallingEdge(dut.clk)
        apb.setup(MAP["CFG_MODE"][0], True, 0x00000111)
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        dut.preset_n.value = 0
        await cycles(dut, 1 + round_index % 3)
        assert int(dut.pready.value) == 0, "pready while preset_n low"
        assert int(dut.irq.value) == 0
        dut.preset_n.value = 1
        data, error, waits = await apb.finish()
        assert error == 0 and waits == 1, "access held over the reset did not complete as a new one"
        mode, _ = await apb.read(MAP["CFG_MODE"][0])
        assert mode == 0x0411, f"CFG_MODE {mode:#x}: write after the reset not applied alone"
        for name in ("CFG_LOOP", "CFG_LOS", "CFG_LOS_FLOOR", "CFG_SKEW", "IRQ_STATUS", "IRQ_ENABLE"):
            data, _ = await apb.read(MAP[name][0])
            assert data == MAP[name][1], f"{name} not back to reset after preset_n: {data:#x}"
        await apb.write(MAP["CFG_MODE"][0], 0x3400)


@cocotb.test()
async def first_access_after_reset(dut):
    """An access whose first access cycle is the first cycle after either reset."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)
    await apb.write(MAP["CFG_LOS"][0], 0x12123456 & 0x3FFF3F3F)

    # Register reset: setup phase in the last reset cycle, access right after
    await FallingEdge(dut.clk)
    dut.preset_n.value = 0
    await cycles(dut, 2)
    apb.setup(MAP["CFG_LOS"][0], False)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 1
    data, error, waits = await apb.finish()
    assert (data, error, waits) == (0x10100810, 0, 1), f"read after preset_n: {data:#x} {error} {waits}"

    await FallingEdge(dut.clk)
    dut.preset_n.value = 0
    await cycles(dut, 2)
    apb.setup(MAP["CFG_LOS_FLOOR"][0], True, 0x155)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 1
    data, error, waits = await apb.finish()
    assert (error, waits) == (0, 1)
    assert (await apb.read(MAP["CFG_LOS_FLOOR"][0]))[0] == 0x155, "write after preset_n lost"

    # Datapath reset: the window is closed in the first cycle after rst_n, registers are open
    responder = window_responder(dut, "ack", 0x1234)
    for address, expected in ((0x8000, (0, 1)), (MAP["ID"][0], (0x53435644, 0))):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.datapath_ready.value = 0
        await cycles(dut, 2)
        apb.setup(address, False)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        penable_cycle = apb.finish()
        ready_later = cocotb.start_soon(_raise_ready(dut))
        data, error, _ = await penable_cycle
        await ready_later
        assert (data, error) == expected, f"{address:#x} after rst_n: {data:#x}, error {error}"
    responder.cancel()


async def _raise_ready(dut):
    await FallingEdge(dut.clk)
    dut.datapath_ready.value = 1


@cocotb.test()
async def header_matches_rtl(dut):
    """The software header has the documented offsets, reset values and fields, and they work."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)
    header = read_header()
    for name, (offset, reset, access, _) in MAP.items():
        assert header[f"SCV_{name}"] == offset, f"header offset of {name}"
        assert header[f"SCV_{name}_RESET"] == reset, f"header reset value of {name}"
        data, _ = await apb.read(header[f"SCV_{name}"])
        expected = header[f"SCV_{name}_RESET"] | (0x200 if name == "STATUS" else 0)
        assert data == expected, f"{name} at the header's offset reads {data:#x}"
    for cause, bit in IRQ.items():
        assert header[f"SCV_IRQ_{cause}_SHIFT"] == bit
    for name, (shift, width) in READOUT_FIELDS.items():
        assert header[f"SCV_{name}_SHIFT"] == shift, f"header shift of {name}"
        assert header[f"SCV_{name}_MASK"] == ((1 << width) - 1) << shift, f"header mask of {name}"

    for name, value in WINDOW_WORDS.items():
        assert header[f"SCV_{name}"] == value, f"header window word {name}"

    # Limits of the fields that refuse some values
    limits = {
        **{f"CFG_LOOP_{HEADER_FIELD_NAMES[('CFG_LOOP', name)]}_{end}": (LEGAL[name].start if end == "MIN"
                                                                          else LEGAL[name][-1])
           for name in LOOP_FIELDS for end in ("MIN", "MAX")},
        "CFG_DOPPLER_WINDOW_MIN": LEGAL["doppler_window"].start,
        "CFG_DOPPLER_WINDOW_MAX": LEGAL["doppler_window"][-1],
    }
    for name, value in limits.items():
        assert header.get(f"SCV_{name}") == value, f"header limit {name}"

    # Each configuration field, written through the header's mask, lands in its struct field
    for register, shift, width, name, lane in CFG_FIELDS:
        key = (HEADER_FIELD_NAMES.get((register, name))
               or f"{'INT' if name == 'skew_int' else 'FRAC'}_{LANE_NAMES[lane]}")
        field_shift = header[f"SCV_{register}_{key}_SHIFT"]
        field_mask = header[f"SCV_{register}_{key}_MASK"]
        assert field_shift == shift and field_mask == ((1 << width) - 1) << shift, f"{register}.{key}"
        value = {"rate": 2, "cpe_n": 7, "doppler_window": 26, "agc_target": 90, "timing_gain": 6, "cma_step": 8,
                 "dd_step": 10, "freq_gain": 8, "bpsk_gate": 63}.get(name, (1 << width) - 1)
        offset = header[f"SCV_{register}"]
        await apb.write(offset, (value << field_shift) & field_mask)
        shadow = CFG.unpack(int(dut.shadow.value))
        got = shadow[name][lane] if lane is not None else shadow[name]
        assert got == value, f"{register}.{key} written {value}, struct field holds {got}"
        data, _ = await apb.read(offset)
        assert (data & field_mask) >> field_shift == value
        await apb.write(offset, MAP[register][1])


@cocotb.test()
async def committed_set(dut):
    """The committed set: taken by each accepted commit, reset by preset_n, loaded after rst_n."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)
    pulses = []

    async def count_commits():
        while True:
            await FallingEdge(dut.clk)
            pulses.append(int(dut.commit.value))
    cocotb.start_soon(count_commits())

    def lines():
        return CFG.unpack(int(dut.shadow.value))

    def committed_lines():
        return CFG.unpack(int(dut.committed.value))

    def loop_fields(word):
        fields = {k: (list(v) if isinstance(v, list) else v) for k, v in CFG_DEFAULT.items()}
        return write_model(fields, "CFG_LOOP", word, 0xF)

    async def datapath_reset(cycles_low=3):
        """rst_n pulse; the committed lines in each cycle while low and after the release."""
        seen = []
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(cycles_low):
            await FallingEdge(dut.clk)
            seen.append(committed_lines())
        dut.rst_n.value = 1
        for _ in range(2):
            await FallingEdge(dut.clk)
            seen.append(committed_lines())
        return seen

    # A commit takes the shadow; later shadow writes stay off the committed set
    assert await apb.write(MAP["CFG_LOOP"][0], 0x305A8656) == 0
    pulses.clear()
    assert await apb.write(MAP["CONTROL"][0], 1) == 0
    assert sum(pulses) == 1
    assert await apb.write(MAP["CFG_LOOP"][0], 0x3469862D) == 0
    committed = loop_fields(0x305A8656)
    assert lines() == loop_fields(0x3469862D), "shadow lines do not follow the shadow"
    assert committed_lines() == committed, "later shadow write reached the committed set"
    seen = await datapath_reset()
    assert seen == [committed] * 5, "committed set changed across rst_n"
    assert lines() == loop_fields(0x3469862D), "shadow changed across rst_n"

    # A commit while rst_n is low is refused with an error, a write of zero is not
    dut.rst_n.value = 0
    pulses.clear()
    assert await apb.write(MAP["CONTROL"][0], 1) == 1, "commit accepted while rst_n low"
    assert await apb.write(MAP["CONTROL"][0], 0) == 0
    assert await apb.write(MAP["CONTROL"][0], 1, strobe=0x2) == 0
    assert sum(pulses) == 0, "commit pulse while rst_n low"
    assert committed_lines() == committed, "refused commit changed the committed set"
    dut.rst_n.value = 1
    await cycles(dut, 2)

    # A commit in the first cycle after rst_n is accepted
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await cycles(dut, 2)
    apb.setup(MAP["CONTROL"][0], True, 1)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    pulses.clear()
    _, error, waits = await apb.finish()
    assert (error, waits) == (0, 1) and sum(pulses) == 1, "commit after rst_n refused"
    seen = await datapath_reset()
    assert seen[2] == loop_fields(0x3469862D), "commit after rst_n did not take the shadow"

    # preset_n returns the committed set to the defaults
    await FallingEdge(dut.clk)
    dut.preset_n.value = 0
    await cycles(dut, 2)
    dut.preset_n.value = 1
    await cycles(dut, 2)
    assert await apb.write(MAP["CFG_LOOP"][0], 0x00777777) == 0
    seen = await datapath_reset()
    assert seen[2] == CFG.unpack(CFG.pack(CFG_DEFAULT)), "committed set survived preset_n"

    # A commit in the first cycle after preset_n commits the reset shadow
    assert await apb.write(MAP["CFG_LOOP"][0], 0x00555555) == 0
    assert await apb.write(MAP["CONTROL"][0], 1) == 0
    await FallingEdge(dut.clk)
    dut.preset_n.value = 0
    await cycles(dut, 2)
    apb.setup(MAP["CONTROL"][0], True, 1)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 1
    pulses.clear()
    _, error, waits = await apb.finish()
    assert (error, waits) == (0, 1) and sum(pulses) == 1, "commit after preset_n refused"
    seen = await datapath_reset()
    assert seen[2] == CFG.unpack(CFG.pack(CFG_DEFAULT)), "commit after preset_n took stale values"


@cocotb.test()
async def monitor_requests(dut):
    """Capture and clear pulses, the histogram source line, and their resets."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)
    seen = {"jones_capture": [], "hist_clear": []}

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            for name in seen:
                seen[name].append((int(getattr(dut, name).value), int(dut.pready.value)))
    watcher = cocotb.start_soon(watch())

    for register, line in (("JONES_CONTROL", "jones_capture"), ("HIST_COMMAND", "hist_clear")):
        # One pulse in the cycle after the first access cycle, for bit 0 with its strobe only
        seen[line].clear()
        await FallingEdge(dut.clk)
        apb.setup(MAP[register][0], True, 0x1)
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        seen[line].clear()
        data, error, waits = await apb.finish()
        assert (error, waits) == (0, 1)
        # The pulse comes with pready, in the cycle after the first access cycle
        assert [pulse for pulse, _ in seen[line]].count(1) == 1, f"{register}: pulses {seen[line]}"
        assert (1, 1) in seen[line], f"{register}: pulse not with pready {seen[line]}"
        seen[line].clear()
        assert await apb.write(MAP[register][0], 0x1, strobe=0xE) == 0
        assert await apb.write(MAP[register][0], 0xFFFFFFFE) == 0
        assert (await apb.read(MAP[register][0])) == (0, 0), f"{register} does not read zero"
        assert all(pulse == 0 for pulse, _ in seen[line]), f"{register}: pulse without its bit or strobe"

    # The histogram source follows HIST_CONTROL.POL and returns to X with preset_n
    assert int(dut.hist_pol.value) == 0
    assert await apb.write(MAP["HIST_CONTROL"][0], 0xFFFFFFFF, strobe=0xE) == 0
    assert int(dut.hist_pol.value) == 0, "HIST_CONTROL taken without its strobe"
    assert await apb.write(MAP["HIST_CONTROL"][0], 0xFFFFFFFF) == 0
    assert int(dut.hist_pol.value) == 1
    assert (await apb.read(MAP["HIST_CONTROL"][0])) == (1, 0)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 0
    await cycles(dut, 2)
    assert int(dut.hist_pol.value) == 0 and int(dut.jones_capture.value) == 0 and int(dut.hist_clear.value) == 0
    dut.preset_n.value = 1

    # A capture in the first cycle after preset_n, and requests while rst_n is low still pulse
    await FallingEdge(dut.clk)
    dut.preset_n.value = 0
    await cycles(dut, 2)
    apb.setup(MAP["JONES_CONTROL"][0], True, 0x1)
    await FallingEdge(dut.clk)
    dut.preset_n.value = 1
    seen["jones_capture"].clear()
    _, error, waits = await apb.finish()
    assert (error, waits) == (0, 1) and (1, 1) in seen["jones_capture"], "capture after preset_n"
    dut.rst_n.value = 0
    seen["hist_clear"].clear()
    assert await apb.write(MAP["HIST_COMMAND"][0], 1) == 0
    assert [pulse for pulse, _ in seen["hist_clear"]].count(1) == 1, "clear request while rst_n is low"
    dut.rst_n.value = 1
    watcher.cancel()


class Datapath:
    """Stand-in for the supervisor and the monitor, one cycle at a time. The supervisor's outputs of a
    cycle are driven as they are, and the monitor's status snapshot shows the link state of the cycle
    before, except in the cycle after an rst_n cycle, which shows the reset values everywhere."""

    RUNNING = {"link_state": LINK["MODE"], "frame_locked": 1, "pending": 1, "cfg": CFG_DEFAULT}

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.source = dict(self.RUNNING)
        self.previous = dict(self.RUNNING)
        self.reset = False

    async def tick(self, source=None, rst_n=1):
        """Drive the inputs of the next cycle from the supervisor state of that cycle."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if source is not None:
            self.source = source
        current = self.source
        if self.reset:
            current = {"link_state": LINK["RESET"], "frame_locked": 0, "pending": 0, "cfg": CFG_DEFAULT}
        snapshot = {"link_state": 0, "frame_locked": 0} if self.reset else self.previous
        self.dut.rst_n.value = rst_n
        self.dut.commit_pending.value = current["pending"]
        self.dut.active.value = CFG.pack(current["cfg"])
        self.dut.status.value = STATUS.pack({"link_state": snapshot["link_state"],
                                             "frame_locked": snapshot["frame_locked"]})
        self.dut.datapath_ready.value = int(not self.reset)
        self.previous = current
        self.reset = not rst_n


def status_word(state):
    return state["link_state"] | state["frame_locked"] << 4 | state["pending"] << 8 | 1 << 9


@cocotb.test()
async def status_from_one_cycle(dut):
    """STATUS and ACTIVE_* show the supervisor and the monitor's snapshot of one cycle, the one before
    the first access cycle, through the end of a mode-change drain, preset_n and rst_n."""
    watchdog(dut, 20000)
    apb = await reset_all(dut)
    datapath = Datapath(dut)
    new_cfg = dict(CFG_DEFAULT, rate=1, cpe_n=6)
    drained = {"link_state": LINK["AGC"], "frame_locked": 0, "pending": 0, "cfg": new_cfg}
    expected = {
        "STATUS": (status_word(Datapath.RUNNING), status_word(drained)),
        "ACTIVE_MODE": (read_model(CFG_DEFAULT)["CFG_MODE"], read_model(new_cfg)["CFG_MODE"]),
    }

    # The drain ends in cycle `change`: reads up to that cycle see the drain, later ones the cold start
    failures = []
    for name, (before, after) in expected.items():
        for distance in range(-3, 4):
            datapath.source = dict(Datapath.RUNNING)
            for _ in range(4):
                await datapath.tick()
            change = datapath.cycle + 5
            first = change + distance
            while datapath.cycle < first - 1:
                await datapath.tick(drained if datapath.cycle + 1 >= change else None)
            apb.setup(MAP[name][0], False)
            await datapath.tick(drained if datapath.cycle + 1 >= change else None)
            dut.penable.value = 1
            while True:
                await datapath.tick(drained if datapath.cycle + 1 >= change else None)
                if int(dut.pready.value):
                    data = int(dut.prdata.value)
                    break
            await datapath.tick()
            apb.idle()
            want = before if first <= change else after
            if data != want:
                failures.append(f"{name} with first access cycle {distance:+d} from the change: {data:#x}, "
                                f"{want:#x} expected")
    assert not failures, "; ".join(failures)

    # preset_n leaves the copy running: a read right after it shows the running set
    for name, (_, after) in expected.items():
        dut.preset_n.value = 0
        for _ in range(3):
            await datapath.tick(drained)
        apb.setup(MAP[name][0], False)
        await datapath.tick(drained)
        dut.preset_n.value = 1
        dut.penable.value = 1
        await datapath.tick(drained)
        assert int(dut.pready.value) == 1
        assert int(dut.prdata.value) == after, f"{name} after preset_n: {int(dut.prdata.value):#x}"
        await datapath.tick()
        apb.idle()

    # One rst_n cycle: a read in it sees the running status, one in the cycle after the reset values
    for name, (_, after) in expected.items():
        for offset, want in ((0, after), (1, MAP[name][1])):
            await datapath.tick(drained)
            await datapath.tick(drained, rst_n=int(offset != 1))
            apb.setup(MAP[name][0], False)
            await datapath.tick(drained, rst_n=int(offset != 0))
            dut.penable.value = 1
            await datapath.tick(drained)
            assert int(dut.pready.value) == 1
            data = int(dut.prdata.value)
            await datapath.tick(drained)
            apb.idle()
            assert data == want, f"{name} read {offset} cycles after an rst_n cycle: {data:#x}, {want:#x} expected"
            for _ in range(3):
                await datapath.tick(drained)
