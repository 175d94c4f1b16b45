"""overseer_safe_out directed tests against the model of tests/model/safe_out_model.py:
the register port, readback stuck on and off, a short between two outputs, the settle
thresholds, test-pulse timing and stagger, test-pulse faults, every cause alone and
together, the asynchronous path with the clock stopped, the unlock rules and reset in
operation. Every clock's out_drive, safe_state and read data are compared with the model
by the environment; the tests also check the specification's own figures (latencies,
pulse starts and lengths, reset values) directly."""

import cocotb
from cocotb.triggers import Timer, ValueChange

from model import safe_out_model as sm
from safe_out_env import CLK_PERIOD, Load, SafeOutEnv


def reset_values(safe_value):
    """Every address after reset, from the specification's register table (STATUS before
    the settle timer has run out)."""
    values = dict.fromkeys(range(32), 0)
    values.update({sm.REG_ID: sm.SafeOutId, sm.REG_STATUS: sm.STATUS_SAFE,
                   sm.REG_CAUSE: sm.RESET, sm.REG_COMMAND: safe_value,
                   sm.REG_DRIVE: safe_value, sm.REG_READBACK: safe_value,
                   sm.REG_SAFE_VALUE: safe_value, sm.REG_SETTLE_LO: 0x10,
                   sm.REG_WIDTH_LO: 0x20, sm.REG_PERIOD_HI: 0x04})
    return values


async def fresh(dut, seed):
    env = SafeOutEnv(dut, seed)
    await env.start()
    return env


async def operating(env, command, settle=4, width=8, period=64, tp_enable=0):
    """Configured, unlocked and commanded; returns the clock of the unlock byte."""
    await env.configure(settle=settle, width=width, period=period, tp_enable=tp_enable)
    await env.unlock()
    unlock_clock = env.clocks - 2  # the STATUS read followed the second key byte
    await env.command(command)
    return unlock_clock


async def clocks_to_safe(env, limit):
    """Clocks stepped until the DUT shows safe_state (the checks compare with the model)."""
    for count in range(1, limit + 1):
        await env.step()
        if int(env.dut.safe_state.value):
            return count
    raise AssertionError(f"no safe state within {limit} clocks")


async def expect_registers(env, **expected):
    """Named registers read and compared with the values a test states."""
    for name, value in expected.items():
        got = await env.read(getattr(sm, f"REG_{name.upper()}"))
        assert got == value, f"{name} {got:#04x}, expected {value:#04x}"


async def recover(env):
    """Faults removed, pins idle; the unlock succeeds and clears CAUSE."""
    env.load = Load()
    for name, idle in (("wdt_trip", 0), ("lockstep_error", 0), ("safe_req_n", 1)):
        env.set_pin(name, idle)
    await env.run(env.model.settle + 8)
    await env.unlock()
    await expect_registers(env, cause=0, rb_fault=0, tp_fault=0)


@cocotb.test()
async def package_constants(dut):
    """The package carries the specification's identity and key values."""
    assert not sm.package_mismatches(), sm.package_mismatches()


@cocotb.test()
async def register_port(dut):
    """Reset values of every address; read-only and undecoded addresses ignore writes;
    configuration written and read back in the next clock in the safe state, ignored
    outside it; COMMAND ignored in the safe state; bits at and above OUTPUTS; back-to-back
    strobes; reads without side effects."""
    env = await fresh(dut, 11)
    values = await env.read_all()
    assert values == reset_values(env.safe_value), f"reset values {values}"
    read_only = [sm.REG_ID, sm.REG_STATUS, sm.REG_CAUSE, sm.REG_ACTIVE, sm.REG_DRIVE,
                 sm.REG_READBACK, sm.REG_SAFE_VALUE, sm.REG_RB_FAULT, sm.REG_TP_FAULT,
                 *range(sm.REG_COUNT, 32)]
    for address in read_only + [sm.REG_COMMAND]:
        await env.write(address, env.rng.randrange(256))
        await env.read(address)
    for _round in range(3):
        for address in [sm.REG_TP_ENABLE, *range(sm.REG_SETTLE_LO, sm.REG_PERIOD_HI + 1)]:
            data = env.rng.randrange(256)
            await env.write(address, data)
            got = await env.read(address)
            expected = data & env.mask if address == sm.REG_TP_ENABLE else data
            assert got == expected, f"{address:#x}: wrote {data:#04x}, read {got:#04x}"
    for _round in range(4):  # back-to-back reads of every register: no side effect
        for address in range(32):
            await env.read(address)
    await env.configure(settle=3, width=4, period=16, tp_enable=0)
    await env.unlock()
    for address in [sm.REG_TP_ENABLE, *range(sm.REG_SETTLE_LO, sm.REG_PERIOD_HI + 1)]:
        before = await env.read(address)
        await env.write(address, before ^ 0xFF)
        assert await env.read(address) == before, f"configuration {address:#x} written outside"
    for _round in range(6):
        data = env.rng.randrange(256)
        await env.command(data)
        await expect_registers(env, command=data & env.mask, drive=data & env.mask)
    env.stop()


async def stuck_case(env, bit, stuck):
    """Output `bit` commanded to the stuck value, the fault attached, then commanded to the
    other value: READBACK with RB_FAULT = the bit, S + 1 clocks after the change."""
    settle = env.model.settle
    other = env.rng.randrange(256) & env.mask
    base = other & ~(1 << bit) | stuck << bit
    await env.command(base)
    await env.run(settle + 4)
    env.load = Load(stuck_on=(1 << bit) * stuck, stuck_off=(1 << bit) * (1 - stuck))
    await env.run(4)
    await env.command(base ^ 1 << bit)
    # Compared in clock S after the change (clock 0 follows the write): SAFE shows in S + 1.
    clocks = await clocks_to_safe(env, settle + 8)
    assert clocks == settle + 2, f"safe state {clocks} clocks after the write, S = {settle}"
    await expect_registers(env, cause=sm.READBACK, rb_fault=1 << bit, tp_fault=0,
                           drive=env.safe_value)
    # In the safe state the compare goes on against the safe value.
    blocked = (env.safe_value >> bit & 1) != stuck
    await env.run(settle + 4)
    await env.unlock(expect=not blocked)
    env.load = Load() if not blocked else env.load
    if blocked:
        await expect_registers(env, active=sm.READBACK)
        await recover(env)


@cocotb.test()
async def readback_stuck(dut):
    """Readback stuck on and stuck off, on every output (3 outputs) or on outputs 0, 3 and 7
    (8 outputs): the fault latches at the first settled clock; in the safe state it blocks
    the unlock when the stuck value is not the safe value."""
    env = await fresh(dut, 12)
    await operating(env, command=env.safe_value, settle=5)
    for bit in range(env.outputs) if env.outputs <= 3 else (0, 3, 7):
        for stuck in (1, 0):
            await stuck_case(env, bit, stuck)
            await env.command(env.safe_value)
    env.stop()


@cocotb.test()
async def short_between_outputs(dut):
    """Readback of output i follows output j: a change of j alone latches READBACK with
    RB_FAULT bit i; with both on, the test pulse on j shows it (READBACK on i, not a
    test-pulse fault)."""
    env = await fresh(dut, 13)
    victim, source = 0, env.outputs - 1
    await operating(env, command=0, settle=3, width=6, period=40)
    env.load = Load(follows={victim: source})
    await env.run(10)
    await env.command(1 << source)
    assert await clocks_to_safe(env, 12) == 3 + 2
    await expect_registers(env, cause=sm.READBACK, rb_fault=1 << victim, tp_fault=0)
    await recover(env)
    # Test pulses on the source only, both outputs on.
    await env.enter_safe()
    await env.configure(tp_enable=1 << source)
    await env.unlock()
    env.load = Load(follows={victim: source})
    both = 1 << victim | 1 << source
    await env.command(both)
    await env.wait_for(lambda: env.model.pulse, 40 * env.outputs + 10, "test pulse")
    await clocks_to_safe(env, 12)
    await expect_registers(env, cause=sm.READBACK, rb_fault=1 << victim, tp_fault=0)
    await recover(env)
    env.stop()


@cocotb.test()
async def settle_thresholds(dut):
    """A load d clocks slow: S = d + 1 latches READBACK at the edge ending clock S,
    S = d + 2 and d + 3 pass; for d = 0, 1 and 2."""
    env = await fresh(dut, 14)
    for delay in (0, 1, 2):
        for settle in (delay + 1, delay + 2, delay + 3):
            env.load = Load()
            await env.run(4)
            await env.configure(settle=settle, tp_enable=0)
            await env.unlock()
            env.load = Load(delay=delay)
            for _change in range(4):
                value = env.model.command ^ (1 << env.rng.randrange(env.outputs))
                await env.command(value)
                if settle <= delay + 1:
                    assert await clocks_to_safe(env, settle + 8) == settle + 2
                    await expect_registers(env, cause=sm.READBACK)
                    break
                await env.run(settle + delay + 6)
                assert not int(dut.safe_state.value), f"d = {delay}, S = {settle}: fault"
            if not env.model.safe:
                await env.enter_safe()
    env.stop()


def expected_pulses(outputs, eligible, unlock_edge, settle, width, period, until):
    """(output, first clock at 0, clocks at 0) of every pulse the specification's timing
    gives from the unlock at the edge ending clock `unlock_edge`, with nothing else
    changing out_q during a pulse, up to clock `until`. eligible(edge) gives the eligible
    outputs at the edge ending clock `edge`."""
    width, period = max(width, 1), max(period, 1)
    length = max(width, settle + 1)
    pulses = []
    slot, start = outputs - 1, unlock_edge
    pulsed = False
    while True:
        start += max(period, length + 1) if pulsed else period
        slot = (slot + 1) % outputs
        pulsed = bool(eligible(start) >> slot & 1)
        if start + 1 > until:
            return pulses
        if pulsed:
            pulses.append((slot, start + 1, length))


def observed_pulses(record, command, mask):
    """(output, first clock at 0, clocks at 0) of the commanded-on outputs seen off;
    asserts that no two are off together."""
    pulses, running = [], {}
    for clock, drive in record:
        off = command & ~drive & mask
        assert bin(off).count("1") <= 1, f"clock {clock}: outputs {off:#04x} pulse together"
        for bit in list(running):
            if not off >> bit & 1:
                start = running.pop(bit)
                pulses.append((bit, start, clock - start))
        for bit in range(mask.bit_length()):
            if off >> bit & 1 and bit not in running:
                running[bit] = clock
    return sorted(pulses, key=lambda pulse: pulse[1])


@cocotb.test()
async def test_pulse_timing(dut):
    """Pulse starts, lengths and stagger against the specification's formulas: width over
    the settle time, width stretched to S + 1, a slot shorter than the pulse, W = P = 0;
    outputs not enabled or commanded off never pulse."""
    env = await fresh(dut, 15)
    all_on = env.mask
    cases = [  # settle, width, period, tp_enable, command
        (3, 9, 20, all_on, all_on & ~0b100),
        (9, 3, 24, all_on & ~0b10, all_on),
        (5, 4, 4, all_on, all_on),
        (2, 0, 0, all_on, all_on),
        (4, 6, 13, 0b001, all_on),
    ]
    for settle, width, period, tp_enable, command in cases:
        if not env.model.safe:
            await env.enter_safe()
        await env.configure(settle=settle, width=width, period=period, tp_enable=tp_enable)
        await env.wait_settled()
        await env.write(sm.REG_KEY, sm.UnlockFirst)
        await env.write(sm.REG_KEY, sm.UnlockSecond)
        unlock_edge = env.clocks - 1
        await env.command(command)  # in the clock after the unlock
        env.record = []
        rounds = 2 * env.outputs * max(period, width, settle + 2, 1)
        await env.run(rounds)
        record, env.record = env.record, None
        # Eligibility is judged on the command before the edge: the safe value up to the
        # edge of the COMMAND write.
        def eligible(edge, tp_enable=tp_enable, command=command):
            return tp_enable & (env.safe_value if edge <= unlock_edge + 1 else command)

        expected = expected_pulses(env.outputs, eligible, unlock_edge, settle, width, period,
                                   record[-1][0] - max(width, settle + 1))
        observed = [pulse for pulse in observed_pulses(record, command, env.mask)
                    if pulse[1] <= expected[-1][1]] if expected else []
        assert observed == expected, (
            f"S {settle} W {width} P {period}: pulses (output, start, length) "
            f"{observed[:6]}, specification {expected[:6]}")
        assert expected, "the case made no pulse"
        assert not env.model.safe, "a test pulse failed with an ideal load"
    env.stop()


@cocotb.test()
async def test_pulse_faults(dut):
    """A readback stuck on while its output pulses: TEST_PULSE with TP_FAULT = that bit at
    the pulse's first settled clock. A readback that stays off after the pulse: READBACK
    in the first settled clock after it. A COMMAND write during a pulse lengthens it."""
    env = await fresh(dut, 16)
    bit = env.outputs - 1
    settle = 4
    await operating(env, command=env.mask, settle=settle, width=3, period=30,
                    tp_enable=1 << bit)
    env.load = Load(stuck_on=1 << bit)
    await env.wait_for(lambda: env.model.pulse, 30 * env.outputs + 4, "test pulse")
    # The pulse started at the edge ending the clock last checked.
    assert await clocks_to_safe(env, 20) == settle + 1
    await expect_registers(env, tp_fault=1 << bit)
    cause = await env.read(sm.REG_CAUSE)
    assert cause & sm.TEST_PULSE, f"CAUSE {cause:#04x}"
    await recover(env)
    await env.command(env.mask)
    await env.wait_for(lambda: env.model.pulse, 30 * env.outputs + 4, "test pulse")
    env.load = Load(stuck_off=1 << bit)
    await clocks_to_safe(env, 40)
    await expect_registers(env, cause=sm.READBACK, rb_fault=1 << bit, tp_fault=0)
    await recover(env)
    # A COMMAND write of another bit in the pulse restarts the settle timer.
    await env.command(env.mask)
    await env.wait_for(lambda: env.model.pulse, 30 * env.outputs + 4, "test pulse")
    env.record = []
    await env.run(2)
    await env.command(env.mask & ~1)
    await env.run(20)
    pulses = observed_pulses(env.record, env.mask & ~1, env.mask)
    env.record = None
    # Written in pulse clock 3: settled again in clock 4 + S, the pulse ends at its edge;
    # the record starts at pulse clock 1.
    assert pulses and pulses[0][0] == bit and pulses[0][2] == 4 + settle, (
        f"pulse after a write in it: {pulses}")
    env.stop()


PIN_CAUSES = (("wdt_trip", 1, 0, sm.WDT_TRIP), ("lockstep_error", 1, 0, sm.LOCKSTEP),
              ("safe_req_n", 0, 1, sm.SAFE_REQ))


@cocotb.test()
async def every_cause(dut):
    """Each pin cause alone: the safe state at the 3rd edge, ACTIVE while held, the unlock
    refused while active, CAUSE sticky after the pin returns, cleared by the unlock. Then
    all pins together with a readback fault, and causes arriving in the safe state."""
    env = await fresh(dut, 17)
    await operating(env, command=~env.safe_value & env.mask, settle=4)
    for name, active, idle, bit in PIN_CAUSES:
        env.set_pin(name, active)
        # Sampled at the 1st edge, active after the 2nd, SAFE from the 3rd: in the 4th clock.
        assert await clocks_to_safe(env, 6) == 4, f"{name}: entry latency"
        await expect_registers(env, cause=bit, active=bit, drive=env.safe_value,
                               command=env.safe_value)
        await env.unlock(expect=False)
        env.set_pin(name, idle)
        await env.run(3)
        await expect_registers(env, cause=bit, active=0)
        await env.unlock()
        await expect_registers(env, cause=0)
        await env.command(~env.safe_value & env.mask)
    # Together, with a readback fault on output 0 in the same clock: the compare is off
    # while the synchronized request is active outside the safe state, so READBACK is not
    # latched then.
    await env.run(8)
    stuck = Load(stuck_on=1) if env.model.command & 1 else Load(stuck_off=1)
    env.load = Load(stuck_on=1) if not env.model.command & 1 else Load(stuck_off=1)
    for name, active, _idle, _bit in PIN_CAUSES:
        env.set_pin(name, active)
    await env.run(8)
    pins_only = sm.WDT_TRIP | sm.LOCKSTEP | sm.SAFE_REQ
    await expect_registers(env, cause=pins_only)
    await recover(env)
    # Readback stuck at the commanded (unsafe) value: no mismatch until the safe state,
    # entered on the pins, where it joins them.
    await env.command(~env.safe_value & env.mask)
    await env.run(8)
    env.load = stuck
    for name, active, _idle, _bit in PIN_CAUSES:
        env.set_pin(name, active)
    await env.run(env.model.settle + 8)
    await expect_registers(env, cause=pins_only | sm.READBACK, rb_fault=1)
    await recover(env)
    # Causes one after another in the safe state still add to CAUSE.
    env.set_pin("wdt_trip", 1)
    await env.run(4)
    env.set_pin("wdt_trip", 0)
    await env.run(4)
    env.set_pin("lockstep_error", 1)
    await env.run(4)
    env.set_pin("lockstep_error", 0)
    await env.run(4)
    await expect_registers(env, cause=sm.WDT_TRIP | sm.LOCKSTEP, active=0)
    await recover(env)
    env.stop()


async def watch(signal, changes):
    while True:
        await ValueChange(signal)
        changes.append(int(signal.value))


@cocotb.test()
async def async_path_clock_stopped(dut):
    """With the clock stopped: safe_req_n low drives the safe values at once and for as
    long as it is low, with one change of out_drive each way and no clock edge; when it
    rises the outputs return to out_q and nothing was latched. A request held while the
    clock restarts is latched. rst_n low forces the outputs the same way."""
    env = await fresh(dut, 18)
    unsafe = ~env.safe_value & env.mask
    await operating(env, command=unsafe, settle=4)
    await env.run(10)
    for restart_low in (False, True):
        await Timer(1, unit="ps")
        env.stop()
        await Timer(1, unit="ns")
        clk_changes, drive_changes = [], []
        watchers = [cocotb.start_soon(watch(dut.clk, clk_changes)),
                    cocotb.start_soon(watch(dut.out_drive, drive_changes))]
        await Timer(5 * CLK_PERIOD, unit="ps")
        assert int(dut.out_drive.value) == unsafe
        env.set_pin_now("safe_req_n", 0)
        await Timer(100, unit="ps")
        assert int(dut.out_drive.value) == env.safe_value, "not forced with the clock stopped"
        await Timer(10 * CLK_PERIOD, unit="ps")
        assert int(dut.out_drive.value) == env.safe_value, "force not held"
        if not restart_low:
            env.set_pin_now("safe_req_n", 1)
            await Timer(100, unit="ps")
            assert int(dut.out_drive.value) == unsafe, "outputs did not return to out_q"
            await Timer(5 * CLK_PERIOD, unit="ps")
        for watcher in watchers:
            watcher.cancel()
        assert not clk_changes, f"clk changed while stopped: {clk_changes}"
        expected = [env.safe_value] if restart_low else [env.safe_value, unsafe]
        assert drive_changes == expected, f"out_drive changes {drive_changes}"
        env.start_clock()
        await env.run(8)
        safe = int(dut.safe_state.value)
        assert safe == int(restart_low), f"safe_state {safe} after the restart"
    env.set_pin("safe_req_n", 1)
    await env.run(4)
    await expect_registers(env, cause=sm.SAFE_REQ)
    await recover(env)
    # Reset with the clock stopped: forced at once, and still after rst_n rises (no edge
    # has released the reset synchronizer).
    await env.command(unsafe)
    await env.run(4)
    await Timer(1, unit="ps")
    env.stop()
    await Timer(1, unit="ns")
    env.set_pin_now("rst_n", 0)
    await Timer(100, unit="ps")
    assert int(dut.out_drive.value) == env.safe_value, "reset did not force the outputs"
    await Timer(3 * CLK_PERIOD, unit="ps")
    env.set_pin_now("rst_n", 1)
    await Timer(3 * CLK_PERIOD, unit="ps")
    assert int(dut.out_drive.value) == env.safe_value, "outputs released without a clock"
    env.start_clock()
    await env.run(4)
    values = await env.read_all()
    expected = reset_values(env.safe_value)
    expected[sm.REG_STATUS] = values[sm.REG_STATUS]  # SETTLED by now or not: the model's
    assert values == expected, f"registers after the reset {values}"
    env.stop()


async def key(env, byte):
    await env.write(sm.REG_KEY, byte)
    return await env.read(sm.REG_STATUS)


@cocotb.test()
async def unlock_rules(dut):
    """Each row of the unlock table: not in the safe state, a cause active, the first byte,
    a wrong first byte, the unlock, the second byte before SETTLED, a wrong second byte
    (0xC3 included); a cause becoming active between the bytes; accesses between the bytes
    and no time limit."""
    env = await fresh(dut, 19)
    armed, safe = sm.STATUS_ARMED, sm.STATUS_SAFE
    await env.configure(settle=6, width=4, period=32, tp_enable=0)
    await env.wait_settled()
    for wrong in (sm.UnlockSecond, 0x00, 0xFF, 0xC2):
        assert not await key(env, wrong) & armed, f"{wrong:#04x} armed"
    assert await key(env, sm.UnlockFirst) & armed
    for wrong in (sm.UnlockFirst, 0x3D, 0x00):
        assert not await key(env, wrong) & armed, f"second byte {wrong:#04x} kept ARMED"
        assert await key(env, sm.UnlockFirst) & armed
    # ARMED now. SETTLED = 0: a larger settle time that the timer has not reached yet.
    await env.configure(settle=300)
    status = await env.read(sm.REG_STATUS)
    assert status & armed and not status & sm.STATUS_SETTLED, f"STATUS {status:#04x}"
    status = await key(env, sm.UnlockSecond)
    assert status & safe and not status & armed, f"unlock before SETTLED: {status:#04x}"
    await env.configure(settle=6)
    # A cause active at the first byte; a cause becoming active between the bytes.
    env.set_pin("lockstep_error", 1)
    await env.run(3)
    assert not await key(env, sm.UnlockFirst) & armed, "armed with a cause active"
    env.set_pin("lockstep_error", 0)
    await env.run(3)
    assert await key(env, sm.UnlockFirst) & armed
    env.set_pin("wdt_trip", 1)
    await env.run(3)
    assert not await env.read(sm.REG_STATUS) & armed, "ARMED kept with a cause active"
    env.set_pin("wdt_trip", 0)
    await env.run(3)
    status = await key(env, sm.UnlockSecond)
    assert status & safe, "unlocked by a second byte after ARMED was cleared"
    # Accesses between the bytes, a long wait, then the unlock.
    await key(env, sm.UnlockFirst)
    for address in (sm.REG_CAUSE, sm.REG_SETTLE_LO, sm.REG_COMMAND, 0x1F):
        await env.read(address)
    await env.write(sm.REG_WIDTH_LO, 5)
    await env.write(sm.REG_COMMAND, env.mask)
    await env.run(3000)
    status = await key(env, sm.UnlockSecond)
    assert not status & safe, f"no unlock after accesses between the bytes: {status:#04x}"
    await expect_registers(env, cause=0, command=env.safe_value, drive=env.safe_value)
    # Outside the safe state KEY writes are ignored.
    for byte in (sm.UnlockFirst, sm.UnlockSecond, sm.UnlockFirst):
        status = await key(env, byte)
        assert status & (safe | armed) == 0, f"KEY outside the safe state: {status:#04x}"
    env.stop()


@cocotb.test()
async def reset_in_operation(dut):
    """rst_n low during a test pulse, while ARMED, with faults latched and with a cause pin
    held: the outputs safe in the same clock, every register at its reset value after the
    release, the block working again after it."""
    env = await fresh(dut, 20)
    await operating(env, command=env.mask, settle=3, width=5, period=12, tp_enable=env.mask)
    await env.wait_for(lambda: env.model.pulse, 12 * env.outputs + 4, "test pulse")
    await env.run(2)
    for scenario in ("pulse", "armed", "faults", "cause held"):
        if scenario == "armed":
            await env.enter_safe()
            await env.wait_settled()
            assert await key(env, sm.UnlockFirst) & sm.STATUS_ARMED
        elif scenario == "faults":
            env.load = Load(stuck_on=1)
            await env.command(env.mask & ~1)
            await clocks_to_safe(env, 10)
            env.load = Load()
        elif scenario == "cause held":
            env.set_pin("lockstep_error", 1)
            await env.run(5)
        await env.reset(clocks=1 + env.rng.randrange(3))
        values = await env.read_all()
        expected = reset_values(env.safe_value)
        if scenario == "cause held":
            expected[sm.REG_CAUSE] |= sm.LOCKSTEP
            expected[sm.REG_ACTIVE] = sm.LOCKSTEP
            env.set_pin("lockstep_error", 0)
        assert values == expected, f"{scenario}: registers after reset {values}"
        await env.run(4)
        await operating(env, command=env.mask, settle=3, width=5, period=12,
                        tp_enable=env.mask)
        await env.run(30)
    env.stop()
