"""Unit tests of lockstep_cmp against the clock-level model: the register map, the enable
timing around each side's reset release, the latency and syndrome of a difference on
either side in every group (printed as a figure), the self-test's pass, abandon and fail
paths, reset in operation, a reset falling inside a clock (COMPARING, ERROR and SYNDROME
watched continuously for a change between edges), a side's outputs changing to its reset
values at the earliest edge its own reset may reach them (no mismatch, no self-test
failure), and random sequences. Every output is compared with the model in every clock;
the tests add the specification's figures (latencies, self-test length, enable timing) on
top."""

import cocotb
from cocotb.handle import Force, Release

from cmp_env import CLOCK_PS, CLOCK_TO_OUTPUT_PS, CmpEnv, EdgeOnlyMonitor
from model import lockstep_model as lm

RESET_NAMES = ("rst_n", "master_rst_n", "shadow_rst_n")
SIDE_RESETS = ("master_rst_n", "shadow_rst_n")
# Where a reset pin falls inside a clock, in ps after the rising edge that starts it:
# before and after the falling edge (where the bench drives), never at an edge.
FALL_POINTS = tuple(eighths * CLOCK_PS // 8 for eighths in (1, 3, 5, 7))
# Edges from a side's pin fall (inside a clock) to the first clock its copy in the
# comparator leaves uncompared (Enable): the copy of the shadow's reset asserts at once,
# so the shadow's flag falls at the 1st edge; the master's copy is a plain reset_sync,
# taken by the run counter at the 2nd edge, as is the comparator's own reset.
COPY_EDGES = {"shadow_rst_n": 1, "master_rst_n": 2, "rst_n": 2}


async def started(dut, seed):
    env = CmpEnv(dut, seed)
    await env.start()
    await env.release()
    await env.until_comparing()
    return env


def flip(env, group, bit):
    return 1 << (env.model.offsets[group] + bit)


async def error_clock_after(env, clocks_limit):
    """Clocks (from 1) until lockstep_error reads 1."""
    for count in range(1, clocks_limit + 1):
        outputs = await env.clock()
        if outputs.lockstep_error:
            return count
    return None


@cocotb.test()
async def test_register_map(dut):
    """ID, CONFIG, CTRL reads 0, unlisted addresses read 0, writes to read-only registers
    change nothing, read data 0 outside a strobe (checked every clock), no read side
    effect (every register read twice)."""
    env = await started(dut, seed=1)
    model = env.model
    assert await env.read(lm.REG_ID) == lm.LOCKSTEP_ID
    assert await env.read(lm.REG_CONFIG) == (model.delay << 4) | model.groups
    for addr in range(16):
        if addr != lm.REG_CTRL:
            await env.write(addr, env.rng.randrange(256))
    await env.write(lm.REG_CTRL, 0xFE)  # ST_START = 0: nothing starts
    for addr in list(range(16)) * 2:
        await env.read(addr)
    status = await env.status()
    assert status == lm.STATUS_COMPARING, f"STATUS {status:#04x}"
    for addr in range(6, 16):
        assert await env.read(addr) == 0
    # The packages carry the specification's constants.
    assert not lm.package_mismatches(), f"package constants: {lm.package_mismatches()}"


def first_compared_clock(released, delay):
    """The first compared clock after the releases, from the enable rule: a pin high from
    clock k on gives a conditioned reset 0 from clock k + 2 (both kinds of reset_sync);
    the comparator's and the master's must be 0 at the DELAY edges ending the clocks
    c - DELAY .. c - 1, the copy of the shadow's at the edge ending c - 1."""
    return max(released["rst_n"] + 2 + delay, released["master_rst_n"] + 2 + delay,
               released["shadow_rst_n"] + 2 + 1)


@cocotb.test()
async def test_enable_timing(dut):
    """COMPARING in every clock around the releases: the shadow released DELAY - 1, DELAY
    and DELAY + 1 clocks after the master, before it, the comparator released last, the
    first compared clock each time as the enable rule gives it (after the shadow's
    release, the first clock after the shadow's first edge out of reset); and each reset
    asserted in operation: the clocks before the edge at which its copy is first 1 are
    still compared (the clock of a shadow_rst_n fall; the clock of a master_rst_n or
    rst_n fall and the next), COMPARING is 0 from that edge on. A difference while
    COMPARING = 0 is never latched."""
    env = CmpEnv(dut, seed=2)
    await env.start()
    delay = env.delay
    cases = [(("rst_n", "master_rst_n", "shadow_rst_n"), (0, max(0, delay + shift)))
             for shift in (-1, 0, 1)]
    cases += [(("shadow_rst_n", "rst_n", "master_rst_n"), (3, 0)),
              (("master_rst_n", "shadow_rst_n", "rst_n"), (1, 2))]
    seen_off_then_on = 0
    for order, gaps in cases:
        await env.reset_all()
        released_from = env.clock_index
        released = {order[0]: released_from, order[1]: released_from + gaps[0],
                    order[2]: released_from + gaps[0] + gaps[1]}
        await env.release(order, gaps)
        states = []
        for _ in range(delay + 8):
            # Differences on every clock: none may latch before COMPARING.
            await env.status(shadow=env.word())
            states.append(env.log[-1].comparing)
            if env.log[-1].comparing:
                break
        assert states[-1] == 1, f"{order} {gaps}: COMPARING never rose"
        seen_off_then_on += states[0] == 0
        first = released_from + [entry.comparing for entry in env.log[released_from:]].index(1)
        expected_first = first_compared_clock(released, delay)
        assert first == expected_first, (
            f"{order} {gaps}: first compared clock {first - released_from} after the first "
            f"release, the enable rule gives {expected_first - released_from}")
        # SYNDROME as the model holds it in the clock of the read (the difference of the
        # first compared clock's shadow word may latch at the edge that ends it).
        syndrome = env.model.syndrome
        assert await env.read(lm.REG_SYNDROME) == syndrome
        await env.reset_all()  # clears the error that the differences latched
        await env.release()
        await env.until_comparing()
    assert seen_off_then_on == len(cases)
    # The shadow released exactly DELAY after the master: first compared clock.
    await env.reset_all()
    env.pins.update(rst_n=1, master_rst_n=1)
    comparing = []
    for clock in range(delay + 6):
        if clock == delay:
            env.pins["shadow_rst_n"] = 1
        await env.status()
        comparing.append(env.log[-1].comparing)
    first = comparing.index(1)
    # Released at clock DELAY, the copy of the shadow's reset releases 2 clocks later (the
    # shadow's first clock out of reset); the clock after the shadow's first edge out of
    # reset is the first compared.
    assert first == delay + lm.RESET_SYNC_CLOCKS + 1, f"first compared clock {first}"
    # A reset asserted in operation, in the middle of a clock: the clocks before the edge
    # at which its copy is first 1 are still compared, the next one is not.
    for name in ("master_rst_n", "shadow_rst_n", "rst_n"):
        await env.status()
        env.pins[name] = 0
        for clock in range(COPY_EDGES[name]):
            await env.status()
            assert env.log[-1].comparing == 1, (
                f"{name}: clock {clock} after the fall's clock not compared")
        await env.status()
        assert env.log[-1].comparing == 0, (
            f"{name}: COMPARING still 1 after edge {COPY_EDGES[name]} after the fall")
        env.pins[name] = 1
        await env.until_comparing()
    assert int(dut.lockstep_error.value) == 0


@cocotb.test()
async def test_difference_latency(dut):
    """A one-clock difference on one random bit of each group, on the shadow and on the
    master side (what a single flop inverted in that side's output stage presents), raises
    lockstep_error after 1 and DELAY + 1 clocks (the specification's latencies c + 1 and
    c + DELAY + 1; the requirement: within DELAY + 1) with that group's syndrome; later
    differences change nothing; rst_n clears both. The latencies are printed, then
    checked."""
    env = await started(dut, seed=3)
    rng = env.rng
    bound = env.delay + 1
    latencies = {"shadow": [], "master": []}
    for side in ("shadow", "master"):
        for group in range(env.model.groups):
            bit = rng.randrange(env.model.widths[group])
            await env.idle(rng.randrange(1, 5))
            if side == "shadow":
                await env.clock(shadow=env.lagged_master() ^ flip(env, group, bit))
                expected = 1
            else:
                word = env.word()
                await env.clock(master=word)
                # The shadow shows the true word DELAY clocks later; the master differed.
                env.master_history[-1] = word ^ flip(env, group, bit)
                expected = env.delay + 1
            latency = await error_clock_after(env, env.delay + 4)
            latencies[side].append((latency, expected))
            assert await env.read(lm.REG_SYNDROME) == 1 << group
            # Differences in every group afterwards do not change the syndrome.
            await env.clock(shadow=~env.lagged_master() & ((1 << env.total) - 1))
            assert await env.read(lm.REG_SYNDROME) == 1 << group
            assert await env.status() & lm.STATUS_ERROR
            env.pins["rst_n"] = 0
            await env.idle(1)
            env.pins["rst_n"] = 1
            await env.until_comparing()
            assert await env.read(lm.REG_SYNDROME) == 0
    # Two groups in one clock: both in the syndrome.
    if env.model.groups > 1:
        first, second = rng.sample(range(env.model.groups), 2)
        await env.clock(shadow=env.lagged_master() ^ flip(env, first, 0) ^ flip(env, second, 0))
        await env.idle(1)
        assert await env.read(lm.REG_SYNDROME) == (1 << first) | (1 << second)
    measured = {side: [latency for latency, _ in found] for side, found in latencies.items()}
    print(f"FIGURE lockstep_cmp detection latency, DELAY {env.delay}, groups {env.model.widths}: "
          f"shadow difference {measured['shadow']} clocks, master difference "
          f"{measured['master']} clocks, by group (limit DELAY + 1 = {bound})")
    # The requirement's bound first, then the specification's latencies exactly.
    for side, found in latencies.items():
        for group, (latency, _) in enumerate(found):
            assert latency is not None and latency <= bound, (
                f"{side} group {group}: error after {latency} clocks, the requirement's "
                f"bound is DELAY + 1 = {bound}")
    for side, found in latencies.items():
        for group, (latency, expected) in enumerate(found):
            assert latency == expected, f"{side} group {group}: error after {latency} clocks"


async def start_selftest(env, **kwargs):
    outputs = await env.write(lm.REG_CTRL, lm.CTRL_ST_START, **kwargs)
    assert outputs.comparing, "self-test started while not comparing"
    return env.clock_index - 1  # the start clock s


@cocotb.test()
async def test_selftest_pass(dut):
    """ST_BUSY exactly in clocks s + 1 .. s + 2 x TOTAL_WIDTH, ST_DONE from
    s + 2 x TOTAL_WIDTH + 1, no error of either kind; a start while busy and a start while
    not comparing are ignored; a real difference in another group during the self-test
    is latched at once; a lasting one in the injected group from an injection clock is
    latched one clock later, in the clean clock; a one-clock difference in the injected
    group in its injection clock is not (the specification's blind spot). A shadow word
    is compared in its own clock."""
    env = await started(dut, seed=4)
    total = env.total
    start = await start_selftest(env)
    busy_clocks = []
    second_start = start + 1 + min(2, total - 1)
    for _ in range(2 * total + 2):
        if env.clock_index == second_start:
            # A second start while busy: ignored (checked by the model every clock).
            await env.write(lm.REG_CTRL, lm.CTRL_ST_START)
            continue
        if await env.status() & lm.STATUS_ST_BUSY:
            busy_clocks.append(env.clock_index - 1)
    expected = [clock for clock in range(start + 1, start + 2 * total + 1)
                if clock != second_start]
    assert busy_clocks == expected, (
        f"ST_BUSY in clocks {busy_clocks[:3]}..{busy_clocks[-3:]}, start {start}")
    status = await env.status()
    assert status == lm.STATUS_COMPARING | lm.STATUS_ST_DONE, f"STATUS {status:#04x}"
    assert await env.read(lm.REG_ST_SYNDROME) == 0
    assert int(dut.selftest_error.value) == 0 and int(dut.lockstep_error.value) == 0

    # Not comparing (master in reset, from the 2nd edge after its pin falls): the start is
    # ignored, ST_DONE stays.
    env.pins["master_rst_n"] = 0
    await env.idle(COPY_EDGES["master_rst_n"])
    outputs = await env.write(lm.REG_CTRL, lm.CTRL_ST_START)
    assert not outputs.comparing and not env.model.st_busy
    env.pins["master_rst_n"] = 1
    await env.until_comparing()
    assert await env.status() & lm.STATUS_ST_DONE

    # A one-clock difference on the bit under injection, compared in its injection clock:
    # missed.
    if env.model.groups > 1:
        start = await start_selftest(env)
        offset = env.model.offsets[1]  # bit 0 of group 1, injected in clock s + 1 + 2 offset
        await env.idle(2 * offset)
        await env.clock(shadow=env.lagged_master() ^ (1 << offset))
        await env.idle(2)
        assert int(dut.lockstep_error.value) == 0, "difference in the injected group latched"
        # Group 0 is not being injected now: a difference there is latched.
        await env.clock(shadow=env.lagged_master() ^ 1)
        await env.idle(1)
        assert int(dut.lockstep_error.value) == 1
        assert await env.read(lm.REG_SYNDROME) == 1
        while env.model.st_busy:
            await env.status()
        assert await env.status() & lm.STATUS_ST_DONE
        assert int(dut.selftest_error.value) == 0

    # A difference lasting two clocks from the injection clock of its own bit: latched in
    # the clean clock after it, one clock later than without a self-test.
    env.pins["rst_n"] = 0
    await env.idle(1)
    env.pins["rst_n"] = 1
    await env.until_comparing()
    bit = env.rng.randrange(total)
    # The difference on shadow_data in the injection clock of the bit (s + 1 + 2 bit) and
    # in the clean clock after it.
    start = await start_selftest(env)
    await env.idle(2 * bit)
    errors = []
    for _ in range(2):
        outputs = await env.clock(shadow=env.lagged_master() ^ (1 << bit))
        errors.append(outputs.lockstep_error)
    errors.append((await env.clock()).lockstep_error)
    # Without a self-test the error would show in the second of these clocks already.
    assert errors == [0, 0, 1], f"lockstep_error in the three clocks: {errors}"
    assert await env.read(lm.REG_SYNDROME) == 1 << env.model.group_of_bit(bit)


@cocotb.test()
async def test_selftest_abandon(dut):
    """A side reset during the self-test abandons it (ST_ABORT, no verdict); a comparator
    reset during it clears every self-test register. The clocks before the edge at which
    the reset's copy is first 1 are still judged, so the pin falls early enough that the
    first clock not compared is still one of the self-test: from the start clock s on, up
    to clock s + 2 x TOTAL_WIDTH - 1 (shadow_rst_n) or s + 2 x TOTAL_WIDTH - 2."""
    env = await started(dut, seed=5)
    for name in ("master_rst_n", "shadow_rst_n", "rst_n"):
        # The fall in clock s + 1 + later, the start clock itself for later = -1.
        later = env.rng.randrange(-1, 2 * env.total - COPY_EDGES[name])
        await start_selftest(env, **({name: 0} if later < 0 else {}))
        if later >= 0:
            await env.idle(later)
            env.pins[name] = 0
        await env.idle(2)
        env.pins[name] = 1
        await env.until_comparing()
        status = await env.status()
        expected = (lm.STATUS_COMPARING | lm.STATUS_ST_ABORT) if name != "rst_n" \
            else lm.STATUS_COMPARING
        assert status == expected, f"{name}: STATUS {status:#04x}"
        assert int(dut.selftest_error.value) == 0


@cocotb.test()
async def test_random_sequences(dut):
    """Random data on both sides (rarely different), random register traffic, self-test
    starts and reset pulses on the three pins, checked against the model every clock."""
    env = await started(dut, seed=6)
    rng = env.rng
    errors = selftests = resets = 0
    for _ in range(20000):
        choice = rng.random()
        kwargs = {}
        if choice < 0.004:
            bit = rng.randrange(env.total)
            kwargs["shadow"] = env.lagged_master() ^ (1 << bit)
        elif choice < 0.006:
            name = rng.choice(RESET_NAMES)
            env.pins[name] = 0
            resets += 1
        elif choice < 0.010:
            kwargs.update(write=1, addr=lm.REG_CTRL, wdata=rng.randrange(256))
        elif choice < 0.3:
            kwargs.update(read=1, addr=rng.randrange(16))
        elif choice < 0.32:
            kwargs.update(write=1, addr=rng.randrange(16), wdata=rng.randrange(256))
        if rng.random() < 0.05:
            for name in RESET_NAMES:
                if rng.random() < 0.5:
                    env.pins[name] = 1
        before = env.model.st_busy
        outputs = await env.clock(**kwargs)
        errors += outputs.real_mismatch != 0
        selftests += env.model.st_busy and not before
    dut._log.info("random: %d compared differences, %d self-tests started, %d resets",
                  errors, selftests, resets)
    assert errors and selftests and resets


def force_mismatch(env, net, value):
    """From the next clock, the RTL's per-group mismatch vector forced to value (the
    planted fault: groups with a 1 stuck at 1, the others at 0), and the model told the
    same fault."""
    every = (1 << env.model.groups) - 1
    env.model.stuck_one = value
    env.model.stuck_zero = every & ~value
    env.pending.append(lambda: setattr(net, "value", Force(value)))


def release_mismatch(env, net):
    env.model.stuck_zero = 0
    env.model.stuck_one = 0
    env.pending.append(lambda: setattr(net, "value", Release()))


@cocotb.test()
async def test_selftest_fail(dut):
    """The planted fault of the specification's fail path: the mismatch signal of one group
    forced to 0 through that group's injection clocks fails the self-test with that group
    in ST_SYNDROME, ST_LAST_FAIL and selftest_error, and no lockstep_error; every group
    forced to 0 through a whole self-test names every group; a passing self-test later
    clears ST_LAST_FAIL but not ST_ERROR or ST_SYNDROME. A mismatch signal forced to 1
    passes the self-test and raises ERROR at once (the specification's blind spot)."""
    env = await started(dut, seed=8)
    model = env.model
    net = dut.u_compare.mismatch
    group = env.rng.randrange(model.groups)
    start = await start_selftest(env)
    first = start + 1 + 2 * model.offsets[group]
    await env.idle(first - env.clock_index)
    # Stuck at 0 through the group's injection and clean clocks, where no other group
    # differs: the same as that group's mismatch signal stuck at 0.
    force_mismatch(env, net, 0)
    await env.idle(2 * model.widths[group])
    release_mismatch(env, net)
    while model.st_busy:
        await env.status()
    status = await env.status()
    assert status == (lm.STATUS_COMPARING | lm.STATUS_ST_DONE | lm.STATUS_ST_LAST_FAIL
                      | lm.STATUS_ST_ERROR), f"STATUS {status:#04x}"
    assert await env.read(lm.REG_ST_SYNDROME) == 1 << group
    assert int(dut.selftest_error.value) == 1 and int(dut.lockstep_error.value) == 0

    # A passing self-test: ST_LAST_FAIL cleared, the sticky ST_ERROR and ST_SYNDROME kept.
    await start_selftest(env)
    while model.st_busy:
        await env.status()
    status = await env.status()
    assert status == lm.STATUS_COMPARING | lm.STATUS_ST_DONE | lm.STATUS_ST_ERROR, (
        f"STATUS {status:#04x}")

    # Every group stuck at 0 for a whole self-test, after a comparator reset.
    env.pins["rst_n"] = 0
    await env.idle(1)
    env.pins["rst_n"] = 1
    await env.until_comparing()
    all_groups = (1 << model.groups) - 1
    force_mismatch(env, net, 0)
    await start_selftest(env)
    while model.st_busy:
        await env.status()
    release_mismatch(env, net)
    assert await env.read(lm.REG_ST_SYNDROME) == all_groups
    assert int(dut.selftest_error.value) == 1 and int(dut.lockstep_error.value) == 0

    # Stuck at 1: the self-test passes; ERROR rises with every group in the syndrome.
    env.pins["rst_n"] = 0
    await env.idle(1)
    env.pins["rst_n"] = 1
    await env.until_comparing()
    force_mismatch(env, net, all_groups)
    await env.idle(2)
    assert int(dut.lockstep_error.value) == 1
    await start_selftest(env)
    while model.st_busy:
        await env.status()
    release_mismatch(env, net)
    status = await env.status()
    assert status == lm.STATUS_COMPARING | lm.STATUS_ERROR | lm.STATUS_ST_DONE, (
        f"STATUS {status:#04x}")
    assert await env.read(lm.REG_SYNDROME) == all_groups


def edge_monitor(env):
    """COMPARING (the comparator's net and, through a held STATUS read, the read data),
    lockstep_error and the SYNDROME flops, each allowed to change only at a rising edge
    of clk (the read data also at the falling edge, where the bench drives the port)."""
    dut = env.dut
    return EdgeOnlyMonitor(dut, {
        "COMPARING (u_compare.comparing)": dut.u_compare.comparing,
        "reg_rdata": dut.reg_rdata,
        "lockstep_error": dut.lockstep_error,
        "SYNDROME (u_compare.syndrome_q)": dut.u_compare.syndrome_q,
    }, driven=("reg_rdata",))


async def clear_error(env):
    """A comparator reset, so that the next difference latches ERROR again."""
    env.pins["rst_n"] = 0
    await env.idle(1)
    env.pins["rst_n"] = 1
    await env.until_comparing()


def shadow_difference(env, group):
    """A shadow word that differs from the master's of DELAY clocks before in one bit of
    group."""
    bit = env.rng.randrange(env.model.widths[group])
    return env.lagged_master() ^ flip(env, group, bit)


async def difference_at_fall(env, name, at_ps, group, master_side, **read):
    """A one-bit difference in group compared in the clock in which the reset pin name
    falls at_ps into the clock: on the master side (its word DELAY clocks before) or the
    shadow side (its word of that clock). Returns the STATUS read in that clock."""
    shadow = None
    if master_side:
        bit = env.rng.randrange(env.model.widths[group])
        word = env.word()
        await env.clock(master=word, **read)
        # The shadow shows the true word DELAY clocks later; the master differed.
        env.master_history[-1] = word ^ flip(env, group, bit)
        await env.idle(env.delay - 1, **read)
    else:
        shadow = shadow_difference(env, group)
    await env.clock(shadow=shadow, falls={name: at_ps}, **read)
    return int(env.dut.reg_rdata.value)


async def clocks_around_fall(env, name, selftest):
    """Four falls of the reset pin name inside a clock, each with a real difference
    compared in that clock where one can be seen; with selftest, each during a
    self-test. The clock of the fall and, for master_rst_n, the next are compared (and
    judged); COMPARING is 0 from the edge at which the pin's copy is first 1."""
    model = env.model
    rng = env.rng
    read = dict(read=1, addr=lm.REG_STATUS)
    dut = env.dut
    total = env.total
    copy_edges = COPY_EDGES[name]
    for index, at_ps in enumerate(FALL_POINTS):
        where = f"{name} falling {at_ps} ps into a clock"
        if model.error:
            await clear_error(env)
        if not selftest:
            await env.idle(2, **read)
            group = rng.randrange(model.groups)
            status = await difference_at_fall(env, name, at_ps, group, index % 2 == 1, **read)
            assert status & lm.STATUS_COMPARING, f"{where}: STATUS {status:#04x} in that clock"
            for clock in range(1, copy_edges):
                await env.clock(**read)
                status = int(dut.reg_rdata.value)
                assert status & lm.STATUS_COMPARING, (
                    f"{where}: clock {clock} after it not compared, STATUS {status:#04x}")
            await env.clock(**read)
            status = int(dut.reg_rdata.value)
            assert not status & lm.STATUS_COMPARING, (
                f"{where}: still comparing {copy_edges} edges after it")
        else:
            # In an injection clock, a clean clock, and the self-test's last clock.
            where += " of a self-test"
            if index == len(FALL_POINTS) - 1:
                step = 2 * total - 1
            else:
                step = 2 * rng.randrange(total) + index % 2
            injected = None if step % 2 else model.group_of_bit(step // 2)
            others = [group for group in range(model.groups) if group != injected]
            group = rng.choice(others) if others else None
            # The fall in clock s + 1 + step, the STATUS read held from clock s + 1 on, the
            # shadow difference compared in that clock.
            await start_selftest(env)
            await env.idle(step, **read)
            difference = {} if group is None else dict(shadow=shadow_difference(env, group))
            await env.clock(falls={name: at_ps}, **difference, **read)
            status = int(dut.reg_rdata.value)
            assert status & lm.STATUS_COMPARING and status & lm.STATUS_ST_BUSY, (
                f"{where}: STATUS {status:#04x} in that clock")
            # Clock s + 1 + step + copy_edges is the first not compared: the self-test is
            # abandoned at the edge that ends it if it is still one of the self-test's
            # clocks (s + 1 .. s + 2 TOTAL_WIDTH), and ends with ST_DONE otherwise.
            abandoned = step + 1 + copy_edges <= 2 * total
            for clock in range(1, copy_edges + 2):
                await env.clock(**read)
                status = int(dut.reg_rdata.value)
                if clock <= copy_edges and step + 1 + clock <= 2 * total:
                    assert status & lm.STATUS_ST_BUSY, (
                        f"{where}: self-test ended {clock} clocks after it, "
                        f"STATUS {status:#04x}")
                    assert bool(status & lm.STATUS_COMPARING) == (clock < copy_edges), (
                        f"{where}: STATUS {status:#04x} {clock} clocks after it")
                elif clock == copy_edges + 1 and abandoned:
                    assert status & lm.STATUS_ST_ABORT and not status & lm.STATUS_ST_BUSY, (
                        f"{where}: not abandoned at the edge ending the first clock not "
                        f"compared, STATUS {status:#04x}")
                elif not abandoned and step + 1 + clock > 2 * total:
                    assert status & lm.STATUS_ST_DONE and not status & lm.STATUS_ST_ABORT, (
                        f"{where}: the self-test's clocks not all judged, "
                        f"STATUS {status:#04x}")
            assert int(dut.selftest_error.value) == 0, f"{where}: selftest_error"
        if group is not None:
            assert int(dut.lockstep_error.value) == 1, (
                f"{where}: the difference in that clock was not latched")
            syndrome = int(dut.u_compare.syndrome_q.value)
            assert syndrome == 1 << group, f"{where}: SYNDROME {syndrome:#x}, group {group}"
            await env.idle(1, **read)
            assert await env.read(lm.REG_SYNDROME) == 1 << group
        env.pins[name] = 1
        await env.until_comparing()


def check_watched(dut, monitor, falls, errors):
    """The watch saw COMPARING fall and rise at each reset, and ERROR and SYNDROME change
    as often as the test made them: it watched the signals it was meant to."""
    changes = dict(monitor.changes)
    monitor.stop()
    dut._log.info("changes seen, each at a rising edge of clk: %s", changes)
    assert changes["COMPARING (u_compare.comparing)"] >= 2 * falls, changes
    assert changes["lockstep_error"] >= errors, changes
    assert changes["SYNDROME (u_compare.syndrome_q)"] >= errors, changes
    assert changes["reg_rdata"] >= 2 * falls, changes


async def side_reset_inside_clock(dut, name, seed, selftest):
    env = await started(dut, seed=seed)
    monitor = edge_monitor(env)
    await clocks_around_fall(env, name, selftest)
    # A difference in each fall outside a self-test; in a self-test at least in the
    # clean clocks. ERROR rises and is cleared again for each.
    errors = len(FALL_POINTS) if not selftest else 2
    check_watched(dut, monitor, len(FALL_POINTS), errors)


@cocotb.test()
async def test_master_reset_inside_clock(dut):
    """master_rst_n falling at four points inside a clock (before and after its falling
    edge, never at an edge), with a one-bit difference compared in that clock, on the
    master side (its word DELAY clocks before) or the shadow side (its word of that
    clock). Watched continuously: COMPARING (the comparator's net, and STATUS as read,
    the read held over the clocks of the fall), lockstep_error and SYNDROME change only
    at rising edges of clk. The clock of the fall and the next are still compared (the
    master's copy is first 1 at the 2nd edge after the fall): STATUS reads COMPARING = 1
    in them and 0 from the clock after, and the difference is latched with its group's
    syndrome."""
    await side_reset_inside_clock(dut, "master_rst_n", 9, selftest=False)


@cocotb.test()
async def test_shadow_reset_inside_clock(dut):
    """The same as test_master_reset_inside_clock with shadow_rst_n, whose copy asserts at
    once: the clock of the fall is compared, COMPARING is 0 from the next."""
    await side_reset_inside_clock(dut, "shadow_rst_n", 10, selftest=False)


@cocotb.test()
async def test_master_reset_inside_selftest(dut):
    """master_rst_n falling at four points inside a clock of a self-test (an injection
    clock, a clean clock, the last clock), with a one-bit shadow difference compared in
    that clock in a group not injected into in it: watched as in
    test_master_reset_inside_clock. The clock of the fall and the next are still judged
    and the difference latched: the self-test is abandoned at the edge that ends the
    first clock not compared (ST_BUSY = 1 in it, then ST_ABORT), or ends with ST_DONE
    when that clock comes after its last; no selftest_error."""
    await side_reset_inside_clock(dut, "master_rst_n", 11, selftest=True)


@cocotb.test()
async def test_shadow_reset_inside_selftest(dut):
    """The same as test_master_reset_inside_selftest with shadow_rst_n: the clock of the
    fall is judged, the next is the first not compared."""
    await side_reset_inside_clock(dut, "shadow_rst_n", 12, selftest=True)


@cocotb.test()
async def test_comparator_reset_inside_clock(dut):
    """rst_n falling at four points inside a clock: COMPARING, watched as in
    test_master_reset_inside_clock, is still 1 in that clock and the next (the
    comparator's reset_sync is a plain one) and 0 from the clock after."""
    env = await started(dut, seed=13)
    monitor = edge_monitor(env)
    read = dict(read=1, addr=lm.REG_STATUS)
    for at_ps in FALL_POINTS:
        await env.idle(2, **read)
        await env.clock(falls={"rst_n": at_ps}, **read)
        for clock in range(COPY_EDGES["rst_n"]):
            assert int(dut.reg_rdata.value) & lm.STATUS_COMPARING, (
                f"rst_n falling {at_ps} ps into a clock: clock {clock} after it not compared")
            await env.clock(**read)
        assert not int(dut.reg_rdata.value) & lm.STATUS_COMPARING
        env.pins["rst_n"] = 1
        await env.until_comparing()
    check_watched(dut, monitor, len(FALL_POINTS), 0)


# A side's reset reaches its flops no earlier than a plain reset_sync of its pin does: a
# fall inside clock c is taken by them at the 2nd edge after it at the earliest, so the
# side's outputs change to its reset values just after the edge that ends clock c + 1 (as
# flop outputs do). A fall inside the setup and hold window of the edge that ends clock c
# may reach the side's own reset_sync at that edge and the comparator's copy only at the
# next one: the same as the copy's pin falling just after that edge (WINDOW_FALL_PS into
# clock c + 1), with the side's outputs changing at the same edge as before, the 1st
# after the copy's fall.
EARLIEST_FALL_POINTS = FALL_POINTS + (CLOCK_PS - 1,)
WINDOW_FALL_PS = CLOCK_TO_OUTPUT_PS + 1
RESET_WORD_CLOCKS = 3


def reset_word(env, running):
    """A side's reset values, chosen to differ from its running word in every bit, so that
    the word, if compared, differs in every group."""
    return ~running & ((1 << env.total) - 1)


async def side_reset_at_earliest(env, side, at_ps, window, step=None):
    """The side ("master" or "shadow") takes a pin fall in clock c at the earliest edge:
    its word of clocks c + 2 .. c + 1 + RESET_WORD_CLOCKS is its reset word, driven just
    after the edge that starts clock c + 2; the comparator's pin for the side falls at_ps
    into clock c, or with window WINDOW_FALL_PS into clock c + 1. With step, clock c is
    s + 1 + step of a self-test started in clock s. The STATUS read is held from two
    clocks before clock c to the release; then the pin is released and the side shows
    its running words again. Returns (the clock of the copy's pin fall, the start clock
    or None, STATUS of each clock from c on, STATUS once comparing again)."""
    pin = f"{side}_rst_n"
    read = dict(read=1, addr=lm.REG_STATUS)
    start = None
    if step is None:
        await env.idle(2, **read)
    else:
        start = await start_selftest(env)
        await env.idle(step, **read)
    fall_clock = env.clock_index + int(window)
    statuses = []
    word = None
    for clock in range(2 + RESET_WORD_CLOCKS):
        running = env.lagged_master() if side == "shadow" else env.word()
        kwargs = dict(read)
        if clock == int(window):
            kwargs["falls"] = {pin: WINDOW_FALL_PS if window else at_ps}
        if clock == 2:
            word = reset_word(env, running)
            kwargs["at_rise"] = (side,)
        kwargs[side] = word if clock >= 2 else running
        await env.clock(**kwargs)
        statuses.append(int(env.dut.reg_rdata.value))
        if side == "master":
            # The shadow goes on with the master's running words, not its reset values.
            env.master_history[-1] = running
    env.pins[pin] = 1
    await env.until_comparing()
    return fall_clock, start, statuses, await env.status()


async def reset_values_at_earliest(dut, side, seed):
    env = await started(dut, seed=seed)
    model = env.model
    total = env.total
    copy_edges = COPY_EDGES[f"{side}_rst_n"]
    monitor = edge_monitor(env)
    cases = 0
    points = [(at_ps, False) for at_ps in EARLIEST_FALL_POINTS] + [(WINDOW_FALL_PS, True)]
    for index, (at_ps, window) in enumerate(points):
        # Outside a self-test, then in an injection clock, a clean clock or the last clock.
        kinds = ("injection", "clean", "last")
        kind = kinds[index % len(kinds)]
        if kind == "last":
            step = 2 * total - 1
        else:
            step = 2 * env.rng.randrange(total) + (kind == "clean")
        for selftest in (False, True):
            where = (f"{side} outputs in reset from the 2nd edge after its pin falls, the "
                     f"comparator's pin falling {at_ps} ps into "
                     + ("the clock after that edge's window" if window else "a clock"))
            if selftest:
                where += f", clock c = s + {step + 1} ({kind} clock) of a self-test"
            fall_clock, start, statuses, after = await side_reset_at_earliest(
                env, side, at_ps, window, step if selftest else None)
            cases += 1
            # COMPARING in the clocks before the edge at which the copy is first 1, then 0:
            # the reset values (from clock c + 2, and in master_q DELAY clocks later) are
            # never compared.
            offset = int(window)
            comparing = [bool(status & lm.STATUS_COMPARING) for status in statuses]
            expected = [clock < offset + copy_edges for clock in range(len(statuses))]
            assert comparing == expected, f"{where}: COMPARING {comparing}, expected {expected}"
            assert int(dut.lockstep_error.value) == 0 and not model.error, (
                f"{where}: lockstep_error = {int(dut.lockstep_error.value)}, "
                f"SYNDROME {int(dut.u_compare.syndrome_q.value):#x}")
            assert not after & lm.STATUS_ERROR, f"{where}: STATUS {after:#04x}"
            assert await env.read(lm.REG_SYNDROME) == 0
            if selftest:
                assert statuses[0] & lm.STATUS_ST_BUSY, (
                    f"{where}: STATUS {statuses[0]:#04x} in clock c")
                # Abandoned if the first clock not compared is one of the self-test's.
                abandoned = fall_clock + copy_edges <= start + 2 * total
                verdict = lm.STATUS_ST_ABORT if abandoned else lm.STATUS_ST_DONE
                unwanted = lm.STATUS_ST_LAST_FAIL | lm.STATUS_ST_ERROR | lm.STATUS_ST_BUSY
                assert after & verdict and not after & unwanted, (
                    f"{where}: STATUS {after:#04x} after the reset")
                assert int(dut.selftest_error.value) == 0, f"{where}: selftest_error"
                assert await env.read(lm.REG_ST_SYNDROME) == 0, f"{where}: ST_SYNDROME"
    check_watched(dut, monitor, cases, 0)
    assert monitor.changes["lockstep_error"] == 0, monitor.changes


@cocotb.test()
async def test_shadow_reset_values_at_earliest_edge(dut):
    """The shadow's own reset takes a fall of its pin in clock c at the earliest edge a
    plain reset_sync allows: shadow_data changes to the shadow's reset values (differing
    from its running word in every bit) just after the 2nd edge after the fall, while
    shadow_rst_n falls at five points inside clock c (1/8 .. 7/8 of a clock and 1 ps
    before its end), or just after the 1st edge (a fall in that edge's window, which the
    copy takes one edge later); outside a self-test and during one (in an injection
    clock, a clean clock, the last clock). COMPARING is 1 in the clocks before the edge
    at which the copy is first 1 (the 1st after its pin falls) and 0 from it, so the reset
    values are never compared: no ERROR, SYNDROME 0, and in a self-test no failure
    (ST_ABORT, or ST_DONE when the first clock not compared comes after its last;
    ST_LAST_FAIL, ST_ERROR, ST_SYNDROME and selftest_error 0). Watched as in
    test_master_reset_inside_clock."""
    await reset_values_at_earliest(dut, "shadow", seed=14)


@cocotb.test()
async def test_master_reset_values_at_earliest_edge(dut):
    """The same as test_shadow_reset_values_at_earliest_edge with the master: master_data
    changes to its reset values just after the 2nd edge after its pin falls, the
    comparator's plain copy takes the fall at the 2nd edge (the 3rd for the window case);
    the shadow goes on with the master's running words."""
    await reset_values_at_earliest(dut, "master", seed=15)
