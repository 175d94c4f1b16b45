"""overseer_wdt clock-monitor tests against the model of tests/model/wdt_model.py (its
ClockMonitor, stepped on the bench's clk edges from the wdt_clk edges the bench makes): a
wdt_clk that stops, slows down or speeds up (within the countable limit) in the middle of
a monitor window while the watchdog is in its open window, at several clock ratios; the
longest latency after a stop; counts
exactly at MIN - 1, MIN, MAX and MAX + 1 and ratios just inside and just outside a band;
MIN > MAX, MW = 0 and 1, a window shortened in progress; ON by MON_CTRL and by the strap
and nothing but rst_n switching it off; the lock on MW, MIN and MAX; MON_COUNT and its
atomic read; a wdt_clk stopped by a long wdt_rst_n; CLOCK with a watchdog-domain trip in
CAUSE, in both orders; reset in operation. Every read and the trip pin's rising edge are
compared with the model, and each scenario also with what the Clock monitor rules name
for it (the window that trips, the count of each window)."""

import cocotb
from cocotb.triggers import RisingEdge

from model import wdt_model as wm
from wdt_env import CLK_PERIOD, now_ps, wdt_period_for
from wdt_scenarios import fresh, wait_edge

# The watchdog runs in its open window throughout (no closed window, a long open one).
OPEN_ONLY = wm.Config(prescale=0xFF, closed=0, open=0xFFFF)
COUNTABLE_LIMIT = CLK_PERIOD + wm.COUNTABLE_MARGIN_PS  # the shortest countable period, ps


async def set_band(env, window=None, low=None, high=None):
    """MON_WIN, MON_MIN, MON_MAX writes (both bytes of each value given)."""
    for value, address in ((window, wm.REG_MON_WIN_LO), (low, wm.REG_MON_MIN_LO),
                           (high, wm.REG_MON_MAX_LO)):
        if value is not None:
            await env.write(address, value & 0xFF)
            await env.write(address + 1, value >> 8)


async def switch_on(env):
    """MON_CTRL.ON; returns the edge E that ends the write clock (window 0 starts there)."""
    await env.write(wm.REG_MON_CTRL, 1)
    edge = now_ps() - 2
    assert await env.read(wm.REG_MON_CTRL) == 1, "MON_CTRL.ON not set"
    return edge


async def watching(dut, period, window, low, high, seed, watchdog=True):
    """A bench at this wdt_clk period with the band set, the watchdog (optionally) enabled
    in its open window, the monitor switched on. Returns (env, E)."""
    env = await fresh(dut, period / CLK_PERIOD, seed=seed)
    if watchdog:
        await env.configure(OPEN_ONLY)
        await env.enable()
    await set_band(env, window, low, high)
    if watchdog:
        await env.settle()
    start = await switch_on(env)
    return env, start


def window_end(start, window, index):
    """The edge ending the last clock of window `index` (MW unchanged since E)."""
    return start + (index + 1) * max(window, 1) * CLK_PERIOD


def monitor_windows(env, since=0):
    """(edge, n) of every window completed so far, per the model."""
    env.model.advance_monitor(now_ps())
    return [(time, count) for time, count in env.model.monitor.windows if time >= since]


def check_trip(env, what):
    """The trip pin rose exactly at the model's CLOCK edge (or not at all, as it did)."""
    env.model.advance_monitor(now_ps())
    expected = env.model.monitor.trip_time
    rises = env.trip_rises()
    assert rises == ([] if expected is None else [expected]), (
        f"{what}: trip rose at {rises}, model CLOCK at {expected}")
    return expected


async def finish(env):
    await env.settle()
    env.check_outputs()
    await env.read(wm.RegCause)
    await env.read(wm.RegStatus)
    await env.read(wm.REG_MON_CNT_LO)
    await env.read(wm.REG_MON_CNT_HI)
    env.stop()


# (wdt_clk / clk period ratio, slowdown factor, speedup factor); the speedup stays within
# the countable limit.
FAILURE_RATIOS = ((1.07, 1.25, None), (1.9, 1.5, 1.5), (3.1, 1.5, 2.0), (7.0, 1.5, 3.0))
FAILURE_WINDOW = 240


@cocotb.test()
async def clock_failures(dut):
    """At each ratio, a band from the chapter's recipe (floor(x) - 1 .. ceil(x) + 1): three
    windows inside it, then wdt_clk stops, slows down or speeds up in the middle of window
    3 while the watchdog is in its open window. CLOCK at the end of the window the rule
    names, the trip pin at that clk edge, CAUSE = CLOCK; the stop within 2 x MW' + 3
    clocks of the last edge. At 1.07 the speedup is to the countable limit itself."""
    latency = {}
    seed = 100
    for ratio, slow, fast in FAILURE_RATIOS:
        period = wdt_period_for(ratio)
        low, high = wm.window_count_range(FAILURE_WINDOW, CLK_PERIOD, period)
        low, high = low - 1, high + 1
        speedup = COUNTABLE_LIMIT if fast is None else 4 * round(period / fast / 4)
        assert speedup >= COUNTABLE_LIMIT, "a speedup beyond the countable limit"
        for kind, new_period in (("stop", None), ("slow", 4 * round(period * slow / 4)),
                                 ("fast", speedup)):
            seed += 1
            what = f"ratio {ratio}, {kind}"
            env, start = await watching(dut, period, FAILURE_WINDOW, low, high, seed)
            await env.wait_until(window_end(start, FAILURE_WINDOW, 2) + CLK_PERIOD // 2)
            status = await env.read(wm.RegStatus)
            assert status & 1 << wm.StatusOpenBit, f"{what}: the watchdog not in its open window"
            counts = [count for _time, count in monitor_windows(env)]
            assert len(counts) == 3 and all(low <= count <= high for count in counts), (
                f"{what}: counts before the change {counts}, band {low}..{high}")
            assert env.trip_rises() == [], f"{what}: trip before the change"
            # The middle of window 3.
            await env.wait_until(start + int(3.5 * FAILURE_WINDOW) * CLK_PERIOD)
            last_edge = await env.change_wdt_clock(new_period)
            changed = now_ps()
            await env.wait_until(window_end(start, FAILURE_WINDOW, 6) + CLK_PERIOD // 2)
            tripped = check_trip(env, what)
            assert tripped is not None, f"{what}: no CLOCK trip, windows {monitor_windows(env)}"
            windows = monitor_windows(env)
            # The rule: the first window whose count leaves the band ends at the trip edge.
            outside = [time for time, count in windows if not low <= count <= high]
            assert outside and outside[0] == tripped, f"{what}: windows {windows}"
            index = (tripped - start) // (FAILURE_WINDOW * CLK_PERIOD) - 1
            assert index in (3, 4), f"{what}: tripped at the end of window {index}"
            assert await env.read(wm.RegCause) == wm.CLOCK
            clocks = (tripped - (last_edge if kind == "stop" else changed)) / CLK_PERIOD
            if kind == "stop":
                assert clocks <= 2 * FAILURE_WINDOW + 3, f"{what}: {clocks} clocks"
            latency.setdefault(kind, []).append((ratio, round(clocks, 1), index))
            await finish(env)
    for kind, rows in latency.items():
        text = ", ".join(f"{ratio}: {clocks} clocks (window {index})"
                         for ratio, clocks, index in rows)
        since = "its last edge" if kind == "stop" else "the change"
        print(f"FIGURE wdt clock monitor, MW {FAILURE_WINDOW}, wdt_clk {kind}: CLOCK trip "
              f"after {since}, by wdt_clk/clk ratio: {text}")


# Ratios whose period is an exact fraction of the window: n the same in every window.
EXACT = ((2.5, 250), (1.5, 150))  # (ratio, MW): n = 100


@cocotb.test()
async def stop_latency_bound(dut):
    """The longest CLOCK latency after a stop, with MIN = 1: wdt_clk stops just after an
    edge that counts in the first clocks of a window, so that window still counts 1 and
    the next one trips (at the end of window 3): CLOCK at most 2 x MW' + 3 clocks after
    the last edge (Clock monitor), at three ratios."""
    window = 100
    figures = []
    for ratio in (1.07, 3.1, 7.0):
        env, start = await watching(dut, wdt_period_for(ratio), window, 1, 0xFFFF,
                                    seed=150 + int(ratio * 10), watchdog=False)
        # Window 2 starts at the end of window 1: an edge from 2 clocks before counts in it.
        await env.wait_until(window_end(start, window, 1) - 2 * CLK_PERIOD)
        await RisingEdge(dut.wdt_clk)
        last_edge = await env.change_wdt_clock(None)
        await env.wait_until(window_end(start, window, 6))
        tripped = check_trip(env, f"ratio {ratio}, stop after a window start")
        assert tripped is not None, f"ratio {ratio}: no CLOCK trip"
        clocks = (tripped - last_edge) / CLK_PERIOD
        # The last edge counts in window 2, so window 3 is the first to count 0.
        assert tripped == window_end(start, window, 3), (
            f"ratio {ratio}: CLOCK at {tripped}, the end of window 3 is "
            f"{window_end(start, window, 3)}")
        assert clocks <= 2 * window + 3, (
            f"ratio {ratio}: CLOCK {clocks} clocks after the last edge, bound {2 * window + 3}")
        assert await env.read(wm.RegCause) == wm.CLOCK
        figures.append(f"{ratio}: {clocks:.1f}")
        await finish(env)
    print(f"FIGURE wdt clock monitor, MW {window}, MIN 1: worst-case stop, CLOCK after the "
          f"last wdt_clk edge (bound {2 * window + 3} clocks), by ratio: "
          f"{', '.join(figures)} clocks")


@cocotb.test()
async def band_edges(dut):
    """Counts exactly 100 in every window (MW x T_clk = 100 x T_wdt): bands with the count
    at MIN and at MAX do not trip, bands with it at MIN - 1 and MAX + 1 trip at the end of
    window 0; each case after a register-domain reset in operation, which clears CLOCK,
    the trip and ON. Then a fixed band 99..101 at ratios that give counts of 98/99,
    99/100, 100/101 and 101/102: just outside, inside, inside, just outside."""
    results = []
    for ratio, window in EXACT:
        period = round(CLK_PERIOD * ratio)
        assert period % 4 == 0 and window * CLK_PERIOD == 100 * period
        env = await fresh(dut, ratio, seed=200 + window)
        for low, high, trips in ((100, 100, False), (101, 0xFFFF, True), (0, 99, True),
                                 (100, 0xFFFF, False), (0, 100, False)):
            await env.reset_domain("clk")
            await env.settle()
            assert await env.read(wm.REG_MON_CTRL) == 0, "ON after rst_n"
            assert not await env.read(wm.RegCause) & wm.CLOCK, "CLOCK after rst_n"
            env.changes["trip"].clear()
            await set_band(env, window, low, high)
            start = await switch_on(env)
            await env.wait_until(window_end(start, window, 3) + CLK_PERIOD // 2)
            counts = [count for _time, count in monitor_windows(env, start)]
            assert counts == [100] * 4, f"ratio {ratio}: counts {counts}"
            tripped = check_trip(env, f"ratio {ratio}, band {low}..{high}")
            assert (tripped is not None) == trips, f"band {low}..{high}: trip {tripped}"
            if trips:
                assert tripped == window_end(start, window, 0), "not at the end of window 0"
            assert await env.read(wm.REG_MON_CNT_LO) == 100
            assert await env.read(wm.REG_MON_CNT_HI) == 0
            results.append(f"ratio {ratio} band {low}..{high}: "
                           f"{'trip' if trips else 'no trip'}")
        await finish(env)
    # A fixed band, ratios around it.
    window, low, high = 250, 99, 101
    for target, inside in ((98.5, False), (99.4, True), (100.6, True), (101.5, False)):
        period = 4 * round(window * CLK_PERIOD / target / 4)
        env, start = await watching(dut, period, window, low, high, seed=int(target * 10),
                                    watchdog=False)
        await env.wait_until(window_end(start, window, 7) + CLK_PERIOD // 2)
        counts = [count for _time, count in monitor_windows(env, start)]
        floor, ceil = wm.window_count_range(window, CLK_PERIOD, period)
        assert set(counts) <= {floor, ceil}, f"x = {target}: counts {counts}"
        tripped = check_trip(env, f"x = {target}")
        if inside:
            assert tripped is None and all(low <= count <= high for count in counts)
            assert low in counts or high in counts, f"x = {target}: no count at the edge"
        else:
            assert tripped is not None and any(count in (low - 1, high + 1) for count in counts)
        results.append(f"x {target}: counts {sorted(set(counts))} "
                       f"{'no trip' if tripped is None else 'trip'}")
        await finish(env)
    print(f"FIGURE wdt clock monitor band edges (n = 100 exactly; band 99..101 by ratio): "
          f"{'; '.join(results)}")


@cocotb.test()
async def band_rules(dut):
    """MIN > MAX trips at the end of the first window; MW = 0 and MW = 1 both make every
    clock a window (n = 0 or 1): MIN = MAX = 1 trips at the first clock without a counted
    edge, MIN = 0 with MAX = 1 never trips; MAX >= MW' never trips on a high count; a MW
    write that makes MW' - 1 <= the window timer ends the window at the next clock."""
    period = wdt_period_for(2.5)
    env, start = await watching(dut, period, 100, 50, 10, seed=300, watchdog=False)
    await env.wait_until(window_end(start, 100, 1) + CLK_PERIOD // 2)
    assert check_trip(env, "MIN > MAX") == window_end(start, 100, 0)
    await finish(env)
    trip_offsets = []
    for window in (0, 1):
        env, start = await watching(dut, period, window, 1, 1, seed=301 + window,
                                    watchdog=False)
        await env.wait_until(start + 20 * CLK_PERIOD)
        tripped = check_trip(env, f"MW {window}")
        assert tripped is not None, f"MW {window}: no trip"
        windows = monitor_windows(env, start)
        assert all(count in (0, 1) for _time, count in windows), windows
        assert windows[0][0] == start + CLK_PERIOD, f"MW {window}: first window {windows[0]}"
        trip_offsets.append((tripped - start) // CLK_PERIOD)
        await finish(env)
        env, start = await watching(dut, period, window, 0, 1, seed=303 + window,
                                    watchdog=False)
        await set_band(env, high=1)
        await env.wait_until(start + 40 * CLK_PERIOD)
        assert check_trip(env, f"MW {window}, band 0..1") is None
        await finish(env)
    # MAX = MW' with the fastest countable clock: never high.
    env, start = await watching(dut, COUNTABLE_LIMIT, 64, 0, 64, seed=305, watchdog=False)
    await env.wait_until(window_end(start, 64, 5) + CLK_PERIOD // 2)
    assert check_trip(env, "MAX = MW'") is None
    assert all(count <= 64 for _time, count in monitor_windows(env, start))
    await finish(env)
    # A window shortened in progress: MW 400 -> 50 at timer 200: ends at the next clock.
    env, start = await watching(dut, period, 400, 0, 0xFFFF, seed=306, watchdog=False)
    await env.wait_until(start + 200 * CLK_PERIOD - CLK_PERIOD // 2)
    await set_band(env, window=50)
    written = now_ps() - 2
    await env.wait_until(written + 60 * CLK_PERIOD)
    windows = monitor_windows(env, start)
    assert windows and windows[0][0] == written + CLK_PERIOD, (
        f"shortened window ended at {windows[0] if windows else None}, write at {written}")
    assert windows[1][0] == windows[0][0] + 50 * CLK_PERIOD
    await finish(env)
    print(f"FIGURE wdt clock monitor MW = 0 and 1 (MIN = MAX = 1, ratio 2.5): CLOCK "
          f"{trip_offsets[0]} and {trip_offsets[1]} clocks after ON")


@cocotb.test()
async def enable_and_lock(dut):
    """ON by MON_CTRL (bit 0; other bits and 0 ignored), with the settings at their reset
    values; nothing but rst_n switches it off (MON_CTRL 0, LOCK, wdt_rst_n, the strap
    falling); ON by the strap at the 3rd clk edge after it rises, and again after rst_n
    while the strap stays 1. LOCK freezes MW, MIN and MAX (not ON) until rst_n."""
    env = await fresh(dut, 1.9, seed=400)
    for data in (0x00, 0xFE, 0x80):
        await env.write(wm.REG_MON_CTRL, data)
        assert await env.read(wm.REG_MON_CTRL) == 0, f"MON_CTRL {data:#04x} switched it on"
    await env.write(wm.RegCtrl, 1 << wm.CtrlLockBit)  # LOCK before ON: ON still works
    for address in wm.MON_SETTINGS:
        before = await env.read(address)
        await env.write(address, before ^ 0x5A)
        assert await env.read(address) == before, f"{address:#x} written under LOCK"
    start = await switch_on(env)
    for data in (0x00, 0xFE):
        await env.write(wm.REG_MON_CTRL, data)
    await env.reset_domain("wdt", clocks=3)  # short: well inside one window of 65,535
    await env.settle()
    assert await env.read(wm.REG_MON_CTRL) == 1, "ON switched off"
    await env.wait_until(start + 200 * CLK_PERIOD)
    assert check_trip(env, "defaults, wdt_clk running") is None
    await env.reset_domain("clk")
    await env.settle()
    for address in (wm.REG_MON_CTRL, *wm.MON_SETTINGS, wm.REG_MON_CNT_LO, wm.REG_MON_CNT_HI,
                    wm.RegCtrl):
        await env.read(address)
    assert await env.read(wm.REG_MON_CTRL) == 0, "ON after rst_n with the strap 0"
    # Unlocked again after rst_n: the settings take writes.
    await set_band(env, window=0x1234, low=0x0567, high=0x89AB)
    for address, value in ((wm.REG_MON_WIN_LO, 0x34), (wm.REG_MON_WIN_HI, 0x12),
                           (wm.REG_MON_MIN_LO, 0x67), (wm.REG_MON_MIN_HI, 0x05),
                           (wm.REG_MON_MAX_LO, 0xAB), (wm.REG_MON_MAX_HI, 0x89)):
        assert await env.read(address) == value, f"{address:#x} after rst_n"
    # The strap: ON at the 3rd clk edge after it rises.
    await env.set_pin("enable_strap", 1)
    rose = now_ps()
    on_edge = env.model.clk_edge_time(env.model.clk_edges_at_or_before(rose) + 2)
    await env.wait_until(on_edge - CLK_PERIOD // 2 - 1)
    assert await env.read(wm.REG_MON_CTRL) == 0, "ON before the 3rd edge"
    assert await env.read(wm.REG_MON_CTRL) == 1, "not ON at the 3rd edge"
    await env.set_pin("enable_strap", 0)
    await env.settle()
    assert await env.read(wm.REG_MON_CTRL) == 1, "the strap falling switched it off"
    await env.set_pin("enable_strap", 1)
    await env.reset_domain("clk")
    await env.settle()
    assert await env.read(wm.REG_MON_CTRL) == 1, "not ON after rst_n with the strap 1"
    await finish(env)


@cocotb.test()
async def count_read(dut):
    """MON_COUNT of the last window: n = 200 (0xC8) at ratio 3 with MW 600, read as
    MON_CNT_LO, then MON_CNT_HI as latched by that read; wdt_clk sped up to ratio 1.5 50
    clocks before the end of window 2 (n about 216, high byte 0), so that window 3 counts
    400 (0x190): MON_CNT_LO read before window 3 ends, MON_CNT_HI after it still gives the
    high byte of window 2's count."""
    env, start = await watching(dut, 3 * CLK_PERIOD, 600, 0, 0xFFFF, seed=500,
                                watchdog=False)
    await env.wait_until(window_end(start, 600, 1) + CLK_PERIOD // 2)
    assert await env.read(wm.REG_MON_CNT_LO) == 0xC8
    assert await env.read(wm.REG_MON_CNT_HI) == 0x00
    await env.wait_until(window_end(start, 600, 2) - 50 * CLK_PERIOD)
    await env.change_wdt_clock(round(1.5 * CLK_PERIOD))
    await env.wait_until(window_end(start, 600, 3) - 4 * CLK_PERIOD)
    low = await env.read(wm.REG_MON_CNT_LO)
    await env.wait_until(window_end(start, 600, 3) + 4 * CLK_PERIOD)
    high = await env.read(wm.REG_MON_CNT_HI)
    counts = [count for _time, count in monitor_windows(env, start)]
    assert counts[3] == 400 and counts[2] >> 8 != counts[3] >> 8, f"set-up: counts {counts}"
    assert (low, high) == (counts[2] & 0xFF, counts[2] >> 8), (
        f"MON_CNT_LO {low:#04x}, MON_CNT_HI {high:#04x}: not one count ({counts[2]})")
    assert await env.read(wm.REG_MON_CNT_LO) == 0x90
    assert await env.read(wm.REG_MON_CNT_HI) == 0x01
    assert check_trip(env, "MIN 0") is None
    await finish(env)


@cocotb.test()
async def with_watchdog_causes(dut):
    """CLOCK and a watchdog-domain cause together in CAUSE, in both orders: a LATE trip,
    then wdt_clk stops (LATE | CLOCK); wdt_clk stops (CLOCK), then runs again and the
    watchdog times out (CLOCK | LATE). A wdt_rst_n held longer than a window counts as a
    stopped clock and trips CLOCK; wdt_trip and wdt_reset_req never move without wdt_clk."""
    ratio, window = 1.9, 120
    period = wdt_period_for(ratio)
    low, high = wm.window_count_range(window, CLK_PERIOD, period)
    low, high = low - 1, high + 1
    quick = wm.Config(prescale=3, closed=0, open=30)
    # LATE first.
    env, start = await watching(dut, period, window, low, high, seed=600, watchdog=False)
    await env.configure(quick)
    enabled = await env.enable()
    late = enabled + quick.open * (quick.prescale + 1)
    await wait_edge(env, late + 20)
    await env.settle()
    assert await env.read(wm.RegCause) == wm.LATE
    await env.change_wdt_clock(None)
    await env.wait_until(now_ps() + 3 * window * CLK_PERIOD)
    assert await env.read(wm.RegCause) == wm.LATE | wm.CLOCK
    assert env.model.trips() == {late: wm.LATE}
    await finish(env)
    # CLOCK first.
    env, start = await watching(dut, period, window, low, high, seed=601, watchdog=False)
    await env.configure(quick)
    enabled = await env.enable()
    await wait_edge(env, enabled + 8)
    await env.change_wdt_clock(None)
    await env.wait_until(now_ps() + 3 * window * CLK_PERIOD)
    assert await env.read(wm.RegCause) == wm.CLOCK
    assert not int(dut.wdt_trip.value) and not int(dut.wdt_reset_req.value)
    await env.change_wdt_clock(period)
    await env.wait_until(now_ps() + (quick.open + 4) * (quick.prescale + 1) * period)
    await env.settle()
    assert await env.read(wm.RegCause) == wm.CLOCK | wm.LATE
    assert list(env.model.trips().values()) == [wm.LATE]
    await finish(env)
    # A long watchdog-domain reset.
    env, start = await watching(dut, period, window, low, high, seed=602, watchdog=False)
    await env.wait_until(window_end(start, window, 1) + CLK_PERIOD // 2)
    assert check_trip(env, "before the wdt_rst_n") is None
    held = 3 * window * CLK_PERIOD // period
    await env.reset_domain("wdt", clocks=held)
    await env.settle()
    tripped = check_trip(env, "wdt_rst_n held")
    assert tripped is not None, "a long wdt_rst_n did not trip CLOCK"
    assert await env.read(wm.RegCause) == wm.CLOCK
    await finish(env)
