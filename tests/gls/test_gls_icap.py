"""Gate-level test of overseer_icap's synthesized netlist (Icarus, the kit's cell models) on
the unit bench's environment (IcapEnv, the clock-level model of tests/model/icap_model.py),
at the defaults: started from X, every output known after reset; ID and CHANNELS; then one
capture: channel 0 debounced and enabled for both edges, its pin raised, irq[0] raised,
and the chapter's interrupt routine (acknowledge, level, 16-bit timestamp, overrun) read
back; every read and every change of irq and event_irq compared with the model. The flops'
unit delay puts an output change just after the clock edge that makes it, so the monitor
here takes a change up to GATE_DELAY_PS after an edge as that edge's. The runner's flop
probe stops the run on any flop still unknown after reset (see gls.py)."""

import cocotb
from cocotb.triggers import ValueChange

from icap_env import CLK_PERIOD, IcapEnv, now_ps
from model import icap_model as im

GATE_DELAY_PS = 5000
OUTPUTS = ("irq", "event_irq", "reg_rdata")


class GateIcapEnv(IcapEnv):
    async def _output_monitor(self, signal, name, changes):
        while True:
            await ValueChange(signal)
            clock, late = divmod(now_ps() - self.first_rise, CLK_PERIOD)
            assert late <= GATE_DELAY_PS, f"{name} changed {late} ps after a clock edge"
            if signal.value.is_resolvable:
                changes.append((clock, int(signal.value)))


@cocotb.test()
async def test_gate_level_icap(dut):
    env = GateIcapEnv(dut, seed=1)
    await env.start()  # returns at a falling edge, the outputs settled
    for name in OUTPUTS:
        value = getattr(dut, name).value
        assert value.is_resolvable, f"{name} = {value} after reset"
    assert await env.read(im.REG_ID) == im.ICAP_ID
    assert await env.read(im.REG_CHANNELS) == env.channels
    await env.write(im.REG_MASK, env.all_channels)
    await env.configure(0, im.EDGE_BOTH, 1, debounce=1)
    await env.idle(4)
    changed = env.clock_index
    env.set_pin(0, 1)
    await env.idle(12)
    rises = [clock for clock, value in env.observed_irq if clock > changed and value & 1]
    assert rises, "no irq[0] after the pin change"
    _time, level, overrun = await env.acknowledge_and_read(0)
    assert level == 1 and not overrun
    await env.check_irq()
    env.stop()
