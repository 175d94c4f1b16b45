"""overseer_icap tests against the model of tests/model/icap_model.py: the register port,
the latency figure, the debounce threshold at D - 1, D and D + 1 tick clocks, bouncing
inputs, every edge select, overrun, atomic 16-bit reads across a carry, the wrap of
TIME[15:0] (with the carry into TIME bit 16), reset in operation, all channels at once and
random sequences. Every read and every change of irq and event_irq is compared with the
model; each test also asserts the chapter's rule it is about. The event FIFO and the
32-bit timebase have their own tests in test_icap_fifo."""

import random

import cocotb

from icap_env import IcapEnv
from icap_stimulus import bounce_runs, merge_runs
from model import icap_model as im

ADDRESSES = range(1 << im.ADDR_WIDTH)
GLOBAL_READ_ONLY = (im.REG_ID, im.REG_CHANNELS, im.REG_TIME_LO, im.REG_TIME_HI, im.REG_FULL,
                    im.REG_CAP_LEVEL, im.REG_LEVEL, im.REG_TIME_2, im.REG_TIME_3,
                    im.REG_EVENT_0, im.REG_EVENT_1, im.REG_EVENT_2, im.REG_EVENT_3,
                    im.REG_EVENT_4, im.REG_EVENT_COUNT, im.REG_EVENT_LOST, im.REG_EVENT_DEPTH)
UNLISTED = (0x0E, 0x0F, 0x3E, 0x3F)


fresh = IcapEnv.started
finish = IcapEnv.finish


def bit(value, channel):
    return value >> channel & 1


async def service_all(env):
    """The interrupt routine of the chapter for every pending channel; returns
    {channel: (time, level, overrun)}."""
    pending = await env.read(im.REG_PENDING)
    served = {}
    for channel in range(env.channels):
        if bit(pending, channel):
            served[channel] = await env.acknowledge_and_read(channel)
    return served


@cocotb.test()
async def package_constants(dut):
    """The package carries the specification's register numbers, identity and EDGE
    codes."""
    assert not im.package_mismatches(), im.package_mismatches()


async def check_reset_values(env):
    """Every address reads its reset value (TIME_LO runs from reset: the model's; LEVEL
    follows the pins while the channels are disabled)."""
    for addr in ADDRESSES:
        value = await env.read(addr)
        expected = {im.REG_ID: im.ICAP_ID, im.REG_CHANNELS: env.channels,
                    im.REG_LEVEL: env.pins, im.REG_EVENT_DEPTH: env.event_depth}.get(addr, 0)
        assert addr == im.REG_TIME_LO or value == expected, f"reset value of {addr:#04x}"


@cocotb.test()
async def register_port(dut):
    """Reset values of every address, write and read back in the next clock, read-only,
    unlisted and absent-channel addresses, back-to-back strobes; rdata 0 outside reads is
    checked in every idle clock."""
    env = await fresh(dut, cocotb.RANDOM_SEED)
    rng = env.rng
    await check_reset_values(env)
    await env.idle(3)
    for _round in range(3):
        for channel in range(im.CHANNELS_MAX):
            data = rng.randrange(256)
            await env.write(im.config_addr(channel), data)
            value = await env.read(im.config_addr(channel))
            assert value == (data & im.CONFIG_BITS if channel < env.channels else 0)
            await env.write(im.debounce_addr(channel), data)
            value = await env.read(im.debounce_addr(channel))
            assert value == (data if channel < env.channels else 0)
        data = rng.randrange(256)
        await env.write(im.REG_MASK, data)
        assert await env.read(im.REG_MASK) == data & env.all_channels
        for addr in (im.REG_PRESCALE_LO, im.REG_PRESCALE_HI):
            data = rng.randrange(8)
            await env.write(addr, data)
            assert await env.read(addr) == data
        await env.idle(rng.randrange(1, 4))
    for addr in GLOBAL_READ_ONLY + UNLISTED + tuple(
            im.cap_lo_addr(channel) + half for channel in range(8) for half in (0, 1)):
        before = await env.read(addr) if addr in UNLISTED else None
        await env.write(addr, rng.randrange(256))
        after = await env.read(addr)
        assert before is None or after == before == 0
    # Strobes in every clock, any address, reads and writes mixed.
    for _ in range(400):
        addr = rng.choice(ADDRESSES)
        if rng.random() < 0.3 and addr != im.REG_PRESCALE_HI:
            await env.write(addr, rng.randrange(256))
        else:
            await env.read(addr)
        if rng.random() < 0.1:
            await env.idle(1)
    await finish(env)


@cocotb.test()
async def latency(dut):
    """Pin change to irq rise, measured on the design, with P = 0 and D = 0, 1 and 4,
    against the chapter's figure: 3 clocks for D = 0, D + 2 for D >= 1."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 1)
    await env.write(im.REG_MASK, env.all_channels)
    for channel in sorted({0, env.channels - 1}):
        for debounce in (0, 1, 4):
            await env.configure(channel, im.EDGE_BOTH, 1, debounce)
            await env.idle(4)
            changed = env.clock_index
            env.set_pin(channel, bit(env.pins, channel) ^ 1)
            await env.idle(debounce + 8)
            rises = [clock for clock, value in env.observed_irq
                     if clock > changed and bit(value, channel)]
            assert rises, f"no irq[{channel}] after the pin change in clock {changed}"
            measured = rises[0] - changed
            expected = im.latency_clocks(debounce)
            dut._log.info(f"FIGURE icap interrupt latency, channel {channel}, D = {debounce}, "
                          f"P = 0: {measured} clocks (specification: {expected} clocks)")
            assert measured == expected
            time, level, overrun = await env.acknowledge_and_read(channel)
            assert level == bit(env.pins, channel) and not overrun
    await finish(env)


async def align_run(env, start_offset):
    """Idle so that a pin change in the present clock makes a run of s that starts
    `start_offset` clocks after a tick clock (s follows the pin two clocks later)."""
    lead = im.SYNC_STAGES - start_offset
    distance = env.model.clocks_to_tick()
    while distance < lead:
        distance += env.model.prescale + 1
    await env.idle(distance - lead)


@cocotb.test()
async def debounce_threshold(dut):
    """Pulses whose run of s covers D - 1, D and D + 1 tick clocks, as the shortest and
    the longest such run, with P = 0 and P = 3 and D = 1, 2 and 5: D - 1 is rejected, D
    and D + 1 are accepted at the end of the D-th tick clock of the run."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 2)
    channel = env.channels - 1
    model = env.model
    await env.write(im.REG_MASK, env.all_channels)
    for prescale in (0, 3):
        await env.set_prescale(prescale)
        await env.idle(2 * prescale + 2)
        for debounce in (1, 2, 5):
            await env.configure(channel, im.EDGE_RISING, 1, debounce)
            for delta in (-1, 0, 1):
                ticks = debounce + delta
                for start_offset in (0, 1) if prescale else (0,):
                    if start_offset == 0 and ticks == 0:
                        continue
                    length = (ticks * (prescale + 1) + prescale if start_offset
                              else (ticks - 1) * (prescale + 1) + 1)
                    await align_run(env, start_offset)
                    run_start = env.clock_index + im.SYNC_STAGES
                    first_tick = run_start + (prescale if start_offset else 0)
                    accepts = len(model.accepts)
                    await env.pulse(channel, length)
                    await env.idle(debounce * (prescale + 1) + 6)
                    new = model.accepts[accepts:]
                    where = f"P {prescale}, D {debounce}, run of {length} clocks"
                    if ticks < debounce:
                        assert new == [], f"{where}: accepted {new}"
                        assert await env.read(im.REG_FULL) == 0
                        continue
                    accept_clock = first_tick + (debounce - 1) * (prescale + 1)
                    assert new[0] == (channel, accept_clock, 1), f"{where}: {new}"
                    assert [level for _, _, level in new] == [1, 0], f"{where}: {new}"
                    time, level, overrun = await env.acknowledge_and_read(channel)
                    assert (level, overrun) == (1, 0)
                    await env.check_irq()
    await finish(env)


async def play(env, segments):
    for vector, clocks in segments:
        env.set_pins(vector)
        await env.idle(clocks)


@cocotb.test()
async def timebase_and_config_writes(dut):
    """TIME read in every clock: a tick every P + 1 clocks; a PRESCALE write keeps the
    running period and the new one starts at the reload. A DEBOUNCE write takes effect
    at once: a run already at K + 1 >= D (new D) is accepted at its next tick clock."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 11)
    model = env.model
    await env.set_prescale(5)
    await env.idle(8)
    await env.wait_tick(1)
    ticks = []
    for index in range(40):
        if index == 9:  # four clocks into the second period of six
            written = env.clock_index
            await env.write(im.REG_PRESCALE_LO, 1)
            continue
        before = model.time
        await env.read(im.REG_TIME_LO)
        if model.time != before:
            ticks.append(env.clock_index - 1)
    periods = [later - earlier for earlier, later in zip(ticks, ticks[1:])]
    # The period running at the write (from ticks[0] to ticks[1]) keeps its 6 clocks.
    assert ticks[0] < written < ticks[1], f"test set-up: ticks {ticks}, write {written}"
    assert periods[0] == 6 and set(periods[1:]) == {2}, f"tick spacing {periods}"
    # DEBOUNCE lowered in the middle of a run.
    channel = env.channels - 1
    await env.set_prescale(3)
    await env.configure(channel, im.EDGE_BOTH, 1, 6)
    await env.idle(8)
    accepts = len(model.accepts)
    env.set_pin(channel, 1)
    await env.idle(im.SYNC_STAGES + 4 * 3 + 1)
    assert len(model.accepts) == accepts, "test set-up: accepted before the write"
    await env.write(im.debounce_addr(channel), 2)
    written = env.clock_index
    await env.idle(8)
    assert len(model.accepts) == accepts + 1
    accepted = model.accepts[accepts][1]
    assert written <= accepted < written + 4, f"written {written}, accepted {accepted}"
    assert await env.read(im.REG_LEVEL) >> channel & 1
    await finish(env)


@cocotb.test()
async def bouncing_inputs(dut):
    """Random bursts on every channel at once, each bounce shorter than the debounce
    time, then a stable level: exactly one accepted change per burst that ends at the
    other level, none for a burst that ends where it started, and no false event."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 3)
    rng = env.rng
    model = env.model
    await env.write(im.REG_MASK, env.all_channels)
    for prescale, debounce in ((0, 6), (1, 3), (2, 4), (0, 2), (3, 2)):
        await env.set_prescale(prescale)
        for channel in range(env.channels):
            await env.configure(channel, im.EDGE_BOTH, 1, debounce)
        for _round in range(3):
            accepts = len(model.accepts)
            levels = model.level_vector()
            settles = [rng.randrange(2) for _ in range(env.channels)]
            await play(env, merge_runs([
                bounce_runs(rng, bit(levels, channel), debounce, prescale, settles[channel])
                for channel in range(env.channels)]))
            await env.idle(debounce * (prescale + 1) + 4)
            for channel in range(env.channels):
                new = [entry for entry in model.accepts[accepts:] if entry[0] == channel]
                changed = settles[channel] != bit(levels, channel)
                assert len(new) == int(changed), (
                    f"P {prescale}, D {debounce}, channel {channel}: accepted {new}")
            served = await service_all(env)
            assert sorted(served) == [channel for channel in range(env.channels)
                                      if settles[channel] != bit(levels, channel)]
            for channel, (time, level, overrun) in served.items():
                assert level == settles[channel] and not overrun
            assert await env.read(im.REG_LEVEL) == sum(
                level << channel for channel, level in enumerate(settles))
        await env.check_irq()
    await finish(env)


@cocotb.test()
async def edge_select(dut):
    """Each channel under each EDGE value in turn, with a rise then a fall: OFF captures
    nothing, RISING the rise, FALLING the fall, BOTH both; LEVEL follows in every case;
    ENABLE = 0 makes L follow s and enabling makes no event."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 4)
    await env.write(im.REG_MASK, env.all_channels)
    everything = env.all_channels
    for rotation in range(4):
        edges = [(rotation + channel) % 4 for channel in range(env.channels)]
        for channel, edge in enumerate(edges):
            await env.configure(channel, edge, 1, 1)
        for level in (1, 0):
            env.set_pins(everything if level else 0)
            await env.idle(6)
            expected = [channel for channel, edge in enumerate(edges)
                        if im.edge_selects(edge, level)]
            assert await env.read(im.REG_LEVEL) == (everything if level else 0)
            full = await env.read(im.REG_FULL)
            assert [channel for channel in range(env.channels) if bit(full, channel)] == (
                expected)
            served = await service_all(env)
            assert sorted(served) == expected
            assert all(entry[1] == level for entry in served.values())
    # Disabled: L follows s, no event; enabling with s /= 0 then makes none either.
    for channel in range(env.channels):
        await env.configure(channel, im.EDGE_BOTH, 0, 1)
    env.set_pins(everything)
    await env.idle(6)
    assert await env.read(im.REG_LEVEL) == everything
    assert await env.read(im.REG_FULL) == 0
    for channel in range(env.channels):
        await env.configure(channel, im.EDGE_BOTH, 1, 1)
    await env.idle(8)
    assert await env.read(im.REG_PENDING) == 0
    await finish(env)


@cocotb.test()
async def overrun(dut):
    """A second event before the read sets OVERRUN and keeps the first capture; a CAP_LO
    read in the clock of an event lets it load without overrun; OVERRUN and PENDING
    writes lose to a set at the same edge; irq is 0 in the clock after an acknowledge."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 5)
    model = env.model
    channel = env.channels // 2
    await env.write(im.REG_MASK, env.all_channels)
    await env.configure(channel, im.EDGE_BOTH, 1, 0)
    env.set_pin(channel, 1)
    await env.idle(10)
    first = model.captures[-1]
    env.set_pin(channel, 0)
    await env.idle(10)
    assert bit(await env.read(im.REG_OVERRUN), channel)
    assert bit(await env.read(im.REG_FULL), channel)
    assert bit(await env.read(im.REG_CAP_LEVEL), channel) == 1
    time, level, overrun_bit = await env.acknowledge_and_read(channel)
    assert (time, level, overrun_bit) == (first.time, 1, 1), "overrun keeps the old capture"
    assert await env.read(im.REG_OVERRUN) == 0
    # CAP_LO read in the event clock (D = 0: two clocks after the pin change).
    env.set_pin(channel, 1)
    await env.idle(10)
    await env.write(im.REG_PENDING, 1 << channel)
    env.set_pin(channel, 0)
    await env.idle(im.SYNC_STAGES)
    captures = len(model.captures)
    await env.read(im.cap_lo_addr(channel))
    assert len(model.captures) == captures + 1, "test set-up: no event in the read clock"
    assert bit(await env.read(im.REG_FULL), channel)
    assert bit(await env.read(im.REG_OVERRUN), channel) == 0
    # PENDING write in the event clock: the capture wins; OVERRUN write in the clock of
    # an overrun: the overrun wins.
    await env.read(im.cap_lo_addr(channel))
    env.set_pin(channel, 1)
    await env.idle(im.SYNC_STAGES + 3)
    await env.read(im.cap_lo_addr(channel))
    env.set_pin(channel, 0)
    await env.idle(im.SYNC_STAGES)
    acknowledged = env.clock_index
    await env.write(im.REG_PENDING, 1 << channel)
    assert bit(await env.read(im.REG_PENDING), channel), "capture lost to an acknowledge"
    env.set_pin(channel, 1)
    await env.idle(im.SYNC_STAGES)
    await env.write(im.REG_OVERRUN, 1 << channel)
    assert bit(await env.read(im.REG_OVERRUN), channel), "overrun lost to its clear"
    await env.check_irq()
    assert [bit(env.irq_at(acknowledged + offset), channel) for offset in (0, 1, 2)] == (
        [1, 0, 1]), "irq is not 0 for one clock after the acknowledge"
    await service_all(env)
    await finish(env)


@cocotb.test()
async def atomic_reads(dut):
    """TIME_LO read when TIME[7:0] = 0xFF, TIME_HI after the carry: the pair is the value
    of the low-byte clock; likewise a capture at TIME[7:0] = 0xFF, and a new capture
    loading between CAP_LO_n and CAP_HI_n; high bytes read 0 before any low-byte read."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 6)
    model = env.model
    assert await env.read(im.REG_TIME_HI) == 0
    assert await env.read(im.cap_hi_addr(0)) == 0
    for prescale in (0, 2):
        await env.set_prescale(prescale)
        await env.idle(8)
        for _ in range(3):
            while not (model.time & 0xFF == 0xFF and model.tick):
                await env.idle(max(1, (0xFF - (model.time & 0xFF)) * (prescale + 1) - 2)
                               if model.time & 0xFF != 0xFF else 1)
            sampled = model.time & im.CAP_MASK
            value = await env.read16(im.REG_TIME_LO)
            assert value == sampled and (model.time & im.CAP_MASK) >> 8 != sampled >> 8, (
                f"TIME pair {value:#06x}, TIME at the low-byte read {sampled:#06x}")
            await env.idle(env.rng.randrange(1, 30))
    await env.set_prescale(0)
    await env.idle(4)
    channel = env.channels - 1
    await env.configure(channel, im.EDGE_BOTH, 1, 0)
    # A capture at TIME[7:0] = 0xFF, read after the carry.
    await env.idle((0xFF - im.SYNC_STAGES - model.time) & 0xFF)
    env.set_pin(channel, 1)
    await env.idle(im.SYNC_STAGES + 1)
    held = model.captures[-1].time
    assert held & 0xFF == 0xFF, f"test set-up: capture at {held:#06x}"
    # Low byte read, then a new capture with another high byte, then the high byte.
    await env.write(im.REG_PENDING, 1 << channel)
    low = await env.read(im.cap_lo_addr(channel))
    env.set_pin(channel, 0)
    await env.idle(im.SYNC_STAGES + 4)
    newer = model.captures[-1].time
    assert newer >> 8 != held >> 8, "test set-up: no carry between the two captures"
    high = await env.read(im.cap_hi_addr(channel))
    assert high << 8 | low == held
    assert await env.read16(im.cap_lo_addr(channel)) == newer
    # TIME and CAP reads interleaved: each keeps its own high-byte latch.
    await env.write(im.REG_PENDING, 1 << channel)
    env.set_pin(channel, 1)
    await env.idle(im.SYNC_STAGES + 300)
    cap = model.captures[-1].time
    cap_low = await env.read(im.cap_lo_addr(channel))
    sampled = model.time & im.CAP_MASK
    time_low = await env.read(im.REG_TIME_LO)
    await env.idle(300)
    assert await env.read(im.cap_hi_addr(channel)) << 8 | cap_low == cap
    assert await env.read(im.REG_TIME_HI) << 8 | time_low == sampled
    await finish(env)


@cocotb.test()
async def counter_wrap(dut):
    """TIME[15:0] runs through 0xFFFF to 0x0000 (P = 0: 65,536 clocks) while TIME carries
    into bit 16; captures at 0xFFFE, 0xFFFF and 0x0000 on different channels (CAP_n holds
    TIME[15:0]), and TIME read across the carry: the 16-bit pair is 0xFFFF, TIME_2 of the
    same low-byte read TIME[23:16] before the carry, of the next one the byte after it."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 7)
    model = env.model
    for channel in range(env.channels):
        await env.configure(channel, im.EDGE_RISING, 1, 0)
    await env.write(im.REG_MASK, env.all_channels)
    await env.idle((0xFFFE - im.SYNC_STAGES - model.time) & 0xFFFF)
    for channel in range(3):
        if channel < env.channels:
            env.set_pin(channel, 1)
        await env.idle(1)
    await env.idle(4)
    times = {capture.channel: capture.time for capture in model.captures}
    assert [times.get(channel) for channel in range(min(3, env.channels))] == (
        [0xFFFE, 0xFFFF, 0x0000][:env.channels])
    served = await service_all(env)
    assert {channel: entry[0] for channel, entry in served.items()} == times
    await env.idle((0xFFFF - model.time) & 0xFFFF)
    sampled = model.time
    assert await env.read16(im.REG_TIME_LO) == 0xFFFF
    assert await env.read(im.REG_TIME_2) == sampled >> 16 & 0xFF
    assert await env.read16(im.REG_TIME_LO) == 0x0002
    assert (await env.read(im.REG_TIME_2), await env.read(im.REG_TIME_3)) == (
        (sampled >> 16) + 1 & 0xFF, sampled >> 24)
    await finish(env)


@cocotb.test()
async def reset_in_operation(dut):
    """rst_n pulses with captures held, irq high, a debounce run under way and a pin held
    high: the block runs on through the 1st edge after rst_n falls and irq falls at the
    2nd, every register reads its reset value, the run is lost, the held pin makes no
    event, and the block works again once configured."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 8)
    rng = env.rng
    model = env.model
    for pulse_clocks in (1, 3, 7):
        await env.set_prescale(rng.randrange(4))
        for channel in range(env.channels):
            await env.configure(channel, im.EDGE_BOTH, 1, rng.randrange(4))
        await env.write(im.REG_MASK, env.all_channels)
        env.set_pins(env.pins ^ rng.randrange(1, env.all_channels + 1))
        await env.idle(40)
        assert model.irq, "test set-up: no irq before the reset"
        await env.read(im.REG_TIME_LO)
        # A change just under way on channel 0 when the reset comes.
        env.set_pin(0, bit(env.pins, 0) ^ 1)
        await env.idle(3)
        reset_clock = env.clock_index
        await env.reset_pulse(pulse_clocks)
        await env.check_irq()
        # rst_n falls in clock reset_clock; the edges that end it and the next clock are
        # the 1st and 2nd after the fall.
        assert env.irq_at(reset_clock) != 0 and env.irq_at(reset_clock + 1) != 0 and all(
            env.irq_at(clock) == 0 for clock in range(reset_clock + 2, env.clock_index))
        await check_reset_values(env)
        await env.idle(10)
        assert await env.read(im.REG_LEVEL) == env.pins
    await finish(env)


@cocotb.test()
async def all_channels_at_once(dut):
    """Every channel changes in the same clock: one TIME for all captures, every irq rises
    in the same clock, and each is served in turn; then changes one clock apart."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 9)
    model = env.model
    await env.set_prescale(1)
    for channel in range(env.channels):
        await env.configure(channel, im.EDGE_BOTH, 1, 2)
    await env.write(im.REG_MASK, env.all_channels)
    for level in (1, 0, 1, 0):
        captures = len(model.captures)
        env.set_pins(env.all_channels if level else 0)
        await env.idle(12)
        new = model.captures[captures:]
        assert sorted(capture.channel for capture in new) == list(range(env.channels))
        assert len({capture.clock for capture in new}) == 1
        await env.check_irq()
        assert env.observed_irq[-1][1] == env.all_channels
        served = await service_all(env)
        assert len({entry[0] for entry in served.values()}) == 1
        assert all(entry[1] == level for entry in served.values())
    for channel in range(env.channels):
        env.set_pin(channel, 1)
        await env.idle(1)
    await env.idle(12)
    served = await service_all(env)
    assert sorted(served) == list(range(env.channels))
    await finish(env)


@cocotb.test()
async def random_sequences(dut):
    """Random configurations, pin activity on every channel, register accesses to any
    address (writes included) and interrupt service, with resets now and then; every
    read and irq change against the model."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 10)
    rng = random.Random(cocotb.RANDOM_SEED + 10)
    model = env.model

    async def set_up():
        for channel in range(env.channels):
            await env.configure(channel, rng.randrange(1, 4), 1, rng.choice((0, 0, 1, 2)))
        await env.write(im.REG_MASK, rng.choice((0xFF, 0xFF, rng.randrange(256))))

    await set_up()
    for _step in range(1500):
        choice = rng.random()
        if choice < 0.25:
            flips = rng.randrange(1, env.all_channels + 1)
            env.set_pins(env.pins ^ flips)
            await env.idle(rng.choice((1, 1, 2, 3, 5, 20)))
        elif choice < 0.45:
            addr = rng.choice(ADDRESSES)
            await env.read(addr)
        elif choice < 0.55:
            addr = rng.choice(ADDRESSES)
            data = rng.randrange(256)
            if addr in (im.REG_PRESCALE_LO, im.REG_PRESCALE_HI) or (
                    im.REG_DEBOUNCE <= addr < im.REG_DEBOUNCE + im.CHANNELS_MAX):
                data &= 0x07 if addr != im.REG_PRESCALE_HI else 0
            await env.write(addr, data)
        elif choice < 0.58:
            # An access two clocks after a pin change: the event clock when D = 0.
            channel = rng.randrange(env.channels)
            env.set_pin(channel, bit(env.pins, channel) ^ 1)
            await env.idle(im.SYNC_STAGES)
            race = rng.randrange(3)
            if race == 0:
                await env.read(im.cap_lo_addr(channel))
            else:
                await env.write(im.REG_PENDING if race == 1 else im.REG_OVERRUN, 1 << channel)
        elif choice < 0.62:
            channel = rng.randrange(env.channels)
            await env.configure(channel, rng.randrange(4), rng.random() < 0.85,
                                rng.choice((0, 1, 2, 3, 6)))
        elif choice < 0.72:
            await service_all(env)
        elif choice < 0.73:
            await env.reset_pulse(rng.randrange(1, 5))
            await set_up()
        else:
            await env.idle(rng.randrange(1, 60))
    await env.check_irq()
    dut._log.info(f"random run: {len(model.captures)} captures, {len(model.overruns)} "
                  f"overruns, {len(env.reads)} reads, {len(env.expected_irq)} irq changes")
    assert len(model.captures) > 30 and len(model.overruns) > 3, (
        f"random run too quiet: {len(model.captures)} captures, {len(model.overruns)} "
        "overruns")
    await finish(env)
