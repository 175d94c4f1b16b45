"""Clock, reset and stimulus timing shared by the unit benches of tests/uart.
Inputs are driven at falling clock edges and outputs sampled there, so nothing
races the rising edge that the design samples on."""

from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_PS = 27126  # 36.864 MHz
OVERSAMPLE = 16  # ticks a bit


def bit_ps(baud_div):
    """Bit time of the design at a divisor, in ps."""
    return OVERSAMPLE * baud_div * CLOCK_PS


def now_ps():
    return round(get_sim_time("ps"))


def start_clock(dut):
    """Reset asserted before the first rising edge, so no flop leaves its random
    initial state unchecked."""
    dut.rst.value = 1
    return Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False)


async def clocks(dut, count):
    """Let count clocks pass and return at a falling edge, without per-clock wakeups."""
    await FallingEdge(dut.clk)
    if count > 1:
        await Timer((count - 1) * CLOCK_PS, unit="ps")
        await FallingEdge(dut.clk)


async def reset(dut, cycles=4):
    """Synchronous active-high reset for a few clocks, released at a falling edge."""
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst.value = 0


def as_int(handle):
    return int(handle.value)
