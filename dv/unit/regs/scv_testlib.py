"""Shared pieces of the control-side testbenches: clocking, APB requester, packed structs, header."""

import os
import pathlib
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

ROOT = pathlib.Path(os.environ.get("SCV_ROOT", pathlib.Path(__file__).resolve().parents[3]))
HEADER = ROOT / "sw/include/scv_regs.h"
CLOCK_NS = 2


class Packed:
    """A packed struct given as (name, width, count) fields, first field in the top bits."""

    def __init__(self, fields):
        self.fields = [(f[0], f[1], f[2] if len(f) > 2 else 1) for f in fields]
        self.width = sum(w * n for _, w, n in self.fields)

    def positions(self):
        shift = self.width
        result = {}
        for name, width, count in self.fields:
            shift -= width * count
            result[name] = (shift, width, count)
        return result

    def pack(self, values):
        word = 0
        for name, (shift, width, count) in self.positions().items():
            value = values.get(name, [0] * count if count > 1 else 0)
            items = value if count > 1 else [value]
            for index, item in enumerate(items):
                word |= (item & ((1 << width) - 1)) << (shift + index * width)
        return word

    def unpack(self, word):
        values = {}
        for name, (shift, width, count) in self.positions().items():
            items = [(word >> (shift + index * width)) & ((1 << width) - 1) for index in range(count)]
            values[name] = items if count > 1 else items[0]
        return values


CFG = Packed([
    ("doppler_window", 5), ("rate", 2), ("modulation", 1), ("diff_decode", 1), ("cpe_n", 4), ("skew_int", 4, 4),
    ("skew_frac", 2, 4), ("agc_target", 8), ("timing_gain", 4), ("cma_step", 4), ("dd_step", 4),
    ("freq_gain", 4), ("los_drop", 6), ("los_rise", 6), ("los_floor", 9), ("los_blocks", 8), ("los_return", 6),
    ("frame_miss_limit", 4), ("slip_rate_window", 4), ("slip_rate_limit", 8),
    ("bpsk_gate", 8),
])

CFG_DEFAULT = {
    "rate": 0, "modulation": 0, "diff_decode": 0, "cpe_n": 4, "skew_int": [0] * 4, "skew_frac": [0] * 4,
    "agc_target": 64, "timing_gain": 6, "cma_step": 8, "dd_step": 9, "freq_gain": 6, "los_drop": 16,
    "los_rise": 8, "los_floor": 64, "los_blocks": 16, "los_return": 16, "frame_miss_limit": 3,
    "slip_rate_window": 4, "slip_rate_limit": 8, "bpsk_gate": 64, "doppler_window": 22,
}

STATUS = Packed([
    ("link_state", 4), ("frame_locked", 1), ("fade", 1), ("clip_count", 16, 4), ("power", 9),
    ("agc_gain", 16), ("freq_offset", 24), ("doppler_rate", 24), ("coarse_freq", 24),
    ("noise_var", 16, 2), ("pilot_errors", 16, 2), ("pilot_count", 16, 2),
    ("signal_amplitude", 16, 2), ("slip_count", 16), ("frame_count", 16),
    ("quadrant_x", 2), ("quadrant_y", 2), ("pol_swap", 1), ("snr", 16, 2), ("pilot_ber", 16, 2),
    ("timestamp", 32), ("jones_valid", 1), ("jones_count", 8), ("jones", 12, 8),
])

CTRL = Packed([
    ("hold", 1), ("cold_start", 1), ("warm_start", 1), ("agc_run", 1), ("timing_run", 1),
    ("eq_run", 1), ("eq_dd", 1), ("eq_reseed", 1), ("eq_seed", 4), ("snapshot", 1),
    ("promote", 1), ("saved_age", 24), ("fft_start", 1),
    ("freq_run", 1), ("frame_run", 1), ("frame_warm", 1), ("los_threshold", 9),
])

IRQ = {"LOCK": 0, "LOCK_LOST": 1, "FADE": 2, "SIGNAL_BACK": 3, "SLIP": 4, "RESEED": 5,
       "COLD_START": 6, "COMMIT_DONE": 7, "CLIP": 8, "LOG_OVERFLOW": 9, "SLIP_RATE": 10}

LINK = {"RESET": 0, "AGC": 1, "TIMING": 2, "CMA": 3, "FFT": 4, "FREQ": 5, "DD": 6, "FRAME": 7,
        "LOCKED": 8, "FADE": 9, "MODE": 10}


def read_header(path=HEADER):
    """Every '#define NAME 0x...u' or decimal constant of the register header."""
    pattern = re.compile(r"^#define\s+(SCV_\w+)\s+(0x[0-9a-fA-F]+|\d+)u?\s*$")
    values = {}
    for line in pathlib.Path(path).read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())


async def cycles(dut, count):
    for _ in range(count):
        await FallingEdge(dut.clk)


def watchdog(dut, limit):
    async def run():
        for _ in range(limit):
            await RisingEdge(dut.clk)
        raise AssertionError(f"watchdog: test ran past {limit} cycles")
    return cocotb.start_soon(run())


class Apb:
    """APB4 requester driven and sampled on falling edges, so that every value is settled."""

    def __init__(self, dut):
        self.dut = dut
        self.idle()

    def idle(self):
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0
        self.dut.paddr.value = 0
        self.dut.pwdata.value = 0
        self.dut.pstrb.value = 0

    def setup(self, address, write, data=0, strobe=0xF):
        self.dut.psel.value = 1
        self.dut.penable.value = 0
        self.dut.pwrite.value = int(write)
        self.dut.paddr.value = address
        self.dut.pwdata.value = data if write else 0
        self.dut.pstrb.value = strobe if write else 0

    async def finish(self, limit=16):
        """Enter the access phase and wait for pready; returns (prdata, pslverr, wait states)."""
        self.dut.penable.value = 1
        for cycle in range(limit):
            await FallingEdge(self.dut.clk)
            if int(self.dut.pready.value):
                # Seen in access cycle cycle + 2, so cycle + 1 wait states went before it
                result = (int(self.dut.prdata.value), int(self.dut.pslverr.value), cycle + 1)
                await FallingEdge(self.dut.clk)
                self.idle()
                return result
        raise AssertionError("APB access never completed")

    async def transfer(self, address, write, data=0, strobe=0xF):
        await FallingEdge(self.dut.clk)
        self.setup(address, write, data, strobe)
        await FallingEdge(self.dut.clk)
        return await self.finish()

    async def write(self, address, data, strobe=0xF):
        _, error, _ = await self.transfer(address, True, data, strobe)
        return error

    async def read(self, address):
        data, error, _ = await self.transfer(address, False)
        return data, error
