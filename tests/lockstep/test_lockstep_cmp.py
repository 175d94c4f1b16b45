"""Unit tests of lockstep_cmp against the clock-level model: the register map, the enable
timing around each side's reset release, the latency and syndrome of a difference on
either side in every group, the self-test's pass, abandon and fail paths, reset in
operation, a reset falling inside a clock (COMPARING, ERROR and SYNDROME watched
continuously for a change between edges), a side's own reset taken one edge before the
comparator's copy (its reset values on its outputs while the comparator still compares),
and random sequences. Every output is compared
with the model in every clock; the tests add the specification's figures (latencies,
self-test length) on top."""

import cocotb
from cocotb.handle import Force, Release

from cmp_env import CLOCK_PS, CLOCK_TO_OUTPUT_PS, CmpEnv, EdgeOnlyMonitor
from model import lockstep_model as lm

RESET_NAMES = ("rst_n", "master_rst_n", "shadow_rst_n")
SIDE_RESETS = ("master_rst_n", "shadow_rst_n")
# Where a reset pin falls inside a clock, in ps after the rising edge that starts it:
# before and after the falling edge (where the bench drives), never at an edge.
FALL_POINTS = tuple(eighths * CLOCK_PS // 8 for eighths in (1, 3, 5, 7))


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


@cocotb.test()
async def test_enable_timing(dut):
    """COMPARING in every clock around the releases: the shadow released DELAY - 1, DELAY
    and DELAY + 1 clocks after the master, before it, the comparator released last (the
    first compared clock after the shadow's release is its second clock out of reset),
    and each reset asserted in operation (the clock in which it asserts is still
    compared; COMPARING falls at the edge that ends it). A difference while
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
    # Released at clock DELAY, the shadow's conditioner releases 2 clocks later (its first
    # clock out of reset); the shadow's second clock out of reset is the first compared.
    assert first == delay + lm.RESET_SYNC_CLOCKS + 1, f"first compared clock {first}"
    # A reset asserted in operation, in the middle of a clock: that clock is still
    # compared, the next one is not.
    for name in ("master_rst_n", "shadow_rst_n", "rst_n"):
        await env.status()
        env.pins[name] = 0
        await env.status()
        assert env.log[-1].comparing == 1, f"{name}: the clock of the fall not compared"
        await env.status()
        assert env.log[-1].comparing == 0, f"{name}: COMPARING still 1 after the fall"
        env.pins[name] = 1
        await env.until_comparing()
    assert int(dut.lockstep_error.value) == 0


@cocotb.test()
async def test_difference_latency(dut):
    """A one-clock difference on one random bit of each group, on the shadow and on the
    master side, raises lockstep_error after 2 and DELAY + 2 clocks (the specification's
    latencies c + 2 and c + DELAY + 2) with that group's syndrome; later differences change
    nothing; rst_n clears both."""
    env = await started(dut, seed=3)
    rng = env.rng
    for side in ("shadow", "master"):
        for group in range(env.model.groups):
            bit = rng.randrange(env.model.widths[group])
            await env.idle(rng.randrange(1, 5))
            if side == "shadow":
                await env.clock(shadow=env.lagged_master() ^ flip(env, group, bit))
                expected = 2
            else:
                word = env.word()
                await env.clock(master=word)
                # The shadow shows the true word DELAY clocks later; the master differed.
                env.master_history[-1] = word ^ flip(env, group, bit)
                expected = env.delay + 2
            latency = await error_clock_after(env, env.delay + 4)
            assert latency == expected, f"{side} group {group}: error after {latency} clocks"
            assert await env.read(lm.REG_SYNDROME) == 1 << group
            # Differences in every group afterwards do not change the syndrome.
            await env.clock(shadow=~env.lagged_master() & ((1 << env.total) - 1))
            await env.idle(1)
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
        await env.idle(2)
        assert await env.read(lm.REG_SYNDROME) == (1 << first) | (1 << second)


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
    is compared in the clock after it, so each difference is driven one clock before the
    clock that compares it."""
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

    # Not comparing (master in reset): the start is ignored, ST_DONE stays.
    env.pins["master_rst_n"] = 0
    await env.idle(1)
    await env.write(lm.REG_CTRL, lm.CTRL_ST_START)
    assert not env.model.st_busy
    env.pins["master_rst_n"] = 1
    await env.until_comparing()
    assert await env.status() & lm.STATUS_ST_DONE

    # A one-clock difference on the bit under injection, compared in its injection clock:
    # missed.
    if env.model.groups > 1:
        start = await start_selftest(env)
        offset = env.model.offsets[1]  # bit 0 of group 1, injected in clock s + 1 + 2 offset
        await env.idle(2 * offset - 1)
        await env.clock(shadow=env.lagged_master() ^ (1 << offset))
        await env.idle(3)
        assert int(dut.lockstep_error.value) == 0, "difference in the injected group latched"
        # Group 0 is not being injected now: a difference there is latched.
        await env.clock(shadow=env.lagged_master() ^ 1)
        await env.idle(2)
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

    def differing():
        return dict(shadow=env.lagged_master() ^ (1 << bit))
    # The difference on shadow_data in clocks s + 2 bit and s + 2 bit + 1, compared in the
    # injection clock of the bit and in the clean clock after it.
    start = await start_selftest(env, **(differing() if bit == 0 else {}))
    if bit:
        await env.idle(2 * bit - 1)
        await env.clock(**differing())
    errors = [(await env.clock(**differing())).lockstep_error]
    errors.append((await env.clock()).lockstep_error)
    errors.append((await env.clock()).lockstep_error)
    # Without a self-test the error would show in the second of these clocks already.
    assert errors == [0, 0, 1], f"lockstep_error in the three clocks: {errors}"
    assert await env.read(lm.REG_SYNDROME) == 1 << env.model.group_of_bit(bit)


@cocotb.test()
async def test_selftest_abandon(dut):
    """A side reset during the self-test abandons it (ST_ABORT, no verdict); a comparator
    reset during it clears every self-test register. The clock in which the reset
    asserts is still judged, so the reset comes before the last clock of the self-test
    (the next clock, the first not compared, is then still one of it)."""
    env = await started(dut, seed=5)
    for name in ("master_rst_n", "shadow_rst_n", "rst_n"):
        await start_selftest(env)
        await env.idle(env.rng.randrange(2 * env.total - 1))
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
    falls at_ps into the clock: on the master side (its word DELAY + 1 clocks before) or
    the shadow side (its word of the clock before). Returns the STATUS read in that
    clock."""
    if master_side:
        bit = env.rng.randrange(env.model.widths[group])
        word = env.word()
        await env.clock(master=word, **read)
        # The shadow shows the true word DELAY clocks later; the master differed.
        env.master_history[-1] = word ^ flip(env, group, bit)
        await env.idle(env.delay, **read)
    else:
        await env.clock(shadow=shadow_difference(env, group), **read)
    await env.clock(falls={name: at_ps}, **read)
    return int(env.dut.reg_rdata.value)


async def clocks_around_fall(env, name, selftest):
    """Four falls of the reset pin name inside a clock, each with a real difference
    compared in that clock where one can be seen; with selftest, each during a
    self-test."""
    model = env.model
    rng = env.rng
    read = dict(read=1, addr=lm.REG_STATUS)
    dut = env.dut
    total = env.total
    for index, at_ps in enumerate(FALL_POINTS):
        where = f"{name} falling {at_ps} ps into a clock"
        if model.error:
            await clear_error(env)
        if not selftest:
            await env.idle(2, **read)
            group = rng.randrange(model.groups)
            status = await difference_at_fall(env, name, at_ps, group, index % 2 == 1, **read)
            assert status & lm.STATUS_COMPARING, f"{where}: STATUS {status:#04x} in that clock"
            await env.clock(**read)
            status = int(dut.reg_rdata.value)
            assert not status & lm.STATUS_COMPARING, f"{where}: still comparing after it"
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
            # The fall in clock s + 1 + step, the STATUS read held from clock s + 1 on; the
            # shadow difference compared in it is driven in the clock before (s + step,
            # the start clock itself when step = 0).
            difference = {} if group is None else dict(shadow=shadow_difference(env, group))
            await start_selftest(env, **(difference if step == 0 else {}))
            if step:
                await env.idle(step - 1, **read)
                if group is not None:
                    difference = dict(shadow=shadow_difference(env, group))
                await env.clock(**difference, **read)
            await env.clock(falls={name: at_ps}, **read)
            status = int(dut.reg_rdata.value)
            assert status & lm.STATUS_COMPARING and status & lm.STATUS_ST_BUSY, (
                f"{where}: STATUS {status:#04x} in that clock")
            await env.clock(**read)
            status = int(dut.reg_rdata.value)
            last = step == 2 * total - 1
            if last:
                assert status & lm.STATUS_ST_DONE and not status & lm.STATUS_ST_ABORT, (
                    f"{where}: the self-test's last clock not judged, STATUS {status:#04x}")
            else:
                assert status & lm.STATUS_ST_BUSY, (
                    f"{where}: abandoned at the edge ending that clock, STATUS {status:#04x}")
            await env.clock(**read)
            status = int(dut.reg_rdata.value)
            if not last:
                assert status & lm.STATUS_ST_ABORT and not status & lm.STATUS_ST_BUSY, (
                    f"{where}: not abandoned at the edge ending the next clock, "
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
    master side (its word DELAY + 1 clocks before) or the shadow side (its word of the
    clock before). Watched continuously: COMPARING (the comparator's net, and STATUS as
    read, the read held over the clocks of the fall), lockstep_error and SYNDROME change
    only at rising edges of clk. The clock of the fall is still compared: STATUS reads
    COMPARING = 1 in it and 0 from the next clock, and the difference is latched with its
    group's syndrome."""
    await side_reset_inside_clock(dut, "master_rst_n", 9, selftest=False)


@cocotb.test()
async def test_shadow_reset_inside_clock(dut):
    """The same as test_master_reset_inside_clock with shadow_rst_n."""
    await side_reset_inside_clock(dut, "shadow_rst_n", 10, selftest=False)


@cocotb.test()
async def test_master_reset_inside_selftest(dut):
    """master_rst_n falling at four points inside a clock of a self-test (an injection
    clock, a clean clock, the last clock), with a one-bit shadow difference compared in
    that clock in a group not injected into in it: watched as in
    test_master_reset_inside_clock. The
    clock of the fall is still judged and its difference latched: the self-test is
    abandoned at the edge that ends the next clock (ST_BUSY = 1 in it, then ST_ABORT),
    or ends with ST_DONE when the fall came in its last clock; no selftest_error."""
    await side_reset_inside_clock(dut, "master_rst_n", 11, selftest=True)


@cocotb.test()
async def test_shadow_reset_inside_selftest(dut):
    """The same as test_master_reset_inside_selftest with shadow_rst_n."""
    await side_reset_inside_clock(dut, "shadow_rst_n", 12, selftest=True)


@cocotb.test()
async def test_comparator_reset_inside_clock(dut):
    """rst_n falling at four points inside a clock: COMPARING, watched as in
    test_master_reset_inside_clock, is still 1 in that clock and 0 from the next."""
    env = await started(dut, seed=13)
    monitor = edge_monitor(env)
    read = dict(read=1, addr=lm.REG_STATUS)
    for at_ps in FALL_POINTS:
        await env.idle(2, **read)
        await env.clock(falls={"rst_n": at_ps}, **read)
        assert int(dut.reg_rdata.value) & lm.STATUS_COMPARING, (
            f"rst_n falling {at_ps} ps into a clock: that clock not compared")
        await env.clock(**read)
        assert not int(dut.reg_rdata.value) & lm.STATUS_COMPARING
        env.pins["rst_n"] = 1
        await env.until_comparing()
    check_watched(dut, monitor, len(FALL_POINTS), 0)


# A side's own reset tree may take a reset pin's fall at an edge E one edge before the
# comparator's copy does (two reset_syncs on one pin, the fall inside the setup and hold
# window of E): the side's word changes to its reset values just after E, as flop outputs
# do, and the comparator's copy of the pin falls at one of these points after E.
EARLY_FALL_POINTS = (CLOCK_TO_OUTPUT_PS + 1,) + FALL_POINTS


def reset_word(env, running):
    """A side's reset values, chosen to differ from its running word in every bit, so that
    the word, if compared, differs in every group."""
    return ~running & ((1 << env.total) - 1)


async def side_reset_one_edge_early(env, side, at_ps, step=None):
    """The side ("master" or "shadow") takes its reset at the edge E that starts a clock:
    its word of that clock and of the two clocks after it is its reset word, driven just
    after E; the comparator's pin for the side falls at_ps after E, so the comparator's
    copy takes it at E + 1. With step, that clock is s + 1 + step of a self-test started
    in clock s. The STATUS read is held from two clocks before the fall to the release;
    the pin is released after the two clocks and the side shows its running words again.
    Returns (STATUS in the clock of the fall, STATUS once comparing again)."""
    pin = f"{side}_rst_n"
    read = dict(read=1, addr=lm.REG_STATUS)
    if step is None:
        await env.idle(2, **read)
    else:
        await start_selftest(env)
        await env.idle(step, **read)
    for clock in range(3):
        running = env.lagged_master() if side == "shadow" else env.word()
        if clock == 0:
            word = reset_word(env, running)
            await env.clock(at_rise=(side,), falls={pin: at_ps}, **{side: word}, **read)
            in_fall = int(env.dut.reg_rdata.value)
        else:
            await env.clock(**{side: word}, **read)
        if side == "master":
            # The shadow goes on with the master's running words, not its reset values.
            env.master_history[-1] = running
    env.pins[pin] = 1
    await env.until_comparing()
    return in_fall, await env.status()


async def one_edge_early(dut, side, seed):
    env = await started(dut, seed=seed)
    model = env.model
    total = env.total
    monitor = edge_monitor(env)
    cases = 0
    for index, at_ps in enumerate(EARLY_FALL_POINTS):
        # Outside a self-test, then in an injection clock, a clean clock or the last clock.
        kinds = ("injection", "clean", "last")
        kind = kinds[index % len(kinds)]
        if kind == "last":
            step = 2 * total - 1
        else:
            step = 2 * env.rng.randrange(total) + (kind == "clean")
        for selftest in (False, True):
            where = (f"{side} reset taken one edge early, the comparator's pin falling "
                     f"{at_ps} ps after that edge")
            if selftest:
                where += f", in the {kind} clock s + {step + 1} of a self-test"
            in_fall, after = await side_reset_one_edge_early(
                env, side, at_ps, step if selftest else None)
            cases += 1
            assert in_fall & lm.STATUS_COMPARING, (
                f"{where}: the clock of the fall not compared, STATUS {in_fall:#04x}")
            assert int(dut.lockstep_error.value) == 0 and not model.error, (
                f"{where}: lockstep_error = {int(dut.lockstep_error.value)}, "
                f"SYNDROME {int(dut.u_compare.syndrome_q.value):#x}")
            assert not after & lm.STATUS_ERROR, f"{where}: STATUS {after:#04x}"
            assert await env.read(lm.REG_SYNDROME) == 0
            if selftest:
                assert in_fall & lm.STATUS_ST_BUSY, f"{where}: STATUS {in_fall:#04x} in the fall"
                last = step == 2 * total - 1
                verdict = lm.STATUS_ST_DONE if last else lm.STATUS_ST_ABORT
                unwanted = lm.STATUS_ST_LAST_FAIL | lm.STATUS_ST_ERROR | lm.STATUS_ST_BUSY
                assert after & verdict and not after & unwanted, (
                    f"{where}: STATUS {after:#04x} after the reset")
                assert int(dut.selftest_error.value) == 0, f"{where}: selftest_error"
                assert await env.read(lm.REG_ST_SYNDROME) == 0, f"{where}: ST_SYNDROME"
    check_watched(dut, monitor, cases, 0)
    assert monitor.changes["lockstep_error"] == 0, monitor.changes


@cocotb.test()
async def test_shadow_reset_one_edge_early(dut):
    """The shadow's own reset tree takes a reset at an edge E, the comparator's copy at
    E + 1: shadow_data changes to the shadow's reset values just after E (differing from
    its running word in every bit) while shadow_rst_n falls at five points after E (just
    after the data, and 1/8 .. 7/8 of a clock), outside a self-test and during one (in an
    injection clock, a clean clock, the last clock). The clock of the fall is compared
    with operands from before the reset, the shadow's reset values reach the shadow
    operand only once COMPARING is 0: no ERROR, SYNDROME 0, and in a self-test no
    failure (ST_ABORT, or ST_DONE when the fall came in its last clock; ST_LAST_FAIL,
    ST_ERROR, ST_SYNDROME and selftest_error 0). Watched as in
    test_master_reset_inside_clock."""
    await one_edge_early(dut, "shadow", seed=14)


@cocotb.test()
async def test_master_reset_one_edge_early(dut):
    """The same as test_shadow_reset_one_edge_early with the master: master_data changes
    to its reset values just after E while master_rst_n falls after E; the shadow goes on
    with the master's running words."""
    await one_edge_early(dut, "master", seed=15)
