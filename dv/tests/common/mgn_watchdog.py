"""Cycle watchdogs for the unit benches."""
import functools

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer


class WatchdogExpired(AssertionError):
    pass


async def _expire(clock, cycles, what):
    # One timer over the whole budget, from the period of the first two edges,
    # because counting every edge costs a Python wake-up per cycle.
    await RisingEdge(clock)
    start = get_sim_time("ps")
    await RisingEdge(clock)
    period = get_sim_time("ps") - start
    await Timer((cycles - 1) * period, unit="ps")
    raise WatchdogExpired(f"watchdog: {what} still running after {cycles} cycles of {clock._name}")


def start_watchdog(clock, cycles, what):
    """Fail the running test once clock has ticked cycles times.

    The clock must keep its period for the whole test. The task ends with
    the test, so nothing needs to stop it.
    """
    return cocotb.start_soon(_expire(clock, cycles, what))


def watchdog(cycles, clock="clk_core"):
    """Bound a test to a number of cycles of one of the toplevel clocks."""

    def decorate(test):
        @functools.wraps(test)
        async def bounded(dut, *args, **kwargs):
            start_watchdog(getattr(dut, clock), cycles, test.__name__)
            return await test(dut, *args, **kwargs)

        return bounded

    return decorate


async def wait_until(clock, condition, cycles, what, rising=True):
    """Wait on clock edges until condition() holds and return the edges waited.

    Fails with a message naming what was awaited after cycles edges.
    """
    edge = RisingEdge(clock) if rising else FallingEdge(clock)
    for count in range(cycles + 1):
        if condition():
            return count
        await edge
    raise WatchdogExpired(f"watchdog: no {what} within {cycles} cycles of {clock._name}")
