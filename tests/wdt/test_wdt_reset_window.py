"""overseer_wdt: wdt_rst_n alone falling in the hold window of the clk edge that loads the
first snapshot showing a trip (Windowed watchdog, Outputs, Resets, Crossings and latency;
Companion blocks, Reset conditioning).

Rule: the clk copy of the trip (STATUS.TRIPPED, the trip pin) and CAUSE[2:0] are taken
together from one held snapshot, never a partly reset one: CAUSE is as the snapshot
carried it, or the trip is not copied. So after the trial TRIPPED = 1 comes only with
CAUSE[2:0] = the trip's cause, and TRIPPED = 0 only with CAUSE[2:0] = 0.

A zero-delay simulation cannot show a flop caught by a pin edge in its hold window, so the
bench models the window. Each trial runs on a fresh bench (clock ratio from the list
below, phase and choices from the trial's seed): it trips the watchdog with one cause of
the chapter's table that reaches clk through the status snapshot (EARLY, LATE, BAD_KEY;
CLOCK is set in clk by the clock monitor, not through the snapshot, so it has no such
edge), finds the clk edge E at which the register domain's snapshot register loads the
first snapshot that shows the trip, and drops wdt_rst_n alone 1 ps after E, rst_n high.
Right after the fall it decides, by observing the design, which flops have an untimed
path from the pin to their D and so lie in E's window:

* each bit of the snapshot register (wdt_regs snapshot_q), when the conditioned reset it
  reads (cross_rst) changed at the fall, a time that is no clock edge;
* the output flop (rst_q) of each clk-domain reset_sync whose D (~release_meta) changed at
  the fall.

Flops of wdt_clk are outside the window (no wdt_clk edge within WDT_MARGIN_PS of the fall;
a trial whose clocks put one there is drawn again) and take the reset at their own next
edges. For each window flop, bit by bit, a free choice on the trial's seed: it took its new
value at E (the bench deposits it: the reset value 0 for a snapshot bit, 1 for rst_q) or
only at E + 1 (left to the simulation). Then wdt_rst_n rises, the bench settles, and it
reads STATUS and CAUSE through the register port and the trip pin. Checks: TRIPPED, the pin
and CAUSE[2:0] as the rule says, CLOCK clear; the snapshot loaded at E carried the trip's
cause (set-up). A FIGURE line gives the trials, the window flops drawn and the outcomes
(copied whole, not copied, mixed). The reset_sync checkers are left out of this bench's
build: a deposit into rst_q changes a reset off the clock edge, as the caught flop would
in silicon.

Clocks keep the bench's convention (clk edges on even, wdt_clk edges on odd picoseconds);
wdt_rst_n rises on an even picosecond that is no clk edge."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, ReadWrite, Timer
from cocotb.types import LogicArray

from model import wdt_model as wm
from wdt_env import CLK_PERIOD, now_ps
from wdt_outcomes import Rounds, pin_time, raw_read
from wdt_scenarios import running

# wdt_clk period / clk period: slower and faster than clk.
RATIOS = (0.6, 1.45, 3.0)
CAUSES = {"early": wm.EARLY, "late": wm.LATE, "bad_key": wm.BAD_KEY}
TRIALS = 30  # per ratio and cause
CLOSED, OPEN = 3, 3
FALL_AFTER_EDGE_PS = 1
# The hold window of an edge, as the bench models it: a D that changes this soon after
# the flop's clock edge may be taken at that edge.
WINDOW_PS = 1
WDT_MARGIN_PS = 50
LOW_WDT_CLOCKS, LOW_CLOCKS = 4, 4  # wdt_rst_n low for the longer of the two
# wdt_pkg wdt_snapshot_t, packed, most significant field first.
SNAPSHOT_FIELDS = (("enabled", 1), ("tripped", 1), ("cause", 3), ("warn", 1),
                   ("open_window", 1), ("frozen", 1), ("count", 16))
# The clock of each reset_sync instance of overseer_wdt; the bench finds the instances
# in the design and stops on one that is not listed here.
RESET_SYNC_CLOCKS = {"u_rst_sync": "clk", "u_wdt_rst_clk_sync": "clk", "u_cdc_rst_sync": "clk",
                     "u_wdt_rst_sync": "wdt_clk", "u_wdt_cross_rst_sync": "wdt_clk"}


class Redraw(Exception):
    """The trial's clocks put a wdt_clk edge next to the fall: drawn again."""


def snapshot_field(value, name):
    """A field of a snapshot word (an int), by the package's layout."""
    shift = sum(width for _name, width in SNAPSHOT_FIELDS)
    for field, width in SNAPSHOT_FIELDS:
        shift -= width
        if field == name:
            return value >> shift & ((1 << width) - 1)
    raise KeyError(name)


def snapshot_width():
    return sum(width for _name, width in SNAPSHOT_FIELDS)


async def provoke(env, config, start, cause):
    """Trip the running watchdog with `cause`."""
    if cause == "early":
        await env.service_at_ticks(start, CLOSED - 1, config.prescale)
    elif cause == "bad_key":
        await env.write(wm.RegKey, 0x33)
    # late: no service


async def first_tripped_load(env, limit_ps):
    """Wait for the clock whose ending edge loads the first snapshot that shows the trip
    into snapshot_q; returns (E, the snapshot word loaded there). Ends in a read-only
    phase of that clock."""
    dut = env.dut
    regs = dut.u_regs
    deadline = now_ps() + limit_ps
    while now_ps() < deadline:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.regs_link.snapshot_valid.value) != 1:
            continue
        word = int(dut.regs_link.snapshot.value)
        held = int(regs.snapshot_q.value)
        if snapshot_field(word, "tripped") and not snapshot_field(held, "tripped"):
            return env.clk_rise_near(now_ps() + CLK_PERIOD // 2), word
    raise AssertionError(f"test set-up: no tripped snapshot loaded within {limit_ps} ps")


def reset_sync_instances(dut):
    """The names of the clk-domain reset_sync instances of the design (a scope with a
    release_meta flop)."""
    found = []
    for child in dut:
        try:
            child.release_meta
        except AttributeError:
            continue
        name = child._name
        assert name in RESET_SYNC_CLOCKS, f"test set-up: reset_sync {name} has no clock listed"
        found.append(name)
    assert any(RESET_SYNC_CLOCKS[name] == "clk" for name in found), (
        f"test set-up: no clk-domain reset_sync among {found}")
    return [name for name in found if RESET_SYNC_CLOCKS[name] == "clk"]


def reset_sync_state(dut, names):
    """For each clk-domain reset_sync: its rst_q flop (None where it has none) and that
    flop's D, ~release_meta, as the specification defines it."""
    state = {}
    for name in names:
        instance = getattr(dut, name)
        try:
            flop = instance.rst_q
        except AttributeError:
            flop = None
        state[name] = (flop, 1 - int(instance.release_meta.value))
    return state


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def wdt_rst_n_in_hold_window_of_trip_copy(dut):
    """wdt_rst_n alone falls 1 ps after the clk edge that loads the first tripped
    snapshot; every flop with an untimed path from the pin to its D takes the reset at
    that edge or the next, bit by bit on the seed; TRIPPED = 1 comes only with the trip's
    CAUSE, or no trip is copied."""
    rng = random.Random(cocotb.RANDOM_SEED)
    rounds = Rounds("wdt_rst_n_in_hold_window_of_trip_copy")
    counts = {"trials": 0, "snapshot bits drawn": 0, "snapshot bits at E": 0,
              "rst_q drawn": 0, "rst_q at E": 0, "copied whole": 0, "not copied": 0,
              "mixed": 0, "redrawn": 0}
    mixed_lines = []
    clk_syncs = reset_sync_instances(dut)
    dut._log.info(f"clk-domain reset_sync instances: {clk_syncs}")

    async def one_trial(ratio, cause, seed):
        label = f"{cause}, ratio {ratio}, seed {seed}"
        choice = random.Random(seed ^ 0x5EED)
        env, config, start = await running(dut, CLOSED, OPEN, ratio=ratio, seed=seed)
        rounds.env = env
        await provoke(env, config, start, cause)
        window = (CLOSED + OPEN + 2) * (config.prescale + 1) * env.wdt_period
        edge, word = await first_tripped_load(env, window + 40 * CLK_PERIOD)
        carried = snapshot_field(word, "cause")
        assert carried == CAUSES[cause], (
            f"{label}: test set-up: the snapshot loaded at {edge} ps carries CAUSE "
            f"{carried:#x}, the trip was {cause}")
        fall = edge + FALL_AFTER_EDGE_PS
        model = env.model
        nearest = min(abs(model.edge_time(index) - fall)
                      for index in (model.first_edge_after(fall) - 1,
                                    model.first_edge_after(fall)))
        if nearest <= WDT_MARGIN_PS:
            raise Redraw(f"{label}: a wdt_clk edge {nearest} ps from the fall")
        await Timer(fall - now_ps(), unit="ps")
        # Just before the fall (E's updates settled): what the window flops read.
        cross_before = int(dut.u_regs.cross_rst.value)
        syncs_before = reset_sync_state(dut, clk_syncs)
        held = int(dut.u_regs.snapshot_q.value)
        assert snapshot_field(held, "tripped"), f"{label}: test set-up: E loaded no trip"
        dut.wdt_rst_n.value = 0
        await ReadWrite()
        assert now_ps() == fall
        # Right after the fall, before any deposit: which D moved at a time that is no
        # clock edge, within the window after E.
        assert fall - edge <= WINDOW_PS
        cross_after = int(dut.u_regs.cross_rst.value)
        syncs_after = reset_sync_state(dut, clk_syncs)
        counts["trials"] += 1
        if cross_after != cross_before:
            width = len(dut.u_regs.snapshot_q.value)
            assert width == snapshot_width(), f"snapshot_q has {width} bits"
            at_edge = [bit for bit in range(width) if choice.random() < 0.5]
            counts["snapshot bits drawn"] += width
            counts["snapshot bits at E"] += len(at_edge)
            value = held
            for bit in at_edge:
                value &= ~(1 << bit)  # the reset value of every snapshot bit is 0
            dut.u_regs.snapshot_q.value = LogicArray.from_unsigned(value, width)
        for name in clk_syncs:
            flop, d_before = syncs_before[name]
            _flop, d_after = syncs_after[name]
            if flop is None or d_after == d_before:
                continue
            counts["rst_q drawn"] += 1
            if choice.random() < 0.5:
                counts["rst_q at E"] += 1
                flop.value = 1
        rise = pin_time(env, fall + max(LOW_CLOCKS * CLK_PERIOD, LOW_WDT_CLOCKS * env.wdt_period))
        await Timer(rise - now_ps(), unit="ps")
        dut.wdt_rst_n.value = 1
        await env.wait_until(now_ps() + 12 * CLK_PERIOD + 8 * env.wdt_period)
        status, _end = await raw_read(env, wm.RegStatus)
        cause_read, _end = await raw_read(env, wm.RegCause)  # ends in a read-only phase
        pin = int(dut.trip.value)
        tripped = status >> wm.StatusTrippedBit & 1
        watchdog_cause = cause_read & (wm.EARLY | wm.LATE | wm.BAD_KEY)
        outcome = (f"{label}: STATUS {status:#04x} (TRIPPED {tripped}), CAUSE "
                   f"{cause_read:#04x}, trip pin {pin}")
        assert pin == tripped, f"{outcome}: the pin and STATUS.TRIPPED differ"
        assert not cause_read & wm.CLOCK, f"{outcome}: CLOCK set without a clock fault"
        if tripped and watchdog_cause == carried:
            counts["copied whole"] += 1
        elif not tripped and watchdog_cause == 0:
            counts["not copied"] += 1
        else:
            counts["mixed"] += 1
            mixed_lines.append(outcome)
            raise AssertionError(
                f"{outcome}: the snapshot carried TRIPPED 1 with CAUSE {carried:#x}; the "
                f"clk copy is neither that nor no trip")

    for ratio in RATIOS:
        for cause in CAUSES:
            for _trial in range(TRIALS):
                while True:
                    try:
                        await rounds.run(one_trial(ratio, cause, rng.randrange(1 << 16)))
                        break
                    except Redraw as redraw:
                        rounds.count -= 1
                        counts["redrawn"] += 1
                        dut._log.info(f"drawn again: {redraw}")
    dut._log.info("FIGURE wdt reset window: " + ", ".join(
        f"{name} {value}" for name, value in counts.items()))
    for line in mixed_lines[:5]:
        dut._log.info(f"mixed: {line}")
    rounds.verdict(dut._log)
    assert counts["trials"] == len(RATIOS) * len(CAUSES) * TRIALS, counts
    assert counts["snapshot bits drawn"] or counts["rst_q drawn"], (
        f"no window flop found in any trial: {counts}")
