"""Mode changes at the top level: a transmitter that changes mode at a frame, a scorer per mode, timed commits."""

import dataclasses

import numpy as np
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge

import link
import tb

tb.sys.path.insert(0, str(tb.ROOT / "dv" / "model"))
import differential  # noqa: E402

frame = tb.frame
fec = tb.fec
FRAME_LEN = frame.FRAME_LEN
RATE_CODES = {"full": 0, "half": 1, "quarter": 2}
MODULATION_CODES = {"qpsk": 0, "bpsk": 1}
# a decoding mode fits a frame when at least this share of its unerased bits agree
MODE_FIT = 0.9


@dataclasses.dataclass(frozen=True)
class Mode:
    rate: str = "full"
    modulation: str = "qpsk"
    diff: bool = False

    def describe(self):
        return f"{self.rate} rate {self.modulation.upper()}{' differential' if self.diff else ''}"


DECODINGS = [Mode(modulation=modulation, diff=diff) for modulation in ("qpsk", "bpsk") for diff in (False, True)]


def decoded_bits(labels, decoding):
    """Payload bits that an ideal receiver in the given decoding gives for one polarization's sent labels."""
    labels = np.asarray(labels)
    positions = frame.PAYLOAD_POSITIONS
    if decoding.modulation == "bpsk":
        b1 = frame.label_bits(labels)[:, 0]
        if decoding.diff:
            return (b1[positions] ^ b1[positions - 1])[:, None]
        return b1[positions][:, None]
    if decoding.diff:
        quadrants = frame.GRAY_TO_QUADRANT[labels].astype(np.int64)
        steps = (quadrants[positions] - quadrants[positions - 1]) % 4
        return frame.label_bits(frame.QUADRANT_TO_GRAY[steps])
    return frame.label_bits(labels[positions])


def precode_bpsk(labels):
    """BPSK differential precoding: each payload b1 is its information bit xor the b1 sent before it."""
    sent = np.array(labels, dtype=np.int8)
    for k in np.flatnonzero(differential.ROLE_PAYLOAD):
        sent[:, k] = 2 * (((sent[:, k] >> 1) ^ (sent[:, k - 1] >> 1)) & 1)
    return sent


class TransmitSource(frame.FrameSource):
    """Frames of both polarizations, each sent in the mode that the schedule gives for its index.

    frames holds the information bits and labels what was sent, so a differential frame keeps its
    precoded labels. The schedule can grow while the channel runs, as long as the frame it names has
    not been made yet.
    """

    def __init__(self, seed, mode):
        super().__init__(seed=seed, modulation=mode.modulation)
        self.schedule = [(0, mode)]
        self.modes = []

    def switch_at(self, index, mode):
        if index < len(self.frames):
            raise ValueError(f"frame {index} was already sent, {len(self.frames)} frames made")
        self.schedule.append((index, mode))

    def mode_of(self, index):
        chosen = self.schedule[0][1]
        for first, mode in self.schedule:
            if index >= first:
                chosen = mode
        return chosen

    def next_frame(self):
        mode = self.mode_of(len(self.frames))
        self.modulation = mode.modulation
        self.bits_per_symbol = 2 if mode.modulation == "qpsk" else 1
        labels = super().next_frame()
        if mode.diff:
            labels = differential.precode(labels) if mode.modulation == "qpsk" else precode_bpsk(labels)
            self.labels[-1] = labels
        self.modes.append(mode)
        return labels

    def modulate(self, labels, index):
        self.modulation = self.modes[index].modulation
        return super().modulate(labels, index)


class _SegmentView:
    """What one channel segment sees of the transmit source: the shared frames from first to stop, filler after."""

    def __init__(self, shared, first, seed, modulation):
        self.shared = shared
        self.first = first
        self.stop = None
        # The mode the segment's channel is set to; later frames may carry another modulation
        self.modulation = modulation
        self.frames = []
        self.filler = frame.FrameSource(seed=seed, modulation=modulation)

    def _real(self, index):
        return self.stop is None or index < self.stop

    def next_frame(self):
        index = self.first + len(self.frames)
        self.frames.append(index)
        if self._real(index):
            if index != len(self.shared.frames):
                raise ValueError(f"segment asks for frame {index}, the source holds {len(self.shared.frames)}")
            return self.shared.next_frame()
        return self.filler.next_frame()

    def modulate(self, labels, local):
        index = self.frames[local]
        if self._real(index):
            return self.shared.modulate(labels, index)
        return self.filler.modulate(labels, len(self.filler.frames) - 1)


class Transmitter:
    """The far end: frames in the scheduled modes, one channel segment per symbol rate.

    A change of modulation or decoding keeps the channel running, so only the frames change. A change of
    rate starts a new channel segment at the first ADC sample of the frame that carries it, because the
    shaping and sample clock change there. Its carrier phase, noise and polarization are drawn afresh,
    which a receiver in a cold start does not notice.
    """

    def __init__(self, config, mode, seed):
        self.source = TransmitSource(seed, mode)
        config = dataclasses.replace(config, rate=mode.rate, modulation=mode.modulation)
        self.segments = [self._segment(0, config, 0)]
        self.adc_index = 0

    def _segment(self, first, config, first_sample):
        view = _SegmentView(self.source, first, config.seed + 7919, config.modulation)
        return {"first": first, "view": view, "channel": tb.channel.Channel(config, view),
                "first_sample": first_sample, "stop_sample": None}

    @property
    def labels(self):
        return self.source.labels

    def switch_at(self, index, mode, seed=None):
        """Send frame index and every later one in mode."""
        current = self.segments[-1]
        self.source.switch_at(index, mode)
        old = current["channel"].config
        if mode.rate == old.rate:
            return
        if current["view"].first + len(current["view"].frames) > index:
            raise ValueError(f"the channel already made frame {index}")
        current["view"].stop = index
        per_symbol = current["channel"].adc_per_symbol
        stop_sample = current["first_sample"] + (index - current["first"]) * FRAME_LEN * per_symbol
        current["stop_sample"] = stop_sample
        config = dataclasses.replace(old, rate=mode.rate, modulation=mode.modulation,
                                     seed=old.seed + 101 if seed is None else seed)
        self.segments.append(self._segment(index, config, stop_sample))

    def samples(self, count):
        pieces = []
        while count:
            segment = next(s for s in self.segments
                           if s["stop_sample"] is None or self.adc_index < s["stop_sample"])
            take = count if segment["stop_sample"] is None else min(count, segment["stop_sample"] - self.adc_index)
            pieces.append(segment["channel"].samples(take))
            self.adc_index += take
            count -= take
        return np.concatenate(pieces, axis=1)

    def cycles(self, count, adc_par):
        codes = self.samples(count * adc_par)
        return codes.reshape(4, count, adc_par).transpose(1, 0, 2)

    def sample_of_symbol(self, symbol):
        """ADC sample that carries transmit symbol symbol (frame index times FRAME_LEN plus position)."""
        index = symbol // FRAME_LEN
        segment = [s for s in self.segments if s["first"] <= index][-1]
        return segment["first_sample"] + (symbol - segment["first"] * FRAME_LEN) * segment["channel"].adc_per_symbol

    def frames_made(self):
        return len(self.source.frames)


class ModeFec(fec.FecModel):
    """FEC-side model that scores every frame in the mode its transmitted frame was sent in.

    A frame is matched on its b1 bits, which every mode carries. It then counts as decoded in the wrong
    mode when another decoding of the sent labels explains its unerased bits and its own does not.
    """

    def __init__(self, polarization, out_lanes, source):
        super().__init__(polarization, out_lanes, tb.per_polarization(source), "qpsk", None)
        self.source = source
        self.decoded_as = []

    def _close(self, words):
        erasure = np.concatenate([w.erasure for w in words])
        llr = np.concatenate([w.llr for w in words])
        if not np.all(erasure[frame.PAYLOAD_LEN:]):
            self.score.violations.append(f"pol {self.polarization}: padding lane not erased")
        if np.any(llr[erasure] != 0):
            self.score.violations.append(f"pol {self.polarization}: erased lane with nonzero LLR")
        self.frames.append((erasure[: frame.PAYLOAD_LEN], llr[: frame.PAYLOAD_LEN]))
        self._score(erasure[: frame.PAYLOAD_LEN], llr[: frame.PAYLOAD_LEN], words[0].time)

    def _reference(self, index, decoding=None):
        mode = self.source.modes[index] if decoding is None else decoding
        return decoded_bits(self.source.labels[index][self.polarization], mode)

    def _match_b1(self, b1, keep, candidates):
        best, best_agree = None, -1.0
        for index in candidates:
            if index >= len(self.source.frames):
                continue
            agree = np.mean(b1[keep] == self._reference(index)[keep, 0]) if np.any(keep) else 0.0
            if agree > best_agree:
                best, best_agree = index, agree
        return best, best_agree

    def _score(self, erasure, llr, time=None):
        keep = ~erasure
        b1 = (llr[:, fec.LLR_SLOT_B1] < 0).astype(np.int8)
        everything = range(len(self.source.frames))
        if self.next_index is None:
            best, agree = self._match_b1(b1, keep, everything)
        else:
            best, agree = self._match_b1(b1, keep, [self.next_index])
            if agree < fec.RESYNC_AGREEMENT:
                other, other_agree = self._match_b1(b1, keep, everything)
                if other_agree >= fec.RESYNC_AGREEMENT:
                    best, agree = other, other_agree
        if best is None:
            self.score.violations.append(f"pol {self.polarization}: frame beyond the transmitted data")
            return
        self.next_index = best + 1
        mode = self.source.modes[best]
        bits_per_symbol = 2 if mode.modulation == "qpsk" else 1
        hard = (llr[:, [fec.LLR_SLOT_B1, fec.LLR_SLOT_B0][:bits_per_symbol]] < 0).astype(np.int8)
        undecided = llr[:, :bits_per_symbol] == 0
        sent = self._reference(best)
        wrong = (hard != sent) | undecided
        wrong_symbol = np.any(wrong, axis=1) & keep

        if mode.modulation == "bpsk" and np.any(llr[keep, fec.LLR_SLOT_B0] != 0):
            self.score.violations.append(f"pol {self.polarization}: frame {best} was sent in BPSK and carries b0 LLRs")
        if mode.modulation == "qpsk":
            silent = [interval for interval in range(frame.PILOTS)
                      if np.any(keep & (frame.PAYLOAD_INTERVAL == interval))
                      and np.all(llr[keep & (frame.PAYLOAD_INTERVAL == interval), fec.LLR_SLOT_B0] == 0)]
            if silent:
                self.score.violations.append(f"pol {self.polarization}: frame {best} was sent in QPSK and intervals "
                                             f"{silent[:4]}{' and more' if len(silent) > 4 else ''} carry no b0 LLR")
        decoded_as = self._decoded_as(best, llr, keep)
        self.decoded_as.append((best, decoded_as))
        if decoded_as is not None and decoded_as != Mode(modulation=mode.modulation, diff=mode.diff):
            self.score.violations.append(f"pol {self.polarization}: frame {best} sent as {mode.describe()} was "
                                         f"decoded as {decoded_as.modulation.upper()}"
                                         f"{' differential' if decoded_as.diff else ''}")

        misplaced = 0
        if not mode.diff:
            for interval in range(frame.PILOTS):
                members = np.flatnonzero((frame.PAYLOAD_INTERVAL == interval) & keep)
                if len(members) < 8:
                    continue
                identity = np.mean(np.all(sent[members] == hard[members], axis=1))
                for turn in range(1, 4):
                    rotated = fec._rotate(sent[members], turn, mode.modulation)
                    share = np.mean(np.all(rotated == hard[members], axis=1))
                    if share >= fec.ROTATION_SHARE and share > identity:
                        self.score.rotated_spans += 1
                        misplaced += int(np.sum(wrong_symbol[members]))
                        self.score.violations.append(f"pol {self.polarization}: frame {best} interval {interval} "
                                                     f"rotated by {turn} quadrants, not erased")
                        break

        self.score.frames += 1
        self.score.frame_index.append(best)
        self.score.erasures.append(erasure.copy())
        self.score.bit_errors += int(np.sum(wrong[keep]))
        self.score.erased_symbols += int(np.sum(erasure))
        self.score.payload_symbols += frame.PAYLOAD_LEN
        self.score.wrong_symbols += int(np.sum(wrong_symbol))
        self.score.misplaced_symbols += misplaced
        intervals = sorted(set(frame.PAYLOAD_INTERVAL[wrong_symbol].tolist()))
        kept_bits = int(np.sum(keep)) * bits_per_symbol
        self.score.bits += kept_bits
        self.score.frames_seen.append(fec.FrameSeen(time, best, int(np.sum(erasure)), kept_bits,
                                                    int(np.sum(wrong[keep])), misplaced, intervals))

    def _decoded_as(self, index, llr, keep):
        """The decoding that explains the unerased bits best, or None when too little is left to tell."""
        if np.sum(keep) < 64:
            return None
        carries_b0 = np.any(llr[keep, fec.LLR_SLOT_B0] != 0)
        fits = []
        for decoding in DECODINGS:
            if (decoding.modulation == "bpsk") == carries_b0:
                continue
            reference = self._reference(index, decoding)
            slots = [fec.LLR_SLOT_B1, fec.LLR_SLOT_B0][:reference.shape[1]]
            hard = (llr[:, slots] < 0).astype(np.int8)
            fits.append((np.mean(np.all(hard[keep] == reference[keep], axis=1)), decoding))
        share, decoding = max(fits, key=lambda item: item[0])
        return decoding if share >= MODE_FIT else None


class Scoreboard(tb.Scoreboard):
    """Output monitors of both polarizations, each frame scored in the mode it was sent in."""

    def __init__(self, dut, transmitter):
        super().__init__(dut, transmitter.source)
        for monitor in self.monitors:
            monitor.fec = ModeFec(monitor.polarization, monitor.lanes, transmitter.source)


class CycleCounter:
    """Cycle numbers from simulation time, 0 at the falling edge where it is made.

    A value driven at the falling edge of cycle n is sampled at the end of cycle n, and a registered output
    seen there was updated at its start. Time is used rather than a counting task, because tasks that wake on
    the same edge run in no fixed order.
    """

    def __init__(self, dut):
        self.dut = dut
        self.origin = get_sim_time("ps")

    def cycle_at(self, time_ps):
        return round((time_ps - self.origin) / tb.CLOCK_PERIOD_PS)

    @property
    def now(self):
        return self.cycle_at(get_sim_time("ps"))

    def time_of(self, cycle):
        return self.origin + cycle * tb.CLOCK_PERIOD_PS


def mode_fields(registers_map, value, mode, cpe_n=None):
    """CFG_MODE value with the mode's rate, modulation and decoding, and N if given."""
    register = registers_map["CFG_MODE"]
    value = register["RATE"].put(value, RATE_CODES[mode.rate])
    value = register["MODULATION"].put(value, MODULATION_CODES[mode.modulation])
    value = register["DIFF_DECODE"].put(value, int(mode.diff))
    if cpe_n is not None:
        value = register["CPE_N"].put(value, cpe_n)
    return value


def mode_of_register(registers_map, value):
    register = registers_map["CFG_MODE"]
    rate = {code: name for name, code in RATE_CODES.items()}.get(register["RATE"].get(value), "invalid")
    modulation = "bpsk" if register["MODULATION"].get(value) else "qpsk"
    return Mode(rate, modulation, bool(register["DIFF_DECODE"].get(value)))


async def write_mode(apb, registers_map, mode, cpe_n=None):
    register = registers_map["CFG_MODE"]
    current = await link.read(apb, registers_map, "CFG_MODE")
    assert not await apb.write(register.offset, mode_fields(registers_map, current, mode, cpe_n)), "CFG_MODE PSLVERR"


async def commit_at(dut, apb, registers_map, cycle, counter):
    """A commit whose pulse comes in the given cycle: the first access cycle is the one before it.

    Returns the pulse cycle. The setup phase starts at the falling edge two cycles ahead.
    """
    while counter.now < cycle - 3:
        await FallingEdge(dut.clk)
    control = registers_map["CONTROL"]
    access, _, error = await apb.timed(control.offset, True, 1 << control["COMMIT"].low)
    assert not error, "commit answered PSLVERR"
    return access + 1


def stream_failures(scoreboard):
    """Framing faults, frames in the wrong mode, rotated spans, wrong unerased symbols and unknown bits."""
    failures = []
    for monitor in scoreboard.monitors:
        score = monitor.fec.score
        failures += score.violations[:3]
        if score.wrong_symbols:
            bad = [(seen.index, seen.bit_errors) for seen in score.frames_seen if seen.bit_errors]
            failures.append(f"pol {monitor.polarization}: {score.wrong_symbols} wrong symbols left without an erasure "
                            f"(frame, bit errors: {bad[:6]})")
        if monitor.unknown:
            failures.append(f"pol {monitor.polarization}: {monitor.unknown} words with unknown bits")
        indices = score.frame_index
        if any(later <= earlier for earlier, later in zip(indices, indices[1:])):
            failures.append(f"pol {monitor.polarization}: a frame repeated or out of order, {indices}")
    return failures


def frames_delivered(scoreboard, first, last):
    """Transmit frames first to last that some polarization did not deliver."""
    missing = []
    for monitor in scoreboard.monitors:
        for index in range(first, last + 1):
            if index not in monitor.fec.score.frame_index:
                missing.append((monitor.polarization, index))
    return missing


def first_valid_frame(scoreboard, first_index, share=0.5):
    """Time of the first frame from first_index on with at most share erased and nothing wrong, on both
    polarizations, or None."""
    times = []
    for monitor in scoreboard.monitors:
        found = None
        for seen in monitor.fec.score.frames_seen:
            if seen.index >= first_index and seen.erased <= share * frame.PAYLOAD_LEN and not seen.bit_errors:
                found = seen.time
                break
        if found is None:
            return None
        times.append(found)
    return max(times)


def _self_test():
    # each decoding of the sent labels gives the information bits of a frame sent in that mode
    for mode in DECODINGS:
        source = TransmitSource(5, mode)
        for _ in range(2):
            source.next_frame()
        for pol in range(2):
            assert np.array_equal(decoded_bits(source.labels[1][pol], mode), source.frames[1][pol]), mode
    qpsk = TransmitSource(6, Mode())
    qpsk.next_frame()
    differential_bits = decoded_bits(qpsk.labels[0][0], Mode(diff=True))
    assert np.mean(differential_bits == qpsk.frames[0][0]) < 0.7


def test_mode_change():
    _self_test()


if __name__ == "__main__":
    _self_test()
    print("mode_change: ok")
