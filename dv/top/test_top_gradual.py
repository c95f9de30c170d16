"""The gradual fade: Es/N0 sinks from 10 dB to 0 dB over 48,000 cycles, then the signal returns at once."""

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
START_SNR_DB = 10.0


@cocotb.test()
async def gradual_fade(dut):
    """Lock at 10 dB, sink 10 dB over 48,000 cycles, return with 20 MHz of Doppler and a new polarization."""
    fade_cycles = scenarios.GRADUAL_FADE_CYCLES
    watchdog = await tb.start(dut, 2 * link_events.bound(dut, scenarios.COLD_LOCK_CYCLES) + 2 * fade_cycles)
    rng = np.random.default_rng(SEED + 30)
    config = tb.channel.ChannelConfig(snr_db=START_SNR_DB, seed=SEED + 30, jones=scenarios.random_jones(rng),
                                      freq_offset=-1.2e9, linewidth_t=5e-5)
    _, _, _, failures = await link_events.run_event(
        dut, config, lambda channel_config, at, par: scenarios.gradual_fade(channel_config, at, par, SEED),
        allow_wrong=True)
    assert not failures, "; ".join(failures)
    watchdog.stop()
