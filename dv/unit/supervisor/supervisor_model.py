"""Cycle model of the link supervisor, written from its specification section."""

import copy

LINK = {"RESET": 0, "AGC": 1, "TIMING": 2, "CMA": 3, "FFT": 4, "FREQ": 5, "DD": 6, "FRAME": 7,
        "LOCKED": 8, "FADE": 9, "MODE": 10}
NAME = {value: key for key, value in LINK.items()}
LIMIT = {"AGC": 192, "TIMING": 2048, "CMA": 1024, "FFT": 2048, "FREQ": 896, "DD": 128, "FRAME": 544}
# Frame drain after a boundary and cycles of one frame at full rate, by TIMEOUT_SHIFT
MODE_DRAIN = {0: 73, 3: 145}
FRAME_CYCLES = {0: 64, 3: 512}
IRQ = {"LOCK": 0, "LOCK_LOST": 1, "FADE": 2, "SIGNAL_BACK": 3, "RESEED": 5, "COLD_START": 6,
       "COMMIT_DONE": 7}
RUN = {
    "AGC": {"agc_run"},
    "TIMING": {"agc_run", "timing_run"},
    "CMA": {"agc_run", "timing_run", "eq_run"},
    "FFT": {"agc_run", "timing_run", "eq_run"},
    "FREQ": {"agc_run", "timing_run", "eq_run", "freq_run"},
    "DD": {"agc_run", "timing_run", "eq_run", "freq_run", "eq_dd"},
    "FRAME": {"agc_run", "timing_run", "eq_run", "freq_run", "eq_dd", "frame_run"},
    "LOCKED": {"agc_run", "timing_run", "eq_run", "freq_run", "eq_dd", "frame_run"},
}
CTRL_FIELDS = ["hold", "cold_start", "warm_start", "agc_run", "timing_run", "eq_run", "eq_dd",
               "eq_reseed", "eq_seed", "snapshot", "promote", "saved_age", "fft_start", "freq_run",
               "frame_run", "frame_warm", "los_threshold"]
RETURN_BLOCKS = 4
WATCH_LOSS = {"AGC", "TIMING", "CMA", "FFT", "FREQ", "DD", "FRAME", "LOCKED"}
HELD = {"FADE", "MODE"}


class SupervisorModel:
    def __init__(self, cfg_default, fft_present=False, timeout_shift=0):
        self.cfg_default = cfg_default
        self.fft_present = fft_present
        self.shift = timeout_shift
        self.drain = MODE_DRAIN[timeout_shift]
        self.frame_cycles = FRAME_CYCLES[timeout_shift]
        self.timer_max = (1 << (12 + timeout_shift)) - 1
        self.committed = copy.deepcopy(cfg_default)
        self.reset()

    def limit(self, state):
        if state == "MODE":
            return self.drain
        return LIMIT.get(state, 4096) << self.shift

    def register_reset(self):
        """preset_n: the committed set in the register block returns to the defaults."""
        self.committed = copy.deepcopy(self.cfg_default)

    def reset(self):
        self.state = "RESET"
        self.held_from = "RESET"
        self.frame_tail = 0
        self.timer = 0
        self.seed = 0
        self.active = copy.deepcopy(self.cfg_default)
        self.pending_cfg = copy.deepcopy(self.cfg_default)
        self.pending = 0
        self.ctrl = {name: 0 for name in CTRL_FIELDS}
        self.fade = 0
        self.events = 0
        self.have_reference = False
        self.awaiting = False
        self.returned = False
        self.reference = 0          # power in steps of 1/256 (four more fraction bits)
        self.last_power = 0
        self.low_count = 0
        self.high_count = 0
        self.fade_min = 0

    def threshold(self):
        floor = self.active["los_floor"]
        dropped = (self.reference >> 4) - self.active["los_drop"]
        if self.have_reference and dropped > floor:
            return dropped
        return floor

    def step(self, ins):
        """Advance one clock edge with the inputs the edge samples."""
        # Committed set of the register block, which runs on preset_n
        if ins["commit"]:
            self.committed = copy.deepcopy(ins["shadow"])
        if not ins.get("preset_n", 1):
            self.register_reset()
        if not ins["rst_n"]:
            self.reset()
            return
        cfg = self.active
        state = self.state
        idle = self.frame_tail == 0
        apply = self.pending and state != "RESET" and (
            ins["frame_boundary"] or (not ins["frame_locked"] and idle))
        mode_change = apply and (self.pending_cfg["rate"] != cfg["rate"]
                                 or self.pending_cfg["modulation"] != cfg["modulation"])

        # Loss of signal
        threshold = self.threshold()
        power, power_valid = ins["power"], ins["power_valid"]
        clean = power_valid and not ins.get("power_sat", 0)
        low = power < threshold
        loss = (state in WATCH_LOSS and power_valid and low
                and self.low_count + 1 >= cfg["los_blocks"])
        rise = power >= self.fade_min + cfg["los_rise"] and power >= cfg["los_floor"]
        back = state == "FADE" and power_valid and rise and self.high_count + 1 >= RETURN_BLOCKS

        # Sequence
        next_state, restart, reseed = state, False, False
        failure = ins["eq_singular"] or ins["eq_false_lock"]
        timeout = self.timer == self.limit(state) - 1

        def lose_seed():
            nonlocal reseed, restart
            reseed = self.seed != 3
            restart = self.seed == 3

        if state == "RESET":
            restart = True
        elif mode_change:
            next_state = "MODE"
        elif loss:
            next_state = "FADE"
        elif state == "AGC":
            if ins["agc_settled"]:
                next_state = "TIMING"
            elif timeout:
                restart = True
        elif state == "TIMING":
            if ins["timing_locked"]:
                next_state = "CMA"
            elif timeout:
                restart = True
        elif state == "CMA":
            if failure or (timeout and not ins["cma_converged"]):
                lose_seed()
            elif ins["cma_converged"]:
                next_state = "FFT" if self.fft_present else "FREQ"
        elif state == "FFT":
            if ins["fft_done"]:
                next_state = "FREQ"
            elif timeout:
                restart = True
        elif state == "FREQ":
            if failure:
                lose_seed()
            elif ins["freq_locked"]:
                next_state = "DD"
            elif timeout:
                restart = True
        elif state == "DD":
            if failure:
                lose_seed()
            elif timeout:
                next_state = "FRAME"
        elif state == "FRAME":
            if ins["frame_locked"]:
                next_state = "LOCKED"
            elif failure or timeout:
                lose_seed()
        elif state == "LOCKED":
            if ins["lock_lost"] or not ins["frame_locked"]:
                restart = True
        elif state == "FADE":
            if back:
                restart = True
        elif state == "MODE":
            if timeout:
                restart = True
        if restart:
            next_state = "AGC"
        elif reseed:
            next_state = "CMA"

        # Outputs of this edge
        source = next_state
        if next_state in HELD:
            source = self.held_from if state in HELD else state
        ctrl = {name: 0 for name in CTRL_FIELDS}
        for name in RUN.get(source, set()):
            ctrl[name] = 1
        ctrl["hold"] = int(next_state in HELD)
        ctrl["cold_start"] = int(restart)
        ctrl["eq_reseed"] = int(reseed)
        ctrl["eq_seed"] = 0 if restart else (self.seed + 1) % 4 if reseed else self.seed
        ctrl["fft_start"] = int(next_state == "FFT" and state != "FFT")
        ctrl["los_threshold"] = threshold
        events = 0
        if next_state == "LOCKED" and state != "LOCKED":
            events |= 1 << IRQ["LOCK"]
        if state == "LOCKED" and next_state != "LOCKED":
            events |= 1 << IRQ["LOCK_LOST"]
        if next_state == "FADE" and state != "FADE":
            events |= 1 << IRQ["FADE"]
        if state == "FADE" and back:
            events |= 1 << IRQ["SIGNAL_BACK"]
        if reseed:
            events |= 1 << IRQ["RESEED"]
        if restart:
            events |= 1 << IRQ["COLD_START"]
        if apply:
            events |= 1 << IRQ["COMMIT_DONE"]

        # Loss-of-signal state
        if state not in WATCH_LOSS or (power_valid and not low):
            self.low_count = 0
        elif power_valid:
            self.low_count = min(self.low_count + 1, 255)
        if loss:
            self.high_count = 0
            self.fade_min = power
        elif state == "FADE" and power_valid:
            self.high_count = self.high_count + 1 if rise else 0
            self.fade_min = min(self.fade_min, power)
        lock_entry = next_state == "LOCKED" and state != "LOCKED"
        step = self.reference + (((power << 4) - self.reference) >> 4)
        if back:
            # Reference from the first block without saturation, the floor alone until then
            self.have_reference = clean
            self.awaiting = not clean
            self.returned = True
            if clean:
                self.reference = power << 4
        elif lock_entry:
            self.have_reference = True
            self.awaiting = False
            self.returned = False
            self.reference = (power if clean else self.last_power) << 4
        elif self.awaiting and clean:
            self.have_reference = True
            self.awaiting = False
            self.reference = power << 4
        elif clean and state == "LOCKED" and not low:
            self.reference = step
        elif clean and self.returned and not self.awaiting and state != "FADE":
            self.reference = step
        elif (clean and self.have_reference and not self.returned and state not in ("LOCKED", "FADE")
              and power > (self.reference >> 4)):
            self.reference = power << 4
        if clean:
            self.last_power = power

        # Output frame still running
        if ins["frame_boundary"]:
            self.frame_tail = (self.frame_cycles << cfg["rate"]) + self.drain
        elif self.frame_tail:
            self.frame_tail -= 1

        # Configuration
        if state == "RESET":
            self.active = copy.deepcopy(self.committed)
        elif apply:
            self.active = copy.deepcopy(self.pending_cfg)
        if ins["commit"]:
            self.pending_cfg = copy.deepcopy(ins["shadow"])
            self.pending = 1
        elif apply:
            self.pending = 0

        # State
        if next_state in HELD and state not in HELD:
            self.held_from = state
        if next_state != state or restart or reseed or mode_change:
            self.timer = 0
        elif self.timer != self.timer_max:
            self.timer += 1
        if restart:
            self.seed = 0
        elif reseed:
            self.seed = (self.seed + 1) % 4
        self.state = next_state
        self.ctrl = ctrl
        self.fade = int(next_state == "FADE")
        self.events = events
