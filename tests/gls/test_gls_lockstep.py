"""Gate-level test of lockstep_cmp's synthesized netlist (Icarus, the kit's cell models):
started from X, the error outputs and the read data are known in the clocks after the
resets are released; then the register map's ID, a one-clock difference in one group (the
error, its latency of 1 clock from a shadow difference, and its syndrome) and, after a
comparator reset, a self-test that passes, every output compared with the clock-level
model of tests/model/lockstep_model.py in every clock (CmpEnv of the unit bench)."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from lockstep.cmp_env import CLOCK_PS, CmpEnv
from model import lockstep_model as lm

CHECKED_CLOCKS = 8
RESET_CLOCKS = 4
OUTPUTS = ("lockstep_error", "selftest_error", "reg_rdata")


class GateCmpEnv(CmpEnv):
    """CmpEnv from X: the outputs are flops with a synchronous reset, unknown until the
    first clock edge in reset, so the clocks in reset advance the model unchecked."""

    async def start(self):
        dut = self.dut
        self.drive_port(0, 0, 0, 0)
        dut.master_data.value = 0
        dut.shadow_data.value = 0
        for level in (1, 0):
            for name in self.pins:
                getattr(dut, name).value = level
            await Timer(1, unit="ns")
        Clock(dut.clk, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
        for _ in range(RESET_CLOCKS):
            await FallingEdge(dut.clk)
            self.model.clock(master_data=0, shadow_data=0, write=0, read=0, addr=0, wdata=0,
                             **self.pins)
            self.master_history = self.master_history[-self.delay:] + [0]
            self.clock_index += 1


@cocotb.test()
async def test_gate_level_lockstep(dut):
    env = GateCmpEnv(dut, seed=1)
    await env.start()
    await env.release()
    for clock in range(CHECKED_CLOCKS):
        await FallingEdge(dut.clk)
        await ReadOnly()
        for name in OUTPUTS:
            value = getattr(dut, name).value
            assert value.is_resolvable, f"{name} = {value} in clock {clock} after release"
    await env.until_comparing()
    assert await env.read(lm.REG_ID) == lm.LOCKSTEP_ID

    group, bit = 2, 5
    await env.idle(3)
    # The shadow word is compared in its own clock and latched at the edge ending it.
    outputs = await env.clock(shadow=env.lagged_master() ^ (1 << (env.model.offsets[group] + bit)))
    assert not outputs.lockstep_error, "error in the clock of the difference"
    outputs = await env.clock()
    assert outputs.lockstep_error, "no error one clock after the difference"
    assert await env.read(lm.REG_SYNDROME) == 1 << group

    env.pins["rst_n"] = 0
    await env.idle(1)
    env.pins["rst_n"] = 1
    await env.until_comparing()
    assert await env.read(lm.REG_SYNDROME) == 0
    await env.write(lm.REG_CTRL, lm.CTRL_ST_START)
    for _ in range(2 * env.total + 2):
        await env.clock()
    status = await env.status()
    assert status & lm.STATUS_ST_DONE and not status & lm.STATUS_ST_ERROR, (
        f"self-test status {status:#04x}")
    assert int(dut.lockstep_error.value) == 0 and int(dut.selftest_error.value) == 0
