"""overseer_wdt: resets that cut a crossing's transfer short (Windowed watchdog, Resets;
Companion blocks, cdc_handshake): a transfer in flight at a reset of either domain is
delivered once, whole, or not at all, and a request or snapshot from before a reset is
never delivered after it.

* start_cut_by_rst_n: rst_n alone, held long, at offsets across the start event's
  crossing; the start is dropped or delivered with the configuration it carries.
* trip_then_both_resets: a bad-key trip, then both reset pins low together for one or two
  clk clocks (less than a wdt_clk period); nothing from before the reset trips the block
  after the first edge of each clock after the fall, up to which each domain runs on.
* service_cut_by_short_rst_n: a service, then a rst_n pulse shorter than a clk period with
  a fast wdt_clk; the service restarts the window at most once.

Where the specification lets a transfer be dropped or delivered, the bench runs one model
of each outcome (the bench's model delivers it; a copy has it removed) and accepts exactly
the outcomes that one of them predicts, at the pins and in the registers. Clocks keep the
bench's convention (clk edges on even, wdt_clk edges on odd picoseconds); reset pins
change on an even picosecond that is no clk rising edge, so that no pin edge ever shares a
time with a clock's rising edge."""

import math
import random

import cocotb

from model import wdt_model as wm
from wdt_env import CLK_PERIOD, now_ps
from wdt_outcomes import Rounds, cut_by_rst_n, pin_time, pulse, raw_read
from wdt_scenarios import fresh, min_prescale, wait_edge

# Case a: wdt_clk 2.5 to 4.5 times slower than clk; PRESCALE 3, CLOSED 2, OPEN 30.
START_RATIOS = (2.6, 2.9, 3.3, 3.6, 3.9, 4.4)
START_CONFIG = wm.Config(prescale=3, closed=2, open=30)
# Case b: wdt_clk 5 to 7 times slower than clk; PRESCALE 3, OPEN 200; reset delays after
# the bad key 0..200 clocks in steps of 5 (a random clock inside each step), 1 or 2 clocks
# low.
TRIP_RATIOS = (5.2, 5.7, 6.1, 6.6, 6.9)
TRIP_DELAY_STEP = 5
TRIP_DELAY_MAX = 200
TRIP_OBSERVE_WDT_CLOCKS = 40
TRIP_WIDTHS = (1, 2, 0)  # clocks low; 0: a random time shorter than a clk period
# Case c: wdt_clk about 7 times faster than clk; C 2, O 4; rst_n pulses starting at half
# wdt_clk period steps over 8 wdt_clk periods after the second key byte, one shorter than a
# wdt_clk period and one between a wdt_clk and a clk period.
SERVICE_RATIOS = (1 / 6.6, 1 / 7.0, 1 / 7.4)
SERVICE_CLOSED, SERVICE_OPEN = 2, 4
SERVICE_OFFSET_STEPS = 16


def changes_after(env, name, time):
    return [(when, value) for when, value in env.changes[name] if when > time]


def rises(env, name):
    return [edge for edge, value in env.observed_edges(name) if value]


# -- case a ------------------------------------------------------------------------------------
@cocotb.test()
async def start_cut_by_rst_n(dut):
    """rst_n alone, held for 3 wdt_clk periods + 4 clocks, d clocks after the CTRL write
    that sends the start (d from 0 to past the edge that acts on it), wdt_rst_n high. The
    start is delivered with P 3, C 2, O 30 (timeout (2 + 30) x 4 wdt_clk clocks after the
    edge that acts on it) or, if the reset came before that edge, either that or dropped
    (the watchdog stays disabled). No trip earlier, so never LATE from zero settings."""
    rng = random.Random(cocotb.RANDOM_SEED)
    rounds = Rounds("start_cut_by_rst_n")
    kinds = {"in flight": 0, "after delivery": 0}
    outcomes_seen = {}

    async def one_round(ratio, d, seed):
        env = rounds.env = await fresh(dut, ratio, seed=seed)
        for address, value in ((wm.RegPrescale, START_CONFIG.prescale),
                               (wm.RegClosedLo, START_CONFIG.closed), (wm.RegClosedHi, 0),
                               (wm.RegOpenLo, START_CONFIG.open), (wm.RegOpenHi, 0)):
            await env.write(address, value)
        acting = await env.enable()
        load = now_ps() - 2
        fall = pin_time(env, load + CLK_PERIOD // 2 + d * CLK_PERIOD)
        rise = pin_time(env, fall + (env.wdt_clocks_in_clk(3) + 4) * CLK_PERIOD)
        label = f"ratio {ratio}, d {d}"
        in_flight, outcomes = await cut_by_rst_n(env, "start", acting, fall, rise, label)
        kinds["in flight" if in_flight else "after delivery"] += 1
        earliest = acting + (START_CONFIG.closed + START_CONFIG.open_ticks) * (
            START_CONFIG.prescale + 1)
        await wait_edge(env, earliest + wm.ResetPulseCycles + 4)
        early = [edge for edge in rises(env, "wdt_trip") if edge < earliest]
        if early:
            await env.settle()
            cause = (await raw_read(env, wm.RegCause))[0]
            raise AssertionError(
                f"{label}: wdt_trip rose at wdt_clk edge {early[0]}, {early[0] - acting} "
                f"edges after the start's edge, CAUSE {cause:#04x}; the start's settings "
                f"allow no trip before {earliest - acting}")
        status, cause, left = await outcomes.finish()
        outcomes_seen[" or ".join(left)] = outcomes_seen.get(" or ".join(left), 0) + 1
        dut._log.info(f"{label}: {'in flight' if in_flight else 'delivered'} at the reset; "
                      f"STATUS {status:#04x} CAUSE {cause:#04x}; matches {left}")

    for ratio in START_RATIOS:
        for d in range(math.ceil(wm.EVENT_EDGES * ratio) + 3):
            await rounds.run(one_round(ratio, d, rng.randrange(1 << 16)))
    dut._log.info(f"start_cut_by_rst_n: {kinds}, outcomes {outcomes_seen}")
    rounds.verdict(dut._log)
    assert kinds["in flight"] and kinds["after delivery"], kinds


# -- case b ------------------------------------------------------------------------------------
@cocotb.test()
async def trip_then_both_resets(dut):
    """PRESCALE 3, OPEN 200, CTRL.ENABLE; once STATUS.ENABLED = 1 a bad key (0x11) trips it;
    0 to 200 clocks later rst_n and wdt_rst_n go low together for 1 or 2 clocks. No
    register access until the end: both domains have been reset, so wdt_trip and trip do
    not rise after the first edge of their clock after the fall (up to which each domain
    runs on), and STATUS and CAUSE read 0."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    rounds = Rounds("trip_then_both_resets")
    kinds = {"tripped at the reset": 0, "trip copy at the reset": 0, "not yet tripped": 0}

    async def one_round(ratio, delay, width, seed):
        label = (f"ratio {ratio}, delay {delay}, "
                 + (f"{width} clocks low" if width else "less than a clock low"))
        env = rounds.env = await fresh(dut, ratio, seed=seed)
        await env.write(wm.RegPrescale, 3)
        await env.write(wm.RegOpenLo, 200)
        await env.write(wm.RegOpenHi, 0)
        await env.enable()
        await env.settle()
        status = await env.read(wm.RegStatus)
        assert status >> wm.StatusEnabledBit & 1, f"{label}: not enabled: {status:#x}"
        await env.write(wm.RegKey, 0x11)
        load = now_ps() - 2
        fall = pin_time(env, load + CLK_PERIOD // 2 + delay * CLK_PERIOD)
        low = width * CLK_PERIOD if width else env.rng.randrange(1000, CLK_PERIOD - 1000)
        rise = pin_time(env, fall + low)
        await env.wait_until(fall - 2)
        wdt_trip_before, trip_before = int(dut.wdt_trip.value), int(dut.trip.value)
        kinds["tripped at the reset" if wdt_trip_before else "not yet tripped"] += 1
        kinds["trip copy at the reset"] += trip_before
        await pulse(env, ("rst_n", "wdt_rst_n"), fall, rise)
        env.model.advance(fall)
        env.model.wdt_reset(fall, rise)
        env.model.clk_reset(fall, rise)
        await env.wait_until(rise + TRIP_OBSERVE_WDT_CLOCKS * env.wdt_period)
        # Each domain runs on up to the first edge of its clock after the fall and takes
        # the reset at the next (Resets): a trip may still rise at that first edge.
        last_run = {"wdt_trip": env.model.edge_time(env.model.first_edge_after(fall)),
                    "trip": env.clk_first + -(-(fall - env.clk_first) // CLK_PERIOD) * CLK_PERIOD}
        for name in ("wdt_trip", "trip"):
            late = [when for when, value in changes_after(env, name, last_run[name]) if value]
            assert not late, (
                f"{label}: {name} rose at {late[0]} ps, "
                f"{(late[0] - rise) / env.wdt_period:.1f} wdt_clk periods after the reset "
                f"pins rose (both domains were reset)")
            assert int(getattr(dut, name).value) == 0, f"{label}: {name} is 1"
        status = await env.read(wm.RegStatus)
        cause = await env.read(wm.RegCause)
        assert status == 0 and cause == 0, (
            f"{label}: after the reset STATUS {status:#04x}, CAUSE {cause:#04x}")
        env.check_outputs()

    for ratio in TRIP_RATIOS:
        for base in range(0, TRIP_DELAY_MAX + 1, TRIP_DELAY_STEP):
            delay = min(TRIP_DELAY_MAX, base + rng.randrange(TRIP_DELAY_STEP))
            for width in TRIP_WIDTHS:
                await rounds.run(one_round(ratio, delay, width, rng.randrange(1 << 16)))
    dut._log.info(f"trip_then_both_resets: {kinds}")
    rounds.verdict(dut._log)
    assert kinds["trip copy at the reset"] and kinds["not yet tripped"], kinds


# -- case c ------------------------------------------------------------------------------------
@cocotb.test()
async def service_cut_by_short_rst_n(dut):
    """C 2, O 4, wdt_clk about 7 times faster than clk. A service in the middle of the
    first open-window tick, then rst_n alone low for less than one clk period, starting
    0 to 8 wdt_clk periods after the second key byte. The service is delivered at most
    once: the window restarts at the edge that acts on it (or, for a reset before that
    edge, not at all), so the only trip is LATE at (C + O) x (P + 1) edges after that
    restart (or after the enable); a second delivery would trip EARLY in the new closed
    window, a late one would move the timeout."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    rounds = Rounds("service_cut_by_short_rst_n")
    kinds = {"in flight": 0, "after delivery": 0}
    outcomes_seen = {}

    async def one_round(ratio, step, short, seed):
        env = rounds.env = await fresh(dut, ratio, seed=seed)
        config = wm.Config(prescale=min_prescale(env), closed=SERVICE_CLOSED,
                           open=SERVICE_OPEN)
        await env.configure(config)
        start = await env.enable()
        await env.settle()
        period = env.wdt_period
        offset = step * period // 2 + env.rng.randrange(period // 2)
        width = (env.rng.randrange(50, period) if short
                 else env.rng.randrange(period, CLK_PERIOD - 100))
        acting = await env.service_at_ticks(start, SERVICE_CLOSED, config.prescale)
        load = now_ps() - 2
        fall = pin_time(env, load + offset)
        rise = pin_time(env, fall + width)
        assert rise - fall < CLK_PERIOD
        label = f"ratio 1/{1 / ratio:.1f}, rst_n low {fall - load}..{rise - load} ps"
        in_flight, outcomes = await cut_by_rst_n(env, "service", acting, fall, rise, label)
        kinds["in flight" if in_flight else "after delivery"] += 1
        window = (SERVICE_CLOSED + SERVICE_OPEN) * (config.prescale + 1)
        allowed = {acting + window} | ({start + window} if in_flight else set())
        await wait_edge(env, max(allowed) + wm.ResetPulseCycles + 4)
        trips = rises(env, "wdt_trip")
        if not (len(trips) == 1 and trips[0] in allowed):
            await env.settle()
            cause = (await raw_read(env, wm.RegCause))[0]
            raise AssertionError(
                f"{label}: wdt_trip rose at wdt_clk edges {trips} (service acted on at "
                f"{acting}), CAUSE {cause:#04x}; a single delivery allows one trip, LATE at "
                f"{sorted(allowed)}")
        _status, cause, left = await outcomes.finish()
        assert cause == wm.LATE, f"{label}: CAUSE {cause:#04x}, a timeout expected"
        outcomes_seen[" or ".join(left)] = outcomes_seen.get(" or ".join(left), 0) + 1

    for ratio in SERVICE_RATIOS:
        for step in range(SERVICE_OFFSET_STEPS):
            for short in (True, False):
                await rounds.run(one_round(ratio, step, short, rng.randrange(1 << 16)))
    dut._log.info(f"service_cut_by_short_rst_n: {kinds}, outcomes {outcomes_seen}")
    rounds.verdict(dut._log)
    assert kinds["in flight"] and kinds["after delivery"], kinds
