"""A locked link that one test hands on to the next test of its module, so that they share one cold start."""

import dataclasses

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge

import link
import tb


@dataclasses.dataclass
class Session:
    key: tuple
    registers_map: object
    apb: object
    driver: object
    scoreboard: object
    config: object
    source: object
    watches: list = dataclasses.field(default_factory=list)
    # the fade and acquisition tests' own view of the same link
    run: object = None
    resumed: bool = False
    # scoreboard counts at the start of the running test, per polarization
    marks: list = dataclasses.field(default_factory=list)

    def mark(self):
        self.marks = [(len(m.fec.score.violations), m.fec.score.wrong_symbols, m.fec.score.misplaced_symbols,
                       m.unknown) for m in self.scoreboard.monitors]

    def new_violations(self, monitor):
        return monitor.fec.score.violations[self.marks[monitor.polarization][0]:]

    def stream_failures(self, allow_wrong=False):
        """Violations, misplaced and (unless allowed) wrong unerased symbols since the mark."""
        failures = []
        for monitor, (violations, wrong, misplaced, unknown) in zip(self.scoreboard.monitors, self.marks):
            score = monitor.fec.score
            new = score.violations[violations:]
            if new:
                failures.append(f"stream: pol {monitor.polarization}: {len(new)} violations, first: {new[0]}")
            if score.misplaced_symbols > misplaced:
                failures.append(f"wrong-data: pol {monitor.polarization}: {score.misplaced_symbols - misplaced} "
                                f"rotated, swapped or slipped symbols left without an erasure")
            if not allow_wrong and score.wrong_symbols > wrong:
                failures.append(f"wrong-data: pol {monitor.polarization}: {score.wrong_symbols - wrong} wrong symbols "
                                f"left without an erasure")
            if monitor.unknown > unknown:
                failures.append(f"stream: pol {monitor.polarization}: {monitor.unknown - unknown} words with unknown "
                                f"bits")
        return failures


_handed = {"session": None}


def take(key):
    """The session that the last test handed on under this key, or None. No session stays held."""
    session, _handed["session"] = _handed["session"], None
    if session is None or session.key != key:
        return None
    return session


async def resume(dut, session, watchdog_cycles):
    """Start the clock again and every task of the session, and return a new watchdog.

    The last test stopped just after a rising edge, so the ADC block on the bus has been taken once and
    the outputs of that edge have not been sampled. The monitors start before the clock, whose first
    falling edge then samples those outputs. We hold adc_valid low until the driver's first falling
    edge, which costs the datapath one bubble, and move the driver's time base by the pause so that its
    block times stay right.
    """
    dut.adc_valid.value = 0
    for monitor in session.scoreboard.monitors:
        monitor.task = cocotb.start_soon(monitor._run())
    for watch in session.watches:
        watch.task = cocotb.start_soon(watch._run())
    Clock(dut.clk, tb.CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
    watchdog = tb.Watchdog(dut, tb.timeout_cycles(watchdog_cycles))
    await FallingEdge(dut.clk)
    driver = session.driver
    driver.first_time = get_sim_time("ps") + tb.CLOCK_PERIOD_PS - driver.cycles * tb.CLOCK_PERIOD_PS
    driver.start()
    session.resumed = True
    session.mark()
    return watchdog


async def hand_on(dut, session):
    """Keep the link for the next test if it is locked. This must be the test's last await."""
    status_register = session.registers_map["STATUS"]
    status = await link.read(session.apb, session.registers_map, "STATUS")
    locked = status_register["LINK_STATE"].get(status) == link.LOCKED
    await RisingEdge(dut.clk)
    if locked:
        _handed["session"] = session
    else:
        dut._log.info("link not locked at the end of the test, so the next test starts cold")


async def locked_link(dut, key, watchdog_cycles, **options):
    """The link handed on under key, or a cold start of link.locked_link with options. Returns the watchdog
    and the session."""
    session = take(key)
    if session is not None:
        dut._log.info("taking over the locked link of the last test")
        watchdog = await resume(dut, session, watchdog_cycles)
        return watchdog, session
    watchdog = await tb.start(dut, watchdog_cycles)
    registers_map, apb, driver, scoreboard, config, source = await link.locked_link(dut, **options)
    session = Session(key, registers_map, apb, driver, scoreboard, config, source)
    session.mark()
    return watchdog, session
