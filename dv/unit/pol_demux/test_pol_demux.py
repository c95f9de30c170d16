"""Unit tests of scv_pol_demux against the bit-exact model."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import pol_demux_model as model
import pol_demux_stimulus as stim

SAMPLE_W = 10
SYM_W = 10
ERR_W = 10
TAG_W = 8
FLAGS_W = 9
RETURN_LATENCY = 32
CYCLE_LIMIT = int(os.environ.get("SCV_TIMEOUT_CYCLES", "60000"))


def pack(values, width):
    mask = (1 << width) - 1
    out = 0
    for value in reversed(np.asarray(values, dtype=np.int64).ravel().tolist()):
        out = (out << width) | (int(value) & mask)
    return out


def unpack(word, width, count):
    mask = (1 << width) - 1
    half = 1 << (width - 1)
    out = np.empty(count, dtype=np.int64)
    for k in range(count):
        value = (word >> (k * width)) & mask
        out[k] = value - (1 << width) if value & half else value
    return out


def bits(values):
    out = 0
    for k, value in enumerate(np.asarray(values).ravel().tolist()):
        out |= (1 if value else 0) << k
    return out


class Bench:
    """Drives one input dictionary per cycle, records DUT outputs, and checks them against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.lanes = int(dut.LANES.value)
        self.rng = np.random.default_rng(seed)
        self.model = model.PolDemuxModel(self.lanes)
        self.cycle = 0
        self.inputs = []
        self.outputs = []
        self.pending_errors = {}
        self.prev_errors = None
        self.errors_phase = np.zeros(2)
        self.error_valid_rate = 1.0
        self.mismatches = 0
        self.compared_outputs = 0
        self.compared_updates = 0
        self.tag = 0
        self.ctrl = dict(rst_n=1, rate=0, cma_step=8, dd_step=9, agc_target=model.AGC_TARGET_DEFAULT,
                         modulation=0, bpsk_gate=model.BPSK_GATE_DEFAULT, hold=0, cold_start=0, eq_run=1,
                         eq_dd=0, eq_reseed=0, eq_seed=0, warm_start=0, snapshot=0, promote=0,
                         frame_locked=0, pilot_event=(0, 0), pilot_error=(0, 0))
        self.flags_seen = []
        self.out_blocks = []
        self.next_valid = 0
        self.dd_errors = stim.dd_errors
        self.converged = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle()
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await Timer(100, unit="ps")
        self.ctrl['rst_n'] = 1

    def idle(self):
        d = self.dut
        d.in_valid.value = 0
        d.in_tag.value = 0
        d.in_data.value = 0
        d.in_sat.value = 0
        d.in_low_power.value = 0
        d.dd_valid.value = 0
        d.dd_tag.value = 0
        d.dd_err_data.value = 0
        d.dd_err_valid.value = 0

    def block(self, z, sat=None, low_power=None):
        lanes = self.lanes
        if sat is None:
            sat = np.zeros((2, lanes), dtype=np.int64)
        if low_power is None:
            low_power = np.zeros((2, lanes), dtype=np.int64)
        flags = sat * model.FLAG_SAT + low_power * model.FLAG_LOW_POWER
        entry = dict(in_valid=1, in_tag=self.tag, in_z=z.reshape(2, lanes, 2, 2), in_flags=flags,
                     sat=sat, low_power=low_power)
        self.tag = (self.tag + 1) % 256
        return entry

    async def run_cycle(self, entry):
        """Apply the inputs of one cycle, then read what the outputs show in that cycle."""
        inp = dict(self.ctrl)
        inp.update(in_valid=0, in_tag=0, in_z=None, in_flags=None, dd_valid=0)
        if entry is not None:
            inp.update(entry)
        if self.cycle in self.pending_errors:
            inp.update(self.pending_errors.pop(self.cycle))
        d = self.dut
        d.rst_n.value = int(inp['rst_n'])
        d.rate.value = int(inp['rate'])
        d.cma_step.value = int(inp['cma_step'])
        d.dd_step.value = int(inp['dd_step'])
        d.agc_target.value = int(inp['agc_target'])
        d.modulation.value = int(inp['modulation'])
        d.bpsk_gate.value = int(inp['bpsk_gate'])
        d.hold.value = int(inp['hold'])
        d.cold_start.value = int(inp['cold_start'])
        d.eq_run.value = int(inp['eq_run'])
        d.eq_dd.value = int(inp['eq_dd'])
        d.eq_reseed.value = int(inp['eq_reseed'])
        d.eq_seed.value = int(inp['eq_seed'])
        d.warm_start.value = int(inp['warm_start'])
        d.snapshot.value = int(inp['snapshot'])
        d.promote.value = int(inp['promote'])
        d.frame_locked.value = int(inp['frame_locked'])
        d.pilot_event.value = bits(inp['pilot_event'])
        d.pilot_error.value = bits(inp['pilot_error'])
        d.in_valid.value = int(inp['in_valid'])
        if inp['in_valid']:
            d.in_tag.value = int(inp['in_tag'])
            d.in_data.value = pack(inp['in_z'], SAMPLE_W)
            d.in_sat.value = bits(inp['sat'])
            d.in_low_power.value = bits(inp['low_power'])
        d.dd_valid.value = int(inp['dd_valid'])
        if inp['dd_valid']:
            d.dd_tag.value = int(inp['dd_tag'])
            d.dd_err_data.value = pack(inp['dd_err'], ERR_W)
            d.dd_err_valid.value = bits(inp['dd_err_valid'])

        # Outputs of this cycle are the registers before the coming edge
        await ReadOnly()
        shown = self.read_outputs()
        expected = self.model.step(inp)
        self.compare(shown, expected)
        self.converged = shown['cma_converged']
        if not inp['rst_n']:
            self.pending_errors.clear()
            self.prev_errors = None
        elif shown['out_valid']:
            self.out_blocks.append((self.cycle, shown))
            self.return_errors(shown)
        await RisingEdge(d.clk)
        await Timer(100, unit="ps")
        self.cycle += 1
        assert self.cycle < CYCLE_LIMIT, "cycle watchdog"
        return shown

    def read_outputs(self):
        d = self.dut
        lanes = self.lanes
        shown = dict(out_valid=int(d.out_valid.value), cma_converged=int(d.cma_converged.value),
                     tap_update=int(d.tap_update.value), singular=int(d.eq_singular.value),
                     false_lock=int(d.eq_false_lock.value))
        shown['long'] = unpack(d.long_taps.value.to_unsigned(), model.LONG_TO_SHORT + 12,
                               4 * 9 * 2).reshape(2, 2, 9, 2)
        shown['center'] = unpack(d.center_tap.value.to_unsigned(), 12, 8).reshape(2, 2, 2)
        if shown['out_valid']:
            shown['out_tag'] = int(d.out_tag.value)
            shown['out_y'] = unpack(d.out_data.value.to_unsigned(), SYM_W, 2 * lanes * 2).reshape(2, lanes, 2)
            flags = d.out_flags.value.to_unsigned()
            shown['out_flags'] = np.array([(flags >> (FLAGS_W * k)) & ((1 << FLAGS_W) - 1) for k in range(2 * lanes)]).reshape(2, lanes)
        return shown

    def compare(self, shown, expected):
        ok = shown['out_valid'] == int(expected['out_valid'])
        if ok and shown['out_valid']:
            ok = (shown['out_tag'] == expected['out_tag'] and np.array_equal(shown['out_y'], expected['out_y'])
                  and np.array_equal(shown['out_flags'], expected['out_flags']))
            self.compared_outputs += 1
        ok = ok and shown['cma_converged'] == int(expected['cma_converged'])
        ok = ok and shown['singular'] == int(expected['singular'])
        ok = ok and shown['false_lock'] == int(expected['false_lock'])
        ok = ok and np.array_equal(shown['long'], expected['long'])
        ok = ok and np.array_equal(shown['center'], expected['center'])
        self.flags_seen.append((shown['singular'], shown['false_lock']))
        if shown['tap_update']:
            self.compared_updates += 1
        if not ok:
            self.mismatches += 1
            if self.mismatches <= 5:
                self.dut._log.error("cycle %d: DUT %s model %s", self.cycle,
                                    {k: v for k, v in shown.items() if k not in ('long', 'center')},
                                    {k: v for k, v in expected.items() if k not in ('long', 'center')})
                if not np.array_equal(shown['long'], expected['long']):
                    self.dut._log.error("taps DUT %s model %s", shown['long'][:, :, 4].tolist(),
                                        expected['long'][:, :, 4].tolist())

    def return_errors(self, shown):
        """Return DD errors as the cpe does: CPE_LAG lanes later, RETURN_LATENCY cycles after our output."""
        lanes = self.lanes
        lag = model.CPE_LAG
        err = self.dd_errors(shown['out_y'], self.errors_phase)
        valid = self.rng.random((2, lanes)) < self.error_valid_rate
        if self.prev_errors is None:
            prev_err = np.zeros_like(err)
            prev_valid = np.zeros((2, lanes), dtype=bool)
        else:
            prev_err, prev_valid = self.prev_errors
        block = np.zeros_like(err)
        block_valid = np.zeros((2, lanes), dtype=bool)
        block[:, lag:] = err[:, :lanes - lag]
        block_valid[:, lag:] = valid[:, :lanes - lag]
        block[:, :lag] = prev_err[:, lanes - lag:]
        block_valid[:, :lag] = prev_valid[:, lanes - lag:]
        self.prev_errors = (err, valid)
        self.pending_errors[self.cycle + RETURN_LATENCY] = dict(
            dd_valid=1, dd_tag=shown['out_tag'], dd_err=block, dd_err_valid=block_valid)

    def report(self, name):
        self.dut._log.info("%s: %d cycles, %d output blocks and %d tap updates compared, %d mismatches",
                           name, self.cycle, self.compared_outputs, self.compared_updates, self.mismatches)
        assert self.compared_outputs > 0
        assert self.mismatches == 0, f"{self.mismatches} cycles differ from the model"


def cadence_gap(rng, rate, bubble_rate):
    base = {0: 1, 1: 2, 2: 4}[rate]
    gap = base
    while rng.random() < bubble_rate:
        gap += 1
    return gap


async def drive(bench, channel, cycles, rate=0, bubble_rate=0.0, sat_rate=0.0, low_power_rate=0.0,
                hook=None):
    """Run cycles with valid blocks in the cadence of the rate mode plus random bubbles."""
    end = bench.cycle + cycles
    while bench.cycle < end:
        if hook is not None:
            hook(bench)
        entry = None
        if bench.cycle >= bench.next_valid:
            z, _ = channel.samples(bench.lanes)
            sat = (bench.rng.random((2, bench.lanes)) < sat_rate).astype(np.int64)
            low = (bench.rng.random((2, bench.lanes)) < low_power_rate).astype(np.int64)
            entry = bench.block(z, sat, low)
            bench.next_valid = bench.cycle + cadence_gap(bench.rng, rate, bubble_rate)
        await bench.run_cycle(entry)


def estimate_phase(bench, count=40):
    y = np.concatenate([shown['out_y'] for _, shown in bench.out_blocks[-count:]], axis=1)
    z = y[..., 0] + 1j * y[..., 1]
    return np.angle(-np.sum(z ** 4, axis=1)) / 4


def steps_for(bench):
    """The reduced build takes a quarter of the gradient lanes, so its steps are four times larger."""
    return (8, 9) if bench.lanes >= 33 else (6, 7)


@cocotb.test()
async def test_cma_bubbles(dut):
    bench = Bench(dut, 11)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    bench.ctrl.update(cma_step=steps_for(bench)[0])
    await drive(bench, channel, 3000, rate=0, bubble_rate=0.1, sat_rate=0.01, low_power_rate=0.01)
    bench.report("cma_bubbles")



def expected_flags(sat, lanes):
    """Output sat and burst of every symbol from the input flags: sat from the main taps, burst for a
    burst symbol in reach, n - 3 to n + 2.

    A burst symbol is clipped on one polarization while the other is clipped on it or on a neighbour.
    The last output lane of a block sees symbol n + 2 as the newest of its block, with no later
    neighbour yet, so there a clip on either polarization of that symbol counts.
    """
    near = sat.copy()
    near[:, 1:] |= sat[:, :-1]
    near[:, :-1] |= sat[:, 1:]
    burst = (sat[0] & near[1]) | (sat[1] & near[0])
    rules = []
    for symbol in range(2, sat.shape[1] - 2):
        main = sat[:, symbol - 1:symbol + 1].any()
        reach = burst[max(symbol - 3, 0):symbol + 3].any()
        if (symbol + 2) % lanes == lanes - 1 and sat[:, symbol + 2].any():
            reach = True
        rules.append((bool(main), bool(reach)))
    return np.array(rules)


@cocotb.test()
async def test_clip_burst(dut):
    """Bursts clipped on both polarizations set burst on every output in reach; sat comes from the main taps."""
    bench = Bench(dut, 17)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    bench.ctrl.update(cma_step=steps_for(bench)[0])
    lanes = bench.lanes
    blocks = 400
    sat = (bench.rng.random((2, blocks * lanes)) < 0.01).astype(np.int64)
    # bursts of 1, 2, 7 and 30 symbols, starting on and off block edges, and one of 5 whose edges
    # clip one polarization a symbol early and the other a symbol late
    bursts = [(40 * lanes, 1), (90 * lanes - 1, 2), (150 * lanes + 3, 7), (250 * lanes - 4, 30)]
    for first, length in bursts:
        sat[:, first:first + length] = 1
    edged = 330 * lanes + 2
    sat[:, edged - 8:edged + 14] = 0
    sat[:, edged:edged + 5] = 1
    sat[0, edged - 1] = 1
    sat[1, edged + 5] = 1
    for block in range(blocks):
        z, _ = channel.samples(lanes)
        await bench.run_cycle(bench.block(z, sat[:, block * lanes:(block + 1) * lanes]))
        if bench.rng.random() < 0.1:
            await bench.run_cycle(None)
    await drive(bench, channel, 20)

    # output lane j of block t is symbol t * LANES + j - 2
    shown = np.concatenate([out['out_flags'][0] for _, out in bench.out_blocks])
    shown_sat = (shown & model.FLAG_SAT) != 0
    shown_burst = (shown & model.FLAG_BURST) != 0
    symbols = np.arange(2, blocks * lanes - 2)
    expected = expected_flags(sat, lanes)
    for name, seen, rule in (("sat", shown_sat, expected[:, 0]), ("burst", shown_burst, expected[:, 1])):
        wrong = symbols[seen[symbols + 2] != rule]
        assert wrong.size == 0, f"{name} differs from the rule at symbols {wrong[:8].tolist()}"
    for first, length in bursts:
        assert shown_burst[first:first + length + 5].all(), f"burst at {first} left an output in reach unmarked"
    assert shown_burst[edged - 1:edged + 5 + 6].all(), "an output in reach of a burst edge left unmarked"
    assert not shown_burst[edged - 2] and not shown_burst[edged + 5 + 6], "burst edges marked past their reach"

    flagged = shown_sat[symbols + 2] | shown_burst[symbols + 2]
    away = np.ones(symbols.size, dtype=bool)
    for first, length in bursts + [(edged - 1, 7)]:
        away &= (symbols < first - 2) | (symbols >= first + length + 3)
    dut._log.info("clip_burst: %d symbols away from bursts, %.4f with sat, %.4f with sat or burst",
                  away.sum(), expected[away, 0].mean(), flagged[away].mean())
    bench.report("clip_burst")

async def cma_then_dd(dut, rate, seed):
    bench = Bench(dut, seed)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    cma, dd = steps_for(bench)
    bench.ctrl.update(rate=rate, cma_step=cma, dd_step=dd)
    bench.error_valid_rate = 0.95
    await drive(bench, channel, 2000, rate=rate, bubble_rate=0.05, sat_rate=0.005)
    bench.errors_phase = estimate_phase(bench)
    bench.ctrl['eq_dd'] = 1
    await drive(bench, channel, 2000, rate=rate, bubble_rate=0.05, sat_rate=0.005)
    bench.report(f"rate {rate}")
    assert not any(map(any, bench.flags_seen)), "a detector fired on a good channel"



@cocotb.test()
async def test_dd_cadence_full(dut):
    await cma_then_dd(dut, 0, 21)


@cocotb.test()
async def test_dd_cadence_half(dut):
    await cma_then_dd(dut, 1, 22)


@cocotb.test()
async def test_dd_cadence_quarter(dut):
    await cma_then_dd(dut, 2, 23)


@cocotb.test()
async def test_control(dut):
    bench = Bench(dut, 31)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    bench.ctrl.update(cma_step=steps_for(bench)[0])
    await drive(bench, channel, 300, bubble_rate=0.05)
    bench.ctrl['hold'] = 1
    await drive(bench, channel, 100, bubble_rate=0.05)
    bench.ctrl.update(hold=0, eq_run=0)
    await drive(bench, channel, 100, bubble_rate=0.05)
    bench.ctrl['eq_run'] = 1
    for seed in (1, 2, 3, 0):
        bench.ctrl.update(eq_reseed=1, eq_seed=seed)
        await drive(bench, channel, 1)
        bench.ctrl['eq_reseed'] = 0
        await drive(bench, channel, 150, bubble_rate=0.05)
    bench.ctrl.update(cold_start=1, eq_seed=2)
    await drive(bench, channel, 3)
    bench.ctrl.update(cold_start=0, cma_step=5)
    await drive(bench, channel, 200, bubble_rate=0.05)
    bench.ctrl.update(eq_dd=1, dd_step=4)
    await drive(bench, channel, 200, bubble_rate=0.05)
    bench.ctrl.update(eq_dd=0, hold=1, eq_reseed=1, eq_seed=1)
    await drive(bench, channel, 2)
    bench.ctrl.update(hold=0, eq_reseed=0, cma_step=0)
    await drive(bench, channel, 100, bubble_rate=0.05)
    bench.report("control")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = Bench(dut, 41)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    cma, dd = steps_for(bench)
    bench.ctrl.update(cma_step=cma, dd_step=dd, eq_dd=1)
    await drive(bench, channel, 400, bubble_rate=0.1)
    for length in (1, 3):
        bench.ctrl['rst_n'] = 0
        await drive(bench, channel, length)
        bench.ctrl['rst_n'] = 1
        bench.prev_errors = None
        await drive(bench, channel, 300, bubble_rate=0.1)
    bench.report("reset")


# Gain targets and DD steps: the default, the reported word, a low target, the rounding bounds either
# side of 64, and both ends of the shift with its clamps
GAIN_CASES = [(64, 9), (89, 8), (45, 9), (76, 9), (77, 9), (53, 9), (54, 9), (107, 7), (108, 7),
              (215, 0), (216, 0), (255, 11), (255, 15), (2, 12), (1, 12), (0, 12), (1, 11)]


async def sweep_shifts(dut, bench, channel, cases, field, shift_of):
    """Each (target, step) case in turn, two periods each so that the shift shown is that of the last dump."""
    for target, step in cases:
        bench.ctrl.update(agc_target=target, **{field: step})
        await drive(bench, channel, 2 * model.PERIOD)
        expected = shift_of(step, target)
        shown = int(dut.update_shift.value)
        dut._log.info("%s: target %d, step %d, shift %d", field, target, step, shown)
        assert shown == expected, f"{field}: target {target}, step {step}: shift {shown}, model {expected}"


@cocotb.test()
async def test_dd_gain_shift(dut):
    """The DD shift follows the gain target, first on a channel at the level of target 89, then in a sweep."""
    bench = Bench(dut, 47)
    await bench.start()
    cma, dd = steps_for(bench)
    assert [model.gain_shift(target) for target in (64, 89, 45)] == [0, 1, -1]

    # A signal 89/64 above the usual level, with the step one lower as in the reported loop word
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20, amplitude=100.0 * 89 / 64)
    sent = record_sent(channel)
    bench.ctrl.update(agc_target=89)
    await converge(bench, channel, 2500, 3000, steps=(cma, dd - 1))
    assert int(dut.update_shift.value) == model.dd_shift(dd - 1, 89)
    ber = output_ber(bench, sent, bench.lanes)
    dut._log.info("dd_gain_shift: target 89, DD shift %d, BER %.2e", int(dut.update_shift.value), ber)
    assert not any(map(any, bench.flags_seen)), "a detector fired on a good channel"
    assert ber < 1e-4

    await sweep_shifts(dut, bench, channel, GAIN_CASES, "dd_step", model.dd_shift)
    bench.report("dd_gain_shift")


# Gain targets and CMA steps: the default, both ends of the target range and the rounding bounds
# next to 64 and 90, each with the slowest and fastest accepted step, then both clamps
CMA_GAIN_CASES = [(64, 8), (45, 8), (53, 8), (54, 8), (76, 8), (77, 8), (90, 8), (45, 7), (76, 7),
                  (90, 7), (0, 0), (255, 15), (255, 11)]


@cocotb.test()
async def test_cma_gain_shift(dut):
    """The CMA shift follows the gain target, first on a channel at the level of target 90, then in a sweep."""
    bench = Bench(dut, 53)
    await bench.start()
    cma, _ = steps_for(bench)
    assert [model.cma_shift(8, target) for target in (45, 53, 54, 76, 77, 90)] == [7, 7, 8, 8, 9, 9]

    # CMA on a signal 90/64 above the usual level converges in about the cycles it takes at 64
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20, amplitude=100.0 * 90 / 64)
    bench.ctrl.update(agc_target=90, cma_step=cma, eq_dd=0)
    start = bench.cycle
    converged_at = None
    while bench.cycle - start < 2500 and converged_at is None:
        await drive(bench, channel, model.PERIOD)
        if bench.converged:
            converged_at = bench.cycle - start
    assert int(dut.update_shift.value) == cma + 1
    dut._log.info("cma_gain_shift: target 90, CMA shift %d, converged after %s cycles",
                  int(dut.update_shift.value), converged_at)
    assert converged_at is not None and converged_at < 2000, "CMA did not converge at target 90"
    assert not any(map(any, bench.flags_seen)), "a detector fired on a good channel"

    await sweep_shifts(dut, bench, channel, CMA_GAIN_CASES, "cma_step", model.cma_shift)
    bench.report("cma_gain_shift")


@cocotb.test()
async def test_convergence(dut):
    """Arbitrary Jones matrix with 3 dB PDL: CMA separates, DD then equalizes the PDL."""
    bench = Bench(dut, 51)
    await bench.start()
    lanes = bench.lanes
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    sent = []
    original = channel.samples

    def samples(count):
        z, s = original(count)
        sent.append(s)
        return z, s

    channel.samples = samples
    cma, dd = steps_for(bench)
    bench.ctrl.update(cma_step=cma, dd_step=dd)
    await drive(bench, channel, 2500)
    cma_sinr = output_sinr(bench, sent, lanes)
    converged = bench.out_blocks[-1][1]['cma_converged']
    bench.errors_phase = estimate_phase(bench)
    bench.ctrl['eq_dd'] = 1
    await drive(bench, channel, 2500)
    dd_sinr = output_sinr(bench, sent, lanes)
    dut._log.info("SINR after CMA %s dB, after DD %s dB, cma_converged %d", cma_sinr, dd_sinr, converged)
    bench.report("convergence")
    assert converged, "cma_converged not set after CMA"
    assert min(cma_sinr) > 8.0, "CMA did not separate the polarizations"
    assert min(dd_sinr) > 17.0, "DD did not equalize the PDL"


def output_sinr(bench, sent, lanes, blocks=100, offset=0.0):
    """SINR of each output against the best transmitted polarization, over the last blocks, after
    turning back a carrier offset given in radians per symbol."""
    first = len(bench.out_blocks) - blocks
    recent = [shown for _, shown in bench.out_blocks[first:]]
    symbols = np.concatenate(sent, axis=1)
    result = []
    for p in range(2):
        y = np.concatenate([s['out_y'][p, :, 0] + 1j * s['out_y'][p, :, 1] for s in recent])
        index = np.concatenate([np.arange(lanes) + (first + k) * lanes - 2 for k in range(blocks)])
        y = y * np.exp(-1j * offset * index)
        ref = symbols[:, index]
        best = None
        for q in range(2):
            gain = np.vdot(ref[q], y) / np.vdot(ref[q], ref[q])
            noise = y - gain * ref[q]
            value = 10 * np.log10(np.abs(gain) ** 2 / np.mean(np.abs(noise) ** 2))
            best = value if best is None else max(best, value)
        result.append(round(float(best), 1))
    return result



@cocotb.test()
async def test_reseed_restarts_convergence(dut):
    """A re-seed while converged must count 16 fresh periods before cma_converged returns."""
    bench = Bench(dut, 61)
    await bench.start()

    # Seed 0 already separates an identity channel at the CMA radius. With adaptation off the taps
    # stay on the seed, so every period passes.
    channel = stim.Channel(bench.rng, None, snr_db=25, amplitude=256.0)
    bench.ctrl.update(cma_step=steps_for(bench)[0], eq_run=0)
    await drive(bench, channel, 400, bubble_rate=0.05)
    assert bench.model.conv_count == model.CONV_PERIODS, "not converged before the re-seed"

    for _ in range(2):
        bench.ctrl.update(eq_reseed=1, eq_seed=0)
        await drive(bench, channel, 1)
        bench.ctrl['eq_reseed'] = 0
        converged = []
        for cycle in range(400):
            entry = None
            if cycle % 2 == 0:
                entry = bench.block(channel.samples(bench.lanes)[0])
            shown = await bench.run_cycle(entry)
            converged.append(shown['cma_converged'])
        assert 1 in converged, "cma_converged did not return after the re-seed"
        first = converged.index(1)
        assert first >= model.CONV_PERIODS * model.PERIOD, f"converged {first} cycles after the re-seed"
    bench.report("reseed")


def record_sent(channel):
    """Keep the transmitted symbols of every block the channel produces."""
    sent = []
    original = channel.samples

    def samples(count):
        z, s = original(count)
        sent.append(s)
        return z, s

    channel.samples = samples
    return sent


def output_ber(bench, sent, lanes, blocks=200):
    """Bit error ratio of each output against its best transmitted polarization, gain and phase fitted."""
    first = len(bench.out_blocks) - blocks
    recent = [shown for _, shown in bench.out_blocks[first:]]
    symbols = np.concatenate(sent, axis=1)
    errors = 0
    total = 0
    bench.sources = []
    for p in range(2):
        y = np.concatenate([s['out_y'][p, :, 0] + 1j * s['out_y'][p, :, 1] for s in recent])
        index = np.concatenate([np.arange(lanes) + (first + k) * lanes - 2 for k in range(blocks)])
        ref = symbols[:, index]
        q = max(range(2), key=lambda q: abs(np.vdot(ref[q], y)))
        bench.sources.append(q)
        gain = np.vdot(ref[q], y) / np.vdot(ref[q], ref[q])
        z = y / gain
        errors += int(np.sum(np.sign(z.real) != np.sign(ref[q].real)) + np.sum(np.sign(z.imag) != np.sign(ref[q].imag)))
        total += 2 * len(y)
    return errors / total


def flag_cycles(bench, start, which):
    return [k for k, flags in enumerate(bench.flags_seen[start:]) if flags[which]]


ROTATION_45 = np.array([[1.0, 1.0], [-1.0, 1.0]]) / np.sqrt(2.0)


@cocotb.test()
async def test_seed_list(dut):
    """Every entry of the list in order, its taps and center readout, and the spread the spec states."""
    bench = Bench(dut, 71)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    bench.ctrl.update(cma_step=steps_for(bench)[0])
    for seed in range(16):
        bench.ctrl.update(eq_reseed=1, eq_seed=seed)
        await drive(bench, channel, 1)
        bench.ctrl['eq_reseed'] = 0
        shown = await bench.run_cycle(None)
        assert np.array_equal(shown['long'], model.seed_taps(seed)), f"entry {seed} not loaded"
        shown = await bench.run_cycle(None)
        short = model.long_to_short(model.seed_taps(seed))[:, :, model.CENTER, :]
        assert np.array_equal(shown['center'], short), f"center readout of entry {seed}"
        await drive(bench, channel, 40, bubble_rate=0.05)

    # The list itself: unit rows, the CMA constraint, and the axis spread on the Poincare sphere
    axes = []
    for (xx, xy) in model.SEED_X:
        a = complex(*xx) / model.ONE
        b = complex(*xy) / model.ONE
        assert abs(abs(a) ** 2 + abs(b) ** 2 - 1.0) < 1e-4
        axes.append(np.array([abs(a) ** 2 - abs(b) ** 2, 2 * (a * b.conjugate()).real, 2 * (a * b.conjugate()).imag]))
    axes = np.array(axes)
    angle = np.degrees(np.arccos(np.clip(np.abs(axes @ axes.T), 0.0, 1.0)))
    np.fill_diagonal(angle, 180.0)
    spread = angle.min()
    window = min(angle[(s + i) % 16, (s + j) % 16] for s in range(16) for i in range(4) for j in range(i + 1, 4))
    dut._log.info("seed list: axes at least %.1f degrees apart, four consecutive at least %.1f", spread, window)
    for group in range(4):
        block = angle[4 * group:4 * group + 4, 4 * group:4 * group + 4]
        assert block.min() > 70.0, f"entries {4 * group} to {4 * group + 3} are not a tetrahedron"
    assert spread >= 23.0 and window >= 46.0
    bench.report("seed_list")


@cocotb.test()
async def test_warm_restore(dut):
    """Snapshot, promote, both in one cycle, and a warm start after a cold start and a re-seed."""
    bench = Bench(dut, 81)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    cma, dd = steps_for(bench)
    bench.ctrl.update(cma_step=cma, dd_step=dd)
    await drive(bench, channel, 700, bubble_rate=0.05)

    async def pulse(**names):
        bench.ctrl.update(names)
        await drive(bench, channel, 1)
        bench.ctrl.update({name: 0 for name in names})

    # Snapshot A, promote A, snapshot B and promote A again in one cycle
    snapshot_a = bench.model.long.copy()
    await pulse(snapshot=1)
    await drive(bench, channel, 300, bubble_rate=0.05)
    await pulse(promote=1)
    await drive(bench, channel, 300, bubble_rate=0.05)
    snapshot_b = bench.model.long.copy()
    await pulse(snapshot=1, promote=1)
    assert np.array_equal(bench.model.saved, snapshot_a)
    assert np.array_equal(bench.model.snapshot, snapshot_b)
    assert not np.array_equal(snapshot_a, snapshot_b), "taps did not move between the snapshots"

    # A cold start and a re-seed leave the saved copy alone
    await pulse(cold_start=1, eq_seed=3)
    await drive(bench, channel, 200, bubble_rate=0.05)
    await pulse(eq_reseed=1, eq_seed=4)
    await drive(bench, channel, 200, bubble_rate=0.05)
    await pulse(warm_start=1)
    shown = await bench.run_cycle(None)
    assert np.array_equal(shown['long'], snapshot_a), "warm start did not restore the saved taps"

    # Promote B, then warm start again while an update is due
    await drive(bench, channel, 100, bubble_rate=0.05)
    await pulse(promote=1)
    await drive(bench, channel, 13)
    await pulse(warm_start=1)
    shown = await bench.run_cycle(None)
    assert np.array_equal(shown['long'], snapshot_b)
    await drive(bench, channel, 300, bubble_rate=0.05)
    bench.report("warm_restore")


@cocotb.test()
async def test_hold_freezes_taps(dut):
    """Hold raised in every cycle of an update period, with the update in flight."""
    bench = Bench(dut, 91)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    bench.ctrl.update(cma_step=steps_for(bench)[0])
    await drive(bench, channel, 200)
    for offset in range(9):
        await drive(bench, channel, offset + 8)
        bench.ctrl['hold'] = 1
        before = bench.model.long.copy()
        for _ in range(1 + offset % 3):
            shown = await bench.run_cycle(None)
            assert np.array_equal(shown['long'], before)
        bench.ctrl['hold'] = 0
        shown = await bench.run_cycle(None)
        assert np.array_equal(shown['long'], before), "taps changed under hold"
    await drive(bench, channel, 200)
    bench.report("hold")


async def converge(bench, channel, cma_cycles, dd_cycles, rate=0, steps=None):
    cma, dd = steps or steps_for(bench)
    bench.ctrl.update(cma_step=cma, dd_step=dd, eq_dd=0, rate=rate)
    await drive(bench, channel, cma_cycles, rate=rate)
    bench.errors_phase = estimate_phase(bench)
    bench.ctrl['eq_dd'] = 1
    await drive(bench, channel, dd_cycles, rate=rate)


@cocotb.test()
async def test_quiet_pdl(dut):
    """No flag on a converged static channel with 3 dB PDL, in CMA and in DD."""
    bench = Bench(dut, 101)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 3.0), snr_db=20)
    sent = record_sent(channel)
    await converge(bench, channel, 2500, 3000)
    ber = output_ber(bench, sent, bench.lanes)
    dut._log.info("quiet_pdl: BER %.2e, flags raised %d", ber, sum(map(sum, bench.flags_seen)))
    assert not any(map(any, bench.flags_seen)), "a detector fired on a good channel"
    assert ber < 1e-4
    bench.report("quiet_pdl")


QUIET_NOISE_SNR_DB = 7.2


@cocotb.test()
async def test_quiet_noise(dut):
    """No flag on noise at the SNR where the outputs show a BER near 1e-3."""
    bench = Bench(dut, 111)
    await bench.start()
    channel = stim.Channel(bench.rng, stim.jones(bench.rng, 0.0), snr_db=QUIET_NOISE_SNR_DB)
    sent = record_sent(channel)
    await converge(bench, channel, 2500, 3000)
    ber = output_ber(bench, sent, bench.lanes, blocks=1000)
    dut._log.info("quiet_noise: channel SNR %.1f dB, BER %.2e", QUIET_NOISE_SNR_DB, ber)
    assert not any(map(any, bench.flags_seen)), "a detector fired on noise"
    assert 3e-4 < ber < 3e-3, "SNR is not at the BER 1e-3 point"
    bench.report("quiet_noise")


def window_correlation(bench, blocks):
    """<K> = <y conj(d)> over the last output blocks, from the outputs and the testbench's own decisions."""
    y = np.concatenate([shown['out_y'] for _, shown in bench.out_blocks[-blocks:]], axis=1)
    err = stim.dd_errors(y, bench.errors_phase)
    yc = y[..., 0] + 1j * y[..., 1]
    d = yc + err[..., 0] + 1j * err[..., 1]
    k = yc @ d.conj().T
    return k / np.real(np.trace(k)) * 2.0, float(np.sum(np.abs(d - yc) ** 2) / np.real(np.trace(k)))


@cocotb.test()
async def test_false_lock_identity(dut):
    """The 45-degree lock: <K> is a multiple of the identity, the flag rises, a re-seed recovers.

    The taps sit on start matrix 0 with adaptation off, so that the lock holds still. The input is at
    the decision radius, so the steps are raised by 3 to keep the loop as fast as at the usual level.
    """
    bench = Bench(dut, 121)
    await bench.start()
    channel = stim.Channel(bench.rng, ROTATION_45, snr_db=20, amplitude=256.0)
    sent = record_sent(channel)
    cma, dd = (step + 3 for step in steps_for(bench))
    bench.ctrl.update(cma_step=cma, dd_step=dd, eq_dd=1, eq_run=0)
    start = bench.cycle
    await drive(bench, channel, 500, bubble_rate=0.05)
    k, ratio = window_correlation(bench, 400)
    dut._log.info("false lock: <K>/mean %s, error power %.2f of the trace", np.round(k, 3).tolist(), ratio)
    assert np.max(np.abs(k - np.eye(2))) < 0.08, "<K> is not the identity"
    assert ratio > 0.4
    raised = flag_cycles(bench, start, 1)
    assert raised, "eq_false_lock did not rise"
    assert raised[0] <= 392 + 16, f"flagged {raised[0]} cycles after the lock"
    assert not flag_cycles(bench, start, 0), "eq_singular rose on a false lock"

    # The supervisor re-seeds with the next entry; CMA and DD then separate the channel
    bench.ctrl.update(eq_reseed=1, eq_seed=1, eq_dd=0, eq_run=1)
    await drive(bench, channel, 1)
    bench.ctrl['eq_reseed'] = 0
    restart = bench.cycle
    await converge(bench, channel, 2000, 2000, steps=(cma, dd))
    ber = output_ber(bench, sent, bench.lanes)
    dut._log.info("false lock: flagged after %d cycles, BER after the re-seed %.2e", raised[0], ber)
    assert not any(map(any, bench.flags_seen[restart:])), "flag after recovery"
    assert ber < 1e-4 and bench.sources[0] != bench.sources[1]
    bench.report("false_lock_identity")


@cocotb.test()
async def test_false_lock_pilots(dut):
    """A good DD lock stays quiet at a low pilot error ratio and is flagged at a high one in frame lock."""
    bench = Bench(dut, 131)
    await bench.start()
    channel = stim.Channel(bench.rng, None, snr_db=25, amplitude=256.0)
    bench.ctrl.update(eq_run=0, eq_dd=1)

    def pilots(error_rate, locked=1):
        def hook(b):
            event = b.rng.random(2) < 0.3
            error = event & (b.rng.random(2) < error_rate)
            b.ctrl.update(frame_locked=locked, pilot_event=tuple(int(v) for v in event),
                          pilot_error=tuple(int(v) for v in error))
        return hook

    start = bench.cycle
    await drive(bench, channel, 600, hook=pilots(0.002))
    await drive(bench, channel, 600, hook=pilots(0.4, locked=0))
    assert not any(map(any, bench.flags_seen[start:])), "flag without a pilot fault"
    start = bench.cycle
    await drive(bench, channel, 500, hook=pilots(0.4))
    raised = flag_cycles(bench, start, 1)
    assert raised and raised[0] <= 392 + 16, "high pilot error ratio not flagged"
    assert not flag_cycles(bench, start, 0)
    bench.report("false_lock_pilots")


@cocotb.test()
async def test_singular_recovery(dut):
    """A DD start with both outputs on one source converges singular, is flagged, and recovers by re-seeds."""
    bench = Bench(dut, 141)
    await bench.start()
    matrix = np.array([[1.0, 0.7], [1.0, -0.7]]) / np.sqrt(1.49)
    channel = stim.Channel(bench.rng, matrix, snr_db=20)
    sent = record_sent(channel)
    cma, dd = steps_for(bench)
    bench.ctrl.update(cma_step=cma, dd_step=dd, eq_dd=1)
    start = bench.cycle
    seed = 0
    flagged = []
    while bench.cycle - start < 4000 and not flagged:
        await drive(bench, channel, 50)
        flagged = flag_cycles(bench, start, 0)
    assert flagged, "eq_singular did not rise"
    dut._log.info("singular: flagged %d cycles after the DD start", flagged[0])

    # Re-seed through the list until CMA and DD stay clean
    attempts = 0
    while True:
        seed += 1
        attempts += 1
        assert attempts <= 4, "no entry recovered"
        bench.ctrl.update(eq_reseed=1, eq_seed=seed, eq_dd=0)
        await drive(bench, channel, 1)
        bench.ctrl['eq_reseed'] = 0
        restart = bench.cycle
        await converge(bench, channel, 2000, 2500)
        if not any(map(any, bench.flags_seen[restart:])):
            break
    ber = output_ber(bench, sent, bench.lanes)
    sinr = output_sinr(bench, sent, bench.lanes)
    dut._log.info("singular: recovered with entry %d, SINR %s dB, BER %.2e", seed, sinr, ber)
    assert ber < 1e-4 and bench.sources[0] != bench.sources[1], "outputs not on both sources"
    bench.report("singular_recovery")


# DP-BPSK acquisition

CMA_TIMEOUT = 1024
PDL_3DB = 10.0 ** (-3.0 / 20.0)

# Seed 0 on this channel gives the quadrature 45-degree mix on X, with 3 dB PDL behind it
QUADRATURE_45 = np.diag([1.0, PDL_3DB]) @ np.array([[1.0, 1.0j], [1.0j, 1.0]]) / np.sqrt(2.0)
REAL_45_PDL = np.diag([1.0, PDL_3DB]) @ ROTATION_45


async def bpsk_acquire(bench, channel, rate, first_entry, bubble_rate=0.05):
    """Cold start and re-seed in list order on every CMA timeout, as the supervisor does."""
    starts = []
    for attempt in range(4):
        entry = (first_entry + attempt) % 16
        pulse = 'cold_start' if attempt == 0 else 'eq_reseed'
        bench.ctrl.update({pulse: 1, 'eq_seed': entry})
        await drive(bench, channel, 1, rate=rate)
        bench.ctrl[pulse] = 0
        start = bench.cycle
        while bench.cycle - start < CMA_TIMEOUT:
            await drive(bench, channel, 1, rate=rate, bubble_rate=bubble_rate)
            if bench.converged:
                break
        starts.append((entry, bench.cycle - start))
        if bench.cycle - start < CMA_TIMEOUT:
            return starts
    return starts


async def bpsk_case(bench, matrix, rate=0, offset=0.0, first_entry=0, dd=False):
    dut = bench.dut
    bench.ctrl['eq_dd'] = 0

    # Let the blocks of an earlier channel leave, so that output blocks and sent symbols line up
    for _ in range(model.PD_LAT + 2):
        await bench.run_cycle(None)
    bench.out_blocks = []
    bench.prev_errors = None
    bench.pending_errors.clear()
    if matrix is None:
        matrix = stim.jones(bench.rng, 3.0)
    channel = stim.Channel(bench.rng, matrix, snr_db=20, bpsk=True, offset=offset)
    sent = record_sent(channel)
    cma, dd_step = steps_for(bench)
    bench.ctrl.update(rate=rate, cma_step=cma, dd_step=dd_step, modulation=model.MOD_BPSK)
    starts = await bpsk_acquire(bench, channel, rate, first_entry)
    total = sum(cycles for _, cycles in starts) + len(starts)
    await drive(bench, channel, 200, rate=rate, bubble_rate=0.05)
    cma_sinr = output_sinr(bench, sent, bench.lanes, blocks=40, offset=offset)
    dut._log.info("BPSK starts (entry, cycles) %s, %d cycles in all, SINR after CMA %s dB", starts, total,
                  cma_sinr)
    assert starts[-1][1] < CMA_TIMEOUT, "no start matrix passed the gate"
    assert min(cma_sinr) > 8.0, "CMA and the square-law term did not separate the polarizations"
    if dd:
        bench.errors_phase = estimate_phase_bpsk(bench)
        bench.dd_errors = stim.dd_errors_bpsk
        bench.ctrl['eq_dd'] = 1
        await drive(bench, channel, 2000, rate=rate, bubble_rate=0.05)
        dd_sinr = output_sinr(bench, sent, bench.lanes)
        dut._log.info("SINR after DD %s dB", dd_sinr)
        assert min(dd_sinr) > 17.0, "BPSK DD did not equalize the PDL"
        assert not any(map(any, bench.flags_seen)), "a detector fired on a good BPSK channel"
    return starts


async def bpsk_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


def estimate_phase_bpsk(bench, count=40):
    y = np.concatenate([shown['out_y'] for _, shown in bench.out_blocks[-count:]], axis=1)
    z = y[..., 0] + 1j * y[..., 1]
    return np.angle(np.sum(z ** 2, axis=1)) / 2


@cocotb.test()
async def test_bpsk_quadrature(dut):
    """The quadrature 45-degree mix holds CMA still; the gate keeps it, and the next entry separates."""
    bench = await bpsk_bench(dut, 91)
    starts = await bpsk_case(bench, QUADRATURE_45)
    assert starts[0] == (0, CMA_TIMEOUT), "the quadrature state passed the gate"
    bench.report("bpsk_quadrature")


@cocotb.test()
async def test_bpsk_random(dut):
    """Random Jones matrices with 3 dB PDL, one with a carrier offset, one followed by BPSK DD."""
    bench = await bpsk_bench(dut, 92)
    await bpsk_case(bench, None, offset=0.05, first_entry=4)
    await bpsk_case(bench, None, first_entry=8, dd=True)
    bench.report("bpsk_random")


@cocotb.test()
async def test_bpsk_real_rotation(dut):
    """A real 45-degree rotation with 3 dB PDL, in the /2 cadence."""
    bench = await bpsk_bench(dut, 95)
    await bpsk_case(bench, REAL_45_PDL, rate=1)
    bench.report("bpsk_real_rotation")


@cocotb.test()
async def test_bpsk_cadence_quarter(dut):
    """A random Jones matrix with 3 dB PDL in the /4 cadence."""
    bench = await bpsk_bench(dut, 96)
    await bpsk_case(bench, None, rate=2, offset=0.1)
    bench.report("bpsk_cadence_quarter")


@cocotb.test()
async def test_bpsk_false_lock(dut):
    """BPSK DD: a good lock at 5 dB stays quiet, and the real 45-degree lock is still flagged.

    The taps stay on start matrix 0 with adaptation off and the input at the decision radius. With
    the QPSK error test, a good BPSK lock would be flagged below 6 dB.
    """
    bench = Bench(dut, 131)
    await bench.start()
    cma, dd = (step + 3 for step in steps_for(bench))
    bench.dd_errors = stim.dd_errors_bpsk
    bench.ctrl.update(cma_step=cma, dd_step=dd, eq_dd=1, eq_run=0, modulation=model.MOD_BPSK)
    channel = stim.Channel(bench.rng, None, snr_db=5.0, amplitude=256.0, bpsk=True)
    start = bench.cycle
    await drive(bench, channel, 800, bubble_rate=0.05)
    assert not any(map(any, bench.flags_seen[start:])), "a good BPSK lock at 5 dB was flagged"

    bench.ctrl.update(cold_start=1, eq_seed=0)
    await drive(bench, channel, 1)
    bench.ctrl['cold_start'] = 0
    channel = stim.Channel(bench.rng, ROTATION_45, snr_db=20, amplitude=256.0, bpsk=True)
    start = bench.cycle
    await drive(bench, channel, 500, bubble_rate=0.05)
    raised = flag_cycles(bench, start, 1)
    dut._log.info("BPSK false lock flagged %s cycles after the lock", raised[0] if raised else None)
    assert raised and raised[0] <= 392 + 16, "the real 45-degree BPSK lock was not flagged"
    bench.report("bpsk_false_lock")


@cocotb.test()
async def test_bpsk_cadences(dut):
    """The quadrature 45-degree state in the /4 cadence and a random Jones matrix in the /2 cadence."""
    bench = await bpsk_bench(dut, 97)
    starts = await bpsk_case(bench, QUADRATURE_45, rate=2, offset=0.1)
    assert starts[0] == (0, CMA_TIMEOUT), "the quadrature state passed the gate"
    await bpsk_case(bench, None, rate=1, offset=0.05, first_entry=8)
    bench.report("bpsk_cadences")
