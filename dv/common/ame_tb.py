"""Clock, reset, watchdog, random numbers and missed figures for cocotb testbenches."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

CLOCK_PERIOD_PS = 2500


class CycleTimeout(Exception):
    pass


class FigureMiss(Exception):
    """A measured cycle figure above its target. A test raises it last, once all its functional checks have
    passed, so that a known slow figure can be an expected failure, xfail(raises=FigureMiss), while every other
    failure of the same test still fails. ame_sim.run raises it in pytest only when it is the sole failure."""


class Figures(list):
    """Missed figures of a test, noted as it runs and raised as one FigureMiss by check() at its end."""

    def expect(self, condition, text):
        if not condition:
            self.append(text)

    def check(self, title):
        if self:
            raise FigureMiss(f"{title}: " + "; ".join(self))


def seed():
    return int(os.environ.get("AME_SEED", "1"))


def rng(salt=""):
    """A random generator fixed by the run seed and a per-test salt."""
    return random.Random(f"{seed()}:{salt}")


async def _watchdog(clock, cycles):
    await ClockCycles(clock, cycles)
    raise CycleTimeout(f"test still running after {cycles} cycles")


async def start(dut, clock="clk_i", reset="rst_ni", reset_cycles=4):
    """Start the clock and the cycle watchdog, then pulse the reset if named."""
    clock_signal = getattr(dut, clock)
    Clock(clock_signal, CLOCK_PERIOD_PS, unit="ps").start()
    cocotb.start_soon(_watchdog(clock_signal, int(os.environ.get("AME_MAX_CYCLES", "200000"))))
    if reset is not None:
        reset_signal = getattr(dut, reset)
        reset_signal.value = 0
        await ClockCycles(clock_signal, reset_cycles)
        reset_signal.value = 1
    await RisingEdge(clock_signal)
