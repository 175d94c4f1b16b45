"""overseer_icap's event FIFO and 32-bit timebase against the model of
tests/model/icap_model.py: the new registers, bursts of simultaneous events on every
channel, a full FIFO with EVENT_LOST counting and saturating, FIFO_CLEAR and LOST_CLEAR
with events in the same clock, the pop-and-latch sequence with pushes between the reads,
pops racing pushes, TIME_LOAD and the wrap at 2^32, event_irq and EVENT_MASK, reset in
operation, and the sustained event rate without loss. Every read and every change of irq
and event_irq is compared with the model; each test also asserts the chapter's rule or
example it is about, with the values the chapter gives."""

import random

import cocotb

from icap_env import IcapEnv
from model import icap_model as im

ADDRESSES = range(1 << im.ADDR_WIDTH)
TIMESTAMP_BYTES = (im.REG_EVENT_1, im.REG_EVENT_2, im.REG_EVENT_3, im.REG_EVENT_4)
NEW_READ_ONLY = (im.REG_TIME_2, im.REG_TIME_3, im.REG_EVENT_0) + TIMESTAMP_BYTES + (
    im.REG_EVENT_COUNT, im.REG_EVENT_LOST, im.REG_EVENT_DEPTH)


fresh = IcapEnv.started
finish = IcapEnv.finish


def bit(value, channel):
    return value >> channel & 1


def vector(channels):
    return sum(1 << channel for channel in channels)


async def configure_all(env, edge=im.EDGE_BOTH, debounce=0):
    for channel in range(env.channels):
        await env.configure(channel, edge, 1, debounce)


async def read_entry(env):
    """The read sequence: EVENT_0, then EVENT_1..EVENT_4 when VALID; returns (channel,
    level, timestamp) or None for an empty FIFO."""
    first = await env.read(im.REG_EVENT_0)
    if not first & im.EVENT_VALID:
        assert first == 0, f"EVENT_0 {first:#04x} without VALID"
        return None
    assert first & 0x70 == 0, f"EVENT_0 {first:#04x}: bits 6:4 not 0"
    timestamp = 0
    for index, addr in enumerate(TIMESTAMP_BYTES):
        timestamp |= await env.read(addr) << (8 * index)
    return first & 0x07, first >> im.EVENT_LEVEL_SHIFT & 1, timestamp


async def drain(env):
    """Entries read until EVENT_0 returns VALID = 0."""
    entries = []
    while True:
        entry = await read_entry(env)
        if entry is None:
            return entries
        entries.append(entry)


def as_read(entries):
    return [(entry.channel, entry.level, entry.timestamp) for entry in entries]


async def load_time(env, value):
    """TIME_SET written byte by byte, then TIME_LOAD; TIME is `value` in the next clock."""
    for index in range(4):
        await env.write(im.REG_TIME_SET + index, value >> (8 * index) & 0xFF)
    await env.write(im.REG_COMMAND, im.COMMAND_TIME_LOAD)
    assert env.model.time == value


async def read_time(env):
    """TIME read whole: TIME_LO, then TIME_HI, TIME_2, TIME_3; the value of the TIME_LO
    clock."""
    value = await env.read(im.REG_TIME_LO)
    for index, addr in enumerate((im.REG_TIME_HI, im.REG_TIME_2, im.REG_TIME_3), start=1):
        value |= await env.read(addr) << (8 * index)
    return value


async def fill(env, count):
    """`count` events on channel 0, one a clock (D = 0, EDGE BOTH on channel 0); returns
    once they are all in the FIFO (or dropped)."""
    for _ in range(count):
        env.set_pin(0, bit(env.pins, 0) ^ 1)
        await env.idle(1)
    await env.idle(im.SYNC_STAGES)


async def empty_fifo(env):
    await env.write(im.REG_COMMAND, im.COMMAND_FIFO_CLEAR | im.COMMAND_LOST_CLEAR)
    assert env.model.count == 0 and env.model.lost == 0


@cocotb.test()
async def fifo_registers(dut):
    """The new registers: reset values, EVENT_DEPTH, EVENT_MASK [7:1] reading 0, TIME_SET
    read back (writing it alone changes nothing), COMMAND reading 0 and doing nothing with
    bits [2:0] = 0, writes to the read-only ones ignored, EVENT_0 on an empty FIFO
    returning 0x00 and latching 0 after a valid entry's timestamp."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 20)
    rng = env.rng
    model = env.model
    for addr in NEW_READ_ONLY + (im.REG_EVENT_MASK, im.REG_COMMAND) + tuple(
            im.REG_TIME_SET + index for index in range(4)):
        expected = env.event_depth if addr == im.REG_EVENT_DEPTH else 0
        assert await env.read(addr) == expected, f"reset value of {addr:#04x}"
    for data in (0xFF, 0xFE, 0x01, 0x00):
        await env.write(im.REG_EVENT_MASK, data)
        assert await env.read(im.REG_EVENT_MASK) == data & 1
    start, before = env.clock_index, model.time
    for _round in range(3):
        values = [rng.randrange(256) for _ in range(4)]
        for index, data in enumerate(values):
            await env.write(im.REG_TIME_SET + index, data)
        assert [await env.read(im.REG_TIME_SET + index) for index in range(4)] == values
    elapsed = env.clock_index - start  # P = 0: one tick a clock
    assert await read_time(env) == before + elapsed, "a TIME_SET write changed TIME"
    # One entry in the FIFO and EVENT_LOST not 0, then COMMAND with bits [2:0] = 0.
    await env.configure(0, im.EDGE_BOTH, 1, 0)
    await fill(env, env.event_depth + 3)
    assert await env.read(im.REG_EVENT_COUNT) == env.event_depth
    assert await env.read(im.REG_EVENT_LOST) == 3
    time_before = model.time
    await env.write(im.REG_COMMAND, 0xF8)
    assert await env.read(im.REG_COMMAND) == 0
    assert await env.read(im.REG_EVENT_COUNT) == env.event_depth
    assert await env.read(im.REG_EVENT_LOST) == 3
    assert (await env.read(im.REG_TIME_LO)) == (time_before + 4) & 0xFF
    # Writes to the read-only registers change nothing.
    for addr in NEW_READ_ONLY:
        await env.write(addr, rng.randrange(256))
    assert await env.read(im.REG_EVENT_COUNT) == env.event_depth
    assert await env.read(im.REG_EVENT_LOST) == 3
    assert await env.read(im.REG_EVENT_DEPTH) == env.event_depth
    # Pop all; the last valid pop latched a non-zero timestamp, the empty read latches 0.
    entries = await drain(env)
    assert len(entries) == env.event_depth and entries[-1][2] != 0
    for addr in TIMESTAMP_BYTES + (im.REG_EVENT_0,):
        assert await env.read(addr) == 0, f"{addr:#04x} after an EVENT_0 read on empty"
    assert await env.read(im.REG_EVENT_COUNT) == 0
    await finish(env)


@cocotb.test()
async def simultaneous_events(dut):
    """The chapter's timing of a push (channels 0 and 2 rising in clock 0, D = 0): EVENT_0
    reads 0x00 in the event clock, EVENT_COUNT and event_irq follow in clock 3, entries in
    channel order with TIME of the event clock. Then bursts on every channel in one clock,
    into the FIFO beyond its depth: one timestamp per burst, channel order, the highest
    channels of the burst that meets a full FIFO dropped."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 21)
    model = env.model
    await configure_all(env, im.EDGE_RISING, 0)
    await env.write(im.REG_EVENT_MASK, 1)
    await env.idle(3)
    pair = [0, 2] if env.channels >= 3 else list(range(env.channels))
    changed = env.clock_index
    env.set_pins(vector(pair))
    await env.idle(im.SYNC_STAGES)
    event_time = model.time
    assert await env.read(im.REG_EVENT_0) == 0x00, "EVENT_0 in the event clock"
    assert await env.read(im.REG_EVENT_COUNT) == len(pair)
    entries = [await read_entry(env) for _ in pair]
    assert entries == [(channel, 1, event_time) for channel in pair], entries
    assert entries[0][0] == 0 and model.pops[-len(pair)][1].first_byte == 0x88
    await env.check_irq()
    assert [env.irq_at(changed + offset, event=True) for offset in range(4)] == [0, 0, 0, 1]
    assert await read_entry(env) is None
    # Bursts: every channel toggles in one clock, three clocks apart, without a read; the
    # pins start at 0 (the fall is no event under RISING), so burst b has level b + 1 mod 2.
    env.set_pins(0)
    await env.idle(4)
    assert model.count == 0
    await configure_all(env, im.EDGE_BOTH, 0)
    await env.idle(3)
    bursts = env.event_depth // env.channels + 2
    pushes = len(model.pushes)
    for _burst in range(bursts):
        env.set_pins(env.pins ^ env.all_channels)
        await env.idle(3)
    await env.idle(im.SYNC_STAGES)
    total = bursts * env.channels
    assert await env.read(im.REG_EVENT_COUNT) == env.event_depth
    assert await env.read(im.REG_EVENT_LOST) == total - env.event_depth
    stored = model.pushes[pushes:]
    assert len(stored) == env.event_depth
    for index, entry in enumerate(stored):
        burst, channel = divmod(index, env.channels)
        assert entry.channel == channel, f"entry {index}: {entry}"
        assert entry.timestamp == stored[burst * env.channels].timestamp
        assert entry.level == (burst + 1) % 2
    dropped = [channel for channel, _clock in model.drops]
    assert dropped[:env.channels - env.event_depth % env.channels] == list(
        range(env.event_depth % env.channels, env.channels)), f"dropped {dropped}"
    assert as_read(stored) == await drain(env)
    await finish(env)


@cocotb.test()
async def full_fifo_and_lost(dut):
    """The chapter's example (EVENT_COUNT = EVENT_DEPTH - 2, events on channels 1, 2, 5,
    6 in one clock: two pushed, the others dropped; three pushed with an EVENT_0 read in
    that clock); a push into a full FIFO (a dropped event still captures) and in the
    clock of a pop at full; EVENT_LOST up
    to 255 across an addition past 255 in one clock, and held there; LOST_CLEAR,
    FIFO_CLEAR and both with events in the same clock."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 22)
    model = env.model
    depth = env.event_depth
    await configure_all(env, im.EDGE_BOTH, 0)
    await env.idle(3)
    chosen = [channel for channel in (1, 2, 5, 6) if channel < env.channels]
    if len(chosen) < 3:
        chosen = list(range(env.channels))
    # The chapter's EVENT_COUNT = 14 of 16 (room 2); at EVENT_DEPTH 2, 1 of 2 (room 1).
    prefill = depth - 2 if depth > 2 else 1
    for read_in_event_clock in (False, True):
        await fill(env, prefill)
        assert await env.read(im.REG_EVENT_COUNT) == prefill
        pushes, drops = len(model.pushes), len(model.drops)
        env.set_pins(env.pins ^ vector(chosen))
        await env.idle(im.SYNC_STAGES)
        room = depth - prefill
        if read_in_event_clock:
            assert await read_entry(env) is not None
            room += 1
        else:
            await env.idle(1)
        kept = chosen[:room]
        assert [entry.channel for entry in model.pushes[pushes:]] == kept
        assert [channel for channel, _ in model.drops[drops:]] == chosen[room:]
        assert await env.read(im.REG_EVENT_COUNT) == prefill + len(kept) - (
            1 if read_in_event_clock else 0)
        assert await env.read(im.REG_EVENT_LOST) == len(chosen) - len(kept)
        entries = await drain(env)
        assert [entry[0] for entry in entries[-len(kept):]] == kept
        assert len({entry[2] for entry in entries[-len(kept):]}) == 1
        await empty_fifo(env)
    # A full FIFO: every event dropped, and each still loads its capture register; in
    # the clock of a pop, the lowest channel pushed.
    await fill(env, depth)
    for channel in range(env.channels):
        await env.read(im.cap_lo_addr(channel))
    pushes, drops = len(model.pushes), len(model.drops)
    env.set_pins(env.pins ^ env.all_channels)
    await env.idle(im.SYNC_STAGES)
    dropped_time = model.time
    await env.idle(1)
    assert len(model.pushes) == pushes and len(model.drops) == drops + env.channels
    assert await env.read(im.REG_FULL) == env.all_channels
    for channel in range(env.channels):
        assert await env.read16(im.cap_lo_addr(channel)) == dropped_time & im.CAP_MASK
    env.set_pins(env.pins ^ env.all_channels)
    await env.idle(im.SYNC_STAGES)
    assert await env.read(im.REG_EVENT_0) & im.EVENT_VALID
    assert [entry.channel for entry in model.pushes[pushes:]] == [0]
    assert await env.read(im.REG_EVENT_COUNT) == depth
    assert await env.read(im.REG_EVENT_LOST) == 2 * env.channels - 1
    # EVENT_LOST to saturation: one more drop, then every channel toggles in every clock,
    # so that (CHANNELS 2, 4, 8) one clock adds past 255 from below.
    env.set_pin(0, bit(env.pins, 0) ^ 1)
    await env.idle(1)
    lost = 2 * env.channels
    saw = set()
    while lost < im.LOST_MAX + 2 * env.channels:
        env.set_pins(env.pins ^ env.all_channels)
        lost += env.channels
        await env.idle(1)
        if lost >= im.LOST_MAX - 2 * env.channels:
            # Read in the clock after this change's event clock, once it is counted.
            await env.idle(im.SYNC_STAGES)
            value = await env.read(im.REG_EVENT_LOST)
            assert value == min(im.LOST_MAX, lost), f"EVENT_LOST {value}, dropped {lost}"
            saw.add(value)
    assert im.LOST_MAX in saw and len(saw) > 1
    assert await env.read(im.REG_EVENT_COUNT) == depth
    # LOST_CLEAR in an event clock: EVENT_LOST is the events dropped in that clock.
    env.set_pins(env.pins ^ env.all_channels)
    await env.idle(im.SYNC_STAGES)
    await env.write(im.REG_COMMAND, im.COMMAND_LOST_CLEAR)
    assert await env.read(im.REG_EVENT_LOST) == env.channels
    await env.write(im.REG_COMMAND, im.COMMAND_LOST_CLEAR)
    assert await env.read(im.REG_EVENT_LOST) == 0
    # FIFO_CLEAR in an event clock: the events of that clock are kept; EVENT_LOST, the
    # entry latch and the capture registers are not changed.
    await env.write(im.REG_PENDING, env.all_channels)
    await fill(env, 3)
    latch = [await env.read(addr) for addr in TIMESTAMP_BYTES]
    lost = await env.read(im.REG_EVENT_LOST)
    full = await env.read(im.REG_FULL)
    pending = await env.read(im.REG_PENDING)
    pushes = len(model.pushes)
    env.set_pins(env.pins ^ env.all_channels)
    await env.idle(im.SYNC_STAGES)
    await env.write(im.REG_COMMAND, im.COMMAND_FIFO_CLEAR)
    kept = min(env.channels, depth)
    assert await env.read(im.REG_EVENT_COUNT) == kept
    assert await env.read(im.REG_EVENT_LOST) == lost + env.channels - kept
    assert [await env.read(addr) for addr in TIMESTAMP_BYTES] == latch
    assert await env.read(im.REG_FULL) == full == env.all_channels  # held captures
    assert await env.read(im.REG_PENDING) == pending
    assert await drain(env) == as_read(model.pushes[pushes:pushes + kept])
    # Both in one write, in an event clock with the FIFO full.
    await fill(env, depth)
    env.set_pins(env.pins ^ env.all_channels)
    await env.idle(im.SYNC_STAGES)
    await env.write(im.REG_COMMAND, im.COMMAND_FIFO_CLEAR | im.COMMAND_LOST_CLEAR)
    assert await env.read(im.REG_EVENT_COUNT) == kept
    assert await env.read(im.REG_EVENT_LOST) == env.channels - kept
    await finish(env)


@cocotb.test()
async def pop_and_latch(dut):
    """The chapter's read timing: entries A and B, then reads EVENT_0, EVENT_1, EVENT_4,
    EVENT_0 (B popped in E's event clock), EVENT_2, EVENT_0 (E), EVENT_0 (empty): rdata
    A0, A.T[7:0], A.T[31:24], B0, B.T[15:8], E0, 0x00 and the latch 0 after it. Then a
    latched timestamp read in any order, many times, while the FIFO is pushed and
    cleared."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 23)
    model = env.model
    await configure_all(env, im.EDGE_BOTH, 0)
    await load_time(env, 0x1234_5678)
    channel_b = env.channels - 1
    env.set_pin(0, 1)
    await env.idle(7)
    env.set_pin(channel_b, bit(env.pins, channel_b) ^ 1)
    await env.idle(im.SYNC_STAGES + 5)
    first, second = model.pushes[-2:]
    assert model.count == 2 and (first.channel, second.channel) == (0, channel_b)
    # E: channel 0 toggled in clock 1 of the sequence, so that clock 3 is its event clock.
    sequence = [im.REG_EVENT_0, im.REG_EVENT_1, im.REG_EVENT_4, im.REG_EVENT_0,
                im.REG_EVENT_2, im.REG_EVENT_0, im.REG_EVENT_0]
    values = []
    for index, addr in enumerate(sequence):
        if index == 1:
            env.set_pin(0, bit(env.pins, 0) ^ 1)
        if index == 3:
            event_time = model.time
        values.append(await env.read(addr))
    last = model.pushes[-1]
    assert (last.channel, last.level, last.timestamp) == (0, bit(env.pins, 0), event_time)
    expected = [first.first_byte, first.timestamp & 0xFF, first.timestamp >> 24,
                second.first_byte, second.timestamp >> 8 & 0xFF, last.first_byte, 0x00]
    assert values == expected, f"read sequence {values}, chapter {expected}"
    assert first.first_byte == 0x88 and second.timestamp >> 24 == 0x12
    assert [await env.read(addr) for addr in TIMESTAMP_BYTES] == [0, 0, 0, 0]
    # A latched entry stays readable whatever the FIFO does meanwhile.
    await fill(env, 2)
    entry = await read_entry(env)
    for round_index in range(3):
        env.set_pins(env.pins ^ env.all_channels)
        order = list(reversed(TIMESTAMP_BYTES)) if round_index % 2 else list(TIMESTAMP_BYTES)
        timestamp = 0
        for addr in order + order:
            timestamp |= await env.read(addr) << (8 * (addr - im.REG_EVENT_1))
        assert timestamp == entry[2]
        await env.write(im.REG_COMMAND, im.COMMAND_FIFO_CLEAR)
    await finish(env)


@cocotb.test()
async def pops_racing_pushes(dut):
    """Random events (bouncing and clean, several channels at once) against a random mix of
    EVENT_0 pops, timestamp reads, EVENT_COUNT and EVENT_LOST reads, clears, EVENT_MASK
    writes and interrupt service, with pops in many clocks that also push; every read and
    event_irq against the model."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 24)
    rng = random.Random(cocotb.RANDOM_SEED + 24)
    model = env.model
    for channel in range(env.channels):
        await env.configure(channel, rng.randrange(1, 4), 1, rng.choice((0, 0, 1, 2)))
    await env.set_prescale(rng.randrange(2))
    await env.write(im.REG_EVENT_MASK, 1)
    await env.write(im.REG_MASK, env.all_channels)
    # Phases of 500 clocks: a middle, a stopped, a fast and a slow reader.
    phases = (0.4, 0.0, 0.8, 0.05, 0.4, 0.0)
    for step in range(500 * len(phases)):
        pop_weight = phases[step // 500]
        if rng.random() < 0.3:
            env.set_pins(env.pins ^ rng.randrange(1, env.all_channels + 1))
        choice = rng.random() - pop_weight
        if choice < 0:
            await env.read(im.REG_EVENT_0)
        elif choice < 0.1:
            await env.read(rng.choice(TIMESTAMP_BYTES + (im.REG_EVENT_COUNT,
                                                         im.REG_EVENT_LOST)))
        elif choice < 0.103:
            await env.write(im.REG_COMMAND, rng.choice((1, 2, 3, 1 | 0xF0, 5)))
        elif choice < 0.113:
            await env.write(im.REG_EVENT_MASK, rng.randrange(256))
        elif choice < 0.128:
            await env.write(im.REG_PENDING, rng.randrange(256))
        elif choice < 0.148:
            await env.read(rng.choice(ADDRESSES))
        else:
            await env.idle(1)
    await env.check_irq()
    push_clocks = {entry.clock for entry in model.pushes}
    races = sum(1 for clock, _entry in model.pops if clock in push_clocks)
    dut._log.info(f"pops racing pushes: {len(model.pushes)} pushes, {len(model.pops)} pops, "
                  f"{races} in a clock with a push, {len(model.drops)} dropped, "
                  f"highest EVENT_COUNT {model.max_count}")
    assert races > 20 and len(model.drops) > 5 and model.max_count == env.event_depth, (
        "random run too quiet")
    await finish(env)


@cocotb.test()
async def timebase_32_bits(dut):
    """The chapter's TIME_LOAD example (0xFFFF_FFFE, then 0xFFFF_FFFF, 0, 1 with P = 0);
    the load wins over a tick's increment and leaves the prescaler's phase; an event in the
    load clock takes the TIME before the load; TIME read whole across carries into bits 8,
    16 and 24 and across the wrap at 2^32 (P = 0 and 2); FIFO entries and captures across
    the wrap."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 25)
    model = env.model
    await load_time(env, 0xFFFF_FFFE)
    assert [await env.read(im.REG_TIME_LO) for _ in range(4)] == [0xFE, 0xFF, 0x00, 0x01]
    assert [await env.read(addr) for addr in (im.REG_TIME_HI, im.REG_TIME_2,
                                              im.REG_TIME_3)] == [0, 0, 0]
    await load_time(env, 0xFFFF_FFFE)
    await env.idle(1)
    assert await read_time(env) == 0xFFFF_FFFF
    # P = 3: a load in a tick clock and in the clock before one.
    await env.set_prescale(3)
    await env.idle(8)
    for offset in (0, -1):  # the load in the tick clock, or in the clock before it
        for index in range(4):
            await env.write(im.REG_TIME_SET + index, 0x40 + index)
        while model.clocks_to_tick() + offset < 0:
            await env.idle(1)
        await env.wait_tick(offset)
        tick_clock = env.clock_index - offset
        await env.write(im.REG_COMMAND, im.COMMAND_TIME_LOAD)
        assert model.time == 0x4342_4140
        # The next tick clock, P + 1 = 4 clocks on: the prescaler kept its phase.
        await env.idle(tick_clock + 4 - env.clock_index)
        assert model.tick, "test set-up: not a tick clock"
        assert await env.read(im.REG_TIME_LO) == 0x40 + (1 if offset else 0)
        assert await env.read(im.REG_TIME_LO) == 0x41 + (1 if offset else 0)
    await env.set_prescale(0)
    await env.idle(4)
    # An event in the load clock.
    await env.configure(0, im.EDGE_BOTH, 1, 0)
    for index in range(4):
        await env.write(im.REG_TIME_SET + index, 0)
    env.set_pin(0, bit(env.pins, 0) ^ 1)
    await env.idle(im.SYNC_STAGES)
    before = model.time  # of the event clock, which is the load clock
    await env.write(im.REG_COMMAND, im.COMMAND_TIME_LOAD)
    assert model.pushes[-1].timestamp == before and model.time == 0
    assert (await read_entry(env))[2] == before
    # Carries into bits 8, 16, 24 and the wrap, read at the low-byte clock before them.
    for prescale in (0, 2):
        await env.set_prescale(prescale)
        await env.idle(2 * prescale + 2)
        for start in (0x0000_00F8, 0x0000_FFF8, 0x00FF_FFF8, 0xFFFF_FFF8):
            await load_time(env, start)
            while not (model.time & 0xFF == 0xFF and model.tick):
                await env.idle(1)
            sampled = model.time
            value = await read_time(env)
            assert value == sampled == (start | 0xFF), f"TIME {value:#010x}, {sampled:#010x}"
            assert model.time != sampled
    await env.set_prescale(0)
    await env.idle(2)
    # Entries and captures across the wrap: events at 0xFFFF_FFFE, 0xFFFF_FFFF, 0.
    await empty_fifo(env)
    await configure_all(env, im.EDGE_RISING, 0)
    env.set_pins(0)
    await env.write(im.REG_PENDING, env.all_channels)
    await env.idle(4)
    await load_time(env, 0xFFFF_FFFE - im.SYNC_STAGES)
    for channel in range(env.channels):
        await env.read(im.cap_lo_addr(channel))  # FULL cleared: the next rise captures
    await load_time(env, 0xFFFF_FFFE - im.SYNC_STAGES)
    # Channels 0, 1, 2 rise in three clocks in a row (event clocks at 0xFFFF_FFFE,
    # 0xFFFF_FFFF, 0); with fewer channels a pin already high falls (no event).
    expected = []
    first_capture = {}
    for index in range(3):
        channel = index % env.channels
        if bit(env.pins, channel):
            env.set_pin(channel, 0)
        else:
            env.set_pin(channel, 1)
            stamp = (0xFFFF_FFFE + index) & im.TIME_MASK
            expected.append((channel, stamp))
            first_capture.setdefault(channel, stamp)
        await env.idle(1)
    await env.idle(im.SYNC_STAGES + 1)
    stamps = [(entry[0], entry[2]) for entry in await drain(env)]
    expected = expected[:env.event_depth]  # EVENT_DEPTH 2: the third event is dropped
    assert stamps == expected, [(channel, hex(stamp)) for channel, stamp in stamps]
    if env.channels >= 3 and env.event_depth >= 3:
        assert [stamp for _, stamp in stamps] == [0xFFFF_FFFE, 0xFFFF_FFFF, 0x0000_0000]
    for channel, stamp in first_capture.items():
        assert await env.read16(im.cap_lo_addr(channel)) == stamp & im.CAP_MASK
    await finish(env)


@cocotb.test()
async def event_irq_and_mask(dut):
    """event_irq = FIFO not empty and EVENT_MASK[0], a flop output: a mask write changes it
    in the next clock, the last pop and FIFO_CLEAR drop it in the next clock, a push into
    an empty FIFO raises it in the next; an event in the clock of the read that finds the
    FIFO empty makes a new rising edge one clock after the fall; MASK, PENDING and irq do
    not touch it, nor EVENT_MASK irq."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 26)
    model = env.model
    await configure_all(env, im.EDGE_BOTH, 0)
    await env.write(im.REG_MASK, env.all_channels)
    await fill(env, 2)
    await env.check_irq()
    assert env.irq_at(env.clock_index - 1, event=True) == 0 and model.count == 2
    masked = env.clock_index
    await env.write(im.REG_EVENT_MASK, 1)
    await env.write(im.REG_MASK, 0)
    await env.write(im.REG_PENDING, env.all_channels)
    unmasked = env.clock_index
    await env.write(im.REG_EVENT_MASK, 0)
    await env.write(im.REG_EVENT_MASK, 1)
    await env.check_irq()
    assert [env.irq_at(masked + offset, event=True) for offset in range(4)] == [0, 1, 1, 1]
    assert [env.irq_at(unmasked + offset, event=True) for offset in range(3)] == [1, 0, 1]
    assert env.irq_at(unmasked + 2) == 0, "irq with MASK 0"
    # The routine: read until VALID = 0, an event in the clock of the empty read.
    entries = []
    while model.count > 1:
        entries.append(await read_entry(env))
    last_pop = env.clock_index
    await env.read(im.REG_EVENT_0)
    env.set_pin(0, bit(env.pins, 0) ^ 1)
    await env.idle(im.SYNC_STAGES)
    await env.idle(5)
    await env.check_irq()
    # Pin changed in clock last_pop + 1; its event clock is last_pop + 3.
    assert [env.irq_at(last_pop + offset, event=True) for offset in range(6)] == [
        1, 0, 0, 0, 1, 1]
    empty_read = env.clock_index
    await read_entry(env)
    env.set_pin(0, bit(env.pins, 0) ^ 1)
    await env.idle(im.SYNC_STAGES)
    assert await env.read(im.REG_EVENT_0) == 0
    await env.idle(3)
    await env.check_irq()
    # Pop in clock e .. e + 4 (read_entry), the empty read in the event clock e + 7.
    assert [env.irq_at(empty_read + offset, event=True) for offset in (0, 1, 7, 8)] == [
        1, 0, 0, 1]
    # FIFO_CLEAR without an event (event_irq falls), then, with one entry held, with an
    # event in its clock (event_irq stays 1).
    cleared = env.clock_index
    await env.write(im.REG_COMMAND, im.COMMAND_FIFO_CLEAR)
    await env.idle(2)
    env.set_pin(0, bit(env.pins, 0) ^ 1)
    await env.idle(im.SYNC_STAGES + 2)
    env.set_pin(0, bit(env.pins, 0) ^ 1)
    await env.idle(im.SYNC_STAGES)
    cleared_with_event = env.clock_index
    await env.write(im.REG_COMMAND, im.COMMAND_FIFO_CLEAR)
    await env.idle(2)
    await env.check_irq()
    assert [env.irq_at(cleared + offset, event=True) for offset in range(7)] == [
        1, 0, 0, 0, 0, 0, 1]
    assert all(env.irq_at(cleared_with_event + offset, event=True) for offset in range(3))
    assert model.count == 1
    # EVENT_MASK does not touch irq: irq[0] high from a new capture, then EVENT_MASK 0.
    await env.write(im.REG_MASK, env.all_channels)
    await env.read(im.cap_lo_addr(0))
    env.set_pin(0, bit(env.pins, 0) ^ 1)
    await env.idle(im.SYNC_STAGES + 2)
    irq_before = env.irq_at(env.clock_index - 1)
    masked = env.clock_index
    await env.write(im.REG_EVENT_MASK, 0)
    await env.idle(2)
    await env.check_irq()
    assert irq_before & 1 and env.irq_at(env.clock_index - 1) == irq_before
    assert [env.irq_at(masked + offset, event=True) for offset in range(2)] == [1, 0]
    await finish(env)


async def check_all_reset_values(env):
    for addr in ADDRESSES:
        value = await env.read(addr)
        expected = {im.REG_ID: im.ICAP_ID, im.REG_CHANNELS: env.channels,
                    im.REG_LEVEL: env.pins, im.REG_EVENT_DEPTH: env.event_depth}.get(addr, 0)
        assert addr == im.REG_TIME_LO or value == expected, f"reset value of {addr:#04x}"


@cocotb.test()
async def reset_with_fifo(dut):
    """rst_n pulses with the FIFO full, EVENT_LOST counting, an entry latched, EVENT_MASK
    and TIME_SET set and TIME loaded high, one of them in the middle of the read sequence:
    event_irq falls at the 2nd edge after rst_n falls (the block runs on through the 1st),
    every register reads its reset value (EVENT_0 0x00 whatever the storage holds, TIME
    counting from 0), and the FIFO works again."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 27)
    model = env.model
    for pulse_clocks in (1, 3):
        await configure_all(env, im.EDGE_BOTH, 0)
        await env.write(im.REG_EVENT_MASK, 1)
        await load_time(env, 0xABCD_EF00 + pulse_clocks)
        await fill(env, env.event_depth + 5)
        assert await env.read(im.REG_EVENT_0) & im.EVENT_VALID
        await env.read(im.REG_EVENT_2)
        env.set_pins(env.pins ^ env.all_channels)
        await env.idle(1)
        reset_clock = env.clock_index
        await env.reset_pulse(pulse_clocks)
        await env.check_irq()
        # rst_n falls in clock reset_clock; the edges that end it and the next clock are
        # the 1st and 2nd after the fall.
        assert env.irq_at(reset_clock, event=True) == 1 and env.irq_at(
            reset_clock + 1, event=True) == 1 and all(
            env.irq_at(clock, event=True) == 0
            for clock in range(reset_clock + 2, env.clock_index))
        assert model.time < 10
        assert await read_time(env) < 16
        await check_all_reset_values(env)
        await configure_all(env, im.EDGE_BOTH, 0)
        count = min(3, env.event_depth)
        await fill(env, count)
        entries = await drain(env)
        assert as_read(model.pushes[-count:]) == entries and len(entries) == count
    await finish(env)


async def rate_run(env, period, events, five_reads=True):
    """Events every `period` clocks, channel by channel in turn (D = 0, EDGE BOTH), against
    the five-read loop (or EVENT_0 alone in every clock); returns (entries read, EVENT_LOST)
    as the design gives them, the reader running until it finds the FIFO empty after the
    last event's push."""
    read = []
    produced = 0
    clock = 0
    step = 0  # 0: EVENT_0 next, 1..4: EVENT_1..EVENT_4 next
    current = None
    last_push = (events - 1) * period + im.SYNC_STAGES + 1
    while True:
        if produced < events and clock % period == 0:
            channel = produced % env.channels
            env.set_pin(channel, bit(env.pins, channel) ^ 1)
            produced += 1
        clock += 1
        if step == 0:
            value = await env.read(im.REG_EVENT_0)
            if value & im.EVENT_VALID:
                current = [value & 0x07, value >> im.EVENT_LEVEL_SHIFT & 1, 0]
                if five_reads:
                    step = 1
                else:
                    read.append(tuple(current[:2]))
            elif clock > last_push:
                break
        else:
            current[2] |= await env.read(TIMESTAMP_BYTES[step - 1]) << (8 * (step - 1))
            step = (step + 1) % 5
            if step == 0:
                read.append(tuple(current))
    lost = await env.read(im.REG_EVENT_LOST)
    return read, lost


async def fixed_cycle_run(env, phase, events):
    """Events every 5 clocks from clock 0, against a reader that starts in clock `phase`
    and repeats EVENT_0, EVENT_1..EVENT_4 whether the FIFO is empty or not; returns the
    valid entries read, the reader running until it finds the FIFO empty after the last
    event's push."""
    period = im.SUSTAINED_CLOCKS_PER_EVENT
    last_push = (events - 1) * period + im.SYNC_STAGES + 1
    read = []
    clock = 0
    while True:
        if clock < events * period and clock % period == 0:
            channel = clock // period % env.channels
            env.set_pin(channel, bit(env.pins, channel) ^ 1)
        if clock < phase:
            await env.idle(1)
            clock += 1
            continue
        first = await env.read(im.REG_EVENT_0)
        clock += 1
        timestamp = 0
        for index, addr in enumerate(TIMESTAMP_BYTES):
            if clock < events * period and clock % period == 0:
                channel = clock // period % env.channels
                env.set_pin(channel, bit(env.pins, channel) ^ 1)
            timestamp |= await env.read(addr) << (8 * index)
            clock += 1
        if first & im.EVENT_VALID:
            read.append((first & 0x07, first >> im.EVENT_LEVEL_SHIFT & 1, timestamp))
        elif clock > last_push + 5:
            return read


@cocotb.test()
async def sustained_rate(dut):
    """The highest event rate that the FIFO stores without loss under the five-read loop,
    measured on the design over periods of 8 down to 1 clock, each long enough to overfill
    the FIFO at one event per 4 clocks; against the chapter's 1 event per 5 clocks
    (7.3728 M events/s), EVENT_COUNT at most 1 at that rate at every phase of the reader.
    And EVENT_0 read in every clock against 1 event per clock."""
    env = await fresh(dut, cocotb.RANDOM_SEED + 28)
    model = env.model
    await configure_all(env, im.EDGE_BOTH, 0)
    await env.idle(4)
    events = 5 * (env.event_depth + 8)
    lossless = []
    for period in range(8, 0, -1):
        await empty_fifo(env)
        pushes = len(model.pushes)
        model.max_count = 0
        read, lost = await rate_run(env, period, events)
        stored = as_read(model.pushes[pushes:])
        assert read == stored, f"period {period}: entries read differ from those pushed"
        assert lost == events - len(stored)
        if lost == 0:
            assert len(read) == events
            lossless.append(period)
            if period == im.SUSTAINED_CLOCKS_PER_EVENT:
                assert model.max_count <= 1, f"EVENT_COUNT reached {model.max_count}"
    best = min(lossless)
    rate = im.CLOCK_HZ / best / 1e6
    target = im.SUSTAINED_CLOCKS_PER_EVENT
    dut._log.info(
        f"FIGURE icap event FIFO sustained rate without loss, five-read loop, EVENT_DEPTH "
        f"{env.event_depth}, CHANNELS {env.channels}: 1 event per {best} clocks "
        f"({rate:.4f} M events/s at 36.864 MHz; specification: 1 per {target} clocks, "
        f"{im.CLOCK_HZ / target / 1e6:.4f} M events/s)")
    assert lossless == list(range(8, best - 1, -1)), f"lossless periods {lossless}"
    assert best == target, f"sustained 1 event per {best} clocks, chapter {target}"
    # One event every 5 clocks at each phase of a reader that never waits: all stored,
    # EVENT_COUNT at most 1.
    for phase in range(target):
        await empty_fifo(env)
        pushes = len(model.pushes)
        model.max_count = 0
        read = await fixed_cycle_run(env, phase, 2 * env.event_depth + 8)
        assert read == as_read(model.pushes[pushes:]), f"phase {phase}"
        assert len(read) == 2 * env.event_depth + 8 and not model.lost, f"phase {phase}"
        assert await env.read(im.REG_EVENT_LOST) == 0
        assert model.max_count <= 1, f"phase {phase}: EVENT_COUNT reached {model.max_count}"
    # EVENT_0 in every clock, an event in every clock.
    await empty_fifo(env)
    pushes = len(model.pushes)
    read, lost = await rate_run(env, 1, 4 * env.event_depth, five_reads=False)
    assert lost == 0 and len(read) == 4 * env.event_depth
    assert read == [entry[:2] for entry in as_read(model.pushes[pushes:])]
    dut._log.info(
        f"FIGURE icap event FIFO sustained rate without loss, EVENT_0 read in every clock, "
        f"EVENT_DEPTH {env.event_depth}: 1 event per 1 clock, {len(read)} events, "
        f"0 lost (specification: 1 event per clock)")
    await finish(env)
