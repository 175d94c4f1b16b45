"""Gate-level test of overseer_safe_out's synthesized netlist (Icarus, the kit's cell models)
on the unit bench's environment (SafeOutEnv, the clock-level model of
tests/model/safe_out_model.py), at the defaults (OUTPUTS 8, SAFE_VALUE 0, FAULT_INPUTS 2):
started from X, every output known after the reset; the register map after reset; then
configured, unlocked and commanded, and forced safe by safe_req_n: out_drive at its safe
value before the next edge, SAFE and CAUSE SAFE_REQ latched, the unlock refused while the
request holds and accepted after it. The environment compares out_drive, safe_state and
the read data with the model in every clock; the runner's flop probe stops the run on any
flop still unknown after reset (see gls.py)."""

import cocotb

from model import safe_out_model as sm
from safe_out_env import SafeOutEnv

OUTPUTS = ("out_drive", "safe_state", "reg_rdata")


@cocotb.test()
async def test_gate_level_safe_out(dut):
    env = SafeOutEnv(dut, seed=1)
    await env.start()  # returns in the read-only phase of a clock
    for name in OUTPUTS:
        value = getattr(dut, name).value
        assert value.is_resolvable, f"{name} = {value} after reset"
    assert await env.read(sm.REG_ID) == sm.SafeOutId
    assert await env.read(sm.REG_SAFE_VALUE) == env.safe_value
    assert await env.read(sm.REG_CAUSE) == sm.RESET

    await env.configure(settle=4, width=8, period=64, tp_enable=0)
    await env.unlock()
    command = ~env.safe_value & env.mask
    await env.command(command)
    await env.run(4)
    assert int(dut.out_drive.value) == command, f"out_drive {int(dut.out_drive.value):#04x}"

    env.set_pin("safe_req_n", 0)
    await env.step()
    assert int(dut.out_drive.value) == env.safe_value, "out_drive not safe in the request clock"
    await env.run(4)
    assert int(dut.safe_state.value) == 1, "no safe state after safe_req_n"
    assert await env.read(sm.REG_CAUSE) == sm.SAFE_REQ
    await env.unlock(expect=False)
    env.set_pin("safe_req_n", 1)
    await env.run(4)
    await env.unlock()
    assert await env.read(sm.REG_CAUSE) == 0
    env.stop()
