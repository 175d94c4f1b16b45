"""overseer_dualch tests against the model of tests/model/dualch_model.py, on the flat top:
the register port; every mode (equivalent, antivalent; automatic and manual start);
bounce on both channels and the debounce threshold; a discrepancy just inside and just
outside its time in both modes; a fault and every wrong way to clear it, then the right
way; the button limits; release dropped at the next clock on a demand and on a fault;
interrupts; LOCK; a configuration write returning a pair to WAIT_DEMAND; reset in
operation; random sequences on fixed seeds. Every read and every change of pair_release,
pair_fault and pair_irq is compared with the model clock by clock; each test also asserts
the chapter's rule it is about, so that a model and a design wrong in the same way still
fail."""

import os

import cocotb

from dualch_env import PIN_TO_LEVEL_D0, DualchEnv
from dualch_stimulus import bounce_runs, merge_runs, ticks_in_run
from model import dualch_model as dm

ADDRESSES = range(1 << dm.ADDR_WIDTH)
GLOBAL_READ_ONLY = (dm.REG_ID, dm.REG_VERSION, dm.REG_PAIRS, dm.REG_RELEASE, dm.REG_FAULT,
                    dm.REG_LEVEL_A, dm.REG_LEVEL_B, dm.REG_LEVEL_BTN)
A, B, BUTTON = 0, 1, 2


fresh = DualchEnv.started


def bit(value, index):
    return value >> index & 1


def pair_state(env, pair):
    return env.model.pair[pair].state


async def wait_state(env, pair, state, limit=400):
    await env.idle_until(lambda model: model.pair[pair].state == state, limit,
                         f"pair {pair} in {dm.STATE_NAMES[state]}")


async def wait_level(env, pair, channel, level, limit=400):
    """Idle until the filtered level of a line is `level` (the first clock it shows)."""
    await env.idle_until(lambda model: model.pair[pair].filters[channel].level == level,
                         limit, f"pair {pair} line {channel} filtered at {level}")


async def wait_ok(env, pair, limit=400):
    await env.idle_until(lambda model: model.pair[pair].terms()[0] == 1, limit,
                         f"pair {pair} OK")


async def press(env, pair, clocks):
    """The button pin pressed for `clocks` clocks from this one, then released."""
    env.set_pair(pair, button=1)
    await env.idle(clocks)
    env.set_pair(pair, button=0)


async def arm(env, pair, mode, manual, hold=4):
    """From any state but FAULT: a demand on both channels, then OK on both, then (manual
    start) a press of `hold` clocks; returns in the first clock of RELEASED."""
    env.set_contacts(pair, 0, mode)
    await wait_state(env, pair, dm.READY)
    env.set_contacts(pair, 1, mode)
    if manual:
        await wait_ok(env, pair)
        await env.idle(2)
        assert pair_state(env, pair) == dm.READY, "a manual pair released without its button"
        await press(env, pair, hold)
    await wait_state(env, pair, dm.RELEASED)


async def recover(env, pair, mode):
    """From FAULT the right way: both channels in demand, DEMAND_SEEN, button up, CLEAR;
    returns in READY."""
    env.set_contacts(pair, 0, mode)
    env.set_pair(pair, button=0)
    await env.idle_until(lambda model: model.pair[pair].demand_seen
                         and model.pair[pair].filters[BUTTON].level == 0, 400, "DEMAND_SEEN")
    await env.write(dm.REG_CLEAR, 1 << pair)
    assert pair_state(env, pair) == dm.READY, "the right clear did not leave FAULT"
    assert await env.read(dm.status_addr(pair, dm.STS_CAUSE)) == 0


async def idle_to_offset(env, lead, offset):
    """Idle so that the clock `lead` clocks after the present one is `offset` clocks after
    a tick clock (PRESCALE steady for a full period)."""
    period = env.model.prescale + 1
    await env.idle((env.model.clocks_to_tick() + offset - lead) % period)


@cocotb.test()
async def package_constants(dut):
    """The package carries the specification's identity and register-port width; a bench
    without a PAIRS override runs the default, 2."""
    assert not dm.package_mismatches(), dm.package_mismatches()
    expected = int(os.environ.get("BENCH_PAIRS", 2))
    assert len(dut.ch_a) == len(dut.ch_b) == len(dut.reset_btn) == expected
    for name in ("pair_release", "pair_fault", "pair_irq"):
        assert len(getattr(dut, name)) == expected, name


def reset_value(env, addr):
    """The value read after reset, with the pins held for some clocks: a disabled pair's
    filters follow the pins, and STATE_p shows the combinational terms of MODE 0 (both
    levels 0 are a demand)."""
    pins = env.pins
    values = {dm.REG_ID: dm.DUALCH_ID, dm.REG_VERSION: dm.VERSION, dm.REG_PAIRS: env.pairs,
              dm.REG_LEVEL_A: pins.ch_a, dm.REG_LEVEL_B: pins.ch_b,
              dm.REG_LEVEL_BTN: pins.reset_btn}
    for pair in range(env.pairs):
        ok, demand, discrepant = dm.channel_terms(bit(pins.ch_a, pair), bit(pins.ch_b, pair), 0)
        values[dm.status_addr(pair)] = ((dm.OK_BIT if ok else 0) | (dm.DEMAND_BIT if demand else 0)
                                        | (dm.DISCREPANT_BIT if discrepant else 0))
    return values.get(addr, 0)


async def check_reset_values(env):
    for addr in ADDRESSES:
        value = await env.read(addr)
        assert value == reset_value(env, addr), f"reset value of {addr:#04x}: {value:#04x}"


@cocotb.test()
async def register_port(dut):
    """Reset values of every address; write and read back in the next clock; read-only,
    unlisted and absent-pair addresses; back-to-back strobes of any kind (LOCK left out);
    rdata 0 outside reads in every idle clock."""
    env = await fresh(dut, cocotb.RANDOM_SEED)
    rng = env.rng
    await check_reset_values(env)
    for _round in range(2):
        for pair in range(dm.PAIRS_MAX):
            for offset in range(dm.PAIR_CONFIG_STRIDE):
                data = rng.randrange(256)
                addr = dm.config_addr(pair, offset)
                await env.write(addr, data)
                value = await env.read(addr)
                if pair >= env.pairs:
                    expected = 0
                elif offset == dm.CFG_CONFIG:
                    expected = data & dm.CONFIG_BITS
                else:
                    expected = data
                assert value == expected, f"{addr:#04x}: wrote {data:#04x}, read {value:#04x}"
        data = rng.randrange(256)
        await env.write(dm.REG_MASK, data)
        assert await env.read(dm.REG_MASK) == data & env.all_pairs
        for addr in (dm.REG_PRESCALE_LO, dm.REG_PRESCALE_HI):
            data = rng.randrange(4)
            await env.write(addr, data)
            assert await env.read(addr) == data
        await env.idle(rng.randrange(1, 4))
    # Switch every pair off again, so that the rest of the test runs on quiet pairs.
    for pair in range(env.pairs):
        await env.write(dm.config_addr(pair), 0)
    for addr in GLOBAL_READ_ONLY + dm.UNLISTED + (dm.REG_CLEAR,) + tuple(
            dm.status_addr(pair, offset) for pair in range(dm.PAIRS_MAX) for offset in range(3)):
        before = await env.read(addr)
        await env.write(addr, rng.randrange(256))
        after = await env.read(addr)
        if addr in dm.UNLISTED or addr == dm.REG_CLEAR:
            assert before == after == 0, f"{addr:#04x} read {before:#04x}, {after:#04x}"
        if addr in (dm.REG_ID, dm.REG_VERSION, dm.REG_PAIRS):
            assert before == after == reset_value(env, addr)
    for _ in range(400):
        addr = rng.choice(ADDRESSES)
        if rng.random() < 0.3 and addr not in (dm.REG_LOCK, dm.REG_PRESCALE_HI):
            await env.write(addr, rng.randrange(256))
        else:
            await env.read(addr)
        if rng.random() < 0.1:
            await env.idle(1)
    await env.finish()


@cocotb.test()
async def modes(dut):
    """Each mode with each start: no release from OK at start-up without a demand first;
    demand -> READY; OK -> RELEASED (automatic) or READY until a valid press (manual);
    each channel leaving OK alone, and both together, end the release; disabling the pair
    returns it to WAIT_DEMAND. Antivalent: A closed and B open is OK, the reverse a
    demand, both closed or both open discrepant."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 1)
    await env.write(dm.REG_MASK, env.all_pairs)
    case = 0
    for mode in (0, 1):
        for manual in (0, 1):
            pair = case % env.pairs
            case += 1
            where = f"pair {pair}, mode {mode}, manual {manual}"
            # The channels OK before the pair is enabled: no demand seen yet.
            env.set_contacts(pair, 1, mode)
            await env.idle(PIN_TO_LEVEL_D0 + 1)
            await env.configure(pair, mode=mode, manual=manual, disc=8, rst_min=2, rst_max=12)
            await env.idle(12)
            assert await env.state(pair) == dm.WAIT_DEMAND, f"{where}: released at start-up"
            env.set_contacts(pair, 0, mode)
            await wait_state(env, pair, dm.READY)
            value = await env.read(dm.status_addr(pair))
            assert value == dm.READY | dm.DEMAND_BIT, f"{where}: STATE {value:#04x}"
            env.set_contacts(pair, 1, mode)
            await wait_ok(env, pair)
            if manual:
                await env.idle(10)
                assert await env.state(pair) == dm.READY, f"{where}: released without a press"
                await press(env, pair, 4)
            await wait_state(env, pair, dm.RELEASED, 20)
            value = await env.read(dm.status_addr(pair))
            assert value == dm.RELEASED | dm.OK_BIT, f"{where}: STATE {value:#04x}"
            assert bit(await env.read(dm.REG_RELEASE), pair)
            for channel in (A, B):
                # One channel to its demand level for 3 clocks (inside the discrepancy time).
                a_ok, b_ok = dm.ok_levels(mode)[0]
                a_demand, b_demand = dm.ok_levels(mode)[1]
                if channel == A:
                    env.set_pair(pair, a=a_demand)
                else:
                    env.set_pair(pair, b=b_demand)
                await wait_state(env, pair, dm.WAIT_DEMAND, 20)
                value = await env.read(dm.status_addr(pair))
                assert value & dm.DISCREPANT_BIT, f"{where}: one channel not discrepant"
                env.set_pair(pair, a_ok, b_ok)
                await wait_ok(env, pair)
                await env.idle(6)
                assert await env.state(pair) == dm.WAIT_DEMAND, f"{where}: OK again re-armed"
                await arm(env, pair, mode, manual)
            # The other two discrepant levels of the mode: both closed and both open.
            for levels in ((1, 1), (0, 0)):
                if dm.channel_terms(*levels, mode)[2]:
                    env.set_pair(pair, *levels)
                    await wait_state(env, pair, dm.WAIT_DEMAND, 20)
                    value = await env.read(dm.status_addr(pair))
                    assert value & dm.DISCREPANT_BIT, f"{where}: {levels} not discrepant"
                    env.set_contacts(pair, 1, mode)
                    await wait_ok(env, pair)
                    await arm(env, pair, mode, manual)
            env.set_contacts(pair, 0, mode)
            await wait_state(env, pair, dm.WAIT_DEMAND, 20)
            await wait_state(env, pair, dm.READY, 20)
            await env.write(dm.config_addr(pair), 0)
            assert pair_state(env, pair) == dm.WAIT_DEMAND
            assert await env.read(dm.REG_FAULT) == 0
    await env.finish()


@cocotb.test()
async def bounce(dut):
    """P = 3, D = 4: chatter on both channels of a released pair, every run away shorter
    than (D - 1) x (P + 1) clocks, keeps the release and the levels; bouncing openings and
    closings of both channels, skewed, are each accepted once at their end; the button
    bounces too. With T above the skew no fault."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 2)
    rng = env.rng
    prescale, debounce = 3, 4
    await env.set_prescale(prescale)
    for mode in (0, 1):
        pair = env.pairs - 1 - mode % env.pairs
        await env.configure(pair, mode=mode, manual=0, debounce=debounce, disc=60,
                            rst_min=1, rst_max=200)
        await arm(env, pair, mode, 0)
        ok_a, ok_b = dm.ok_levels(mode)[0]
        for burst in range(6):
            start = len(env.model.events)
            opening = burst % 2 == 1
            if not opening:  # chatter: each channel bounces and settles where it was
                runs = [bounce_runs(rng, ok_a, debounce, prescale, ok_a),
                        bounce_runs(rng, ok_b, debounce, prescale, ok_b)]
            else:  # an opening and a closing, each a bouncing transition
                runs = [bounce_runs(rng, ok_a, debounce, prescale, ok_a ^ 1),
                        [(ok_b, rng.randrange(0, 20))]
                        + bounce_runs(rng, ok_b, debounce, prescale, ok_b ^ 1)]
            runs.append(bounce_runs(rng, 0, debounce, prescale, 0))
            for levels, clocks in merge_runs(runs):
                env.set_pair(pair, a=levels[A], b=levels[B], button=levels[BUTTON])
                await env.idle(clocks)
            if opening:
                # ... and the closing back, bouncing the same way.
                for levels, clocks in merge_runs([
                        bounce_runs(rng, ok_a ^ 1, debounce, prescale, ok_a),
                        bounce_runs(rng, ok_b ^ 1, debounce, prescale, ok_b)]):
                    env.set_pair(pair, a=levels[A], b=levels[B])
                    await env.idle(clocks)
            await env.idle(debounce * (prescale + 1) + 4)
            accepts = env.model.events_since(start, "accept", pair)
            per_line = [[event for event in accepts if event.detail[0] == line]
                        for line in (A, B, BUTTON)]
            if not opening:
                assert accepts == [], f"burst {burst}: chatter accepted {accepts}"
                assert pair_state(env, pair) == dm.RELEASED, f"burst {burst}: release lost"
            else:
                assert [len(line) for line in per_line] == [2, 2, 0], (
                    f"burst {burst}: accepts {accepts}")
                assert pair_state(env, pair) == dm.RELEASED, f"burst {burst}: not re-armed"
            assert not env.model.events_since(start, "fault"), f"burst {burst}: a fault"
        value = await env.read(dm.status_addr(pair))
        assert value == dm.RELEASED | dm.OK_BIT
    await env.finish()


@cocotb.test()
async def debounce_threshold(dut):
    """A pulse on each line (A, B, button) whose run of s covers D - 1 and D tick clocks,
    as the shortest and the longest such run, at P = 0 and P = 2 and D = 1, 2 and 5: D - 1
    is rejected, D is accepted at the end of the D-th tick clock of the run; a run broken
    by one clock back at L starts again."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 3)
    pair = env.pairs - 1
    model = env.model
    shortest = {}
    for prescale in (0, 2):
        await env.set_prescale(prescale)
        await env.idle(2 * prescale + 2)
        period = prescale + 1
        for debounce in (1, 2, 5):
            # Manual start with long limits: the button is watched but never faults here.
            await env.configure(pair, mode=0, manual=1, debounce=debounce, disc=2000,
                                rst_min=0, rst_max=2000)
            for line in (A, B, BUTTON):
                for ticks in (debounce - 1, debounce):
                    for start_offset in (0, 1) if prescale else (0,):
                        if ticks == 0:
                            continue
                        # Shortest run with `ticks` tick clocks from a tick clock; longest
                        # from the clock after one.
                        length = (ticks * period + prescale if start_offset
                                  else (ticks - 1) * period + 1)
                        await idle_to_offset(env, dm.SYNC_STAGES, start_offset)
                        run_start = env.clock_index + dm.SYNC_STAGES
                        next_tick = run_start + (prescale if start_offset else 0)
                        assert ticks_in_run(run_start, length, next_tick, period) == ticks
                        mark = len(model.events)
                        level = env.pin(pair, line)
                        env.set_pair(pair, **{("a", "b", "button")[line]: level ^ 1})
                        await env.idle(length)
                        env.set_pair(pair, **{("a", "b", "button")[line]: level})
                        await env.idle(debounce * period + 6)
                        accepts = [event for event in model.events_since(mark, "accept", pair)
                                   if event.detail[0] == line]
                        where = f"P {prescale}, D {debounce}, line {line}, run {length}"
                        if ticks < debounce:
                            assert accepts == [], f"{where}: accepted {accepts}"
                            continue
                        accept_clock = next_tick + (debounce - 1) * period
                        assert [(event.clock, event.detail) for event in accepts] == [
                            (accept_clock, (line, level ^ 1)),
                            (accepts[-1].clock, (line, level))], f"{where}: {accepts}"
                        key = (prescale, debounce)
                        shortest[key] = min(shortest.get(key, 1 << 20), length)
                # A run one clock short of acceptance, broken by one clock at L, then the
                # same again: never accepted.
                if debounce >= 2:
                    mark = len(model.events)
                    level = env.pin(pair, line)
                    name = ("a", "b", "button")[line]
                    for _ in range(2):
                        env.set_pair(pair, **{name: level ^ 1})
                        await env.idle((debounce - 1) * period)
                        env.set_pair(pair, **{name: level})
                        await env.idle(1)
                    await env.idle(debounce * period + 4)
                    assert not [event for event in model.events_since(mark, "accept", pair)
                                if event.detail[0] == line], f"broken run accepted, D {debounce}"
        await env.check_outputs()
    for (prescale, debounce), clocks in sorted(shortest.items()):
        dut._log.info(f"FIGURE dualch debounce: shortest accepted run {clocks} clocks at "
                      f"P = {prescale}, D = {debounce} (specification: (D - 1) x (P + 1) + 1 "
                      f"= {(debounce - 1) * (prescale + 1) + 1})")
    await env.finish()


@cocotb.test()
async def discrepancy_time(dut):
    """T = 3 ticks at P = 2, both modes: one channel leaves OK and the other follows
    after a discrepant run of T x (P + 1) clocks from a tick clock and (T + 1) x (P + 1)
    - 1 from the clock after one (just inside: no fault), and one clock longer (just
    outside: a fault with DISCREPANCY or ANTIVALENCE at the (T + 1)-th tick clock, the
    last discrepant clock). Then a T lowered below a running count faults at the next
    tick clock after the write."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 4)
    model = env.model
    prescale, disc = 2, 3
    period = prescale + 1
    await env.set_prescale(prescale)
    await env.idle(2 * period)
    measured = {}
    for mode in (0, 1):
        pair = mode % env.pairs
        cause = dm.ANTIVALENCE if mode else dm.DISCREPANCY
        await env.configure(pair, mode=mode, disc=disc, rst_min=1, rst_max=100)
        await arm(env, pair, mode, 0)
        (a_ok, b_ok), (a_demand, b_demand) = dm.ok_levels(mode)
        for first in (B, A):
            for start_offset in (0, 1):
                for outside in (0, 1):
                    length = (disc * period if start_offset == 0
                              else (disc + 1) * period - 1) + outside
                    where = (f"mode {mode}, {'AB'[first]} first, run from tick + "
                             f"{start_offset}, {length} clocks")
                    await idle_to_offset(env, PIN_TO_LEVEL_D0, start_offset)
                    run_start = env.clock_index + PIN_TO_LEVEL_D0
                    mark = len(model.events)
                    if first == B:
                        env.set_pair(pair, b=b_demand)
                    else:
                        env.set_pair(pair, a=a_demand)
                    await env.idle(length)
                    env.set_pair(pair, a_demand, b_demand)
                    await env.idle(PIN_TO_LEVEL_D0 + 2)
                    faults = model.events_since(mark, "fault", pair)
                    if not outside:
                        assert faults == [], f"{where}: fault inside the time: {faults}"
                        assert pair_state(env, pair) == dm.READY, where
                        measured.setdefault(("tolerated", start_offset), length)
                    else:
                        assert [(event.clock, event.detail) for event in faults] == [
                            (run_start + length - 1, cause)], f"{where}: {faults}"
                        rises = env.rises("pair_fault", pair, run_start)
                        assert rises == [run_start + length], f"{where}: pair_fault {rises}"
                        assert await env.read(dm.status_addr(pair, dm.STS_CAUSE)) == cause
                        measured[("fault", start_offset)] = rises[0] - run_start
                        await recover(env, pair, mode)
                    env.set_contacts(pair, 1, mode)
                    await wait_state(env, pair, dm.RELEASED, 40)
        # T lowered below a running count: C reaches 2, DISC_LO := 1.
        await env.write16(dm.config_addr(pair, dm.CFG_DISC_LO), 6)
        await arm(env, pair, mode, 0)
        await idle_to_offset(env, PIN_TO_LEVEL_D0, 1)
        mark = len(model.events)
        env.set_pair(pair, b=b_demand)
        await env.idle(PIN_TO_LEVEL_D0 + 2 * period)
        assert model.pair[pair].disc_count == 2 and model.events_since(mark, "fault") == []
        write_clock = env.clock_index
        to_tick = model.clocks_to_tick()
        first_tick = write_clock + (to_tick if to_tick else period)
        await env.write(dm.config_addr(pair, dm.CFG_DISC_LO), 1)
        await env.idle(2 * period)
        faults = model.events_since(mark, "fault", pair)
        assert [(event.clock, event.detail) for event in faults] == [(first_tick, cause)], (
            f"mode {mode}: T lowered: {faults}, first tick {first_tick}")
        await recover(env, pair, mode)
        await env.write16(dm.config_addr(pair, dm.CFG_DISC_LO), disc)
    await env.check_outputs()
    dut._log.info(
        f"FIGURE dualch discrepancy time T = {disc}, P = {prescale}: fault after "
        f"{measured[('fault', 0)]} discrepant clocks from a tick clock and "
        f"{measured[('fault', 1)]} from the clock after one; tolerated "
        f"{measured[('tolerated', 0)]} and {measured[('tolerated', 1)]} "
        f"(specification: fault after T x (P + 1) + 1 = {disc * period + 1} to "
        f"(T + 1) x (P + 1) = {(disc + 1) * period} clocks)")
    await env.finish()


@cocotb.test()
async def fault_and_clear(dut):
    """A discrepancy fault, then every wrong way to clear it: CLEAR without a demand;
    re-arm on one channel only (each); CLEAR in the very clock the demand first shows;
    CLEAR with the button held (held far beyond MAX: no stuck, no short press, no PENDING
    in FAULT); then the right way. In READY: a press too short (ignored, counted, PENDING),
    a press that began before the channels were OK (no release), a press too long (fault
    RESET_STUCK, not clearable while held); presses of exactly MIN and exactly MAX ticks
    release. A CLEAR outside FAULT clears SHORT_COUNT, and a short press that ends in the
    CLEAR's clock counts 1."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 5)
    model = env.model
    pair = env.pairs - 1
    rst_min, rst_max, mode = 3, 10, 0
    clear = 1 << pair
    await env.configure(pair, mode=mode, manual=1, disc=4, rst_min=rst_min, rst_max=rst_max)
    await arm(env, pair, mode, 1, hold=rst_min)
    env.set_pair(pair, a=0)
    await wait_state(env, pair, dm.FAULT, 40)
    assert await env.read(dm.status_addr(pair, dm.STS_CAUSE)) == dm.DISCREPANCY
    assert bit(await env.read(dm.REG_FAULT), pair)
    # CLEAR without a demand on both channels.
    await env.write(dm.REG_CLEAR, clear)
    await env.idle(2)
    assert await env.read(dm.status_addr(pair)) & 0x7 == dm.FAULT, "cleared without re-arm"
    # Re-arm on one channel only: A closed again (OK), then B alone open.
    for a, b in ((1, 1), (1, 0), (1, 1)):
        env.set_pair(pair, a, b)
        await env.idle(PIN_TO_LEVEL_D0 + 2)
        await env.write(dm.REG_CLEAR, clear)
        value = await env.read(dm.status_addr(pair))
        assert value & 0x7 == dm.FAULT, f"cleared with a = {a}, b = {b}: {value:#04x}"
    # Both open: CLEAR in the clock in which the demand first shows is too early.
    env.set_pair(pair, 0, 0)
    await env.idle_until(lambda m: m.pair[pair].terms()[1] == 1, 20, "demand")
    assert model.pair[pair].demand_seen == 0
    await env.write(dm.REG_CLEAR, clear)
    value = await env.read(dm.status_addr(pair))
    assert value & 0x7 == dm.FAULT | dm.DEMAND_SEEN_BIT, f"STATE {value:#04x}"
    # The button held in FAULT, far beyond MAX, and CLEAR while it is held.
    await env.write(dm.REG_PENDING, clear)
    env.set_pair(pair, button=1)
    await wait_level(env, pair, BUTTON, 1, 10)
    await env.idle(3 * rst_max)
    await env.write(dm.REG_CLEAR, clear)
    assert pair_state(env, pair) == dm.FAULT, "cleared with the button held"
    env.set_pair(pair, button=0)
    await wait_level(env, pair, BUTTON, 0, 10)
    await env.idle(2)
    assert await env.read(dm.status_addr(pair, dm.STS_CAUSE)) == dm.DISCREPANCY
    assert await env.read(dm.status_addr(pair, dm.STS_SHORT_COUNT)) == 0
    assert bit(await env.read(dm.REG_PENDING), pair) == 0, "PENDING from the button in FAULT"
    # The right way.
    await env.write(dm.REG_CLEAR, clear)
    value = await env.read(dm.status_addr(pair))
    assert value & 0x7 == dm.READY, f"right clear: STATE {value:#04x}"
    assert await env.read(dm.status_addr(pair, dm.STS_CAUSE)) == 0
    assert bit(await env.read(dm.REG_PENDING), pair), "no PENDING from the clear"
    # READY with OK: a press one tick short, then a one-clock press: ignored and counted.
    env.set_contacts(pair, 1, mode)
    await wait_ok(env, pair)
    for count, clocks in ((1, rst_min - 1), (2, 1)):
        await env.write(dm.REG_PENDING, clear)
        await press(env, pair, clocks)
        await env.idle(PIN_TO_LEVEL_D0 + 2)
        assert pair_state(env, pair) == dm.READY, "released by a short press"
        assert await env.read(dm.status_addr(pair, dm.STS_SHORT_COUNT)) == count
        assert bit(await env.read(dm.REG_PENDING), pair), "no PENDING from a short press"
    # A press that began while the channels were open: valid length, no release.
    env.set_contacts(pair, 0, mode)
    await env.idle(PIN_TO_LEVEL_D0 + 1)
    env.set_pair(pair, button=1)
    await env.idle(2)
    env.set_contacts(pair, 1, mode)
    await env.idle(PIN_TO_LEVEL_D0 + 1)
    mark = len(model.events)
    env.set_pair(pair, button=0)
    await env.idle(PIN_TO_LEVEL_D0 + 3)
    presses = model.events_since(mark, "press", pair)
    assert [event.detail for event in presses] == [False], f"press events {presses}"
    assert pair_state(env, pair) == dm.READY, "a press from before OK released the pair"
    # A press one tick too long: RESET_STUCK; not clearable while the button is held.
    await wait_ok(env, pair)
    mark = len(model.events)
    pressed = env.clock_index
    env.set_pair(pair, button=1)
    await wait_state(env, pair, dm.FAULT, 2 * rst_max + 10)
    faults = model.events_since(mark, "fault", pair)
    assert [event.detail for event in faults] == [dm.RESET_STUCK], f"faults {faults}"
    rise = [event.clock + 1 for event in model.events_since(mark, "accept", pair)
            if event.detail == (BUTTON, 1)]
    assert faults[0].clock - rise[0] == rst_max, (
        f"r rose in clock {rise[0]}, stuck in clock {faults[0].clock}: not the "
        f"(MAX + 1)-th tick clock of the press")
    assert env.rises("pair_release", pair, pressed) == []
    assert await env.read(dm.status_addr(pair, dm.STS_CAUSE)) == dm.RESET_STUCK
    env.set_contacts(pair, 0, mode)
    await env.idle_until(lambda m: m.pair[pair].demand_seen, 40, "DEMAND_SEEN")
    await env.write(dm.REG_CLEAR, clear)
    assert pair_state(env, pair) == dm.FAULT, "a stuck button cleared while held"
    await recover(env, pair, mode)
    # Presses of exactly MIN and exactly MAX ticks release (P = 0: a tick a clock).
    for hold in (rst_min, rst_max):
        await arm(env, pair, mode, 1, hold=hold)
        assert pair_state(env, pair) == dm.RELEASED
    # CLEAR outside FAULT clears SHORT_COUNT only; two short presses, then one that ends
    # in the clock of a CLEAR: 1.
    await env.write(dm.REG_CLEAR, clear)
    assert await env.read(dm.status_addr(pair, dm.STS_SHORT_COUNT)) == 0
    assert pair_state(env, pair) == dm.RELEASED, "CLEAR outside FAULT changed the state"
    for _ in range(2):
        await press(env, pair, 1)
        await env.idle(PIN_TO_LEVEL_D0 + 2)
    assert await env.read(dm.status_addr(pair, dm.STS_SHORT_COUNT)) == 2
    env.set_pair(pair, button=1)
    await env.idle(1)
    env.set_pair(pair, button=0)
    await env.idle_until(lambda m: m.pair[pair].filters[BUTTON].level == 0
                         and m.pair[pair].button_before == 1, 10, "the end of a press")
    await env.write(dm.REG_CLEAR, clear)
    assert await env.read(dm.status_addr(pair, dm.STS_SHORT_COUNT)) == 1
    assert pair_state(env, pair) == dm.RELEASED
    await env.finish()


@cocotb.test()
async def short_count_saturates(dut):
    """256 one-clock presses on a manual pair: SHORT_COUNT stops at 255."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 6)
    pair = 0
    await env.configure(pair, mode=0, manual=1, rst_min=2, rst_max=9)
    for _ in range(256):
        await press(env, pair, 1)
        await env.idle(2)
    await env.idle(PIN_TO_LEVEL_D0)
    assert await env.read(dm.status_addr(pair, dm.STS_SHORT_COUNT)) == dm.SHORT_COUNT_MAX
    assert pair_state(env, pair) == dm.READY
    await env.finish()


@cocotb.test()
async def release_drop(dut):
    """pair_release is 0 in the clock after a channel leaves OK (each channel, both
    modes, and both together: a demand), with LEVEL_A/B read in every clock; and in the
    clock after a fault condition (a button held too long in RELEASED), in the clock in
    which pair_fault rises."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 7)
    model = env.model
    after_level, after_pin, after_fault = set(), set(), set()
    for mode in (0, 1):
        pair = (env.pairs - 1) if mode else 0
        await env.configure(pair, mode=mode, manual=0, disc=10)
        (a_ok, b_ok), (a_demand, b_demand) = dm.ok_levels(mode)
        for opened in ((A,), (B,), (A, B)):
            await arm(env, pair, mode, 0)
            pin_clock = env.clock_index
            env.set_pair(pair, a=a_demand if A in opened else None,
                         b=b_demand if B in opened else None)
            line = opened[0]
            register = dm.REG_LEVEL_A if line == A else dm.REG_LEVEL_B
            ok_level = (a_ok, b_ok)[line]
            for _ in range(10):
                if bit(await env.read(register), pair) != ok_level:
                    break
            else:
                raise AssertionError(f"mode {mode}: level of line {line} never changed")
            level_clock = env.clock_index - 1
            falls = env.falls("pair_release", pair, pin_clock)
            assert falls == [level_clock + 1], (
                f"mode {mode}, opened {opened}: level in clock {level_clock}, release fell "
                f"in {falls}")
            after_level.add(falls[0] - level_clock)
            after_pin.add(falls[0] - pin_clock)
            env.set_pair(pair, a_demand, b_demand)
            await wait_state(env, pair, dm.READY, 20)
        await env.write(dm.config_addr(pair), dm.ENABLE | dm.START | (dm.MODE if mode else 0))
        await env.write16(dm.config_addr(pair, dm.CFG_RST_MAX_LO), 6)
        await env.write16(dm.config_addr(pair, dm.CFG_RST_MIN_LO), 1)
        await arm(env, pair, mode, 1, hold=3)
        mark = len(model.events)
        env.set_pair(pair, button=1)
        await wait_state(env, pair, dm.FAULT, 40)
        faults = model.events_since(mark, "fault", pair)
        assert [event.detail for event in faults] == [dm.RESET_STUCK]
        await env.idle(1)
        condition = faults[0].clock
        falls = env.falls("pair_release", pair, condition - 1)
        rises = env.rises("pair_fault", pair, condition - 1)
        assert falls == rises == [condition + 1], (
            f"stuck in clock {condition}: release fell {falls}, fault rose {rises}")
        after_fault.add(falls[0] - condition)
        await recover(env, pair, mode)
    await env.check_outputs()
    dut._log.info(f"FIGURE dualch release drop after a channel leaves OK: "
                  f"{sorted(after_level)} clock(s) after the filtered level changes "
                  f"(specification: the next clock); {sorted(after_pin)} clocks after the "
                  f"pin at D = 0")
    dut._log.info(f"FIGURE dualch release drop after a fault condition: "
                  f"{sorted(after_fault)} clock(s), with pair_fault in the same clock "
                  f"(specification: the next clock)")
    await env.finish()


@cocotb.test()
async def interrupts(dut):
    """PENDING is set by every STATE change and by a short press; pair_irq = PENDING and
    MASK; a PENDING write clears the bits written 1; an acknowledge in the clock of a
    change keeps PENDING but drops pair_irq for one clock, so the change makes a new
    rising edge; bits at or above PAIRS ignore writes."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 8)
    model = env.model
    pair = env.pairs - 1
    clear = 1 << pair
    await env.write(dm.REG_MASK, 0xFF)
    assert await env.read(dm.REG_MASK) == env.all_pairs
    await env.write(dm.REG_PENDING, 0xFF)
    await env.configure(pair, mode=0, manual=0, disc=20)
    env.set_contacts(pair, 0, 0)
    await wait_state(env, pair, dm.READY, 20)
    await env.idle(1)
    assert bit(env.output_at("pair_irq", env.clock_index - 1), pair), "no irq on READY"
    await env.write(dm.REG_PENDING, clear)
    await env.idle(1)
    assert not bit(env.output_at("pair_irq", env.clock_index - 1), pair)
    # MASK 0: PENDING set by RELEASED, no irq; MASK 1: irq.
    await env.write(dm.REG_MASK, 0)
    env.set_contacts(pair, 1, 0)
    await wait_state(env, pair, dm.RELEASED, 20)
    await env.idle(2)
    assert bit(await env.read(dm.REG_PENDING), pair)
    assert not bit(env.output_at("pair_irq", env.clock_index - 1), pair)
    await env.write(dm.REG_MASK, clear)
    await env.idle(1)
    assert bit(env.output_at("pair_irq", env.clock_index - 1), pair)
    await env.write(dm.REG_PENDING, clear)
    # An acknowledge in the clock whose edge changes STATE (RELEASED -> WAIT_DEMAND).
    env.set_pair(pair, a=0)
    await env.idle_until(lambda m: m.pair[pair].terms()[0] == 0, 20, "not OK")
    ack_clock = env.clock_index
    await env.write(dm.REG_PENDING, clear)
    await env.idle(3)
    assert pair_state(env, pair) == dm.WAIT_DEMAND
    assert bit(await env.read(dm.REG_PENDING), pair), "the change lost to the acknowledge"
    irq = [bit(env.output_at("pair_irq", clock), pair) for clock in range(ack_clock,
                                                                           ack_clock + 3)]
    assert irq[1] == 0 and irq[2] == 1, f"pair_irq around the acknowledge: {irq}"
    env.set_pair(pair, a=0, b=0)
    await wait_state(env, pair, dm.READY, 20)
    # A short press on a manual pair sets PENDING.
    await env.write(dm.config_addr(pair), dm.ENABLE | dm.START)
    await env.write16(dm.config_addr(pair, dm.CFG_RST_MIN_LO), 3)
    await env.idle(4)
    await env.write(dm.REG_PENDING, clear)
    mark = len(model.events)
    await press(env, pair, 1)
    await env.idle(PIN_TO_LEVEL_D0 + 2)
    assert model.events_since(mark, "short", pair) and not model.events_since(mark, "state")
    assert bit(await env.read(dm.REG_PENDING), pair), "no PENDING from a short press"
    await env.finish()


@cocotb.test()
async def lock(dut):
    """LOCK: a write of 0 is ignored; once set, every configuration register (PRESCALE
    and 0x10..0x2F) ignores writes and a released pair stays released; MASK, PENDING and
    CLEAR still work; LOCK cannot be cleared but by reset, which clears it."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 9)
    rng = env.rng
    pair = 0
    await env.configure(pair, mode=1, manual=0, disc=9, rst_min=1, rst_max=30)
    await arm(env, pair, 1, 0)
    for data in (0x00, 0xFE):
        await env.write(dm.REG_LOCK, data)
        assert await env.read(dm.REG_LOCK) == 0
    await env.write(dm.REG_LOCK, 0x01)
    assert await env.read(dm.REG_LOCK) == 1
    before = {addr: await env.read(addr) for addr in range(dm.REG_PRESCALE_LO,
                                                           dm.REG_PRESCALE_HI + 1)}
    before.update({addr: await env.read(addr) for addr in range(0x10, 0x30)})
    for addr in before:
        await env.write(addr, rng.randrange(256) | 0x01)
        assert pair_state(env, pair) == dm.RELEASED, f"locked write of {addr:#04x} disarmed"
    for addr, value in before.items():
        assert await env.read(addr) == value, f"locked register {addr:#04x} changed"
    await env.write(dm.REG_LOCK, 0)
    assert await env.read(dm.REG_LOCK) == 1
    await env.write(dm.REG_MASK, 1)
    assert await env.read(dm.REG_MASK) == 1
    await env.write(dm.REG_PENDING, 1)
    assert await env.read(dm.REG_PENDING) == 0
    # The pair still works under LOCK: a demand, re-arm, and a fault cleared by CLEAR.
    env.set_pair(pair, b=1)
    await wait_state(env, pair, dm.FAULT, 80)
    await recover(env, pair, 1)
    env.set_contacts(pair, 1, 1)
    await wait_state(env, pair, dm.RELEASED, 20)
    await env.reset_pulse()
    assert await env.read(dm.REG_LOCK) == 0
    await env.write(dm.config_addr(pair, dm.CFG_DEBOUNCE), 7)
    assert await env.read(dm.config_addr(pair, dm.CFG_DEBOUNCE)) == 7
    await env.finish()


@cocotb.test()
async def config_write_returns_to_wait_demand(dut):
    """A write to each of a released pair's eight configuration registers, with its value
    unchanged, returns it to WAIT_DEMAND (pair_release 0 in the next clock); writes to
    another pair's registers, PRESCALE, MASK and PENDING do not. In FAULT a configuration
    write, ENABLE = 0 included, leaves the pair in FAULT; a clear while disabled goes to
    READY and then to WAIT_DEMAND. A disabled pair's filters follow the pins with no
    debounce and no discrepancy check."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 10)
    pair = env.pairs - 1
    config = dm.ENABLE
    await env.configure(pair, mode=0, manual=0, debounce=1, disc=5, rst_min=1, rst_max=9)
    for offset in range(dm.PAIR_CONFIG_STRIDE):
        await arm(env, pair, 0, 0)
        addr = dm.config_addr(pair, offset)
        value = await env.read(addr)
        write_clock = env.clock_index
        await env.write(addr, value)
        assert pair_state(env, pair) == dm.WAIT_DEMAND, f"write of {addr:#04x} kept RELEASED"
        await env.idle(1)
        assert env.falls("pair_release", pair, write_clock) == [write_clock + 1]
        await env.idle(10)
        assert pair_state(env, pair) == dm.WAIT_DEMAND, "re-armed without a demand"
    await arm(env, pair, 0, 0)
    others = [dm.REG_PRESCALE_LO, dm.REG_PRESCALE_HI, dm.REG_MASK, dm.REG_PENDING]
    if env.pairs > 1:
        others += [dm.config_addr(0, offset) for offset in range(dm.PAIR_CONFIG_STRIDE)]
    for addr in others:
        await env.write(addr, await env.read(addr))
        await env.idle(1)
        assert pair_state(env, pair) == dm.RELEASED, f"write of {addr:#04x} disarmed"
    # FAULT: configuration writes keep it, ENABLE = 0 too.
    env.set_pair(pair, a=0)
    await wait_state(env, pair, dm.FAULT, 40)
    await env.write(dm.config_addr(pair), config)
    await env.write(dm.config_addr(pair, dm.CFG_DISC_LO), 5)
    await env.write(dm.config_addr(pair), 0)
    await env.idle(2)
    assert pair_state(env, pair) == dm.FAULT, "a configuration write left FAULT"
    env.set_pair(pair, a=0, b=0)
    await env.idle_until(lambda m: m.pair[pair].demand_seen, 20, "DEMAND_SEEN while disabled")
    await env.write(dm.REG_CLEAR, 1 << pair)
    assert pair_state(env, pair) == dm.READY
    await env.idle(1)
    assert pair_state(env, pair) == dm.WAIT_DEMAND, "disabled pair stayed READY"
    # Disabled: the filters follow the pins in 3 clocks whatever D; no discrepancy fault.
    await env.write(dm.config_addr(pair, dm.CFG_DEBOUNCE), 50)
    env.set_pair(pair, a=1, b=0, button=1)
    await env.idle(PIN_TO_LEVEL_D0)
    assert bit(await env.read(dm.REG_LEVEL_A), pair) == 1
    assert bit(await env.read(dm.REG_LEVEL_BTN), pair) == 1
    await env.idle(200)
    assert pair_state(env, pair) == dm.WAIT_DEMAND
    assert await env.read(dm.status_addr(pair, dm.STS_CAUSE)) == 0
    await env.finish()


@cocotb.test()
async def reset_in_operation(dut):
    """Reset with a pair released, another in FAULT, LOCK, MASK and PENDING set and a
    button held: pair_release falls at the 2nd rising edge after rst_n falls (the block
    runs on through the 1st); every register reads its reset value after it; with the
    channels still OK the pair, enabled again, waits for a demand before it releases (the
    start-up test)."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 11)
    pair = 0
    await env.write(dm.REG_MASK, env.all_pairs)
    await env.configure(pair, mode=0, manual=0, disc=6)
    await arm(env, pair, 0, 0)
    if env.pairs > 1:
        other = env.pairs - 1
        await env.configure(other, mode=1, manual=1, disc=2, rst_min=1, rst_max=50)
        env.set_pair(other, a=1, b=1, button=1)
        await wait_state(env, other, dm.FAULT, 40)
    await env.write(dm.REG_LOCK, 1)
    await env.idle(env.rng.randrange(1, 9))
    reset_clock = env.clock_index
    await env.reset_pulse(env.rng.randrange(1, 5))
    # rst_n falls in clock reset_clock: the 1st edge (ending it) raises the reset, the 2nd
    # (ending reset_clock + 1) resets every flop, so the release is 0 in reset_clock + 2.
    assert env.falls("pair_release", pair, reset_clock - 1) == [reset_clock + 2], (
        f"rst_n fell in clock {reset_clock}: release fell in "
        f"{env.falls('pair_release', pair, reset_clock - 1)}")
    dut._log.info(f"FIGURE dualch release drop at reset: at rising edge "
                  f"{env.falls('pair_release', pair, reset_clock - 1)[0] - reset_clock} "
                  f"after rst_n falls (specification: the 2nd rising edge)")
    await check_reset_values(env)
    await env.configure(pair, mode=0, manual=0, disc=6)
    await env.idle(30)
    assert pair_state(env, pair) == dm.WAIT_DEMAND, "released after reset without a demand"
    await arm(env, pair, 0, 0)
    await env.finish()


def random_config(rng):
    mode = rng.randrange(2)
    manual = rng.random() < 0.5
    rst_min = rng.choice((0, 1, 2, 3, 4, 4))
    return dict(enable=int(rng.random() < 0.9), mode=mode, manual=int(manual),
                debounce=rng.choice((0, 0, 1, 2, 3)), disc=rng.randrange(0, 24),
                rst_min=rst_min, rst_max=rst_min + rng.randrange(0, 14))


@cocotb.test()
async def random_sequences(dut):
    """Random contacts with bounce and skew, buttons, configuration writes, clears,
    acknowledges, MASK writes and reads of any address, on a fixed seed, with a reset in
    operation half way; everything against the model. The run must reach RELEASED, FAULT
    with each cause, a successful clear and a short press, so that it tests them."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 12)
    rng = env.rng
    model = env.model
    configs = {}

    async def set_up():
        await env.set_prescale(rng.choice((0, 0, 1, 3)))
        for pair in range(env.pairs):
            configs[pair] = random_config(rng)
            await env.configure(pair, **configs[pair])
        await env.write(dm.REG_MASK, rng.randrange(1 << env.pairs))

    await set_up()
    steps = 1200
    for step in range(steps):
        if step == steps // 2:
            await env.reset_pulse(rng.randrange(1, 4))
            await set_up()
        pair = rng.randrange(env.pairs)
        mode = model.pair[pair].mode
        choice = rng.random()
        if choice < 0.35:
            # Both channels to OK or to demand, B skewed by up to about T ticks, bouncing.
            ok = rng.randrange(2)
            (a_to, b_to) = dm.ok_levels(mode)[0 if ok else 1]
            period = model.prescale + 1
            skew = rng.randrange(0, (configs[pair]["disc"] + 2) * period + 1)
            debounce = max(configs[pair]["debounce"], 1)
            runs_a = bounce_runs(rng, env.pin(pair, A), debounce, model.prescale, a_to)
            runs_b = [(env.pin(pair, B), skew)] + bounce_runs(
                rng, env.pin(pair, B), debounce, model.prescale, b_to)
            for levels, clocks in merge_runs([runs_a, runs_b]):
                env.set_pair(pair, a=levels[0], b=levels[1])
                await env.idle(clocks)
        elif choice < 0.45:
            # One channel alone.
            channel = rng.randrange(2)
            env.set_pair(pair, **{("a", "b")[channel]: env.pin(pair, channel) ^ 1})
            await env.idle(rng.randrange(1, 30))
        elif choice < 0.6:
            period = model.prescale + 1
            rst_min, rst_max = configs[pair]["rst_min"], configs[pair]["rst_max"]
            # Short, within the limits or too long, plus what the filter takes (D ticks).
            filtered = configs[pair]["debounce"] * period
            low, high = ((1, max(rst_min, 1) * period), (rst_min * period + 1,
                         (rst_max + 1) * period), ((rst_max + 1) * period,
                                                   (rst_max + 3) * period))[rng.randrange(3)]
            await press(env, pair, filtered + rng.randrange(low, max(high, low) + 1))
            await env.idle(rng.randrange(1, 6))
        elif choice < 0.72:
            if model.pair[pair].state == dm.FAULT and rng.random() < 0.6:
                env.set_contacts(pair, 0, mode)
                if rng.random() < 0.8:
                    env.set_pair(pair, button=0)
                await env.idle(rng.randrange(0, 12))
            await env.write(dm.REG_CLEAR, rng.randrange(1 << env.pairs) | 1 << pair)
        elif choice < 0.8:
            await env.write(dm.REG_PENDING, rng.randrange(256))
        elif choice < 0.84:
            configs[pair] = random_config(rng)
            offset = rng.randrange(dm.PAIR_CONFIG_STRIDE)
            if offset == 0:
                await env.configure(pair, **configs[pair])
            else:
                addr = dm.config_addr(pair, offset)
                await env.write(addr, await env.read(addr))
        elif choice < 0.86:
            await env.write(dm.REG_MASK, rng.randrange(256))
        else:
            for _ in range(rng.randrange(1, 4)):
                await env.read(rng.choice(ADDRESSES))
        if rng.random() < 0.3:
            await env.idle(rng.randrange(1, 40))
    await env.check_outputs()
    reached = {event.detail[1] for event in model.events_since(0, "state")}
    causes = 0
    for event in model.events_since(0, "fault"):
        causes |= event.detail
    cleared = len(model.events_since(0, "clear"))
    shorts = len(model.events_since(0, "short"))
    dut._log.info(f"random: {model.cycle} clocks, states reached {sorted(reached)}, causes "
                  f"{causes:#x}, {cleared} clears, {shorts} short presses, "
                  f"{len(env.reads)} reads")
    assert {dm.READY, dm.RELEASED, dm.FAULT} <= reached, f"states reached {reached}"
    assert causes == dm.DISCREPANCY | dm.ANTIVALENCE | dm.RESET_STUCK, f"causes {causes:#x}"
    assert cleared and shorts, f"{cleared} clears, {shorts} short presses"
    await env.finish()


@cocotb.test()
async def sixteen_bit_values(dut):
    """The high bytes count: D = 200 (199 clocks rejected, 200 accepted at P = 0);
    T = 0x0102 (a fault after 259 discrepant clocks, none after 258); RST_MIN = 0x0100
    (a press of 255 ticks short, 256 valid); RST_MAX = 0x0101 (257 ticks valid, 258
    stuck); PRESCALE = 0x0101 (a tick every 258 clocks, seen by a D = 1 filter)."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 13)
    model = env.model
    pair = env.pairs - 1
    await env.configure(pair, mode=0, manual=1, debounce=200, disc=0x0102, rst_min=0x0100,
                        rst_max=0x0101)
    for length, accepted in ((199, False), (200, True)):
        mark = len(model.events)
        env.set_pair(pair, a=1)
        await env.idle(length)
        env.set_pair(pair, a=0)
        await env.idle(210)
        accepts = model.events_since(mark, "accept", pair)
        assert bool(accepts) == accepted, f"D = 200, run of {length}: {accepts}"
    await env.write(dm.config_addr(pair, dm.CFG_DEBOUNCE), 0)
    await arm(env, pair, 0, 1, hold=0x0100)
    for length, fault in ((0x0102 + 0, False), (0x0102 + 1, True)):
        # A discrepant run of T and of T + 1 clocks at P = 0.
        mark = len(model.events)
        env.set_pair(pair, b=0)
        await env.idle(length)
        env.set_pair(pair, a=0)
        await env.idle(PIN_TO_LEVEL_D0 + 2)
        assert bool(model.events_since(mark, "fault", pair)) == fault, f"run of {length}"
        if fault:
            await recover(env, pair, 0)
        env.set_contacts(pair, 1, 0)
        await wait_ok(env, pair)
        await env.idle(2)
    outcomes = []
    for hold, result in ((0x00FF, "short"), (0x0100, "press"), (0x0101, "press"),
                         (0x0102, "fault")):
        mark = len(model.events)
        await press(env, pair, hold)
        await env.idle(PIN_TO_LEVEL_D0 + 2)
        kinds = [event.kind for event in model.events_since(mark, pair=pair)
                 if event.kind in ("short", "press", "fault")]
        assert kinds == [result], f"press of {hold} ticks: {kinds}"
        outcomes.append(f"{hold} {dict(short='short', press='valid', fault='stuck')[result]}")
        if result == "fault":
            assert await env.read(dm.status_addr(pair, dm.STS_CAUSE)) == dm.RESET_STUCK
            await recover(env, pair, 0)
        env.set_contacts(pair, 0, 0)
        await wait_state(env, pair, dm.READY)
        env.set_contacts(pair, 1, 0)
        await wait_ok(env, pair)
    dut._log.info(f"FIGURE dualch reset button at MIN = 256, MAX = 257 ticks (P = 0): "
                  f"{', '.join(outcomes)} (specification: valid from MIN to MAX ticks, "
                  f"stuck at MAX + 1)")
    await env.write(dm.config_addr(pair, dm.CFG_DEBOUNCE), 1)
    await env.set_prescale(0x0101)
    accepted = []
    for _ in range(3):
        mark = len(model.events)
        env.set_pair(pair, a=env.pin(pair, A) ^ 1)
        await env.idle(2 * 0x0102 + 4)
        accepted += [event.clock for event in model.events_since(mark, "accept", pair)]
    gaps = {second - first for first, second in zip(accepted, accepted[1:])}
    assert len(accepted) == 3 and all(gap % 0x0102 == 0 for gap in gaps), (
        f"D = 1 accepts at {accepted}: not on a tick every 258 clocks")
    await env.finish()


@cocotb.test()
async def prescale_reload(dut):
    """A PRESCALE write takes effect at the next reload: the tick clocks before and
    after writes in the middle of a count, of the low and of the high byte, seen as the
    accept clocks of a D = 1 filter read in every clock (LEVEL_A)."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 14)
    model = env.model
    pair = 0
    await env.configure(pair, mode=0, manual=0, debounce=1, disc=0xFFFF)
    await env.set_prescale(9)
    old_period = 10
    for new_low, new_high in ((2, 0), (7, 0), (1, 0), (0, 1), (3, 0)):
        await env.idle(env.rng.randrange(1, 6))
        mark = len(model.events)
        await env.write(dm.REG_PRESCALE_LO, new_low)
        await env.write(dm.REG_PRESCALE_HI, new_high)
        period = new_high * 256 + new_low + 1
        for _ in range(3):
            env.set_pair(pair, a=env.pin(pair, A) ^ 1)
            for _ in range(min(period, 12) + 3):
                await env.read(dm.REG_LEVEL_A)
            await env.idle(old_period + period)
        old_period = period
        accepts = [event.clock for event in model.events_since(mark, "accept", pair)]
        assert len(accepts) == 3, f"P {period - 1}: accepts {accepts}"
    await env.finish()


@cocotb.test()
async def button_rules(dut):
    """A press across a short loss of OK (valid length) does not release; a button held
    in WAIT_DEMAND faults RESET_STUCK; MAX = 0 faults at the first tick of a press and
    MIN = 0 takes a one-clock press; MAX lowered during a press faults at the next tick;
    a discrepancy and a stuck button in one clock set both cause bits (both modes)."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 15)
    model = env.model
    pair = 0
    for mode in (0, 1):
        (a_ok, b_ok), (a_demand, b_demand) = dm.ok_levels(mode)
        await env.configure(pair, mode=mode, manual=1, disc=6, rst_min=3, rst_max=30)
        env.set_contacts(pair, 0, mode)
        await wait_state(env, pair, dm.READY)
        env.set_contacts(pair, 1, mode)
        await wait_ok(env, pair)
        # The press spans two clocks in which channel B has left OK.
        mark = len(model.events)
        env.set_pair(pair, button=1)
        await env.idle(5)
        env.set_pair(pair, b=b_demand)
        await env.idle(2)
        env.set_pair(pair, b=b_ok)
        await env.idle(PIN_TO_LEVEL_D0 + 2)
        env.set_pair(pair, button=0)
        await env.idle(PIN_TO_LEVEL_D0 + 2)
        presses = model.events_since(mark, "press", pair)
        assert [event.detail for event in presses] == [False], f"mode {mode}: {presses}"
        assert pair_state(env, pair) == dm.READY, "released after a loss of OK in the press"
        # Held in WAIT_DEMAND (a configuration write put it there): RESET_STUCK.
        await env.write(dm.config_addr(pair, dm.CFG_RST_MAX_LO), 4)
        assert pair_state(env, pair) == dm.WAIT_DEMAND
        mark = len(model.events)
        env.set_pair(pair, button=1)
        await wait_state(env, pair, dm.FAULT, 20)
        assert [event.detail for event in model.events_since(mark, "fault", pair)] == [
            dm.RESET_STUCK]
        await recover(env, pair, mode)
        # MAX = 0: the first tick of a press faults. MIN = 0: a one-clock press releases.
        await env.write(dm.config_addr(pair, dm.CFG_RST_MAX_LO), 0)
        await env.write(dm.config_addr(pair, dm.CFG_RST_MIN_LO), 0)
        env.set_contacts(pair, 0, mode)
        await wait_state(env, pair, dm.READY)
        env.set_contacts(pair, 1, mode)
        await wait_ok(env, pair)
        mark = len(model.events)
        await press(env, pair, 1)
        await env.idle(PIN_TO_LEVEL_D0 + 1)
        assert pair_state(env, pair) == dm.FAULT and model.pair[pair].cause == dm.RESET_STUCK
        await recover(env, pair, mode)
        await env.write(dm.config_addr(pair, dm.CFG_RST_MAX_LO), 1)
        env.set_contacts(pair, 0, mode)
        await wait_state(env, pair, dm.READY)
        env.set_contacts(pair, 1, mode)
        await wait_ok(env, pair)
        await press(env, pair, 1)
        await wait_state(env, pair, dm.RELEASED, 10)
        # MAX lowered from 30 to 2 while the button is held at H = 5: stuck at the next
        # tick.
        await env.write(dm.config_addr(pair, dm.CFG_RST_MAX_LO), 30)
        env.set_contacts(pair, 0, mode)
        await wait_state(env, pair, dm.READY)
        env.set_pair(pair, button=1)
        await wait_level(env, pair, BUTTON, 1, 10)
        await env.idle(5)
        mark = len(model.events)
        write_clock = env.clock_index
        await env.write(dm.config_addr(pair, dm.CFG_RST_MAX_LO), 2)
        await env.idle(2)
        faults = model.events_since(mark, "fault", pair)
        assert [(event.clock, event.detail) for event in faults] == [
            (write_clock + 1, dm.RESET_STUCK)], f"MAX lowered: {faults}"
        env.set_pair(pair, button=0)
        await recover(env, pair, mode)
        # Both causes in one clock: T = MAX = 4; channel A leaves OK in the clock in
        # which the button is pressed, so C and H count the same ticks.
        await env.write(dm.config_addr(pair, dm.CFG_RST_MAX_LO), 4)
        await env.write(dm.config_addr(pair, dm.CFG_DISC_LO), 4)
        env.set_contacts(pair, 1, mode)
        await wait_ok(env, pair)
        mark = len(model.events)
        env.set_pair(pair, a=a_demand, button=1)
        await wait_state(env, pair, dm.FAULT, 20)
        both = (dm.ANTIVALENCE if mode else dm.DISCREPANCY) | dm.RESET_STUCK
        assert [event.detail for event in model.events_since(mark, "fault", pair)] == [both]
        assert await env.read(dm.status_addr(pair, dm.STS_CAUSE)) == both
        env.set_pair(pair, button=0)
        await recover(env, pair, mode)
        # Supervision starts in the last clock of a press (START written 1 in the last
        # clock with r = 1): the falling edge of r in the next clock finds H = 0 < MIN,
        # a short press as the table reads ("r was 1 in the clock before").
        await env.write(dm.config_addr(pair, dm.CFG_RST_MIN_LO), 3)
        await env.write(dm.config_addr(pair), dm.ENABLE | (dm.MODE if mode else 0))
        env.set_pair(pair, button=1)
        await wait_level(env, pair, BUTTON, 1, 10)
        await env.idle(4)
        mark = len(model.events)
        env.set_pair(pair, button=0)
        await env.idle(PIN_TO_LEVEL_D0 - 1)
        assert model.pair[pair].filters[BUTTON].level == 1
        await env.write(dm.config_addr(pair), dm.ENABLE | dm.START | (dm.MODE if mode else 0))
        assert model.pair[pair].filters[BUTTON].level == 0
        await env.idle(2)
        assert len(model.events_since(mark, "short", pair)) == 1
        assert await env.read(dm.status_addr(pair, dm.STS_SHORT_COUNT)) == 1
        await env.write(dm.REG_CLEAR, 1 << pair)
    await env.finish()


@cocotb.test()
async def zero_times(dut):
    """T = 0: both channels changing in one clock never fault, a skew of one clock faults
    at once; D = 0 follows the synchronized pin."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 16)
    model = env.model
    pair = env.pairs - 1
    for mode in (0, 1):
        await env.write(dm.config_addr(pair), 0)
        env.set_contacts(pair, 0, mode)
        await env.idle(PIN_TO_LEVEL_D0 + 1)
        start = len(model.events)
        await env.configure(pair, mode=mode, manual=0, debounce=0, disc=0)
        for _ in range(3):
            await arm(env, pair, mode, 0)
        assert not model.events_since(start, "fault"), model.events_since(start, "fault")
        mark = len(model.events)
        (a_ok, b_ok), (a_demand, b_demand) = dm.ok_levels(mode)
        env.set_pair(pair, a=a_demand)
        await env.idle(1)
        env.set_pair(pair, b=b_demand)
        await env.idle(PIN_TO_LEVEL_D0 + 1)
        faults = model.events_since(mark, "fault", pair)
        assert len(faults) == 1, f"T = 0, skew 1: {faults}"
        await recover(env, pair, mode)
    await env.finish()
