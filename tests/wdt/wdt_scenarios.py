"""Scenario helpers shared by the overseer_wdt tests: a fresh bench, a running watchdog,
and the end-of-scenario check against the model."""

import math

from model import wdt_model as wm
from wdt_env import CLK_PERIOD, WdtEnv, now_ps, wdt_period_for


def min_prescale(env):
    """A prescaler long enough that a service placed mid-tick stays in its tick whatever
    the clock ratio (the clk edge nearest the wanted time is up to half a clk off), and
    that a tick lasts about half a settle() of the bench, so that a test can check the
    registers between two services."""
    return math.ceil(10 * CLK_PERIOD / env.wdt_period) + 7


async def fresh(dut, ratio=0.6, strap=0, seed=1, phase=None):
    env = WdtEnv(dut, wdt_period_for(ratio), seed=seed)
    await env.start(strap=strap, phase=phase)
    return env


async def running(dut, closed, open_ticks, warn=0, freeze=0, ratio=0.6, seed=1, prescale=None,
                  phase=None):
    """A watchdog enabled by CTRL with this configuration; returns (env, config, edge of
    the window start)."""
    env = await fresh(dut, ratio, seed=seed, phase=phase)
    config = wm.Config(freeze=freeze, prescale=min_prescale(env) if prescale is None else prescale,
                       closed=closed, open=open_ticks, warn=warn)
    await env.configure(config)
    start = await env.enable()
    await env.settle()
    return env, config, start


def timeout_edge(start, config):
    """The specification's formula: LATE at E0 + (C + O) x (P + 1) without freezing."""
    return start + (config.closed + config.open_ticks) * (config.prescale + 1)


async def wait_edge(env, edge):
    await env.wait_until(env.model.edge_time(edge) + 1)


async def finish(env, trips=None):
    """Settle, check STATUS, CAUSE and every output against the model, stop the bench.
    With trips ({edge: causes}), also check that the scenario made exactly those."""
    await env.settle()
    status, cause = await env.check_registers()
    await env.read(wm.RegCountLo)  # held after a trip
    await env.read(wm.RegCountHi)
    found = env.trips()
    env.stop()
    if trips is not None:
        assert found == trips, f"scenario made trips {found}, meant {trips}"
    return status, cause


async def wait_past_trip(env, edge):
    """Past a trip edge and the reset request that follows it."""
    await wait_edge(env, edge + wm.ResetPulseCycles + 2)


def idle_ps(env, edges):
    return now_ps() + edges * env.wdt_period
