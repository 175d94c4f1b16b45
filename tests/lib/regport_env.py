"""Bench environment of a companion block on its flat top with one register port: clock,
reset, a register-port master and a record of the monitored outputs, each in lock-step
with the block's clock-level model (tests/model).

Inputs change only at falling clock edges, so every pin change is sampled at the next
rising edge without metastability. The simulator runs free between the clocks in which
the bench acts; the model is stepped for the clocks in between. Every change of a
monitored output is recorded by a monitor (which also asserts that it comes at a rising
clock edge) and compared with the model clock by clock; every read is compared in its
clock. A block's environment names its outputs and inputs, steps its model
(_model_outputs, _model_reset_outputs) and drives its pins."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, Timer, ValueChange

from model.reg_port import Access, PortSample, check_clock

CLK_PERIOD = 27128  # ps, about 36.864 MHz
HALF_PERIOD = CLK_PERIOD // 2
# Clocks from the rst_n release (at a falling edge) to the first clock out of reset.
RELEASE_CLOCKS = 2
PORT_INPUTS = ("reg_addr", "reg_wdata", "reg_write", "reg_read")


def now_ps():
    return int(round(get_sim_time("ps")))


async def reset_before_clock(rst_n):
    """A real falling edge of rst_n before the first clock edge, so that the reset
    synchronizer's release flop is cleared whatever its random initial state and the
    reset asserts at the first clock edge (Reset conditioning); returns the time at which
    the clock may start."""
    rst_n.value = 0
    await Timer(1, unit="ns")
    rst_n.value = 1
    await Timer(1, unit="ns")
    rst_n.value = 0
    await Timer(1, unit="ns")
    return now_ps()


class RegPortEnv:
    OUTPUTS = ()  # the monitored outputs, in the order the model gives them
    INPUTS = ()  # the block's pins besides the port, 0 before reset
    RESET_CLOCKS = 3  # clocks of rst_n low at bring-up and by default in operation

    def __init__(self, dut, model, seed=1):
        self.dut = dut
        self.model = model
        self.rng = random.Random(seed)
        self.clock_index = 0  # the clock whose inputs the bench sets now
        self.first_rise = None
        self.strobes_up = False
        self.expected = {name: [] for name in self.OUTPUTS}  # (clock, value) at every change
        self.observed = {name: [] for name in self.OUTPUTS}
        self.initial = {}
        self.check_from = None
        self.reads = []  # (clock, addr, value) of every read
        self.clock = None
        self.monitors = []

    @classmethod
    async def started(cls, dut, seed):
        env = cls(dut, seed)
        await env.start()
        return env

    # -- the block's model ----------------------------------------------------------------
    def _model_outputs(self, access):
        """One model clock with the pins as they are: (outputs in OUTPUTS order, rdata)."""
        raise NotImplementedError

    def _model_reset_outputs(self):
        """One model clock in reset: the outputs in OUTPUTS order."""
        raise NotImplementedError

    # -- bring-up -------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for name in PORT_INPUTS + self.INPUTS:
            getattr(dut, name).value = 0
        start = await reset_before_clock(dut.rst_n)
        self.clock = Clock(dut.clk, CLK_PERIOD, unit="ps", impl="gpi")
        self.clock.start(start_high=False)
        self.first_rise = start + HALF_PERIOD
        self.monitors = [
            cocotb.start_soon(self._output_monitor(getattr(dut, name), name, self.observed[name]))
            for name in self.OUTPUTS]
        # The bench's position: the falling edge of clock 0 (after rising edge 0).
        await Timer(CLK_PERIOD, unit="ps")
        self.clock_index = 0
        for _ in range(self.RESET_CLOCKS):
            self._model_reset_clock()
        await Timer(self.RESET_CLOCKS * CLK_PERIOD, unit="ps")
        await self.release_reset()
        await ReadOnly()
        self.check_from = self.clock_index
        self.initial = {name: int(getattr(dut, name).value) for name in self.OUTPUTS}
        await Timer(CLK_PERIOD, unit="ps")
        self._model_clocks(1)

    def stop(self):
        """Stop the clock and the monitors, so that the next test may start its own."""
        for monitor in self.monitors:
            monitor.cancel()
        self.clock.stop()

    async def _output_monitor(self, signal, name, changes):
        while True:
            await ValueChange(signal)
            offset = now_ps() - self.first_rise
            assert offset % CLK_PERIOD == 0, f"{name} changed off a clock edge at {now_ps()} ps"
            changes.append((offset // CLK_PERIOD, int(signal.value)))

    def _log(self, outputs):
        for name, value in zip(self.OUTPUTS, outputs):
            changes = self.expected[name]
            if not changes or changes[-1][1] != value:
                changes.append((self.clock_index, value))

    def _model_reset_clock(self):
        self._log(self._model_reset_outputs())
        self.clock_index += 1

    def _model_clocks(self, count, access=None):
        rdata = 0
        for _ in range(count):
            outputs, rdata = self._model_outputs(access)
            self._log(outputs)
            self.clock_index += 1
            access = None
        return rdata

    async def release_reset(self):
        """rst_n high in this clock; the model holds reset for the two clocks that the
        reset synchronizer needs, and the bench continues in the first clock after it."""
        await self._drop_strobes()
        self.dut.rst_n.value = 1
        for _ in range(RELEASE_CLOCKS):
            self._model_reset_clock()
        await Timer(RELEASE_CLOCKS * CLK_PERIOD, unit="ps")

    async def reset_pulse(self, clocks=None):
        """Reset in operation: rst_n low for `clocks` clocks (RESET_CLOCKS when not given),
        from this clock on. It falls at this clock's falling edge, so the reset
        synchronizer's output rises at the edge that ends this clock (Reset conditioning),
        which the block still runs through with the pins as they are; the edge that ends
        the next clock is the first reset edge."""
        if clocks is None:
            clocks = self.RESET_CLOCKS
        await self._drop_strobes()
        self.dut.rst_n.value = 0
        self._model_clocks(1)
        for _ in range(clocks - 1):
            self._model_reset_clock()
        await Timer(clocks * CLK_PERIOD, unit="ps")
        await self.release_reset()

    # -- time ------------------------------------------------------------------------------
    async def _drop_strobes(self):
        if self.strobes_up:
            self.dut.reg_write.value = 0
            self.dut.reg_read.value = 0
            self.strobes_up = False

    async def idle(self, count=1):
        """`count` clocks without a strobe and with the pins as they are; the read data
        must be 0 in the first of them."""
        if count <= 0:
            return
        await self._drop_strobes()
        await ReadOnly()
        check_clock(PortSample(0, 0, 0, 0, int(self.dut.reg_rdata.value)),
                    f"clock {self.clock_index}")
        self._model_clocks(count)
        await Timer(count * CLK_PERIOD, unit="ps")

    async def wait_tick(self, offset=0):
        """Idle up to the clock `offset` clocks before (negative) or after the next tick
        clock; the prescaler value is the model's."""
        await self.idle(self.model.clocks_to_tick() + offset)

    # -- register port ---------------------------------------------------------------------
    async def access(self, addr, data=None):
        """One strobe in this clock: a write when data is given, else a read, whose value
        is checked against the model and returned."""
        dut = self.dut
        write = data is not None
        dut.reg_addr.value = addr
        dut.reg_wdata.value = data if write else self.rng.randrange(256)
        dut.reg_write.value = int(write)
        dut.reg_read.value = int(not write)
        self.strobes_up = True
        await ReadOnly()
        value = int(dut.reg_rdata.value)
        clock = self.clock_index
        check_clock(PortSample(addr, 0, int(write), int(not write), value), f"clock {clock}")
        expected = self._model_clocks(1, Access(addr, write, data or 0))
        await Timer(CLK_PERIOD, unit="ps")
        if write:
            return None
        assert value == expected, (
            f"clock {clock}: read of {addr:#04x} gave {value:#04x}, model {expected:#04x}")
        self.reads.append((clock, addr, value))
        return value

    async def write(self, addr, data):
        await self.access(addr, data)

    async def read(self, addr):
        return await self.access(addr)

    async def write16(self, low_addr, value):
        await self.write(low_addr, value & 0xFF)
        await self.write(low_addr + 1, value >> 8 & 0xFF)

    async def read16(self, low_addr):
        low = await self.read(low_addr)
        high = await self.read(low_addr + 1)
        return high << 8 | low

    # -- checks ----------------------------------------------------------------------------
    def observed_changes(self, name):
        changes = [(self.check_from, self.initial[name])]
        for clock, value in self.observed[name]:
            if clock <= self.check_from or value == changes[-1][1]:
                continue
            changes.append((clock, value))
        return changes

    def expected_changes(self, name):
        changes = [(self.check_from, 0)]
        for clock, value in self.expected[name]:
            if clock <= self.check_from:
                changes[0] = (self.check_from, value)
            elif value != changes[-1][1]:
                changes.append((clock, value))
        return changes

    def output_at(self, name, clock):
        """The design's output vector in a clock, from the recorded changes."""
        value = self.initial[name]
        for change, changed_to in self.observed[name]:
            if self.check_from < change <= clock:
                value = changed_to
        return value

    async def check_outputs(self):
        """Every change of the monitored outputs since reset came in the model's clock
        with the model's value."""
        await self.idle(1)
        for name in self.OUTPUTS:
            observed = [change for change in self.observed_changes(name)
                        if change[0] < self.clock_index]
            expected = [change for change in self.expected_changes(name)
                        if change[0] < self.clock_index]
            assert observed == expected, (
                f"{name} changes (clock, value): design {observed[-12:]}, "
                f"model {expected[-12:]}")

    async def finish(self):
        await self.check_outputs()
        self.stop()
