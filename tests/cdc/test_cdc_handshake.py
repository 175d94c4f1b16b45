"""Unit bench of cdc_handshake with reset in operation, from the specification (Clock-domain
crossings, cdc_handshake). reset_in_operation: one pair of clock periods a test (about 1:8 to
8:1, both ways), random loads and reset pulses from 2 ps to several periods of the slower
clock, one clock sometimes stopped in a reset. reset_in_take_and_valid_clocks: at several
clock pairs, the reset pin falls at points across the destination clock that ends with the
take and across the clock of dst_valid. loads_in_reset: at several clock pairs, src_valid in
source clocks in reset and around the release, with short and long reset pulses. The record
of every port change and clock edge is checked afterwards by the Scoreboard."""

import math
import os
import random
from bisect import bisect_left, bisect_right

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer, ValueChange

WIDTH = int(os.environ.get("BENCH_WIDTH", "8"))
FAST_PERIOD = 3992  # ps, the faster clock; a multiple of 8 (half periods multiples of 4)
# Slower to faster period ratios; each runs with the source and with the destination slower.
RATIOS = (7.93, 5.03, 3.61, 2.97, 2.03, 1.71, 1.37, 1.09)
RESETS = 200  # reset pulses a test (a test simulates about 50 us)
STOP_CHANCE = 0.3  # chance that a reset pulse stops one clock for a while
SRC_RESIDUE, DST_RESIDUE = 0, 2  # edge times modulo 4
# Destination edges from a load to its take: nominal, metastable; the user acts at the edge
# after the take, which ends the one clock of dst_valid.
TAKE_EDGES = (3, 4)
WATCHED = ("src_valid", "src_data", "src_busy", "src_rst", "dst_valid", "dst_data", "dst_rst")


def now_ps():
    return int(round(get_sim_time("ps")))


def period_for(ratio):
    """A period of about FAST_PERIOD x ratio ps, a multiple of 8."""
    return 8 * round(FAST_PERIOD * ratio / 8)


def clock_pairs(ratios):
    """(src, dst) periods in ps: each ratio with the destination slower, then each with the
    source slower."""
    return [(FAST_PERIOD, period_for(ratio)) for ratio in ratios] + \
           [(period_for(ratio), FAST_PERIOD) for ratio in ratios]


def add_pair_tests(prefix, runner, seed_factor, summary, pairs):
    """Registers one test a clock pair, in the order of `pairs`, named by `prefix` and its
    periods in ps; each runs `runner` on a seed of its own, src period x `seed_factor` + dst
    period."""

    def pair_test(name, src_period, dst_period):
        async def test(dut):
            await runner(dut, src_period, dst_period, seed=src_period * seed_factor + dst_period)

        test.__name__ = test.__qualname__ = name
        test.__doc__ = f"src_clk {src_period} ps, dst_clk {dst_period} ps: {summary}"
        return test

    for src_period, dst_period in pairs:
        name = f"{prefix}_src{src_period}_dst{dst_period}"
        # The decorator form: cocotb.test(function, ...) drops the keyword arguments.
        globals()[name] = cocotb.test(name=name, timeout_time=1000, timeout_unit="us")(
            pair_test(name, src_period, dst_period))


class Trace:
    """The value of a signal over time: (time, value) at each change, the last value of a
    time step."""

    def __init__(self, time, value):
        self.times = [time]
        self.values = [value]

    def record(self, time, value):
        if time == self.times[-1]:
            self.values[-1] = value
        elif value != self.values[-1]:
            self.times.append(time)
            self.values.append(value)

    def before(self, time):
        """The value just before `time` (at a clock edge: what the edge samples)."""
        return self.values[max(0, bisect_left(self.times, time) - 1)]

    def at(self, time):
        """The value at the end of the time step `time`."""
        return self.values[max(0, bisect_right(self.times, time) - 1)]

    def changes(self):
        return list(zip(self.times[1:], self.values[1:]))


class Domain:
    """One clock: started, stopped at a falling edge and restarted on its residue modulo 4."""

    def __init__(self, signal, period, residue):
        self.signal = signal
        self.period = period
        self.residue = residue
        self.clock = None
        self.edges = []

    async def start(self):
        delay = (self.residue - now_ps()) % 4
        if delay:
            await Timer(delay, unit="ps")
        self.clock = Clock(self.signal, self.period, unit="ps", impl="gpi")
        self.clock.start(start_high=False)

    async def stop(self):
        """Stops the clock low, at once or at its next falling edge: no rising edge comes
        between the call and the stop."""
        if int(self.signal.value):
            await FallingEdge(self.signal)
        self.clock.stop()
        self.clock = None

    async def log_edges(self):
        while True:
            await RisingEdge(self.signal)
            self.edges.append(now_ps())


class Env:
    def __init__(self, dut, src_period, dst_period, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.src = Domain(dut.src_clk, src_period, SRC_RESIDUE)
        self.dst = Domain(dut.dst_clk, dst_period, DST_RESIDUE)
        self.slow = max(src_period, dst_period)
        self.fast = min(src_period, dst_period)
        self.traces = {}
        self.pin = None
        self.tasks = []
        self.stops = {"src": 0, "dst": 0}
        self.withdrawal = None  # the task that drops src_valid after load()

    async def _watch(self, name):
        signal = getattr(self.dut, name)
        trace = self.traces[name]
        while True:
            await ValueChange(signal)
            trace.record(now_ps(), int(signal.value))

    def set_pin(self, value, withdraw=True):
        """Moves the reset pin; by default a fall also drops src_valid, as a user that is
        reset with the crossing withdraws its request."""
        assert now_ps() % 2 == 1, "the reset pin moves on odd picoseconds"
        self.dut.rst_n.value = value
        if value == 0 and withdraw:
            self.dut.src_valid.value = 0
        self.pin.record(now_ps(), value)

    async def to_odd(self):
        await Timer(1 if now_ps() % 2 == 0 else 2, unit="ps")

    async def start(self):
        dut = self.dut
        await self.to_odd()
        dut.rst_n.value = 0
        dut.src_valid.value = 0
        dut.src_data.value = 0
        dut.src_clk.value = 0
        dut.dst_clk.value = 0
        await Timer(2, unit="ps")
        begin = now_ps()
        self.pin = Trace(begin, 0)
        for name in WATCHED:
            self.traces[name] = Trace(begin, int(getattr(dut, name).value))
            self.tasks.append(cocotb.start_soon(self._watch(name)))
        self.tasks.append(cocotb.start_soon(self.src.log_edges()))
        self.tasks.append(cocotb.start_soon(self.dst.log_edges()))
        await self.src.start()
        offset = 4 * self.rng.randrange(self.dst.period // 4)
        if offset:  # a Timer of 0 is refused
            await Timer(offset, unit="ps")
        await self.dst.start()
        await Timer(4 * self.slow, unit="ps")
        await self.to_odd()
        self.set_pin(1)

    async def drive(self):
        """Loads in bursts, back to back or with random gaps; src_data also changes between
        loads, when it must not be taken."""
        dut, rng = self.dut, self.rng
        while True:
            sparse = rng.random() < 0.5
            for _ in range(rng.randint(4, 24)):
                if sparse:
                    await Timer(rng.randrange(1, 12 * self.slow), unit="ps")
                while True:
                    await FallingEdge(dut.src_clk)
                    if (int(dut.src_busy.value) == 0 and int(dut.src_rst.value) == 0
                            and int(dut.rst_n.value) == 1):
                        break
                    if rng.random() < 0.5:
                        dut.src_data.value = rng.getrandbits(WIDTH)
                dut.src_data.value = rng.getrandbits(WIDTH)
                dut.src_valid.value = 1
                await FallingEdge(dut.src_clk)
                dut.src_valid.value = 0
                if rng.random() < 0.5:
                    dut.src_data.value = rng.getrandbits(WIDTH)

    async def _stop_clock(self, domain, name, rise):
        """Stops a clock as the reset pin falls, before its next rising edge, so that its
        side keeps the state it had before the reset; restarts it mostly after the pin
        rises, when the other side may have left reset, up to 8 slower periods later."""
        await domain.stop()
        self.stops[name] += 1
        if self.rng.random() < 0.8:
            await rise.wait()
        await Timer(self.rng.randrange(1, 8 * self.slow), unit="ps")
        await domain.start()

    def pulse_width(self):
        kind = self.rng.random()
        if kind < 0.4:  # shorter than either clock
            return 2 * max(1, int(math.exp(self.rng.uniform(0, math.log(self.fast / 2)))))
        if kind < 0.6:  # between the two periods
            return 2 * self.rng.randrange(self.fast // 2, self.slow // 2 + 1)
        return 2 * self.rng.randrange(self.slow // 2, 3 * self.slow)  # up to 6 slower periods

    async def reset_pulse(self):
        rng = self.rng
        if rng.random() < 0.3:  # soon after the last rise, maybe before a side has left reset
            gap = int(math.exp(rng.uniform(0, math.log(2 * self.slow))))
        else:
            gap = rng.randrange(1, 40 * self.slow)
        await Timer(gap, unit="ps")
        await self.to_odd()
        self.set_pin(0)
        stopper = None
        rise = Event()
        if rng.random() < STOP_CHANCE:
            name = rng.choice(("src", "dst"))
            stopper = cocotb.start_soon(self._stop_clock(getattr(self, name), name, rise))
        await Timer(self.pulse_width(), unit="ps")
        self.set_pin(1)
        rise.set()
        if stopper is not None:
            await stopper

    def end(self):
        for task in self.tasks:
            task.cancel()
        for domain in (self.src, self.dst):
            if domain.clock is not None:
                domain.clock.stop()
                domain.clock = None


class Scoreboard:
    """The specification's rules, checked on the record of one test.

    The harness resets both sides from one pin, each through its own reset_sync. The bench
    records every change of the harness's ports and every rising clock edge, and the
    scoreboard checks the record against the specification afterwards:

    * a load is a source edge with src_valid = 1 and src_busy = 0 just before it, whatever
      src_rst: the word register takes src_data there. A load with src_rst = 0 is a request
      and raises src_busy; a load with src_rst = 1 raises no request (src_busy stays 0) and is
      dropped: it is never taken;
    * dst_valid and dst_data change only at a dst_clk rising edge, never when only the reset
      pin moves;
    * a take is a destination edge after which dst_valid is 1; dst_valid is 1 for that one
      destination clock only, and never after an edge in destination reset; the latest load
      before the take is a request, no reset pin fall lies between that request and its take,
      the request is taken once, and dst_data is its word from the take to the next
      destination edge, the delivery, at which the user acts (in reset or not: a dst_valid set
      before the reset asserted is taken whole there);
    * dst_data takes only the word of the latest load (a load in reset included: the
      destination word loads at every take, in reset too), and out of destination reset only
      at a take (at an edge in reset the word register may load without a take for delivery);
    * the take is at the 3rd destination edge after the request (the 4th accepted, as with
      metastability), counting the edges at which the destination is out of reset; a request
      with no reset pin fall before its 4th such edge is taken, and its src_busy lasts at most
      6 destination + 5 source periods when both sides were out of reset at the request;
    * src_busy is 0 when the source leaves reset.

    The first destination edge may come before the reset reaches the flops: what it does is
    not checked. Time grid: src_clk edges on multiples of 4 ps, dst_clk edges on multiples of
    4 plus 2, the reset pin on odd picoseconds, so that no two of them coincide and the
    simulation (which has no metastability) gives the latencies without metastability. Inputs
    change at src_clk falling edges. In reset_in_operation and reset_in_take_and_valid_clocks
    src_valid drops with the reset pin, as a user that is reset with the crossing withdraws
    its request; loads_in_reset raises it in source clocks in reset.
    """

    def __init__(self, env):
        self.env = env
        self.t = env.traces
        self.pin = env.pin
        self.src_edges = env.src.edges
        self.dst_edges = env.dst.edges
        self.falls = [time for time, value in self.pin.changes() if value == 0]
        self.violations = {}
        self.figures = {}
        self.taken = {}  # request time -> its take edge
        self.delivered = {}  # request time -> (delivery edge, word at it)
        self.loads = []  # (edge, word, whether a request), of every load
        self.takes = []  # edges after which dst_valid rose

    def fail(self, rule, message):
        self.violations.setdefault(rule, []).append(message)

    def count(self, name, amount=1):
        self.figures[name] = self.figures.get(name, 0) + amount

    def fall_between(self, start, stop):
        """A reset pin fall in (start, stop]."""
        return bisect_right(self.falls, stop) > bisect_right(self.falls, start)

    def next_dst_edge(self, time):
        index = bisect_right(self.dst_edges, time)
        return self.dst_edges[index] if index < len(self.dst_edges) else None

    def run(self):
        t = self.t
        src_period, dst_period = self.env.src.period, self.env.dst.period
        if not self.dst_edges:
            self.fail("record", "no destination edge")
            return self.violations, self.figures
        first_dst = self.dst_edges[0]
        dst_edge_set = set(self.dst_edges)
        # Loads, in reset too; those out of reset are requests.
        loads = self.loads
        for edge in self.src_edges:
            if t["src_valid"].before(edge) and not t["src_busy"].before(edge):
                loads.append((edge, t["src_data"].before(edge), not t["src_rst"].before(edge)))
        load_times = [time for time, _, _ in loads]
        requests = [(edge, word) for edge, word, requested in loads if requested]
        self.count("requests", len(requests))
        self.count("loads in reset", len(loads) - len(requests))
        for edge, word, requested in loads:
            if requested and t["src_busy"].at(edge) != 1:
                self.fail("a request raises src_busy", f"request at {edge} ps: src_busy stays 0")
            if not requested and t["src_busy"].at(edge) != 0:
                self.fail("a load in reset raises no request",
                          f"load of {word:#x} at {edge} ps in reset: src_busy 1 after it")
            if not requested and not t["dst_rst"].before(edge):
                self.count("loads in reset with the destination out of reset")

        def latest_load(time):
            index = bisect_left(load_times, time) - 1
            return loads[index] if index >= 0 else None

        # dst_valid and dst_data change only at dst_clk rising edges.
        for name in ("dst_valid", "dst_data"):
            for time, value in t[name].changes():
                if time in dst_edge_set:
                    continue
                index = bisect_left(self.dst_edges, time) - 1
                last = f"{self.dst_edges[index]} ps" if index >= 0 else "none"
                self.fail("dst_valid and dst_data change only at a dst_clk edge",
                          f"{name} became {value:#x} at {time} ps, last dst_clk edge {last} "
                          f"(pin {self.pin.at(time)}, dst_rst {t['dst_rst'].at(time)})")
        # dst_data takes only the latest load's word, and out of reset only at a take.
        for time, value in t["dst_data"].changes():
            if time not in dst_edge_set or time == first_dst:
                continue
            latest = latest_load(time)
            if latest is None or latest[1] != value:
                latest = "none" if latest is None else \
                    f"{latest[1]:#x} at {latest[0]} ps, {'a request' if latest[2] else 'in reset'}"
                self.fail("dst_data takes only the latest load's word",
                          f"dst_data became {value:#x} at {time} ps, latest load {latest}, "
                          f"dst_rst {t['dst_rst'].before(time)} before the edge")
            elif not latest[2]:
                self.count("dst_data takes a word loaded in reset")
            if not t["dst_rst"].before(time) and not t["dst_valid"].at(time):
                self.fail("dst_data changes out of reset only at a take",
                          f"dst_data became {value:#x} at {time} ps, dst_valid 0 after it")
        # The source leaves reset idle.
        for edge in self.src_edges:
            if t["src_rst"].before(edge) and not t["src_rst"].at(edge):
                if t["src_busy"].at(edge):
                    self.fail("source leaves reset idle", f"src_busy 1 after release at {edge} ps")
        # Takes and deliveries.
        active = [edge for edge in self.dst_edges if not t["dst_rst"].before(edge)]
        latencies = {}
        for edge in self.dst_edges[1:]:
            if not t["dst_valid"].at(edge):
                continue
            if t["dst_valid"].before(edge):
                self.fail("dst_valid for one destination clock",
                          f"dst_valid 1 before and after the edge at {edge} ps")
                continue
            self.count("takes")
            self.takes.append(edge)
            if t["dst_rst"].before(edge):
                self.fail("no take at an edge in destination reset",
                          f"dst_valid rose at {edge} ps, dst_rst 1 before it")
            latest = latest_load(edge)
            if latest is None:
                self.fail("take of a load", f"dst_valid rose at {edge} ps with no load before it")
                continue
            load, word, requested = latest
            what = f"take at {edge} ps, latest load {word:#x} at {load} ps"
            if not requested:
                self.fail("a load in reset is never taken", f"{what}, in reset")
                continue
            if self.fall_between(load, edge):
                self.fail("no take after a reset of a load before it", what)
            if load in self.taken:
                self.fail("a load taken once", f"{what}, taken already at {self.taken[load]} ps")
                continue
            self.taken[load] = edge
            if t["dst_data"].at(edge) != word:
                self.fail("dst_data is the taken load's word",
                          f"{what}: dst_data {t['dst_data'].at(edge):#x}")
            delivery = self.next_dst_edge(edge)
            if delivery is None:
                self.fail("delivery of a take", f"{what}: the record ends before its delivery")
                continue
            received = t["dst_data"].before(delivery)
            self.delivered[load] = (delivery, received)
            self.count("deliveries")
            if t["dst_rst"].before(delivery):
                self.count("deliveries at an edge in reset")
            if not t["dst_valid"].before(delivery) or received != word:
                self.fail("delivered whole at the edge after the take",
                          f"{what}: at {delivery} ps dst_valid {t['dst_valid'].before(delivery)}, "
                          f"dst_data {received:#x}")
            edges = bisect_right(active, edge) - bisect_right(active, load)
            latencies[edges] = latencies.get(edges, 0) + 1
            if edges not in TAKE_EDGES and not self.fall_between(load, edge):
                self.fail("take latency", f"{what}: at destination edge {edges}")
        self.figures["take edges"] = dict(sorted(latencies.items()))
        # A request with no reset before its latest take edge is taken, and src_busy ends
        # within its bound.
        busy_bound = 6 * dst_period + 5 * src_period
        for load, word in requests:
            first = bisect_right(active, load)
            if first + TAKE_EDGES[-1] - 1 >= len(active):
                self.fail("take of a request",
                          f"request at {load} ps: the record ends before its deadline")
                continue
            deadline = active[first + TAKE_EDGES[-1] - 1]
            if self.fall_between(load, deadline):
                continue
            self.count("requests due")
            if load not in self.taken:
                self.fail("a request with no reset is taken",
                          f"request of {word:#x} at {load} ps, not taken by {deadline} ps")
            if t["dst_rst"].before(load) or self.fall_between(load, load + busy_bound):
                continue
            self.count("busy checked")
            times = t["src_busy"].times
            after = bisect_right(times, load)
            ended = next((times[i] for i in range(after, len(times))
                          if t["src_busy"].values[i] == 0), None)
            if ended is None or ended - load > busy_bound:
                self.fail("src_busy bound", f"request at {load} ps: src_busy until {ended} ps, "
                                            f"bound {busy_bound} ps")
        # What the test exercised.
        for fall in self.falls:
            self.count("resets")
            if t["src_busy"].before(fall):
                self.count("resets mid-transfer")
            if t["dst_valid"].before(fall):
                self.count("resets in a clock of dst_valid")
            rise = self.pin.times[bisect_right(self.pin.times, fall)] \
                if bisect_right(self.pin.times, fall) < len(self.pin.times) else None
            if rise is not None and rise - fall < self.env.fast:
                self.count("resets shorter than either clock")
        for load, _ in requests:
            if t["dst_rst"].before(load):
                self.count("requests while the destination is in reset")
        for name, stops in self.env.stops.items():
            self.figures[f"{name}_clk stops"] = stops
        return self.violations, self.figures


def report(label, violations, figures):
    print(f"FIGURE cdc_handshake {label}: {figures}")
    for rule, messages in violations.items():
        print(f"VIOLATION {rule}: {len(messages)}, e.g. {messages[:3]}")
    assert not violations, "; ".join(f"{rule} ({len(messages)}x, first: {messages[0]})"
                                     for rule, messages in violations.items())


async def run_pair(dut, src_period, dst_period, seed):
    env = Env(dut, src_period, dst_period, seed)
    await env.start()
    driver = cocotb.start_soon(env.drive())
    for _ in range(RESETS):
        await env.reset_pulse()
    await Timer(12 * env.slow, unit="ps")
    await FallingEdge(dut.src_clk)
    driver.cancel()
    dut.src_valid.value = 0
    await Timer(20 * env.slow, unit="ps")
    env.end()
    violations, figures = Scoreboard(env).run()
    report(f"src {src_period} ps dst {dst_period} ps", violations, figures)
    # The test exercised what it is for.
    assert figures.get("resets", 0) == RESETS, figures
    assert figures.get("resets mid-transfer", 0) >= 10, figures
    assert figures.get("resets shorter than either clock", 0) >= 5, figures
    assert figures.get("requests due", 0) >= 50, figures
    assert figures.get("busy checked", 0) >= 20, figures
    assert figures["src_clk stops"] >= 5 and figures["dst_clk stops"] >= 5, figures


add_pair_tests("reset_in_operation", run_pair, 7,
               "random loads and resets, checked against the specification.", clock_pairs(RATIOS))


# -- the reset pin falling inside the clock of the take and the clock of dst_valid -----------
# Which destination clock the pin falls in, by the destination edge that opens it, counted
# from the load's edge: the clock that ends with the take (nominal latency) and the clock of
# dst_valid, which opens at the take.
CUT_CLOCKS = {"take clock": TAKE_EDGES[0] - 1, "dst_valid clock": TAKE_EDGES[0]}
# Where the pin falls in that clock, as a share of its period: 0 is 1 ps after the opening
# edge, 1 is 1 ps before the closing edge.
CUT_SHARES = (0.0, 0.25, 0.5, 0.75, 1.0)
CUT_RATIOS = (7.93, 3.61, 1.37, 1.09)  # each with the source and with the destination slower


def cut_widths(env):
    """Reset pulses of 2 ps (the pin rises again inside the same destination clock) and of
    three periods of the slower clock."""
    return (2, 2 * (3 * env.slow // 2))


async def settle(env):
    """Until both sides are out of reset and the source is idle, then four slower periods; at
    a src_clk falling edge."""
    dut = env.dut
    while True:
        await FallingEdge(dut.src_clk)
        if not (int(dut.src_rst.value) or int(dut.dst_rst.value) or int(dut.src_busy.value)):
            break
    await Timer(4 * env.slow, unit="ps")
    await FallingEdge(dut.src_clk)
    assert not (int(dut.src_rst.value) or int(dut.dst_rst.value) or int(dut.src_busy.value)), \
        "test set-up: the crossing is not idle out of reset"


async def load(env, word):
    """One load at the next src_clk rising edge, src_valid raised at a falling edge and
    dropped at the next one (the task env.withdrawal); returns the load's edge time."""
    dut = env.dut
    dut.src_data.value = word
    dut.src_valid.value = 1
    await RisingEdge(dut.src_clk)
    edge = now_ps()

    async def withdraw():
        await FallingEdge(dut.src_clk)
        dut.src_valid.value = 0
        dut.src_data.value = env.rng.getrandbits(WIDTH)  # no longer the loaded word

    env.withdrawal = cocotb.start_soon(withdraw())
    return edge


async def cut_trial(env, clock, share, width):
    """A load, then the pin low inside the chosen destination clock for `width` ps; then the
    crossing settles and carries one transfer with no reset. Returns what the check needs."""
    dut, rng = env.dut, env.rng
    await settle(env)
    word = rng.getrandbits(WIDTH)
    loaded = await load(env, word)
    for _ in range(CUT_CLOCKS[clock]):
        await RisingEdge(dut.dst_clk)
    opened = now_ps()
    await Timer(1 + 2 * round(share * (env.dst.period - 2) / 2), unit="ps")
    fall = now_ps()
    env.set_pin(0)
    await Timer(width, unit="ps")
    env.set_pin(1)
    await settle(env)
    clean = await load(env, rng.getrandbits(WIDTH))
    await Timer(6 * env.dst.period, unit="ps")
    return dict(clock=clock, share=share, width=width, word=word, load=loaded, opened=opened,
                fall=fall, clean=clean)


def check_cut(board, trial):
    """The outcome that the specification gives for a fall in each clock: in the clock of the
    take, the take edge is in reset and the transfer is not delivered at all; in the clock of
    dst_valid, the transfer is delivered once, whole, at the edge that ends that clock."""
    t = board.t
    what = (f"{trial['clock']}, pin low at {trial['fall']} ps ({trial['share']:.2f} of the clock "
            f"opened at {trial['opened']} ps) for {trial['width']} ps, load of "
            f"{trial['word']:#x} at {trial['load']} ps")
    closing = board.next_dst_edge(trial["opened"])
    if closing is None or not trial["opened"] < trial["fall"] < closing:
        board.fail("test set-up: the pin falls inside the chosen clock", what)
        return
    if not t["dst_rst"].before(closing):
        board.fail("test set-up: dst_rst 1 at the edge that ends the chosen clock", what)
    if trial["clock"] == "take clock":
        if trial["load"] in board.taken:
            board.fail("a fall in the clock of the take: not delivered",
                       f"{what}: taken at {board.taken[trial['load']]} ps")
        for time in t["dst_valid"].times:
            if trial["load"] < time <= trial["clean"] and t["dst_valid"].at(time):
                board.fail("a fall in the clock of the take: dst_valid stays 0",
                           f"{what}: dst_valid 1 at {time} ps")
                break
    else:
        if board.taken.get(trial["load"]) != trial["opened"]:
            board.fail("a fall in the clock of dst_valid: taken at the edge that opened it",
                       f"{what}: taken at {board.taken.get(trial['load'])}")
        elif board.delivered.get(trial["load"]) != (closing, trial["word"]):
            board.fail("a fall in the clock of dst_valid: delivered whole at the edge after it",
                       f"{what}: delivery {board.delivered.get(trial['load'])}")
    if trial["clean"] not in board.taken:
        board.fail("a transfer after the reset is taken", f"{what}: load at {trial['clean']} ps")


async def judge_trials(env, trials, check, count_name, label):
    """Let the last trial's transfers finish, run the scoreboard over the whole record, add
    each trial's own checks, and report; returns the scoreboard's figures."""
    await Timer(8 * env.slow, unit="ps")
    env.end()
    board = Scoreboard(env)
    violations, figures = board.run()
    for trial in trials:
        check(board, trial)
    figures[count_name] = len(trials)
    report(label, violations, figures)
    return figures


async def run_cuts(dut, src_period, dst_period, seed):
    env = Env(dut, src_period, dst_period, seed)
    await env.start()
    trials = []
    for clock in CUT_CLOCKS:
        for share in CUT_SHARES:
            for width in cut_widths(env):
                trials.append(await cut_trial(env, clock, share, width))
    figures = await judge_trials(env, trials, check_cut, "cut trials",
                                 f"cuts src {src_period} ps dst {dst_period} ps")
    assert len(trials) == len(CUT_CLOCKS) * len(CUT_SHARES) * 2, figures
    assert figures.get("deliveries at an edge in reset", 0) >= len(CUT_SHARES) * 2, figures


CUT_PAIRS = clock_pairs(CUT_RATIOS)
add_pair_tests("reset_in_take_and_valid_clocks", run_cuts, 5,
               "the reset pin falls across the clock of the take and the clock of dst_valid.",
               CUT_PAIRS)


# -- src_valid in source clocks in reset and around the release ------------------------------
# Where the pin falls, and in which share of that destination clock: with the crossing idle,
# after src_valid was raised for the next source edge (which so comes in reset); in the
# destination clock that ends with the take of a request (that take edge is in reset: the
# destination word loads there, with a word loaded in reset if the source had one); in the
# clock of dst_valid (the request is delivered at the edge that ends it).
LOAD_FALLS = (("idle", None), ("take clock", 0.25), ("take clock", 0.75), ("dst_valid clock", 0.5))
RELEASE_CHANCE = 0.5  # out of reset, the user raises src_valid in an idle source clock with it


def load_widths(env):
    """Reset pulses of 2 ps, of half the faster period (shorter than either clock) and of three
    periods of the slower clock."""
    return (2, 2 * (env.fast // 4), 2 * (3 * env.slow // 2))


async def reset_user(env):
    """From the pin fall to the first request out of reset: at each src_clk falling edge the
    user raises src_valid with a fresh word whenever src_busy = 0, in every such clock in reset
    and with RELEASE_CHANCE out of reset, and drops it otherwise; it stops, with src_valid = 0,
    at the falling edge after its request (src_busy = 1 out of reset: the pin fell before the
    user started, and the source leaves reset idle, so only its own request sets it)."""
    dut, rng = env.dut, env.rng
    if env.withdrawal is not None and not env.withdrawal.done():
        await env.withdrawal  # a slow source: the request's src_valid drops first
    while True:
        await FallingEdge(dut.src_clk)
        in_reset = int(dut.src_rst.value)
        busy = int(dut.src_busy.value)
        if busy and not in_reset:
            dut.src_valid.value = 0
            return
        raise_valid = not busy and (in_reset or rng.random() < RELEASE_CHANCE)
        dut.src_data.value = rng.getrandbits(WIDTH)
        dut.src_valid.value = int(raise_valid)


async def reset_load_trial(env, kind, share, width):
    """One reset pulse of `width` ps with the user of reset_user, the pin falling where `kind`
    and `share` say; then the crossing settles. Returns what the check needs."""
    dut, rng = env.dut, env.rng
    await settle(env)
    trial = dict(kind=kind, share=share, width=width, load=None, opened=None)
    if kind == "idle":
        # src_valid for the next source edge, then the pin falls before that edge.
        dut.src_data.value = rng.getrandbits(WIDTH)
        dut.src_valid.value = 1
        await Timer(1 + 2 * rng.randrange(env.src.period // 4 - 1), unit="ps")
        trial["fall"] = now_ps()
        env.set_pin(0, withdraw=False)
    else:
        trial["word"] = rng.getrandbits(WIDTH)
        trial["load"] = await load(env, trial["word"])
        for _ in range(CUT_CLOCKS[kind]):
            await RisingEdge(dut.dst_clk)
        trial["opened"] = now_ps()
        await Timer(1 + 2 * round(share * (env.dst.period - 2) / 2), unit="ps")
        trial["fall"] = now_ps()
        env.set_pin(0)
    user = cocotb.start_soon(reset_user(env))
    await Timer(width, unit="ps")
    env.set_pin(1)
    trial["rise"] = now_ps()
    await user
    await Timer(6 * env.dst.period + 2 * env.src.period, unit="ps")
    await settle(env)
    trial["end"] = now_ps()
    return trial


def check_reset_load(board, trial):
    """Nothing loaded in reset is taken, and the first request after the fall (the user's, at
    or after the source's release) is the next take, delivered whole at the edge after it.
    A request from before the fall: not taken if the pin fell in the clock of its take,
    delivered whole at the edge that ends the clock of dst_valid if it fell there."""
    t = board.t
    fall, end = trial["fall"], trial["end"]
    what = (f"{trial['kind']}, pin low at {fall} ps for {trial['width']} ps"
            + (f", request of {trial['word']:#x} at {trial['load']} ps" if trial["load"] else ""))
    in_reset = [(edge, word) for edge, word, requested in board.loads
                if fall < edge <= end and not requested]
    after = [(edge, word) for edge, word, requested in board.loads
             if fall < edge <= end and requested]
    if not in_reset:
        board.fail("test set-up: src_valid loads in a source clock in reset", what)
    if not after:
        board.fail("test set-up: a request after the reset", what)
        return
    request, word = after[0]
    if request <= trial["rise"]:
        board.fail("test set-up: the request follows the pin rise", f"{what}: at {request} ps")
    what += f"; {len(in_reset)} loads in reset, then request of {word:#x} at {request} ps"
    takes = [edge for edge in board.takes if fall < edge <= end]
    if trial["kind"] == "dst_valid clock":
        closing = board.next_dst_edge(trial["opened"])
        if board.taken.get(trial["load"]) != trial["opened"] or \
                board.delivered.get(trial["load"]) != (closing, trial["word"]):
            board.fail("a fall in the clock of dst_valid: delivered whole at the edge after it",
                       f"{what}: take {board.taken.get(trial['load'])}, "
                       f"delivery {board.delivered.get(trial['load'])}")
    elif trial["kind"] == "take clock" and trial["load"] in board.taken:
        board.fail("a fall in the clock of the take: not delivered",
                   f"{what}: taken at {board.taken[trial['load']]} ps")
    if not takes or board.taken.get(request) != takes[0]:
        board.fail("nothing loaded in reset is taken: the next take is the request's",
                   f"{what}: takes after the fall {takes[:3]}, the request's "
                   f"{board.taken.get(request)}")
    elif board.delivered.get(request, (None, None))[1] != word:
        board.fail("the request after a reset is delivered whole",
                   f"{what}: delivery {board.delivered.get(request)}")
    if len(takes) > 1:
        board.fail("the request after a reset is taken once, and nothing after it",
                   f"{what}: takes {takes[:3]}")
    loaded_words = {word for _, word in in_reset}
    for edge in takes:
        delivered = board.next_dst_edge(edge)
        received = t["dst_data"].before(delivered) if delivered is not None else None
        if received in loaded_words and received != word:
            board.fail("no word loaded in reset is delivered",
                       f"{what}: {received:#x} delivered at {delivered} ps")


async def run_reset_loads(dut, src_period, dst_period, seed):
    env = Env(dut, src_period, dst_period, seed)
    await env.start()
    trials = []
    for kind, share in LOAD_FALLS:
        for width in load_widths(env):
            trials.append(await reset_load_trial(env, kind, share, width))
    figures = await judge_trials(env, trials, check_reset_load, "reset-load trials",
                                 f"loads in reset src {src_period} ps dst {dst_period} ps")
    assert len(trials) == len(LOAD_FALLS) * 3, figures
    assert figures.get("loads in reset", 0) >= len(trials), figures
    # With a source at least three times as fast, a word loaded in reset reaches the
    # destination word at the take edge in reset of a "take clock" trial.
    if 3 * src_period <= dst_period:
        assert figures.get("dst_data takes a word loaded in reset", 0) >= 1, figures
    # With a destination at least three times as fast, it leaves reset first and the source
    # still loads in reset after that.
    if 3 * dst_period <= src_period:
        assert figures.get("loads in reset with the destination out of reset", 0) >= 1, figures


add_pair_tests("loads_in_reset", run_reset_loads, 3,
               "src_valid in source clocks in reset and around the release; nothing loaded in "
               "reset is delivered.", CUT_PAIRS)
