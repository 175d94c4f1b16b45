"""baud_gen at the divisor the bench was built with: the tick is one clock wide, comes
exactly every BAUD_DIV clocks, and the transmitter's bit is 16 of them."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from uart_line import LineEdgeRecorder, decode_characters, send_stream
from unit_harness import CLOCK_PS, OVERSAMPLE, now_ps, reset, start_clock

TICKS_MEASURED = 64


@cocotb.test()
async def test_tick_period(dut):
    """Every tick is one clock wide and BAUD_DIV clocks after the previous one; the
    first comes within BAUD_DIV clocks of reset release; no tick in reset."""
    baud_div = int(dut.baud_div.value)
    dut.tx_valid.value = 0
    dut.tx_data.value = 0
    start_clock(dut)
    await RisingEdge(dut.clk)
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert int(dut.baud_tick.value) == 0, "tick in reset"
    dut.rst.value = 0
    released_ps = now_ps() + CLOCK_PS // 2  # first rising edge out of reset
    rises = []
    for _ in range(TICKS_MEASURED):
        await RisingEdge(dut.baud_tick)
        rises.append(now_ps())
        await FallingEdge(dut.baud_tick)
        assert now_ps() - rises[-1] == CLOCK_PS, f"tick {now_ps() - rises[-1]} ps wide"
    first_clocks = (rises[0] - released_ps) / CLOCK_PS
    cocotb.log.info("first tick %s clocks after the first edge out of reset", first_clocks)
    assert 0 <= first_clocks < baud_div, f"first tick {first_clocks} clocks after reset"
    periods = {later - earlier for earlier, later in zip(rises, rises[1:])}
    assert periods == {baud_div * CLOCK_PS}, f"tick periods {sorted(p / CLOCK_PS for p in periods)} clocks"


@cocotb.test()
async def test_tick_period_after_reset_in_operation(dut):
    """Reset at random points of the tick period: the period is exact again after it."""
    rng = random.Random(int(dut.baud_div.value))
    baud_div = int(dut.baud_div.value)
    dut.tx_valid.value = 0
    start_clock(dut)
    await reset(dut)
    for _ in range(5):
        await Timer(rng.randint(1, 3 * baud_div) * CLOCK_PS, unit="ps")
        await reset(dut, cycles=rng.randint(1, 5))
        rises = []
        for _ in range(6):
            await RisingEdge(dut.baud_tick)
            rises.append(now_ps())
        assert {later - earlier for earlier, later in zip(rises, rises[1:])} == {baud_div * CLOCK_PS}


@cocotb.test()
async def test_transmit_bit_is_sixteen_ticks(dut):
    """The transmitter's bit at this divisor is exactly 16 x BAUD_DIV clocks."""
    baud_div = int(dut.baud_div.value)
    dut.tx_valid.value = 0
    dut.tx_data.value = 0
    start_clock(dut)
    await reset(dut)
    bit_time_ps = OVERSAMPLE * baud_div * CLOCK_PS
    recorder = LineEdgeRecorder(dut.tx_line)
    values = [0x55, 0xA3]
    await send_stream(dut, values)
    await Timer(11 * bit_time_ps, unit="ps")
    assert [value for _, value in decode_characters(recorder.edges, bit_time_ps)] == values
    intervals = [later - earlier for (earlier, _), (later, _) in zip(recorder.edges, recorder.edges[1:])]
    assert min(intervals) == bit_time_ps
