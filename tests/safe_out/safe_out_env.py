"""Bench environment for overseer_safe_out on its flat top: the clock, a register-port
master, a load model that drives the readback pins from the outputs, and the clock-level
model of tests/model.

Every input is driven at a falling edge of clk, except safe_req_n pulses shorter than a
clock, which step() places at a given offset from the rising edge that starts the clock.
In each clock the bench checks, in the read-only phase after driving, out_drive,
safe_state and reg_rdata (the addressed register in a read strobe, 0 otherwise) against
the model. The model is stepped over a rising edge once that edge has happened (at the
next falling edge), with the pins as they stood at it, so that between steps the model
holds the state of the clock last checked and a test may stop the clock and change pins
in it. idle() lets the simulator run free over a long stretch with an ideal load: the
readback pins follow out_drive at each of its changes, and every change of out_drive and
safe_state is compared with the model's clock by clock afterwards."""

import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange

from model import safe_out_model as sm
from model.reg_port import PortSample, check_clock

CLK_PERIOD = 27128  # ps, about 36.864 MHz
RESET_CLOCKS = 3
# The benches' parameter sets (OUTPUTS, SAFE_VALUE, FAULT_INPUTS); the first is the
# default, given without overrides.
PARAMETER_SETS = ((8, 0x00, 2), (3, 0b101, 1), (8, 0xA5, 8))


def now_ps():
    return int(round(get_sim_time("ps")))


def check_clock_values(model, pins, rdata, drive, safe, where):
    """One clock's outputs against the model in that clock: out_drive, safe_state, the
    port rules and the read data."""
    expected = model.out_drive(pins)
    assert drive == expected, (
        f"{where}: out_drive {drive:#04x}, model {expected:#04x} (out_q {model.out_q:#04x},"
        f" safe_req_n {pins.safe_req_n}, gate_rst {model.gate_rst(pins)})")
    assert safe == model.safe, f"{where}: safe_state {safe}, model {model.safe}"
    check_clock(PortSample(pins.addr, pins.wdata, pins.write, pins.read, rdata), where)
    if pins.read:
        value = model.read(pins.addr)
        assert rdata == value, (
            f"{where}: read of {pins.addr:#04x} gave {rdata:#04x}, model {value:#04x}")


class Load:
    """The loads at the outputs as the readback pins see them: a delay of `delay` clocks
    (0: the pin follows out_drive before the next edge), readback bits stuck on or off,
    and shorts: follows[i] = j makes readback bit i follow output j."""

    def __init__(self, delay=0, stuck_on=0, stuck_off=0, follows=None):
        self.delay = delay
        self.stuck_on = stuck_on
        self.stuck_off = stuck_off
        self.follows = dict(follows or {})

    def readback(self, history):
        drive = history[-1 - self.delay] if len(history) > self.delay else history[0]
        value = drive
        for bit, source in self.follows.items():
            value = value & ~(1 << bit) | (drive >> source & 1) << bit
        return (value | self.stuck_on) & ~self.stuck_off


class SafeOutEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.outputs = len(dut.out_drive)
        self.fault_inputs = len(dut.fault_in)
        self.safe_value = int(dut.SAFE_VALUE.value)
        parameters = (int(dut.OUTPUTS.value), self.safe_value, int(dut.FAULT_INPUTS.value))
        assert parameters[0] == self.outputs, f"OUTPUTS {parameters[0]}, {self.outputs} pins"
        assert parameters[2] == self.fault_inputs, (
            f"FAULT_INPUTS {parameters[2]}, {self.fault_inputs} pins")
        assert parameters in PARAMETER_SETS, f"no bench parameter set {parameters}"
        self.mask = (1 << self.outputs) - 1
        self.fault_mask = (1 << self.fault_inputs) - 1
        self.model = sm.SafeOutModel(self.outputs, self.safe_value, self.fault_inputs)
        self.pins = sm.Pins(rst_n=0, readback=self.safe_value)
        self.pulse_running = False  # a sub-clock safe_req_n pulse owns the pin
        self.load = Load()
        self.history = []  # out_drive of every clock, as the model expects it
        self.clock = None
        self.clocks = 0  # clocks stepped
        self.pending = None  # the pins of the last clock, for the edge that ends it
        self.record = None  # a list: (clock, out_drive) of every clock, when set
        self.checking = False  # off until the first edge in reset

    # -- bring-up ---------------------------------------------------------------------------
    async def start(self):
        """Reset from time 0, the clock started, the reset released; returns in the first
        clock after the release edge. A real fall of rst_n before the first clock edge
        clears both reset synchronizers' release flops whatever their random initial
        state: the gates force the outputs at once, the reset flops rise at the 1st edge
        and every flop takes the reset at the 2nd, which ends clock 0 (the first clock
        stepped); the model is checked from clock 1."""
        await Timer(2, unit="ps")  # out of a read-only phase left by a previous test
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.drive(self.pins)
        await Timer(1, unit="ns")
        self.start_clock()
        # Clock 0 is the clock after the 1st rising edge: a start of the clock from an
        # unknown level (gate level) is a falling edge of its own and must not count.
        await RisingEdge(self.dut.clk)
        await self.run(1)
        self.checking = True
        await self.run(RESET_CLOCKS)
        self.pins.rst_n = 1
        await self.run(3)  # the release edge is the 2nd after rst_n rises
        assert not self.model.rst(self.pins), "model still in reset"

    def start_clock(self):
        self.clock = Clock(self.dut.clk, CLK_PERIOD, unit="ps", impl="gpi")
        self.clock.start(start_high=False)

    def stop(self):
        if self.clock is not None:
            self.clock.stop()

    # -- one clock --------------------------------------------------------------------------
    def drive(self, pins):
        dut = self.dut
        dut.rst_n.value = pins.rst_n
        dut.readback.value = pins.readback & self.mask
        dut.wdt_trip.value = pins.wdt_trip
        dut.lockstep_error.value = pins.lockstep_error
        if not self.pulse_running:
            dut.safe_req_n.value = pins.safe_req_n
        dut.fault_in.value = pins.fault_in & self.fault_mask
        dut.reg_addr.value = pins.addr
        dut.reg_wdata.value = pins.wdata
        dut.reg_write.value = pins.write
        dut.reg_read.value = pins.read

    async def step(self, addr=None, wdata=None, write=0, read=0, pulse=None):
        """One clock: drives the pins at its falling edge, checks the outputs and the read
        data, steps the model over the edge that ends it. Returns the read data.
        pulse = (offset, width) in ps puts a low pulse on safe_req_n inside this clock,
        `offset` after the rising edge that starts it (the next rising edge, so a step
        with a pulse must follow a step or an idle())."""
        pulse_low_at_check = False
        if pulse is not None:
            offset, width = pulse
            half = CLK_PERIOD // 2
            assert 0 < offset and offset + width < CLK_PERIOD and width > 0, pulse
            assert half not in (offset, offset + width), "a pulse edge on the check point"
            assert self.pins.safe_req_n, "a pulse needs the pin high"
            await RisingEdge(self.dut.clk)
            pulse_low_at_check = offset < half < offset + width
            cocotb.start_soon(self._pulse(now_ps() + offset, width))
        await FallingEdge(self.dut.clk)
        self.apply_edge()
        pins = replace(self.pins, write=write, read=read,
                       addr=self.rng.randrange(32) if addr is None else addr,
                       wdata=self.rng.randrange(256) if wdata is None else wdata,
                       safe_req_fell=int(pulse is not None))
        check_pins = replace(pins, safe_req_n=0) if pulse_low_at_check else pins
        self.history.append(self.model.out_drive(pins))
        del self.history[:-8]
        pins.readback = self.load.readback(self.history)
        self.drive(pins)
        await ReadOnly()
        rdata = int(self.dut.reg_rdata.value)
        if self.checking:
            check_clock_values(self.model, check_pins, rdata, int(self.dut.out_drive.value),
                               int(self.dut.safe_state.value), f"clock {self.clocks}")
        if self.record is not None:
            self.record.append((self.clocks, int(self.dut.out_drive.value)))
        self.pending = pins
        self.clocks += 1
        return rdata

    async def _pulse(self, start, width):
        """safe_req_n low from `start` for `width` ps (absolute times)."""
        await Timer(start - now_ps(), unit="ps")
        self.pulse_running = True
        self.dut.safe_req_n.value = 0
        await Timer(width, unit="ps")
        self.dut.safe_req_n.value = 1
        self.pulse_running = False

    def apply_edge(self):
        """Steps the model over the edge that ended the last clock."""
        if self.pending is not None:
            self.model.edge(self.pending)
            self.pending = None

    async def run(self, clocks):
        for _ in range(clocks):
            await self.step()

    async def idle(self, clocks):
        """`clocks` clocks without strobes and with the pins as they are, the simulator
        running free: a load without delay (its readback follows out_drive at once), the model
        stepped (or skipped over quiet stretches) clock by clock afterwards, and every
        change of out_drive and safe_state compared with the model's clock. Ends in the
        read-only phase of the last clock, as step() does."""
        load = self.load
        assert load.delay == 0, "idle() needs a load without delay"
        dut = self.dut
        await FallingEdge(dut.clk)
        self.apply_edge()
        start = now_ps()  # the falling edge of the first idle clock
        pins = replace(self.pins, write=0, read=0, addr=0, wdata=0, safe_req_fell=0)
        changes = {"out_drive": [], "safe_state": []}

        async def follow(name):
            signal = getattr(dut, name)
            while True:
                await ValueChange(signal)
                value = int(signal.value)
                changes[name].append((now_ps(), value))
                if name == "out_drive":
                    dut.readback.value = load.readback([value]) & self.mask

        pins.readback = load.readback([self.model.out_drive(pins)])
        self.drive(pins)
        watchers = [cocotb.start_soon(follow(name)) for name in changes]
        if clocks > 1:
            await Timer((clocks - 1) * CLK_PERIOD - CLK_PERIOD // 4, unit="ps")
            await FallingEdge(dut.clk)  # the last idle clock
        for watcher in watchers:
            watcher.cancel()
        # The model over the same clocks: clock i of the stretch has its falling edge at
        # start + i x CLK_PERIOD; a change after the rising edge that starts clock i is
        # out_drive or safe_state in clock i.
        def clock_of(time):
            return (time - start + CLK_PERIOD // 2) // CLK_PERIOD

        expected = {"out_drive": [], "safe_state": []}
        model = self.model
        last = {"out_drive": model.out_drive(pins), "safe_state": model.safe}
        index = 0
        while index < clocks:
            pins.readback = load.readback([model.out_drive(pins)])
            for name, value in (("out_drive", model.out_drive(pins)),
                                ("safe_state", model.safe)):
                if value != last[name]:
                    expected[name].append((index, value))
                    last[name] = value
            if index == clocks - 1:
                break
            quiet = model.quiet_clocks(pins)
            if quiet >= 2:
                jump = min(quiet, clocks - 1 - index)
                model.skip(jump)
                index += jump
            else:
                model.edge(pins)
                index += 1
        observed = {}
        for name in changes:
            observed[name] = [(clock_of(time), value) for time, value in changes[name]]
            assert observed[name] == expected[name], (
                f"idle of {clocks} clocks from clock {self.clocks}: {name} changes "
                f"(clock, value) {observed[name][:8]}, model {expected[name][:8]}")
        await ReadOnly()
        assert int(dut.out_drive.value) == model.out_drive(pins), "out_drive after idle()"
        assert int(dut.safe_state.value) == model.safe, "safe_state after idle()"
        self.history = [model.out_drive(pins)]
        self.pending = pins
        self.clocks += clocks
        return observed

    async def write(self, address, data):
        await self.step(address, data, write=1)

    async def read(self, address):
        return await self.step(address, read=1)

    # -- pins -----------------------------------------------------------------------------------
    def set_pin(self, name, value):
        """A pin level from the next clock on."""
        setattr(self.pins, name, value)

    def set_pin_now(self, name, value):
        """A pin changed at once, in the current clock (with the clock stopped): also for
        the edge that ends it. rst_n low clears the reset synchronizers' release flops
        at once; safe_req_n low sets the capture flop at once."""
        setattr(self.pins, name, value)
        if self.pending is not None:
            setattr(self.pending, name, value)
        getattr(self.dut, name).value = value
        if name == "rst_n" and not value:
            self.model.release_meta = 0
        if name == "safe_req_n" and not value:
            if self.pending is not None:
                self.pending.safe_req_fell = 1
            else:
                self.model.pin_fell()

    # -- sequences ------------------------------------------------------------------------------
    async def configure(self, settle=None, width=None, period=None, tp_enable=None,
                        prescale=None):
        """Configuration writes (taken only in the safe state)."""
        for value, low in ((settle, sm.REG_SETTLE_LO), (width, sm.REG_WIDTH_LO),
                           (period, sm.REG_PERIOD_LO), (prescale, sm.REG_PRESCALE_LO)):
            if value is not None:
                await self.write(low, value & 0xFF)
                await self.write(low + 1, value >> 8)
        if tp_enable is not None:
            await self.write(sm.REG_TP_ENABLE, tp_enable)

    async def unlock(self, expect=True):
        """The two key bytes; waits for SETTLED first. Checks the result."""
        await self.wait_settled()
        await self.write(sm.REG_KEY, sm.UnlockFirst)
        await self.write(sm.REG_KEY, sm.UnlockSecond)
        if expect is not None:
            status = await self.read(sm.REG_STATUS)
            assert bool(status & sm.STATUS_SAFE) != expect, f"STATUS {status:#04x} after unlock"

    async def wait_settled(self, limit=70000):
        for _ in range(limit):
            if self.model.settled():
                return
            left = (self.model.settle * self.model.tick_clocks()
                    - self.model.settle_ticks * self.model.tick_clocks()
                    - self.model.settle_prescale)
            if left > 64 and self.load.delay == 0:
                await self.idle(left - 8)
                continue
            await self.step()
        raise AssertionError("the settle timer did not run out")

    async def wait_for(self, condition, limit, what):
        """Steps until condition() holds in the model before a clock; returns the clocks."""
        for count in range(limit):
            if condition():
                return count
            await self.step()
        raise AssertionError(f"no {what} within {limit} clocks")

    async def enter_safe(self):
        """A watchdog-trip pulse of four clocks: the safe state, the pin idle again and its
        cause no longer active."""
        self.set_pin("wdt_trip", 1)
        await self.run(4)
        self.set_pin("wdt_trip", 0)
        await self.run(3)
        assert self.model.safe, "no safe state after a watchdog trip"

    async def command(self, value):
        await self.write(sm.REG_COMMAND, value)

    async def software_request(self, data=sm.REQUEST_BIT):
        await self.write(sm.REG_SAFE_REQUEST, data)

    async def read_all(self):
        """Every address once (each read checked against the model); returns the values."""
        return {address: await self.read(address) for address in range(32)}

    async def reset(self, clocks=2):
        """rst_n low for `clocks` clocks in operation, then the release."""
        self.pins.rst_n = 0
        await self.run(clocks)
        self.pins.rst_n = 1
        await self.run(3)
