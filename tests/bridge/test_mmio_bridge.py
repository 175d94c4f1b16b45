"""mmio_bridge against the clock-level model of tests/model/bridge_model.py, on the
sequencer's real MMIO registers: every command to every target, read data back through
the field port, BAD_CMD by value and by target, OVERRUN, RDATA and status writes lost
once and RETRY_LIMIT + 1 times, reset in the middle of a command, and random access
sequences. Every clock's strobes, addresses, data, busy and status_lost are compared
with the model; the target port is checked against the register-port rules."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model import bridge_model as bm
from model.reg_port import PortSample, check_clock

CLOCK_PS = 27126
ADDR, WDATA, CMD, RDATA = 6, 7, 8, 9  # the default MMIO indices
INDEX_NAMES = {ADDR: "ADDR", WDATA: "WDATA", CMD: "CMD", RDATA: "RDATA"}


class BridgeBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.targets = len(dut.tgt_write)
        self.retry_limit = int(dut.RETRY_LIMIT.value) if hasattr(dut, "RETRY_LIMIT") else 3
        self.model = bm.BridgeModel(targets=self.targets, retry_limit=self.retry_limit)
        self.clock = 0
        self.strobes = {"tgt_write": 0, "tgt_read": 0, "field": 0}

    async def start(self):
        dut = self.dut
        await Timer(2, unit="ps")
        self.idle_inputs()
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        self.clock_driver = Clock(dut.clk, CLOCK_PS, unit="ps", impl="gpi")
        self.clock_driver.start(start_high=False)
        await self.reset()

    def stop(self):
        self.clock_driver.stop()

    def idle_inputs(self):
        dut = self.dut
        dut.cpu_write_strobe.value = 0
        dut.host_write_strobe.value = 0
        dut.cpu_index.value = 0
        dut.host_index.value = 0
        dut.cpu_write_data.value = 0
        dut.host_write_data.value = 0
        dut.tgt_rdata.value = 0

    async def reset(self, clocks=4):
        """rst_n for a few clocks in operation; the model forgets the command."""
        await FallingEdge(self.dut.clk)
        self.idle_inputs()
        self.dut.rst_n.value = 0
        for _ in range(clocks):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        # Released at the 2nd edge after the pin rises.
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.model.reset()

    async def run(self, clocks, stimulus=None):
        """Clock by clock: stimulus(bench) returns the writes of this clock as
        {"cpu": (index, data), "host": (index, data)}; each clock is compared."""
        dut = self.dut
        for _ in range(clocks):
            await FallingEdge(dut.clk)
            writes = stimulus(self) if stimulus else {}
            for port in ("cpu", "host"):
                write = writes.get(port)
                getattr(dut, f"{port}_write_strobe").value = int(write is not None)
                if write is not None:
                    getattr(dut, f"{port}_index").value = write[0]
                    getattr(dut, f"{port}_write_data").value = write[1]
            rdata = [self.rng.choice((0x00, 0xFF, self.rng.randrange(256)))
                     for _ in range(self.targets)]
            dut.tgt_rdata.value = sum(byte << (8 * index) for index, byte in enumerate(rdata))
            await ReadOnly()
            self.compare(rdata)

    def mmio(self):
        value = self.dut.mmio_value.value.to_unsigned()
        return [(value >> (8 * index)) & 0xFF for index in range(10)]

    def compare(self, rdata):
        dut = self.dut
        inputs = bm.Inputs(self.mmio(), int(dut.mmio_write_event.value),
                           int(dut.field_wr_lost.value), rdata)
        expected = self.model.clock(inputs)
        actual = bm.Outputs(
            state="?", tgt_addr=int(dut.tgt_addr.value), tgt_wdata=int(dut.tgt_wdata.value),
            tgt_write=int(dut.tgt_write.value), tgt_read=int(dut.tgt_read.value),
            field_strobe=int(dut.field_wr_strobe.value), field_addr=int(dut.field_wr_addr.value),
            field_data=int(dut.field_wr_data.value), busy=int(dut.bridge_busy.value),
            status_lost=int(dut.status_lost.value))
        differences = expected.compare(actual)
        assert not differences, (
            f"clock {self.clock} (model state {expected.state}): (design, model) {differences}")
        for target in range(self.targets):
            check_clock(PortSample(actual.tgt_addr, actual.tgt_wdata,
                                   actual.tgt_write >> target & 1, actual.tgt_read >> target & 1,
                                   0), f"clock {self.clock}, target {target}")
        self.strobes["tgt_write"] += bin(actual.tgt_write).count("1")
        self.strobes["tgt_read"] += bin(actual.tgt_read).count("1")
        self.strobes["field"] += actual.field_strobe
        self.clock += 1

    async def command(self, cmd, addr, wdata=0, during=None, clocks=24):
        """CPU writes ADDR, WDATA, then CMD; then runs until the command ends. during(bench)
        adds writes in the clocks of the command. Returns (command, status) of the model."""
        done = len(self.model.completed)
        for index, value in ((ADDR, addr), (WDATA, wdata)):
            await self.run(1, lambda bench, index=index, value=value: {"cpu": (index, value)})
        await self.run(1, lambda bench: {"cpu": (CMD, cmd)})
        await self.run(clocks, during)
        assert len(self.model.completed) == done + 1, "command did not end within its clocks"
        return self.model.completed[-1]

    def check_registers(self, command, status):
        mmio = self.mmio()
        if status is not None:
            assert mmio[CMD] == status, f"CMD register {mmio[CMD]:#04x}, status {status:#04x}"
        if command.cmd == bm.CMD_READ and status is not None and not status & (bm.BAD_CMD
                                                                                 | bm.LOST):
            assert mmio[RDATA] == command.rdata, (
                f"RDATA {mmio[RDATA]:#04x}, the target gave {command.rdata:#04x}")


def in_state(*states, port="cpu", index=RDATA, data=None, limit=None):
    """A stimulus writing `index` in every clock whose model state is one of `states`,
    at most `limit` times."""
    count = [0]

    def stimulus(bench):
        if bench.model.state in states and (limit is None or count[0] < limit):
            count[0] += 1
            return {port: (index, bench.rng.randrange(128) if data is None else data)}
        return {}
    return stimulus


@cocotb.test()
async def every_command(dut):
    """WRITE and READ to every target and every address bit, reads returning 0x00 and 0xFF
    among others, and BAD_CMD for unknown values and targets at or above TARGETS."""
    bench = BridgeBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    for target in range(4):
        for address in (0x00, 0x3F, 0x15, 0x2A):
            for cmd in (bm.CMD_WRITE, bm.CMD_READ):
                command, status = await bench.command(cmd, target << 6 | address,
                                                      bench.rng.randrange(256))
                bench.check_registers(command, status)
                bad = target >= bench.targets
                assert bool(status & bm.BAD_CMD) == bad, f"status {status:#04x}"
    for cmd in (0x00, 0x03, 0x7F, 0x41, 0x11):
        command, status = await bench.command(cmd, 0x05, 0x77)
        assert status == bm.DONE | bm.BAD_CMD, f"CMD {cmd:#04x}: status {status:#04x}"
    assert bench.strobes["tgt_write"] and bench.strobes["tgt_read"]
    bench.stop()


@cocotb.test()
async def lost_field_writes(dut):
    """An RDATA write lost to the CPU once (retried) and RETRY_LIMIT + 1 times (LOST); to
    the host once; a status write lost once and RETRY_LIMIT + 1 times (status_lost, CMD
    keeps the CPU's value)."""
    bench = BridgeBench(dut, cocotb.RANDOM_SEED + 1)
    await bench.start()
    limit = bench.retry_limit
    cases = (
        ("D_STRB", "cpu", RDATA, 1, 0),
        ("D_STRB", "cpu", RDATA, limit + 1, bm.LOST),
        ("D_STRB", "host", RDATA, 1, 0),
        ("S_STRB", "cpu", CMD, 1, 0),
        ("S_STRB", "host", CMD, limit + 1, None),
    )
    for state, port, index, losses, outcome in cases:
        during = in_state(state, port=port, index=index, data=0x3C, limit=losses)
        command, status = await bench.command(bm.CMD_READ, 0x40 | 0x12, 0, during)
        if outcome is None:
            assert status is None, f"status written after {losses} losses: {status}"
            assert bench.mmio()[CMD] == 0x3C, "CMD does not keep the winning write"
        else:
            assert status & bm.LOST == outcome, f"{state} lost {losses}: status {status:#04x}"
            bench.check_registers(command, status)
    bench.stop()


def at_clock(clock, index, data):
    """A stimulus: one CPU write `clock` clocks after the command's CMD write."""
    count = [0]

    def stimulus(_bench):
        count[0] += 1
        return {"cpu": (index, data)} if count[0] == clock else {}
    return stimulus


@cocotb.test()
async def overrun(dut):
    """A CMD write event (the clock after the CPU write) in ISSUE, D_STRB, D_WAIT, S_STRB
    and S_WAIT of a READ: dropped, and OVERRUN in the status. In S_WAIT it needs the CPU
    write in S_STRB, which takes the status strobe's register: the retry carries OVERRUN.
    An event in the first IDLE clock starts the next command."""
    bench = BridgeBench(dut, cocotb.RANDOM_SEED + 2)
    await bench.start()
    for clock in range(1, 6):
        done = len(bench.model.completed)
        command, status = await bench.command(bm.CMD_READ, 0x01, 0,
                                              at_clock(clock, CMD, bm.CMD_WRITE))
        assert len(bench.model.completed) == done + 1
        assert status & bm.OVERRUN, f"CMD write {clock} clocks in: status {status:#04x}"
    done = len(bench.model.completed)
    await bench.run(1, lambda bench: {"cpu": (CMD, bm.CMD_READ)})
    await bench.run(20, at_clock(6, CMD, bm.CMD_WRITE))
    assert len(bench.model.completed) == done + 2, "no second command from the IDLE clock"
    assert [status for _command, status in bench.model.completed[done:]] == [bm.DONE] * 2
    bench.stop()


@cocotb.test()
async def reset_in_command(dut):
    """rst_n in each state of a READ: the bridge returns to IDLE with no strobe, and the
    next command runs normally."""
    bench = BridgeBench(dut, cocotb.RANDOM_SEED + 3)
    await bench.start()
    for state in bm.STATES[1:]:
        for index, value in ((ADDR, 0x40 | 0x07), (WDATA, 0)):
            await bench.run(1, lambda bench, index=index, value=value: {"cpu": (index, value)})
        await bench.run(1, lambda bench: {"cpu": (CMD, bm.CMD_READ)})
        for _clock in range(8):
            if bench.model.state == state:
                break
            await bench.run(1)
        assert bench.model.state == state
        await bench.reset()
        command, status = await bench.command(bm.CMD_WRITE, 0x03, 0x42)
        assert status == bm.DONE
    bench.stop()


@cocotb.test()
async def random_sequences(dut):
    """Random writes by the CPU and the host to ADDR, WDATA, CMD and RDATA at random
    clocks (commands, overruns, losses of either field write), compared clock by clock."""
    bench = BridgeBench(dut, cocotb.RANDOM_SEED + 4)
    await bench.start()
    rng = bench.rng

    def stimulus(bench):
        writes = {}
        for port, chance in (("cpu", 0.3), ("host", 0.08)):
            if rng.random() < chance:
                index = rng.choice((ADDR, WDATA, CMD, CMD, RDATA, rng.randrange(10)))
                data = rng.choice((1, 2, 2, rng.randrange(256))) if index == CMD else \
                    rng.randrange(256)
                writes[port] = (index, data)
        return writes
    await bench.run(4000, stimulus)
    completed = bench.model.completed
    statuses = [status for _command, status in completed]
    dut._log.info("random: %d commands, %d without status, strobes %s", len(completed),
                  statuses.count(None), bench.strobes)
    assert len(completed) > 200
    assert any(status and status & bm.OVERRUN for status in statuses)
    assert any(status and status & bm.BAD_CMD for status in statuses)
    bench.stop()
