"""Supervisor tests against its cycle model, with the register block in front of it."""

import copy
import os
import random
import sys

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "regs"))
from scv_testlib import CFG, CFG_DEFAULT, CTRL, IRQ, Apb, cycles, read_header, start_clock, watchdog  # noqa: E402
from supervisor_model import LINK, NAME, SupervisorModel  # noqa: E402

INPUTS = ["power_valid", "power", "power_sat", "agc_settled", "timing_locked", "cma_converged",
          "eq_singular", "eq_false_lock", "freq_locked", "fft_done", "frame_locked", "frame_boundary",
          "lock_lost", "slip_event", "pilot_event", "pilot_error"]
PILOTS = ("pilot_event", "pilot_error")
CFG_LOOP = 0x028
CFG_MODE = 0x020
CFG_LOS = 0x02C
CONTROL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
CFG_LOOP_RESET = read_header()["SCV_CFG_LOOP_RESET"]
ACTIVE_LOOP = 0x048
ACTIVE_MODE = 0x040
CFG_SLIP_RATE = 0x034
ACTIVE_SLIP_RATE = 0x054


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
        self.model = SupervisorModel(CFG_DEFAULT, timeout_shift=self.shift)
        self.synced = False
        self.checked = 0
        self.trace = []
        self.boundary_on_commit = False
        self.log = None
        # Stand-in for the equalizer, which clears its flags one cycle after a seeding pulse shows
        self.equalizer = False
        self.clear_flags = False
        self.steps = 0
        self.commit_step = None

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
            if self.equalizer:
                if self.clear_flags:
                    self.inputs.update(cma_converged=0, eq_singular=0, eq_false_lock=0)
                ctrl = CTRL.unpack(int(self.dut.ctrl.value))
                self.clear_flags = bool(ctrl["eq_reseed"] or ctrl["cold_start"] or ctrl["warm_start"])
            for name, value in self.inputs.items():
                getattr(self.dut, name).value = value
            # Boundaries, slips and lock loss are one-cycle pulses
            self.inputs["frame_boundary"] = 0
            self.inputs["lock_lost"] = 0
            self.inputs["slip_event"] = 0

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
                    got["pilot_error"] = int(dut.pilot_error.value)
                    got["power"] = int(dut.power.value)
                    self.log.append(got)
            ins = {name: int(getattr(dut, name).value) for name in INPUTS}
            for name in PILOTS:
                ins[name] = [ins[name] & 1, ins[name] >> 1 & 1]
            ins["rst_n"] = int(dut.rst_n.value)
            ins["preset_n"] = int(dut.preset_n.value)
            ins["commit"] = int(dut.u_regs.commit.value)
            ins["shadow"] = CFG.unpack(int(dut.u_regs.shadow.value))
            if ins["commit"]:
                self.commit_step = self.steps
            self.model.step(ins)
            self.steps += 1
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
        """Walk a cold or warm attempt to lock, each condition after a short delay."""
        rng = rng or random.Random(1)
        for state, flag in (("AGC", "agc_settled"), ("TIMING", "timing_locked"),
                            ("CMA", "cma_converged"), ("FFT", "fft_done"), ("FREQ", "freq_locked")):
            if state == "FFT" and self.model.warm:
                continue
            await self.until(state)
            await cycles(self.dut, rng.randrange(1, 40))
            self.inputs[flag] = 1
        await self.until("FRAME")
        await cycles(self.dut, rng.randrange(1, 60))
        self.inputs["frame_locked"] = 1
        await self.until("LOCKED")

    async def lock_and_save(self, rng=None):
        """Lock with clean pilots in every block until the next promotion."""
        await self.acquire(rng)
        self.inputs.update(pilot_event=3, pilot_error=0)
        for _ in range(400):
            if self.model.ctrl["promote"]:
                return
            await cycles(self.dut, 1)
        raise AssertionError("saved copy never promoted")

    async def start_after(self, name, value=1):
        """Set one input and return the control word of the start or re-seed that follows."""
        self.inputs[name] = value
        for _ in range(5):
            await cycles(self.dut, 1)
            if name not in ("lock_lost", "frame_locked"):
                self.inputs[name] = 0
            ctrl = dict(self.model.ctrl)
            if ctrl["warm_start"] or ctrl["cold_start"] or ctrl["eq_reseed"]:
                return ctrl
        raise AssertionError(f"no start after {name}")

    async def lose_lock(self):
        """A lock_lost pulse in lock, returning the kind of start that follows it."""
        self.clear_status()
        self.inputs["frame_locked"] = 1
        ctrl = await self.start_after("lock_lost")
        self.clear_status()
        return "warm_start" if ctrl["warm_start"] else "cold_start"

    async def pulse(self, name):
        self.inputs[name] = 1
        await cycles(self.dut, 1)
        self.inputs[name] = 0

    def clear_status(self):
        for name in ("agc_settled", "timing_locked", "cma_converged", "fft_done", "freq_locked",
                     "frame_locked", "eq_singular", "eq_false_lock"):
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
                                 (["agc_settled", "timing_locked", "cma_converged", "fft_done"], "FREQ",
                                  896)):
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

    # CMA: three re-seeds to the next entries, then a cold start on the entry after them
    bench.clear_status()
    await bench.until("AGC")
    bench.inputs.update(agc_settled=1, timing_locked=1)
    seeds = []
    await bench.until("CMA")
    first_seed = CTRL.unpack(int(dut.ctrl.value))["eq_seed"]
    while bench.state() in ("CMA", "TIMING"):
        await cycles(dut, 1)
        ctrl = CTRL.unpack(int(dut.ctrl.value))
        if ctrl["eq_reseed"]:
            seeds.append(ctrl["eq_seed"])
    assert seeds == [(first_seed + step) % 16 for step in (1, 2, 3)] and bench.state() == "AGC"
    assert CTRL.unpack(int(dut.ctrl.value))["eq_seed"] == (first_seed + 4) % 16

    # Frame search timing out counts as a false lock
    bench.clear_status()
    await bench.until("AGC")
    bench.inputs.update(agc_settled=1, timing_locked=1, cma_converged=1, fft_done=1, freq_locked=1)
    await bench.until("FRAME")
    await bench.until("CMA", 700)
    await bench.until("FRAME", 2000)

    # A singular equalizer in the DD state re-seeds at once
    bench.clear_status()
    await bench.until("AGC", 4000)
    bench.inputs.update(agc_settled=1, timing_locked=1, cma_converged=1, fft_done=1, freq_locked=1)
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
    await apb.write(CFG_LOOP, 0x305A8656)
    await apb.write(CONTROL, 1)
    await cycles(dut, 2)
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 1, "commit not pending"
    await apb.write(CFG_LOOP, 0x3469862D)
    await cycles(dut, 30)
    assert (await apb.read(ACTIVE_LOOP))[0] == CFG_LOOP_RESET, "applied before the frame boundary"
    bench.inputs["frame_boundary"] = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x305A8656, "shadow write after the commit applied"
    assert bench.state() == "LOCKED"

    # A second commit while one is pending replaces it
    await apb.write(CFG_LOOP, 0x20498650)
    await apb.write(CONTROL, 1)
    await apb.write(CFG_LOOP, 0x245A8652)
    await apb.write(CONTROL, 1)
    bench.inputs["frame_boundary"] = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x245A8652

    # A register reset while a commit is pending changes nothing that the commit applies
    await apb.write(CFG_LOOP, 0x28688653)
    await apb.write(CONTROL, 1)
    bench.preset_n = 0
    await cycles(dut, 3)
    bench.preset_n = 1
    await cycles(dut, 2)
    assert (await apb.read(CFG_LOOP))[0] == CFG_LOOP_RESET, "shadow not back to reset"
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x245A8652, "preset_n changed the running mode"
    assert bench.state() == "LOCKED"
    bench.inputs["frame_boundary"] = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x28688653, "pending set lost by preset_n"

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
    await apb.write(CFG_LOOP, 0x2C78864E)
    await apb.write(CONTROL, 1)
    await apb.write(CFG_LOOP, 0x38898657)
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
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x2C78864E, "active not loaded from the committed set"
    assert (await apb.read(CFG_LOOP))[0] == 0x38898657
    assert (await apb.read(IRQ_STATUS))[0] & status_before == status_before
    assert int(dut.irq.value) == 1

    # A commit written while rst_n is low ends with an error, the release loads the older set
    bench.rst_n = 0
    await cycles(dut, 2)
    await apb.write(CFG_LOOP, 0x3C7A8659)
    assert await apb.write(CONTROL, 1) == 1, "commit accepted while rst_n low"
    bench.rst_n = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x2C78864E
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
    # Return at los_return (16) above the fade's floor of 60
    bench.inputs["power"] = 75
    await cycles(dut, 20)
    assert bench.state() == "FADE", "returned below the floor plus los_return"
    bench.inputs["power"] = 76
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
            bench.inputs[name] = rng.getrandbits(2 if name in PILOTS else 1)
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
    """Every cold matrix runs the FFT search, with its own timeout and the exit on fft_done."""
    bench = await new_bench(dut, 40000)
    bench.inputs.update(agc_settled=1, timing_locked=1)
    await bench.until("CMA")
    await cycles(dut, 5)
    bench.inputs["cma_converged"] = 1
    starts = 0
    for _ in range(4):
        await cycles(dut, 1)
        starts += CTRL.unpack(int(dut.ctrl.value))["fft_start"]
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

    # A re-seed goes through the FFT search again
    bench.inputs.update(fft_done=0, eq_singular=1)
    await cycles(dut, 2)
    bench.inputs["eq_singular"] = 0
    assert bench.state() == "CMA"
    await bench.until("FFT", 10)
    assert CTRL.unpack(int(dut.ctrl.value))["fft_start"] == 1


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
    await apb.write(CFG_LOOP, 0x20498650)
    await apb.write(CONTROL, 1)
    await apb.write(CFG_LOOP, 0x245A8652)
    await apb.write(CONTROL, 1)
    assert (await apb.read(ACTIVE_LOOP))[0] == CFG_LOOP_RESET, "applied before the boundary"

    # The supervisor sees the third commit in the cycle of the boundary
    await apb.write(CFG_LOOP, 0x28688653)
    bench.boundary_on_commit = True
    await apb.write(CONTROL, 1)
    await cycles(dut, 2)
    assert not bench.boundary_on_commit, "boundary not raised with the commit"
    hit = first(bench.log, lambda entry: entry["boundary"])
    assert bench.log[hit + 1]["pending"] == 1, "commit that met the boundary was not kept"
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x245A8652, "older pending set not applied"
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 1
    await bench.boundary()
    await cycles(dut, 2)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x28688653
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
    await apb.write(CFG_LOOP, 0x305A8656)
    await apb.write(CONTROL, 1)
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 1
    bench.clear_status()
    await datapath_reset()
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x305A8656, "pending commit lost by rst_n"
    assert (await apb.read(STATUS))[0] >> 8 & 1 == 0

    # A commit while rst_n is low ends with an error and is never applied
    bench.rst_n = 0
    await apb.write(CFG_LOOP, 0x3469862D)
    assert await apb.write(CONTROL, 1) == 1, "commit accepted while rst_n low"
    bench.rst_n = 1
    await cycles(dut, 3)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x305A8656
    await cycles(dut, 300)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x305A8656, "refused commit applied later"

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
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x3469862D

    # A commit in the first cycle after preset_n commits the reset shadow
    await apb.write(CFG_LOOP, 0x3A79865A)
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
    await apb.write(CFG_LOOP, 0x2C78864E)
    await apb.write(CONTROL, 1)
    bench.preset_n = 0
    await cycles(dut, 3)
    bench.preset_n = 1
    await cycles(dut, 2)
    await bench.boundary()
    await cycles(dut, 2)
    assert (await apb.read(ACTIVE_LOOP))[0] == 0x2C78864E, "preset_n changed the pending set"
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
    await apb.write(CFG_LOOP, 0x305A8656)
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
    await apb.write(CFG_LOOP, 0x3469862D)
    await apb.write(CONTROL, 1)
    bench.log = []
    await cycles(dut, 5)
    bench.inputs["frame_locked"] = 0
    await cycles(dut, 5)
    lost = first(bench.log, lambda entry: not entry["frame_locked"])
    applied = first(bench.log, lambda entry: entry["active"]["agc_target"] == 0x2D)
    assert applied - lost == 1, f"applied {applied - lost} cycles after the lock was lost"


@cocotb.test()
async def rate_change_mid_frame(dut):
    """A rate change committed mid-frame drains the frame in the old mode, then applies with a cold start."""
    bench = await lock_with_boundary(dut)
    apb = bench.apb
    model = bench.model
    await cycles(dut, 20)
    await apb.write(CFG_MODE, 0x00003402)
    await apb.write(CFG_LOOP, 0x305A8656)
    await apb.write(CONTROL, 1)
    await cycles(dut, 20)
    assert bench.state() == "LOCKED" and (await apb.read(ACTIVE_MODE))[0] == 0x3400
    bench.log = []
    await bench.boundary()
    await cycles(dut, model.drain + 10)
    hit = first(bench.log, lambda entry: entry["boundary"])
    after = bench.log[hit + 1]
    assert after["state"] == "MODE" and after["pending"] == 1
    mode = [entry for entry in bench.log if entry["state"] == "MODE"]
    assert len(mode) == model.drain, f"mode change lasted {len(mode)} cycles"
    for entry in mode:
        assert entry["ctrl"]["hold"] == 1 and entry["ctrl"]["frame_run"] == 1, "frame not kept running"
        assert entry["fade_detect"] == 0
        assert entry["active"]["rate"] == 0 and entry["active"]["agc_target"] == 0x40, "set applied in the drain"
    start = first(bench.log, lambda entry: entry["state"] == "AGC")
    assert start == hit + 1 + model.drain
    assert bench.log[start]["ctrl"]["cold_start"] == 1 and bench.log[start]["pending"] == 0
    assert bench.log[start]["active"]["rate"] == 2 and bench.log[start]["active"]["agc_target"] == 0x56
    assert bench.log[start]["events"] >> IRQ["COMMIT_DONE"] & 1, "COMMIT_DONE not with the cold start"
    assert events(bench.log, "COMMIT_DONE") == 1 and events(bench.log, "COLD_START") == 1


@cocotb.test()
async def mode_change_inside_drain(dut):
    """A commit and a boundary in the drain replace the pending set, and the drain runs on to its end."""
    bench = await lock_with_boundary(dut)
    apb = bench.apb
    model = bench.model
    await apb.write(CFG_MODE, 0x00003402)
    await apb.write(CONTROL, 1)
    bench.log = []
    await bench.boundary()
    await cycles(dut, model.drain - 30)
    assert bench.state() == "MODE"
    await apb.write(CFG_MODE, 0x00003401)
    await apb.write(CONTROL, 1)
    await bench.boundary()
    await cycles(dut, 2 * model.drain)
    hit = first(bench.log, lambda entry: entry["boundary"])
    start = first(bench.log, lambda entry: entry["state"] == "AGC")
    assert start == hit + 1 + model.drain, "drain restarted by the commit or the boundary"
    assert bench.log[start]["ctrl"]["cold_start"] == 1
    assert bench.log[start]["active"]["rate"] == 1, "newest pending set not applied"
    assert events(bench.log, "COMMIT_DONE") == 1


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

    # The fade's filtered power settles on 60 and its floor with it. A return needs los_return
    # above that floor, and the filter following the blocks at 75 up does not lift the floor.
    bench.inputs["power"] = 60
    await cycles(dut, 200)
    bench.inputs["power"] = 75
    await cycles(dut, 100)
    assert bench.state() == "FADE"
    bench.inputs["power"] = 76
    await cycles(dut, 3)
    assert bench.state() == "FADE"
    await bench.until("AGC", 3)


@cocotb.test()
async def noise_does_not_end_fade(dut):
    """Receiver noise in a fade never ends it, whatever the power before the fade, and returns 7 and 10 dB
    weaker than before end it."""
    bench = await new_bench(dut, 100000)
    rng = random.Random(11)

    # Noise blocks scatter by 8 steps about 130
    async def noise(blocks, mean=130, spread=8):
        for _ in range(blocks):
            bench.inputs["power"] = mean + rng.randint(-spread, spread)
            await cycles(dut, 1)

    async def fade_and_return(level, spread=4):
        """Fade to noise for ten loss-of-signal windows, then a return at level."""
        bench.log = []
        await noise(16 + 4)
        assert bench.state() == "FADE", "fade not declared on the noise"
        await noise(10 * 16)
        assert bench.state() == "FADE", "receiver noise ended the fade"
        # The fourth block back is seen at the edge that ends its cycle
        for _ in range(4):
            bench.inputs["power"] = level + rng.randint(-spread, spread)
            await cycles(dut, 1)
        await cycles(dut, 1)
        assert bench.state() != "FADE", f"return at {level} not seen within 4 blocks"
        assert events(bench.log, "FADE") == 1 and events(bench.log, "SIGNAL_BACK") == 1
        bench.clear_status()

    # Lock at 20 dB over the noise (106 steps), returns 7 dB (36 steps) and 10 dB (51 steps) weaker
    bench.inputs["power"] = 236
    await bench.acquire()
    await cycles(dut, 50)
    await fade_and_return(200)
    bench.inputs["power"] = 236
    await bench.acquire()
    await cycles(dut, 50)
    await fade_and_return(185)

    # Lock at 6 dB over the noise (37 steps), where a fade to noise reads only 37 steps down
    bench.inputs["power"] = 167
    await bench.acquire()
    await cycles(dut, 50)
    await fade_and_return(160)

    # The block that declares the fade lies 18 steps under the noise. The floor starts from the
    # level of the whole low run (125), so noise 15 to 21 steps above that block does not end the fade.
    bench.inputs["power"] = 167
    await bench.acquire()
    await cycles(dut, 50)
    bench.inputs["power"] = 130
    await cycles(dut, 15)
    bench.inputs["power"] = 112
    await cycles(dut, 1)
    await noise(5 * 16, spread=3)
    assert bench.state() == "FADE", "noise ended a fade declared on a deep block"
    assert bench.model.fade_floor == 125


@cocotb.test()
async def fade_timeout(dut):
    """A fade that outlasts its timeout starts cold and drops the reference, so a weaker signal that never
    counted as a return stays out of the fade, and a deep fade is declared against the floor and returns warm."""
    bench = await new_bench(dut, 200000)
    timeout = 4000 << bench.shift

    # Slow fade to a signal 20 steps down, never los_return above the fade's floor
    await bench.lock_and_save()
    bench.inputs["pilot_event"] = 0
    bench.inputs["power"] = 140
    await bench.until("FADE", 40)
    bench.clear_status()
    await cycles(dut, 5)
    bench.log = []
    await cycles(dut, timeout)
    assert events(bench.log, "COLD_START") == 1 and events(bench.log, "SIGNAL_BACK") == 0
    held = len([entry for entry in bench.log if entry["state"] == "FADE"])
    assert timeout - 8 < held < timeout, f"fade held {held} logged cycles, timeout {timeout}"
    start = bench.log[first(bench.log, lambda entry: entry["ctrl"]["cold_start"])]
    assert start["state"] == "AGC" and not start["ctrl"]["hold"] and not start["fade_detect"]
    await cycles(dut, 2)
    assert bench.threshold() == 64, "reference kept after the fade timed out"
    await cycles(dut, 100)
    assert bench.state() != "FADE", "weaker signal taken for a fade again"

    # Below the floor the cold attempt declares a fade, and the return starts warm from the copy
    # saved before the first fade
    bench.inputs["power"] = 40
    await bench.until("FADE", 40)
    bench.inputs["power"] = 150
    await bench.until("AGC", 10)
    assert bench.ctrl()["warm_start"] == 1, "return after a timed-out fade did not start warm"


@cocotb.test()
async def scaled_limits(dut):
    """State timeouts scale with TIMEOUT_SHIFT, the mode drain is the build's own."""
    bench = await new_bench(dut, 100000)
    apb = bench.apb
    bench.log = []
    await cycles(dut, 3 * (192 << bench.shift))
    starts = [index for index, entry in enumerate(bench.log) if entry["ctrl"]["cold_start"]]
    assert starts[1] - starts[0] == 192 << bench.shift, "AGC timeout not scaled"
    drain = {0: 77, 3: 177}[bench.shift]
    await apb.write(CFG_MODE, 0x00003401)
    bench.log = []
    bench.inputs["frame_locked"] = 1
    await apb.write(CONTROL, 1)
    await cycles(dut, 3)
    await bench.boundary()
    await cycles(dut, drain + 10)
    bench.inputs["frame_locked"] = 0
    assert len([entry for entry in bench.log if entry["state"] == "MODE"]) == drain

    # Warm timeouts scale too, while the promotion timing follows pipeline latencies and does not
    bench.clear_status()
    await bench.lock_and_save()
    assert await bench.lose_lock() == "warm_start"
    assert await dwell(bench, "AGC") == 128 << bench.shift, "warm AGC timeout not scaled"
    assert bench.model.ctrl["cold_start"] == 1


def starts(log, kind):
    return [index for index, entry in enumerate(log) if entry["ctrl"][kind]]


async def dwell(bench, state):
    """Cycles the link stays in its current state, which must be the one named."""
    assert bench.state() == state, f"in {bench.state()}, expected {state}"
    spent = 0
    while True:
        await cycles(bench.dut, 1)
        spent += 1
        ctrl = bench.model.ctrl
        if bench.state() != state or ctrl["eq_reseed"] or ctrl["cold_start"] or ctrl["warm_start"]:
            return spent


@cocotb.test()
async def promotion_timing(dut):
    """Snapshot after four good pilot blocks, promotion 132 cycles later, a bad block drops it."""
    bench = await new_bench(dut, 100000)
    await bench.acquire()
    bench.log = []
    bench.inputs.update(pilot_event=3, pilot_error=0)
    await cycles(dut, 300)
    snaps = starts(bench.log, "snapshot")
    promotes = starts(bench.log, "promote")
    # Pilot blocks from the first logged cycle, so the fourth lands in cycle 3
    assert snaps[0] == 4, f"first snapshot in cycle {snaps[0]}"
    assert promotes[0] == snaps[0] + 132, f"promoted {promotes[0] - snaps[0]} cycles after the snapshot"
    assert bench.log[promotes[0]]["ctrl"]["saved_age"] == 132
    assert promotes[0] in snaps, "no new snapshot with the promotion"
    assert promotes[1] == promotes[0] + 132

    # A bad block drops the pending snapshot, and four good blocks start a new one
    bench.log = []
    await cycles(dut, 60)
    bench.inputs["pilot_error"] = 2
    await cycles(dut, 1)
    bench.inputs["pilot_error"] = 0
    await cycles(dut, 300)
    bad = first(bench.log, lambda entry: entry["pilot_error"])
    snaps = starts(bench.log, "snapshot")
    promotes = starts(bench.log, "promote")
    after = [index for index in snaps if index > bad]
    assert after[0] == bad + 5, f"snapshot {after[0] - bad} cycles after the bad block"
    assert all(index > after[0] for index in promotes), "dropped snapshot promoted"
    assert promotes[0] == after[0] + 132

    # Age of the saved copy keeps counting without promotions
    bench.inputs["pilot_event"] = 0
    await cycles(dut, 10)
    age = bench.ctrl()["saved_age"]
    await cycles(dut, 20)
    assert bench.ctrl()["saved_age"] == age + 20


@cocotb.test()
async def warm_after_fade(dut):
    """A return with a valid copy starts warm, without one it starts cold."""
    bench = await new_bench(dut, 200000)
    await bench.lock_and_save()
    bench.log = []
    bench.inputs["power"] = 40
    await bench.until("FADE", 40)
    bench.clear_status()
    bench.inputs["pilot_event"] = 0
    await cycles(dut, 50)
    bench.inputs["power"] = 160
    await bench.until("AGC", 10)
    ctrl = bench.ctrl()
    assert ctrl["warm_start"] == 1 and ctrl["cold_start"] == 0, "return did not start warm"
    age = ctrl["saved_age"]
    assert age > 60, f"saved age {age} does not cover the fade"

    # Warm sequence: no FFT, one training word, the age steady throughout
    await bench.acquire()
    await cycles(dut, 2)
    visited = {entry["state"] for entry in bench.log}
    assert "FFT" not in visited, "warm attempt ran the FFT search"
    attempt = bench.log[first(bench.log, lambda entry: entry["ctrl"]["warm_start"]):]
    attempt = attempt[:first(attempt, lambda entry: entry["state"] == "LOCKED")]
    assert all(entry["ctrl"]["saved_age"] == age for entry in attempt), "saved age moved in the attempt"
    frame = [entry for entry in attempt if entry["state"] == "FRAME"]
    assert frame and all(entry["ctrl"]["frame_warm"] for entry in frame)
    assert not any(entry["ctrl"]["frame_warm"] for entry in attempt if entry["state"] != "FRAME")
    await cycles(dut, 5)
    assert bench.ctrl()["saved_age"] > age, "saved age did not resume after lock"

    # A rate change clears the copy, so the next return starts cold
    await bench.apb.write(CFG_MODE, 0x00003401)
    await bench.apb.write(CONTROL, 1)
    await bench.boundary()
    await bench.until("MODE", 5)
    bench.inputs["pilot_event"] = 0
    await bench.until("AGC", 200)
    assert bench.ctrl()["cold_start"] == 1
    bench.clear_status()
    await bench.acquire()
    bench.inputs["power"] = 40
    await bench.until("FADE", 40)
    bench.clear_status()
    await cycles(dut, 20)
    bench.inputs["power"] = 160
    await bench.until("AGC", 10)
    assert bench.ctrl()["cold_start"] == 1, "return after a rate change started warm"


@cocotb.test()
async def fade_before_first_promotion(dut):
    """A fade before any saved copy returns cold."""
    bench = await new_bench(dut, 100000)
    await bench.acquire()
    bench.inputs.update(pilot_event=3, pilot_error=0)
    await cycles(dut, 60)
    assert bench.model.snap_pending and not bench.model.valid
    bench.inputs["power"] = 40
    await bench.until("FADE", 40)
    bench.clear_status()
    await cycles(dut, 200)
    bench.inputs["power"] = 160
    await bench.until("AGC", 10)
    assert bench.ctrl()["cold_start"] == 1 and bench.ctrl()["warm_start"] == 0


@cocotb.test()
async def lock_lost_to_warm(dut):
    """lock_lost and a dropped frame lock each start a warm attempt that locks."""
    bench = await new_bench(dut, 100000)
    await bench.lock_and_save()
    assert await bench.lose_lock() == "warm_start"
    await bench.acquire(random.Random(3))
    await cycles(dut, 20)
    bench.clear_status()
    bench.inputs["frame_locked"] = 1
    ctrl = await bench.start_after("frame_locked", 0)
    assert ctrl["warm_start"] == 1, "dropped frame lock did not start warm"
    bench.clear_status()
    await bench.acquire(random.Random(4))
    assert bench.state() == "LOCKED"


@cocotb.test()
async def warm_timeout_to_cold(dut):
    """Every warm timeout ends in a cold start, the frame search after one re-seed."""
    bench = await new_bench(dut, 200000)
    await bench.lock_and_save()
    for flags, state, budget in (([], "AGC", 128), (["agc_settled"], "TIMING", 384),
                                 (["agc_settled", "timing_locked", "cma_converged"], "FREQ", 256)):
        assert await bench.lose_lock() == "warm_start"
        for flag in flags:
            bench.inputs[flag] = 1
        await bench.until(state, 2000)
        spent = await dwell(bench, state)
        assert spent == budget, f"warm {state} timed out after {spent} cycles"
        assert bench.state() == "AGC" and bench.ctrl()["cold_start"] == 1
        bench.clear_status()
        await bench.lock_and_save()

    # Frame search: re-seed once, then a cold start
    assert await bench.lose_lock() == "warm_start"
    bench.inputs.update(agc_settled=1, timing_locked=1, cma_converged=1, freq_locked=1)
    await bench.until("FRAME", 2000)
    assert await dwell(bench, "FRAME") == 272
    assert bench.model.ctrl["eq_reseed"] == 1
    await bench.until("FRAME", 2000)
    spent = await dwell(bench, "FRAME")
    assert spent == 272 and bench.ctrl()["cold_start"] == 1, f"second frame search {spent}"


@cocotb.test()
async def rise_restart_once(dut):
    """A rise during an attempt starts a warm attempt once per episode."""
    bench = await new_bench(dut, 100000)
    await bench.lock_and_save()
    assert await bench.lose_lock() == "warm_start"

    # The warm attempt times out into a cold one, whose power dips and comes back
    assert await dwell(bench, "AGC") == 128
    await cycles(dut, 1)
    assert bench.model.warm is False
    bench.log = []
    assert bench.threshold() == 144
    bench.inputs["power"] = 152
    await cycles(dut, 20)
    assert not starts(bench.log, "warm_start"), "rise without a low block"
    bench.inputs["power"] = 140
    await cycles(dut, 6)
    bench.inputs["power"] = 148
    await cycles(dut, 6)
    warm = starts(bench.log, "warm_start")
    assert len(warm) == 1, f"{len(warm)} warm starts on the rise"
    rise = first(bench.log, lambda entry: entry["power"] == 148)
    assert warm[0] == rise + 4, f"rise restart {warm[0] - rise} cycles after the rise"

    # A second rise in the same episode is ignored
    bench.inputs["power"] = 140
    await cycles(dut, 6)
    bench.inputs["power"] = 160
    await cycles(dut, 40)
    assert len(starts(bench.log, "warm_start")) == 1
    assert not starts(bench.log, "cold_start")


@cocotb.test()
async def gradual_fade(dut):
    """A slow fade with bad pilots keeps the copy saved before it and restarts warm on the rise."""
    bench = await new_bench(dut, 200000)
    await bench.lock_and_save()
    bench.log = []

    # Power slides down while every other pilot block is bad
    for power in range(160, 119, -1):
        bench.inputs["power"] = power
        for _ in range(12):
            bench.inputs["pilot_error"] = 1 - bench.inputs["pilot_error"]
            await cycles(dut, 1)
    assert bench.state() == "LOCKED", "slow slide declared a fade"
    # A snapshot pending when the slide began can still be promoted by the edge before it
    assert all(index < 2 for index in starts(bench.log, "promote")), "promoted on the fading signal"
    age_at_loss = bench.ctrl()["saved_age"]
    bench.inputs.update(pilot_event=0, pilot_error=0)
    assert await bench.lose_lock() == "warm_start"

    # The warm attempt and the cold attempt after it fail while the power sinks further
    threshold = bench.threshold()
    bench.inputs["power"] = threshold + 6
    await cycles(dut, 300)
    assert bench.state() == "AGC" and not bench.model.warm
    assert starts(bench.log, "cold_start"), "warm attempt did not end in a cold start"
    assert len(starts(bench.log, "warm_start")) == 1

    # At its deepest the fade dips below the threshold for a few blocks, then the rise restarts
    # warm from the copy saved before the slide
    bench.inputs["power"] = threshold - 6
    await cycles(dut, 8)
    bench.log = []
    bench.inputs["power"] = threshold + 10
    await cycles(dut, 8)
    warm = starts(bench.log, "warm_start")
    assert len(warm) == 1
    assert bench.log[warm[0]]["ctrl"]["saved_age"] > age_at_loss + 300
    assert not any(entry["fade_detect"] for entry in bench.log)


@cocotb.test()
async def seed_walk(dut):
    """Entries step on at every re-seed and cold start, wrap after 15, and a warm attempt keeps its own."""
    bench = await new_bench(dut, 200000)
    bench.inputs.update(agc_settled=1, timing_locked=1)
    seen = []
    for _ in range(18):
        await bench.until("CMA", 3000)
        seen.append(bench.ctrl()["eq_seed"])
        await bench.pulse("eq_singular")
        await cycles(dut, 1)
    assert seen == [entry % 16 for entry in range(18)], f"entries {seen}"

    # A warm attempt keeps the entry in force and re-seeds once
    bench.clear_status()
    await bench.lock_and_save()
    entry = bench.ctrl()["eq_seed"]
    assert await bench.lose_lock() == "warm_start"
    assert bench.ctrl()["eq_seed"] == entry
    bench.inputs.update(agc_settled=1, timing_locked=1)
    await bench.until("CMA", 1000)
    ctrl = await bench.start_after("eq_false_lock")
    assert ctrl["eq_reseed"] == 1 and ctrl["eq_seed"] == (entry + 1) % 16
    await cycles(dut, 2)
    ctrl = await bench.start_after("eq_false_lock")
    assert ctrl["cold_start"] == 1 and ctrl["eq_seed"] == (entry + 2) % 16


@cocotb.test()
async def slip_rate_interrupt(dut):
    """Eight slips within a 16-frame window raise the slip-rate cause once."""
    bench = await new_bench(dut, 100000)
    await bench.acquire()
    bench.log = []

    async def frame(slip=False, boundary=True):
        if slip:
            bench.inputs["slip_event"] = 1
        if boundary:
            bench.inputs["frame_boundary"] = 1
        await cycles(dut, 3)

    # Window 1: boundaries 1 to 16, slips in frames 2 to 12
    for index in range(16):
        await frame(slip=1 <= index <= 10, boundary=False)
        await frame()
    assert events(bench.log, "SLIP_RATE") == 1, "slip-rate cause not raised exactly once"
    eighth = [index for index, entry in enumerate(bench.log) if entry["events"] >> 10 & 1][0]
    assert bench.log[eighth]["events"] >> IRQ["SLIP_RATE"] & 1

    # Window 2: a slip on the boundary that ended window 1 is not there, 7 slips raise nothing
    for index in range(7):
        await frame(slip=True, boundary=False)
    await cycles(dut, 3)
    assert events(bench.log, "SLIP_RATE") == 1
    # The eighth slip arrives on the boundary that ends window 2 and counts in window 3
    for _ in range(15):
        await frame()
    await frame(slip=True)
    assert events(bench.log, "SLIP_RATE") == 1, "slip on the ending boundary counted in the old window"
    for _ in range(7):
        await frame(slip=True, boundary=False)
    assert events(bench.log, "SLIP_RATE") == 2
    assert (await bench.apb.read(IRQ_STATUS))[0] >> IRQ["SLIP_RATE"] & 1

    async def commit(limit, window=4):
        await bench.apb.write(CFG_SLIP_RATE, limit << 8 | window)
        await bench.apb.write(CONTROL, 1)
        await cycles(dut, 2)
        bench.log = []
        await frame()
        assert (await bench.apb.read(ACTIVE_SLIP_RATE))[0] == limit << 8 | window

    # Limit 0 from the first boundary of window 3, then 20 slips in a fresh window 4
    await commit(0)
    for _ in range(15):
        await frame()
    for _ in range(20):
        await frame(slip=True, boundary=False)
    await cycles(dut, 4)
    assert events(bench.log, "SLIP_RATE") == 0, "limit 0 raised the slip-rate cause"

    # Window 4 at 20 slips: a limit of 200 raises nothing, then 12 raises it once after its boundary
    await commit(200)
    for _ in range(5):
        await frame(slip=True, boundary=False)
    assert events(bench.log, "SLIP_RATE") == 0
    await commit(12)
    await cycles(dut, 4)
    applied = first(bench.log, lambda entry: entry["boundary"])
    raised = [index for index, entry in enumerate(bench.log)
              if entry["events"] >> IRQ["SLIP_RATE"] & 1]
    assert raised == [applied + 2], f"lowered limit raised at {raised}, boundary at {applied}"
    for _ in range(5):
        await frame(slip=True, boundary=False)
    for _ in range(12):
        await frame()
    assert events(bench.log, "SLIP_RATE") == 1, "raised twice in one window"


@cocotb.test()
async def reset_mid_warm(dut):
    """rst_n in a warm attempt starts cold on entry 0 with no valid copy."""
    bench = await new_bench(dut, 100000)
    await bench.lock_and_save()
    bench.inputs["pilot_event"] = 0
    assert await bench.lose_lock() == "warm_start"
    bench.inputs["agc_settled"] = 1
    await bench.until("TIMING", 200)
    bench.log = []
    bench.rst_n = 0
    await cycles(dut, 3)
    bench.rst_n = 1
    await cycles(dut, 3)
    cold = starts(bench.log, "cold_start")
    assert len(cold) == 1 and bench.log[cold[0]]["ctrl"]["eq_seed"] == 0
    assert bench.log[cold[0]]["ctrl"]["saved_age"] <= 2
    assert not bench.model.valid
    bench.clear_status()
    await bench.acquire()
    bench.inputs["power"] = 40
    await bench.until("FADE", 40)
    await cycles(dut, 10)
    bench.inputs["power"] = 160
    await bench.until("AGC", 10)
    assert bench.ctrl()["cold_start"] == 1, "return after rst_n started warm"


@cocotb.test()
async def rise_quiet_on_scatter(dut):
    """Block power scatter and a return ramp never make a rise restart."""
    bench = await new_bench(dut, 100000)
    rng = random.Random(11)
    await bench.lock_and_save()
    bench.log = []
    assert await bench.lose_lock() == "warm_start"
    for _ in range(600):
        bench.inputs["power"] = 160 + round(rng.gauss(0, 2.5))
        await cycles(dut, 1)
    assert len(starts(bench.log, "warm_start")) == 1 and bench.model.rise_armed, (
        "scatter made a rise restart")

    # A fade that returns as a ramp of about 10 dB over 1,000 cycles
    bench.inputs["power"] = 40
    await bench.until("FADE", 40)
    bench.log = []
    for step in range(1000):
        bench.inputs["power"] = 70 + step * 53 // 1000 + round(rng.gauss(0, 1))
        await cycles(dut, 1)
    # The warm attempt before the fade failed, so the return starts cold and its timeouts follow
    assert starts(bench.log, "cold_start") and bench.model.rise_armed, "return ramp made a rise restart"


@cocotb.test()
async def failed_copy_not_reused(dut):
    """After a warm attempt from a copy fails, a fade before the next promotion returns cold."""
    bench = await new_bench(dut, 100000)
    await bench.lock_and_save()
    assert await bench.lose_lock() == "warm_start"
    assert await dwell(bench, "AGC") == 128
    assert bench.model.ctrl["cold_start"] == 1
    await bench.acquire()
    bench.inputs["pilot_event"] = 0
    bench.inputs["power"] = 40
    await bench.until("FADE", 40)
    bench.clear_status()
    await cycles(dut, 20)
    bench.inputs["power"] = 160
    await bench.until("AGC", 10)
    assert bench.ctrl()["cold_start"] == 1, "return started warm from the failed copy"

    # A promotion clears the mark
    await bench.lock_and_save()
    assert await bench.lose_lock() == "warm_start"


@cocotb.test()
async def reseed_ignores_stale_flags(dut):
    """One fault gives one re-seed and a full CMA pass, with the flags cleared a cycle late."""
    bench = await new_bench(dut, 100000)
    bench.equalizer = True
    bench.inputs.update(agc_settled=1, timing_locked=1, cma_converged=1, fft_done=1, freq_locked=1)
    await bench.until("DD", 3000)
    bench.log = []
    bench.inputs["eq_singular"] = 1
    await cycles(dut, 40)
    assert len(starts(bench.log, "eq_reseed")) == 1, "one fault gave more than one re-seed"
    assert bench.state() == "CMA", f"left CMA on a stale flag, in {bench.state()}"
    bench.inputs["cma_converged"] = 1
    await bench.until("FRAME", 3000)

    # Frame search timeout with the equalizer converged
    bench.log = []
    await bench.until("CMA", 1000)
    await cycles(dut, 40)
    assert len(starts(bench.log, "eq_reseed")) == 1
    assert bench.state() == "CMA", "left CMA on the converged flag of the old matrix"

    # A stale fft_done in the cycle of fft_start is ignored
    bench.equalizer = False
    bench.inputs.update(cma_converged=1, fft_done=1)
    await bench.until("FFT", 10)
    await cycles(dut, 1)
    assert bench.state() == "FFT" or bench.model.timer == 0


@cocotb.test()
async def false_lock_in_lock(dut):
    """A false lock in lock restarts warm on the next start matrix, or cold without a good copy."""
    bench = await new_bench(dut, 200000)
    await bench.lock_and_save()
    entry = bench.ctrl()["eq_seed"]
    bench.log = []
    ctrl = await bench.start_after("eq_false_lock")
    bench.clear_status()
    assert ctrl["warm_start"] and ctrl["eq_reseed"] and not ctrl["cold_start"]
    assert ctrl["eq_seed"] == (entry + 1) % 16 and bench.state() == "AGC"
    await cycles(dut, 2)
    shown = bench.log[starts(bench.log, "warm_start")[0]]["events"]
    assert shown >> IRQ["LOCK_LOST"] & 1 and shown >> IRQ["RESEED"] & 1
    await bench.acquire(random.Random(5))
    assert bench.ctrl()["eq_seed"] == (entry + 1) % 16

    # The re-seed used up the one of the warm attempt, so a CMA timeout starts cold
    ctrl = await bench.start_after("eq_false_lock")
    assert ctrl["warm_start"] and ctrl["eq_seed"] == (entry + 2) % 16
    bench.clear_status()
    bench.inputs.update(agc_settled=1, timing_locked=1)
    await bench.until("CMA", 1000)
    assert await dwell(bench, "CMA") == 1024
    assert bench.ctrl()["cold_start"] == 1 and bench.ctrl()["eq_seed"] == (entry + 3) % 16

    # Beside lock_lost the false lock still re-seeds
    bench.clear_status()
    await bench.lock_and_save()
    bench.inputs.update(eq_false_lock=1)
    ctrl = await bench.start_after("lock_lost")
    assert ctrl["warm_start"] and ctrl["eq_reseed"]
    bench.clear_status()

    # With no saved copy after rst_n the false lock starts cold
    bench.rst_n = 0
    await cycles(dut, 3)
    bench.rst_n = 1
    bench.inputs["pilot_event"] = 0
    await bench.acquire(random.Random(6))
    assert not bench.model.valid
    bench.log = []
    ctrl = await bench.start_after("eq_false_lock")
    assert ctrl["cold_start"] and not ctrl["warm_start"] and not ctrl["eq_reseed"]
    assert ctrl["eq_seed"] == 1
    await cycles(dut, 2)
    shown = bench.log[starts(bench.log, "cold_start")[0]]["events"]
    assert shown >> IRQ["LOCK_LOST"] & 1 and not shown >> IRQ["RESEED"] & 1


async def commit_mode(bench, value):
    await bench.apb.write(CFG_MODE, value)
    await bench.apb.write(CONTROL, 1)


@cocotb.test()
async def modulation_change_mid_frame(dut):
    """BPSK committed mid-frame keeps QPSK through the drain and takes effect with the cold start."""
    bench = await lock_with_boundary(dut)
    model = bench.model
    await commit_mode(bench, 0x00003410)
    await cycles(dut, 20)
    bench.log = []
    await bench.boundary()
    await cycles(dut, model.drain + 5)
    hit = first(bench.log, lambda entry: entry["boundary"])
    start = first(bench.log, lambda entry: entry["ctrl"]["cold_start"])
    assert start == hit + 1 + model.drain
    assert all(entry["active"]["modulation"] == 0 for entry in bench.log[:start]), "BPSK before the cold start"
    assert bench.log[start]["active"]["modulation"] == 1
    assert not any(entry["ctrl"]["warm_start"] for entry in bench.log)


@cocotb.test()
async def window_change_mid_frame(dut):
    """A new cpe_n applies at the boundary with no mode change, no hold and no restart."""
    bench = await lock_with_boundary(dut)
    await commit_mode(bench, 0x00003800)
    await cycles(dut, 20)
    bench.log = []
    await bench.boundary()
    await cycles(dut, 10)
    hit = first(bench.log, lambda entry: entry["boundary"])
    assert bench.log[hit]["active"]["cpe_n"] == 4 and bench.log[hit + 1]["active"]["cpe_n"] == 8
    assert all(entry["state"] == "LOCKED" and not entry["ctrl"]["hold"] for entry in bench.log)
    assert events(bench.log, "COMMIT_DONE") == 1 and events(bench.log, "COLD_START") == 0


@cocotb.test()
async def mode_commit_meets_boundary(dut):
    """A mode commit in the cycle of the boundary that applies an older set waits for the next one."""
    bench = await lock_with_boundary(dut)
    apb = bench.apb
    model = bench.model
    await apb.write(CFG_LOOP, 0x20498650)
    await apb.write(CONTROL, 1)
    bench.log = []
    await apb.write(CFG_MODE, 0x00003401)
    bench.boundary_on_commit = True
    await apb.write(CONTROL, 1)
    await cycles(dut, 4)
    hit = first(bench.log, lambda entry: entry["boundary"])
    assert bench.log[hit + 1]["state"] == "LOCKED" and bench.log[hit + 1]["pending"] == 1
    assert bench.log[hit + 1]["active"]["agc_target"] == 0x50, "older set not applied"
    assert bench.log[hit + 1]["active"]["rate"] == 0
    await bench.boundary()
    await bench.until("AGC", model.drain + 5)
    assert bench.ctrl()["cold_start"] == 1 and bench.model.active["rate"] == 1
    await cycles(dut, 2)
    assert events(bench.log, "COMMIT_DONE") == 2


@cocotb.test()
async def commit_at_drain_end(dut):
    """A commit in the last cycle of the drain stays pending and is taken once the output is empty."""
    bench = await lock_with_boundary(dut)
    model = bench.model
    await bench.apb.write(CFG_MODE, 0x00003402)
    written = bench.steps
    await bench.apb.write(CONTROL, 1)
    latency = bench.commit_step - written
    await bench.boundary()
    await bench.apb.write(CFG_MODE, 0x00003400)
    while model.state == "MODE" and model.timer < model.drain - 1 - latency:
        await cycles(dut, 1)
    assert model.timer == model.drain - 1 - latency
    bench.log = []
    await bench.apb.write(CONTROL, 1)
    await cycles(dut, 2)
    start = first(bench.log, lambda entry: entry["ctrl"]["cold_start"])
    assert bench.log[start]["active"]["rate"] == 2 and bench.log[start]["pending"] == 1
    bench.clear_status()
    tail = (model.frame_cycles << 2) + model.drain
    await cycles(dut, tail + 10)
    starts_seen = starts(bench.log, "cold_start")
    assert len(starts_seen) >= 2, f"{len(starts_seen)} cold starts"
    second = bench.log[starts_seen[1]]
    assert second["active"]["rate"] == 0 and second["pending"] == 0, "pending set not taken at the empty output"
    assert second["events"] >> IRQ["COMMIT_DONE"] & 1
    assert all(entry["state"] != "MODE" for entry in bench.log[start:]), "empty output drained again"


@cocotb.test()
async def mode_change_without_lock(dut):
    """A new mode at an empty output during a warm attempt starts cold at once, with COMMIT_DONE."""
    bench = await new_bench(dut, 100000)
    await bench.lock_and_save()
    assert await bench.lose_lock() == "warm_start"
    bench.inputs.update(pilot_event=0, agc_settled=1, timing_locked=1)
    await cycles(dut, 2 * bench.model.frame_cycles + bench.model.drain)
    assert bench.model.warm and bench.state() == "CMA"
    bench.log = []
    await commit_mode(bench, 0x00003401)
    await cycles(dut, 4)
    start = first(bench.log, lambda entry: entry["ctrl"]["cold_start"])
    shown = bench.log[start]
    assert shown["active"]["rate"] == 1 and shown["state"] == "AGC"
    assert shown["events"] >> IRQ["COMMIT_DONE"] & 1 and shown["events"] >> IRQ["COLD_START"] & 1
    assert all(entry["state"] != "MODE" for entry in bench.log)
    assert not bench.model.valid, "copy kept after the mode change"


@cocotb.test()
async def mode_change_in_fade(dut):
    """A new mode pending through a fade waits, keeps fade_detect, and is taken after the return."""
    bench = await new_bench(dut, 100000)
    await bench.lock_and_save()
    bench.log = []
    bench.inputs["power"] = 40
    await bench.until("FADE", 40)
    bench.inputs["pilot_event"] = 0
    await commit_mode(bench, 0x00003402)
    # Flywheel boundaries in the fade apply nothing
    for _ in range(3):
        await bench.boundary()
        await cycles(dut, 20)
    assert bench.state() == "FADE" and bench.model.pending == 1
    assert all(entry["fade_detect"] for entry in bench.log[first(bench.log, lambda e: e["fade"]):])
    bench.clear_status()
    bench.inputs["power"] = 160
    await bench.until("AGC", 20)
    assert bench.ctrl()["warm_start"] == 1 and bench.model.active["rate"] == 0
    bench.inputs.update(agc_settled=1, timing_locked=1)
    await cycles(dut, bench.model.frame_cycles + bench.model.drain + 20)
    start = starts(bench.log, "cold_start")
    assert start, "pending mode never taken"
    assert bench.log[start[0]]["active"]["rate"] == 2 and bench.log[start[0]]["pending"] == 0
    assert all(entry["state"] != "MODE" for entry in bench.log)


@cocotb.test()
async def mode_change_and_resets(dut):
    """preset_n in the drain changes nothing, rst_n in the drain starts cold in the new mode."""
    bench = await lock_with_boundary(dut)
    model = bench.model
    await commit_mode(bench, 0x00003401)
    bench.log = []
    await bench.boundary()
    await cycles(dut, 10)
    bench.preset_n = 0
    await cycles(dut, 3)
    bench.preset_n = 1
    await cycles(dut, model.drain)
    start = first(bench.log, lambda entry: entry["ctrl"]["cold_start"])
    hit = first(bench.log, lambda entry: entry["boundary"])
    assert start == hit + 1 + model.drain and bench.log[start]["active"]["rate"] == 1

    # rst_n in the drain: the release loads the committed set, which holds the new mode
    bench.clear_status()
    await bench.acquire()
    await commit_mode(bench, 0x00003402)
    await bench.boundary()
    await cycles(dut, 20)
    assert bench.state() == "MODE"
    bench.rst_n = 0
    await cycles(dut, 3)
    bench.rst_n = 1
    bench.log = []
    await cycles(dut, 4)
    start = first(bench.log, lambda entry: entry["ctrl"]["cold_start"])
    assert bench.log[start]["active"]["rate"] == 2 and bench.log[start]["pending"] == 0


@cocotb.test()
async def mode_change_beats_loss(dut):
    """A new mode at a boundary and the block that declares loss of signal in one cycle: the mode wins."""
    bench = await lock_with_boundary(dut)
    model = bench.model
    await commit_mode(bench, 0x00003401)
    bench.inputs["power"] = 40
    while model.low_count + 1 < model.active["los_blocks"]:
        await cycles(dut, 1)
    bench.log = []
    await bench.boundary()
    await cycles(dut, 3)
    hit = first(bench.log, lambda entry: entry["boundary"])
    assert bench.log[hit + 1]["state"] == "MODE" and not bench.log[hit + 1]["fade"]
    bench.inputs["power"] = 160
