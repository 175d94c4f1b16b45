"""overseer_safe_out directed tests against the model of tests/model/safe_out_model.py:
the register port, readback stuck on and off, a short between two outputs, the settle
thresholds and test-pulse timing at PRESCALE 0 and above, the prescaler's extremes,
test-pulse faults, every cause alone and together, the fault inputs, the software safe
request, safe_req_n pulses shorter than a clock at offsets across the clock period, the
asynchronous path with the clock stopped, the unlock rules and reset in operation. Every
clock's out_drive, safe_state and read data are compared with the model by the
environment; the tests also check the specification's own figures (latencies, pulse
starts and lengths, reset values) directly."""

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
    for name, idle in (("wdt_trip", 0), ("lockstep_error", 0), ("safe_req_n", 1),
                       ("fault_in", 0)):
        env.set_pin(name, idle)
    await env.run(8)
    await env.unlock()
    await expect_registers(env, cause=0, rb_fault=0, tp_fault=0, fault_cause=0)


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
                 sm.REG_FAULT_CAUSE, sm.REG_FAULT_ACTIVE, *range(sm.REG_COUNT, 32)]
    for address in read_only + [sm.REG_COMMAND]:
        await env.write(address, env.rng.randrange(256))
        await env.read(address)
    # SAFE_REQUEST reads 0; a write with bit 0 = 0 does nothing.
    await env.write(sm.REG_SAFE_REQUEST, env.rng.randrange(128) << 1)
    assert await env.read(sm.REG_SAFE_REQUEST) == 0
    await expect_registers(env, cause=sm.RESET)
    for _round in range(3):
        for address in sm.CONFIG_REGISTERS:
            data = env.rng.randrange(256)
            await env.write(address, data)
            got = await env.read(address)
            expected = data & env.mask if address == sm.REG_TP_ENABLE else data
            assert got == expected, f"{address:#x}: wrote {data:#04x}, read {got:#04x}"
    for _round in range(4):  # back-to-back reads of every register: no side effect
        for address in range(32):
            await env.read(address)
    await env.configure(settle=3, width=4, period=16, tp_enable=0, prescale=0)
    await env.unlock()
    for address in sm.CONFIG_REGISTERS:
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


async def settle_threshold_cases(env, cases):
    """(d, S, PRESCALE): a load d clocks slow; S x N <= d + 1 latches READBACK at the edge
    ending clock S x N after a change, S x N >= d + 2 passes."""
    dut = env.dut
    for delay, settle, prescale in cases:
        clocks = settle * (prescale + 1)
        env.load = Load()
        await env.run(4)
        await env.configure(settle=settle, tp_enable=0, prescale=prescale)
        await env.unlock()
        env.load = Load(delay=delay)
        for _change in range(4):
            value = env.model.command ^ (1 << env.rng.randrange(env.outputs))
            await env.command(value)
            if clocks <= delay + 1:
                entry = await clocks_to_safe(env, clocks + 8)
                assert entry == clocks + 2, (
                    f"d = {delay}, S = {settle}, PRESCALE {prescale}: safe {entry} clocks "
                    f"after the write")
                await expect_registers(env, cause=sm.READBACK)
                break
            await env.run(clocks + delay + 6)
            assert not int(dut.safe_state.value), (
                f"d = {delay}, S = {settle}, PRESCALE {prescale}: fault")
        if not env.model.safe:
            await env.enter_safe()


@cocotb.test()
async def settle_thresholds(dut):
    """A load d clocks slow: S = d + 1 latches READBACK at the edge ending clock S,
    S = d + 2 and d + 3 pass; for d = 0, 1 and 2 (PRESCALE 0)."""
    env = await fresh(dut, 14)
    await settle_threshold_cases(env, [(delay, settle, 0) for delay in (0, 1, 2)
                                       for settle in (delay + 1, delay + 2, delay + 3)])
    env.stop()


@cocotb.test()
async def settle_thresholds_prescaled(dut):
    """The same thresholds counted in ticks of N = PRESCALE + 1 clocks, N = 2 and 3: every
    S with S x N from d + 1 to d + 3, for d = 0 .. 3."""
    env = await fresh(dut, 21)
    cases = [(delay, settle, prescale) for prescale in (1, 2) for delay in (0, 1, 2, 3)
             for settle in range(1, 7) if delay + 1 <= settle * (prescale + 1) <= delay + 3]
    assert {settle * (prescale + 1) - delay for delay, settle, prescale in cases} == {1, 2, 3}
    await settle_threshold_cases(env, cases)
    env.stop()


def expected_pulses(outputs, eligible, unlock_edge, settle, width, period, until, ticks=1):
    """(output, first clock at 0, clocks at 0) of every pulse the specification's timing
    gives from the unlock at the edge ending clock `unlock_edge`, with nothing else
    changing out_q during a pulse, up to clock `until`, with `ticks` clocks a tick.
    eligible(edge) gives the eligible outputs at the edge ending clock `edge`."""
    width, period = max(width, 1) * ticks, max(period, 1) * ticks
    length = max(width, settle * ticks + 1)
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


async def unlock_at(env):
    """The two key bytes once settled; returns the clock of the second."""
    await env.wait_settled()
    await env.write(sm.REG_KEY, sm.UnlockFirst)
    await env.write(sm.REG_KEY, sm.UnlockSecond)
    return env.clocks - 1


async def pulse_timing_cases(env, cases):
    """(S, W, P, TP_ENABLE, COMMAND, PRESCALE): the pulses of two rounds of slots against
    expected_pulses()."""
    for settle, width, period, tp_enable, command, prescale in cases:
        ticks = prescale + 1
        if not env.model.safe:
            await env.enter_safe()
        await env.configure(settle=settle, width=width, period=period, tp_enable=tp_enable,
                            prescale=prescale)
        unlock_edge = await unlock_at(env)
        await env.command(command)  # in the clock after the unlock
        assert not env.model.safe, "no unlock"
        env.record = []
        length = max(max(width, 1) * ticks, settle * ticks + 1)
        rounds = 2 * env.outputs * max(max(period, 1) * ticks, length + 1)
        await env.run(rounds)
        record, env.record = env.record, None
        # Eligibility is judged on the command before the edge: the safe value up to the
        # edge of the COMMAND write.
        def eligible(edge, tp_enable=tp_enable, command=command):
            return tp_enable & (env.safe_value if edge <= unlock_edge + 1 else command)

        expected = expected_pulses(env.outputs, eligible, unlock_edge, settle, width, period,
                                   record[-1][0] - length, ticks)
        observed = [pulse for pulse in observed_pulses(record, command, env.mask)
                    if pulse[1] <= expected[-1][1]] if expected else []
        assert observed == expected, (
            f"S {settle} W {width} P {period} PRESCALE {prescale}: pulses (output, start, "
            f"length) {observed[:6]}, specification {expected[:6]}")
        assert expected, "the case made no pulse"
        assert not env.model.safe, "a test pulse failed with an ideal load"


@cocotb.test()
async def test_pulse_timing(dut):
    """Pulse starts, lengths and stagger against the specification's formulas: width over
    the settle time, width stretched to S + 1, a slot shorter than the pulse, W = P = 0;
    outputs not enabled or commanded off never pulse (PRESCALE 0)."""
    env = await fresh(dut, 15)
    all_on = env.mask
    await pulse_timing_cases(env, [  # settle, width, period, tp_enable, command, prescale
        (3, 9, 20, all_on, all_on & ~0b100, 0),
        (9, 3, 24, all_on & ~0b10, all_on, 0),
        (5, 4, 4, all_on, all_on, 0),
        (2, 0, 0, all_on, all_on, 0),
        (4, 6, 13, 0b001, all_on, 0),
    ])
    env.stop()


@cocotb.test()
async def test_pulse_timing_prescaled(dut):
    """The same formulas in ticks of N = PRESCALE + 1 clocks (N = 2, 3, 4): width over the
    settle time, width stretched to S x N + 1, a slot shorter than the pulse, W = P = 0."""
    env = await fresh(dut, 22)
    all_on = env.mask
    await pulse_timing_cases(env, [
        (2, 5, 9, all_on, all_on & ~0b10, 1),
        (4, 2, 7, all_on, all_on, 2),
        (2, 3, 3, all_on & ~0b1, all_on, 3),
        (1, 0, 0, all_on, all_on, 1),
    ])
    env.stop()


def pulses_of(changes, command, mask):
    """(output, first clock at 0, clocks at 0) from the out_drive changes [(clock, value)]
    of an idle stretch that starts with `command` on the outputs."""
    return observed_pulses([(0, command)] + changes, command, mask)


@cocotb.test()
async def prescale_extremes(dut):
    """The ends of the reachable ranges, with the simulator running free between events:
    the largest PRESCALE (65,535: 65,536 clocks a tick) with the smallest counts (S = 1,
    W = 1, P = 2), and PRESCALE 0 with the largest counts (S = W = P = 65,535). In each:
    READBACK from a readback stuck off exactly S x N clocks after the change; the first
    two pulses at the slot starts and with the length of the Test pulses formulas. The
    product range (1 clock to 65,535 x 65,536 clocks) is printed from the model."""
    env = await fresh(dut, 23)
    bit = next(bit for bit in range(env.outputs) if not env.safe_value >> bit & 1)
    pulsing = 0b11 & env.mask
    figures = []
    for prescale, settle, width, period in ((sm.PRESCALE_MAX, 1, 1, 2),
                                            (0, sm.COUNTER_MAX, sm.COUNTER_MAX,
                                             sm.COUNTER_MAX)):
        ticks = prescale + 1
        settle_clocks = settle * ticks
        length = max(max(width, 1) * ticks, settle_clocks + 1)
        slot_clocks = max(max(period, 1) * ticks, length + 1)
        if not env.model.safe:
            await env.enter_safe()
        env.load = Load()
        await env.configure(settle=settle, width=width, period=period, prescale=prescale,
                            tp_enable=0)
        # A readback stuck off at an output whose safe value is 0, then that output on
        # (no test pulses yet: a pulse would restart the settle timer).
        await unlock_at(env)
        env.load = Load(stuck_off=1 << bit)
        await env.command(env.safe_value | 1 << bit)
        assert not env.model.safe, "no unlock"
        changes = await env.idle(settle_clocks + 4)
        # Compared in clock S x N after the change (the write's edge): SAFE in the next.
        assert changes["safe_state"] == [(settle_clocks + 1, 1)], (
            f"PRESCALE {prescale} S {settle}: safe_state changes {changes['safe_state']}")
        await expect_registers(env, cause=sm.READBACK, rb_fault=1 << bit)
        settle_seen = changes["safe_state"][0][0] - 1
        # Test pulses on outputs 0 and 1 from the unlock at edge U.
        env.load = Load()
        await env.configure(tp_enable=pulsing)
        unlock_edge = await unlock_at(env)
        await env.command(env.mask)  # the clock after the unlock
        assert not env.model.safe, "no unlock"
        first_slot = max(period, 1) * ticks
        run = first_slot + slot_clocks + length + 6
        changes = await env.idle(run)
        start = unlock_edge + 2  # clock index of the first idle clock
        observed = [(output, first + start, clocks) for output, first, clocks in
                    pulses_of(changes["out_drive"], env.mask, env.mask)]
        expected = expected_pulses(env.outputs, lambda edge: pulsing, unlock_edge, settle,
                                   width, period, start + run - length, ticks)
        assert observed == expected and len(expected) == bin(pulsing).count("1"), (
            f"PRESCALE {prescale}: pulses {observed}, specification {expected}")
        assert changes["safe_state"] == [], "a test pulse failed with an ideal load"
        pulse_seen = observed[0][2]
        slot_seen = observed[1][1] - observed[0][1] if len(observed) > 1 else None
        figures.append(f"PRESCALE {prescale}, S {settle}, W {width}, P {period}: READBACK "
                       f"{settle_seen} clocks after the change, pulse {pulse_seen} clocks, "
                       f"slot {slot_seen} clocks")
    env.stop()
    shortest = sm.reachable_seconds(0, 1)
    longest = sm.reachable_seconds(sm.PRESCALE_MAX, sm.COUNTER_MAX)
    print(f"FIGURE safe_out timing prescaler range (model, 36.864 MHz): 1 tick of 1 clock = "
          f"{shortest * 1e9:.3f} ns to {sm.COUNTER_MAX} ticks of {sm.PRESCALE_MAX + 1} clocks"
          f" = {longest:.1f} s, for settle time, pulse width and slot length")
    for line in figures:
        print(f"FIGURE safe_out extremes simulated: {line}")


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
              ("safe_req_n", 0, 1, sm.SAFE_REQ), ("fault_in", 1, 0, sm.FAULT))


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
    pins_only = sm.WDT_TRIP | sm.LOCKSTEP | sm.SAFE_REQ | sm.FAULT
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
    rises the outputs return to out_q, but the capture flop holds the request: when the
    clock runs again it is latched (safe state at the 3rd edge, cause SAFE_REQ), as is a
    request still held while the clock restarts. rst_n low forces the outputs the same
    way."""
    env = await fresh(dut, 18)
    unsafe = ~env.safe_value & env.mask
    await operating(env, command=unsafe, settle=4)
    await env.run(10)
    for restart_low in (False, True):
        if env.model.safe:
            env.set_pin("safe_req_n", 1)
            await recover(env)
            await env.command(unsafe)
            await env.run(10)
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
        entry = await clocks_to_safe(env, 8)
        assert entry == 3, f"restart low {restart_low}: safe state {entry} edges after restart"
        await expect_registers(env, cause=sm.SAFE_REQ)
        await env.run(4)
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
    for scenario in ("pulse", "armed", "faults", "cause held", "request held",
                     "fault input held"):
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
        elif scenario == "request held":
            env.set_pin("safe_req_n", 0)  # low across the release of reset
            await env.run(5)
        elif scenario == "fault input held":
            env.set_pin("fault_in", env.fault_mask)
            await env.run(5)
        await env.reset(clocks=1 + env.rng.randrange(3))
        values = await env.read_all()
        expected = reset_values(env.safe_value)
        if scenario == "cause held":
            expected[sm.REG_CAUSE] |= sm.LOCKSTEP
            expected[sm.REG_ACTIVE] = sm.LOCKSTEP
            env.set_pin("lockstep_error", 0)
        elif scenario == "request held":
            # The capture flop stays set through reset: CAUSE 0x30 after the release.
            expected[sm.REG_CAUSE] |= sm.SAFE_REQ
            expected[sm.REG_ACTIVE] = sm.SAFE_REQ
            env.set_pin("safe_req_n", 1)
        elif scenario == "fault input held":
            expected[sm.REG_CAUSE] |= sm.FAULT
            expected[sm.REG_ACTIVE] = sm.FAULT
            expected[sm.REG_FAULT_CAUSE] = env.fault_mask
            expected[sm.REG_FAULT_ACTIVE] = env.fault_mask
            env.set_pin("fault_in", 0)
        assert values == expected, f"{scenario}: registers after reset {values}"
        await env.run(4)
        await operating(env, command=env.mask, settle=3, width=5, period=12,
                        tp_enable=env.mask)
        await env.run(30)
    env.stop()


@cocotb.test()
async def software_request(dut):
    """SAFE_REQUEST with bit 0 = 1 enters the safe state at the edge ending the write
    clock, whatever the other bits, with CAUSE bit 6 (SOFTWARE) and ACTIVE reading 0 after
    it; bit 0 = 0 does nothing; the request blocks nothing afterwards, and only the unlock
    leaves the safe state (COMMAND ignored, the state held however long). In the safe
    state a request adds SOFTWARE and clears ARMED; with a pin cause active it joins it."""
    env = await fresh(dut, 24)
    unsafe = ~env.safe_value & env.mask
    await operating(env, command=unsafe, settle=3)
    for data in (0x01, 0xFF, 0x81, 0x03):
        for ignored in (0x00, 0xFE, 0x80):
            await env.software_request(ignored)
            await env.run(2)
            assert not int(dut.safe_state.value), f"SAFE_REQUEST {ignored:#04x} entered"
        await env.software_request(data)
        # The edge ending the write clock enters the safe state: in the next clock.
        assert int(dut.safe_state.value) == 0
        await env.step()
        assert int(dut.safe_state.value) == 1, f"SAFE_REQUEST {data:#04x}: no safe state"
        assert int(dut.out_drive.value) == env.safe_value
        await expect_registers(env, cause=sm.SOFTWARE, active=0, command=env.safe_value,
                               drive=env.safe_value, safe_request=0)
        await env.command(unsafe)
        await env.idle(500)
        await expect_registers(env, cause=sm.SOFTWARE, command=env.safe_value)
        await env.unlock()
        await expect_registers(env, cause=0)
        await env.command(unsafe)
    # In the safe state: ARMED cleared, SOFTWARE added to another cause.
    env.set_pin("lockstep_error", 1)
    await env.run(4)
    env.set_pin("lockstep_error", 0)
    await env.run(4)
    await env.wait_settled()
    await env.write(sm.REG_KEY, sm.UnlockFirst)
    assert await env.read(sm.REG_STATUS) & sm.STATUS_ARMED
    await env.software_request()
    assert not await env.read(sm.REG_STATUS) & sm.STATUS_ARMED, "ARMED kept by a request"
    await env.write(sm.REG_KEY, sm.UnlockSecond)
    await expect_registers(env, cause=sm.LOCKSTEP | sm.SOFTWARE, status=sm.STATUS_SAFE
                           | sm.STATUS_SETTLED)
    await env.unlock()
    # A request in the clock after a pin cause rose, before it is active: both latched.
    await env.command(unsafe)
    env.set_pin("wdt_trip", 1)
    await env.step()
    await env.software_request()
    await env.run(4)
    env.set_pin("wdt_trip", 0)
    await env.run(4)
    await expect_registers(env, cause=sm.SOFTWARE | sm.WDT_TRIP)
    await recover(env)
    env.stop()


@cocotb.test()
async def fault_inputs(dut):
    """Each fault_in bit alone: the safe state at the 3rd edge, FAULT_ACTIVE bit i and
    ACTIVE.FAULT while it is held, FAULT_CAUSE bit i and CAUSE.FAULT sticky after it
    returns, the unlock refused while held and clearing both; all bits together; a pulse
    of one clock (it spans one rising edge) is latched."""
    env = await fresh(dut, 25)
    unsafe = ~env.safe_value & env.mask
    await operating(env, command=unsafe, settle=3)
    for index in range(env.fault_inputs):
        env.set_pin("fault_in", 1 << index)
        entry = await clocks_to_safe(env, 6)
        assert entry == 4, f"fault_in[{index}]: safe {entry} clocks after the pin"
        await expect_registers(env, fault_active=1 << index, active=sm.FAULT,
                               fault_cause=1 << index, cause=sm.FAULT, drive=env.safe_value)
        await env.unlock(expect=False)
        env.set_pin("fault_in", 0)
        await env.run(3)
        await expect_registers(env, fault_active=0, active=0, fault_cause=1 << index,
                               cause=sm.FAULT)
        await env.unlock()
        await expect_registers(env, fault_cause=0, cause=0)
        await env.command(unsafe)
    env.set_pin("fault_in", env.fault_mask)
    await env.run(5)
    await expect_registers(env, fault_active=env.fault_mask, fault_cause=env.fault_mask)
    env.set_pin("fault_in", 0)
    await recover(env)
    await env.command(unsafe)
    await env.run(4)
    for index in range(env.fault_inputs):  # one clock high: sampled at one rising edge
        env.set_pin("fault_in", 1 << index)
        await env.step()
        env.set_pin("fault_in", 0)
        await env.run(4)
        await expect_registers(env, fault_cause=1 << index, cause=sm.FAULT, fault_active=0)
        await recover(env)
        await env.command(unsafe)
    env.stop()


def pulse_offsets(width, count=16):
    """Offsets from the rising edge of a pulse of `width` ps inside one clock, spread over
    the period from 1 ps after the edge to an end 1 ps before the next, none with an edge
    on the bench's check point (the falling edge)."""
    last = CLK_PERIOD - width - 1
    offsets = sorted({1 + round(step * (last - 1) / (count - 1)) for step in range(count)})
    half = CLK_PERIOD // 2
    return [offset + 1 if half in (offset, offset + width) else offset for offset in offsets]


PULSE_WIDTHS = (1, 100, 5000, CLK_PERIOD // 2 - 7, CLK_PERIOD - 40)  # ps


@cocotb.test()
async def safe_request_pulses(dut):
    """safe_req_n pulses shorter than a clock, of 1 ps to nearly a clock, at 16 offsets
    across the clock period from 1 ps after the rising edge to 1 ps before the next: each
    forces out_drive while it lasts and ends latched, as in the chapter's timing table
    (pulse in clock 0: SAFE from edge 3, ACTIVE.SAFE_REQ in clocks 2 to 5, CAUSE SAFE_REQ),
    with the unlock's first byte refused in clock 5 and accepted in clock 6. Then a pulse
    while the safe state already holds SAFE_REQ: active for three clocks."""
    env = await fresh(dut, 26)
    unsafe = ~env.safe_value & env.mask
    await operating(env, command=unsafe, settle=2)  # S x N = d + 2 for the ideal load
    latched = []
    for width in PULSE_WIDTHS:
        for offset in pulse_offsets(width):
            early = len(latched) % 2 == 1
            await env.step(pulse=(offset, width), addr=sm.REG_ACTIVE, read=1)  # clock 0
            safe, active = [], []
            for _clock in range(1, 5 if early else 6):  # clocks 1 .. 4 (or 5)
                active.append(await env.read(sm.REG_ACTIVE) & sm.SAFE_REQ)
                safe.append(int(dut.safe_state.value))
            where = f"pulse of {width} ps at {offset} ps"
            assert safe[:4] == [0, 0, 1, 1], f"{where}: safe_state in clocks 1..4 {safe}"
            table = [0] + [sm.SAFE_REQ] * 4  # ACTIVE.SAFE_REQ in clocks 1 .. 5
            assert active == table[:len(active)], f"{where}: ACTIVE {active}"
            if early:  # clock 5: the first key byte while SAFE_REQ is still active
                await env.write(sm.REG_KEY, sm.UnlockFirst)
                await env.write(sm.REG_KEY, sm.UnlockSecond)  # clock 6: not ARMED
                status = await env.read(sm.REG_STATUS)
                assert status & sm.STATUS_SAFE, f"{where}: unlocked by a refused first byte"
            await env.write(sm.REG_KEY, sm.UnlockFirst)  # clock 6 (or 8)
            await env.write(sm.REG_KEY, sm.UnlockSecond)
            status = await env.read(sm.REG_STATUS)
            assert not status & sm.STATUS_SAFE, f"{where}: no unlock in the first clock"
            await expect_registers(env, cause=0)
            await env.command(unsafe)
            await env.run(2)
            latched.append(width)
    # A pulse while the safe state holds SAFE_REQ, after caught has fallen.
    await env.step(pulse=(3000, 2000))
    for _clock in range(6):
        await env.step()
    assert env.model.safe and env.model.cause == sm.SAFE_REQ and not env.model.caught
    await env.step(pulse=(20000, 1000), addr=sm.REG_ACTIVE, read=1)
    active = [await env.read(sm.REG_ACTIVE) & sm.SAFE_REQ for _clock in range(5)]
    assert active == [0, sm.SAFE_REQ, sm.SAFE_REQ, sm.SAFE_REQ, 0], (
        f"second pulse in the safe state: ACTIVE {active}")
    await recover(env)
    env.stop()
    print(f"FIGURE safe_out shortest safe_req_n pulse latched (zero-delay simulation): "
          f"{min(latched)} ps, at {len(pulse_offsets(min(latched)))} offsets across the "
          f"{CLK_PERIOD} ps clock; {len(latched)} sub-clock pulses of {sorted(set(latched))}"
          f" ps, every one latched with cause SAFE_REQ")


@cocotb.test()
async def prescale_write_while_settling(dut):
    """PRESCALE and S written in the safe state while the settle timer counts (Timing
    prescaler): S = 3 and PRESCALE = 9 (N = 10) when a software request changes out_q at edge E;
    PRESCALE = 2 written in clock 7 after E (prescale count 7) is used from clock 8, where
    the count (8) is above it and wraps at the next edge: settled from clock 15, not 30.
    Then S = 5 written in clock 18, once settled, continues from the held tick count 3:
    settled from clock 25. STATUS is read in every other clock and checked against the
    model, the settled clocks against these figures worked out from the rule."""
    env = await fresh(dut, 27)
    unsafe = ~env.safe_value & env.mask
    await env.configure(settle=3, prescale=9, tp_enable=0)
    await env.unlock()
    await env.command(unsafe)
    await env.run(35)
    await env.software_request()  # the edge ending this clock (E) changes out_q
    statuses = {}
    for clock in range(40):  # clock 0 is the clock after E
        if clock == 7:
            await env.write(sm.REG_PRESCALE_LO, 2)
        elif clock == 18:
            await env.write(sm.REG_SETTLE_LO, 5)
        else:
            statuses[clock] = await env.read(sm.REG_STATUS) & sm.STATUS_SETTLED
    settled = [clock for clock, bit in statuses.items() if bit]
    assert settled and settled[0] == 15, f"settled clocks {settled}: the rule gives 15"
    later = [clock for clock in settled if clock > 18]
    assert later and later[0] == 25 and later == list(range(25, 40)), (
        f"settled clocks {settled}: with S 5 from the held count 3, from clock 25 on")
    assert all(clock in settled for clock in range(15, 18)), f"settled clocks {settled}"
    await recover(env)
    env.stop()


@cocotb.test()
async def safe_request_release(dut):
    """A request low from clock 0 and high again from clock r: ACTIVE.SAFE_REQ is 1 from
    clock 2 and 0 from clock max(r, 3) + 3 (Latched safe request), for r = 1 .. 6, read in
    every clock; the unlock accepted in that clock."""
    env = await fresh(dut, 28)
    unsafe = ~env.safe_value & env.mask
    await operating(env, command=unsafe, settle=2)
    await env.run(3)
    for rise in range(1, 7):
        env.set_pin("safe_req_n", 0)  # low from the middle of clock 0
        await env.step()
        active = []
        release = max(rise, 3) + 3
        for clock in range(1, release + 1):
            if clock == rise:
                env.set_pin("safe_req_n", 1)
            active.append(await env.read(sm.REG_ACTIVE) & sm.SAFE_REQ)
        expected = [0] + [sm.SAFE_REQ] * (release - 2) + [0]
        assert active == expected, f"rise in clock {rise}: ACTIVE.SAFE_REQ {active}"
        await env.write(sm.REG_KEY, sm.UnlockFirst)
        await env.write(sm.REG_KEY, sm.UnlockSecond)
        await expect_registers(env, cause=0)
        await env.command(unsafe)
        await env.run(3)
    env.stop()


@cocotb.test()
async def safe_request_pulse_and_reset(dut):
    """A sub-clock pulse while rst_n is low, and one in the clock that ends with the
    release edge (the last edge in reset), are cleared by the reset: CAUSE 0x20 after it.
    One in the first clock after the release is latched: CAUSE 0x30."""
    env = await fresh(dut, 29)
    for before_release, cause in ((3, sm.RESET), (1, sm.RESET), (0, sm.RESET | sm.SAFE_REQ)):
        await operating(env, command=~env.safe_value & env.mask, settle=2)
        env.set_pin("rst_n", 0)
        await env.run(3)
        if before_release == 3:
            await env.step(pulse=(20000, 3000))  # rst_n low: the 3rd clock in reset
            await env.run(1)
            env.set_pin("rst_n", 1)
            await env.run(6)
        else:
            env.set_pin("rst_n", 1)
            await env.step()  # clock r: rst_n high from its middle; its edge the 1st
            if before_release == 1:
                await env.step(pulse=(20000, 3000))  # ends with the release edge
                await env.run(6)
            else:
                await env.step()
                await env.step(pulse=(3000, 3000))  # the first clock out of reset
                await env.run(6)
        values = await env.read_all()
        assert values[sm.REG_CAUSE] == cause, (
            f"pulse {before_release} clocks before the release: CAUSE "
            f"{values[sm.REG_CAUSE]:#04x}, chapter {cause:#04x}")
        await recover(env)
    env.stop()
