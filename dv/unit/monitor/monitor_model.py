"""Models of the monitor's readouts, histograms and logs, from its specification section."""

import math

from noise_model import rotate_back

LOG_TABLE = [round(64 * math.log2(1 + k / 64)) for k in range(64)]
CONST_BINS = 1024
CORR_BINS = 256
SWEEP_CYCLES = 1024
LOG_DEPTH = 64
PILOT_WINDOW = 4096
HIST_LATENCY = 6


def log2_64(value):
    """log2 with six fraction bits: leading-one position and a table of the six bits below it."""
    position = value.bit_length() - 1
    mantissa = ((value << (15 - position)) >> 9) & 0x3F
    return position * 64 + LOG_TABLE[mantissa]


def snr_readout(amplitude, noise_var):
    """SNR per component in 1/16 dB, as a 16-bit two's complement word."""
    if amplitude == 0:
        return 0
    if noise_var == 0:
        return 0x7FFF
    diff = 2 * log2_64(amplitude) - log2_64(noise_var) - 768
    return ((diff * 49321 + 32768) >> 16) & 0xFFFF


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def constellation_index(value):
    return min(max(value >> 4, -16), 15) + 16


def bins(re, im, phase, bpsk):
    """Constellation and correlation bins of one sample, from its symbol and phase estimate."""
    x, y = rotate_back(re, im, phase)
    constellation = constellation_index(y) * 32 + constellation_index(x)
    correlation = 2 * abs(x) if bpsk else abs(x) + abs(y)
    return constellation, min(correlation >> 2, CORR_BINS - 1)


class PilotWindow:
    """Pilot errors of the last window of at least PILOT_WINDOW judged pilots."""

    def __init__(self):
        self.pilots = self.errors = 0
        self.value = 0

    def block(self, pilots, errors):
        self.pilots += pilots
        self.errors += errors
        if self.pilots >= PILOT_WINDOW:
            self.value = self.errors
            self.pilots = self.errors = 0


class HistogramModel:
    """Bin counts from the updates presented to the histograms, cycle by cycle."""

    def __init__(self):
        self.constellation = [0] * CONST_BINS
        self.correlation = [0] * CORR_BINS
        self.samples = 0

    def update(self, constellation, correlation):
        self.constellation[constellation] = min(self.constellation[constellation] + 1, 0xFFFFFFFF)
        self.correlation[correlation] = min(self.correlation[correlation] + 1, 0xFFFFFFFF)
        self.samples = min(self.samples + 1, 0xFFFFFFFF)

    def clear(self):
        self.__init__()


class LogModel:
    """One log: a run of event cycles is one entry (start time, length), newest dropped when full."""

    def __init__(self):
        self.entries = []
        self.overflow = False
        self.in_run = False
        self.start = 0
        self.length = 0

    def cycle(self, active, time):
        """One cycle of the event input; returns True when an entry was dropped."""
        dropped = False
        if self.in_run and not active:
            if len(self.entries) < LOG_DEPTH:
                self.entries.append((self.start, self.length))
            else:
                self.overflow = True
                dropped = True
        if active and not self.in_run:
            self.start, self.length = time & 0xFFFFFFFF, 1
        elif active:
            self.length = min(self.length + 1, 0xFFFFFFFF)
        self.in_run = active
        return dropped
