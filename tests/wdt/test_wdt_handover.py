"""overseer_wdt: rst_n alone falling inside the wdt_clk clock in which a start or a service
is handed to wdt_core (Windowed watchdog, Crossings and latency and Resets; Companion
blocks, cdc_handshake). The crossing takes the event at the 3rd wdt_clk edge after the clk
edge that ends the CTRL or second KEY write clock and hands it to wdt_core from a flop;
wdt_core, which rst_n alone does not reset, acts on it at the 4th.

Each round runs on a fresh bench at one clock ratio: the event is sent, the bench waits
for the watchdog domain's event input (core_link.event_valid, the net from u_event_cdc
into u_core) to rise, and pulls rst_n alone low at one of five points of that clock (just
after its edge, a quarter, a half, three quarters, just before the next edge), wdt_rst_n
high. Checks, in this order:

1. core_link.event_valid and core_link.event_word change only at wdt_clk rising edges:
   every change is compared with the wdt_clk rising edges that the bench recorded;
2. the event input rose at the 3rd wdt_clk edge, so the clock cut is the handover clock;
3. the outcome is whole (Resets: delivered whole or dropped): one model has the event
   acted on in full at the 4th edge (a new window from the configuration it carries, seen
   at the pins to the edge and in STATUS, COUNT and CAUSE read after the reset), one has it
   dropped; the design must match one of them.

Clocks keep the bench's convention (clk edges on even, wdt_clk edges on odd picoseconds)
and reset pins change on even picoseconds that are no clk edge, so no pin edge shares a
time with either clock's rising edge."""

import bisect
import math
import random

import cocotb
from cocotb.triggers import First, RisingEdge, Timer, ValueChange

from model import wdt_model as wm
from wdt_env import CLK_PERIOD, now_ps
from wdt_outcomes import Rounds, cut_by_rst_n, pin_time
from wdt_scenarios import fresh, wait_edge

# wdt_clk period / clk period: 1:3 as in the fault's report, and others both ways.
RATIOS = (3.0, 1.45, 6.2, 1 / 1.6, 1 / 3.0, 1 / 6.7)
# Where rst_n falls in the handover clock: "first" and "last" are the even picoseconds next
# to its two edges, the others fractions of the period.
POINTS = ("first", 0.25, 0.5, 0.75, "last")
# The start carries every configuration field away from its default.
START_CONFIG = wm.Config(prescale=3, closed=2, open=30, warn=5)
# A service: enabled with C 2, O 30, serviced in the open window with C 4, O 12, W 3.
ENABLE_CLOSED, ENABLE_OPEN = 2, 30
SERVICE_CLOSED, SERVICE_OPEN, SERVICE_WARN = 4, 12, 3
LOW_CLOCKS, LOW_WDT_CLOCKS = 4, 3  # rst_n low for the longer of the two
EVENT_SIGNALS = ("event_valid", "event_word")


class EventInputMonitor:
    """Every change of the watchdog domain's event input and every wdt_clk rising edge,
    each from the bench's own triggers."""

    def __init__(self, dut):
        self.link = dut.core_link
        self.rises = []
        self.changes = []
        self.tasks = [cocotb.start_soon(self._clock(dut.wdt_clk))]
        self.tasks += [cocotb.start_soon(self._watch(name)) for name in EVENT_SIGNALS]

    async def _clock(self, clock):
        while True:
            await RisingEdge(clock)
            self.rises.append(now_ps())

    async def _watch(self, name):
        signal = getattr(self.link, name)
        while True:
            await ValueChange(signal)
            value = signal.value
            self.changes.append((now_ps(), name,
                                 int(value) if value.is_resolvable else str(value)))

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def off_edge(self):
        """One line for each change that came at no wdt_clk rising edge."""
        rises = set(self.rises)
        found = []
        for time, name, value in self.changes:
            if time in rises:
                continue
            index = bisect.bisect_right(self.rises, time) - 1
            where = (f"{time - self.rises[index]} ps after the wdt_clk rising edge at "
                     f"{self.rises[index]} ps" if index >= 0 else "before any wdt_clk edge")
            shown = f"{value:#x}" if isinstance(value, int) else value
            found.append(f"core_link.{name} changed to {shown} at {time} ps, {where}")
        return found


def fall_point(env, take, period, point):
    """An even picosecond, no clk edge, strictly inside the wdt_clk clock from `take` to
    `take` + `period`."""
    if point == "first":
        time, step = take + 1, 2
    elif point == "last":
        time, step = take + period - 1, -2
    else:
        time = take + round(point * period)
        time, step = time + time % 2, 2
    while (time - env.clk_first) % CLK_PERIOD == 0:
        time += step
    assert take < time < take + period and pin_time(env, time) == time, (take, time)
    return time


def service_prescale(env):
    """PRESCALE for the service case: a tick of at least three clk periods, so that a
    service placed mid-tick stays in its tick."""
    return max(3, math.ceil(3 * CLK_PERIOD / env.wdt_period))


async def send_start(env):
    """The start of the fault's report; returns (acting edge, the LATE edges allowed)."""
    config = START_CONFIG
    await env.configure(config)
    acting = await env.enable()
    window = (config.closed + config.open_ticks) * (config.prescale + 1)
    return acting, {"delivered": acting + window}


async def send_service(env):
    """Enabled, settled, a new configuration written, then a service mid-tick in the open
    window at the first tick that the settled registers allow."""
    prescale = service_prescale(env)
    enable = wm.Config(prescale=prescale, closed=ENABLE_CLOSED, open=ENABLE_OPEN)
    await env.configure(enable)
    start = await env.enable()
    await env.settle()
    carried = wm.Config(prescale=prescale, closed=SERVICE_CLOSED, open=SERVICE_OPEN,
                        warn=SERVICE_WARN)
    await env.configure(carried)
    model, ticks = env.model, ENABLE_CLOSED
    while (model.edge_time(start + ticks * (prescale + 1) - wm.EVENT_EDGES)
           < env.earliest_key_end() + 2 * CLK_PERIOD):
        ticks += 1
    assert ticks < ENABLE_CLOSED + ENABLE_OPEN - 1, "test set-up: the open window is too short"
    acting = await env.service_at_ticks(start, ticks, prescale)
    return acting, {"delivered": acting + (SERVICE_CLOSED + SERVICE_OPEN) * (prescale + 1),
                    "dropped": start + (ENABLE_CLOSED + ENABLE_OPEN) * (prescale + 1)}


@cocotb.test()
async def rst_n_in_handover_clock(dut):
    """At each ratio, for a start and for a service, rst_n alone falls at each of the five
    points of the wdt_clk clock in which core_link.event_valid is 1; the event input
    changes only at wdt_clk edges and the event is acted on whole or not at all."""
    rng = random.Random(cocotb.RANDOM_SEED)
    rounds = Rounds("rst_n_in_handover_clock")
    seen = {}

    async def one_round(ratio, kind, point, seed):
        env = rounds.env = await fresh(dut, ratio, seed=seed)
        monitor = EventInputMonitor(dut)
        try:
            await cut_round(env, monitor, ratio, kind, point)
        finally:
            monitor.stop()

    async def cut_round(env, monitor, ratio, kind, point):
        period = env.wdt_period
        label = f"{kind}, ratio {ratio:.3f}, rst_n at {point}"
        acting, late = await (send_start(env) if kind == "start" else send_service(env))
        model = env.model
        valid = dut.core_link.event_valid
        limit = model.edge_time(acting) + period - now_ps()
        if int(valid.value) != 1:
            await First(RisingEdge(valid), Timer(limit, unit="ps"))
        problems = []
        take = now_ps()
        if int(valid.value) != 1:
            raise AssertionError(f"{label}: core_link.event_valid did not rise by wdt_clk "
                                 f"edge {acting} (the {kind} acts there)")
        taken_at = model.edge_index_at(take)
        fall = fall_point(env, take, period, point)
        rise = pin_time(env, fall + max(LOW_CLOCKS * CLK_PERIOD, LOW_WDT_CLOCKS * period))
        label += f" ({fall - take} ps into the clock)"
        _in_flight, outcomes = await cut_by_rst_n(env, kind, acting, fall, rise, label)
        try:
            await wait_edge(env, acting + 2)
            if taken_at != acting - 1:
                problems.append(
                    f"core_link.event_valid rose at {take} ps (wdt_clk edge {taken_at}); "
                    f"the {kind} is taken at edge {acting - 1}, the 3rd after its write")
            await env.settle()
            for address in (wm.RegStatus, wm.RegCountLo, wm.RegCountHi, wm.RegCause):
                await outcomes.read(address)
            outcomes.check_outputs()
            await wait_edge(env, max(late.values()) + wm.ResetPulseCycles + 4)
            _status, _cause, left = await outcomes.finish()
            seen[(kind, " or ".join(left))] = seen.get((kind, " or ".join(left)), 0) + 1
        except wm.Ambiguous:
            raise
        except AssertionError as failure:
            problems.append(str(failure).split("\n")[0])
        problems = monitor.off_edge() + problems
        if problems:
            raise AssertionError(f"{label}: " + "; ".join(problems))

    for ratio in RATIOS:
        for kind in ("start", "service"):
            for point in POINTS:
                await rounds.run(one_round(ratio, kind, point, rng.randrange(1 << 16)))
    dut._log.info(f"rst_n_in_handover_clock: outcomes {seen}")
    rounds.verdict(dut._log)
    assert {kind for kind, _left in seen} == {"start", "service"}, seen
