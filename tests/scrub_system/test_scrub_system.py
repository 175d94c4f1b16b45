"""System bench of the program-memory CRC scrubber: overseer_seq_top runs the program of
tests/cases/scrub_system.asm while fetching through overseer_rom_scrub; the program
configures the scrubber and the safe-state driver through mmio_bridge and reads the
scrubber's registers in its loop. The environment (scrub_system_env.py) follows every
slot of the core with the instruction-set model and every clock of the scrubber, the
bridge and the driver with their models. The tests check the passes against
binascii.crc32 of the bench's own image of the memory, a corrupted word found by the next
pass and its crc_error forcing the driver's safe state, program loads through the frame
protocol, every cut of a stolen read that the host's run control makes, and reset in
operation, and measure the pass time with the real sequencer running."""

import os
import random

import cocotb

from model import isa_model
from model import rom_scrub_model as rm
from model import safe_out_model as sm
from scrub_system_env import (BAUD_DIV, FAULT_FLAG, LOADS, LOOPS, WORDS, BenchError,
                              ScrubSystemEnv, program_symbols, scrub_image, signature)

MEM_TYPE = os.environ.get("SCRUB_MEM_TYPE", "async")
DATA_START = 0x100  # the program lies below
ALL_ON = 0xFF  # the driver's COMMAND in the program


def random_data(rng):
    return [rng.randrange(1 << 14) for _ in range(WORDS)]


async def start(dut, seed, first, last, gap=0, learn=False, relearn=False):
    """A fresh start of the system on a new image: the program over random data, the
    scrubber's range first..last and GAP; with learn, CTRL = CONT | LEARN (the reference is
    learned), otherwise REF = the bench's signature of the range (which must then lie
    above the program) and CTRL = CONT."""
    rng = random.Random(seed)
    data = random_data(rng)
    mode = rm.CTRL_CONT | (rm.CTRL_LEARN if learn else 0)
    ref = 0 if learn else signature(data[first:last + 1])
    image, program_end = scrub_image(data, **program_symbols(first, last, gap, ref, mode))
    if not learn and program_end >= first:
        raise BenchError(f"the program (to {program_end:#05x}) lies in the range")
    env = ScrubSystemEnv(dut)
    env.range = (first, last)
    await env.start(image)
    await env.wait_configured()
    return env


def check_passes(env, results, expected, where):
    """Each pass result against the bench's signature of its range."""
    for result in results:
        if (result.start, result.last) != env.range:
            raise BenchError(f"{where}: pass over {result.start:#05x}..{result.last:#05x}")
        if result.value != expected:
            raise BenchError(f"{where}: pass result {result.value:#010x}, binascii.crc32 of "
                             f"the image {expected:#010x}")
        if result.mismatch:
            raise BenchError(f"{where}: MISMATCH on a matching pass")


def record_value(record, name):
    return sum(record[f"{name}_{index}"] << 8 * index for index in range(4))


def check_record_clean(env, where, expected):
    """The program's last record (what it read through the bridge): the last completed
    pass's RESULT and a REF equal to the bench's signature, ERROR 0, the driver without
    cause; and the driver's pins."""
    record = env.record()
    if record_value(record, "result") != expected or record_value(record, "ref") != expected:
        raise BenchError(f"{where}: the program read RESULT "
                         f"{record_value(record, 'result'):#010x}, REF "
                         f"{record_value(record, 'ref'):#010x}; signature {expected:#010x}")
    if record["error"] or record["cause"] or record["fault_cause"]:
        raise BenchError(f"{where}: the program read ERROR {record['error']:#x}, CAUSE "
                         f"{record['cause']:#x}, FAULT_CAUSE {record['fault_cause']:#x}")
    if int(env.dut.safe_state.value) or int(env.dut.out_drive.value) != ALL_ON:
        raise BenchError(f"{where}: the driver left its commanded state")


def figure(text):
    print(f"FIGURE scrub_system {MEM_TYPE}: {text}")


@cocotb.test()
async def passes_match_reference(dut):
    """The program writes REF (the bench's binascii.crc32 of 256 random words above it),
    GAP 3 and CONT: every pass result is the signature, no MISMATCH, crc_error and the
    driver quiet; the program reads RESULT (atomically), PASS_COUNT, ERROR and REF through
    the bridge; the pass period with the sequencer running is 4 x (N + G) clocks."""
    first, last, gap = DATA_START, DATA_START + 255, 3
    env = await start(dut, 11, first, last, gap)
    expected = signature(env.image[first:last + 1])
    results = await env.wait_passes(4, 8 * 1100)
    check_passes(env, results, expected, "passes")
    period = {later - earlier for earlier, later in zip(env.pass_done_clocks,
                                                         env.pass_done_clocks[1:])}
    words = last - first + 1
    if period != {4 * (words + gap)}:
        raise BenchError(f"pass_done every {sorted(period)} clocks, expected "
                         f"{4 * (words + gap)}")
    # Let the program read the last result once more.
    rounds = env.isa.ram[LOOPS]
    await env.wait_for(lambda: env.isa.ram[LOOPS] != rounds, 3000, "a round of the loop")
    record = env.record()
    count = record["count_lo"] | record["count_hi"] << 8
    if not 1 <= count <= len(env.scrub.events.results):
        raise BenchError(f"the program read PASS_COUNT {count}")
    check_record_clean(env, "record", expected)
    if any(level for _clock, level in env.changes["crc_error"]):
        raise BenchError(f"crc_error rose: {env.changes['crc_error']}")
    await env.check_running_state("end")
    figure(f"{words}-word pass, GAP {gap}, sequencer running: pass_done every "
           f"{period.pop()} clocks (4 x (N + G) = {4 * (words + gap)})")
    dut._log.info(f"{env.counts}")
    await env.stop()


@cocotb.test()
async def full_pass_time(dut):
    """The whole memory, program included, with CONT and LEARN, GAP 0: the first pass
    learns REF = binascii.crc32 of the image, the second compares equal; the pass time
    with the real sequencer running is 8,192 clocks (the specification's figure)."""
    env = await start(dut, 12, 0, WORDS - 1, learn=True)
    expected = signature(env.image)
    results = await env.wait_passes(2, 3 * 8300)
    learned, compared = results
    if not learned.learned or compared.learned:
        raise BenchError(f"learned {learned.learned}, {compared.learned}")
    check_passes(env, results, expected, "full passes")
    start_clock = env.scrub.events.starts[0][0]
    first_pass = env.pass_done_clocks[0] - start_clock
    period = env.pass_done_clocks[1] - env.pass_done_clocks[0]
    if period != 4 * WORDS:
        raise BenchError(f"full pass period {period} clocks, expected {4 * WORDS}")
    rounds = env.isa.ram[LOOPS]
    await env.wait_for(lambda: env.isa.ram[LOOPS] != rounds, 3000, "a round of the loop")
    check_record_clean(env, "record", expected)
    await env.check_running_state("end")
    figure(f"full pass, 2048 words, GAP 0, sequencer running: pass_done every {period} "
           f"clocks (specification: 8192); first pass {first_pass} clocks from its start "
           f"edge to pass_done")
    await env.stop()


@cocotb.test()
async def corrupted_word_detected(dut):
    """After a clean pass, one bit of a word in the range is flipped in the memory model
    (no write strobe) in the clock after pass_done: the next pass ends with a RESULT of
    binascii.crc32 of the corrupted image, MISMATCH and crc_error; crc_error on the
    driver's fault_in[0] forces the safe state (outputs 0) at the 3rd edge, with CAUSE
    FAULT and FAULT_CAUSE bit 0, which the program reads back through the bridge."""
    first, last = DATA_START, DATA_START + 255
    env = await start(dut, 13, first, last)
    rng = random.Random(13)
    clean = signature(env.image[first:last + 1])
    check_passes(env, await env.wait_passes(1, 1200), clean, "clean pass")
    address = rng.randrange(first + 16, last + 1)
    word = env.image[address] ^ 1 << rng.randrange(14)
    corrupted = {}

    def corrupt_after_pass_done(clock, fields):
        if fields["pass_done"]:
            env.deposit(address, word)
            corrupted["clock"] = clock + 1
            env.watchers.remove(corrupt_after_pass_done)

    env.watchers.append(corrupt_after_pass_done)
    await env.wait_for(lambda: "clock" in corrupted, 1200, "pass_done")
    passes_before = len(env.scrub.events.results)
    results = await env.wait_passes(1, 1200)
    bad = signature(env.image[first:last + 1])
    if results[0].value != bad or not results[0].mismatch:
        raise BenchError(f"the pass after the corruption: {results[0]}, expected "
                         f"{bad:#010x} with MISMATCH")
    if len(env.scrub.events.results) != passes_before + 1:
        raise BenchError("the corrupted word was not found by the next pass")
    rises = [clock for clock, level in env.changes["crc_error"] if level]
    result_edge = results[0].clock + 1  # crc_error is 1 from the clock after the result edge
    if rises != [result_edge]:
        raise BenchError(f"crc_error rose in clocks {rises}, expected [{result_edge}]")
    await env.clocks(8)
    safe = [clock for clock, level in env.changes["safe_state"] if level and clock > 0]
    entries = [clock for clock in safe if clock > corrupted["clock"]]
    # fault_in rises in clock r: sampled at the 1st edge, active after the 2nd, safe from
    # the 3rd edge, i.e. from clock r + 3.
    if entries != [result_edge + 3]:
        raise BenchError(f"safe_state rose in clocks {entries}, expected "
                         f"[{result_edge + 3}]")
    if int(dut.out_drive.value) != 0 or not int(dut.crc_error.value):
        raise BenchError(f"out_drive {int(dut.out_drive.value):#04x}, crc_error "
                         f"{int(dut.crc_error.value)}")
    rounds = env.isa.ram[LOOPS]
    await env.wait_for(lambda: env.isa.ram[LOOPS] - rounds >= 2, 4000, "two loop rounds")
    record = env.record()
    if (record["error"], record["cause"], record["fault_cause"]) != (
            rm.ERROR_MISMATCH, sm.FAULT, 1):
        raise BenchError(f"the program read ERROR {record['error']:#x}, CAUSE "
                         f"{record['cause']:#x}, FAULT_CAUSE {record['fault_cause']:#x}")
    if record_value(record, "result") not in (bad, ):
        raise BenchError(f"the program read RESULT {record_value(record, 'result'):#010x}")
    await env.check_running_state("end")
    figure(f"corrupted word found by the next pass: crc_error {result_edge - corrupted['clock']}"
           f" clocks after the corruption ({last - first + 1}-word range), safe_state "
           f"{entries[0] - result_edge} clocks after crc_error")
    await env.stop()


@cocotb.test()
async def program_loads(dut):
    """PROG_WRITE while running is NAKed (core running) with the memory, MODIFIED and the
    pass unchanged; HALT; PROG_WRITE while halted writes the word, sets MODIFIED and aborts
    the pass (restart at START); after RUN the program sees MODIFIED, clears it and learns
    again: the learned REF is binascii.crc32 of the new image and later passes match."""
    first, last = DATA_START, DATA_START + 255
    env = await start(dut, 14, first, last)
    rng = random.Random(14)
    check_passes(env, await env.wait_passes(1, 1200), signature(env.image[first:last + 1]),
                 "first pass")
    address = rng.randrange(first, last + 1)
    word = env.image[address] ^ 0x2AAA
    before = list(env.image)
    await env.prog_write(address, [word])  # running: NakCoreRunning
    if env.block.prog[address] != before[address] or env.image != before:
        raise BenchError("a NAKed PROG_WRITE changed the memory")
    if env.scrub.modified or env.scrub.events.aborts:
        raise BenchError("a NAKed PROG_WRITE set MODIFIED or aborted a pass")
    await env.halt()
    aborts = len(env.scrub.events.aborts)
    state = env.scrub.state
    await env.prog_write(address, [word])  # halted: ACK
    if env.image[address] != word or env.block.prog[address] != word:
        raise BenchError("PROG_WRITE while halted did not write the word")
    # The host reads through the shim while halted (the scrubber does not read then).
    await env.prog_read(max(first, address - 2), 4)
    if env.check_monitor("PROG_READ")[1] < 8:
        raise BenchError("the fetch monitor saw no host read")
    if not env.scrub.modified:
        raise BenchError("MODIFIED not set by PROG_WRITE")
    if state == rm.RUN and len(env.scrub.events.aborts) != aborts + 1:
        raise BenchError("the pass was not aborted")
    modified_reads = []

    def watch_status(clock, fields):
        if fields["scrub_read"] and fields["tgt_addr"] & 0x1F == rm.REG_STATUS:
            modified_reads.append(fields["scrub_rdata"] & rm.STATUS_MODIFIED)

    env.watchers.append(watch_status)
    passes = len(env.scrub.events.results)
    await env.run()
    await env.wait_for(lambda: env.isa.ram[LOADS] == 1, 4000, "the program's reload")
    await env.wait_passes(1, 1200)
    # The pass restarted at the abort is the first to complete after RUN; the program has
    # armed LEARN by then, so it learns; the next ones compare.
    results = env.scrub.events.results[passes:]
    new = signature(env.image[first:last + 1])
    if not results[0].learned or any(result.learned for result in results[1:]) or (
            len(results) < 2):
        raise BenchError(f"passes after the load: {results}")
    check_passes(env, results, new, "passes after the load")
    if not modified_reads or not modified_reads[0]:
        raise BenchError(f"the program's STATUS reads after RUN: {modified_reads[:4]}")
    rounds = env.isa.ram[LOOPS]
    await env.wait_for(lambda: env.isa.ram[LOOPS] != rounds, 3000, "a round of the loop")
    check_record_clean(env, "record", new)
    await env.check_running_state("end")
    await env.stop()


async def reset_core_in_phase(env, phase, latency):
    """RESET_CORE sent at a falling edge chosen so that its reset_req meets the running
    core in `phase` (1..4), given the latency (clocks from the send to reset_req) measured
    for sends in the same clock modulo BAUD_DIV; returns the phase met and the latency."""
    send = env.clock + 2
    if latency:
        residue, clocks = latency
        # A Q1 clock of the running core: the slot in flight, or the next one after a Q4.
        first = env.slot.first if env.slot is not None else env.clock + 1
        while send % BAUD_DIV != residue or (send + clocks - first) % 4 != phase - 1:
            send += 1
    await env.at_clock(send)
    sent = send
    cuts = len(env.cuts)
    await env.reset_core()
    cut = next(cut for cut in env.cuts[cuts:] if cut.why == "reset")
    return cut, (sent % BAUD_DIV, cut.clock - sent)


@cocotb.test()
async def stolen_read_cuts(dut):
    """The host's run control cuts stolen reads at the system level: RESET_CORE in each
    phase of a slot (a word in its second clock is cut and read again), HALT, two STEPs,
    RUN right after a halt, a fault and a breakpoint (the slot's word is clean and used);
    passes span them and every pass matches REF. Every fetch clock is checked against
    rom_addr."""
    first, last = DATA_START, DATA_START + 511
    env = await start(dut, 15, first, last)
    expected = signature(env.image[first:last + 1])
    resets = {}
    latency = None
    for attempt in range(12):
        if len(resets) == 4:
            break
        missing = next(phase for phase in (3, 4, 1, 2) if phase not in resets)
        await env.clocks(50)
        cut, latency = await reset_core_in_phase(env, missing, latency)
        resets.setdefault(cut.phase, cut.clock)
        await env.clocks(20)
        await env.run()
    if sorted(resets) != [1, 2, 3, 4]:
        raise BenchError(f"RESET_CORE met only phases {sorted(resets)}")
    reads = env.scrub.events.reads
    for phase, clock in resets.items():
        in_slot = [read for read in reads if clock - phase + 1 <= read.clock <= clock]
        if phase in (1, 2) and in_slot:
            raise BenchError(f"a stolen read in a slot reset in Q{phase}: {in_slot}")
        if phase == 3 and (len(in_slot) != 1 or in_slot[0].clean):
            raise BenchError(f"the read of a slot reset in Q3: {in_slot}")
        if phase == 4 and (len(in_slot) != 1 or not in_slot[0].clean):
            raise BenchError(f"the read of a slot reset in Q4: {in_slot}")
        if phase == 3:
            after = next(read for read in reads if read.clock > clock)
            if after.addr != in_slot[0].addr:
                raise BenchError(f"the cut word at {in_slot[0].addr:#05x} was not read again "
                                 f"(next read {after.addr:#05x})")
    # HALT, two STEPs, RUN; then HALT, the fault flag and RUN into the fault.
    await env.clocks(200)
    await env.halt()
    await env.step()
    await env.step()
    await env.run()
    await env.clocks(300)
    await env.halt()
    await env.write_ram(FAULT_FLAG, 1)
    await env.run()
    await env.wait_for(lambda: env.halted and env.isa.faulted, 3000, "the fault")
    if env.isa.fault_code != isa_model.FAULT_UNDEFINED_OPCODE:
        raise BenchError(f"fault code {env.isa.fault_code}")
    await env.reset_core()
    await env.run()
    # A breakpoint on an instruction of the loop: set while halted, hit after RUN.
    await env.clocks(300)
    await env.halt()
    await env.set_breakpoint(env.isa.pc, True)
    await env.run()
    await env.wait_for(lambda: env.halted, 3000, "the breakpoint")
    if env.isa.halt_cause != isa_model.HALT_CAUSE_BREAK[0]:
        raise BenchError(f"halt cause {env.isa.halt_cause}")
    await env.set_breakpoint(env.isa.pc, False)
    await env.run()
    stops = {cut.why for cut in env.cuts}
    if not {"reset", "halt", "step", "fault", "breakpoint"} <= stops:
        raise BenchError(f"stops seen: {stops}")
    # Every stop at a boundary left the word of its last slot clean.
    for cut in env.cuts:
        if cut.why in ("halt", "step", "fault", "breakpoint"):
            last_read = [read for read in reads if cut.clock - 4 <= read.clock < cut.clock]
            if len(last_read) != 1 or not last_read[0].clean:
                raise BenchError(f"{cut}: the slot's read {last_read}")
    # RUN right after a halt: the first slot reads in its Q3 and Q4.
    # RUN or STEP after a halt: the first slot reads in its Q3 and Q4 (GAP 0: the pass
    # state is RUN throughout).
    first_reads = {start: [read for read in reads if read.clock == start + 2]
                   for start in env.resume_q1_clocks}
    if any(len(found) != 1 or not found[0].clean for found in first_reads.values()):
        raise BenchError(f"stolen reads in the first slot after each resume: {first_reads}")
    passes = len(env.scrub.events.results)
    check_passes(env, await env.wait_passes(1, 2200), expected, "passes")
    check_passes(env, env.scrub.events.results, expected, "every pass")
    if passes == 0:
        raise BenchError("no pass completed across the cuts")
    cuts = sum(1 for read in reads if not read.clean)
    rounds = env.isa.ram[LOOPS]
    await env.wait_for(lambda: env.isa.ram[LOOPS] != rounds, 3000, "a round of the loop")
    check_record_clean(env, "record", expected)
    await env.check_running_state("end")
    fetches, host = env.check_monitor("end")
    dut._log.info(f"RESET_CORE met phases {sorted(resets.items())}; {cuts} cut reads; "
                  f"{fetches} fetch clocks and {host} host read clocks checked; {env.counts}")
    await env.stop()


async def reset_in_stolen_read(env, phase, set_level, what):
    """rst_n (through set_level) falls at the falling edge inside the first (phase 3) or the
    second (phase 4) clock of the next stolen read, with the real sequencer on the other
    side: the scrubber runs on up to the 2nd edge after the fall, at which its flops take
    the reset, and the reset is no term of the select, so in the clock of the fall the
    memory keeps the stolen read, in the next it follows the select rule (phase 3: the
    read's second clock, A without the read enable; phase 4: the Q1 fetch), and from the
    edge in reset on it has the sequencer's address and read enable (the model checks
    every clock; this checks those three by name)."""
    seen = {}

    def watch(clock, fields):
        scrub = env.scrub
        if "clock" not in seen:
            # The model is at the next clock: a selected first clock, or a second clock.
            if scrub.state == rm.RUN and (scrub.tracker == rm.T_Q3 if phase == 3 else
                                          scrub.tracker == rm.T_Q4 and scrub.first_ok):
                seen.update(clock=clock + 1, addr=scrub.addr)
                set_level(0)
        elif clock in range(seen["clock"], seen["clock"] + 3):
            seen[clock] = fields

    env.watchers.append(watch)
    await env.wait_for(lambda: len(seen) == 5, 64, f"{what}: a stolen read", step=1)
    env.watchers.remove(watch)
    fall, second, after = (seen[seen["clock"] + index] for index in range(3))
    where = f"{what} falling in Q{phase} of the stolen read of {seen['addr']:#05x}"
    held = (fall["mem_addr"], fall["mem_re"])
    if held != (seen["addr"], int(phase == 3)):
        raise BenchError(f"{where}: the memory had {held} in the clock of the fall")
    wanted = (seen["addr"], 0) if phase == 3 else (second["rom_addr"], second["rom_re"])
    if (second["mem_addr"], second["mem_re"]) != wanted:
        raise BenchError(f"{where}: the memory had ({second['mem_addr']:#05x}, "
                         f"{second['mem_re']}) in the clock before the edge in reset, the "
                         f"select rule {wanted}")
    if (after["mem_addr"], after["mem_re"]) != (after["rom_addr"], after["rom_re"]):
        raise BenchError(f"{where}: the memory had ({after['mem_addr']:#05x}, "
                         f"{after['mem_re']}) after the edge in reset, the sequencer "
                         f"({after['rom_addr']:#05x}, {after['rom_re']})")


@cocotb.test()
async def reset_in_operation(dut):
    """A reset of the scrubber alone in the middle of a pass, falling inside the first clock
    of a stolen read: the memory keeps that read through its two clocks, up to the edge in
    reset, then the sequencer's values; the running program and its fetches are not disturbed (the shim
    is a wire through its reset), the registers are at their reset values and no pass runs
    (CONT = 0); then two resets of the whole system while running, the second falling
    inside the second clock of a stolen read: each time the program configures again and
    the passes match."""
    first, last = DATA_START, DATA_START + 255
    env = await start(dut, 16, first, last)
    expected = signature(env.image[first:last + 1])
    check_passes(env, await env.wait_passes(1, 1200), expected, "first pass")
    await env.wait_for(lambda: env.scrub.state == rm.RUN and env.scrub.addr > first + 40,
                       1200, "the middle of a pass", step=8)
    retires = env.counts.retires
    await reset_in_stolen_read(env, 3, env.set_scrub_reset, "the scrubber's rst_n")
    await env.clocks(3)
    env.set_scrub_reset(1)
    await env.clocks(400)
    if env.counts.retires - retires < 90 or env.halted:
        raise BenchError("the core did not run on through the scrubber's reset")
    if env.scrub.state != rm.IDLE or env.scrub.cont:
        raise BenchError(f"scrubber after its reset: {env.scrub.state}")
    passes = len(env.scrub.events.results)
    rounds = env.isa.ram[LOOPS]
    await env.wait_for(lambda: env.isa.ram[LOOPS] - rounds >= 2, 4000, "two loop rounds")
    record = env.record()
    if record_value(record, "result") or record_value(record, "ref") or record["count_lo"]:
        raise BenchError(f"the program read after the scrubber's reset: {record}")
    if len(env.scrub.events.results) != passes:
        raise BenchError("a pass after the scrubber's reset")
    await env.check_running_state("after the scrubber's reset")
    # The whole system, in the middle of the program's loop.
    env.set_reset(0)
    await env.clocks(4)
    env.set_reset(1)
    await env.wait_configured()
    check_passes(env, await env.wait_passes(2, 2400), expected, "passes after reset")
    # Again, in the middle of a pass, falling inside the second clock of a stolen read.
    await reset_in_stolen_read(env, 4, env.set_reset, "the system's rst_n")
    await env.clocks(3)
    env.set_reset(1)
    await env.wait_configured()
    check_passes(env, await env.wait_passes(2, 2400), expected, "passes after the second reset")
    rounds = env.isa.ram[LOOPS]
    await env.wait_for(lambda: env.isa.ram[LOOPS] != rounds, 3000, "a round of the loop")
    check_record_clean(env, "record after reset", expected)
    await env.check_running_state("end")
    await env.stop()
