"""overseer_rom_scrub directed tests against the model of tests/model/rom_scrub_model.py,
with the memory type of the bench (MEM_SYNC): every clock's memory pins, rom_data,
crc_error, pass_done and read data are compared with the model and checked against the
pass-through rules (scrub_env). Each test also asserts the chapter's rule it is about, and
every pass result is compared with binascii.crc32 of the memory image."""

import cocotb
from cocotb.triggers import ReadOnly, Timer

from model import rom_scrub_model as rm
from scrub_env import CLK_PERIOD, HALF_PERIOD, PinTimes, ScrubEnv, now_ps, random_image

# The chapter's check values: (words in address order, CRC-32 of the image).
CHECK_WORDS = [0x0000, 0x3FFF, 0x1234, 0x2A5C]
CHECK_CRC = 0x0FC99894
CHECK_CRC_SELFTEST = 0xC363980A
SINGLE_WORD_CHECKS = ((0x0000, 0x41D912FF), (0x0001, 0x58C223BE), (0x3FFF, 0x649BC2B0))
FULL_NOPS_CRC = 0xC71C0011
FULL_COUNTING_CRC = 0xD38CC80A
FULL_PASS_TARGET = 8192  # clocks, the specification's figure for 2,048 words at gap 0
UNLISTED = tuple(addr for addr in range(1 << rm.ADDR_WIDTH) if addr not in rm.LISTED)


async def fresh(dut, offset, image=None):
    env = ScrubEnv(dut, cocotb.RANDOM_SEED + offset)
    await env.start(image)
    return env


def finish(env):
    env.stop()
    assert env.fetch_checks > 0 or env.bus.slots == 0, "no fetch was checked"


def image_with(env, base, words):
    image = random_image(env.rng)
    image[base:base + len(words)] = words
    return image


def check_reads(env, first_clock, start, end):
    """The stolen reads from first_clock on: the clean ones read START..END once each, in
    order, and every cut read is followed by a clean read of the same address. Returns the
    number of cut reads."""
    reads = [read for read in env.model.events.reads if read.clock >= first_clock]
    clean = [read.addr for read in reads if read.clean]
    expected = rm.range_addresses(start, end)
    assert clean[:len(expected)] == expected, (
        f"clean reads {[hex(a) for a in clean[:40]]}, expected {start:#x}..{end:#x}")
    cuts = 0
    for index, read in enumerate(reads):
        if not read.clean:
            cuts += 1
            later = reads[index + 1:index + 2]
            assert not later or later[0].addr == read.addr, (
                f"cut read of {read.addr:#x} in clock {read.clock} not read again next")
    return cuts


async def single_pass(env, start, end, limit=20000):
    """Range, SINGLE; waits for the result; checks it against binascii and returns it."""
    await env.set_range(start, end)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    first_clock = env.clocks
    result, = await env.wait_results(1, limit)
    expected = env.expected_crc(start, end)
    assert result.value == expected, (
        f"pass {start:#x}..{end:#x}: model {result.value:#010x}, binascii {expected:#010x}")
    value = await env.read_result()
    assert value == expected, f"RESULT {value:#010x}, binascii {expected:#010x}"
    check_reads(env, first_clock, start, end)
    return value


async def to_phase(env, phase, limit=64):
    """Steps until the last clock stepped was phase `phase` of a running slot."""
    await env.run_until(lambda: env.bus.running and env.bus.phase == phase, limit,
                        f"phase Q{phase}")


@cocotb.test()
async def package_constants(dut):
    """The package carries the chapter's register-port width and identity."""
    assert not rm.package_mismatches(), rm.package_mismatches()


@cocotb.test()
async def register_port(dut):
    """Reset values of every address, write and read back in the next clock, masked high
    bytes, read-only and unlisted addresses (0, writes ignored), CTRL bits, back-to-back
    strobes of every kind while the core runs; rdata 0 outside reads in every clock."""
    env = await fresh(dut, 1)
    rng = env.rng
    resets = {rm.REG_ID: rm.SCRUB_ID, rm.REG_VERSION: rm.VERSION, rm.REG_END_LO: 0xFF,
              rm.REG_END_HI: 0x07}
    for addr in range(1 << rm.ADDR_WIDTH):
        value = await env.read(addr)
        assert value == resets.get(addr, 0), f"reset value of {addr:#04x}: {value:#04x}"
    plain = (rm.REG_GAP_LO, rm.REG_GAP_HI, rm.REG_START_LO, rm.REG_START_HI, rm.REG_END_LO,
             rm.REG_END_HI, *rm.REG_REF)
    for _round in range(3):
        for addr in plain:
            data = rng.randrange(256)
            await env.write(addr, data)
            mask = 0x07 if addr in (rm.REG_START_HI, rm.REG_END_HI) else 0xFF
            assert await env.read(addr) == data & mask, f"read back of {addr:#04x}"
    for addr in (rm.REG_ID, rm.REG_VERSION, *rm.REG_RESULT, rm.REG_COUNT_LO, rm.REG_COUNT_HI,
                 *UNLISTED):
        before = await env.read(addr)
        await env.write(addr, rng.randrange(256))
        assert await env.read(addr) == before, f"write to read-only {addr:#04x} took"
        assert addr not in UNLISTED or before == 0
    # CTRL: CONT reads back, unlisted bits read 0, SINGLE reads 0.
    await env.set_range(0x10, 0x08)  # RANGE_ERR, so that no pass starts
    for data, expected in ((0x01, 0x01), (0x00, 0x00), (0x70, 0x00), (0x73, 0x01),
                           (0x02, 0x00)):
        await env.write(rm.REG_CTRL, data)
        assert await env.read(rm.REG_CTRL) == expected, f"CTRL after {data:#04x}"
    assert await env.read(rm.REG_STATUS) == rm.STATUS_RANGE_ERR
    await env.set_range(0, 0x7FF)
    # Strobes in every clock with the core running and passes going on; no LOCK.
    await env.run_core()
    await env.set_range(0x20, 0x3F)
    for _ in range(600):
        addr = rng.randrange(1 << rm.ADDR_WIDTH)
        if rng.random() < 0.35:
            data = rng.randrange(256)
            if addr == rm.REG_CTRL:
                data &= 0x0F
            if addr in (rm.REG_START_HI, rm.REG_END_HI):
                data &= 0x00
            await env.write(addr, data)
        else:
            await env.read(addr)
        if rng.random() < 0.1:
            await env.idle(rng.randrange(1, 4))
    assert len(env.reads) > 300
    finish(env)


@cocotb.test()
async def check_values_and_slot_timing(dut):
    """The chapter's check values through the block, and the slot timing tables: in the
    slots of a pass Q1 and Q2 carry the fetch (mem_addr = PC, mem_re in Q1), Q3 and Q4 the
    stolen read (mem_addr = A, mem_re in Q3); the word register takes w(A) at the end of Q4
    for both memory types."""
    base = 0x2C4
    env = ScrubEnv(dut, cocotb.RANDOM_SEED + 2)
    image = image_with(env, base, CHECK_WORDS)
    await env.start(image)
    env.bus.jump_rate = 0.0
    await env.run_core()
    env.trace = []
    value = await single_pass(env, base, base + 3)
    assert value == CHECK_CRC, f"RESULT {value:#010x}, chapter's check value {CHECK_CRC:#010x}"
    # The four slots of the pass, from the trace: Q1..Q4 of each slot with a clean read.
    reads = [read for read in env.model.events.reads if read.clean]
    assert [read.addr for read in reads] == list(range(base, base + 4))
    by_clock = {entry[0]: entry for entry in env.trace}
    for read in reads:
        q1 = read.clock - 2
        rows = [by_clock[q1 + offset] for offset in range(4)]
        phases = [row[3] for row in rows]
        assert phases == [1, 2, 3, 4], f"read at clock {read.clock} in phases {phases}"
        pc = rows[0][1].rom_addr
        assert [row[2]["mem_addr"] for row in rows] == [pc, pc, read.addr, read.addr]
        assert [row[2]["mem_re"] for row in rows] == [1, 0, 1, 0]
        word = image[read.addr]
        if env.sync_memory:
            assert rows[1][2]["mem_data"] == image[pc] and rows[2][2]["mem_data"] == image[pc]
            assert rows[3][2]["mem_data"] == word
        else:
            assert [row[2]["mem_data"] for row in rows] == [image[pc], image[pc], word, word]
    env.trace = None
    # Single words (START = END) with the chapter's values, at both ends of the memory.
    for addr in (0x000, 0x7FF):
        for word, crc in SINGLE_WORD_CHECKS:
            env.deposit(addr, word)
            assert await single_pass(env, addr, addr) == crc
    finish(env)


@cocotb.test()
async def crc_ranges(dut):
    """Single passes over ranges of 1, 2, 3, 17, 64 and 200 words at random places and at
    both ends of the memory, the core jumping around: RESULT is binascii.crc32 of the
    image; BUSY falls when the result lands, as a program polls it."""
    env = await fresh(dut, 3)
    rng = env.rng
    await env.run_core()
    ranges = [(0, 0), (0x7FF, 0x7FF), (0x7FE, 0x7FF), (0, 2), (0x7C0, 0x7FF)]
    for length in (1, 2, 17, 64, 200):
        start = rng.randrange(rm.WORDS - length + 1)
        ranges.append((start, start + length - 1))
    for start, end in ranges:
        await env.set_range(start, end)
        await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
        for _ in range(4 * (end - start + 1) * 2 + 40):
            if not await env.read(rm.REG_STATUS) & rm.STATUS_BUSY:
                break
        else:
            raise AssertionError(f"BUSY still 1 after the pass {start:#x}..{end:#x}")
        value = await env.read_result()
        assert value == env.expected_crc(start, end), f"pass {start:#x}..{end:#x}"
    assert await env.read_count() == len(ranges)
    finish(env)


@cocotb.test()
async def full_memory_and_throughput(dut):
    """Continuous passes at gap 0 over 2,048 words (random image), and over 1, 16 and 256
    words, the core running without a halt: pass_done comes every 4 x N clocks, measured
    on the pin against the chapter's figure (8,192 clocks for the full memory); the full
    pass's RESULT is binascii.crc32 of the image, and the chapter's full-memory check
    values (all NOPs, word a = a) come out of single passes."""
    env = await fresh(dut, 4)
    await env.run_core()
    for words in (2048, 1, 16, 256):
        start = 0 if words == 2048 else env.rng.randrange(rm.WORDS - words + 1)
        end = start + words - 1
        await env.set_range(start, end)
        await env.write(rm.REG_CTRL, rm.CTRL_CONT)
        results = await env.wait_results(3 if words < 2048 else 2, 3 * 4 * words + 200)
        pulses = env.pass_done_clocks[-2:]
        measured = pulses[1] - pulses[0]
        target = 4 * words
        label = "the specification's target" if words == 2048 else "specification: 4 x N ="
        dut._log.info(f"FIGURE rom_scrub pass time, {words} word{'s' * (words > 1)}, gap 0, "
                      f"{'synchronous' if env.sync_memory else 'asynchronous'} memory: "
                      f"{measured} clocks ({label} {target} clocks)")
        assert measured == target, f"{words} words: {measured} clocks"
        if words == 2048:
            assert target == FULL_PASS_TARGET
        expected = env.expected_crc(start, end)
        assert all(result.value == expected for result in results)
        assert await env.read_result() == expected
        await env.write(rm.REG_CTRL, 0)
        await env.run_until(lambda: env.model.state == rm.IDLE and not env.model.end_stage,
                            4 * words + 20, "the last pass")
    # The chapter's full-memory check values, one of them through a synchronous read too.
    for image, crc in (([0] * rm.WORDS, FULL_NOPS_CRC),
                       (list(range(rm.WORDS)), FULL_COUNTING_CRC)):
        env.load_image(image)
        value = await single_pass(env, 0, 0x7FF)
        assert value == crc, f"RESULT {value:#010x}, chapter's check value {crc:#010x}"
    finish(env)


async def pass_with_event(env, start, end, event, phase):
    """A single pass over start..end with one sequencer event in Q`phase` of the slot that
    reads the fifth word; the core resumed with RUN at once or a few clocks after it
    stopped. Returns the number of cut reads of the pass."""
    await env.set_range(start, end)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    first_clock = env.clocks
    model = env.model
    # Q4 of the slot that reads the fourth word; the next slot reads the fifth.
    await env.run_until(lambda: model.state == rm.RUN and model.addr == start + 3
                        and env.bus.running and env.bus.phase == 4, 64, "fourth word")
    reads_before = len(model.events.reads)
    await env.step()
    await to_phase(env, phase)
    if event == "reset":
        env.bus.reset_core()
    else:
        env.bus.halt()  # HALT, or a fault: the same pins, the core stops at the boundary
    await env.run_until(lambda: not env.bus.running, 8, "the core stopping")
    if event == "reset" and phase == 3:
        # The cut clock: Q4 with core_running = 0 has the sequencer's address.
        assert env.last_outputs["mem_addr"] == env.last_pins.rom_addr
        assert env.last_outputs["mem_re"] == env.last_pins.rom_re
    new_reads = [(read.addr, read.clean) for read in model.events.reads[reads_before:]]
    if event == "reset" and phase in (1, 2):
        assert new_reads == [], f"reset in Q{phase}: a read started {new_reads}"
    elif event == "reset" and phase == 3:
        assert new_reads == [(start + 4, False)], f"reset in Q3: {new_reads}"
    else:
        assert new_reads == [(start + 4, True)], f"{event} in Q{phase}: {new_reads}"
    assert model.state == rm.RUN
    assert await env.read(rm.REG_STATUS) & rm.STATUS_PAUSED
    await env.idle(env.rng.randrange(0, 3))
    await env.run_core()
    result, = await env.wait_results(1, 4 * (end - start) + 200)
    assert result.value == env.expected_crc(start, end)
    assert await env.read_result() == env.expected_crc(start, end)
    return check_reads(env, first_clock, start, end)


@cocotb.test()
async def cut_words(dut):
    """RESET_CORE requested in each phase, HALT in each phase, a fault (a stop at the
    boundary of the slot in which it comes, Q4 on the pins), each with RUN in the clock
    after or soon after the halt: a word with one clock to go is cut (RESET_CORE in Q3)
    and read again in the first slot after RUN; every other case keeps or does not start
    the read; every pass result is binascii's."""
    env = await fresh(dut, 5)
    await env.run_core()
    cases = [("reset", phase) for phase in (1, 2, 3, 4)] + [
        ("halt", phase) for phase in (1, 2, 3, 4)] + [("fault", 4)]
    for event, phase in cases:
        start = env.rng.randrange(rm.WORDS - 10)
        cuts = await pass_with_event(env, start, start + 7, event, phase)
        assert cuts == int(event == "reset" and phase == 3), f"{event} in Q{phase}: {cuts} cuts"
    finish(env)


@cocotb.test()
async def step_and_run_after_halt(dut):
    """STEP, one slot at a time: each step reads exactly one word (clean), so a pass of N
    words takes N steps; a HALT then a RUN in the next clock: the first slot after RUN
    reads in its Q3 and Q4; RUN-HALT-RUN with one-slot runs."""
    env = await fresh(dut, 6)
    model = env.model
    start = 0x155
    await env.set_range(start, start + 5)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    first_clock = env.clocks
    for index in range(6):
        reads = len(model.events.reads)
        env.bus.step()
        await env.idle(1)
        await env.run_until(lambda: not env.bus.running, 8, "step end")
        new = model.events.reads[reads:]
        assert [(read.addr, read.clean) for read in new] == [(start + index, True)], (
            f"step {index}: {new}")
        await env.idle(env.rng.randrange(1, 6))
    results = model.events.results
    assert results and results[-1].value == env.expected_crc(start, start + 5)
    assert await env.read_result() == env.expected_crc(start, start + 5)
    assert check_reads(env, first_clock, start, start + 5) == 0
    # HALT, RUN in the next clock, one slot, HALT ... over a 10-word pass.
    await env.set_range(start, start + 9)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    first_clock = env.clocks
    results = len(model.events.results)
    await env.run_core()
    await env.idle(3)
    for index in range(1, 10):
        await env.halt_core()
        env.bus.run()
        reads = len(model.events.reads)
        await env.idle(4)
        assert [(read.addr, read.clean) for read in model.events.reads[reads:]] == [
            (start + index, True)], f"slot {index} after RUN"
    await env.halt_core()
    await env.idle(2)
    assert len(model.events.results) == results + 1
    assert await env.read_result() == env.expected_crc(start, start + 9)
    assert check_reads(env, first_clock, start, start + 9) == 0
    finish(env)


@cocotb.test()
async def pause_while_halted(dut):
    """A pass paused by a halt of 60 clocks with host reads (PROG_READ) of random words in
    it: no stolen read while halted, STATUS shows BUSY and PAUSED, every host read samples
    its own word; the pass resumes at the next word after RUN."""
    env = await fresh(dut, 7)
    model = env.model
    await env.run_core()
    start = 0x40
    await env.set_range(start, start + 19)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    first_clock = env.clocks
    await env.run_until(lambda: model.addr == start + 9, 200, "mid pass")
    await env.halt_core()
    halted_from = env.clocks - 1
    reads = len(model.events.reads)
    checks = env.fetch_checks
    for _ in range(6):
        env.bus.prog_read(env.rng.randrange(rm.WORDS), env.rng.randrange(1, 4))
        status = await env.read(rm.REG_STATUS)
        assert status & (rm.STATUS_BUSY | rm.STATUS_PAUSED) == (
            rm.STATUS_BUSY | rm.STATUS_PAUSED), f"STATUS {status:#04x} while halted"
        await env.run_until(lambda: not env.bus.host_busy(), 20, "host reads")
    await env.idle(60 - (env.clocks - halted_from))
    assert len(model.events.reads) == reads, "a stolen read while halted"
    assert env.fetch_checks > checks, "no host read checked"
    assert model.state == rm.RUN
    await env.run_core()
    assert not await env.read(rm.REG_STATUS) & rm.STATUS_PAUSED
    await env.wait_results(1, 200)
    assert await env.read_result() == env.expected_crc(start, start + 19)
    assert check_reads(env, first_clock, start, start + 19) == 0
    finish(env)


@cocotb.test()
async def range_error(dut):
    """START > END: RANGE_ERR set, SINGLE ignored and CONT starts nothing while the core
    runs; START = END is a one-word pass and CONT then starts passes; a range made bad
    during a pass leaves the pass its range, and no pass follows."""
    env = await fresh(dut, 8)
    model = env.model
    await env.run_core()
    await env.set_range(0x301, 0x300)
    assert await env.read(rm.REG_STATUS) == rm.STATUS_RANGE_ERR
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    await env.idle(100)
    assert await env.read(rm.REG_STATUS) == rm.STATUS_RANGE_ERR
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.idle(100)
    status = await env.read(rm.REG_STATUS)
    assert status == rm.STATUS_RANGE_ERR and not model.events.results and (
        not env.pass_done_clocks), f"STATUS {status:#04x}: a pass ran with START > END"
    assert await env.read(rm.REG_COUNT_LO) == 0
    # START = END: valid, one word per pass.
    await env.write16(rm.REG_START_LO, 0x300)
    assert not await env.read(rm.REG_STATUS) & rm.STATUS_RANGE_ERR
    await env.wait_results(2, 100)
    assert await env.read_result() == env.expected_crc(0x300, 0x300)
    # A longer pass, then START moved above END while it runs.
    await env.write(rm.REG_CTRL, 0)
    await env.run_until(lambda: model.state == rm.IDLE and not model.end_stage, 40, "idle")
    await env.set_range(0x280, 0x29F)
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.run_until(lambda: model.addr == 0x288, 100, "mid pass")
    await env.write16(rm.REG_START_LO, 0x2A0)
    result, = await env.wait_results(1, 200)
    assert (result.start, result.last) == (0x280, 0x29F)
    assert result.value == env.expected_crc(0x280, 0x29F)
    await env.idle(60)
    assert model.state == rm.IDLE
    assert await env.read(rm.REG_STATUS) & (rm.STATUS_RANGE_ERR | rm.STATUS_BUSY) == (
        rm.STATUS_RANGE_ERR)
    finish(env)


@cocotb.test()
async def continuous_gaps(dut):
    """CONT with gaps 0, 1, 2, 5 and 300 slots: pass_done every 4 (N + G) clocks; slots in
    which the core is halted are not counted (a halt in the gap lengthens it by exactly the
    halted clocks); clearing CONT in a gap ends it at once, during a pass lets the pass
    complete; SINGLE in a gap is ignored; GAP in STATUS during the gap."""
    env = await fresh(dut, 9)
    model = env.model
    await env.run_core()
    words = 6
    start = env.rng.randrange(rm.WORDS - words)
    await env.set_range(start, start + words - 1)
    for gap in (0, 1, 2, 5, 300):
        await env.set_gap(gap)
        await env.write(rm.REG_CTRL, rm.CTRL_CONT)
        results = await env.wait_results(3, 3 * 4 * (words + gap) + 100)
        pulses = env.pass_done_clocks[-3:]
        intervals = [later - earlier for earlier, later in zip(pulses, pulses[1:])]
        dut._log.info(f"FIGURE rom_scrub pass period, {words} words, gap {gap}: "
                      f"{intervals} clocks (specification: 4 x (N + G) = "
                      f"{4 * (words + gap)} clocks)")
        assert intervals == [4 * (words + gap)] * 2, f"gap {gap}: {intervals}"
        assert all(result.value == env.expected_crc(start, start + words - 1)
                   for result in results)
        if gap:
            await env.run_until(lambda: model.state == rm.GAP, 4 * words + 8, "gap")
            assert await env.read(rm.REG_STATUS) & rm.STATUS_GAP
        await env.write(rm.REG_CTRL, 0)
        await env.run_until(lambda: model.state == rm.IDLE and not model.end_stage,
                            4 * words + 20, "idle")
        await env.idle(4 * (words + gap) + 8)
        assert model.state == rm.IDLE and not await env.read(rm.REG_STATUS) & (
            rm.STATUS_GAP | rm.STATUS_BUSY)
    # In a long gap: SINGLE is ignored (not remembered); clearing CONT ends the gap at
    # once.
    await env.set_gap(300)
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.wait_results(1, 200)
    await env.idle(20)
    assert model.state == rm.GAP
    await env.write(rm.REG_CTRL, rm.CTRL_CONT | rm.CTRL_SINGLE)
    assert await env.read(rm.REG_STATUS) & (rm.STATUS_GAP | rm.STATUS_BUSY) == rm.STATUS_GAP
    await env.write(rm.REG_CTRL, 0)
    # Row 4 acts at the first edge with CONT = 0: the edge after the write.
    assert await env.read(rm.REG_STATUS) & rm.STATUS_GAP
    assert not await env.read(rm.REG_STATUS) & rm.STATUS_GAP, "gap not ended at once"
    await env.idle(100)
    assert model.state == rm.IDLE and not await env.read(rm.REG_STATUS) & rm.STATUS_BUSY
    # A halt in the gap: the halted clocks do not count as slots.
    gap = 10
    await env.set_gap(gap)
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.wait_results(1, 200)
    await env.run_until(lambda: model.state == rm.GAP and env.bus.phase == 2, 40, "in gap")
    await env.halt_core()
    halted_from = env.clocks - 1
    await env.idle(37)
    await env.run_core()
    halted = env.clocks - 1 - halted_from
    await env.wait_results(1, 200)
    measured = env.pass_done_clocks[-1] - env.pass_done_clocks[-2]
    assert measured == 4 * (words + gap) + halted, (
        f"gap with a halt of {halted} clocks: {measured} clocks")
    # CONT cleared during a pass: the pass completes, then IDLE.
    await env.run_until(lambda: model.state == rm.RUN and model.addr == start + 2, 200,
                        "in pass")
    results = len(model.events.results)
    await env.write(rm.REG_CTRL, 0)
    await env.wait_results(1, 100)
    assert len(model.events.results) == results + 1
    await env.idle(4 * (words + gap) + 40)
    assert len(model.events.results) == results + 1 and model.state == rm.IDLE
    finish(env)


@cocotb.test()
async def single_pass_and_done(dut):
    """SINGLE starts one pass, then IDLE; BUSY from the clock after the start to the
    result edge; SINGLE during the pass is ignored (no second pass); DONE is set at the
    result edge and cleared by writing 1, MODIFIED likewise; pass_done on the pin once; a
    W1C write at the edge of a set (DONE, MODIFIED, MISMATCH) leaves the bit set."""
    env = await fresh(dut, 10)
    model = env.model
    await env.run_core()
    await env.set_range(0x500, 0x50B)
    assert not await env.read(rm.REG_STATUS) & rm.STATUS_BUSY
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    assert await env.read(rm.REG_STATUS) & rm.STATUS_BUSY
    await env.idle(10)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)  # ignored: S = RUN
    pulses = len(env.pass_done_clocks)
    await env.run_until(lambda: model.end_stage, 100, "end stage")
    assert await env.read(rm.REG_STATUS) & rm.STATUS_BUSY  # the END_STAGE clock
    status = await env.read(rm.REG_STATUS)
    assert status & rm.STATUS_DONE and not status & rm.STATUS_BUSY, f"STATUS {status:#04x}"
    await env.idle(120)
    assert len(env.pass_done_clocks) == pulses + 1, "not exactly one pass_done"
    assert len(model.events.results) == 1 and model.state == rm.IDLE
    assert await env.read_result() == env.expected_crc(0x500, 0x50B)
    await env.write(rm.REG_STATUS, rm.STATUS_DONE)
    assert not await env.read(rm.REG_STATUS) & rm.STATUS_DONE
    # MODIFIED from a program load while idle: no pass starts, W1C clears it.
    await env.halt_core()
    env.bus.prog_write(0x123, [0x2AAA])
    await env.idle(2)
    assert await env.read(rm.REG_STATUS) & rm.STATUS_MODIFIED
    assert model.state == rm.IDLE and not model.events.aborts
    await env.write(rm.REG_STATUS, rm.STATUS_MODIFIED | rm.STATUS_BUSY)
    assert await env.read(rm.REG_STATUS) == 0
    # A W1C write in the clock of a set: the set wins (MODIFIED by a load, DONE and
    # ERROR.MISMATCH at a result edge; REF is 0, so every pass mismatches).
    env.bus.prog_write(0x124, [0x1AAA])
    await env.write(rm.REG_STATUS, rm.STATUS_MODIFIED)
    assert await env.read(rm.REG_STATUS) & rm.STATUS_MODIFIED, "MODIFIED lost to its clear"
    await env.run_core()
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    await env.run_until(lambda: model.end_stage, 100, "end stage")
    await env.write(rm.REG_STATUS, rm.STATUS_DONE)
    assert await env.read(rm.REG_STATUS) & rm.STATUS_DONE, "DONE lost to its clear"
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    await env.run_until(lambda: model.end_stage, 100, "end stage")
    assert model.error == rm.ERROR_MISMATCH
    await env.write(rm.REG_ERROR, rm.ERROR_MISMATCH)
    assert await env.read(rm.REG_ERROR) == rm.ERROR_MISMATCH, "MISMATCH lost to its clear"
    assert env.last_outputs["crc_error"] == 1
    finish(env)


@cocotb.test()
async def learn_match_mismatch(dut):
    """LEARN stores the next completed pass in REF (also a pass already under way); the
    next pass matches; a soft error in the range makes the following pass mismatch:
    ERROR.MISMATCH, crc_error, RESULT = the new image's CRC; ERROR cleared by writing 1
    (crc_error falls); a wrong REF mismatches; LEARN armed at the END_STAGE clock applies
    to the pass after; a REF byte write at a learning result edge is overridden."""
    env = await fresh(dut, 11)
    model = env.model
    await env.run_core()
    start, end = 0x0A0, 0x0AF
    await env.set_range(start, end)
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.run_until(lambda: model.addr == start + 5, 100, "pass under way")
    await env.write(rm.REG_CTRL, rm.CTRL_CONT | rm.CTRL_LEARN)
    assert await env.read(rm.REG_CTRL) == rm.CTRL_CONT | rm.CTRL_LEARN
    learned, = await env.wait_results(1)
    assert learned.learned
    assert await env.read_ref() == env.expected_crc(start, end)
    assert await env.read(rm.REG_CTRL) == rm.CTRL_CONT
    matched, = await env.wait_results(1)
    assert not matched.mismatch and await env.read(rm.REG_ERROR) == 0
    assert not env.last_outputs["crc_error"]
    # A soft error while in the pass's range.
    await env.run_until(lambda: model.end_stage, 100, "pass end")
    env.deposit(start + 7, env.image[start + 7] ^ 0x0400)
    await env.wait_results(1)
    bad, = await env.wait_results(1)
    assert bad.mismatch and bad.value == env.expected_crc(start, end)
    assert await env.read(rm.REG_ERROR) == rm.ERROR_MISMATCH
    assert env.last_outputs["crc_error"] == 1
    await env.write(rm.REG_CTRL, 0)
    await env.run_until(lambda: model.state == rm.IDLE and not model.end_stage, 100, "idle")
    await env.write(rm.REG_ERROR, rm.ERROR_MISMATCH)
    await env.idle(1)
    assert env.last_outputs["crc_error"] == 0 and await env.read(rm.REG_ERROR) == 0
    # A wrong REF.
    await env.set_ref(env.expected_crc(start, end) ^ 0x80000000)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    result, = await env.wait_results(1)
    assert result.mismatch and await env.read(rm.REG_ERROR) == rm.ERROR_MISMATCH
    await env.write(rm.REG_ERROR, 0xFF)
    # LEARN written in the END_STAGE clock: that pass compares, the next one learns.
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.run_until(lambda: model.end_stage, 200, "end stage")
    await env.write(rm.REG_CTRL, rm.CTRL_CONT | rm.CTRL_LEARN)
    compared = model.events.results[-1]
    assert not compared.learned and compared.mismatch
    nxt, = await env.wait_results(1)
    assert nxt.learned and await env.read_ref() == env.expected_crc(start, end)
    # A REF byte written in the clock of a learning result edge: all of REF takes F.
    await env.write(rm.REG_CTRL, rm.CTRL_CONT | rm.CTRL_LEARN)
    await env.run_until(lambda: model.end_stage, 200, "end stage")
    await env.write(rm.REG_REF[2], 0xA5)
    assert model.events.results[-1].learned
    assert await env.read_ref() == env.expected_crc(start, end)
    await env.write(rm.REG_CTRL, 0)
    finish(env)


@cocotb.test()
async def lock(dut):
    """LOCK: REF, START, END, GAP and CONT ignore writes; a LEARN write is ignored and a
    LEARN armed is dropped; ERROR cannot be cleared; SINGLE and SELFTEST still act; a
    program load while locked sets WRITE_LOCKED (and MODIFIED), crc_error stays until
    reset, and the reset clears LOCK."""
    env = await fresh(dut, 12)
    model = env.model
    await env.run_core()
    start, end = 0x610, 0x61B
    await env.set_range(start, end)
    await env.set_gap(2)
    await env.set_ref(env.expected_crc(start, end))
    await env.write(rm.REG_CTRL, rm.CTRL_LEARN)
    await env.write(rm.REG_CTRL, rm.CTRL_LOCK | rm.CTRL_CONT)
    assert await env.read(rm.REG_CTRL) == rm.CTRL_LOCK | rm.CTRL_CONT, "LEARN not dropped"
    frozen = {}
    for addr in (rm.REG_GAP_LO, rm.REG_GAP_HI, rm.REG_START_LO, rm.REG_START_HI,
                 rm.REG_END_LO, rm.REG_END_HI, *rm.REG_REF):
        frozen[addr] = await env.read(addr)
        await env.write(addr, frozen[addr] ^ 0x05)
        assert await env.read(addr) == frozen[addr], f"locked {addr:#04x} took a write"
    await env.write(rm.REG_CTRL, rm.CTRL_LEARN)  # CONT 0 and LEARN: both ignored
    assert await env.read(rm.REG_CTRL) == rm.CTRL_LOCK | rm.CTRL_CONT
    results = await env.wait_results(2)
    assert not any(result.mismatch or result.learned for result in results)
    # SELFTEST still acts: the next pass mismatches, and ERROR stays set.
    await env.write(rm.REG_CTRL, rm.CTRL_SELFTEST)
    assert await env.read(rm.REG_CTRL) & rm.CTRL_SELFTEST
    for _ in range(3):
        result, = await env.wait_results(1)
        if result.inverted:
            break
    assert result.inverted and result.mismatch
    assert await env.read(rm.REG_ERROR) == rm.ERROR_MISMATCH
    await env.write(rm.REG_ERROR, 0xFF)
    assert await env.read(rm.REG_ERROR) == rm.ERROR_MISMATCH, "ERROR cleared while locked"
    assert env.last_outputs["crc_error"] == 1
    # A program load while locked (the pass paused): WRITE_LOCKED, MODIFIED, abort.
    await env.run_until(lambda: model.state == rm.RUN and model.addr == start + 4, 200,
                        "in pass")
    await env.halt_core()
    env.bus.prog_write(start + 1, [0x1555])
    await env.idle(2)
    assert await env.read(rm.REG_ERROR) == rm.ERROR_MISMATCH | rm.ERROR_WRITE_LOCKED
    assert await env.read(rm.REG_STATUS) & rm.STATUS_MODIFIED
    assert model.events.aborts
    await env.run_core()
    await env.wait_results(1)
    # Reset clears LOCK and ERROR; SINGLE acts while locked.
    await env.reset_pulse()
    assert await env.read(rm.REG_CTRL) == 0 and await env.read(rm.REG_ERROR) == 0
    await env.set_range(start, end)
    await env.write(rm.REG_CTRL, rm.CTRL_LOCK)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    result, = await env.wait_results(1)
    assert result.value == env.expected_crc(start, end)
    # A load while locked and idle: WRITE_LOCKED too.
    await env.halt_core()
    env.bus.prog_write(0x7F0, [0x0001, 0x0002])
    await env.idle(3)
    assert await env.read(rm.REG_ERROR) & rm.ERROR_WRITE_LOCKED
    # LEARN and LOCK in one write: LEARN stays disarmed.
    await env.reset_pulse()
    await env.write(rm.REG_CTRL, rm.CTRL_LEARN | rm.CTRL_LOCK)
    assert await env.read(rm.REG_CTRL) == rm.CTRL_LOCK
    # LOCK written in the END_STAGE clock of a learning pass: that result edge learns.
    await env.reset_pulse()
    await env.run_core()
    await env.set_range(start, end)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE | rm.CTRL_LEARN)
    await env.run_until(lambda: model.end_stage, 200, "end stage")
    await env.write(rm.REG_CTRL, rm.CTRL_LOCK)
    assert model.events.results[-1].learned
    assert await env.read_ref() == env.expected_crc(start, end)
    assert await env.read(rm.REG_CTRL) == rm.CTRL_LOCK
    finish(env)


@cocotb.test()
async def program_load_abort(dut):
    """A PROG_WRITE during a pass (paused by the halt) aborts it: no result, no pass_done,
    MODIFIED; the next pass starts at START and its RESULT is the new image's CRC; a single
    pass restarts until one completes; a load in IDLE or in a gap sets only MODIFIED."""
    env = await fresh(dut, 13)
    model = env.model
    await env.run_core()
    start, end = 0x3E0, 0x3F3
    await env.set_range(start, end)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    await env.run_until(lambda: model.addr == start + 11, 200, "mid pass")
    await env.halt_core()
    pulses = len(env.pass_done_clocks)
    env.bus.prog_write(start + 3, [0x0ABC, 0x3FFF])
    await env.idle(3)
    # Each write clock with S = RUN aborts: the pass, then its restart.
    aborts = [addr for _, addr in model.events.aborts]
    assert len(aborts) == 2 and aborts[0] > start and aborts[1] == start, f"aborts at {aborts}"
    assert model.state == rm.RUN and model.addr == start, "abort did not restart at START"
    assert await env.read(rm.REG_STATUS) & rm.STATUS_MODIFIED
    first_clock = env.clocks
    await env.run_core()
    result, = await env.wait_results(1, 300)
    assert len(env.pass_done_clocks) == pulses + 1 and len(model.events.results) == 1
    assert result.value == env.expected_crc(start, end)
    assert check_reads(env, first_clock, start, end) == 0
    # CONT with a gap: a load in the gap sets only MODIFIED.
    await env.write(rm.REG_STATUS, rm.STATUS_MODIFIED)
    await env.set_gap(40)
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.wait_results(1, 300)
    await env.run_until(lambda: model.state == rm.GAP, 100, "gap")
    await env.halt_core()
    env.bus.prog_write(start, [0x0001])
    await env.idle(3)
    assert model.state == rm.GAP and len(model.events.aborts) == 2
    assert await env.read(rm.REG_STATUS) & rm.STATUS_MODIFIED
    await env.run_core()
    result, = await env.wait_results(1, 600)
    assert result.value == env.expected_crc(start, end)
    finish(env)


@cocotb.test()
async def selftest(dut):
    """SELFTEST armed while idle: the next pass has bit 0 of its first word inverted
    (the chapter's 0xC363980A for the check words), mismatches REF, sets ERROR and
    crc_error; SELFTEST reads 0 once used; the next pass is clean. Armed during a pass it
    inverts the next word that enters (checked by binascii with that word changed), and
    armed in the clock at whose edge a word enters, the word after it."""
    base = 0x0E0
    env = ScrubEnv(dut, cocotb.RANDOM_SEED + 14)
    image = image_with(env, base, CHECK_WORDS)
    await env.start(image)
    model = env.model
    await env.run_core()
    await env.set_range(base, base + 3)
    await env.set_ref(CHECK_CRC)
    await env.write(rm.REG_CTRL, rm.CTRL_SELFTEST)
    assert await env.read(rm.REG_CTRL) == rm.CTRL_SELFTEST
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    result, = await env.wait_results(1)
    assert result.inverted and result.mismatch
    value = await env.read_result()
    assert value == CHECK_CRC_SELFTEST, f"RESULT {value:#010x}"
    assert await env.read(rm.REG_ERROR) == rm.ERROR_MISMATCH and env.last_outputs["crc_error"]
    assert await env.read(rm.REG_CTRL) == 0
    await env.write(rm.REG_ERROR, rm.ERROR_MISMATCH)
    assert await single_pass(env, base, base + 3) == CHECK_CRC
    assert await env.read(rm.REG_ERROR) == 0
    # Armed in the middle of a longer pass.
    start, end = 0x700, 0x70F
    await env.set_range(start, end)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    await env.run_until(lambda: model.addr == start + 6, 100, "mid pass")
    await env.write(rm.REG_CTRL, rm.CTRL_SELFTEST)
    result, = await env.wait_results(1)
    inverted = [entry for entry in model.events.entered if entry[3]]
    assert len(inverted) == 2 and inverted[-1][1] in range(start + 6, start + 8)
    changed = list(env.image)
    changed[inverted[-1][1]] ^= 1
    assert result.value == rm.reference_crc(changed, start, end)
    assert await env.read_result() == rm.reference_crc(changed, start, end)
    # Written in the clock at whose edge a word enters: the next word is inverted.
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    await env.run_until(lambda: model.word_valid and model.addr == start + 3, 100, "WV")
    await env.write(rm.REG_CTRL, rm.CTRL_SELFTEST)
    result, = await env.wait_results(1)
    inverted = [entry for entry in model.events.entered if entry[3]]
    assert len(inverted) == 3 and inverted[-1][1] == start + 4, f"inverted {inverted[-1]}"
    changed = list(env.image)
    changed[start + 4] ^= 1
    assert await env.read_result() == rm.reference_crc(changed, start, end)
    finish(env)


@cocotb.test()
async def atomic_reads(dut):
    """RESULT_0 read in the END_STAGE clock returns the old pass's low byte and latches its
    other bytes, which RESULT_1..3 then return after the new result has landed; read in
    the clock after the result edge it gives the new pass. PASS_COUNT likewise across the
    carry from 0x0FF to 0x100 (one-word passes at gap 0); a latched byte read before any
    low-byte read is 0."""
    env = await fresh(dut, 15)
    model = env.model
    assert await env.read(rm.REG_RESULT[2]) == 0 and await env.read(rm.REG_COUNT_HI) == 0
    await env.run_core()
    start, end = 0x222, 0x229
    await env.set_range(start, end)
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.wait_results(1)
    for _round in range(4):
        # A soft error each pass, so that consecutive results differ.
        await env.run_until(lambda: model.state == rm.RUN and model.addr == start + 1,
                            200, "pass start")
        env.deposit(end, env.image[end] ^ 1 << env.rng.randrange(14))
        old = model.result
        await env.run_until(lambda: model.end_stage, 200, "end stage")
        low = await env.read(rm.REG_RESULT[0])
        new = model.result
        assert new != old, "test set-up: same CRC twice"
        value = low
        for index, addr in enumerate(rm.REG_RESULT[1:]):
            value |= await env.read(addr) << 8 * (index + 1)
        assert value == old, f"RESULT pair torn: {value:#010x}, old {old:#010x}"
        assert await env.read_result() == new == env.expected_crc(start, end)
    # PASS_COUNT across the carry.
    await env.write(rm.REG_CTRL, 0)
    await env.run_until(lambda: model.state == rm.IDLE and not model.end_stage, 100, "idle")
    await env.set_range(0x010, 0x010)
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.run_until(lambda: model.count == 0xFF and model.end_stage, 4 * 350, "0xFF")
    low = await env.read(rm.REG_COUNT_LO)
    assert model.count == 0x100
    high = await env.read(rm.REG_COUNT_HI)
    assert (high, low) == (0x00, 0xFF), f"PASS_COUNT pair {high:#04x} {low:#04x}"
    expected = model.count
    count = await env.read_count()
    assert count == expected and count >= 0x100, f"PASS_COUNT {count:#06x}"
    assert abs(len(env.pass_done_clocks) - count) <= 1, "pass_done pulses against PASS_COUNT"
    finish(env)


@cocotb.test()
async def reset_in_operation(dut):
    """rst_n falls in the first clock of a stolen read (pulses of 1 and 5 clocks), in its
    second (2 clocks) or in the Q2 before it (3 clocks): the block runs on up to the 2nd
    edge after the fall, at which every flop takes the reset, and the reset is no term of
    the select, so the memory pins follow the select rule in the clock of the fall and the
    next (the stolen read's clocks in them keep A, read enable in the first clock only);
    from that edge on they have the sequencer's address and read enable (the read of the
    Q2 case is cut in its second clock); crc_error and pass_done are 0 from that edge; the
    release is at the second edge after rst_n rises (a write in the clock before it is
    lost, one after it lands); every register reads its reset value; the sequencer keeps
    running through the reset; the first stolen read is in Q3 of the first slot after a
    start, and the pass after the reset matches binascii."""
    env = await fresh(dut, 16)
    model = env.model
    await env.run_core()
    for pulse, phase in ((1, 3), (2, 4), (5, 3), (3, 2)):
        await env.set_range(0x400, 0x40F)
        await env.set_ref(0x12345678)
        await env.write(rm.REG_CTRL, rm.CTRL_CONT)
        await env.wait_results(1)
        assert env.last_outputs["crc_error"] == 1
        if phase == 2:
            await env.run_until(lambda: model.tracker == rm.T_Q2 and model.state == rm.RUN
                                and env.bus.phase == 1, 100, "the Q2 before a stolen read")
        elif phase == 3:
            await env.run_until(lambda: model.tracker == rm.T_Q3 and model.state == rm.RUN
                                and env.bus.phase == 2, 100, "a stolen read next")
        else:
            await env.run_until(lambda: model.tracker == rm.T_Q4 and model.first_ok
                                and env.bus.phase == 3, 100, "a stolen read's second clock")
        read_addr = model.addr
        env.rst_n = 0
        env.trace = []
        await env.step()
        if pulse == 1:
            env.rst_n = 1
        await env.step()
        if pulse > 1:
            await env.idle(pulse - 2)
            env.rst_n = 1
            await env.idle(1)
        # rst_n has risen: a write in the second clock after it is still in reset, one in
        # the third lands.
        await env.write(rm.REG_GAP_HI, 0x33)
        await env.write(rm.REG_GAP_LO, 0x5A)
        assert env.last_outputs["crc_error"] == 0 and env.last_outputs["pass_done"] == 0
        assert await env.read(rm.REG_GAP_HI) == 0 and await env.read(rm.REG_GAP_LO) == 0x5A
        await env.write(rm.REG_GAP_LO, 0)
        for addr in range(1 << rm.ADDR_WIDTH):
            expected = {rm.REG_ID: rm.SCRUB_ID, rm.REG_VERSION: rm.VERSION,
                        rm.REG_END_LO: 0xFF, rm.REG_END_HI: 0x07}.get(addr, 0)
            assert await env.read(addr) == expected, f"{addr:#04x} after reset"
        # The clock of the fall and the next, in which the reset flop is 1: the block runs
        # on, and the memory pins are what the select rule gives (Q2: the sequencer's; Q3:
        # A with the read enable; Q4: A without it; Q1: the fetch). From the edge in reset
        # on, the sequencer's (for a fall in Q2 the first such clock is the stolen read's
        # second, which the reset cuts).
        stolen = {3: (read_addr, 1), 4: (read_addr, 0)}
        for index, (_, pins, seen, _) in enumerate(env.trace[:3]):
            clock_phase = (phase + index - 1) % 4 + 1
            given = (seen["mem_addr"], seen["mem_re"])
            wanted = stolen.get(clock_phase) if index < 2 else None
            wanted = wanted or (pins.rom_addr, pins.rom_re)
            assert given == wanted, (
                f"fall in Q{phase} ({pulse} clocks), clock {index} from the fall, "
                f"Q{clock_phase}: the memory has {given}, the select rule {wanted}")
        # crc_error held up to the edge in reset and fell there (checked in every clock).
        assert all(entry[2]["crc_error"] == 1 for entry in env.trace[:2])
        assert all(entry[2]["crc_error"] == 0 for entry in env.trace[2:])
        env.trace = None
        reads = len(model.events.reads)
        await env.set_range(0x400, 0x403)
        await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
        started = env.clocks
        result, = await env.wait_results(1, 100)
        first = model.events.reads[reads]
        assert first.addr == 0x400 and first.clock - started <= 3
        expected = env.expected_crc(0x400, 0x403)
        assert result.value == expected and await env.read_result() == expected, (
            f"pass after the reset: {result.value:#010x}, binascii {expected:#010x}")
    finish(env)


# Points of a clock at which rst_n falls, in ps after the clk rise that begins it: just
# after that edge, a quarter in, just before, at and just after the falling edge (where the
# bench drives its inputs), three quarters in, and just before the edge that ends it.
FALL_OFFSETS = (1, CLK_PERIOD // 4, HALF_PERIOD - 1, HALF_PERIOD, HALF_PERIOD + 1,
                3 * CLK_PERIOD // 4, CLK_PERIOD - 1)


async def fall_at(env, delay_ps, falls):
    """rst_n low `delay_ps` from now, at a time of the test's own."""
    await Timer(delay_ps, unit="ps")
    env.dut.rst_n.value = 0
    env.driven["rst_n"] = 0
    falls.append(now_ps())


def check_no_move_between_edges(times, where):
    moves = times.moves_between_edges()
    if moves:
        when, pin = moves[0]
        before = max((rise for rise in times.rises if rise < when), default=None)
        raise AssertionError(
            f"{where}: {pin} changed at {when} ps, between the clk rises at {before} ps and "
            f"{before + CLK_PERIOD if before is not None else None} ps, with rom_addr, rom_re, "
            f"rom_we and core_running held ({len(moves)} such changes: {moves[:4]})")


@cocotb.test()
async def reset_inside_stolen_read(dut):
    """rst_n falls at seven points inside the first clock (T = Q3) and inside the second
    clock (T = Q4) of a stolen read, the sequencer running on: from value-change times,
    mem_addr and mem_re do not change between two clk edges while rom_addr, rom_re, rom_we
    and core_running hold (the reset is no term of the select); the block runs on up to the
    2nd edge after the fall, at which every flop takes the reset, so the pins keep the
    stolen read to the end of the clock of the fall, follow the select rule in the next
    clock (a fall in Q3: the read's second clock, A without the read enable; a fall in Q4:
    the Q1 fetch) and have the sequencer's values from the edge in reset on; a synchronous
    memory takes the read of a first clock; the word that the read samples is lost with
    the pass: after the release the registers are at reset and the next pass over the
    range matches binascii."""
    env = await fresh(dut, 19)
    model = env.model
    start, end = 0x5A0, 0x5AF
    await env.run_core()
    scenarios = [(phase, offset) for phase in (3, 4) for offset in FALL_OFFSETS]
    for phase, offset in scenarios:
        await env.set_range(start, end)
        await env.write(rm.REG_CTRL, rm.CTRL_CONT)
        if phase == 3:
            # The next clock is Q2 of a slot in RUN, so the one after is a selected Q3.
            await env.run_until(lambda: env.bus.phase == 1 and model.tracker == rm.T_Q2
                                and model.state == rm.RUN, 200, "Q2 before a stolen read")
        else:
            await env.run_until(lambda: env.bus.phase == 2 and model.tracker == rm.T_Q3
                                and model.state == rm.RUN, 200, "a stolen read next")
        # The test is at a falling edge: the clk rise in half a period begins the clock of
        # the fall, the one after it ends that clock (the 1st edge after the fall, at which
        # the reset flop rises), and the next one is the edge in reset (the 2nd).
        begin = now_ps() + HALF_PERIOD
        finish_edge = begin + CLK_PERIOD
        reset_edge = finish_edge + CLK_PERIOD
        where = f"rst_n falling {offset} ps into Q{phase} of a stolen read"
        times = PinTimes(dut)
        times.start()
        falls = []
        env.reset_pin_by_test = True
        cocotb.start_soon(fall_at(env, HALF_PERIOD + offset, falls))
        await env.step()  # the clock before the clock of the fall, out of reset
        check_no_move_between_edges(times, where)
        addr = model.addr
        env.rst_n = 0  # for the model: rst_n is low from this clock on
        await env.step()  # the clock of the fall
        in_fall = env.last_outputs
        check_no_move_between_edges(times, where)
        await env.step()  # the reset flop is 1; the block runs on to the edge ending it
        second = env.last_outputs
        pins_second = env.last_pins
        await env.step()  # the first clock after the edge in reset
        after = env.last_outputs
        pins_after = env.last_pins
        await env.idle(1)
        times.stop()
        check_no_move_between_edges(times, where)
        assert falls == [begin + offset], f"{where}: rst_n fell at {falls}, not {begin + offset}"
        assert all(edge in times.rises for edge in (begin, finish_edge, reset_edge)), (
            f"{where}: clk rises {times.rises[:4]}, expected {begin}, {finish_edge} and "
            f"{reset_edge}")
        assert not times.sequencer_moves(begin, finish_edge), (
            f"{where}: the sequencer-side inputs moved in the clock of the fall")
        # Up to the edge that ends the clock of the fall: the stolen read, as the select
        # rule gives it.
        read_enable = int(phase == 3)
        for time in (begin, falls[0], finish_edge - 1):
            held = (times.value_at("mem_addr", time), times.value_at("mem_re", time))
            assert held == (addr, read_enable), (
                f"{where}: memory pins {held} at {time} ps, the stolen read is "
                f"({addr:#05x}, {read_enable})")
        assert (in_fall["mem_addr"], in_fall["mem_re"]) == (addr, read_enable)
        # The next clock, up to the edge in reset: the select rule still (Q3: the read's
        # second clock; Q4: the fetch of the next Q1).
        for time in (finish_edge, reset_edge - 1):
            given = (times.value_at("mem_addr", time), times.value_at("mem_re", time))
            wanted = (addr, 0) if phase == 3 else (times.value_at("scrub_rom_addr", time),
                                                   times.value_at("scrub_rom_re", time))
            assert given == wanted, (
                f"{where}: memory pins {given} at {time} ps, before the edge in reset, the "
                f"select rule gives {wanted}")
        wanted = (addr, 0) if phase == 3 else (pins_second.rom_addr, pins_second.rom_re)
        assert (second["mem_addr"], second["mem_re"]) == wanted
        # From the edge in reset on: the sequencer's values.
        sequencer = (times.value_at("scrub_rom_addr", reset_edge),
                     times.value_at("scrub_rom_re", reset_edge))
        given = (times.value_at("mem_addr", reset_edge), times.value_at("mem_re", reset_edge))
        assert given == sequencer, (
            f"{where}: memory pins {given} at the edge in reset, the sequencer's "
            f"{sequencer}")
        assert (after["mem_addr"], after["mem_re"]) == (pins_after.rom_addr,
                                                        pins_after.rom_re)
        if env.sync_memory and phase == 3:
            # The read enable of the clock of the fall took A at its ending edge.
            assert second["rom_data"] == env.image[addr], (
                f"{where}: the memory's output {second['rom_data']:#06x}, w(A) "
                f"{env.image[addr]:#06x}")
        elif not env.sync_memory:
            assert in_fall["rom_data"] == env.image[addr]
        # The release, then nothing of the cut word is left.
        env.reset_pin_by_test = False
        env.rst_n = 1
        await env.idle(2)
        assert model.in_reset == 0
        assert await env.read(rm.REG_STATUS) == 0, f"{where}: STATUS after the release"
        assert await env.read(rm.REG_COUNT_LO) == 0 and await env.read_result() == 0
        await single_pass(env, start, end)
    finish(env)


async def raw_read(dut, addr):
    """A register read outside the model (the harness plays the core): returns the read
    data and the harness's pass_done count in the strobe clock."""
    dut.reg_addr.value = addr
    dut.reg_write.value = 0
    dut.reg_read.value = 1
    await ReadOnly()
    value, pulses = int(dut.reg_rdata.value), int(dut.pass_done_count.value)
    await Timer(CLK_PERIOD, unit="ps")
    dut.reg_read.value = 0
    return value, pulses


@cocotb.test()
async def pass_count_wrap(dut):
    """PASS_COUNT over 65,536 passes: one-word passes at gap 0 with the harness playing a
    running core (the simulator runs free, no model), then PASS_COUNT read atomically
    against the harness's count of pass_done pulses: it wrapped from 0xFFFF to 0, it
    equals the pulses modulo 65,536 (or one ahead, for a pass whose pulse is due), and
    the pulses came one per slot."""
    env = await fresh(dut, 17)
    await env.set_range(0x3C3, 0x3C3)
    await env.write(rm.REG_CTRL, rm.CTRL_CONT)
    await env.idle(1)
    # The core halted so far: the pass has read nothing, no pass is counted yet.
    assert not env.bus.running and env.model.count == 0 and not env.model.events.reads
    dut.bench_fetch.value = 1
    clocks = 4 * (0x10000 + 200)
    await Timer(clocks * CLK_PERIOD, unit="ps")
    low, pulses = await raw_read(dut, rm.REG_COUNT_LO)
    high, _ = await raw_read(dut, rm.REG_COUNT_HI)
    count = high << 8 | low
    dut._log.info(f"PASS_COUNT {count:#06x} after {pulses} pass_done pulses in {clocks} clocks")
    assert pulses > 0x10000, f"only {pulses} passes"
    assert (count - pulses) % 0x10000 in (0, 1), f"PASS_COUNT {count:#06x}, {pulses} pulses"
    assert count < 0x1000, "PASS_COUNT did not wrap"
    assert abs(pulses - clocks // 4) <= 2, f"{pulses} passes in {clocks} clocks"
    value, _ = await raw_read(dut, rm.REG_RESULT[0])
    assert value == env.expected_crc(0x3C3, 0x3C3) & 0xFF
    dut.bench_fetch.value = 0
    env.stop()
