"""Gate-level test of overseer_dualch's synthesized netlist (Icarus, the kit's cell models)
on the unit bench's environment (DualchEnv, the clock-level model of
tests/model/dualch_model.py), at the default PAIRS = 2: started from X, every output known
after reset; every address read once; then pair 0 in equivalent mode with automatic start,
configured through the register port: OK before the enable is no release, a demand then
OK releases it, channel A open beyond the discrepancy time faults it with pair_fault and
DISCREPANCY, a CLEAR without a demand is refused, a demand on both channels then CLEAR
returns it to READY, and OK releases it again. Every read and every change of
pair_release, pair_fault and pair_irq is compared with the model. The flops' unit delay
puts an output change just after the clock edge that makes it, so the monitor here takes
a change up to GATE_DELAY_PS after an edge as that edge's. The runner's flop probe stops
the run on any flop still unknown after reset (see gls.py)."""

import cocotb
from cocotb.triggers import ValueChange

from dualch_env import CLK_PERIOD, PIN_TO_LEVEL_D0, DualchEnv
from lib.regport_env import now_ps
from model import dualch_model as dm

GATE_DELAY_PS = 5000
OUTPUTS = ("pair_release", "pair_fault", "pair_irq", "reg_rdata")
PAIR = 0
MODE = 0  # equivalent
PRESCALE = 1
DEBOUNCE = 1
DISC_TIME = 3
LIMIT = 200  # clocks for any one step; the settings above need far fewer


class GateDualchEnv(DualchEnv):
    async def _output_monitor(self, signal, name, changes):
        while True:
            await ValueChange(signal)
            clock, late = divmod(now_ps() - self.first_rise, CLK_PERIOD)
            assert late <= GATE_DELAY_PS, f"{name} changed {late} ps after a clock edge"
            if signal.value.is_resolvable:
                changes.append((clock, int(signal.value)))


async def wait_state(env, state):
    await env.idle_until(lambda model: model.pair[PAIR].state == state, LIMIT,
                         f"pair {PAIR} in {dm.STATE_NAMES[state]}")


@cocotb.test()
async def test_gate_level_dualch(dut):
    env = GateDualchEnv(dut, seed=1)
    model = env.model
    bit = 1 << PAIR
    await env.start()  # returns at a falling edge, the outputs settled
    for name in OUTPUTS:
        value = getattr(dut, name).value
        assert value.is_resolvable, f"{name} = {value} after reset"
    for addr in range(1 << dm.ADDR_WIDTH):
        await env.read(addr)
    assert await env.read(dm.REG_ID) == dm.DUALCH_ID
    assert await env.read(dm.REG_PAIRS) == env.pairs
    assert await env.state(PAIR) == dm.WAIT_DEMAND

    # Configured with the channels already OK: no release without a demand first.
    await env.write(dm.REG_MASK, bit)
    await env.set_prescale(PRESCALE)
    env.set_contacts(PAIR, 1, MODE)
    await env.configure(PAIR, mode=MODE, debounce=DEBOUNCE, disc=DISC_TIME)
    await env.idle(PIN_TO_LEVEL_D0 + 4 * (PRESCALE + 1))
    assert await env.read(dm.status_addr(PAIR)) & 0x0B == dm.WAIT_DEMAND | dm.OK_BIT
    assert await env.read(dm.REG_RELEASE) == 0

    # A demand, then OK: released.
    env.set_contacts(PAIR, 0, MODE)
    await wait_state(env, dm.READY)
    env.set_contacts(PAIR, 1, MODE)
    ok_set = env.clock_index
    await wait_state(env, dm.RELEASED)
    assert await env.read(dm.REG_RELEASE) == bit
    assert await env.state(PAIR) == dm.RELEASED
    await env.check_outputs()
    assert env.rises("pair_release", PAIR, ok_set), "no pair_release after demand and OK"

    # Channel A open, B closed, beyond the discrepancy time: a fault with DISCREPANCY.
    await env.write(dm.REG_PENDING, bit)
    env.set_pair(PAIR, a=0)
    await env.idle_until(lambda m: m.pair[PAIR].terms()[2] == 1, LIMIT, "discrepant")
    run_start = env.clock_index  # the first discrepant clock
    await wait_state(env, dm.FAULT)
    await env.idle(1)
    faults = env.rises("pair_fault", PAIR, run_start)
    assert len(faults) == 1, f"pair_fault rises {faults}"
    fault_clocks = faults[0] - run_start
    period = PRESCALE + 1
    assert DISC_TIME * period + 1 <= fault_clocks <= (DISC_TIME + 1) * period, fault_clocks
    assert env.output_at("pair_release", faults[0]) & bit == 0, "released in FAULT"
    assert await env.read(dm.REG_FAULT) == bit
    assert await env.read(dm.REG_RELEASE) == 0
    assert await env.read(dm.status_addr(PAIR, dm.STS_CAUSE)) == dm.DISCREPANCY
    assert await env.read(dm.REG_PENDING) & bit
    assert env.output_at("pair_irq", env.clock_index - 1) & bit, "no pair_irq on the fault"
    dut._log.info(
        f"FIGURE dualch gate level: discrepancy fault {fault_clocks} clocks after the first "
        f"discrepant clock at T = {DISC_TIME}, P = {PRESCALE} (specification: "
        f"{DISC_TIME * period + 1} to {(DISC_TIME + 1) * period})")

    # The clear sequence: refused without a demand, accepted after one.
    await env.write(dm.REG_PENDING, bit)
    await env.write(dm.REG_CLEAR, bit)
    await env.idle(2)
    assert await env.state(PAIR) == dm.FAULT, "cleared without a demand"
    env.set_contacts(PAIR, 0, MODE)
    await env.idle_until(lambda m: m.pair[PAIR].demand_seen, LIMIT, "DEMAND_SEEN")
    assert await env.read(dm.status_addr(PAIR)) & 0x07 == dm.FAULT | dm.DEMAND_SEEN_BIT
    await env.write(dm.REG_CLEAR, bit)
    assert await env.state(PAIR) == dm.READY, "the clear did not leave FAULT"
    assert await env.read(dm.status_addr(PAIR, dm.STS_CAUSE)) == 0
    assert await env.read(dm.REG_FAULT) == 0
    assert await env.read(dm.REG_PENDING) & bit, "no PENDING from the clear"
    env.set_contacts(PAIR, 1, MODE)
    ok_set = env.clock_index
    await wait_state(env, dm.RELEASED)
    assert await env.read(dm.REG_RELEASE) == bit
    await env.check_outputs()
    assert env.rises("pair_release", PAIR, ok_set), "no pair_release after the clear"
    assert len(model.events_since(0, "clear")) == 1
    await env.finish()
