"""overseer_wdt directed tests against the model of tests/model/wdt_model.py."""

import cocotb

from model import wdt_model as wm
from wdt_env import WdtEnv, wdt_period_for

@cocotb.test()
async def smoke(dut):
    env = WdtEnv(dut, wdt_period_for(0.6), seed=1)
    await env.start()
    assert await env.read(wm.RegId) == wm.WdtId
    config = wm.Config(prescale=15, closed=10, open=4, warn=2)
    await env.configure(config)
    start = await env.enable()
    await env.settle()
    acting = await env.service_at_ticks(start, 11, config.prescale)
    await env.wait_until(env.model.edge_time(acting + 16 * 16))
    await env.settle()
    print(await env.check_registers(), env.trips())
