"""Gate-level test of mmio_bridge's synthesized netlist (Icarus, the kit's cell models):
started from X, every output is known in the clocks after reset; then a WRITE to one
target, a READ from another and a READ whose RDATA write is lost once and retried, every
clock compared with the clock-level model of tests/model/bridge_model.py. The MMIO
registers of the sequencer are stood in for by a list: a CPU write shows its value and
event in the clock after it, a field write its value in the clock after the strobe."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model import bridge_model as bm

CLOCK_PS = 27126
ADDR, WDATA, CMD, RDATA = 6, 7, 8, 9  # the default MMIO indices
OUTPUTS = ("field_wr_addr", "field_wr_data", "field_wr_strobe", "tgt_addr", "tgt_wdata",
           "tgt_write", "tgt_read", "bridge_busy", "status_lost")
CHECKED_CLOCKS = 8


class GateBridge:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(1)
        self.targets = len(dut.tgt_write)
        self.model = bm.BridgeModel(targets=self.targets)
        self.mmio = [0] * 10
        self.event = 0
        self.lose_next = 0  # field writes still to be lost
        self.lost = 0
        self.clock_index = 0

    def drive(self, rdata):
        dut = self.dut
        dut.mmio_value.value = sum(byte << (8 * index) for index, byte in enumerate(self.mmio))
        dut.mmio_write_event.value = self.event
        dut.field_wr_lost.value = self.lost
        dut.tgt_rdata.value = sum(byte << (8 * index) for index, byte in enumerate(rdata))

    async def start(self):
        dut = self.dut
        self.drive([0] * self.targets)
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for clock in range(CHECKED_CLOCKS):
            await FallingEdge(dut.clk)
            await ReadOnly()
            for name in OUTPUTS:
                value = getattr(dut, name).value
                assert value.is_resolvable, f"{name} = {value} in clock {clock} after reset"
        dut._log.info("every output known in the %d clocks after reset", CHECKED_CLOCKS)

    async def clock(self, cpu_write=None):
        """One clock: the MMIO view of this clock (a CPU write of the previous clock shows
        now), the outputs compared with the model, then the field write applied."""
        dut = self.dut
        await FallingEdge(dut.clk)
        rdata = [self.rng.randrange(256) for _ in range(self.targets)]
        self.drive(rdata)
        await ReadOnly()
        expected = self.model.clock(bm.Inputs(list(self.mmio), self.event, self.lost, rdata))
        actual = bm.Outputs(
            state="?", tgt_addr=int(dut.tgt_addr.value), tgt_wdata=int(dut.tgt_wdata.value),
            tgt_write=int(dut.tgt_write.value), tgt_read=int(dut.tgt_read.value),
            field_strobe=int(dut.field_wr_strobe.value), field_addr=int(dut.field_wr_addr.value),
            field_data=int(dut.field_wr_data.value), busy=int(dut.bridge_busy.value),
            status_lost=int(dut.status_lost.value))
        differences = expected.compare(actual)
        assert not differences, (
            f"clock {self.clock_index} (model state {expected.state}): (design, model) "
            f"{differences}")
        self.clock_index += 1
        # The next clock's view: the field write lands unless it is lost.
        self.event, self.lost = 0, 0
        if actual.field_strobe:
            if self.lose_next:
                self.lose_next -= 1
                self.lost = 1
            else:
                self.mmio[actual.field_addr - bm.MMIO_FIRST] = actual.field_data
        if cpu_write is not None:
            index, value = cpu_write
            self.mmio[index] = value
            self.event = 1 << index
        return expected

    async def command(self, cmd, addr, wdata=0, lose=0, clocks=24):
        done = len(self.model.completed)
        self.lose_next = lose
        for write in ((ADDR, addr), (WDATA, wdata), (CMD, cmd)):
            await self.clock(cpu_write=write)
        for _ in range(clocks):
            await self.clock()
        assert len(self.model.completed) == done + 1, "command did not end within its clocks"
        return self.model.completed[-1]


@cocotb.test()
async def test_gate_level_bridge(dut):
    bench = GateBridge(dut)
    await bench.start()
    command, status = await bench.command(bm.CMD_WRITE, 1 << 6 | 0x15, 0xA5)
    assert status == bm.DONE, f"WRITE: status {status}"
    command, status = await bench.command(bm.CMD_READ, 2 << 6 | 0x2A)
    assert status == bm.DONE and bench.mmio[RDATA] == command.rdata, (
        f"READ: status {status}, RDATA {bench.mmio[RDATA]:#04x}, target gave "
        f"{command.rdata:#04x}")
    command, status = await bench.command(bm.CMD_READ, (bench.targets - 1) << 6 | 0x3F, lose=1)
    assert status == bm.DONE and command.tries >= 1 and bench.mmio[RDATA] == command.rdata, (
        f"READ with a lost RDATA write: status {status}")
    assert bench.mmio[CMD] == bm.DONE, f"CMD register {bench.mmio[CMD]:#04x}"
