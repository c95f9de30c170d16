"""Supervisor tests against its cycle model, with the register block in front of it."""

import copy
import os
import random
import sys

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "regs"))
from scv_testlib import CFG, CFG_DEFAULT, CTRL, IRQ, Apb, cycles, start_clock, watchdog  # noqa: E402
from supervisor_model import LINK, NAME, SupervisorModel  # noqa: E402

INPUTS = ["power_valid", "power", "power_sat", "agc_settled", "timing_locked", "cma_converged",
          "eq_singular", "eq_false_lock", "freq_locked", "fft_done", "frame_locked", "frame_boundary",
          "lock_lost", "slip_event"]
CFG_LOOP = 0x028
CFG_MODE = 0x020
CFG_LOS = 0x02C
CONTROL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
CFG_LOOP_RESET = 0x00698640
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
        self.shift = int(dut.timeout_shift.value)
        self.model = SupervisorModel(CFG_DEFAULT, fft_present=bool(int(dut.fft_present.value)),
                                     timeout_shift=self.shift)
        self.synced = False
        self.checked = 0
        self.trace = []
        self.boundary_on_commit = False
        self.log = None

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
            # Raise a boundary in the cycle in which the supervisor sees a commit pulse
            if self.boundary_on_commit and int(self.dut.u_regs.commit.value):
                self.inputs["frame_boundary"] = 1
                self.boundary_on_commit = False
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
                if self.log is not None:
                    got["boundary"] = int(dut.frame_boundary.value)
                    got["frame_locked"] = int(dut.frame_locked.value)
                    self.log.append(got)
            ins = {name: int(getattr(dut, name).value) for name in INPUTS}
            ins["rst_n"] = int(dut.rst_n.value)
            ins["preset_n"] = int(dut.preset_n.value)
            ins["commit"] = int(dut.u_regs.commit.value)
            ins["shadow"] = CFG.unpack(int(dut.u_regs.shadow.value))
            self.model.step(ins)
            if not ins["rst_n"]:
                self.synced = True

    def state(self):
        return self.model.state

    def ctrl(self):
        return CTRL.unpack(int(self.dut.ctrl.value))

    def threshold(self):
        return self.ctrl()["los_threshold"]

    async def boundary(self):
        """One frame_boundary pulse, seen by the supervisor at the next edge."""
        self.inputs["frame_boundary"] = 1
        await cycles(self.dut, 1)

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
    await bench.until("AGC", 20 + bench.model.drain)
    assert (await apb.read(ACTIVE_MODE))[0] == 0x3401

    # Without frame lock and with no frame left at the output, a commit applies at once
    bench.clear_status()
    await cycles(dut, 2 * bench.model.frame_cycles + bench.model.drain)
    await apb.write(CFG_MODE, 0x00003400)
    await apb.write(CONTROL, 1)
    await cycles(dut, 2)
    assert (await apb.read(ACTIVE_MODE))[0] == 0x3400
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 0


@cocotb.test()
async def datapath_reset_alone(dut):
    """rst_n alone: cold state, active configuration from the committed set, registers untouched."""
    bench = await new_bench(dut, 100000)
    apb = bench.apb
    await apb.write(0x014, 0x7FF)
    await bench.acquire()
    await apb.write(CFG_LOOP, 0x00445566)
    await apb.write(CONTROL, 1)
    await apb.write(CFG_LOOP, 0x00998877)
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
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00445566, "active not loaded from the committed set"
    assert (await apb.read(CFG_LOOP))[0] == 0x00998877
    assert (await apb.read(IRQ_STATUS))[0] & status_before == status_before
    assert int(dut.irq.value) == 1

    # A commit written while rst_n is low ends with an error, the release loads the older set
    bench.rst_n = 0
    await cycles(dut, 2)
    await apb.write(CFG_LOOP, 0x00778899)
    assert await apb.write(CONTROL, 1) == 1, "commit accepted while rst_n low"
    bench.rst_n = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00445566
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
    # From the return until lock the reference follows the power slowly, both ways
    bench.inputs["power"] = 130
    await cycles(dut, 6)
    assert 107 < bench.threshold() < 113, "reference not filtered after the return"
    await cycles(dut, 80)
    assert bench.threshold() == 113, "reference did not settle on the returned power"
    bench.inputs["power"] = 125
    await cycles(dut, 80)
    assert bench.threshold() == 109, "reference not tracked down before lock"

    # Full-scale clipped burst reads as full power, never as a fade
    bench.inputs["power"] = 224
    bench.inputs["power_sat"] = 1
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


def first(log, predicate, start=0):
    return next(index for index in range(start, len(log)) if predicate(log[index]))


def events(log, cause):
    return sum(entry["events"] >> IRQ[cause] & 1 for entry in log)


async def lock_with_boundary(dut):
    bench = await new_bench(dut, 100000)
    await bench.acquire()
    await bench.boundary()
    await cycles(dut, 2)
    return bench


@cocotb.test()
async def commit_meets_boundary(dut):
    """A second commit replaces the first, and a commit that meets the boundary load waits."""
    bench = await lock_with_boundary(dut)
    apb = bench.apb
    bench.log = []
    await apb.write(CFG_LOOP, 0x00111111)
    await apb.write(CONTROL, 1)
    await apb.write(CFG_LOOP, 0x00222222)
    await apb.write(CONTROL, 1)
    assert (await apb.read(ACTIVE_LOOP))[0] == CFG_LOOP_RESET, "applied before the boundary"

    # The supervisor sees the third commit in the cycle of the boundary
    await apb.write(CFG_LOOP, 0x00333333)
    bench.boundary_on_commit = True
    await apb.write(CONTROL, 1)
    await cycles(dut, 2)
    assert not bench.boundary_on_commit, "boundary not raised with the commit"
    hit = first(bench.log, lambda entry: entry["boundary"])
    assert bench.log[hit + 1]["pending"] == 1, "commit that met the boundary was not kept"
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00222222, "older pending set not applied"
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 1
    await bench.boundary()
    await cycles(dut, 2)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00333333
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 0
    assert events(bench.log, "COMMIT_DONE") == 2


@cocotb.test()
async def commit_and_resets(dut):
    """Commits against rst_n and preset_n: pending, refused, first cycle after each reset."""
    bench = await lock_with_boundary(dut)
    apb = bench.apb

    async def datapath_reset():
        bench.rst_n = 0
        await cycles(dut, 3)
        bench.rst_n = 1
        await cycles(dut, 3)

    # rst_n while a commit is pending: the release loads it from the committed set
    await apb.write(CFG_LOOP, 0x00123456)
    await apb.write(CONTROL, 1)
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 1
    bench.clear_status()
    await datapath_reset()
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00123456, "pending commit lost by rst_n"
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 0

    # A commit while rst_n is low ends with an error and is never applied
    bench.rst_n = 0
    await apb.write(CFG_LOOP, 0x00654321)
    assert await apb.write(CONTROL, 1) == 1, "commit accepted while rst_n low"
    bench.rst_n = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00123456
    await cycles(dut, 300)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00123456, "refused commit applied later"

    # A commit in the first cycle after rst_n is taken, and without lock it applies at once
    bench.rst_n = 0
    await cycles(dut, 3)
    apb.setup(CONTROL, True, 1)
    await FallingEdge(dut.clk)
    bench.rst_n = 1
    dut.rst_n.value = 1
    _, error, waits = await apb.finish()
    assert (error, waits) == (0, 1), "commit in the first cycle after rst_n refused"
    await cycles(dut, 2)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00654321

    # A commit in the first cycle after preset_n commits the reset shadow
    await apb.write(CFG_LOOP, 0x00777777)
    bench.preset_n = 0
    await cycles(dut, 3)
    apb.setup(CONTROL, True, 1)
    await FallingEdge(dut.clk)
    bench.preset_n = 1
    dut.preset_n.value = 1
    _, error, waits = await apb.finish()
    assert (error, waits) == (0, 1), "commit in the first cycle after preset_n refused"
    await cycles(dut, 2)
    assert (await apb.read(ACTIVE_LOOP))[0] == CFG_LOOP_RESET

    # preset_n after a commit: the pending set still applies, the release then loads the defaults
    await bench.acquire()
    await bench.boundary()
    await apb.write(CFG_LOOP, 0x00445566)
    await apb.write(CONTROL, 1)
    bench.preset_n = 0
    await cycles(dut, 3)
    bench.preset_n = 1
    await cycles(dut, 2)
    await bench.boundary()
    await cycles(dut, 2)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x00445566, "preset_n changed the pending set"
    bench.clear_status()
    await datapath_reset()
    assert (await apb.read(ACTIVE_LOOP))[0] == CFG_LOOP_RESET, "committed set survived preset_n"


@cocotb.test()
async def lock_lost_while_pending(dut):
    """A pending commit waits for the end of the frame at the output, or applies at once."""
    bench = await new_bench(dut, 100000)
    apb = bench.apb
    model = bench.model
    await bench.acquire()
    bench.log = []
    await bench.boundary()
    await cycles(dut, 10)
    await apb.write(CFG_LOOP, 0x00123456)
    await apb.write(CONTROL, 1)
    bench.clear_status()
    await cycles(dut, model.frame_cycles + model.drain + 20)
    hit = first(bench.log, lambda entry: entry["boundary"])
    lost = first(bench.log, lambda entry: not entry["frame_locked"])
    applied = first(bench.log, lambda entry: entry["active"]["agc_target"] == 0x56)
    assert bench.log[lost + 1]["state"] == "AGC", "lost lock did not restart"
    # The output frame ends frame + drain cycles after the boundary edge, one cycle to apply
    assert applied - hit == model.frame_cycles + model.drain + 2, (
        f"applied {applied - hit} cycles after the boundary")

    # Lock lost with no frame at the output: applied at once
    await bench.acquire()
    await bench.boundary()
    await cycles(dut, model.frame_cycles + model.drain + 10)
    await apb.write(CFG_LOOP, 0x00654321)
    await apb.write(CONTROL, 1)
    bench.log = []
    await cycles(dut, 5)
    bench.inputs["frame_locked"] = 0
    await cycles(dut, 5)
    lost = first(bench.log, lambda entry: not entry["frame_locked"])
    applied = first(bench.log, lambda entry: entry["active"]["agc_target"] == 0x21)
    assert applied - lost == 1, f"applied {applied - lost} cycles after the lock was lost"


@cocotb.test()
async def rate_change_mid_frame(dut):
    """A rate change committed mid-frame waits for the boundary, drains the frame, then starts cold."""
    bench = await lock_with_boundary(dut)
    apb = bench.apb
    model = bench.model
    await cycles(dut, 20)
    await apb.write(CFG_MODE, 0x00003402)
    await apb.write(CFG_LOOP, 0x00123456)
    await apb.write(CONTROL, 1)
    await cycles(dut, 20)
    assert bench.state() == "LOCKED" and (await apb.read(ACTIVE_MODE))[0] == 0x3400
    bench.log = []
    await bench.boundary()
    await cycles(dut, model.drain + 10)
    hit = first(bench.log, lambda entry: entry["boundary"])
    after = bench.log[hit + 1]
    assert after["state"] == "MODE" and after["active"]["rate"] == 2
    assert after["active"]["agc_target"] == 0x56, "loop fields not applied at the boundary"
    mode = [entry for entry in bench.log if entry["state"] == "MODE"]
    assert len(mode) == model.drain, f"mode change lasted {len(mode)} cycles"
    for entry in mode:
        assert entry["ctrl"]["hold"] == 1 and entry["ctrl"]["frame_run"] == 1, "frame not kept running"
        assert entry["fade_detect"] == 0
    start = first(bench.log, lambda entry: entry["state"] == "AGC")
    assert bench.log[start]["ctrl"]["cold_start"] == 1
    assert start == hit + 1 + model.drain
    assert events(bench.log, "COMMIT_DONE") == 1 and events(bench.log, "COLD_START") == 1


@cocotb.test()
async def mode_change_inside_drain(dut):
    """A second mode change while the first drains starts the drain again and ends in a cold start."""
    bench = await lock_with_boundary(dut)
    apb = bench.apb
    model = bench.model
    await apb.write(CFG_MODE, 0x00003402)
    await apb.write(CONTROL, 1)
    bench.log = []
    await bench.boundary()
    await cycles(dut, model.drain - 10)
    assert bench.state() == "MODE"
    await apb.write(CFG_MODE, 0x00003400)
    await apb.write(CONTROL, 1)
    await bench.boundary()
    await cycles(dut, 2 * model.drain)
    starts = [index for index, entry in enumerate(bench.log) if entry["state"] == "AGC"]
    assert starts, "link stayed in the mode change"
    applied = [index for index, entry in enumerate(bench.log) if entry["state"] == "MODE"]
    assert starts[0] == applied[-1] + 1
    assert bench.log[starts[0]]["ctrl"]["cold_start"] == 1
    assert bench.log[starts[0]]["active"]["rate"] == 0


@cocotb.test()
async def weaker_return_clipped(dut):
    """A signal back 7 dB weaker that clips on the way up takes its reference from a clean block."""
    bench = await new_bench(dut, 100000)
    bench.inputs["power"] = 160
    await bench.acquire()
    await cycles(dut, 50)
    assert bench.threshold() == 144
    bench.inputs["power"] = 40
    await bench.until("FADE", 40)
    await cycles(dut, 10)

    # The first blocks back are clipped and read full scale
    bench.inputs.update(power=224, power_sat=1)
    await bench.until("AGC", 10)
    bench.clear_status()
    bench.log = []
    await cycles(dut, 4)
    assert bench.threshold() == 64, "threshold not at the floor while the blocks are clipped"
    bench.inputs.update(power=123, power_sat=0)
    await cycles(dut, 2)
    assert bench.threshold() == 107, "reference not taken from the first clean block"
    await cycles(dut, 300)
    assert bench.threshold() == 107
    assert events(bench.log, "FADE") == 0, "weaker return taken for a new fade"


@cocotb.test()
async def clipped_burst_in_lock(dut):
    """A clipped burst in lock leaves the reference alone, also at the edge of a fade."""
    bench = await new_bench(dut, 100000)
    bench.inputs["power"] = 160
    await bench.acquire()
    await cycles(dut, 50)
    bench.log = []
    bench.inputs.update(power=224, power_sat=1)
    await cycles(dut, 40)
    assert bench.state() == "LOCKED" and bench.threshold() == 144, "clipped blocks moved the reference"
    bench.inputs.update(power=160, power_sat=0)
    await cycles(dut, 40)
    assert bench.state() == "LOCKED" and bench.threshold() == 144

    # A burst inside the fade window restarts the count of low blocks
    bench.inputs["power"] = 40
    await cycles(dut, 10)
    bench.inputs.update(power=224, power_sat=1)
    await cycles(dut, 8)
    bench.inputs.update(power=40, power_sat=0)
    await cycles(dut, 15)
    assert bench.state() == "LOCKED"
    assert all(entry["fade_detect"] == 0 for entry in bench.log)
    await bench.until("FADE", 5)


@cocotb.test()
async def block_at_threshold(dut):
    """A block exactly at the loss threshold is not low, and one exactly at the return level counts."""
    bench = await new_bench(dut, 100000)
    bench.inputs["power"] = 160
    await bench.acquire()
    await cycles(dut, 50)
    bench.inputs["power"] = 143
    await cycles(dut, 15)
    assert bench.state() == "LOCKED" and bench.threshold() == 144
    bench.inputs["power"] = 144
    await cycles(dut, 1)
    bench.inputs["power"] = 142
    await cycles(dut, 1)
    # The block at the threshold feeds the filter: 160 - 16/16 gives a reference of 159
    assert bench.threshold() == 143
    await cycles(dut, 14)
    assert bench.state() == "LOCKED", "block at the threshold counted as low"
    await bench.until("FADE", 5)

    # Return level is the fade minimum plus los_rise, 60 + 8
    bench.inputs["power"] = 60
    await cycles(dut, 10)
    bench.inputs["power"] = 67
    await cycles(dut, 20)
    assert bench.state() == "FADE"
    bench.inputs["power"] = 68
    await cycles(dut, 3)
    assert bench.state() == "FADE"
    await bench.until("AGC", 3)


@cocotb.test()
async def scaled_limits(dut):
    """State timeouts scale with TIMEOUT_SHIFT, the mode drain is the build's own."""
    bench = await new_bench(dut, 100000)
    apb = bench.apb
    bench.log = []
    await cycles(dut, 3 * (192 << bench.shift))
    starts = [index for index, entry in enumerate(bench.log) if entry["ctrl"]["cold_start"]]
    assert starts[1] - starts[0] == 192 << bench.shift, "AGC timeout not scaled"
    drain = {0: 73, 3: 145}[bench.shift]
    await apb.write(CFG_MODE, 0x00003401)
    bench.log = []
    await apb.write(CONTROL, 1)
    await cycles(dut, drain + 10)
    assert len([entry for entry in bench.log if entry["state"] == "MODE"]) == drain
