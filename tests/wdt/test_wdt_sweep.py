"""overseer_wdt sweeps against the model: clock ratios clk : wdt_clk from 1:7 to 7:1
(periods that are not multiples of each other) with a random phase on the bench's
seed, and random configurations with random service times, key errors and core halts."""

import math
import random

import cocotb

from model import wdt_model as wm
from wdt_env import now_ps
from wdt_scenarios import finish, min_prescale, running, timeout_edge, wait_past_trip

# wdt_clk period / clk period
RATIOS = (1 / 7, 1 / 4.3, 1 / 2.2, 1 / 1.3, 1.07, 1.9, 3.1, 4.6, 7)


@cocotb.test()
async def clock_ratios(dut):
    """At each ratio and a random phase: services mid-tick after C and C + O - 1 ticks,
    then one after C - 1 (EARLY); and the timeout at C + O ticks (LATE)."""
    rng = random.Random(cocotb.RANDOM_SEED)
    closed, open_ticks, warn = 4, 3, 2
    for ratio in RATIOS:
        phase = rng.randrange(1 << 20)
        env, config, start = await running(dut, closed, open_ticks, warn, ratio=ratio,
                                           seed=rng.randrange(1 << 16))
        for ticks in (closed, closed + open_ticks - 1):
            start = await env.service_at_ticks(start, ticks, config.prescale)
        early = await env.service_at_ticks(start, closed - 1, config.prescale)
        await wait_past_trip(env, early)
        await finish(env, trips={early: wm.EARLY})
        env, config, start = await running(dut, closed, open_ticks, warn, ratio=ratio,
                                           seed=phase)
        late = timeout_edge(start, config)
        await wait_past_trip(env, late)
        await finish(env, trips={late: wm.LATE})


@cocotb.test()
async def random_configurations(dut):
    """Random configuration, ratio and phase; services at random edges of random ticks,
    core_halted pulses with FREEZE on or off, and an ending: a bad key, an early
    service, or the timeout. Every output edge and register read against the model."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    endings = {"bad_key": 0, "early": 0, "late": 0}
    for scenario in range(20):
        ratio = math.exp(rng.uniform(math.log(1 / 7), math.log(7)))
        closed = rng.choice((0, 1, 2, 5, 8, 12))
        open_ticks = rng.choice((0, 1, 3, 6))
        warn = rng.choice((0, 1, 2, max(open_ticks, 1) + 1))
        env, config, start = await running(dut, closed, open_ticks, warn,
                                           freeze=rng.randrange(2), ratio=ratio,
                                           seed=rng.randrange(1 << 16))
        period = config.prescale + 1
        for _service in range(rng.randrange(1, 5)):
            if rng.randrange(3) == 0:
                await env.set_pin("core_halted", 1)
                await env.wait_until(now_ps() + rng.randrange(1, 3 * period) * env.wdt_period)
                await env.set_pin("core_halted", 0)
            ticks = rng.randrange(closed, closed + config.open_ticks)
            edge = start + ticks * period + rng.randrange(1, period + 1)
            end = env.service_end_for(edge)
            if env.model.trips_before(end + env.model.lag(wm.SNAPSHOT_LAG) + 4 * env.wdt_period):
                break  # timed out first (a halt with FREEZE off, or a late random tick)
            acting = await env.service(end)
            await env.settle()
            env.check_outputs()
            if env.trips():
                break
            start = acting
        # A settle() after a service lasts about two ticks: EARLY needs a longer closed window.
        ending = rng.choice(("bad_key", "early", "late") if closed >= 5 else ("bad_key", "late"))
        if not env.trips():
            if ending == "bad_key":
                await env.write(wm.RegKey, rng.choice((0x00, 0xA5, 0x5B, 0xFF)))
            elif ending == "early":
                await env.service(env.service_end_for(
                    start + rng.randrange(3 * period, closed * period)))
            await wait_past_trip(env, timeout_edge(start, config) + 2 * period)
        await finish(env)
        trips = env.trips()
        assert len(trips) == 1, f"scenario {scenario} {config}: trips {trips}"
        cause = next(iter(trips.values()))
        for name, bit in (("bad_key", wm.BAD_KEY), ("early", wm.EARLY), ("late", wm.LATE)):
            if cause & bit:
                endings[name] += 1
    dut._log.info("random configurations: trips by cause %s", endings)
    assert all(endings.values()), f"a cause never came up: {endings}"
