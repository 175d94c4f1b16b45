"""Isolated glitches on a UART line: a random schedule on the clock grid and a driver
for the harness's XOR overlay (1 = invert the line), so a glitch has the polarity
opposite to the line's level at that moment."""

from cocotb.simtime import get_sim_time
from cocotb.triggers import Timer

SIXTEENTHS_PER_BIT = 16


def isolated_glitches(
    rng,
    start_ps,
    duration_ps,
    bit_ps,
    clock_ps,
    max_sixteenths=3,
    min_sixteenths=1,
    spread_bits=10.0,
):
    """Glitches (start_ps, width_ps) inside [start_ps, start_ps + duration_ps).

    Start and width are whole multiples of clock_ps; the width is a random number of
    clocks between min_sixteenths/16 and max_sixteenths/16 of a bit (rounded inwards,
    so a glitch never exceeds max_sixteenths). Between the end of one glitch and the
    start of the next there is at least one bit time plus a random extra of up to
    spread_bits bit times, so the glitches are isolated and their positions random.
    """
    if min_sixteenths < 1 or max_sixteenths < min_sixteenths:
        raise ValueError("need 1 <= min_sixteenths <= max_sixteenths")
    sixteenth_ps = bit_ps / SIXTEENTHS_PER_BIT
    min_clocks = max(1, -(-int(min_sixteenths * sixteenth_ps) // clock_ps))
    max_clocks = int(max_sixteenths * sixteenth_ps) // clock_ps
    if max_clocks < min_clocks:
        raise ValueError("a bit is too short for glitches of that width at this clock")
    min_gap_clocks = -(-int(bit_ps) // clock_ps)
    spread_clocks = int(spread_bits * bit_ps) // clock_ps

    glitches = []
    end_ps = start_ps + duration_ps
    # First glitch anywhere in the first spread, then isolated ones after it.
    position_clocks = -(-int(start_ps) // clock_ps) + rng.randint(0, spread_clocks)
    while True:
        width_clocks = rng.randint(min_clocks, max_clocks)
        glitch_start_ps = position_clocks * clock_ps
        glitch_width_ps = width_clocks * clock_ps
        if glitch_start_ps + glitch_width_ps > end_ps:
            break
        glitches.append((glitch_start_ps, glitch_width_ps))
        position_clocks += width_clocks + min_gap_clocks + rng.randint(0, spread_clocks)
    return glitches


async def drive_glitches(signal, glitches, origin_ps):
    """Drive signal to 1 for each (start, width) glitch at absolute time origin_ps + start.

    The simulator runs free between glitches (one Timer per edge). A schedule that
    begins in the past is an error, never a silently shortened run.
    """
    signal.value = 0
    for glitch_start_ps, glitch_width_ps in sorted(glitches):
        delay_ps = round(origin_ps + glitch_start_ps - get_sim_time("ps"))
        if delay_ps < 0:
            raise ValueError(f"glitch at {origin_ps + glitch_start_ps} ps is in the past")
        if delay_ps > 0:
            await Timer(delay_ps, unit="ps")
        signal.value = 1
        await Timer(glitch_width_ps, unit="ps")
        signal.value = 0
