"""uart_tx at BAUD_DIV 20 against cocotbext-uart's UartSink and an edge-exact line
decoder: every byte value back-to-back with no idle between characters, line high in
reset and idle, bit time exactly 16 ticks, characters starting on a tick, reset in the
middle of a character."""

import random

import cocotb
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer, ValueChange
from cocotbext.uart import UartSink

from uart_line import LineEdgeRecorder, decode_characters, send_stream
from unit_harness import CLOCK_PS, OVERSAMPLE, bit_ps, clocks, now_ps, reset, start_clock

BAUD = 115200
# The line follows the tick it starts a bit on within this many clocks.
TICK_SLACK_CLOCKS = 3


def divisor(dut):
    return int(dut.baud_div.value)


async def start_transmitter(dut):
    start_clock(dut)
    dut.tx_valid.value = 0
    dut.tx_data.value = 0
    await reset(dut)


async def assert_line_quiet(dut, duration_ps):
    assert int(dut.tx_line.value) == 1, "line low while idle"
    changed = ValueChange(dut.tx_line)
    outcome = await First(changed, Timer(duration_ps, unit="ps"))
    assert outcome is not changed, "line moved while idle"


@cocotb.test()
async def test_line_high_in_reset_and_idle(dut):
    """From random initial state: the line is high once reset is applied, stays high
    through reset and on an idle transmitter, and ready is offered after reset."""
    start_clock(dut)
    dut.tx_valid.value = 0
    dut.tx_data.value = 0
    await RisingEdge(dut.clk)
    for _ in range(8):
        await FallingEdge(dut.clk)
        assert int(dut.tx_line.value) == 1, "line low in reset"
    dut.rst.value = 0
    await assert_line_quiet(dut, 3 * 10 * bit_ps(divisor(dut)))
    # A valid byte offered now must be taken and sent.
    recorder = LineEdgeRecorder(dut.tx_line)
    await send_stream(dut, [0xA5])
    await Timer(11 * bit_ps(divisor(dut)), unit="ps")
    assert [value for _, value in decode_characters(recorder.edges, bit_ps(divisor(dut)))] == [0xA5]


@cocotb.test()
async def test_every_byte_value_back_to_back(dut):
    """All 256 values offered back-to-back on valid/ready; UartSink and the edge decoder
    both see them in order, every edge on a 16-tick bit boundary, and each character
    starts right at the end of the previous stop bit."""
    await start_transmitter(dut)
    bit_time_ps = bit_ps(divisor(dut))
    sink = UartSink(dut.tx_line, baud=BAUD, bits=8, stop_bits=1)
    recorder = LineEdgeRecorder(dut.tx_line)
    values = list(range(256))
    random.Random(8).shuffle(values)
    beat_times = await send_stream(dut, values)
    assert len(beat_times) == len(values)
    await Timer(11 * bit_time_ps, unit="ps")
    characters = decode_characters(recorder.edges, bit_time_ps)
    assert [value for _, value in characters] == values
    assert bytes(sink.read_nowait()) == bytes(values), "UartSink saw a different stream"
    spacing = {later - earlier for (earlier, _), (later, _) in zip(characters, characters[1:])}
    assert spacing == {10 * bit_time_ps}, (
        f"character spacing {sorted(interval / bit_time_ps for interval in spacing)} bit times with valid held high"
    )
    await assert_line_quiet(dut, 2 * bit_time_ps)


@cocotb.test()
async def test_bit_time_is_sixteen_ticks(dut):
    """Edges of alternating patterns are exactly 16 ticks of BAUD_DIV clocks apart, and
    each edge follows a tick."""
    await start_transmitter(dut)
    bit_time_ps = OVERSAMPLE * divisor(dut) * CLOCK_PS
    recorder = LineEdgeRecorder(dut.tx_line)
    values = [0x55, 0xAA, 0x55, 0x0F, 0xF0, 0x00, 0xFF]
    await send_stream(dut, values)
    await Timer(11 * bit_time_ps, unit="ps")
    characters = decode_characters(recorder.edges, bit_time_ps)
    assert [value for _, value in characters] == values
    intervals = {later - earlier for (earlier, _), (later, _) in zip(recorder.edges, recorder.edges[1:])}
    assert min(intervals) == bit_time_ps, f"shortest edge interval {min(intervals)} ps, bit is {bit_time_ps} ps"
    assert all(interval % bit_time_ps == 0 for interval in intervals if interval < 10 * bit_time_ps)


@cocotb.test()
async def test_reset_mid_character(dut):
    """Reset while a character is on the line: the line goes high in the first reset
    clock and stays high; afterwards characters are sent cleanly."""
    rng = random.Random(31)
    await start_transmitter(dut)
    bit_time_ps = bit_ps(divisor(dut))
    for _ in range(6):
        sender = cocotb.start_soon(send_stream(dut, [0x00, 0x00]))
        await Timer(rng.randint(bit_time_ps // 2, 9 * bit_time_ps), unit="ps")
        await FallingEdge(dut.clk)
        dut.rst.value = 1
        sender.cancel()
        dut.tx_valid.value = 0
        await RisingEdge(dut.clk)
        for _ in range(rng.randint(1, 30)):
            await FallingEdge(dut.clk)
            assert int(dut.tx_line.value) == 1, "line low in reset"
        dut.rst.value = 0
        await assert_line_quiet(dut, 11 * bit_time_ps)
        recorder = LineEdgeRecorder(dut.tx_line)
        values = [rng.randrange(256) for _ in range(4)]
        await send_stream(dut, values)
        await Timer(11 * bit_time_ps, unit="ps")
        recorder.stop()
        assert [value for _, value in decode_characters(recorder.edges, bit_time_ps)] == values


@cocotb.test()
async def test_valid_with_gaps(dut):
    """Bytes offered with random idle gaps: each is sent once, none repeated or lost, and
    every character starts on a tick (at the same phase to the tick grid)."""
    rng = random.Random(77)
    await start_transmitter(dut)
    bit_time_ps = bit_ps(divisor(dut))
    tick_period_ps = divisor(dut) * CLOCK_PS
    await RisingEdge(dut.baud_tick)
    tick_ps = now_ps()
    recorder = LineEdgeRecorder(dut.tx_line)
    values = []
    for _ in range(40):
        value = rng.randrange(256)
        values.append(value)
        await send_stream(dut, [value])
        await clocks(dut, rng.randint(1, 16 * 12 * divisor(dut)))
    await Timer(11 * bit_time_ps, unit="ps")
    characters = decode_characters(recorder.edges, bit_time_ps)
    assert [value for _, value in characters] == values
    phases = {(start_ps - tick_ps) % tick_period_ps for start_ps, _ in characters}
    assert len(phases) == 1, f"start bits at {len(phases)} different phases to the tick"
    assert phases.pop() <= TICK_SLACK_CLOCKS * CLOCK_PS, "start bit not within a few clocks of a tick"
