"""Top-level testbench parts: clock and resets, ADC driver, output monitors, edge watcher, APB driver, watchdog,
scoreboard."""

import os
import pathlib
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

ROOT = pathlib.Path(os.environ.get("SCV_ROOT", pathlib.Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(ROOT / "dv" / "model"))
import channel  # noqa: E402
import fec  # noqa: E402
import frame  # noqa: E402
import receiver  # noqa: E402

CLOCK_PERIOD_PS = 2084
# simulation time of the last rst_n release, for acquisition times
release = {"ps": None}


def adc_par(dut):
    return len(dut.adc_data) // (4 * 8)


def out_lanes(dut):
    return len(dut.out_x_erasure)


def timeout_cycles(default):
    return int(os.environ.get("SCV_TIMEOUT_CYCLES", default))


class Watchdog:
    """Fails the test when it runs past its cycle budget."""

    def __init__(self, dut, cycles, name="test"):
        self.dut = dut
        self.cycles = cycles
        self.name = name
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        await ClockCycles(self.dut.clk, self.cycles)
        raise AssertionError(f"{self.name}: watchdog expired after {self.cycles} cycles")

    def stop(self):
        self.task.cancel()


async def start(dut, watchdog_cycles, release_datapath=True):
    """Clock, idle inputs, both resets for 8 cycles (rst_n stays low unless release_datapath). Returns the watchdog."""
    # Resets are driven before the first rising edge, which the clock gives half a period in. The
    # inputs start from random values, and a checker samples its properties from the first edge on.
    dut.rst_n.value = 0
    dut.preset_n.value = 0
    dut.adc_valid.value = 0
    dut.adc_data.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    dut.pprot.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
    watchdog = Watchdog(dut, timeout_cycles(watchdog_cycles))
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    dut.rst_n.value = int(release_datapath)
    dut.preset_n.value = 1
    if release_datapath:
        release["ps"] = get_sim_time("ps")
    return watchdog


def cycles_since_release(time_ps):
    return round((time_ps - release["ps"]) / CLOCK_PERIOD_PS)


def pack_codes(codes):
    """ADC codes (4, ADC_PAR) to the packed [lane][sample][bit] value."""
    return int.from_bytes(np.ascontiguousarray(codes).astype(np.int8).tobytes(), "little")


class AdcDriver:
    """Drives one block of channel samples per cycle, valid-only, from a falling edge to the next."""

    def __init__(self, dut, link, batch=128):
        self.dut = dut
        self.link = link
        self.par = adc_par(dut)
        self.batch = batch
        self.pending = np.zeros((0, 4, self.par), dtype=np.int8)
        self.sent = []
        self.enabled = True
        self.cycles = 0
        self.first_time = None
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task:
            self.task.cancel()
        self.dut.adc_valid.value = 0

    def time_of_cycle(self, cycle):
        """Simulation time (ps) at which ADC block number cycle is driven; the driver never pauses."""
        return self.first_time + cycle * CLOCK_PERIOD_PS

    def codes(self):
        """Every code driven so far, shape (4, samples)."""
        if not self.sent:
            return np.zeros((4, 0), dtype=np.int8)
        blocks = np.concatenate(self.sent, axis=0)
        return blocks.transpose(1, 0, 2).reshape(4, -1)

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            if not self.enabled:
                self.dut.adc_valid.value = 0
                continue
            if len(self.pending) == 0:
                self.pending = self.link.cycles(self.batch, self.par)
                self.sent.append(self.pending)
            block = self.pending[0]
            self.pending = self.pending[1:]
            self.dut.adc_data.value = pack_codes(block)
            self.dut.adc_valid.value = 1
            if self.first_time is None:
                self.first_time = get_sim_time("ps")
            self.cycles += 1


class OutputMonitor:
    """Samples one polarization's output at every falling edge and feeds the FEC-side model."""

    def __init__(self, dut, polarization, transmitted, modulation="qpsk", labels=None):
        self.dut = dut
        self.polarization = polarization
        prefix = "out_x_" if polarization == 0 else "out_y_"
        self.valid = getattr(dut, prefix + "valid")
        self.frame_start = getattr(dut, prefix + "frame_start")
        self.erasure = getattr(dut, prefix + "erasure")
        self.llr = getattr(dut, prefix + "llr")
        self.lanes = out_lanes(dut)
        self.fec = fec.FecModel(polarization, self.lanes, transmitted, modulation, labels)
        self.words = 0
        self.frame_starts = []
        self.frame_start_times = []
        self.unknown = 0
        self.cycle = 0
        self.record = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            valid = self.valid.value
            if not valid.is_resolvable:
                if int(self.dut.rst_n.value) == 1:
                    self.unknown += 1
                continue
            if not int(valid):
                continue
            start_value = self.frame_start.value
            erasure_value = self.erasure.value
            llr_value = self.llr.value
            if not (start_value.is_resolvable and erasure_value.is_resolvable and llr_value.is_resolvable):
                self.unknown += 1
                continue
            now = get_sim_time("ps")
            word = fec.Word(bool(int(start_value)), fec.unpack_bits(int(erasure_value), self.lanes),
                            fec.unpack_word(int(llr_value), self.lanes), now)
            if word.frame_start:
                self.frame_starts.append(self.cycle)
                self.frame_start_times.append(now)
            if self.record is not None:
                self.record.append(word)
            self.words += 1
            self.fec.push(word)

    def stop(self):
        self.task.cancel()


class EdgeWatch:
    """Stamps of the rising edges of a one-bit output, sampled at every falling edge. An unknown level
    counts as low. The stamp is the simulation time in ps unless a stamp function is given."""

    def __init__(self, dut, signal, stamp=None):
        self.dut = dut
        self.signal = signal
        self.stamp = stamp or (lambda: get_sim_time("ps"))
        self.rises = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        last = 0
        while True:
            await FallingEdge(self.dut.clk)
            value = self.signal.value
            level = int(value) if value.is_resolvable else 0
            if level and not last:
                self.rises.append(self.stamp())
            last = level

    def stop(self):
        self.task.cancel()


class Apb:
    """APB4 master on the falling edge: setup, access, wait for pready. Each transfer also returns the
    stamp of its first access cycle, the simulation time in ps unless a stamp function is given."""

    def __init__(self, dut, limit=64, stamp=None):
        self.dut = dut
        self.limit = limit
        self.stamp = stamp or (lambda: get_sim_time("ps"))

    async def transfer(self, address, write, data=0, strobe=0xF, immediate=False):
        """Returns the access stamp, the read data (0 for a write or an error with unknown data) and pslverr."""
        dut = self.dut
        if not immediate:
            await FallingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strobe if write else 0
        dut.pprot.value = 0
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        access = self.stamp()
        for _ in range(self.limit):
            await RisingEdge(dut.clk)
            if dut.pready.value.is_resolvable and int(dut.pready.value):
                break
        else:
            raise AssertionError(f"APB access to 0x{address:04x} got no pready in {self.limit} cycles")
        read = dut.prdata.value
        error = dut.pslverr.value
        if not error.is_resolvable:
            raise AssertionError(f"APB access to 0x{address:04x}: pslverr unknown")
        await FallingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        if not write and not read.is_resolvable and not int(error):
            raise AssertionError(f"APB read of 0x{address:04x} returned unknown bits {read}")
        return access, (int(read) if read.is_resolvable else 0), bool(int(error))

    async def timed(self, address, write=False, data=0, immediate=False):
        return await self.transfer(address, write, data, immediate=immediate)

    async def read(self, address, immediate=False):
        """immediate: start the setup phase at this falling edge, for an access in the very next cycle."""
        _, value, error = await self.transfer(address, False, immediate=immediate)
        return value, error

    async def write(self, address, data, strobe=0xF, immediate=False):
        _, _, error = await self.transfer(address, True, data, strobe, immediate)
        return error


class Scoreboard:
    """Output monitors of both polarizations, scored against the transmitted frames."""

    def __init__(self, dut, source, modulation="qpsk"):
        self.source = source
        self.monitors = [OutputMonitor(dut, pol, per_polarization(source), modulation, source.labels)
                         for pol in range(2)]

    def score(self):
        total = fec.Score()
        for monitor in self.monitors:
            total.add(monitor.fec.score)
        return total

    def report(self, log):
        for monitor in self.monitors:
            s = monitor.fec.score
            log.info("pol %d: %d frames, %d bits, %d errors (BER %.3g), %d erased of %d, %d rotated, %d swapped and "
                     "%d slipped spans, %d violations", monitor.polarization, s.frames, s.bits, s.bit_errors, s.ber,
                     s.erased_symbols, s.payload_symbols, s.rotated_spans, s.swapped_spans, s.slipped_spans,
                     len(s.violations))
            for violation in s.violations[:10]:
                log.error(violation)


class _PerPolarization:
    """View of the source's frames as a list indexed by frame then polarization, growing with the source."""

    def __init__(self, source):
        self.source = source

    def __len__(self):
        return len(self.source.frames)

    def __getitem__(self, index):
        return self.source.frames[index]


def per_polarization(source):
    return _PerPolarization(source)


def model_scores(codes, receiver_config, source, modulation="qpsk", lanes=64):
    model = receiver.ReceiverModel(receiver_config)
    frames_out = model.run(codes)
    return receiver.score(frames_out, source.frames, modulation, lanes), model.log
