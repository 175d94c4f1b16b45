"""uart_rx under isolated glitches of 1/16..3/16 bit at random clock positions, overlaid
by XOR on a cocotbext-uart line: no character may be delivered wrong as good, and at
least 99 % must be received correctly."""

import random

import cocotb
from cocotb.triggers import FallingEdge, Timer
from cocotbext.uart import UartSource

from lib.line_glitch import drive_glitches, isolated_glitches
from uart_line import BeatMonitor
from unit_harness import CLOCK_PS, bit_ps, clocks, now_ps, reset, start_clock

BAUD_DIV = 20
BAUD = 115200
SOURCE_BIT_PS = int(1e9 / BAUD) * 1000  # cocotbext-uart's bit time, whole ns
DESIGN_BIT_PS = bit_ps(BAUD_DIV)
CHARACTER_COUNT = 2000
REQUIRED_FRACTION = 0.99
# Glitch spacing: at least one bit, plus up to this many bits at random.
GLITCH_SPREAD_BITS = 6.0
# A character's beat is expected between these many bit times after its start edge;
# an early start on a glitch moves it by at most half a bit.
WINDOW_FIRST_BITS = 9.0
WINDOW_LAST_BITS = 10.9


def character_schedule(rng):
    """Groups of back-to-back characters separated by random idle gaps."""
    groups = []
    remaining = CHARACTER_COUNT
    while remaining:
        size = min(remaining, rng.randint(1, 8))
        values = bytes(rng.randrange(256) for _ in range(size))
        gap_ps = 0 if rng.random() < 0.3 else rng.randint(SOURCE_BIT_PS // 10, 3 * SOURCE_BIT_PS)
        groups.append((values, gap_ps))
        remaining -= size
    return groups


class StartEdgeRecorder:
    """Start-bit edges on the clean source line: a falling edge a whole character or
    more after the previous start (data-bit edges come earlier)."""

    def __init__(self, dut):
        self.dut = dut
        self.starts = []
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        character_ps = 10 * SOURCE_BIT_PS
        while True:
            await FallingEdge(self.dut.host_txd)
            time_ps = now_ps()
            if not self.starts or time_ps >= self.starts[-1] + character_ps - SOURCE_BIT_PS // 2:
                self.starts.append(time_ps)


def glitches_near(glitches, origin_ps, start_ps):
    """Glitches from one bit before to ten bits after a start edge, in sixteenths of a
    bit relative to that edge, for the diagnosis of a failure."""
    sixteenth_ps = DESIGN_BIT_PS / 16
    return [
        (round((origin_ps + glitch_start - start_ps) / sixteenth_ps, 2), round(width / sixteenth_ps, 2))
        for glitch_start, width in glitches
        if -DESIGN_BIT_PS <= origin_ps + glitch_start - start_ps <= 10 * DESIGN_BIT_PS
    ]


@cocotb.test()
async def test_isolated_glitches(dut):
    rng = random.Random(2000)
    start_clock(dut)
    dut.host_txd.value = 1
    dut.line_glitch.value = 0
    dut.rx_ready.value = 1
    await reset(dut)
    await clocks(dut, 40)

    groups = character_schedule(rng)
    sent = b"".join(values for values, _ in groups)
    duration_ps = sum(len(values) * 10 * SOURCE_BIT_PS + gap_ps for values, gap_ps in groups)
    await FallingEdge(dut.clk)
    origin_ps = now_ps()  # glitch edges fall on falling clock edges
    glitches = isolated_glitches(
        rng, 0, duration_ps, DESIGN_BIT_PS, CLOCK_PS, max_sixteenths=3, min_sixteenths=1, spread_bits=GLITCH_SPREAD_BITS
    )
    monitor = BeatMonitor(dut)
    recorder = StartEdgeRecorder(dut)
    glitch_task = cocotb.start_soon(drive_glitches(dut.line_glitch, glitches, origin_ps))
    source = UartSource(dut.host_txd, baud=BAUD, bits=8, stop_bits=1)
    for values, gap_ps in groups:
        await source.write(values)
        await source.wait()
        if gap_ps:
            await Timer(gap_ps, unit="ps")
    await Timer(2 * DESIGN_BIT_PS, unit="ps")
    glitch_task.cancel()
    dut.line_glitch.value = 0

    starts = recorder.starts
    assert len(starts) == len(sent), f"recorded {len(starts)} start edges for {len(sent)} characters"
    beats = monitor.take()
    correct = 0
    flagged = 0
    wrong_as_good = []
    matched = [False] * len(sent)
    character = 0
    for beat in beats:
        if beat.flagged:
            flagged += 1
            continue
        # The character whose window holds the beat.
        while character < len(starts) and beat.time_ps > starts[character] + WINDOW_LAST_BITS * DESIGN_BIT_PS:
            character += 1
        in_window = (
            character < len(starts)
            and beat.time_ps >= starts[character] + WINDOW_FIRST_BITS * DESIGN_BIT_PS
        )
        if in_window and beat.data == sent[character] and not matched[character]:
            matched[character] = True
            correct += 1
        else:
            expected = f"{sent[character]:#04x}" if in_window else "no character"
            nearby = glitches_near(glitches, origin_ps, starts[min(character, len(starts) - 1)])
            wrong_as_good.append(f"{beat} where {expected} was due; glitches (start, width) in 1/16 bit: {nearby}")

    fraction = correct / len(sent)
    cocotb.log.info(
        "%d glitches over %d characters; %d flagged beats, %d wrong beats delivered as good",
        len(glitches), len(sent), flagged, len(wrong_as_good),
    )
    print(
        f"FIGURE uart_rx glitch: {correct}/{len(sent)} characters correct ({100 * fraction:.2f} %),"
        f" {len(wrong_as_good)} wrong as good (limit: >= {100 * REQUIRED_FRACTION:.0f} %, 0 wrong)"
    )
    assert len(glitches) > len(sent), "too few glitches to mean anything"
    assert not wrong_as_good, f"{len(wrong_as_good)} wrong characters delivered as good: " + "; ".join(
        wrong_as_good[:10]
    )
    assert fraction >= REQUIRED_FRACTION, f"only {100 * fraction:.2f}% received correctly"
