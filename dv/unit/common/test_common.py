"""Unit tests of the shared modules of rtl/common against behavioral models."""

import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

STATE_RESET = 0x5A
STATE_W = 8
FLUSH_CYCLES = 4
SIGNED_N, SIGNED_W, SIGNED_LEVELS = 5, 6, 3
UNSIGNED_N, UNSIGNED_W, UNSIGNED_LEVELS = 16, 8, 5
TREE_STAGES = 2
RAM_DEPTH, RAM_WIDTH = 16, 12
RATES = (0, 1, 2)

INPUTS = ("rst_n", "rate", "snapshot", "promote", "live", "tree_valid", "signed_data", "unsigned_data",
          "two_port_write", "two_port_write_addr", "two_port_wdata", "two_port_read", "two_port_read_addr",
          "one_port_enable", "one_port_write", "one_port_addr", "one_port_wdata", "label", "quadrant",
          "agc_target")


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def label_of(quadrant):
    """Gray label b1 b0 of the QPSK point at 45 + 90 k degrees: b1 for a negative I, b0 for a negative Q."""
    angle = math.radians(45 + 90 * quadrant)
    return (int(math.cos(angle) < 0) << 1) | int(math.sin(angle) < 0)


class Models:
    """Cycle behavior of every module, stepped once per rising edge with the inputs of that cycle."""

    def __init__(self):
        self.previous_rate = None
        self.flush_left = 0
        self.held = STATE_RESET
        self.saved = STATE_RESET
        self.tree_pipe = [None] * TREE_STAGES
        self.two_port = {}
        self.two_port_rdata = None
        self.one_port = {}
        self.one_port_rdata = None

    def flushing(self, inputs):
        if not inputs["rst_n"]:
            return None
        changed = self.previous_rate is not None and inputs["rate"] != self.previous_rate
        return changed or self.flush_left > 0

    def step(self, inputs):
        reset = not inputs["rst_n"]
        changed = self.previous_rate is not None and inputs["rate"] != self.previous_rate

        # A reset loads the held rate, so a reset alone starts no drop
        if reset:
            self.flush_left = 0
        elif changed:
            self.flush_left = FLUSH_CYCLES - 1
        elif self.flush_left:
            self.flush_left -= 1
        self.previous_rate = inputs["rate"]

        # The saved copy takes the snapshot as it stood before this edge
        if reset:
            self.held = self.saved = STATE_RESET
        else:
            if inputs["promote"]:
                self.saved = self.held
            if inputs["snapshot"]:
                self.held = inputs["live"]

        sums = None
        if inputs["tree_valid"] and not reset:
            signed_sum = sum(inputs["signed_values"]) % (1 << (SIGNED_W + SIGNED_LEVELS))
            unsigned_sum = sum(inputs["unsigned_values"])
            sums = (signed_sum, unsigned_sum)
        if reset:
            self.tree_pipe = [None] * TREE_STAGES
        else:
            self.tree_pipe = [sums] + self.tree_pipe[:-1]

        # Read before write on the two-port RAM
        if inputs["two_port_read"]:
            self.two_port_rdata = self.two_port.get(inputs["two_port_read_addr"])
        if inputs["two_port_write"]:
            self.two_port[inputs["two_port_write_addr"]] = inputs["two_port_wdata"]
        if inputs["one_port_enable"]:
            if inputs["one_port_write"]:
                self.one_port[inputs["one_port_addr"]] = inputs["one_port_wdata"]
            else:
                self.one_port_rdata = self.one_port.get(inputs["one_port_addr"])


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.random = random.Random(seed)
        self.models = Models()
        self.checks = {"flushing": 0, "saved": 0, "tree": 0, "two_port": 0, "one_port": 0, "maps": 0}
        self.flush_cycles = 0
        for name in INPUTS:
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))

    def draw(self, reset=False, rate=None, collide=False):
        pick = self.random
        inputs = {
            "rst_n": int(not reset),
            "rate": rate if rate is not None else self.models.previous_rate or 0,
            "snapshot": pick.random() < 0.3,
            "promote": pick.random() < 0.3,
            "live": pick.getrandbits(STATE_W),
            "tree_valid": pick.random() < 0.7,
            "signed_values": [pick.randrange(-(1 << (SIGNED_W - 1)), 1 << (SIGNED_W - 1)) for _ in range(SIGNED_N)],
            "unsigned_values": [pick.getrandbits(UNSIGNED_W) for _ in range(UNSIGNED_N)],
            "two_port_write": pick.random() < 0.5,
            "two_port_write_addr": pick.randrange(RAM_DEPTH),
            "two_port_wdata": pick.getrandbits(RAM_WIDTH),
            "two_port_read": pick.random() < 0.6,
            "two_port_read_addr": pick.randrange(RAM_DEPTH),
            "one_port_enable": pick.random() < 0.8,
            "one_port_write": pick.random() < 0.5,
            "one_port_addr": pick.randrange(RAM_DEPTH),
            "one_port_wdata": pick.getrandbits(RAM_WIDTH),
            "label": pick.randrange(4),
            "quadrant": pick.randrange(4),
            "agc_target": pick.randrange(256),
        }
        # Read and write of one address in the same cycle
        if collide:
            inputs["two_port_read"] = inputs["two_port_write"] = 1
            inputs["two_port_read_addr"] = inputs["two_port_write_addr"]
        return inputs

    def apply(self, inputs):
        dut = self.dut
        for name in INPUTS:
            if name == "signed_data":
                dut.signed_data.value = pack(inputs["signed_values"], SIGNED_W)
            elif name == "unsigned_data":
                dut.unsigned_data.value = pack(inputs["unsigned_values"], UNSIGNED_W)
            else:
                getattr(dut, name).value = int(inputs[name])

    def check(self, inputs):
        dut = self.dut
        models = self.models

        flushing = models.flushing(inputs)
        if flushing is not None:
            assert int(dut.flushing.value) == int(flushing), f"flushing {int(dut.flushing.value)}, model {flushing}"
            self.checks["flushing"] += 1
            self.flush_cycles += int(flushing)

        assert int(dut.saved.value) == models.saved, f"saved {int(dut.saved.value):#x}, model {models.saved:#x}"
        self.checks["saved"] += 1

        expected = models.tree_pipe[-1]
        assert int(dut.signed_valid.value) == int(expected is not None)
        assert int(dut.unsigned_valid.value) == int(expected is not None)
        if expected is not None:
            assert int(dut.signed_sum.value) == expected[0], f"signed sum {int(dut.signed_sum.value)}, model {expected[0]}"
            assert int(dut.unsigned_sum.value) == expected[1]
            self.checks["tree"] += 1

        if models.two_port_rdata is not None:
            assert int(dut.two_port_rdata.value) == models.two_port_rdata
            self.checks["two_port"] += 1
        if models.one_port_rdata is not None:
            assert int(dut.one_port_rdata.value) == models.one_port_rdata
            self.checks["one_port"] += 1

        assert int(dut.label_of_quadrant.value) == label_of(inputs["quadrant"])
        assert label_of(int(dut.quadrant_of_label.value)) == inputs["label"]
        self.checks["maps"] += 1

    async def cycle(self, inputs, check=True):
        await FallingEdge(self.dut.clk)
        self.apply(inputs)
        await ReadOnly()
        if check:
            self.check(inputs)
        self.models.step(inputs)

    async def reset(self, cycles=3, rate=0):
        for _ in range(cycles):
            await self.cycle(self.draw(reset=True, rate=rate), check=False)


@cocotb.test()
async def label_maps(dut):
    """Both quadrant maps of the package over every value."""
    bench = Bench(dut, 1)
    await bench.reset()
    for value in range(4):
        inputs = bench.draw()
        inputs["label"] = inputs["quadrant"] = value
        await bench.cycle(inputs)
    assert bench.checks["maps"] == 4


def gain_shift_of(target):
    """round(log2(target^2 / 64^2)), with targets 0 and 1 both giving -12."""
    return -12 if target < 2 else round(math.log2(target * target / 4096))


@cocotb.test()
async def gain_shift_table(dut):
    """The package's gain shift over every gain target, against the rounded logarithm."""
    bench = Bench(dut, 3)
    await bench.reset()
    wrong = []
    for target in range(256):
        await FallingEdge(dut.clk)
        dut.agc_target.value = target
        await ReadOnly()
        shown = dut.target_shift.value.to_signed()
        if shown != gain_shift_of(target):
            wrong.append((target, shown, gain_shift_of(target)))
    assert not wrong, f"target, shift, expected: {wrong[:8]}"


@cocotb.test()
async def rate_flush_windows(dut):
    """A change opens a window of FLUSH_CYCLES cycles, a change inside it restarts it, and a reset that
    loads a new rate opens none."""
    bench = Bench(dut, 2)
    await bench.reset(rate=1)
    schedule = [1] * 6 + [2] * 8 + [0, 0, 1] + [1] * 8 + [2] * 2 + [0] * 9
    for rate in schedule:
        await bench.cycle(bench.draw(rate=rate))
    windows = bench.flush_cycles
    assert windows > 0

    # Reset with a new rate, then hold it: no drop after the release
    await bench.reset(rate=2)
    bench.flush_cycles = 0
    for _ in range(8):
        await bench.cycle(bench.draw(rate=2))
    assert bench.flush_cycles == 0, "a reset alone started a drop"

    # Random rates
    for _ in range(400):
        rate = bench.random.choice(RATES) if bench.random.random() < 0.1 else None
        await bench.cycle(bench.draw(rate=rate))
    dut._log.info("flush checks %d", bench.checks["flushing"])


@cocotb.test()
async def saved_state_snapshot_and_promote(dut):
    """Random snapshots and promotions, both in one cycle among them, and a reset in the middle."""
    bench = Bench(dut, 3)
    await bench.reset()
    for cycle in range(600):
        if cycle == 300:
            await bench.reset(cycles=2)
        inputs = bench.draw()
        if cycle % 17 == 0:
            inputs["snapshot"] = inputs["promote"] = True
        await bench.cycle(inputs)
    assert bench.checks["saved"] >= 600


@cocotb.test()
async def sum_trees_random(dut):
    """Signed and unsigned trees on random blocks, full-scale blocks and a reset with blocks in flight."""
    bench = Bench(dut, 4)
    await bench.reset()
    for cycle in range(800):
        inputs = bench.draw()
        if cycle % 50 == 0:
            inputs["signed_values"] = [-(1 << (SIGNED_W - 1))] * SIGNED_N
            inputs["unsigned_values"] = [(1 << UNSIGNED_W) - 1] * UNSIGNED_N
            inputs["tree_valid"] = True
        if cycle == 400:
            inputs["tree_valid"] = True
            await bench.cycle(inputs)
            await bench.reset(cycles=1)
            continue
        await bench.cycle(inputs)
    assert bench.checks["tree"] > 400


@cocotb.test()
async def rams_random(dut):
    """Both RAM wrappers under random traffic, with reads of the address written in the same cycle."""
    bench = Bench(dut, 5)
    await bench.reset()
    for cycle in range(1500):
        await bench.cycle(bench.draw(collide=cycle % 7 == 0))
    assert bench.checks["two_port"] > 500 and bench.checks["one_port"] > 500
