"""Bench environment for overseer_icap: clock, reset, pins and a register-port master,
each in lock-step with the clock-level model of tests/model.

Inputs change only at falling clock edges, so every pin change is sampled at the next
rising edge without metastability. The simulator runs free between the clocks in which
the bench acts; the model is stepped for the clocks in between. Every change of irq and
of event_irq is recorded by a monitor and compared with the model clock by clock. The
bench's EVENT_DEPTH comes from the runner's BENCH_EVENT_DEPTH (the default when unset)."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, Timer, ValueChange

from model import icap_model as im
from model.reg_port import PortSample, check_clock

CLK_PERIOD = 27128  # ps, about 36.864 MHz
HALF_PERIOD = CLK_PERIOD // 2
RESET_CLOCKS = 4
# Clocks from the rst_n release (at a falling edge) to the first clock out of reset.
RELEASE_CLOCKS = 2


def now_ps():
    return int(round(get_sim_time("ps")))


async def reset_before_clock(rst_n):
    """A real falling edge of rst_n before the first clock edge, so that the reset
    synchronizer asserts at once whatever the random initial state of its flops; returns
    the time at which the clock may start."""
    rst_n.value = 0
    await Timer(1, unit="ns")
    rst_n.value = 1
    await Timer(1, unit="ns")
    rst_n.value = 0
    await Timer(1, unit="ns")
    return now_ps()


class IcapEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.channels = len(dut.cap_in)
        self.all_channels = (1 << self.channels) - 1
        self.rng = random.Random(seed)
        self.event_depth = int(os.environ.get("BENCH_EVENT_DEPTH", im.EVENT_DEPTH_DEFAULT))
        self.model = im.IcapModel(self.channels, self.event_depth)
        self.pins = 0
        self.clock_index = 0  # the clock whose inputs the bench sets now
        self.first_rise = None
        self.strobes_up = False
        self.expected_irq = []  # (clock, value) at every change of the model's irq
        self.observed_irq = []  # (clock, value) at every change of the pins
        self.expected_event_irq = []  # the same for event_irq
        self.observed_event_irq = []
        self.check_from = None
        self.reads = []  # (clock, addr, value) of every read
        self.clock = None
        self.monitors = []

    # -- bring-up -------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for name in ("reg_addr", "reg_wdata", "reg_write", "reg_read", "cap_in"):
            getattr(dut, name).value = 0
        start = await reset_before_clock(dut.rst_n)
        self.clock = Clock(dut.clk, CLK_PERIOD, unit="ps", impl="gpi")
        self.clock.start(start_high=False)
        self.first_rise = start + HALF_PERIOD
        self.monitors = [
            cocotb.start_soon(self._output_monitor(dut.irq, "irq", self.observed_irq)),
            cocotb.start_soon(self._output_monitor(dut.event_irq, "event_irq",
                                                   self.observed_event_irq))]
        # The bench's position: the falling edge of clock 0 (after rising edge 0).
        await Timer(CLK_PERIOD, unit="ps")
        self.clock_index = 0
        for _ in range(RESET_CLOCKS):
            self._model_reset_clock()
        await Timer(RESET_CLOCKS * CLK_PERIOD, unit="ps")
        await self.release_reset()
        await ReadOnly()
        self.check_from = self.clock_index
        self.initial_irq = int(dut.irq.value)
        self.initial_event_irq = int(dut.event_irq.value)
        await Timer(CLK_PERIOD, unit="ps")
        self._model_clocks(1)

    def stop(self):
        """Stop the clock and the monitor, so that the next test may start its own."""
        for monitor in self.monitors:
            monitor.cancel()
        self.clock.stop()

    async def _output_monitor(self, signal, name, changes):
        while True:
            await ValueChange(signal)
            offset = now_ps() - self.first_rise
            assert offset % CLK_PERIOD == 0, f"{name} changed off a clock edge at {now_ps()} ps"
            changes.append((offset // CLK_PERIOD, int(signal.value)))

    def _log_irq(self, value):
        if not self.expected_irq or self.expected_irq[-1][1] != value:
            self.expected_irq.append((self.clock_index, value))
        value = self.model.last_event_irq
        if not self.expected_event_irq or self.expected_event_irq[-1][1] != value:
            self.expected_event_irq.append((self.clock_index, value))

    def _model_reset_clock(self):
        self._log_irq(self.model.clock_in_reset())
        self.clock_index += 1

    def _model_clocks(self, count, access=None):
        rdata = 0
        for _ in range(count):
            irq, rdata = self.model.clock(self.pins, access)
            self._log_irq(irq)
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

    async def reset_pulse(self, clocks=RESET_CLOCKS):
        """Reset in operation: rst_n low for `clocks` clocks, from this clock on."""
        await self._drop_strobes()
        self.dut.rst_n.value = 0
        for _ in range(clocks):
            self._model_reset_clock()
        await Timer(clocks * CLK_PERIOD, unit="ps")
        await self.release_reset()

    # -- time and pins ----------------------------------------------------------------------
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

    def set_pins(self, value):
        """The cap_in pins from this clock on (sampled at the edge that ends it)."""
        self.pins = value & self.all_channels
        self.dut.cap_in.value = self.pins

    def set_pin(self, channel, level):
        self.set_pins(self.pins & ~(1 << channel) | level << channel)

    async def pulse(self, channel, clocks):
        """The pin of `channel` inverted for `clocks` clocks from this one, then back."""
        level = self.pins >> channel & 1
        self.set_pin(channel, level ^ 1)
        await self.idle(clocks)
        self.set_pin(channel, level)

    # -- register port -----------------------------------------------------------------------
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
        expected = self._model_clocks(1, im.Access(addr, write, data or 0))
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

    async def read16(self, low_addr):
        low = await self.read(low_addr)
        high = await self.read(low_addr + 1)
        return high << 8 | low

    async def configure(self, channel, edge=im.EDGE_BOTH, enable=1, debounce=0):
        await self.write(im.debounce_addr(channel), debounce)
        await self.write(im.config_addr(channel), edge | (im.ENABLE if enable else 0))

    async def set_prescale(self, value):
        await self.write(im.REG_PRESCALE_LO, value & 0xFF)
        await self.write(im.REG_PRESCALE_HI, value >> 8)

    async def acknowledge_and_read(self, channel):
        """The specification's interrupt routine for one channel: acknowledge, then
        CAP_LEVEL, CAP_LO_n, CAP_HI_n, then OVERRUN cleared by writing it back. Returns
        (time, level, overrun)."""
        await self.write(im.REG_PENDING, 1 << channel)
        level = await self.read(im.REG_CAP_LEVEL) >> channel & 1
        time = await self.read16(im.cap_lo_addr(channel))
        overrun = await self.read(im.REG_OVERRUN)
        if overrun:
            await self.write(im.REG_OVERRUN, overrun)
        return time, level, overrun >> channel & 1

    async def wait_tick(self, offset=0):
        """Idle up to the clock `offset` clocks before (negative) or after the next tick
        clock; the prescaler value is the model's."""
        await self.idle(self.model.clocks_to_tick() + offset)

    # -- checks ---------------------------------------------------------------------------------
    def observed_irq_changes(self, event=False):
        changes = [(self.check_from, self.initial_event_irq if event else self.initial_irq)]
        for clock, value in self.observed_event_irq if event else self.observed_irq:
            if clock <= self.check_from or value == changes[-1][1]:
                continue
            changes.append((clock, value))
        return changes

    def irq_at(self, clock, event=False):
        """The design's irq vector (or event_irq) in a clock, from the recorded changes."""
        value = self.initial_event_irq if event else self.initial_irq
        for change, changed_to in self.observed_event_irq if event else self.observed_irq:
            if self.check_from < change <= clock:
                value = changed_to
        return value

    def expected_irq_changes(self, event=False):
        changes = [(self.check_from, 0)]
        for clock, value in self.expected_event_irq if event else self.expected_irq:
            if clock <= self.check_from:
                changes[0] = (self.check_from, value)
            elif value != changes[-1][1]:
                changes.append((clock, value))
        return changes

    async def check_irq(self):
        """Every change of irq and of event_irq since reset came at the model's clock with
        the model's value."""
        await self.idle(1)
        for event, name in ((False, "irq"), (True, "event_irq")):
            observed = [change for change in self.observed_irq_changes(event)
                        if change[0] < self.clock_index]
            expected = [change for change in self.expected_irq_changes(event)
                        if change[0] < self.clock_index]
            assert observed == expected, (
                f"{name} changes (clock, value): design {observed[-12:]}, "
                f"model {expected[-12:]}")

    def captures_since(self, index):
        return self.model.captures[index:]
