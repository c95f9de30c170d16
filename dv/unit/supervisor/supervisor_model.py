"""Cycle model of the link supervisor, written from its specification section."""

import copy

LINK = {"RESET": 0, "AGC": 1, "TIMING": 2, "CMA": 3, "FFT": 4, "FREQ": 5, "DD": 6, "FRAME": 7,
        "LOCKED": 8, "FADE": 9, "MODE": 10}
NAME = {value: key for key, value in LINK.items()}
LIMIT = {"AGC": 192, "TIMING": 2048, "CMA": 1024, "FFT": 2048, "FREQ": 896, "DD": 128, "FRAME": 544}
WARM_LIMIT = {"AGC": 128, "TIMING": 384, "CMA": 1024, "FREQ": 256, "DD": 128, "FRAME": 272}
# A fade that lasts this long ends in a cold start, warm attempt or not
FADE_TIMEOUT = 4000
SEEDS = 16
COLD_MATRICES = 4
WARM_MATRICES = 2
# Saved loop state: pilot blocks before a snapshot, loop-to-pilot lag, late pilot blocks to promote
GOOD_BLOCKS = 4
JUDGE_LAG = 128
COVER_BLOCKS = 4
AGE_MAX = (1 << 24) - 1
POWER_MAX = 511
# Frame drain after a boundary and cycles of one frame at full rate, by TIMEOUT_SHIFT
MODE_DRAIN = {0: 77, 3: 177}
FRAME_CYCLES = {0: 64, 3: 512}
IRQ = {"LOCK": 0, "LOCK_LOST": 1, "FADE": 2, "SIGNAL_BACK": 3, "RESEED": 5, "COLD_START": 6,
       "COMMIT_DONE": 7, "SLIP_RATE": 10}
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
ACQUIRE = {"AGC", "TIMING", "CMA", "FFT", "FREQ", "DD", "FRAME"}
WATCH_LOSS = ACQUIRE | {"LOCKED"}
EPISODE_FROM = {"RESET", "LOCKED", "FADE", "MODE"}
HELD = {"FADE", "MODE"}


class SupervisorModel:
    def __init__(self, cfg_default, timeout_shift=0):
        self.cfg_default = cfg_default
        self.shift = timeout_shift
        self.drain = MODE_DRAIN[timeout_shift]
        self.frame_cycles = FRAME_CYCLES[timeout_shift]
        self.timer_max = (1 << (12 + timeout_shift)) - 1
        self.committed = copy.deepcopy(cfg_default)
        self.reset()

    def limit(self, state, warm=False):
        if state == "MODE":
            return self.drain
        if state == "FADE":
            return FADE_TIMEOUT << self.shift
        table = WARM_LIMIT if warm else LIMIT
        if state not in table:
            # No timeout: the saturated timer
            return self.timer_max + 1
        return table[state] << self.shift

    def register_reset(self):
        """preset_n: the committed set in the register block returns to the defaults."""
        self.committed = copy.deepcopy(self.cfg_default)

    def reset(self):
        self.state = "RESET"
        self.held_from = "RESET"
        self.frame_tail = 0
        self.timer = 0
        # The first cold start steps the entry from 15 to 0
        self.seed = SEEDS - 1
        self.tries = 0
        self.warm = False
        self.rise_armed = False
        self.attempt_min = POWER_MAX
        self.low_seen = False
        self.rise_count = 0
        self.good_run = 0
        self.snap_pending = False
        self.snap_age = 0
        self.cover = 0
        self.valid = False
        self.failed = False
        self.age = 0
        self.frames = 0
        self.slips = 0
        self.slip_raised = False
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
        self.low_level = 0          # level of the low run, 1/4 filter, four more fraction bits
        self.high_count = 0
        self.fade_level = 0         # filtered fade power, four more fraction bits
        self.fade_floor = 0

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
        ready = self.pending and state not in ("RESET", "MODE") and (
            ins["frame_boundary"] or (not ins["frame_locked"] and idle))
        new_mode = (self.pending_cfg["rate"] != cfg["rate"]
                    or self.pending_cfg["modulation"] != cfg["modulation"])
        # A new mode drains the frame that a boundary ended, starts cold at once at an empty
        # output, and waits for the end of a fade
        mode_change = ready and new_mode and state != "FADE" and bool(ins["frame_boundary"])
        mode_now = ready and new_mode and state != "FADE" and not ins["frame_boundary"]
        drained = state == "MODE" and self.timer == self.drain - 1
        apply = (ready and not new_mode) or mode_now or drained

        # Loss of signal
        threshold = self.threshold()
        power, power_valid = ins["power"], ins["power_valid"]
        clean = power_valid and not ins.get("power_sat", 0)
        low = power < threshold
        # The low run's level seeds the fade's floor
        if self.low_count == 0:
            low_next = power << 4
        else:
            low_next = self.low_level + (((power << 4) - self.low_level) >> 2)
        loss = (state in WATCH_LOSS and power_valid and low
                and self.low_count + 1 >= cfg["los_blocks"])
        # Return: los_return above the lowest value of the fade's filtered power, and at the floor
        rise = power >= self.fade_floor + cfg["los_return"] and power >= cfg["los_floor"]
        back = state == "FADE" and power_valid and rise and self.high_count + 1 >= RETURN_BLOCKS

        # Power rise during an attempt
        watch_rise = state in ACQUIRE and self.rise_armed
        rise_seen = (self.low_seen and power >= self.attempt_min + cfg["los_rise"]
                     and power >= cfg["los_floor"])
        power_rise = watch_rise and power_valid and rise_seen and self.rise_count + 1 >= RETURN_BLOCKS

        # Status flags are stale in the cycle of our own start or re-seed pulse
        status = dict(ins)
        if self.ctrl["cold_start"] or self.ctrl["warm_start"] or self.ctrl["eq_reseed"]:
            for name in ("agc_settled", "timing_locked", "cma_converged", "eq_singular",
                         "eq_false_lock", "fft_done", "freq_locked"):
                status[name] = 0
        if self.ctrl["fft_start"]:
            status["fft_done"] = 0

        # Sequence
        next_state, restart, reseed, warm_go, expired = state, False, False, False, False
        failure = status["eq_singular"] or status["eq_false_lock"]
        timeout = self.timer == self.limit(state, self.warm) - 1
        last_matrix = self.tries == (WARM_MATRICES if self.warm else COLD_MATRICES) - 1

        def lose_matrix():
            nonlocal reseed, restart
            reseed = not last_matrix
            restart = last_matrix

        def start(rise=False):
            nonlocal restart, warm_go
            warm_go = self.valid and (rise or not self.failed)
            restart = not warm_go

        if state == "RESET":
            restart = True
        elif mode_change:
            next_state = "MODE"
        elif mode_now:
            restart = True
        elif loss:
            next_state = "FADE"
        elif state == "AGC":
            if status["agc_settled"]:
                next_state = "TIMING"
            elif timeout:
                restart = True
        elif state == "TIMING":
            if status["timing_locked"]:
                next_state = "CMA"
            elif timeout:
                restart = True
        elif state == "CMA":
            if failure or (timeout and not status["cma_converged"]):
                lose_matrix()
            elif status["cma_converged"]:
                next_state = "FREQ" if self.warm else "FFT"
        elif state == "FFT":
            if failure:
                lose_matrix()
            elif status["fft_done"]:
                next_state = "FREQ"
            elif timeout:
                restart = True
        elif state == "FREQ":
            if failure:
                lose_matrix()
            elif status["freq_locked"]:
                next_state = "DD"
            elif timeout:
                restart = True
        elif state == "DD":
            if failure:
                lose_matrix()
            elif timeout:
                next_state = "FRAME"
        elif state == "FRAME":
            if ins["frame_locked"]:
                next_state = "LOCKED"
            elif failure or timeout:
                lose_matrix()
        elif state == "LOCKED":
            # A false lock in lock restarts warm on the next start matrix, never on the held taps
            if status["eq_false_lock"]:
                start()
                reseed = warm_go
            elif ins["lock_lost"] or not ins["frame_locked"]:
                start()
        elif state == "FADE":
            if back:
                start()
            elif timeout:
                restart = expired = True
        elif state == "MODE":
            if timeout:
                restart = True
        rise_restart = power_rise and next_state == state and not (restart or reseed or warm_go)
        if rise_restart:
            start(rise=True)
        episode = ((restart or warm_go) and state in EPISODE_FROM) or mode_now
        if restart or warm_go:
            next_state = "AGC"
        elif reseed:
            next_state = "CMA"
        warm_next = warm_go or (self.warm and not restart)
        if restart or warm_go:
            tries_next = int(reseed)
        else:
            tries_next = self.tries + 1 if reseed else self.tries
        seed_next = (self.seed + 1) % SEEDS if (restart or reseed) else self.seed

        # Saved loop state
        in_lock = state == "LOCKED" and next_state == "LOCKED"
        bad = any(ins.get("pilot_error", [0, 0]))
        block = any(ins.get("pilot_event", [0, 0]))
        late = self.snap_pending and self.snap_age >= JUDGE_LAG
        promote = (in_lock and late and block and not bad
                   and self.cover + 1 >= COVER_BLOCKS)
        if not in_lock or bad:
            good_run = 0
        elif block:
            good_run = min(self.good_run + 1, GOOD_BLOCKS)
        else:
            good_run = self.good_run
        snapshot = in_lock and (not self.snap_pending or promote) and good_run >= GOOD_BLOCKS
        age_next = min((self.snap_age if promote else self.age) + 1, AGE_MAX)
        frozen = warm_next and next_state in ACQUIRE and not warm_go

        failed_next = (self.failed or (restart and self.warm and state in ACQUIRE)) and not promote

        # Slip-rate window
        slip = ins.get("slip_event", 0)
        window_end = ins["frame_boundary"] and self.frames + 1 >= 1 << cfg["slip_rate_window"]
        if window_end:
            frames_next, slips_next = 0, slip
        else:
            frames_next = self.frames + ins["frame_boundary"]
            slips_next = min(self.slips + slip, 255)
        limit = cfg["slip_rate_limit"]
        slip_rate = (limit != 0 and slips_next >= limit
                     and (window_end or not self.slip_raised))
        self.slip_raised = slip_rate or (self.slip_raised and not window_end)

        # Outputs of this edge
        source = next_state
        if next_state in HELD:
            source = self.held_from if state in HELD else state
        ctrl = {name: 0 for name in CTRL_FIELDS}
        for name in RUN.get(source, set()):
            ctrl[name] = 1
        ctrl["hold"] = int(next_state in HELD)
        ctrl["cold_start"] = int(restart)
        ctrl["warm_start"] = int(warm_go)
        ctrl["eq_reseed"] = int(reseed)
        ctrl["eq_seed"] = seed_next
        ctrl["fft_start"] = int(next_state == "FFT" and state != "FFT")
        ctrl["frame_warm"] = int(warm_next and next_state == "FRAME")
        ctrl["snapshot"] = int(snapshot)
        ctrl["promote"] = int(promote)
        ctrl["saved_age"] = self.ctrl["saved_age"] if frozen else age_next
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
        if slip_rate:
            events |= 1 << IRQ["SLIP_RATE"]

        # Saved-state registers
        if snapshot:
            self.snap_pending, self.snap_age, self.cover = True, 0, 0
        else:
            if promote or bad or not in_lock:
                self.snap_pending = False
            elif late and block:
                self.cover += 1
            self.snap_age = min(self.snap_age + 1, AGE_MAX)
        self.good_run = good_run
        self.age = age_next
        if promote:
            self.valid = True
        elif mode_change or mode_now:
            self.valid = False
        self.failed = failed_next
        self.frames, self.slips = frames_next, slips_next

        # Rise registers
        if episode:
            self.rise_armed = True
            self.attempt_min = POWER_MAX
            self.low_seen = False
            self.rise_count = 0
        elif rise_restart:
            self.rise_armed = False
        elif watch_rise and power_valid:
            self.rise_count = min(self.rise_count + 1, RETURN_BLOCKS) if rise_seen else 0
            if low:
                self.low_seen = True
                self.attempt_min = min(self.attempt_min, power)

        # Loss-of-signal state
        if state not in WATCH_LOSS or (power_valid and not low):
            self.low_count = 0
        elif power_valid:
            self.low_count = min(self.low_count + 1, 255)
            self.low_level = low_next
        if loss:
            self.high_count = 0
            self.fade_level = low_next
            self.fade_floor = low_next >> 4
        elif state == "FADE":
            if power_valid:
                self.high_count = self.high_count + 1 if rise else 0
            self.fade_floor = min(self.fade_floor, self.fade_level >> 4)
            if clean:
                self.fade_level += ((power << 4) - self.fade_level) >> 4
        lock_entry = next_state == "LOCKED" and state != "LOCKED"
        step = self.reference + (((power << 4) - self.reference) >> 4)
        if expired:
            # A fade that timed out leaves no reference, as after reset
            self.have_reference = self.awaiting = self.returned = False
        elif back:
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
        if next_state != state or restart or reseed or warm_go:
            self.timer = 0
        elif self.timer != self.timer_max:
            self.timer += 1
        self.seed = seed_next
        self.tries = tries_next
        self.warm = warm_next
        self.state = next_state
        self.ctrl = ctrl
        self.fade = int(next_state == "FADE")
        self.events = events
