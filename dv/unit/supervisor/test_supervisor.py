"""Supervisor tests against its cycle model, with the register block in front of it."""

import copy
import os
import random
import sys

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "regs"))
from scv_testlib import CFG, CFG_DEFAULT, CTRL, Apb, cycles, start_clock, watchdog  # noqa: E402
from supervisor_model import LINK, NAME, SupervisorModel  # noqa: E402

INPUTS = ["power_valid", "power", "agc_settled", "timing_locked", "cma_converged", "eq_singular",
          "eq_false_lock", "freq_locked", "fft_done", "frame_locked", "frame_boundary", "lock_lost",
          "slip_event"]
CFG_LOOP = 0x028
CFG_MODE = 0x020
CFG_LOS = 0x02C
CONTROL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
ACTIVE_LOOP = 0x048
ACTIVE_MODE = 0x040


class Bench:
    """Drives the status inputs each cycle and checks every output against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.apb = Apb(dut)
        self.inputs = {name: 0 for name in INPUTS}
        self.inputs.update(power_valid=1, power=160)
        self.rst_n = 0
        self.preset_n = 0
        self.model = SupervisorModel(CFG_DEFAULT, fft_present=bool(int(dut.fft_present.value)))
        self.synced = False
        self.checked = 0
        self.trace = []

    def start(self):
        self.dut.rst_n.value = 0
        self.dut.preset_n.value = 0
        start_clock(self.dut)
        cocotb.start_soon(self.drive())
        cocotb.start_soon(self.check())

    async def drive(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.dut.rst_n.value = self.rst_n
            self.dut.preset_n.value = self.preset_n
            for name, value in self.inputs.items():
                getattr(self.dut, name).value = value
            # Boundaries are one-cycle pulses
            self.inputs["frame_boundary"] = 0
            self.inputs["lock_lost"] = 0

    async def check(self):
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            dut = self.dut
            if self.synced:
                got = {
                    "state": NAME.get(int(dut.link_state.value), "?"),
                    "fade": int(dut.fade.value),
                    "fade_detect": int(dut.fade_detect.value),
                    "events": int(dut.sup_event.value),
                    "ctrl": CTRL.unpack(int(dut.ctrl.value)),
                    "active": CFG.unpack(int(dut.cfg.value)),
                    "pending": int(dut.commit_pending.value),
                }
                model = self.model
                want = {
                    "state": model.state, "fade": model.fade, "fade_detect": model.fade,
                    "events": model.events, "ctrl": model.ctrl, "active": model.active,
                    "pending": model.pending,
                }
                for key in want:
                    assert got[key] == want[key], (
                        f"cycle {self.checked}: {key} is {got[key]}, model {want[key]}")
                self.checked += 1
            ins = {name: int(getattr(dut, name).value) for name in INPUTS}
            ins["rst_n"] = int(dut.rst_n.value)
            ins["commit"] = int(dut.u_regs.commit.value)
            ins["shadow"] = CFG.unpack(int(dut.u_regs.shadow.value))
            self.model.step(ins)
            if not ins["rst_n"]:
                self.synced = True

    def state(self):
        return self.model.state

    async def until(self, state, limit=10000):
        for _ in range(limit):
            if self.model.state == state:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"state {state} not reached, at {self.model.state}")

    async def reset(self):
        self.rst_n = 0
        self.preset_n = 0
        await cycles(self.dut, 4)
        self.rst_n = 1
        self.preset_n = 1
        await cycles(self.dut, 2)

    async def acquire(self, rng=None):
        """Walk the cold-start sequence to lock, each condition after a short delay."""
        rng = rng or random.Random(1)
        for state, flag in (("AGC", "agc_settled"), ("TIMING", "timing_locked"),
                            ("CMA", "cma_converged"), ("FREQ", "freq_locked")):
            await self.until(state)
            await cycles(self.dut, rng.randrange(1, 40))
            self.inputs[flag] = 1
        await self.until("FRAME")
        await cycles(self.dut, rng.randrange(1, 60))
        self.inputs["frame_locked"] = 1
        await self.until("LOCKED")

    def clear_status(self):
        for name in ("agc_settled", "timing_locked", "cma_converged", "freq_locked", "frame_locked",
                     "eq_singular", "eq_false_lock"):
            self.inputs[name] = 0


async def new_bench(dut, limit=60000):
    watchdog(dut, limit)
    bench = Bench(dut)
    bench.start()
    await bench.reset()
    return bench


@cocotb.test()
async def cold_start_to_lock(dut):
    """The full sequence with the loops that each state runs, then lock."""
    bench = await new_bench(dut)
    assert CTRL.unpack(int(dut.ctrl.value))["cold_start"] in (0, 1)
    visited = []
    for seed in range(3):
        bench.clear_status()
        await bench.acquire(random.Random(seed))
        visited.append(bench.state())
        bench.clear_status()
        bench.inputs["frame_locked"] = 1
        bench.inputs["lock_lost"] = 1
        await cycles(dut, 2)
        assert bench.state() == "AGC"
    assert visited == ["LOCKED"] * 3
    assert bench.checked > 100


@cocotb.test()
async def timeouts_restart(dut):
    """Each state that times out restarts cold; the equalizer states try four start matrices."""
    bench = await new_bench(dut, 200000)

    # AGC, timing and frequency time out into a cold start
    def cold_start():
        return CTRL.unpack(int(dut.ctrl.value))["cold_start"]

    while not cold_start():
        await cycles(dut, 1)
    spent = 0
    while True:
        await cycles(dut, 1)
        spent += 1
        if cold_start():
            break
    assert spent == 192, f"AGC timed out after {spent} cycles"
    for flags, state, budget in ((["agc_settled"], "TIMING", 2048),
                                 (["agc_settled", "timing_locked", "cma_converged"], "FREQ", 896)):
        bench.clear_status()
        await bench.until("AGC")
        for flag in flags:
            bench.inputs[flag] = 1
        await bench.until(state)
        spent = 0
        while bench.state() == state:
            await cycles(dut, 1)
            spent += 1
        assert bench.state() == "AGC", f"{state} left for {bench.state()}"
        assert spent == budget, f"{state} timed out after {spent} cycles"

    # CMA: three re-seeds, then a cold start
    bench.clear_status()
    await bench.until("AGC")
    bench.inputs.update(agc_settled=1, timing_locked=1)
    seeds = []
    await bench.until("CMA")
    while bench.state() in ("CMA", "TIMING"):
        await cycles(dut, 1)
        ctrl = CTRL.unpack(int(dut.ctrl.value))
        if ctrl["eq_reseed"]:
            seeds.append(ctrl["eq_seed"])
    assert seeds == [1, 2, 3] and bench.state() == "AGC"

    # Frame search timing out counts as a false lock
    bench.clear_status()
    await bench.until("AGC")
    bench.inputs.update(agc_settled=1, timing_locked=1, cma_converged=1, freq_locked=1)
    await bench.until("FRAME")
    await bench.until("CMA", 700)
    await bench.until("FRAME", 2000)

    # A singular equalizer in the DD state re-seeds at once
    bench.clear_status()
    await bench.until("AGC", 4000)
    bench.inputs.update(agc_settled=1, timing_locked=1, cma_converged=1, freq_locked=1)
    await bench.until("DD")
    bench.inputs["eq_singular"] = 1
    await cycles(dut, 2)
    assert bench.state() == "CMA"
    bench.inputs["eq_singular"] = 0


@cocotb.test()
async def commit_rules(dut):
    """Commit at the frame boundary in lock, at once without lock, and what a commit takes."""
    bench = await new_bench(dut, 100000)
    apb = bench.apb
    await bench.acquire()

    # In lock: applied at the next boundary, with the values of the commit
    await apb.write(CFG_LOOP, 0x00123456)
    await apb.write(CONTROL, 1)
    await cycles(dut, 2)
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 1, "commit not pending"
    await apb.write(CFG_LOOP, 0x00654321)
    await cycles(dut, 30)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00698640, "applied before the frame boundary"
    bench.inputs["frame_boundary"] = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00123456, "shadow write after the commit applied"
    assert bench.state() == "LOCKED"

    # A second commit while one is pending replaces it
    await apb.write(CFG_LOOP, 0x00111111)
    await apb.write(CONTROL, 1)
    await apb.write(CFG_LOOP, 0x00222222)
    await apb.write(CONTROL, 1)
    bench.inputs["frame_boundary"] = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00222222

    # A register reset while a commit is pending changes nothing that the commit applies
    await apb.write(CFG_LOOP, 0x00333333)
    await apb.write(CONTROL, 1)
    bench.preset_n = 0
    await cycles(dut, 3)
    bench.preset_n = 1
    await cycles(dut, 2)
    assert (await apb.read(CFG_LOOP))[0] == 0x00698640, "shadow not back to reset"
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00222222, "preset_n changed the running mode"
    assert bench.state() == "LOCKED"
    bench.inputs["frame_boundary"] = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00333333, "pending set lost by preset_n"

    # Rate change in lock: cold start in the new mode after the boundary
    await apb.write(CFG_MODE, 0x00003401)
    await apb.write(CONTROL, 1)
    await cycles(dut, 10)
    assert bench.state() == "LOCKED"
    bench.inputs["frame_boundary"] = 1
    await cycles(dut, 2)
    assert bench.state() == "MODE"
    await bench.until("AGC", 20)
    assert (await apb.read(ACTIVE_MODE))[0] == 0x3401

    # Without frame lock a commit applies at once
    bench.clear_status()
    await apb.write(CFG_MODE, 0x00003400)
    await apb.write(CONTROL, 1)
    await cycles(dut, 2)
    assert (await apb.read(ACTIVE_MODE))[0] == 0x3400
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 0


@cocotb.test()
async def datapath_reset_alone(dut):
    """rst_n alone: cold state, active configuration from the shadow, registers untouched."""
    bench = await new_bench(dut, 100000)
    apb = bench.apb
    await apb.write(0x014, 0x7FF)
    await bench.acquire()
    await apb.write(CFG_LOOP, 0x00445566)
    await cycles(dut, 2)
    status_before = (await apb.read(IRQ_STATUS))[0]
    assert status_before & 1, "lock cause missing"
    bench.rst_n = 0
    bench.clear_status()
    await cycles(dut, 3)
    bench.rst_n = 1
    trace = []
    for _ in range(5):
        await ReadOnly()
        trace.append((int(dut.rst_n.value), NAME[int(dut.link_state.value)]))
        await FallingEdge(dut.clk)
    released = [state for level, state in trace if level]
    assert released[:2] == ["RESET", "AGC"], f"states after rst_n release: {trace}"
    await cycles(dut, 1)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00445566, "active not loaded from the shadow"
    assert (await apb.read(CFG_LOOP))[0] == 0x00445566
    assert (await apb.read(IRQ_STATUS))[0] & status_before == status_before
    assert int(dut.irq.value) == 1

    # A commit written while rst_n is low is not kept, the load at release takes the shadow
    bench.rst_n = 0
    await cycles(dut, 2)
    await apb.write(CFG_LOOP, 0x00778899)
    await apb.write(CONTROL, 1)
    bench.rst_n = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00778899
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 0


@cocotb.test()
async def loss_of_signal(dut):
    """Fade after the set number of low blocks, hold of every loop, return and the new reference."""
    bench = await new_bench(dut, 100000)
    apb = bench.apb

    # Fade during the cold start is measured against the floor
    await bench.until("AGC")
    bench.inputs["power"] = 60
    await bench.until("FADE", 40)
    assert int(dut.fade_detect.value) == 1
    ctrl = CTRL.unpack(int(dut.ctrl.value))
    assert ctrl["hold"] == 1 and ctrl["agc_run"] == 1 and ctrl["timing_run"] == 0
    bench.inputs["power"] = 66
    await cycles(dut, 20)
    assert bench.state() == "FADE", "returned below min plus rise"
    bench.inputs["power"] = 68
    await bench.until("AGC", 10)
    assert int(dut.fade_detect.value) == 0

    # Lock, fade against the reference, weaker return
    bench.inputs["power"] = 160
    await bench.acquire()
    await cycles(dut, 50)
    assert CTRL.unpack(int(dut.ctrl.value))["los_threshold"] == 144
    # One step down moves the filtered reference below 160 at once (160 - 1/16 in its fraction)
    bench.inputs["power"] = 159
    await cycles(dut, 3)
    assert CTRL.unpack(int(dut.ctrl.value))["los_threshold"] == 143
    bench.inputs["power"] = 150
    await cycles(dut, 40)
    assert bench.state() == "LOCKED", "fade inside the drop"
    bench.inputs["power"] = 110
    await bench.until("FADE", 40)
    ctrl = CTRL.unpack(int(dut.ctrl.value))
    assert ctrl["frame_run"] == 1 and ctrl["hold"] == 1
    bench.inputs["power"] = 40
    await cycles(dut, 10)
    # Return 7 dB below the old level (37 steps of 1/16 in log2)
    bench.inputs["power"] = 123
    await bench.until("AGC", 10)
    bench.clear_status()
    await cycles(dut, 3)
    assert CTRL.unpack(int(dut.ctrl.value))["los_threshold"] == 107, "returned power not the reference"
    bench.inputs["power"] = 130
    await cycles(dut, 3)
    assert CTRL.unpack(int(dut.ctrl.value))["los_threshold"] == 114, "reference not tracked up"
    bench.inputs["power"] = 125
    await cycles(dut, 3)
    assert CTRL.unpack(int(dut.ctrl.value))["los_threshold"] == 114, "reference tracked down before lock"

    # Full-scale clipped burst reads as full power, never as a fade
    bench.inputs["power"] = 224
    await cycles(dut, 40)
    assert bench.state() != "FADE"
    assert (await apb.read(IRQ_STATUS))[0] & 0xC == 0xC


@cocotb.test()
async def random_stimulus(dut):
    """Random status inputs, commits and resets, every cycle against the model."""
    bench = await new_bench(dut, 200000)
    rng = random.Random(7)
    apb = bench.apb
    for _ in range(400):
        choice = rng.random()
        if choice < 0.5:
            name = rng.choice(INPUTS[2:])
            bench.inputs[name] = rng.getrandbits(1)
        elif choice < 0.7:
            bench.inputs["power"] = rng.choice([30, 60, 100, 140, 160, 200, 224])
        elif choice < 0.8:
            await apb.write(rng.choice([CFG_LOOP, CFG_MODE, CFG_LOS]), rng.getrandbits(32))
        elif choice < 0.9:
            await apb.write(CONTROL, 1)
        elif choice < 0.93:
            bench.preset_n = 0
            await cycles(dut, rng.randrange(2, 4))
            bench.preset_n = 1
        elif choice < 0.95:
            bench.rst_n = 0
            await cycles(dut, rng.randrange(2, 4))
            bench.rst_n = 1
        await cycles(dut, rng.randrange(1, 30))
    assert bench.checked > 3000


@cocotb.test()
async def fft_state(dut):
    """The FFT search runs only where the frequency estimator has one, with its own timeout."""
    bench = await new_bench(dut, 40000)
    present = bool(int(dut.fft_present.value))
    bench.inputs.update(agc_settled=1, timing_locked=1)
    await bench.until("CMA")
    await cycles(dut, 5)
    bench.inputs["cma_converged"] = 1
    starts = 0
    for _ in range(4):
        await cycles(dut, 1)
        starts += CTRL.unpack(int(dut.ctrl.value))["fft_start"]
    if not present:
        assert bench.state() == "FREQ" and starts == 0, "FFT state entered without an FFT"
        return
    assert bench.state() == "FFT" and starts == 1
    spent = 0
    while bench.state() == "FFT":
        await cycles(dut, 1)
        spent += 1
    assert bench.state() == "AGC" and 2040 <= spent <= 2048, f"FFT timeout after {spent} cycles"
    await bench.until("FFT", 100)
    await cycles(dut, 50)
    bench.inputs["fft_done"] = 1
    await cycles(dut, 3)
    assert bench.state() == "FREQ"
