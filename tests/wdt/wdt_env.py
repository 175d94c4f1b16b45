"""Bench environment for overseer_wdt: the two clocks, both resets, a register-port
master, monitors of the watchdog-domain outputs and of trip, and the timed model of
tests/model (its clock monitor on the bench's clk edges).

Every clk edge falls on an even picosecond and every wdt_clk edge on an odd one, so no
two edges of the two clocks ever coincide and the crossing latency is the one the
specification states without metastability; a change of the wdt_clk period keeps that
(change_wdt_clock). Inputs are driven at clk falling edges."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange

from model import wdt_model as wm
from model.reg_port import PortSample, check_clock

CLK_PERIOD = 27128  # ps, about 36.864 MHz; half a period is a multiple of 2
CLK_START = 4000
RESET_CLOCKS = 4
OUTPUTS = ("wdt_trip", "wdt_reset_req", "wdt_warn")
FIELDS = {"wdt_trip": "tripped", "wdt_reset_req": "reset_req", "wdt_warn": "warn"}


def now_ps():
    return int(round(get_sim_time("ps")))


def wdt_period_for(ratio):
    """A wdt_clk period of about CLK_PERIOD x ratio, a multiple of 4 ps."""
    return max(4, 4 * round(CLK_PERIOD * ratio / 4))


class WdtEnv:
    def __init__(self, dut, wdt_period, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.wdt_period = wdt_period
        self.model = None
        self.changes = {name: [] for name in OUTPUTS + ("trip",)}
        self.clocks = []
        self.wdt_clock = None
        self.monitors = []

    # -- bring-up ----------------------------------------------------------------------------
    async def start(self, strap=0, phase=None):
        """Both resets from time 0, both clocks started, both resets released; returns
        with the model on the clock grid and the watchdog domain out of reset."""
        dut = self.dut
        await Timer(2, unit="ps")  # out of a read-only phase left by a previous bench
        self.drive_inputs(strap)
        dut.rst_n.value = 1
        dut.wdt_rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        dut.wdt_rst_n.value = 0
        await Timer(CLK_START - 1000, unit="ps")
        if phase is None:
            phase = self.rng.randrange(self.wdt_period // 2)
        # An odd start time puts every wdt_clk edge on an odd picosecond.
        wdt_start = now_ps() + 2 * phase + 1
        self.clocks.append(Clock(dut.clk, CLK_PERIOD, unit="ps", impl="gpi"))
        self.clocks[-1].start(start_high=False)
        self.clk_first = now_ps() + CLK_PERIOD // 2
        await Timer(wdt_start - now_ps(), unit="ps")
        self.wdt_clock = Clock(dut.wdt_clk, self.wdt_period, unit="ps", impl="gpi")
        self.clocks.append(self.wdt_clock)
        self.wdt_clock.start(start_high=False)
        wdt_first = now_ps() + self.wdt_period // 2
        self.model = wm.TimedModel(CLK_PERIOD, wdt_first, self.wdt_period,
                                   clk_first=self.clk_first)
        self.model.set_pin("strap", strap, 0)
        await RisingEdge(dut.wdt_clk)
        assert now_ps() == wdt_first, f"wdt_clk edge at {now_ps()}, expected {wdt_first}"
        self.start_monitors()
        await self.clocks_wait(RESET_CLOCKS + self.wdt_clocks_in_clk(RESET_CLOCKS))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.wdt_rst_n.value = 1
        release = now_ps()
        self.model.clk_reset(0, release)
        self.model.wdt_reset(0, release)
        await self.settle()

    def drive_inputs(self, strap):
        """Every input but the clocks and resets at its idle value."""
        for name in ("reg_addr", "reg_wdata", "reg_write", "reg_read", "core_halted"):
            getattr(self.dut, name).value = 0
        self.dut.enable_strap.value = strap

    def start_monitors(self):
        """Monitors of the outputs, started before the resets are released."""
        for name in OUTPUTS + ("trip",):
            self.monitors.append(cocotb.start_soon(self._monitor(name)))

    def stop(self):
        """Stop the clocks and monitors, so that a new WdtEnv may start."""
        for task in self.monitors:
            task.cancel()
        for clock in self.clocks:
            clock.stop()

    def wdt_clocks_in_clk(self, wdt_clocks):
        return -(-wdt_clocks * self.wdt_period // CLK_PERIOD)

    async def _monitor(self, name):
        signal = getattr(self.dut, name)
        while True:
            await ValueChange(signal)
            self.changes[name].append((now_ps(), int(signal.value)))

    # -- time ---------------------------------------------------------------------------------
    async def clocks_wait(self, count):
        """Let `count` clk periods pass without waking on each clock; ends at a falling
        edge."""
        await FallingEdge(self.dut.clk)
        if count > 1:
            await Timer((count - 1) * CLK_PERIOD, unit="ps")
            await FallingEdge(self.dut.clk)

    async def wait_until(self, time):
        if time > now_ps():
            await Timer(time - now_ps(), unit="ps")

    async def settle(self):
        """Long enough for any start, service or trip to show in every register."""
        model = self.model
        await self.wait_until(now_ps() + model.lag(wm.BUSY_MAX) + model.lag(wm.SNAPSHOT_LAG)
                              + 6 * CLK_PERIOD + 3 * self.wdt_period)
        await FallingEdge(self.dut.clk)

    def clk_rise_near(self, time):
        """The clk rising edge nearest to `time`."""
        index = round((time - self.clk_first) / CLK_PERIOD)
        return self.clk_first + index * CLK_PERIOD

    # -- register port -------------------------------------------------------------------------
    async def access(self, address, data=None, end_at=None):
        """One write (data given) or read, at the next clock or in the clock that ends at
        the clk edge `end_at`. Returns the read value, checked against the model."""
        dut = self.dut
        if end_at is not None:
            await self.wait_until(end_at - CLK_PERIOD // 2 - 1)
        await FallingEdge(dut.clk)
        dut.reg_addr.value = address
        dut.reg_wdata.value = data if data is not None else self.rng.randrange(256)
        dut.reg_write.value = int(data is not None)
        dut.reg_read.value = int(data is None)
        await ReadOnly()
        value = int(dut.reg_rdata.value)
        await RisingEdge(dut.clk)
        end = now_ps()
        assert end_at is None or end == end_at, f"access ended at {end}, wanted {end_at}"
        # Strobes drop just after the edge (2 ps: clk edges are even, wdt_clk edges odd), so
        # that the next access may start at the next falling edge.
        await Timer(2, unit="ps")
        dut.reg_write.value = 0
        dut.reg_read.value = 0
        dut.reg_wdata.value = self.rng.randrange(256)
        await ReadOnly()
        check_clock(PortSample(int(dut.reg_addr.value), 0, 0, 0, int(dut.reg_rdata.value)),
                    "clock after an access")
        if data is not None:
            self.model.write(address, data, end)
            return None
        allowed = self.model.read(address, end - CLK_PERIOD)
        assert value in allowed, (
            f"read of {address:#x} at {end} ps: {value:#04x}, model allows "
            f"{sorted(hex(v) for v in allowed)}")
        if address == wm.RegCountLo:
            self.model.count_read(value)
        return value

    async def write(self, address, data, end_at=None):
        await self.access(address, data, end_at)

    async def read(self, address):
        return await self.access(address)

    async def configure(self, config):
        for address, value in config_bytes(config):
            await self.write(address, value)

    async def enable(self):
        await self.write(wm.RegCtrl, 1 << wm.CtrlEnableBit)
        return self.model.acting_edge(now_ps() - 2)

    async def service(self, end_at=None, first=wm.KeyFirst, second=wm.KeySecond):
        """The two key bytes in two consecutive clocks; the second ends at `end_at`."""
        await self.write(wm.RegKey, first, None if end_at is None else end_at - CLK_PERIOD)
        await self.write(wm.RegKey, second, end_at)
        return self.model.acting_edge(now_ps() - 2)

    def earliest_key_end(self):
        """The first clk edge at which a KEY write is judged with BUSY known to be 0."""
        possible = self.model.busy[1]
        floor = now_ps() + 3 * CLK_PERIOD
        if possible is not None:
            floor = max(floor, possible + 2 * CLK_PERIOD)
        return self.clk_rise_near(floor) + CLK_PERIOD

    def service_end_for(self, acting_edge):
        """A clk edge to end the second key byte on so that the watchdog acts on the
        service at (or as near as the clk allows to) `acting_edge`."""
        model = self.model
        target = model.edge_time(acting_edge - wm.EVENT_EDGES) + self.wdt_period // 2
        return max(self.clk_rise_near(target), self.earliest_key_end())

    async def service_acting_at(self, edge):
        """A service whose second key byte ends at the clk edge that makes the watchdog
        act on it at exactly wdt_clk edge `edge` (needs a wdt_clk period longer than the
        clk period)."""
        model = self.model
        end = self.clk_rise_near(model.edge_time(edge - wm.EVENT_EDGES))
        if end < model.edge_time(edge - wm.EVENT_EDGES):
            end += CLK_PERIOD
        assert model.acting_edge(end) == edge and end >= self.earliest_key_end(), (
            f"test set-up: no clk edge makes a service act at wdt_clk edge {edge}")
        return await self.service(end)

    async def service_at_ticks(self, window_start, ticks, prescale, frozen=0):
        """A service that the watchdog acts on in the middle of the tick interval after
        `ticks` ticks of the window that started at edge `window_start`; checks that the
        clocks allowed it to land there. Returns the acting edge."""
        edge = window_start + ticks * (prescale + 1) + (prescale + 2) // 2
        end = self.service_end_for(edge)
        acting = await self.service(end)
        landed = (acting - 1 - window_start) // (prescale + 1)
        assert frozen or landed == ticks, (
            f"test set-up: service meant after {ticks} ticks lands after {landed}")
        return acting

    # -- pins ------------------------------------------------------------------------------------
    async def set_pin(self, name, value):
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = value
        self.model.set_pin({"enable_strap": "strap", "core_halted": "halted"}[name], value,
                           now_ps())

    async def reset_domain(self, domain, clocks=RESET_CLOCKS):
        """Pulse rst_n ("clk") or wdt_rst_n ("wdt") in operation."""
        pin = self.dut.rst_n if domain == "clk" else self.dut.wdt_rst_n
        await FallingEdge(self.dut.clk)
        pin.value = 0
        asserted = now_ps()
        if domain == "clk":
            await self.clocks_wait(clocks)
        else:
            await self.wait_until(now_ps() + clocks * self.wdt_period)
            await FallingEdge(self.dut.clk)
        pin.value = 1
        released = now_ps()
        if domain == "clk":
            self.model.clk_reset(asserted, released)
        else:
            self.model.wdt_reset(asserted, released)

    # -- checks ----------------------------------------------------------------------------------
    def observed_edges(self, name):
        changes = []
        previous = 0
        for time, value in self.changes[name]:
            edge = self.model.edge_index_at(time)
            assert edge is not None, f"{name} changed off a wdt_clk edge at {time}"
            if time < self.model.edge_time(0) or value == previous:
                continue
            changes.append((edge, value))
            previous = value
        return changes

    def trip_rises(self):
        """Times at which the trip pin rose."""
        rises, previous = [], 0
        for time, value in self.changes["trip"]:
            if value and not previous:
                rises.append(time)
            previous = value
        return rises

    async def change_wdt_clock(self, period):
        """wdt_clk stops (period None) at its next falling edge, or goes on with `period`
        ps (a multiple of 4, so that its rising edges stay on odd picoseconds): from its
        next falling edge, or at once when it is stopped. Returns the time of the last
        rising edge before the change."""
        dut = self.dut
        assert period is None or period % 4 == 0, period
        if self.wdt_clock is not None:
            await FallingEdge(dut.wdt_clk)
            self.wdt_clock.stop()
            self.clocks.remove(self.wdt_clock)
            self.wdt_clock = None
        else:
            await Timer(1, unit="ps")  # out of a read-only phase
            if now_ps() % 2 == 0:
                await Timer(1, unit="ps")  # a restart on an odd picosecond
        start = now_ps()
        last = self.model.edge_time(self.model.first_edge_after(start) - 1)
        if period is None:
            self.model.stop_wdt_clock(start)
        else:
            self.wdt_clock = Clock(dut.wdt_clk, period, unit="ps", impl="gpi")
            self.clocks.append(self.wdt_clock)
            self.wdt_clock.start(start_high=False)
            self.model.set_wdt_clock(start + period // 2, period)
            self.wdt_period = period
        return last

    def check_outputs(self):
        """wdt_trip, wdt_reset_req and wdt_warn changed at exactly the model's edges, and
        the clk copy of the trip flag is a value the model allows now."""
        until = now_ps()
        for name in OUTPUTS:
            expected = self.model.expected_edges(FIELDS[name], until)
            observed = self.observed_edges(name)
            assert observed == expected, (
                f"{name} changes (wdt_clk edge, value): design {observed}, model {expected}")
        trip = int(self.dut.trip.value)
        allowed = self.model.trip_copy_values(until)
        assert trip in allowed, f"trip pin {trip} at {until}, model allows {allowed}"

    async def check_registers(self):
        """STATUS and CAUSE against the model (after settle(), so that both are decided)."""
        status = await self.read(wm.RegStatus)
        cause = await self.read(wm.RegCause)
        self.check_outputs()
        return status, cause

    def trips(self):
        return self.model.trips()


def config_bytes(config):
    return [
        (wm.RegConfig, config.freeze), (wm.RegPrescale, config.prescale),
        (wm.RegClosedLo, config.closed & 0xFF), (wm.RegClosedHi, config.closed >> 8),
        (wm.RegOpenLo, config.open & 0xFF), (wm.RegOpenHi, config.open >> 8),
        (wm.RegWarnLo, config.warn & 0xFF), (wm.RegWarnHi, config.warn >> 8),
    ]
