"""Returns from a deep fade 7 dB and 10 dB weaker than the signal before it."""

import os
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import link_events  # noqa: E402
import tb  # noqa: E402
from link_events import scenarios  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
WINDOWS = int(os.environ.get("SCV_FADE_WINDOWS", "16"))


async def _weaker_return(dut, weaker_db, seed):
    watchdog = await tb.start(dut, 2 * link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + 120000)
    rng = np.random.default_rng(seed)
    config = tb.channel.ChannelConfig(snr_db=link_events.CLEAR_SNR_DB, seed=seed, jones=scenarios.random_jones(rng),
                                      freq_offset=1.5e9, linewidth_t=5e-5)
    run = await link_events.cold_lock(dut, config)
    failures = await link_events.deep_fade(dut, run, WINDOWS, weaker_db)
    failures += link_events.stream_failures(run, allow_wrong=True)
    assert not failures, "; ".join(failures)
    watchdog.stop()


@cocotb.test()
async def return_7db_weaker(dut):
    """A 30 dB dip of 16 loss-of-signal windows from 20 dB that comes back 7 dB weaker: seen, and valid frames."""
    await _weaker_return(dut, 7.0, SEED + 60)


@cocotb.test()
async def return_10db_weaker(dut):
    """The same dip coming back 10 dB weaker, at 10 dB Es/N0."""
    await _weaker_return(dut, 10.0, SEED + 61)
