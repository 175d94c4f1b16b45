"""Bench environment for lockstep_cmp on its flat top: the clock, the three reset pins,
the two data sides and the register port driven clock by clock, and every output
compared with the clock-level model of tests/model in every clock.

Inputs for clock c are driven at its falling edge and hold until the next one, so the
value at the edge ending clock c is the one driven; outputs are read after the drive, in
the same clock, where the register port's read data is valid. A reset pin may instead fall
at a chosen time inside a clock, a side's word may change just after the rising edge that
starts the clock (as a flop's output does), and EdgeOnlyMonitor fails a test as soon as a
watched signal changes other than in the time step of a rising edge of clk."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange

from model import lockstep_model as lm
from model.reg_port import PortSample, check_clock

CLOCK_PS = 27126
# A side's word driven at_rise changes this long after the rising edge, as a flop output.
CLOCK_TO_OUTPUT_PS = 1


def now_ps():
    return int(round(get_sim_time("ps")))


def bench_widths():
    return [int(width) for width in os.environ["LOCKSTEP_WIDTHS"].split(",")]


def bench_delay():
    return int(os.environ["LOCKSTEP_DELAY"])


class CmpEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = lm.LockstepCmpModel(bench_widths(), bench_delay())
        self.total = self.model.total
        self.delay = self.model.delay
        self.clock_index = 0
        self.pins = {"rst_n": 0, "master_rst_n": 0, "shadow_rst_n": 0}
        # Master words of the last clocks, so that the shadow may repeat them DELAY later.
        self.master_history = []
        self.log = []  # ClockOutputs per clock, as checked
        # Writes to planted-fault nets, applied with the inputs of the next clock.
        self.pending = []

    async def start(self):
        """Every reset pin low with a real falling edge before the first clock edge, so
        that the reset conditioners' release flops are cleared whatever their initial
        state, and a rising edge of clk with the pins low before the first modelled clock:
        a conditioned reset is a flop of clk, 1 from the first edge after its pin falls,
        so the model's first clock is one in which every conditioned reset is 1."""
        dut = self.dut
        self.drive_port(0, 0, 0, 0)
        dut.master_data.value = 0
        dut.shadow_data.value = 0
        for level in (1, 0):
            for name in self.pins:
                getattr(dut, name).value = level
            await Timer(1, unit="ns")
        Clock(dut.clk, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
        await RisingEdge(dut.clk)
        await self.idle(4)

    def drive_port(self, write, read, addr, wdata):
        dut = self.dut
        dut.reg_write.value = write
        dut.reg_read.value = read
        dut.reg_addr.value = addr
        dut.reg_wdata.value = wdata

    def word(self):
        return self.rng.getrandbits(self.total)

    def lagged_master(self):
        """The master word of DELAY clocks ago (random before there is one)."""
        if len(self.master_history) >= self.delay:
            return self.master_history[-self.delay]
        return self.word()

    async def clock(self, master=None, shadow=None, write=0, read=0, addr=0, wdata=0,
                    falls=None, at_rise=(), **pins):
        """One clock. master: the master word (default random); shadow: the shadow word
        (default the master word of DELAY clocks ago, i.e. no difference). falls: reset
        pins that fall inside this clock, each at its time in ps after the rising edge
        that starts it (0 < time < CLOCK_PS), instead of at the falling edge; the model
        takes them low at the edge that ends the clock. at_rise: the sides ("master",
        "shadow") whose word of this clock is driven CLOCK_TO_OUTPUT_PS after the rising
        edge that starts the clock instead of at its falling edge; it holds at the edge
        that ends the clock either way. Returns the checked outputs of this clock."""
        dut = self.dut
        self.pins.update(pins)
        falls = falls or {}
        for name, at_ps in falls.items():
            if not 0 < at_ps < CLOCK_PS:
                raise ValueError(f"{name} falls {at_ps} ps into the clock")
            self.pins[name] = 0
            cocotb.start_soon(self._fall_at(name, at_ps))
        if master is None:
            master = self.word()
        if shadow is None:
            shadow = self.lagged_master()
        words = {"master": master, "shadow": shadow}
        for side in at_rise:
            cocotb.start_soon(self._drive_at(f"{side}_data", words[side], CLOCK_TO_OUTPUT_PS))
        await FallingEdge(dut.clk)
        for action in self.pending:
            action()
        self.pending.clear()
        for name, level in self.pins.items():
            if name not in falls:
                getattr(dut, name).value = level
        for side, word in words.items():
            if side not in at_rise:
                getattr(dut, f"{side}_data").value = word
        self.drive_port(write, read, addr, wdata)
        await ReadOnly()
        expected = self.model.clock(master_data=master, shadow_data=shadow, write=write,
                                    read=read, addr=addr, wdata=wdata, **self.pins)
        where = f"clock {self.clock_index}"
        rdata = int(dut.reg_rdata.value)
        check_clock(PortSample(addr, wdata, write, read, rdata), where)
        if expected.rdata is not None:
            assert rdata == expected.rdata, (
                f"{where}: read of {addr:#x} gives {rdata:#04x}, model {expected.rdata:#04x}")
        for name in ("lockstep_error", "selftest_error"):
            modelled = getattr(expected, name)
            actual = int(getattr(dut, name).value)
            if modelled is not None:
                assert actual == modelled, f"{where}: {name} = {actual}, model {modelled}"
        self.master_history = self.master_history[-self.delay:] + [master]
        self.clock_index += 1
        self.log.append(expected)
        return expected

    async def _fall_at(self, name, at_ps):
        await self._drive_at(name, 0, at_ps)

    async def _drive_at(self, name, value, at_ps):
        """name set to value at_ps after the next rising edge of clk (the one that starts
        the clock being driven)."""
        await RisingEdge(self.dut.clk)
        await Timer(at_ps, unit="ps")
        getattr(self.dut, name).value = value

    async def idle(self, clocks, **kwargs):
        for _ in range(clocks):
            await self.clock(**kwargs)

    async def read(self, addr, **kwargs):
        """A read strobe; returns the value read (already checked against the model)."""
        await self.clock(read=1, addr=addr, **kwargs)
        return int(self.dut.reg_rdata.value)

    async def write(self, addr, wdata, **kwargs):
        return await self.clock(write=1, addr=addr, wdata=wdata, **kwargs)

    async def status(self, **kwargs):
        return await self.read(lm.REG_STATUS, **kwargs)

    async def release(self, order=("rst_n", "master_rst_n", "shadow_rst_n"), gaps=(0, 0)):
        """Release the reset pins in the given order with gaps clocks between them."""
        self.pins[order[0]] = 1
        for name, gap in zip(order[1:], gaps):
            await self.idle(gap)
            self.pins[name] = 1

    async def reset_all(self, clocks=3):
        for name in self.pins:
            self.pins[name] = 0
        await self.idle(clocks)

    def reset_pending(self):
        """A reset pin was low in one of the last two clocks: its conditioned reset may be
        still to come (a plain reset_sync asserts in the clock after the fall) or still
        on, so COMPARING will fall or stay 0."""
        model = self.model
        return not all(all(conditioner.history) for conditioner in
                       (model.cmp_reset, model.master_reset, model.shadow_reset))

    async def until_comparing(self, limit=64):
        """Clocks of STATUS reads until COMPARING = 1 with no reset pending: after a reset
        pulse, the comparison that follows it."""
        for _ in range(limit):
            if await self.status() & lm.STATUS_COMPARING and not self.reset_pending():
                return
        raise AssertionError("COMPARING never rose")


class EdgeOnlyMonitor:
    """Watches signals continuously: a change that is not in the time step of a rising
    edge of clk fails the test at once. The clock is the bench's, of period CLOCK_PS, so
    the rising edges are those at a whole number of periods from the first one seen.
    Signals that also follow the bench's own drives (the register port's read data
    follows reg_addr and reg_read, driven at the falling edge) may change at the falling
    edge as well."""

    def __init__(self, dut, signals, driven=()):
        self.dut = dut
        self.first_rise = None
        self.changes = {name: 0 for name in signals}
        self.driven = set(driven)
        self.tasks = [cocotb.start_soon(self._rises())]
        self.tasks += [cocotb.start_soon(self._watch(name, handle))
                       for name, handle in signals.items()]

    async def _rises(self):
        await RisingEdge(self.dut.clk)
        self.first_rise = now_ps()

    async def _watch(self, name, handle):
        while True:
            await ValueChange(handle)
            if self.first_rise is None:
                continue
            offset = (now_ps() - self.first_rise) % CLOCK_PS
            allowed = (0, CLOCK_PS // 2) if name in self.driven else (0,)
            if offset not in allowed:
                raise AssertionError(
                    f"{name} changed to {handle.value} at {now_ps()} ps, {offset} ps after "
                    "the last rising edge of clk")
            self.changes[name] += 1

    def stop(self):
        for task in self.tasks:
            task.cancel()
