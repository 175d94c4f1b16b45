"""Bench environment for overseer_dualch on its flat top: clock, reset, the contact and
button pins and a register-port master, each in lock-step with the clock-level model of
tests/model/dualch_model.py.

Inputs change only at falling clock edges, so every pin change is sampled at the next
rising edge without metastability. The simulator runs free between the clocks in which
the bench acts; the model is stepped for the clocks in between. Every change of
pair_release, pair_fault and pair_irq is recorded by a monitor (which also asserts that
it comes at a rising clock edge) and compared with the model clock by clock; every read
is compared in its clock."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, Timer, ValueChange

from model import dualch_model as dm
from model.reg_port import PortSample, check_clock

CLK_PERIOD = 27128  # ps, about 36.864 MHz
HALF_PERIOD = CLK_PERIOD // 2
RESET_CLOCKS = 3
# Clocks from the rst_n release (at a falling edge) to the first clock out of reset.
RELEASE_CLOCKS = 2
OUTPUTS = ("pair_release", "pair_fault", "pair_irq")
# Filtered level, edge to edge, with D = 0: two synchronizer stages and the filter.
PIN_TO_LEVEL_D0 = dm.SYNC_STAGES + 1


def now_ps():
    return int(round(get_sim_time("ps")))


async def reset_before_clock(rst_n):
    """A real falling edge of rst_n before the first clock edge, so that the reset
    synchronizer asserts at once whatever the random initial state of its flops."""
    rst_n.value = 0
    await Timer(1, unit="ns")
    rst_n.value = 1
    await Timer(1, unit="ns")
    rst_n.value = 0
    await Timer(1, unit="ns")
    return now_ps()


class DualchEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.pairs = len(dut.ch_a)
        self.all_pairs = (1 << self.pairs) - 1
        self.rng = random.Random(seed)
        self.model = dm.DualchModel(self.pairs)
        self.pins = dm.Pins()
        self.clock_index = 0  # the clock whose inputs the bench sets now
        self.first_rise = None
        self.strobes_up = False
        self.expected = {name: [] for name in OUTPUTS}  # (clock, value) at every change
        self.observed = {name: [] for name in OUTPUTS}
        self.initial = {}
        self.check_from = None
        self.reads = []  # (clock, addr, value)
        self.clock = None
        self.monitors = []

    # -- bring-up -------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for name in ("reg_addr", "reg_wdata", "reg_write", "reg_read", "ch_a", "ch_b",
                     "reset_btn"):
            getattr(dut, name).value = 0
        start = await reset_before_clock(dut.rst_n)
        self.clock = Clock(dut.clk, CLK_PERIOD, unit="ps", impl="gpi")
        self.clock.start(start_high=False)
        self.first_rise = start + HALF_PERIOD
        self.monitors = [cocotb.start_soon(self._output_monitor(name)) for name in OUTPUTS]
        await Timer(CLK_PERIOD, unit="ps")  # the falling edge of clock 0
        self.clock_index = 0
        for _ in range(RESET_CLOCKS):
            self._model_reset_clock()
        await Timer(RESET_CLOCKS * CLK_PERIOD, unit="ps")
        await self.release_reset()
        await ReadOnly()
        self.check_from = self.clock_index
        self.initial = {name: int(getattr(dut, name).value) for name in OUTPUTS}
        await Timer(CLK_PERIOD, unit="ps")
        self._model_clocks(1)

    def stop(self):
        for monitor in self.monitors:
            monitor.cancel()
        self.clock.stop()

    async def _output_monitor(self, name):
        signal = getattr(self.dut, name)
        while True:
            await ValueChange(signal)
            offset = now_ps() - self.first_rise
            assert offset % CLK_PERIOD == 0, f"{name} changed off a clock edge at {now_ps()} ps"
            self.observed[name].append((offset // CLK_PERIOD, int(signal.value)))

    def _log(self, outputs):
        for name, value in zip(OUTPUTS, outputs):
            changes = self.expected[name]
            if not changes or changes[-1][1] != value:
                changes.append((self.clock_index, value))

    def _model_reset_clock(self):
        self._log(self.model.clock_in_reset())
        self.clock_index += 1

    def _model_clocks(self, count, access=None):
        rdata = 0
        for _ in range(count):
            *outputs, rdata = self.model.clock(self.pins, access)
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

    async def reset_pulse(self, clocks=RESET_CLOCKS):
        """Reset in operation: rst_n low for `clocks` clocks, from this clock on (it falls
        at this clock's falling edge, so the edge that ends it is the first reset edge)."""
        await self._drop_strobes()
        self.dut.rst_n.value = 0
        for _ in range(clocks):
            self._model_reset_clock()
        await Timer(clocks * CLK_PERIOD, unit="ps")
        await self.release_reset()

    # -- time and pins --------------------------------------------------------------------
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

    async def idle_until(self, predicate, limit, what="the condition"):
        """Idle until predicate(model) holds in the clock the bench is at (the model runs
        ahead with the pins as they are); returns the clocks idled."""
        await self._drop_strobes()
        clocks = 0
        while not predicate(self.model):
            assert clocks < limit, f"clock {self.clock_index}: no {what} in {limit} clocks"
            self._model_clocks(1)
            clocks += 1
        if clocks:
            await Timer(clocks * CLK_PERIOD, unit="ps")
        return clocks

    def _drive_pins(self):
        self.dut.ch_a.value = self.pins.ch_a
        self.dut.ch_b.value = self.pins.ch_b
        self.dut.reset_btn.value = self.pins.reset_btn

    def set_pins(self, ch_a=None, ch_b=None, reset_btn=None):
        """The pins from this clock on (sampled at the edge that ends it)."""
        if ch_a is not None:
            self.pins.ch_a = ch_a & self.all_pairs
        if ch_b is not None:
            self.pins.ch_b = ch_b & self.all_pairs
        if reset_btn is not None:
            self.pins.reset_btn = reset_btn & self.all_pairs
        self._drive_pins()

    @staticmethod
    def _with(vector, pair, level):
        return vector & ~(1 << pair) | (level & 1) << pair

    def set_pair(self, pair, a=None, b=None, button=None):
        pins = self.pins
        self.set_pins(None if a is None else self._with(pins.ch_a, pair, a),
                      None if b is None else self._with(pins.ch_b, pair, b),
                      None if button is None else self._with(pins.reset_btn, pair, button))

    def set_contacts(self, pair, ok, mode):
        """Both channels of a pair at their OK (ok = 1) or demand (ok = 0) levels."""
        a, b = dm.ok_levels(mode)[0 if ok else 1]
        self.set_pair(pair, a, b)

    def pin(self, pair, channel):
        vector = (self.pins.ch_a, self.pins.ch_b, self.pins.reset_btn)[channel]
        return vector >> pair & 1

    # -- register port --------------------------------------------------------------------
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
        expected = self._model_clocks(1, dm.Access(addr, write, data or 0))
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

    async def set_prescale(self, value):
        await self.write16(dm.REG_PRESCALE_LO, value)

    async def configure(self, pair, enable=1, mode=0, manual=0, debounce=0, disc=4,
                        rst_min=2, rst_max=20):
        """Times first (each write returns the pair to WAIT_DEMAND), CONFIG last."""
        await self.write(dm.config_addr(pair, dm.CFG_DEBOUNCE), debounce)
        await self.write16(dm.config_addr(pair, dm.CFG_DISC_LO), disc)
        await self.write16(dm.config_addr(pair, dm.CFG_RST_MIN_LO), rst_min)
        await self.write16(dm.config_addr(pair, dm.CFG_RST_MAX_LO), rst_max)
        await self.write(dm.config_addr(pair), (dm.ENABLE if enable else 0)
                         | (dm.MODE if mode else 0) | (dm.START if manual else 0))

    async def state(self, pair):
        """STATE_p as read (checked against the model); returns the state field."""
        return await self.read(dm.status_addr(pair)) & 0x3

    async def wait_tick(self, offset=0):
        """Idle up to the clock `offset` clocks after the next tick clock (offset >= 0)."""
        await self.idle(self.model.clocks_to_tick() + offset)

    # -- checks ---------------------------------------------------------------------------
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

    def rises(self, name, pair, after, observed=True):
        """Clocks after `after` in which the output bit of a pair rose (design or model)."""
        changes = self.observed_changes(name) if observed else self.expected_changes(name)
        result = []
        previous = None
        for clock, value in changes:
            level = value >> pair & 1
            if previous == 0 and level == 1 and clock > after:
                result.append(clock)
            previous = level
        return result

    def falls(self, name, pair, after, observed=True):
        changes = self.observed_changes(name) if observed else self.expected_changes(name)
        result = []
        previous = None
        for clock, value in changes:
            level = value >> pair & 1
            if previous == 1 and level == 0 and clock > after:
                result.append(clock)
            previous = level
        return result

    async def check_outputs(self):
        """Every change of the three outputs since reset came in the model's clock with the
        model's value."""
        await self.idle(1)
        for name in OUTPUTS:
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
