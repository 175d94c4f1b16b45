"""uart_rx at BAUD_DIV 20: every byte value, back-to-back, sender at -2 % and +2 %, glitches
at every sample position, hunting resumed after stop sample 11 with a glitch running into
the next start, the restart rule, false starts, framing errors, breaks, re-arm limits,
overrun, line_active and beat timing, reset in a character and the idle line after reset.
Expected beats come from what the test put on the line, per the specification's 8N1
rules; the sample grid is known by starting characters at a fixed phase to the tick."""

import math
import random

import cocotb
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer
from cocotbext.uart import UartSource

from lib.line_glitch import drive_glitches, isolated_glitches
from uart_line import BeatMonitor, LineEdgeRecorder, character_levels, drive_character, drive_levels, drive_low
from unit_harness import CLOCK_PS, OVERSAMPLE, bit_ps, clocks, now_ps, reset, start_clock
from lib import cover

BAUD_DIV = 20
BIT_PS = bit_ps(BAUD_DIV)
TICK_PS = BAUD_DIV * CLOCK_PS
CHARACTER_BITS = 10
NOMINAL_BAUD = 115200
BAUD_TOLERANCE = 0.02
# Sample numbers counted from start detection (sample 0 of the start bit).
STOP_VOTE_LAST = 9 * OVERSAMPLE + 11
STOP_LAST = 9 * OVERSAMPLE + 15
FALSE_START_LAST = 11
CHARACTER_SAMPLES = CHARACTER_BITS * OVERSAMPLE
# Hunting resumes at this sample, right after stop sample 11.
FIRST_HUNTING_SAMPLE = STOP_VOTE_LAST + 1
# High samples in a row that a start bit cannot hold; a falling edge after them restarts.
RESTART_HIGH_RUN = 4
# The beat of a free-running character comes with the stop-bit vote.
BEAT_EARLIEST_BITS = 9.5
BEAT_LATEST_BITS = 10.5
# Registered outputs follow the tick they depend on within this many clocks.
SLACK_PS = 3 * CLOCK_PS


def idle_inputs(dut):
    dut.host_txd.value = 1
    dut.line_glitch.value = 0
    dut.rx_ready.value = 1


async def start_receiver(dut):
    start_clock(dut)
    idle_inputs(dut)
    await reset(dut)
    return BeatMonitor(dut)


def describe(beats):
    return "; ".join(str(beat) for beat in beats) or "no beat"


def expect_good_beats(beats, values, starts_ps=None):
    assert len(beats) == len(values), f"expected {len(values)} beats, got {len(beats)}: {describe(beats[:8])}"
    for index, (beat, value) in enumerate(zip(beats, values)):
        assert not beat.flagged and not beat.overrun, f"character {index} ({value:#04x}): {beat}"
        assert beat.data == value, f"character {index}: sent {value:#04x}, {beat}"
        if starts_ps is not None:
            delay_bits = (beat.time_ps - starts_ps[index]) / BIT_PS
            assert BEAT_EARLIEST_BITS <= delay_bits <= BEAT_LATEST_BITS, (
                f"character {index}: beat {delay_bits:.3f} bit times after its start"
            )


def expect_one_flagged(beats, line_break, what):
    assert len(beats) == 1, f"{what}: {describe(beats)}"
    beat = beats[0]
    if line_break:
        assert beat.line_break and not beat.framing_error, f"{what}: {beat}"
    else:
        assert beat.framing_error and not beat.line_break, f"{what}: {beat}"


async def assert_level_for(signal, level, duration_ps, what):
    """signal must hold level for the whole duration (one trigger, no polling)."""
    assert int(signal.value) == level, f"{what} at {now_ps()} ps"
    change = RisingEdge(signal) if level == 0 else FallingEdge(signal)
    outcome = await First(change, Timer(duration_ps, unit="ps"))
    assert outcome is not change, f"{what} at {now_ps()} ps"


class TickGrid:
    """A character edge placed half a tick before a tick: that tick is sample 0, and
    sample n is the n-th tick after it, whatever the synchronizer's delay."""

    def __init__(self, edge_ps):
        self.edge_ps = edge_ps

    def sample_ps(self, sample):
        return self.edge_ps + TICK_PS // 2 + sample * TICK_PS

    def sixteenth_ps(self, sixteenths):
        """Time on the line relative to the edge, in 1/16 bit."""
        return self.edge_ps + sixteenths * TICK_PS


async def aligned_edge(dut):
    """Return at a falling clock edge half a tick before the next tick, and its grid."""
    await RisingEdge(dut.baud_tick)
    await Timer(BAUD_DIV // 2 * CLOCK_PS + CLOCK_PS // 2, unit="ps")
    return TickGrid(now_ps())


def expect_offered_at(beat, grid, sample, what):
    """The beat is offered in the clocks right after the tick of the given sample; the
    monitor records it half a clock later, at a falling edge."""
    offered_ps = beat.time_ps - CLOCK_PS // 2
    assert grid.sample_ps(sample) < offered_ps <= grid.sample_ps(sample) + SLACK_PS, (
        f"{what}: beat offered {(offered_ps - grid.sample_ps(0)) / TICK_PS:.2f} ticks after line sample 0,"
        f" due just after sample {sample}"
    )


@cocotb.test()
async def test_idle_line_after_reset(dut):
    """From random initial state: no beat during or after reset on an idle line."""
    start_clock(dut)
    idle_inputs(dut)
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    for _ in range(6):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.rx_valid.value) == 0, "valid high in reset"
    dut.rst.value = 0
    monitor = BeatMonitor(dut)
    await clocks(dut, 4)
    await assert_level_for(dut.rx_line_active, 0, 3 * CHARACTER_BITS * BIT_PS, "line_active high on an idle line")
    assert not monitor.beats, describe(monitor.beats)


@cocotb.test()
async def test_every_byte_value(dut):
    """Each byte value 0..255 once, with random idle gaps and random phase to the tick."""
    rng = random.Random(256)
    monitor = await start_receiver(dut)
    await clocks(dut, 50)
    values = list(range(256))
    rng.shuffle(values)
    starts = []
    for value in values:
        starts.append(now_ps())
        levels = character_levels(value)
        await drive_levels(dut.host_txd, levels[:5], BIT_PS)
        assert int(dut.rx_line_active.value) == 1, f"line_active low in the middle of {value:#04x}"
        await drive_levels(dut.host_txd, levels[5:], BIT_PS)
        if rng.random() < 0.3:
            continue
        gap_ps = rng.randint(BIT_PS, 3 * BIT_PS)
        await Timer(gap_ps, unit="ps")
        assert int(dut.rx_line_active.value) == 0, f"line_active high {gap_ps} ps after the stop bit of {value:#04x}"
    await Timer(2 * BIT_PS, unit="ps")
    expect_good_beats(monitor.take(), values, starts)
    cover.hit("UART-1", "baud0")


async def send_with_uart_source(dut, monitor, baud, values):
    source = UartSource(dut.host_txd, baud=baud, bits=8, stop_bits=1)
    await source.write(values)
    await source.wait()
    await Timer(2 * BIT_PS, unit="ps")
    expect_good_beats(monitor.take(), values)


@cocotb.test()
async def test_back_to_back_characters(dut):
    """300 random characters back-to-back from cocotbext-uart at 115200 baud."""
    rng = random.Random(300)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    await send_with_uart_source(dut, monitor, NOMINAL_BAUD, bytes(rng.randrange(256) for _ in range(300)))


def source_baud(mismatch):
    """A baud for UartSource (whole-ns bit time) whose rate differs from the block's by at
    least the mismatch, and the mismatch it really has."""
    design_bit_ns = BIT_PS / 1000
    wanted_ns = design_bit_ns / (1 + mismatch)
    bit_ns = math.floor(wanted_ns) if mismatch > 0 else math.ceil(wanted_ns)
    return 1e9 / (bit_ns + 0.5), design_bit_ns / bit_ns - 1


@cocotb.test()
async def test_baud_tolerance(dut):
    """Every byte value back-to-back from a sender 2 % slow and 2 % fast, plus the
    patterns with the fewest and the most edges."""
    monitor = await start_receiver(dut)
    rng = random.Random(102)
    results = []
    for mismatch in (-BAUD_TOLERANCE, BAUD_TOLERANCE):
        baud, actual = source_baud(mismatch)
        values = list(range(256))
        rng.shuffle(values)
        values = bytes([0x00, 0xFF, 0x00, 0x55, 0xAA, 0x01, 0x80, 0xFE, 0x7F] + values)
        await clocks(dut, rng.randint(30, 60))
        source = UartSource(dut.host_txd, baud=baud, bits=8, stop_bits=1)
        await source.write(values)
        await source.wait()
        await Timer(2 * BIT_PS, unit="ps")
        beats = monitor.take()
        correct = sum(
            1
            for beat, value in zip(beats, values)
            if beat.data == value and not beat.flagged and not beat.overrun
        )
        results.append((actual, correct, len(values), beats, values))
    print(
        "FIGURE uart_rx baud tolerance: "
        + ", ".join(f"{correct}/{total} at {100 * actual:+.2f} %" for actual, correct, total, _, _ in results)
        + f" (limit: all at +/-{100 * BAUD_TOLERANCE:.0f} %)"
    )
    for actual, _, _, beats, values in results:
        assert abs(actual) >= BAUD_TOLERANCE
        expect_good_beats(beats, values)
    cover.hit("UART-1", "baud-2", "baud+2")


@cocotb.test()
async def test_timing_on_the_tick_grid(dut):
    """With the start edge half a tick before a tick: line_active rises at that tick
    (sample 0), the beat is offered the clock after stop sample 11, line_active falls
    after stop sample 15; a false start releases line_active after sample 11."""
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    rng = random.Random(11)
    for value in [0x00, 0xFF, 0xA5] + [rng.randrange(256) for _ in range(5)]:
        active = LineEdgeRecorder(dut.rx_line_active)
        grid = await aligned_edge(dut)
        await drive_character(dut.host_txd, value, BIT_PS)
        await Timer(2 * BIT_PS, unit="ps")
        active.stop()
        beats = monitor.take()
        expect_good_beats(beats, [value])
        expect_offered_at(beats[0], grid, STOP_VOTE_LAST, f"character {value:#04x}")
        assert len(active.edges) == 2, f"line_active edges {active.edges}"
        (rise_ps, _), (fall_ps, _) = active.edges
        assert grid.sample_ps(0) <= rise_ps <= grid.sample_ps(0) + SLACK_PS, "line_active does not rise at sample 0"
        assert grid.sample_ps(STOP_LAST) <= fall_ps <= grid.sample_ps(STOP_LAST + 1) + SLACK_PS, (
            f"line_active falls {(fall_ps - grid.sample_ps(0)) / TICK_PS:.2f} ticks after sample 0"
        )

    for width in range(1, 8):
        active = LineEdgeRecorder(dut.rx_line_active)
        grid = await aligned_edge(dut)
        await drive_low(dut.host_txd, width * TICK_PS)
        await Timer(2 * BIT_PS, unit="ps")
        active.stop()
        assert not monitor.take(), f"beat from a false start of {width}/16 bit"
        assert len(active.edges) == 2, f"false start of {width}/16 bit: line_active edges {active.edges}"
        (rise_ps, _), (fall_ps, _) = active.edges
        assert grid.sample_ps(0) <= rise_ps <= grid.sample_ps(0) + SLACK_PS
        assert grid.sample_ps(FALSE_START_LAST) <= fall_ps <= grid.sample_ps(FALSE_START_LAST + 1) + SLACK_PS, (
            f"false start of {width}/16 bit: line_active falls {(fall_ps - grid.sample_ps(0)) / TICK_PS:.2f} ticks"
            " after sample 0"
        )


@cocotb.test()
async def test_next_start_right_after_stop_sample_11(dut):
    """A sender whose stop bit ends just after stop sample 11 (every character 9 12/16 bit
    long) and a character starting just after sample 11 of a false start: hunting has
    resumed, so each such start is detected on the next sample and received."""
    rng = random.Random(1211)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    values = [rng.randrange(256) for _ in range(40)]
    await aligned_edge(dut)
    for value in values:
        levels = character_levels(value)
        await drive_levels(dut.host_txd, levels[:-1], BIT_PS)
        dut.host_txd.value = 1
        await Timer((STOP_VOTE_LAST + 1 - 9 * OVERSAMPLE) * TICK_PS, unit="ps")
    dut.host_txd.value = 1
    await Timer(2 * BIT_PS, unit="ps")
    expect_good_beats(monitor.take(), values)

    for _ in range(8):
        value = rng.randrange(256)
        await aligned_edge(dut)
        width = rng.randint(1, 5)
        await drive_low(dut.host_txd, width * TICK_PS)
        # The next start edge falls between samples 11 and 12 of the false start.
        await Timer((FALSE_START_LAST + 1 - width) * TICK_PS, unit="ps")
        await drive_character(dut.host_txd, value, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        expect_good_beats(monitor.take(), [value])
    cover.hit("UART-5", "resume_after_stop")


@cocotb.test()
async def test_stop_glitch_running_into_next_start(dut):
    """Two characters back-to-back; a low glitch of 1, 2 or 3 samples ends the first stop
    bit and runs straight into the second start bit (glitch end = start edge). A high
    glitch of 0..3 samples at the first start edge delays the first detection, and the
    resume point with it, by as many samples, so the stop glitch can cover the first
    hunting tick and stop sample 11. Hunting resumes as if the line had last been sampled
    high, so the second start is detected at the first hunting tick at which the line is
    low: both characters are received, no framing error, each beat on its own grid."""
    rng = random.Random(1156)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    pairs = [(0x55, 0xAA), (0x00, 0xFF), (0xFF, 0x00), (0xA5, 0x5A), (0x01, 0x80), (0xFE, 0x7F)]
    pairs += [(rng.randrange(256), rng.randrange(256)) for _ in range(3)]
    failures = []
    cases = 0
    for first_value, second_value in pairs:
        for start_delay in range(4):
            for width in (1, 2, 3):
                cases += 1
                grid = await aligned_edge(dut)
                # Offsets from the first start edge, in ticks; the second start edge is at
                # CHARACTER_SAMPLES.
                glitches = [((CHARACTER_SAMPLES - width) * TICK_PS, width * TICK_PS)]
                if start_delay:
                    glitches.append((0, start_delay * TICK_PS))
                glitch_task = cocotb.start_soon(drive_glitches(dut.line_glitch, glitches, grid.edge_ps))
                await drive_character(dut.host_txd, first_value, BIT_PS)
                await drive_character(dut.host_txd, second_value, BIT_PS)
                await Timer(2 * BIT_PS, unit="ps")
                await glitch_task
                beats = monitor.take()
                first_detect = start_delay
                second_detect = max(first_detect + FIRST_HUNTING_SAMPLE, CHARACTER_SAMPLES - width)
                case = (
                    f"{first_value:#04x} {second_value:#04x}, first start {start_delay} samples late,"
                    f" stop glitch of {width} samples (second start due at sample {second_detect})"
                )
                try:
                    expect_good_beats(beats, [first_value, second_value])
                    expect_offered_at(beats[0], grid, first_detect + STOP_VOTE_LAST, f"{case}, first")
                    expect_offered_at(beats[1], grid, second_detect + STOP_VOTE_LAST, f"{case}, second")
                except AssertionError as error:
                    failures.append(f"{case}: {error}")
    assert not failures, f"{len(failures)} of {cases} pairs wrong: " + "; ".join(failures[:8])
    cover.hit("UART-5", "glitch_into_next_start")


# Noise on the idle line, one level a sample from the first falling edge: the start vote
# (samples 5..11) is 1, no high run is long enough to restart, and sample 11 is low.
FALSE_START_NOISE = [
    [0, 1, 1, 1, 0, 1, 1, 1, 0, 1, 1, 0],
    [0, 0, 1, 1, 1, 0, 1, 1, 1, 0, 1, 0],
]


@cocotb.test()
async def test_false_start_low_at_sample_11_into_next_start(dut):
    """A false start whose sample 11 is low and whose line stays low into a real start
    bit at sample 12: hunting resumes after sample 11 as if the line had last been high,
    so sample 12 is the new start edge and the character is received on its grid."""
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    failures = []
    cases = 0
    for pattern in FALSE_START_NOISE:
        for value in (0x55, 0xAA, 0x00, 0xFF):
            cases += 1
            grid = await aligned_edge(dut)
            for level in pattern:
                dut.host_txd.value = level
                await Timer(TICK_PS, unit="ps")
            await drive_character(dut.host_txd, value, BIT_PS)
            await Timer(2 * BIT_PS, unit="ps")
            beats = monitor.take()
            case = f"{value:#04x} after the noise {pattern}"
            try:
                expect_good_beats(beats, [value])
                expect_offered_at(beats[0], grid, len(pattern) + STOP_VOTE_LAST, case)
            except AssertionError as error:
                failures.append(f"{case}: {error}")
    assert not failures, f"{len(failures)} of {cases} characters wrong: " + "; ".join(failures[:8])
    cover.hit("UART-5", "resume_after_false_start")


@cocotb.test()
async def test_restart_after_glitch_on_idle_line(dut):
    """A low glitch of 1..3 samples on the idle line, then 4 or more high samples, then a
    real character whose start edge falls up to start sample 11 of the glitch: the
    glitch's edge is dropped and the new edge is sample 0, so the character is received
    and its beat comes on the new edge's grid (not up to half a bit early)."""
    rng = random.Random(411)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    failures = []
    cases = 0
    for glitch in (1, 2, 3):
        for high_run in range(RESTART_HIGH_RUN, FALSE_START_LAST - glitch + 1):
            restart = glitch + high_run  # the real start edge, in samples of the glitch
            for value in (0x55, 0xAA, rng.randrange(256)):
                cases += 1
                grid = await aligned_edge(dut)
                await drive_low(dut.host_txd, glitch * TICK_PS)
                await Timer(high_run * TICK_PS, unit="ps")
                await drive_character(dut.host_txd, value, BIT_PS)
                await Timer(2 * BIT_PS, unit="ps")
                beats = monitor.take()
                case = f"{value:#04x} after a glitch of {glitch} samples and {high_run} high samples"
                try:
                    expect_good_beats(beats, [value])
                    expect_offered_at(beats[0], grid, restart + STOP_VOTE_LAST, case)
                except AssertionError as error:
                    failures.append(f"{case}: {error}")
    assert not failures, f"{len(failures)} of {cases} restarts wrong: " + "; ".join(failures[:8])
    cover.hit("UART-5", "restart_after_idle_glitch")


@cocotb.test()
async def test_no_restart_on_a_short_high_run(dut):
    """A high glitch of 1..3 samples inside a real start bit, its falling edge up to start
    sample 11: fewer than 4 high samples, so the first edge stays sample 0 and the beat
    comes on its grid."""
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    failures = []
    cases = 0
    for width in range(1, RESTART_HIGH_RUN):
        for first in range(1, FALSE_START_LAST - width + 1):
            value = 0x55 if first % 2 else 0xAA
            cases += 1
            grid = await aligned_edge(dut)
            glitch = [(first * TICK_PS, width * TICK_PS)]
            glitch_task = cocotb.start_soon(drive_glitches(dut.line_glitch, glitch, grid.edge_ps))
            await drive_character(dut.host_txd, value, BIT_PS)
            await Timer(2 * BIT_PS, unit="ps")
            await glitch_task
            beats = monitor.take()
            case = f"{value:#04x} with start samples {first}..{first + width - 1} high"
            try:
                expect_good_beats(beats, [value])
                expect_offered_at(beats[0], grid, STOP_VOTE_LAST, case)
            except AssertionError as error:
                failures.append(f"{case}: {error}")
    assert not failures, f"{len(failures)} of {cases} characters wrong: " + "; ".join(failures[:8])
    cover.hit("UART-5", "no_restart_short_high")


def glitch_sweep():
    """(bit, first sample, width in samples) for every sample position of every bit."""
    return [
        (bit, first, width)
        for bit in range(CHARACTER_BITS)
        for first in range(OVERSAMPLE)
        for width in (1, 2, 3)
    ]


@cocotb.test()
async def test_glitch_at_every_sample_position(dut):
    """A glitch of 1, 2 and 3 samples starting at each of the 16 samples of each bit,
    vote-window edges included, in characters 0x55 and 0xAA (so every data bit is hit at
    both levels): every character is received correctly."""
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    failures = []
    for value in (0x55, 0xAA):
        for bit, first, width in glitch_sweep():
            grid = await aligned_edge(dut)
            glitch = [(grid.sixteenth_ps(bit * OVERSAMPLE + first) - grid.edge_ps, width * TICK_PS)]
            glitch_task = cocotb.start_soon(drive_glitches(dut.line_glitch, glitch, grid.edge_ps))
            await drive_character(dut.host_txd, value, BIT_PS)
            await Timer(2 * BIT_PS, unit="ps")
            await glitch_task
            beats = monitor.take()
            if len(beats) != 1 or beats[0].data != value or beats[0].flagged or beats[0].overrun:
                failures.append(f"{value:#04x} bit {bit} samples {first}..{first + width - 1}: {describe(beats)}")
    assert not failures, f"{len(failures)} glitched characters not received: " + "; ".join(failures[:12])
    cover.hit("UART-2", "width1", "width2", "width3")


@cocotb.test()
async def test_false_starts(dut):
    """Low pulses shorter than half a bit on the idle line give no beat; a character
    sent a bit or more after such a pulse is received."""
    rng = random.Random(716)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    sent = []
    for iteration in range(80):
        width_ps = rng.randint(BIT_PS // 16, 7 * BIT_PS // 16)
        await drive_low(dut.host_txd, width_ps)
        await Timer(rng.randint(BIT_PS, 3 * BIT_PS), unit="ps")
        if iteration % 4 == 3:
            value = rng.randrange(256)
            sent.append(value)
            await drive_character(dut.host_txd, value, BIT_PS)
            await Timer(rng.randint(BIT_PS, 2 * BIT_PS), unit="ps")
    await Timer(2 * BIT_PS, unit="ps")
    expect_good_beats(monitor.take(), sent)
    assert int(dut.rx_line_active.value) == 0
    cover.hit("UART-3", "false_start", "rearm_false_start")


@cocotb.test()
async def test_framing_error(dut):
    """Stop bit low: one framing_error beat and no data beat; the receiver re-arms only
    once the line is high again, and the next character is received."""
    rng = random.Random(9)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    for iteration in range(16):
        value = rng.randint(1, 255)  # a nonzero data bit: not a break
        extra_low_bits = iteration % 4  # the line stays low this long after the stop bit
        await drive_character(dut.host_txd, value, BIT_PS, stop_level=0)
        if extra_low_bits:
            await drive_low(dut.host_txd, extra_low_bits * BIT_PS)
        dut.host_txd.value = 1
        await Timer(2 * BIT_PS, unit="ps")
        expect_one_flagged(monitor.take(), False, f"character {value:#04x} with a low stop bit")
        good_value = rng.randrange(256)
        await drive_character(dut.host_txd, good_value, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        expect_good_beats(monitor.take(), [good_value])
    cover.hit("UART-3", "framing_error", "rearm_framing_error")


@cocotb.test()
async def test_break_lengths(dut):
    """Line low for 1, 2, 3 and 5 character times: one line_break beat, line_active held
    until the line is high again, then the next character is received."""
    rng = random.Random(55)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    for characters, idle_bits in ((1, 2), (2, 1), (5, 2), (1, 1), (3, 2), (2, 2), (5, 1)):
        low_ps = characters * CHARACTER_BITS * BIT_PS
        dut.host_txd.value = 0
        await Timer(low_ps - BIT_PS // 4, unit="ps")
        if characters > 1:
            assert int(dut.rx_line_active.value) == 1, "line_active low while the break holds"
        await Timer(BIT_PS // 4, unit="ps")
        dut.host_txd.value = 1
        await Timer(idle_bits * BIT_PS, unit="ps")
        expect_one_flagged(monitor.take(), True, f"break of {characters} character times")
        assert int(dut.rx_line_active.value) == 0, "line_active high after the line returned high"
        good_value = rng.randrange(256)
        await drive_character(dut.host_txd, good_value, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        expect_good_beats(monitor.take(), [good_value])
    cover.hit("UART-3", "break", "rearm_break")


async def low_line_with_glitches(dut, rng, duration_ps):
    """Hold the line low with isolated high glitches of 1/16..3/16 bit on it; returns at
    a falling clock edge with the line still low."""
    await FallingEdge(dut.clk)
    dut.host_txd.value = 0
    glitches = isolated_glitches(rng, 0, duration_ps, BIT_PS, CLOCK_PS, spread_bits=1.0)
    glitch_task = cocotb.start_soon(drive_glitches(dut.line_glitch, glitches, now_ps()))
    await Timer(duration_ps, unit="ps")
    await glitch_task
    await FallingEdge(dut.clk)
    return len(glitches)


@cocotb.test()
async def test_break_with_glitches(dut):
    """Breaks of 1..4 character times with isolated high glitches of up to 3/16 bit: one
    line_break beat each, nothing else, and line_active high until the line is high."""
    rng = random.Random(3)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    glitch_count = 0
    for characters in (1, 2, 3, 4, 2, 1, 3):
        glitch_count += await low_line_with_glitches(dut, rng, characters * CHARACTER_BITS * BIT_PS)
        assert int(dut.rx_line_active.value) == 1, "line_active low at the end of a glitched break"
        dut.host_txd.value = 1
        await Timer(2 * BIT_PS, unit="ps")
        expect_one_flagged(monitor.take(), True, f"glitched break of {characters} character times")
        value = rng.randrange(256)
        await drive_character(dut.host_txd, value, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        expect_good_beats(monitor.take(), [value])
    assert glitch_count >= 20, f"only {glitch_count} glitches"


@cocotb.test()
async def test_rearm_limits(dut):
    """After a framing error and after a break, with the line held low: high pulses of
    1/16..3/16 bit do not re-arm the receiver (no beat, line_active stays high); a high
    level of 8 ticks does, and a character starting right after it is received."""
    rng = random.Random(816)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    for iteration in range(12):
        line_break = iteration % 2 == 1
        value = 0x00 if line_break else rng.randint(1, 255)
        await FallingEdge(dut.clk)
        await drive_character(dut.host_txd, value, BIT_PS, stop_level=0)
        # Still low: high pulses of up to 3 ticks, at least a bit apart.
        active = LineEdgeRecorder(dut.rx_line_active)
        for width in [1, 2, 3] * 2:
            await Timer(rng.randint(BIT_PS // CLOCK_PS, 2 * BIT_PS // CLOCK_PS) * CLOCK_PS, unit="ps")
            dut.host_txd.value = 1
            await Timer(width * TICK_PS, unit="ps")
            dut.host_txd.value = 0
        await assert_level_for(dut.rx_line_active, 1, 2 * BIT_PS, "line_active fell on a low line after a pulse")
        active.stop()
        assert not active.edges, f"line_active moved while waiting to re-arm: {active.edges}"
        expect_one_flagged(monitor.take(), line_break, f"{'break' if line_break else 'framing error'} then pulses")
        # Half a bit high, then a character at once.
        dut.host_txd.value = 1
        await Timer(OVERSAMPLE // 2 * TICK_PS, unit="ps")
        good_value = rng.randrange(256)
        await drive_character(dut.host_txd, good_value, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        expect_good_beats(monitor.take(), [good_value])


async def pulse_reset(dut, delay_ps, reset_clocks, in_reset):
    await Timer(delay_ps, unit="ps")
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    in_reset.set()
    for _ in range(reset_clocks):
        assert int(dut.rx_valid.value) == 0, "valid high in reset"
        await FallingEdge(dut.clk)
    dut.rst.value = 0


@cocotb.test()
async def test_reset_mid_character_then_quiet(dut):
    """Reset in the low data bits of 0xF0; the rest of the character is high, so
    nothing follows, and the next characters are received."""
    rng = random.Random(240)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    for _ in range(6):
        in_reset = Event()
        reset_task = cocotb.start_soon(pulse_reset(dut, int(1.5 * BIT_PS), int(4 * BIT_PS / CLOCK_PS), in_reset))
        await drive_character(dut.host_txd, 0xF0, BIT_PS)
        await reset_task
        assert in_reset.is_set()
        await Timer(2 * CHARACTER_BITS * BIT_PS, unit="ps")
        assert not monitor.take(), "beat from the character cut by reset"
        assert int(dut.rx_line_active.value) == 0
        values = bytes(rng.randrange(256) for _ in range(10))
        for value in values:
            await drive_character(dut.host_txd, value, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        expect_good_beats(monitor.take(), values)


@cocotb.test()
async def test_reset_mid_character_random(dut):
    """Reset at a random point of a random character, for 1..40 clocks: at most one
    garbled byte or line error follows, and the characters after it are received."""
    rng = random.Random(4242)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    for _ in range(24):
        in_reset = Event()
        delay_ps = rng.randint(BIT_PS // 4, int(9.5 * BIT_PS))
        reset_task = cocotb.start_soon(pulse_reset(dut, delay_ps, rng.randint(1, 40), in_reset))
        await drive_character(dut.host_txd, rng.randrange(256), BIT_PS)
        await reset_task
        await Timer(2 * CHARACTER_BITS * BIT_PS, unit="ps")
        after_reset = monitor.take()
        assert len(after_reset) <= 1, f"more than one beat after a reset in a character: {describe(after_reset)}"
        assert int(dut.rx_line_active.value) == 0, "receiver not re-armed on an idle line"
        values = bytes(rng.randrange(256) for _ in range(6))
        for value in values:
            await drive_character(dut.host_txd, value, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        expect_good_beats(monitor.take(), values)
    cover.hit("UART-4", "reset_in_character")


@cocotb.test()
async def test_reset_on_a_low_line(dut):
    """Reset released while the line is low (a break): no beat until the line has gone
    high and low again; then characters are received."""
    rng = random.Random(17)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    for _ in range(4):
        dut.host_txd.value = 0
        await Timer(rng.randint(1, 3 * CHARACTER_BITS) * BIT_PS // 2, unit="ps")
        await reset(dut, cycles=rng.randint(1, 10))
        monitor.take()  # whatever the line did before the reset
        await Timer(2 * CHARACTER_BITS * BIT_PS, unit="ps")
        assert not monitor.take(), "beat on a line that stayed low since reset"
        dut.host_txd.value = 1
        await Timer(BIT_PS, unit="ps")
        values = bytes(rng.randrange(256) for _ in range(4))
        for value in values:
            await drive_character(dut.host_txd, value, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        expect_good_beats(monitor.take(), values)


async def set_ready(dut, level):
    await FallingEdge(dut.clk)
    dut.rx_ready.value = level


async def assert_offered(dut, value):
    """The waiting beat is value, unflagged and without overrun."""
    await FallingEdge(dut.clk)
    assert int(dut.rx_valid.value) == 1, "the kept character is not offered"
    assert int(dut.rx_data.value) == value, f"kept character {int(dut.rx_data.value):#04x}, sent {value:#04x}"
    assert not int(dut.rx_framing_error.value) and not int(dut.rx_line_break.value)
    assert not int(dut.rx_overrun.value), "the waiting beat changed its overrun flag"


@cocotb.test()
async def test_overrun(dut):
    """Ready held low while further characters or a line error complete: the waiting
    beat stays unchanged, the new ones are lost, and the next delivered beat after it
    carries overrun = 1 (once); a beat taken in time causes no overrun."""
    rng = random.Random(0x0E)
    monitor = await start_receiver(dut)
    await clocks(dut, 30)
    for lost in ([0xC3], [0x11, 0x22], "framing error", "break", [0x33, "break"]):
        kept = rng.randrange(256)
        await set_ready(dut, 0)
        await drive_character(dut.host_txd, kept, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        await assert_offered(dut, kept)
        for item in [lost] if isinstance(lost, str) else lost:
            if item == "framing error":
                await drive_character(dut.host_txd, 0x81, BIT_PS, stop_level=0)
            elif item == "break":
                await drive_low(dut.host_txd, CHARACTER_BITS * BIT_PS)
            else:
                await drive_character(dut.host_txd, item, BIT_PS)
            dut.host_txd.value = 1
            await Timer(BIT_PS, unit="ps")
            await assert_offered(dut, kept)
        await set_ready(dut, 1)
        await clocks(dut, 4)
        beats = monitor.take()
        assert len(beats) == 1 and beats[0].data == kept, f"after losing {lost}: {describe(beats)}"
        assert not beats[0].flagged and not beats[0].overrun, f"the kept beat: {beats[0]}"
        following = [rng.randrange(256) for _ in range(2)]
        for value in following:
            await drive_character(dut.host_txd, value, BIT_PS)
        await Timer(BIT_PS, unit="ps")
        beats = monitor.take()
        assert [beat.data for beat in beats] == following, f"after losing {lost}: {describe(beats)}"
        assert beats[0].overrun and not beats[0].flagged, f"first beat after losing {lost}: {beats[0]}"
        assert not beats[1].overrun, f"second beat after losing {lost}: {beats[1]}"

    # Taken in time (during the next character): no overrun on either beat.
    await set_ready(dut, 0)
    await drive_character(dut.host_txd, 0x96, BIT_PS)
    ready_task = cocotb.start_soon(set_ready_after(dut, 5 * BIT_PS))
    await drive_character(dut.host_txd, 0x69, BIT_PS)
    await ready_task
    await Timer(BIT_PS, unit="ps")
    expect_good_beats(monitor.take(), [0x96, 0x69])
    cover.hit("UART-4", "overrun")


async def set_ready_after(dut, delay_ps):
    await Timer(delay_ps, unit="ps")
    await set_ready(dut, 1)
