"""Gate-level test of overseer_seq_lockstep's synthesized netlist (Icarus, the kit's cell
models) in the pair's harness: started from X, every control output of the pair, the
comparator's included, is known right after reset; then the sequencer's gate-level session
(INFO, PROG_WRITE, RUN with its MMIO writes on the pins, HALT, STATUS, each response checked
by the frame model) on the master's pins, with the comparator comparing throughout and no
mismatch (lockstep_model's STATUS bits). Beside it, the runner's flop probe stops the run
on any flop still unknown after reset (see gls.py)."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from lockstep.pair_env import PairEnv
from model import frame_model as fm
from model.assembler import assemble
from test_gls import CHECKED_CLOCKS, KNOWN_AFTER_RESET, PROGRAM
from top.top_env import EventCounter

PAIR_OUTPUTS = KNOWN_AFTER_RESET + ("lockstep_error", "selftest_error", "reg_rdata")


class PairGateEnv(PairEnv):
    """PairEnv on pins only, with the control outputs checked for X and Z after each reset."""

    async def pin_reset(self, clocks=10, sync_memories=True):
        checker = cocotb.start_soon(self.check_known_after_release())
        await super().pin_reset(clocks, sync_memories)
        await checker

    async def check_known_after_release(self):
        await RisingEdge(self.dut.rst_n)
        for clock in range(CHECKED_CLOCKS):
            await FallingEdge(self.dut.clk)
            for name in PAIR_OUTPUTS:
                value = getattr(self.dut, name).value
                assert value.is_resolvable, f"{name} = {value} in clock {clock} after reset"
        self.dut._log.info("every control output known in the %d clocks after reset",
                           CHECKED_CLOCKS)

    def sync_model_memories(self):
        # The harness's program memory starts X: the model keeps it unknown until PROG_WRITE.
        pass


@cocotb.test()
async def test_gate_level_pair(dut):
    env = PairGateEnv(dut, seed=1)
    await env.start(boot_halt=1)
    env.check_status_pins()
    await env.expect_comparing("after reset")

    await env.command(fm.CmdInfo, expect=fm.StatusAck)
    words = assemble(PROGRAM.read_text())
    await env.command(fm.CmdProgWrite, fm.prog_write_payload(0, words), expect=fm.StatusAck)

    writes = EventCounter(dut.mmio_write_event, fm.MmioCount)
    writes.start()
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    writes.stop()
    assert env.mmio_pins() == env.model.mmio, (
        f"MMIO pins {env.mmio_pins()}, model {env.model.mmio}")
    written = [index for index, count in enumerate(writes.counts) if count]
    assert written == [0, fm.MmioCount - 1] and set(writes.widths) == {1}, (
        f"write events {writes.counts}, widths {writes.widths}")
    await env.command(fm.CmdStatus, expect=fm.StatusAck)
    env.check_status_pins()
    await env.expect_comparing("after the session")
