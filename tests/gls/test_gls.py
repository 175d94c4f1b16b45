"""Gate-level test of the synthesized netlist (Icarus, the kit's cell models): started from
X, every control output is known right after reset; then INFO, PROG_WRITE of a short program,
RUN, its MMIO writes seen on the pins, HALT and STATUS, each response checked by the frame
model. The test uses only pins; beside it, the runner's flop probe stops the run on any flop
still unknown after reset (see gls.py)."""

from pathlib import Path

import cocotb
from model import frame_model as fm
from model.assembler import assemble
from cocotb.triggers import FallingEdge, RisingEdge
from top_env import EventCounter, TopEnv

PROGRAM = Path(__file__).resolve().parents[1] / "cases" / "gls_mmio.asm"
KNOWN_AFTER_RESET = ("core_running", "core_halted", "core_faulted", "fault_code", "uart_txd",
                     "rom_re", "rom_we", "field_wr_lost", "mmio_write_event",
                     "mmio_read_event", "mmio_value")
CHECKED_CLOCKS = 8  # after the reset pin rises: the synchronizer's release and beyond


class GateEnv(TopEnv):
    """TopEnv on pins only, with the control outputs checked for X and Z after each reset."""

    async def pin_reset(self, clocks=10, sync_memories=True):
        checker = cocotb.start_soon(self.check_known_after_release())
        await super().pin_reset(clocks, sync_memories)
        await checker

    async def check_known_after_release(self):
        await RisingEdge(self.dut.rst_n)
        for clock in range(CHECKED_CLOCKS):
            await FallingEdge(self.dut.clk)
            for name in KNOWN_AFTER_RESET:
                value = getattr(self.dut, name).value
                assert value.is_resolvable, f"{name} = {value} in clock {clock} after reset"
        self.dut._log.info("every control output known in the %d clocks after reset",
                           CHECKED_CLOCKS)

    def sync_model_memories(self):
        # The harness's program memory starts X: the model keeps it unknown until PROG_WRITE.
        # The RAM after the initialization is known to the model; the netlist's is not read.
        pass


@cocotb.test()
async def test_gate_level_session(dut):
    env = GateEnv(dut, ram_banks=2, baud_div=20, seed=1)
    await env.start(boot_halt=1)
    env.check_status_pins()
    assert env.mmio_pins() == env.model.mmio, f"MMIO pins {env.mmio_pins()} after reset"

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
    env.check_status_pins()
    await env.command(fm.CmdStatus, expect=fm.StatusAck)
    env.check_status_pins()
