"""UART line stimulus, the receiver's beat monitor and the transmitter's line decoder."""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange

from unit_harness import now_ps

DATA_BITS = 8


def character_levels(value, stop_level=1):
    """Line levels of one 8N1 character, start bit first, data LSB first."""
    return [0] + [(value >> index) & 1 for index in range(DATA_BITS)] + [stop_level]


async def drive_levels(signal, levels, bit_time_ps):
    """Hold each level for one bit time; the simulator runs free in between."""
    for level in levels:
        signal.value = level
        await Timer(bit_time_ps, unit="ps")


async def drive_character(signal, value, bit_time_ps, stop_level=1):
    await drive_levels(signal, character_levels(value, stop_level), bit_time_ps)


async def drive_low(signal, duration_ps):
    signal.value = 0
    await Timer(duration_ps, unit="ps")
    signal.value = 1


@dataclass
class Beat:
    time_ps: int
    data: int
    framing_error: bool
    line_break: bool
    overrun: bool

    @property
    def flagged(self):
        return self.framing_error or self.line_break

    def __str__(self):
        flags = [name for name in ("framing_error", "line_break", "overrun") if getattr(self, name)]
        return f"beat {self.data:#04x} {' '.join(flags)} at {self.time_ps} ps"


class BeatMonitor:
    """Records every valid/ready beat of the receiver, sampled at falling edges.

    It sleeps until valid rises, so idle line time costs no wakeups.
    """

    def __init__(self, dut):
        self.dut = dut
        self.beats = []
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            if not int(dut.rx_valid.value):
                await RisingEdge(dut.rx_valid)
            await FallingEdge(dut.clk)
            await ReadOnly()  # ready written by the test at this edge is seen
            while int(dut.rx_valid.value):
                if int(dut.rx_ready.value):
                    self.beats.append(
                        Beat(
                            time_ps=now_ps(),
                            data=int(dut.rx_data.value),
                            framing_error=bool(int(dut.rx_framing_error.value)),
                            line_break=bool(int(dut.rx_line_break.value)),
                            overrun=bool(int(dut.rx_overrun.value)),
                        )
                    )
                await FallingEdge(dut.clk)
                await ReadOnly()

    def take(self):
        beats, self.beats = self.beats, []
        return beats

    def stop(self):
        self._task.cancel()


class LineEdgeRecorder:
    """Every change of a line as (time_ps, new level); one wakeup per edge."""

    def __init__(self, signal):
        self.signal = signal
        self.edges = []
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await ValueChange(self.signal)
            self.edges.append((now_ps(), int(self.signal.value)))

    def stop(self):
        self._task.cancel()


def decode_characters(edges, bit_time_ps):
    """Decode 8N1 characters from the edges of a line that starts and ends high, and
    check that every edge inside a character lies exactly on a bit boundary and that
    the stop bit lasts a full bit time. Returns [(start_ps, value)]."""
    characters = []
    index = 0
    while index < len(edges):
        start_ps, level = edges[index]
        assert level == 0, f"line rises at {start_ps} ps outside a character"
        end_ps = start_ps + 10 * bit_time_ps
        levels = [0] * 10
        index += 1
        while index < len(edges) and edges[index][0] < end_ps:
            edge_ps, level = edges[index]
            offset_ps = edge_ps - start_ps
            assert offset_ps % bit_time_ps == 0, (
                f"edge {offset_ps / bit_time_ps:.4f} bit times into the character at {start_ps} ps"
            )
            for bit in range(offset_ps // bit_time_ps, 10):
                levels[bit] = level
            index += 1
        assert levels[9] == 1, f"stop bit low in the character at {start_ps} ps"
        value = sum(levels[1 + bit] << bit for bit in range(DATA_BITS))
        characters.append((start_ps, value))
    return characters


async def send_stream(dut, values):
    """Offer values on the transmitter's valid/ready port back-to-back: valid stays high
    from the first byte to the last; returns the beat times."""
    beat_times = []
    await FallingEdge(dut.clk)
    for value in values:
        dut.tx_valid.value = 1
        dut.tx_data.value = value
        while True:
            await ReadOnly()
            if int(dut.tx_ready.value):
                break
            await RisingEdge(dut.tx_ready)
            await FallingEdge(dut.clk)
        await RisingEdge(dut.clk)
        beat_times.append(now_ps())
        await FallingEdge(dut.clk)
    dut.tx_valid.value = 0
    return beat_times
