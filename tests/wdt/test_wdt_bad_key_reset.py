"""overseer_wdt: a wdt_rst_n pulse after a bad-key trip (Windowed watchdog, Resets): the
watchdog domain that leaves the reset first never takes the bad-key flag from before it.

With the strap at 1 a bad key trips the watchdog (BAD_KEY); then wdt_rst_n alone goes low
for one to five clk periods (at or above the shortest pulse of Companion blocks, Reset
conditioning: one period of each clock the pin reaches, clk here, the crossings' clk
copies being on it), at four phases of the clk clock, with wdt_clk 1.5 to 7 times faster
than clk, so that in some rounds the watchdog domain leaves its reset before the clk
domain takes the crossings' reset. By the chapter: the reset clears the trip and the
bad-key flag, so wdt_trip stays 0 after it; the clk copies of TRIPPED and CAUSE stay
latched until rst_n; after an rst_n the watchdog (restarted enabled by the strap) shows
TRIPPED 0 and CAUSE 0 at the pins and the register port; and a bad key written then trips
it again, at the 3rd wdt_clk edge after the clk edge ending the KEY write, with CAUSE
BAD_KEY. Every read and output is also checked against the bench's model. Clocks keep the
bench's convention (clk edges on even, wdt_clk edges on odd picoseconds); the reset pin
changes on an even picosecond that is no clk rising edge."""

import random

import cocotb

from model import wdt_model as wm
from wdt_env import CLK_PERIOD, RESET_CLOCKS, now_ps
from wdt_outcomes import Rounds, pin_time, pulse
from wdt_scenarios import fresh

RATIOS = (1 / 7.0, 1 / 5.1, 1 / 3.3, 1 / 2.2, 1 / 1.5)  # wdt_clk period / clk period
WIDTHS = (1.0, 1.2, 1.5, 2.0, 3.0, 5.0)  # wdt_rst_n low, in clk periods
PHASES = 4  # fall offsets: one at random in each quarter of a clk clock
BAD_KEY_BYTE = 0x11  # neither key byte: a bad key with ARMED = 0
BAD_KEY_EDGES = 3  # the bad key trips at the 3rd wdt_clk edge after the write's clk edge
OBSERVE_WDT_CLOCKS = 40  # after the release, beyond the bad-key synchronizer's 3 edges


def bit(value, position):
    return value >> position & 1


def rises_after(env, name, time):
    return [when for when, value in env.changes[name] if value and when > time]


async def bad_key_trip(env, label):
    """A bad KEY byte; wdt_trip rises at exactly the 3rd wdt_clk edge after the clk edge
    ending the write, and after settle() STATUS.TRIPPED = 1, CAUSE = BAD_KEY, trip = 1."""
    dut = env.dut
    await env.write(wm.RegKey, BAD_KEY_BYTE)
    written = now_ps() - 2  # the clk edge that ends the write clock
    edge = env.model.first_edge_after(written) + BAD_KEY_EDGES - 1
    due = env.model.edge_time(edge)
    await env.settle()
    rises = rises_after(env, "wdt_trip", written)
    assert rises == [due], (
        f"{label}: bad key written at {written} ps: wdt_trip rose at {rises} ps, the "
        f"specification says once, at {due} ps ({BAD_KEY_EDGES}rd wdt_clk edge)")
    status = await env.read(wm.RegStatus)
    cause = await env.read(wm.RegCause)
    assert bit(status, wm.StatusTrippedBit) and cause == wm.BAD_KEY, (
        f"{label}: after a bad key STATUS {status:#04x}, CAUSE {cause:#04x}; TRIPPED and "
        f"CAUSE {wm.BAD_KEY:#04x} (BAD_KEY) expected")
    assert int(dut.trip.value) == 1 and int(dut.wdt_trip.value) == 1, (
        f"{label}: after a bad key trip {int(dut.trip.value)}, "
        f"wdt_trip {int(dut.wdt_trip.value)}")


@cocotb.test()
async def short_wdt_rst_n_after_bad_key(dut):
    """Per round: strap 1, a bad key trips BAD_KEY; wdt_rst_n alone low for WIDTHS clk
    periods at a phase of the clk clock; wdt_trip is 0 three wdt_clk periods after the
    release and never rises again (nor wdt_reset_req), the clk copies stay latched; after
    an rst_n STATUS shows ENABLED 1, TRIPPED 0, CAUSE reads 0, trip is 0; a new bad key
    trips BAD_KEY again."""
    rng = random.Random(cocotb.RANDOM_SEED)
    rounds = Rounds("short_wdt_rst_n_after_bad_key")

    async def one_round(ratio, width, phase, seed):
        env = rounds.env = await fresh(dut, ratio, strap=1, seed=seed)
        period = env.wdt_period
        label = f"ratio 1/{1 / ratio:.1f}, wdt_rst_n low {width} clk periods, phase {phase}"
        await env.settle()  # the strap's enable shown by every snapshot the model allows
        status = await env.read(wm.RegStatus)
        assert bit(status, wm.StatusEnabledBit), f"{label}: strap, not enabled: {status:#x}"
        await bad_key_trip(env, f"{label}, before the reset")

        base = env.clk_rise_near(now_ps()) + 2 * CLK_PERIOD
        offset = (phase + env.rng.random()) * CLK_PERIOD / PHASES
        fall = pin_time(env, base + min(max(int(offset), 2), CLK_PERIOD - 4))
        rise = pin_time(env, fall + int(width * CLK_PERIOD))
        label += f" ({fall - base} ps after a clk edge, {rise - fall} ps)"
        await pulse(env, ("wdt_rst_n",), fall, rise)
        env.model.advance(fall)
        env.model.wdt_reset(fall, rise)

        await env.wait_until(rise + 3 * period + 1)
        assert int(dut.wdt_trip.value) == 0, (
            f"{label}: wdt_trip still 1 three wdt_clk periods after the release")
        await env.wait_until(rise + OBSERVE_WDT_CLOCKS * period + 4 * CLK_PERIOD)
        for name in ("wdt_trip", "wdt_reset_req"):
            late = rises_after(env, name, fall)
            assert not late, (
                f"{label}: {name} rose at {late[0]} ps, "
                f"{(late[0] - rise) / period:.1f} wdt_clk periods after wdt_rst_n rose; the "
                f"reset cleared the trip and the bad-key flag")
        cause = await env.read(wm.RegCause)
        assert cause == wm.BAD_KEY and int(dut.trip.value) == 1, (
            f"{label}: after wdt_rst_n alone CAUSE {cause:#04x}, trip "
            f"{int(dut.trip.value)}; the clk copies stay latched until rst_n")
        env.check_outputs()

        await env.reset_domain("clk", clocks=RESET_CLOCKS)
        await env.settle()
        status = await env.read(wm.RegStatus)
        cause = await env.read(wm.RegCause)
        enabled, tripped = bit(status, wm.StatusEnabledBit), bit(status, wm.StatusTrippedBit)
        assert (enabled, tripped) == (1, 0), (
            f"{label}: after wdt_rst_n and rst_n STATUS {status:#04x}; ENABLED 1 (strap), "
            f"TRIPPED 0 expected")
        assert cause == 0, (
            f"{label}: after wdt_rst_n and rst_n CAUSE {cause:#04x}, 0 expected (no BAD_KEY)")
        assert int(dut.trip.value) == 0 and int(dut.wdt_trip.value) == 0, (
            f"{label}: after wdt_rst_n and rst_n trip {int(dut.trip.value)}, "
            f"wdt_trip {int(dut.wdt_trip.value)}")
        env.check_outputs()

        await env.settle()  # every snapshot the model allows shows the watchdog enabled
        await bad_key_trip(env, f"{label}, after the reset")
        env.check_outputs()

    for ratio in RATIOS:
        for width in WIDTHS:
            for phase in range(PHASES):
                await rounds.run(one_round(ratio, width, phase, rng.randrange(1 << 16)))
    rounds.verdict(dut._log)
