"""Gate-level test of overseer_wdt's synthesized netlist (Icarus, the kit's cell models) on
the unit bench's environment (WdtEnv, its timed model of tests/model/wdt_model.py): both
clocks (wdt_clk about 1.3 clk periods), started from X; every output known once both
resets are released; the reset values of ID and PRESCALE and a configuration written and
read back; then a watchdog enabled by CTRL, tripped by a wrong key byte: CAUSE BAD_KEY,
the trip flag in both domains. Every read is checked against the model. Output edges are
not compared at the picosecond (the flops' unit delay moves them off the clock edge); the
runner's flop probe stops the run on any flop still unknown after reset (see gls.py)."""

import cocotb

from model import wdt_model as wm
from wdt_scenarios import fresh, min_prescale, timeout_edge, wait_past_trip

OUTPUTS = ("trip", "wdt_trip", "wdt_reset_req", "wdt_warn", "reg_rdata")
RATIO = 1.3


@cocotb.test()
async def test_gate_level_wdt(dut):
    env = await fresh(dut, RATIO, seed=1)
    for name in OUTPUTS:
        value = getattr(dut, name).value
        assert value.is_resolvable, f"{name} = {value} after both resets"
    assert await env.read(wm.RegId) == wm.WdtId
    assert await env.read(wm.RegPrescale) == 0xFF
    config = wm.Config(prescale=min_prescale(env), closed=3, open=6)
    await env.configure(config)
    for address, value in ((wm.RegPrescale, config.prescale), (wm.RegClosedLo, 3),
                           (wm.RegOpenLo, 6), (wm.RegOpenHi, 0)):
        assert await env.read(address) == value, f"register {address:#x}"
    start = await env.enable()
    await env.settle()
    assert await env.read(wm.RegStatus) & 1 << wm.StatusEnabledBit, "not enabled"
    assert int(dut.wdt_trip.value) == 0 and int(dut.trip.value) == 0

    await env.write(wm.RegKey, 0x33)
    await wait_past_trip(env, timeout_edge(start, config))
    await env.settle()
    cause = await env.read(wm.RegCause)
    status = await env.read(wm.RegStatus)
    assert cause == wm.BAD_KEY, f"CAUSE {cause:#x}"
    assert status & 1 << wm.StatusTrippedBit, f"STATUS {status:#x}"
    assert int(dut.wdt_trip.value) == 1 and int(dut.trip.value) == 1
    assert len(env.trips()) == 1, f"trips {env.trips()}"
    env.stop()
