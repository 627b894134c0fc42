"""Clock-edge waits and idle monitors"""

import re

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer, ValueChange, Waitable
from cocotb.types import LogicArray

UNRESOLVED = re.compile("[^01LH]")


class Cycles(Waitable):
    """Ends at the count-th rising edge of a free-running clock, as ClockCycles does.

    ClockCycles wakes Python at every edge. This waits for the first edge,
    sleeps to the middle of the cycle before the last one and then waits for
    the last edge, so it ends in the same edge's callback after three wakes.
    The clock must keep its period while this waits.
    """

    def __init__(self, clock, count, period_ps):
        self.clock = clock
        self.count = count
        self.period_ps = period_ps

    async def _wait(self):
        if self.count <= 0:
            return self
        await RisingEdge(self.clock)
        if self.count > 1:
            await Timer((self.count - 1) * self.period_ps - self.period_ps // 2, unit="ps")
            await RisingEdge(self.clock)
        return self


def resolvable(value):
    """The value's is_resolvable, found in its bit string for a vector.

    LogicArray.is_resolvable builds one Logic per bit, which on wide buses
    sampled every cycle cost more than the rest of a monitor.
    """
    if isinstance(value, LogicArray):
        return UNRESOLVED.search(str(value)) is None
    return value.is_resolvable


def idle(signals):
    """True when every signal reads 0; an unknown bit counts as activity."""
    for signal in signals:
        value = signal.value
        if not resolvable(value) or int(value):
            return False
    return True


async def next_active(clock, signals):
    """Sleep until one of signals changes, then wait for the next falling edge of clock.

    A monitor that samples at falling edges calls this once every signal it
    watches reads idle. Nothing it samples can change before one of them
    changes, so it resumes at the first falling edge whose sample can differ.
    Each signal gets a watcher of its own rather than one First, because a
    monitor cancelled while First ends can fail as a task that kept running.
    """
    woken = Event()

    async def watch(signal):
        await ValueChange(signal)
        woken.set()

    watchers = [cocotb.start_soon(watch(signal)) for signal in signals]
    try:
        await woken.wait()
    finally:
        for watcher in watchers:
            watcher.cancel()
    await FallingEdge(clock)
