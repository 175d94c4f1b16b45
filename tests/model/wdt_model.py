"""Model of overseer_wdt, written from the specification's Windowed watchdog chapter.

WatchdogDomain steps the wdt_clk domain one edge at a time (enable, prescaler, windows,
trip causes, warning, reset request, the strap, core_halted and bad-key synchronizers).
ClockMonitor steps the clock monitor one clk edge at a time (the synchronized toggle, ON,
the window timer and count, MON_COUNT, CLOCK). TimedModel places both on the two clocks:
start and service writes at clk edges become events acted on at the 4th wdt_clk edge after
them (the crossing takes them at the 3rd and hands them on from a flop), a bad key trips at
the 3rd, as the crossing table states, and reads of values that lag through the status
snapshot give the set of values the specification allows at that time; the clock monitor
is exact, as a simulation without metastability shows it. wdt_clk may change its period
or stop (set_wdt_clock, stop_wdt_clock). Constants are typed in from the specification;
package_mismatches() compares them with rtl/wdt/wdt_pkg.sv."""

import copy
import math
import re
from dataclasses import dataclass, replace
from pathlib import Path

from model.isa_model import load_package_constants
from model.reg_port import RegisterMap

PACKAGE_PATH = Path(__file__).resolve().parents[2] / "rtl" / "wdt" / "wdt_pkg.sv"

# Registers, keys and fixed figures as the specification gives them.
SPEC = {
    "WdtAddrWidth": 5,
    "RegId": 0x0, "RegCtrl": 0x1, "RegConfig": 0x2, "RegPrescale": 0x3,
    "RegClosedLo": 0x4, "RegClosedHi": 0x5, "RegOpenLo": 0x6, "RegOpenHi": 0x7,
    "RegWarnLo": 0x8, "RegWarnHi": 0x9, "RegKey": 0xA, "RegStatus": 0xB, "RegCause": 0xC,
    "RegCountLo": 0xD, "RegCountHi": 0xE,
    "WdtId": 0x57, "KeyFirst": 0x5A, "KeySecond": 0xA5,
    "CtrlEnableBit": 0, "CtrlLockBit": 1, "ConfigFreezeBit": 0,
    "StatusEnabledBit": 0, "StatusTrippedBit": 1, "StatusBusyBit": 2, "StatusWarnBit": 3,
    "StatusOpenBit": 4, "StatusFrozenBit": 5, "StatusArmedBit": 6, "StatusLockedBit": 7,
    "CauseEarlyBit": 0, "CauseLateBit": 1, "CauseBadKeyBit": 2,
    "ResetPulseCycles": 16,
}
globals().update(SPEC)

EARLY = 1 << CauseEarlyBit
LATE = 1 << CauseLateBit
BAD_KEY = 1 << CauseBadKeyBit
CLOCK = 1 << 3  # CAUSE[3], the clock monitor's
# The clock monitor's registers and the reset values of its settings.
REG_MON_CTRL, REG_MON_WIN_LO, REG_MON_WIN_HI = 0xF, 0x10, 0x11
REG_MON_MIN_LO, REG_MON_MIN_HI, REG_MON_MAX_LO, REG_MON_MAX_HI = 0x12, 0x13, 0x14, 0x15
REG_MON_CNT_LO, REG_MON_CNT_HI = 0x16, 0x17
MON_SETTINGS = {REG_MON_WIN_LO: ("window", 0), REG_MON_WIN_HI: ("window", 8),
                REG_MON_MIN_LO: ("low", 0), REG_MON_MIN_HI: ("low", 8),
                REG_MON_MAX_LO: ("high", 0), REG_MON_MAX_HI: ("high", 8)}
MON_DEFAULTS = {"window": 0xFFFF, "low": 1, "high": 0xFFFF}
COUNTABLE_MARGIN_PS = 1000  # T_wdt >= T_clk + 1 ns: the countable limit
# Start and service latency: acted on at the 4th wdt_clk edge after the clk edge ending the
# CTRL or second KEY write clock (the bad-key flag and the pins pass a sync_2ff instead and
# are used at the 3rd, in WatchdogDomain).
EVENT_EDGES = 4
# Snapshot lag and BUSY length, in (clk, wdt_clk) periods.
SNAPSHOT_LAG = (10, 6)
BUSY_MAX = (5, 6)
TRIP_COPY_EXTRA_CLK = 1


def package_mismatches(path=PACKAGE_PATH):
    """(name, specification value, package value) for every constant that differs."""
    source = re.sub(r"//[^\n]*", "", Path(path).read_text())
    found = load_package_constants(path)
    defaults = re.search(r"DefaultConfig\s*=\s*'\{([^}]*)\}", source)
    if defaults:
        for name, base, value in re.findall(r"(\w+)\s*:\s*\d*'([hdb])([0-9a-fA-F_]+)",
                                            defaults.group(1)):
            found[f"Default.{name}"] = int(value.replace("_", ""),
                                           {"h": 16, "d": 10, "b": 2}[base])
    expected = dict(SPEC)
    expected.update({"Default.freeze": DEFAULT_CONFIG.freeze,
                     "Default.prescale": DEFAULT_CONFIG.prescale,
                     "Default.closed_ticks": DEFAULT_CONFIG.closed,
                     "Default.open_ticks": DEFAULT_CONFIG.open,
                     "Default.warn_ticks": DEFAULT_CONFIG.warn})
    return [(name, value, found.get(name)) for name, value in expected.items()
            if found.get(name) != value]


@dataclass(frozen=True)
class Config:
    freeze: int = 0
    prescale: int = 0xFF
    closed: int = 0
    open: int = 1024
    warn: int = 0

    @property
    def open_ticks(self):
        """O = 0 is taken as O = 1."""
        return max(self.open, 1)


DEFAULT_CONFIG = Config()


@dataclass(frozen=True)
class EdgeState:
    """The watchdog domain after one wdt_clk edge (the flops' values in the clock that
    follows it)."""

    enabled: int = 0
    open_window: int = 0
    count: int = 0
    prescaler: int = 0
    tripped: int = 0
    cause: int = 0
    warn: int = 0
    reset_left: int = 0  # clocks of wdt_reset_req still to come, this one included
    frozen: int = 0
    config: Config = DEFAULT_CONFIG
    in_reset: int = 0

    @property
    def reset_req(self):
        return int(self.reset_left > 0)


def warn_level(state):
    config = state.config
    return int(state.enabled and state.open_window and config.warn != 0
               and config.open_ticks - state.count <= config.warn)


def window_start(state, config):
    started = replace(state, enabled=1, config=config, prescaler=0, count=0,
                      open_window=int(config.closed == 0))
    return replace(started, warn=warn_level(started))


class WatchdogDomain:
    """The wdt_clk domain, one edge at a time. Inputs of an edge: the pins' values at
    the edge (strap, core_halted, the clk-domain bad-key flag), which pass two flops
    before use, and the events that the handshake delivers at this edge."""

    def __init__(self):
        self.state = EdgeState(in_reset=1)
        self.strap_sync = [0, 0]
        self.halted_sync = [0, 0]
        self.bad_key_sync = [0, 0]

    def edge(self, strap, halted, bad_key_flag, events, wdt_reset, cross_reset):
        """events: list of ("start" | "service", Config). Returns the new state and the
        set of causes of this edge (0 when it did not trip)."""
        # The bad-key synchronizer's output before this edge: the crossings' reset, asserted
        # at once, clears the synchronizer at this edge, while the domain, on its own reset
        # taken one edge after the fall, may still run on at it and use that output.
        bad_key_out = self.bad_key_sync[1]
        if cross_reset:
            self.bad_key_sync = [0, 0]
        if wdt_reset:
            self.state = EdgeState(in_reset=1)
            self.strap_sync = [0, 0]
            self.halted_sync = [0, 0]
            return self.state
        before = replace(self.state, in_reset=0)
        strap_now, halted_now, bad_key_now = (self.strap_sync[1], self.halted_sync[1],
                                              bad_key_out)
        self.strap_sync = [strap, self.strap_sync[0]]
        self.halted_sync = [halted, self.halted_sync[0]]
        if not cross_reset:
            self.bad_key_sync = [bad_key_flag, self.bad_key_sync[0]]
        self.state = self._next(before, strap_now, halted_now, bad_key_now, events)
        return self.state

    @staticmethod
    def _next(before, strap, halted, bad_key, events):
        kinds = [kind for kind, _config in events]
        if not before.enabled:
            starts = [config for kind, config in events if kind == "start"]
            # A start event at the same edge as the strap enable brings its configuration.
            if starts:
                return window_start(before, starts[-1])
            if strap:
                return window_start(before, before.config)
            return before
        if before.tripped:
            return replace(before, reset_left=max(before.reset_left - 1, 0),
                           frozen=int(before.config.freeze and halted))
        config = before.config
        frozen = int(config.freeze and halted)
        service = "service" in kinds
        tick = not frozen and before.prescaler == config.prescale
        causes = 0
        if bad_key:
            causes |= BAD_KEY
        if service and not before.open_window:
            causes |= EARLY
        if (tick and before.open_window and before.count + 1 >= config.open_ticks
                and not (service and before.open_window)):
            causes |= LATE
        if causes:
            return replace(before, tripped=1, cause=causes, reset_left=ResetPulseCycles,
                           frozen=frozen)
        if service:
            service_config = [config for kind, config in events if kind == "service"][-1]
            started = window_start(before, service_config)
            return replace(started, frozen=int(service_config.freeze and halted))
        if frozen:
            return replace(before, frozen=1)
        after = replace(before, frozen=0, prescaler=0 if tick else before.prescaler + 1)
        if tick:
            count = before.count + 1
            if not before.open_window and count == config.closed:
                after = replace(after, open_window=1, count=0)
            else:
                after = replace(after, count=count)
        return replace(after, warn=warn_level(after))


class ClockMonitor:
    """The clock monitor in the clk domain, one clk edge at a time, from the chapter's
    state table; "the clock" is the one before the edge."""

    def __init__(self):
        self.reset()
        self.trip_time = None  # the clk edge that set CLOCK
        self.windows = []  # (time of the edge ending the window's last clock, n)

    def reset(self):
        self.on = 0
        self.timer = 0
        self.count = 0
        self.mon_count = 0
        self.clock = 0
        self.cnt_hi = 0
        self.toggle_stage1 = 0
        self.toggle_sync = 0
        self.toggle_prev = 0
        self.strap_stage1 = 0
        self.strap_sync = 0
        self.settings = dict(MON_DEFAULTS)
        self.trip_time = None

    def window_clocks(self):
        return max(self.settings["window"], 1)

    def edge(self, time, in_reset, toggle, strap, write=None):
        """The clk edge at `time`: toggle and strap are the pins' levels at it; write is
        (address, data) of a write in the clock that this edge ends, already judged
        against LOCK."""
        if in_reset:
            self.reset()
            return
        changed = self.toggle_sync ^ self.toggle_prev
        last = self.on and self.timer >= self.window_clocks() - 1
        count = self.count + changed
        if last:
            self.mon_count = count
            self.windows.append((time, count))
            if count < self.settings["low"] or count > self.settings["high"]:
                if not self.clock:
                    self.trip_time = time
                self.clock = 1
        if not self.on or last:
            self.timer, self.count = 0, 0
        else:
            self.timer += 1
            self.count += changed
        turn_on = self.strap_sync
        if write is not None:
            address, data = write
            if address == REG_MON_CTRL:
                turn_on |= data & 1
            elif address in MON_SETTINGS:
                name, shift = MON_SETTINGS[address]
                value = self.settings[name] & ~(0xFF << shift) | (data & 0xFF) << shift
                self.settings[name] = value
        self.on = int(self.on or turn_on)
        self.toggle_prev, self.toggle_sync, self.toggle_stage1 = (
            self.toggle_sync, self.toggle_stage1, toggle)
        self.strap_sync, self.strap_stage1 = self.strap_stage1, strap

    def read(self, address):
        if address == REG_MON_CTRL:
            return self.on
        if address == REG_MON_CNT_LO:
            return self.mon_count & 0xFF
        if address == REG_MON_CNT_HI:
            return self.cnt_hi
        name, shift = MON_SETTINGS[address]
        return self.settings[name] >> shift & 0xFF


def window_count_range(window, clk_period, wdt_period):
    """(floor(x), ceil(x)) for a steady wdt_clk, x = MW' x f_wdt / f_clk: the counts a
    window can give without metastability (the chapter's bounds, with it, are one beyond
    each)."""
    x = max(window, 1) * clk_period / wdt_period
    return math.floor(x), math.ceil(x)


class Ambiguous(AssertionError):
    """The test asked for a decision that the specification leaves to the crossing
    latency: a test-construction error, not a design failure."""


class TimedModel:
    """Both domains on their clocks. Times in ps; wdt_clk rising edge i at
    wdt_first + i x wdt_period. Register writes are given with the time of the clk edge
    that ends their strobe clock, reads with the time of the edge that starts it."""

    def __init__(self, clk_period, wdt_first, wdt_period, clk_first=None):
        self.clk_period = clk_period
        self.wdt_first = wdt_first
        self.wdt_period = wdt_period  # the longest running period so far, for the lag bounds
        # wdt_clk edges: (index of the first edge, its time, period or None once stopped).
        self.segments = [(0, wdt_first, wdt_period)]
        self.clk_first = clk_first  # the first clk rising edge: the monitor runs on it
        self.monitor = ClockMonitor()
        self.monitor_edges = 0  # clk edges stepped by the monitor
        self.monitor_writes = {}  # clk edge time -> (address, data)
        self.clk_reset_windows = []  # (first clk edge after the fall, first normal clk edge)
        self.toggle = []  # the clock toggle after wdt_clk edge i
        self.domain = WatchdogDomain()
        self.history = []  # EdgeState after edge i
        self.trip_causes = {}  # edge -> causes of a trip edge
        self.pending = {}  # edge -> events
        self.pins = {"strap": [(0, 0)], "halted": [(0, 0)]}  # (time, value), sorted
        self.bad_key_set = None  # time of the clk edge that set the flag
        self.wdt_reset_windows = []  # (first edge after the fall, first normal edge)
        self.cross_reset_windows = []
        self.clk_reset_release = 0  # time after which the clk domain runs
        self.map = RegisterMap(WdtAddrWidth)
        self._registers()
        self.reset_clk_domain()

    # -- time -----------------------------------------------------------------------------
    def edge_time(self, edge):
        """Time of wdt_clk rising edge `edge` (inf when the clock stops before it)."""
        for first, start, period in reversed(self.segments):
            if edge >= first:
                return math.inf if period is None else start + (edge - first) * period
        return self.wdt_first + edge * self.segments[0][2]

    def first_edge_after(self, time):
        """The number of wdt_clk edges at or before `time`."""
        if time < self.wdt_first:
            return 0
        for index in range(len(self.segments) - 1, -1, -1):
            first, start, period = self.segments[index]
            if time < start:
                continue
            if period is None:
                return first
            count = first + (time - start) // period + 1
            if index + 1 < len(self.segments):
                count = min(count, self.segments[index + 1][0])
            return count
        return 0

    def edge_index_at(self, time):
        """The index of the wdt_clk edge at exactly `time`, or None."""
        edge = self.first_edge_after(time) - 1
        return edge if edge >= 0 and self.edge_time(edge) == time else None

    def set_wdt_clock(self, first_edge, period):
        """wdt_clk runs again (or on) with `period` from the edge at `first_edge`; every
        earlier edge is kept."""
        self.segments.append((self.first_edge_after(first_edge - 1), first_edge, period))
        self.wdt_period = max(self.wdt_period, period)

    def stop_wdt_clock(self, time):
        """wdt_clk has no edge after `time`."""
        self.segments.append((self.first_edge_after(time), time, None))

    def acting_edge(self, time):
        """The wdt_clk edge that acts on a start or service sent at the clk edge at `time`."""
        return self.first_edge_after(time) + EVENT_EDGES - 1

    def lag(self, periods):
        clk, wdt = periods
        return clk * self.clk_period + wdt * self.wdt_period

    # -- watchdog domain -------------------------------------------------------------------
    @staticmethod
    def _pin_at(changes, time):
        value = 0
        for when, level in changes:
            if when < time:
                value = level
        return value

    @staticmethod
    def _inside(windows, time):
        return any(start < time < end for start, end in windows)

    def advance(self, time):
        """Step every wdt_clk edge at or before `time`."""
        while self.edge_time(len(self.history)) <= time:
            edge = len(self.history)
            when = self.edge_time(edge)
            flag = int(self.bad_key_set is not None and self.bad_key_set < when)
            before = self.domain.state
            state = self.domain.edge(
                self._pin_at(self.pins["strap"], when), self._pin_at(self.pins["halted"], when),
                flag, self.pending.pop(edge, []),
                self._inside(self.wdt_reset_windows, when),
                self._inside(self.cross_reset_windows, when))
            if state.tripped and not before.tripped and not state.in_reset:
                self.trip_causes[edge] = state.cause
            self.history.append(state)
            # The clock toggle: flips at every edge, 0 while the watchdog domain is in reset.
            previous = self.toggle[-1] if self.toggle else 0
            self.toggle.append(0 if self._inside(self.wdt_reset_windows, when)
                               else 1 - previous)

    def state_at(self, time):
        """State of the domain in the wdt_clk clock that contains `time`."""
        self.advance(time)
        edge = self.first_edge_after(time) - 1
        return self.history[edge] if edge >= 0 else EdgeState(in_reset=1)

    def snapshot_states(self, time):
        """States that a snapshot visible at `time` may carry: those of the edges at most
        10 clk + 6 wdt_clk periods (one more of each for the sampling) before it, counted
        in edges, so that a wdt_clk that has stopped leaves its last states."""
        self.advance(time)
        earliest = time - self.lag(SNAPSHOT_LAG) - self.clk_period - self.wdt_period
        clk_bound = time - (SNAPSHOT_LAG[0] + 1) * self.clk_period
        periods = SNAPSHOT_LAG[1] + 1
        edges = []
        edge = self.first_edge_after(time) - 1
        while edge >= 0 and self.edge_time(edge + periods) >= clk_bound:
            edges.append(edge)
            edge -= 1
        states = [self.history[edge] for edge in edges]
        if self.edge_time(periods - 1) >= clk_bound or not edges:
            states.append(EdgeState(in_reset=1))
        if earliest <= self.clk_reset_release + self.lag(SNAPSHOT_LAG):
            states.append(EdgeState(in_reset=1))  # the snapshot reads 0 after a reset
        for start, end in self.cross_reset_windows:
            if earliest <= end + self.lag(SNAPSHOT_LAG) and start <= time:
                states.append(EdgeState(in_reset=1))
        return states

    def deliver(self, kind, config, time):
        self.pending.setdefault(self.acting_edge(time), []).append((kind, config))

    def set_pin(self, name, value, time):
        self.pins[name].append((time, value))

    def expected_edges(self, field, until):
        """[(edge, value)] of every change of a watchdog-domain output up to `until`."""
        self.advance(until)
        changes = []
        previous = 0
        for edge, state in enumerate(self.history):
            value = getattr(state, field)
            if value != previous:
                changes.append((edge, value))
            previous = value
        return changes

    def trips_before(self, time):
        """Whether the watchdog trips by `time` if nothing else is written: the model is
        run ahead on a copy."""
        ahead = copy.deepcopy(self)
        ahead.advance(time)
        return bool(ahead.trip_causes)

    def trips(self):
        """{edge: causes} of every trip so far."""
        return dict(self.trip_causes)

    # -- resets ------------------------------------------------------------------------------
    def _release_edge_time(self, release):
        """Time of the first wdt_clk edge that runs normally after a reset pin rises at
        `release`: the reset is released at the 2nd edge after it."""
        return self.edge_time(self.first_edge_after(release) + 2)

    def _assert_edge_time(self, asserted):
        """Time of the first wdt_clk edge after a reset pin falls at `asserted`: the
        domain's reset is a flop of its clock, 1 from that edge, so the domain's flops take
        it from the next edge on (the crossings' copies assert at once)."""
        return self.edge_time(self.first_edge_after(asserted))

    def wdt_reset(self, asserted, released):
        end = self._release_edge_time(released)
        self.wdt_reset_windows.append((self._assert_edge_time(asserted), end))
        self.cross_reset_windows.append((asserted, end))
        self.clk_crossing_reset(released)

    def clk_reset(self, asserted, released):
        self.cross_reset_windows.append((asserted, self._release_edge_time(released)))
        if self.clk_first is not None:
            assert (self.monitor_edges == 0
                    or self.clk_edge_time(self.monitor_edges - 1) < asserted), (
                "the clock monitor was stepped past a reset it was not told of")
            first = self.clk_edges_at_or_before(released)  # index of the 1st edge after
            # From the 2nd clk edge after the fall, as in the watchdog domain.
            start = self.clk_edge_time(self.clk_edges_at_or_before(asserted))
            self.clk_reset_windows.append((start, self.clk_edge_time(first + 2)))
        self.clk_reset_release = released + 3 * self.clk_period
        self.reset_clk_domain()
        self.clk_crossing_reset(released)

    def clk_crossing_reset(self, released):
        self.armed = 0
        self.bad_key_set = None
        self.busy_sent = None

    # -- clock monitor (clk domain) -----------------------------------------------------------
    def clk_edge_time(self, index):
        return self.clk_first + index * self.clk_period

    def clk_edges_at_or_before(self, time):
        if time < self.clk_first:
            return 0
        return (time - self.clk_first) // self.clk_period + 1

    def toggle_at(self, time):
        """The clock toggle's level at `time` (never at a wdt_clk edge)."""
        self.advance(time)
        edge = self.first_edge_after(time) - 1
        return self.toggle[edge] if edge >= 0 else 0

    def advance_monitor(self, time):
        """Step the clock monitor over every clk edge at or before `time`."""
        if self.clk_first is None:
            return
        while self.clk_edge_time(self.monitor_edges) <= time:
            when = self.clk_edge_time(self.monitor_edges)
            self.monitor.edge(when, self._inside(self.clk_reset_windows, when),
                              self.toggle_at(when), self._pin_at(self.pins["strap"], when),
                              self.monitor_writes.pop(when, None))
            self.monitor_edges += 1

    def monitor_at(self, time):
        """The clock monitor in the clk clock that contains `time`."""
        self.advance_monitor(time)
        return self.monitor

    def clock_trip(self, time):
        return self.monitor_at(time).clock

    def _monitor_write(self, address, data):
        time = self._write_time
        if address != REG_MON_CTRL and self.locked:
            return
        assert self.clk_first is not None, "a clock-monitor write without clk_first"
        assert self.clk_edge_time(self.monitor_edges) <= time, "monitor write out of order"
        self.advance_monitor(time - 1)
        self.monitor_writes[time] = (address, data)

    def _monitor_read(self, address):
        monitor = self.monitor_at(self._read_time)
        return monitor.read(address)

    def _monitor_count_lo_effect(self):
        monitor = self.monitor_at(self._read_time)
        monitor.cnt_hi = monitor.mon_count >> 8

    # -- register domain -------------------------------------------------------------------
    def reset_clk_domain(self):
        self.regs = {RegConfig: 0, RegPrescale: 0xFF, RegClosedLo: 0, RegClosedHi: 0,
                     RegOpenLo: 0, RegOpenHi: 0x04, RegWarnLo: 0, RegWarnHi: 0}
        self.locked = 0
        self.armed = 0
        self.bad_key_set = None
        self.busy_sent = None  # time of the clk edge that sent the last start or service
        self.count_hi = {0}
        self._count_pairs = set()

    def register_config(self):
        regs = self.regs
        return Config(freeze=regs[RegConfig] & 1, prescale=regs[RegPrescale],
                      closed=regs[RegClosedLo] | regs[RegClosedHi] << 8,
                      open=regs[RegOpenLo] | regs[RegOpenHi] << 8,
                      warn=regs[RegWarnLo] | regs[RegWarnHi] << 8)

    def _decided(self, values, what):
        if len(values) != 1:
            raise Ambiguous(f"{what} is not settled at this time: {sorted(values)}")
        return next(iter(values))

    @property
    def busy(self):
        """(certainly busy until, possibly busy until) for the last start or service: busy
        until the watchdog domain acts on it, and at most 6 wdt_clk + 5 clk periods (or
        until the 6th wdt_clk edge after it, when wdt_clk slows down or stops)."""
        sent = self.busy_sent
        if sent is None:
            return None, None
        certain = self.edge_time(self.acting_edge(sent))
        possible = max(sent + self.lag(BUSY_MAX) + self.clk_period,
                       self.edge_time(self.first_edge_after(sent) + BUSY_MAX[1] - 1)
                       + (BUSY_MAX[0] + 1) * self.clk_period)
        return certain, possible

    def _busy_values(self, time):
        certain, possible = self.busy
        if certain is None or time > possible:
            return {0}
        if time <= certain:
            return {1}
        return {0, 1}

    def _send(self, kind, time):
        self.deliver(kind, self.register_config(), time)
        self.busy_sent = time

    def write(self, address, data, time):
        """A write whose strobe clock ends at the clk edge at `time`."""
        self.advance(time)
        self._write_time = time
        self.map.write(address, data)

    def read(self, address, time):
        """Set of values the read may return in the clock that starts at `time`; the
        read's side effect is applied."""
        self.advance(time)
        self._read_time = time
        values = self.map.read(address)
        return values if isinstance(values, set) else {values}

    def _lockable(self, address):
        def writer(data):
            if not self.locked:
                self.regs[address] = data & (1 if address == RegConfig else 0xFF)
        return writer

    def _ctrl_write(self, data):
        time = self._write_time
        if data >> CtrlLockBit & 1:
            self.locked = 1
        if data >> CtrlEnableBit & 1:
            start_window = time - self.clk_period
            enabled = self._decided({s.enabled for s in self.snapshot_states(start_window)},
                                    "STATUS.ENABLED at a CTRL write")
            busy = self._decided(self._busy_values(start_window), "BUSY at a CTRL write")
            if not enabled and not busy:
                self._send("start", time)

    def _key_write(self, data):
        time = self._write_time
        clock_start = time - self.clk_period
        if self.bad_key_set is not None:
            return
        states = self.snapshot_states(clock_start)
        ignore = self._decided({int(not s.enabled or s.tripped) for s in states},
                               "the snapshot's enabled and tripped at a KEY write")
        if ignore:
            return
        busy = self._decided(self._busy_values(clock_start), "BUSY at a KEY write")
        if busy:
            self._bad_key(time)
        elif not self.armed:
            if data == KeyFirst:
                self.armed = 1
            else:
                self._bad_key(time)
        else:
            self.armed = 0
            if data == KeySecond:
                self._send("service", time)
            else:
                self._bad_key(time)

    def _bad_key(self, time):
        self.armed = 0
        self.bad_key_set = time

    def _tripped_copy(self, time):
        """{(trip, CAUSE)} that the clk copies may show at `time`. They are set from the
        first snapshot after the clk domain's reset that shows the trip, and latched."""
        self.advance(time)
        since = self.clk_reset_release
        lag = self.lag(SNAPSHOT_LAG) + self.wdt_period + self.clk_period
        settle = lag + (TRIP_COPY_EXTRA_CLK + 1) * self.clk_period
        tripped = [edge for edge in range(len(self.history))
                   if self.history[edge].tripped and not self.history[edge].in_reset
                   and since - lag <= self.edge_time(edge) <= time]
        if not tripped:
            return {(0, 0)}
        cause = self.history[tripped[0]].cause
        visible = set(tripped)
        for edge in tripped:
            # A trip seen by a snapshot that arrived after the reset, and that lasted long
            # enough for one to carry it.
            start = max(self.edge_time(edge), since)
            last = self.first_edge_after(start + lag) - 1
            if start + settle <= time and all(e in visible for e in range(edge, last + 1)):
                return {(1, cause)}
        return {(0, 0), (1, cause)}

    def _status(self):
        time = self._read_time
        states = self.snapshot_states(time)
        values = set()
        for state in states:
            snap = (state.enabled << StatusEnabledBit | state.warn << StatusWarnBit
                    | state.open_window << StatusOpenBit | state.frozen << StatusFrozenBit)
            for tripped, _cause in self.trip_copies(time):
                for busy in self._busy_values(time):
                    values.add(snap | tripped << StatusTrippedBit | busy << StatusBusyBit
                               | self.armed << StatusArmedBit | self.locked << StatusLockedBit)
        return values

    def _count_lo(self):
        states = self.snapshot_states(self._read_time)
        return {state.count & 0xFF for state in states}

    def _count_lo_effect(self):
        states = self.snapshot_states(self._read_time)
        self._count_pairs = {(state.count & 0xFF, state.count >> 8) for state in states}
        self.count_hi = {high for _low, high in self._count_pairs}

    def count_read(self, low):
        """After a COUNT_LO read returned `low`: the values COUNT_HI may hold."""
        self.count_hi = {high for value, high in self._count_pairs if value == low}
        return self.count_hi

    def _registers(self):
        reg = self.map.register
        reg(RegId, reader=lambda: WdtId)
        reg(RegCtrl, reader=lambda: {s.enabled | self.locked << CtrlLockBit
                                     for s in self.snapshot_states(self._read_time)},
            writer=self._ctrl_write)
        for address in (RegConfig, RegPrescale, RegClosedLo, RegClosedHi, RegOpenLo, RegOpenHi,
                        RegWarnLo, RegWarnHi):
            reg(address, reader=lambda address=address: self.regs[address],
                writer=self._lockable(address))
        reg(RegKey, reader=lambda: 0, writer=self._key_write)
        reg(RegStatus, reader=self._status)
        reg(RegCause, reader=lambda: {cause for _t, cause in self.trip_copies(self._read_time)})
        reg(RegCountLo, reader=self._count_lo, read_effect=self._count_lo_effect)
        reg(RegCountHi, reader=lambda: set(self.count_hi))
        reg(REG_MON_CTRL, reader=lambda: self._monitor_read(REG_MON_CTRL),
            writer=lambda data: self._monitor_write(REG_MON_CTRL, data))
        for address in MON_SETTINGS:
            reg(address, reader=lambda address=address: self._monitor_read(address),
                writer=lambda data, address=address: self._monitor_write(address, data))
        reg(REG_MON_CNT_LO, reader=lambda: self._monitor_read(REG_MON_CNT_LO),
            read_effect=self._monitor_count_lo_effect)
        reg(REG_MON_CNT_HI, reader=lambda: self._monitor_read(REG_MON_CNT_HI))

    def trip_copies(self, time):
        """{(trip, CAUSE)} of the clk copy at `time`: the watchdog domain's through the
        snapshot, with CAUSE[3] and the trip from the clock monitor."""
        clock = self.clock_trip(time) if self.clk_first is not None else 0
        return {(tripped | clock, cause | clock * CLOCK)
                for tripped, cause in self._tripped_copy(time)}

    def trip_copy_values(self, time):
        return {tripped for tripped, _cause in self.trip_copies(time)}
