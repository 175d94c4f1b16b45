"""overseer_safe_out random command sequences on fixed seeds against the model of
tests/model/safe_out_model.py: COMMAND writes, reads of every address, configuration
writes (PRESCALE included) and unlock attempts (right and wrong keys, accesses between
the bytes), cause-pin and fault-input pulses, safe_req_n pulses shorter than a clock,
software safe requests, loads that turn slow, stuck or shorted, and resets, with small
settle times, widths, slot lengths and prescale values so that test pulses and faults are
frequent. The environment compares out_drive, safe_state and every read with the model
in every clock; each run also asserts that it reached unlocks, pulses and every cause."""

import cocotb

from model import safe_out_model as sm
from safe_out_env import CLK_PERIOD, Load, SafeOutEnv

SEEDS = (101, 102, 103, 104)
OPERATIONS = 2500
PIN_IDLE = {"wdt_trip": 0, "lockstep_error": 0, "safe_req_n": 1, "fault_in": 0}


def random_load(env):
    rng, outputs = env.rng, env.outputs
    kind = rng.choice(["ideal"] * 6 + ["slow", "stuck_on", "stuck_off", "short"])
    # A stuck-on readback is a test-pulse fault only on an output that pulses.
    eligible = env.model.tp_enable & env.model.command
    pulsing = [bit for bit in range(outputs) if eligible >> bit & 1]
    bit = rng.choice(pulsing) if pulsing and rng.random() < 0.7 else rng.randrange(outputs)
    if kind == "slow":
        return Load(delay=rng.randrange(1, 3))
    if kind == "stuck_on":
        return Load(stuck_on=1 << bit)
    if kind == "stuck_off":
        return Load(stuck_off=1 << bit)
    if kind == "short" and outputs > 1:
        return Load(follows={bit: (bit + rng.randrange(1, outputs)) % outputs})
    return Load()


async def configure_randomly(env):
    rng = env.rng
    await env.configure(settle=rng.randrange(0, 7), width=rng.randrange(0, 13),
                        period=rng.choice([0, 1, rng.randrange(2, 41)]),
                        tp_enable=rng.randrange(256), prescale=rng.choice([0, 0, 0, 1, 2]))


async def unlock_attempt(env):
    """Mostly the right key; sometimes a wrong byte, or accesses between the bytes."""
    rng = env.rng
    if rng.random() < 0.7:
        env.load = Load()
        for name, idle in PIN_IDLE.items():
            env.set_pin(name, idle)
        await env.run(rng.randrange(3, 12))
    first = sm.UnlockFirst if rng.random() < 0.85 else rng.randrange(256)
    second = sm.UnlockSecond if rng.random() < 0.85 else rng.randrange(256)
    await env.write(sm.REG_KEY, first)
    for _ in range(rng.choice([0, 0, 1, 3])):
        await env.read(rng.randrange(32))
    await env.write(sm.REG_KEY, second)


async def pulse_fault(env):
    """A readback stuck on at an output that pulses, then no command until its pulse has
    come (or something else has put the block into the safe state)."""
    model = env.model
    eligible = model.tp_enable & model.command
    if model.safe or not eligible:
        return
    bit = env.rng.choice([bit for bit in range(env.outputs) if eligible >> bit & 1])
    env.load = Load(stuck_on=1 << bit)
    slot = max(model.period, max(model.width, 1), model.settle + 2) * model.tick_clocks()
    await env.run(env.outputs * slot + 3 * slot)


async def operation(env):
    rng, model = env.rng, env.model
    choice = rng.choices(
        ["command", "read", "idle", "unlock", "pin", "load", "reset", "key", "config",
         "pulse_fault", "software", "short_request"],
        weights=[20, 20, 15, 12 if model.safe else 1, 5, 6, 1, 3, 6, 2, 2, 2])[0]
    if choice == "command":
        await env.command(rng.randrange(256))
    elif choice == "read":
        await env.read(rng.randrange(32))
    elif choice == "idle":
        await env.run(rng.randrange(1, 60))
    elif choice == "unlock":
        if model.safe and rng.random() < 0.5:
            await configure_randomly(env)
        await unlock_attempt(env)
    elif choice == "pin":
        name = rng.choice(list(PIN_IDLE))
        active = (1 << rng.randrange(env.fault_inputs) if name == "fault_in"
                  else 1 - PIN_IDLE[name])
        env.set_pin(name, active)
        await env.run(rng.randrange(1, 7))
        env.set_pin(name, PIN_IDLE[name])
    elif choice == "software":
        await env.software_request(rng.randrange(256))
    elif choice == "short_request":
        if env.pins.safe_req_n:
            width = rng.choice([1, rng.randrange(2, 5000), rng.randrange(5000, 26000)])
            offset = rng.randrange(1, CLK_PERIOD - width)
            if CLK_PERIOD // 2 not in (offset, offset + width):
                await env.step(pulse=(offset, width))
    elif choice == "load":
        env.load = random_load(env)
    elif choice == "reset":
        await env.reset(clocks=rng.randrange(1, 4))
    elif choice == "key":
        await env.write(sm.REG_KEY, rng.choice([sm.UnlockFirst, sm.UnlockSecond,
                                                rng.randrange(256)]))
    elif choice == "pulse_fault":
        await pulse_fault(env)
    else:
        address = rng.choice(sm.CONFIG_REGISTERS)
        high = address in (sm.REG_SETTLE_HI, sm.REG_WIDTH_HI, sm.REG_PERIOD_HI)
        # Mostly short times, so that the scheduler walks its slots many times per run.
        if address in (sm.REG_PRESCALE_LO, sm.REG_PRESCALE_HI):
            data = rng.choice([0, 0, 1, 3]) if address == sm.REG_PRESCALE_LO else 0
        else:
            data = int(rng.random() < 0.1) if high else rng.randrange(64)
        await env.write(address, data)


async def random_run(dut, seed):
    env = SafeOutEnv(dut, seed)
    await env.start()
    await configure_randomly(env)
    causes, unlocks, pulses, was_safe = 0, 0, 0, 1
    for _ in range(OPERATIONS):
        await operation(env)
        model = env.model
        causes |= model.cause
        pulses += model.pulse
        unlocks += int(was_safe and not model.safe)
        was_safe = model.safe
    env.stop()
    every = (sm.READBACK | sm.TEST_PULSE | sm.WDT_TRIP | sm.LOCKSTEP | sm.SAFE_REQ
             | sm.SOFTWARE | sm.FAULT)
    print(f"seed {seed}: {env.clocks} clocks, {unlocks} unlocks, pulses seen at "
          f"{pulses} operation ends, causes {causes:#04x}")
    assert unlocks >= 10, f"only {unlocks} unlocks"
    assert pulses >= 5, f"a pulse in progress at only {pulses} operation ends"
    assert causes & every == every, f"causes reached {causes:#04x}"


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def random_sequences(dut, seed):
    await random_run(dut, seed)
