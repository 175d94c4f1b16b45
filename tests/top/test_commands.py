"""Top-level tests of the framed command protocol against the frame model: every command,
every NAK cause with the block state read back unchanged, the line-error timing (idle gap,
inter-byte timeout), retransmission, busy, a pin reset in the middle of a frame and of a
character, and the HALT command latency. test_commands_banks16 adds random command
sequences and a frame of every legal LEN.

The tests reach the harness through its environment: TopEnv around tb_overseer_seq, or,
named by TOP_ENV ("module:Class"), the environment of another harness with the same pins
and direct views, such as the lockstep pair's."""

import importlib
import os

import cocotb
from model import frame_model as fm
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge, Timer
from top.top_env import (CLOCK_PS, EventCounter, TopEnv, load_source, now_ps, poke,
                         pulse_irq, set_pc)
from lib import cover

# The bench's parameters, from tests/run.py.
RAM_BANKS = int(os.environ.get("BENCH_RAM_BANKS", "2"))
BAUD_DIV = int(os.environ.get("BENCH_BAUD_DIV", "20"))
RAM_SIZE = RAM_BANKS * 128
REG = fm.debug_register
ALL_REGISTERS = list(fm.REGISTER_LIMIT)
LINE_ERROR_NAKS = (fm.NakFramingError, fm.NakBreak, fm.NakTimeout)
COMMAND_LATENCY_LIMIT = 2  # clocks, CRC_LO beat to dbg.halt_req
HALT_LATENCY_LIMIT = 4  # clocks, dbg.halt_req to core_halted
PHASE_NAMES = {1: "Q1", 2: "Q2", 4: "Q3", 8: "Q4"}


def environment_class():
    """TopEnv, or the class TOP_ENV names."""
    module, _, name = os.environ.get("TOP_ENV", "").partition(":")
    return getattr(importlib.import_module(module), name) if module else TopEnv


ENVIRONMENT = environment_class()


async def started_env(dut, seed):
    env = ENVIRONMENT(dut, ram_banks=RAM_BANKS, baud_div=BAUD_DIV, seed=seed)
    await env.start(boot_halt=1)
    env.fill_program_idle()
    return env


# ---------------------------------------------------------------------------
# The specification's worked examples
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_worked_examples(dut):
    """The frame model reproduces the specification's frames byte for byte; the block
    answers the INFO and MMIO_WRITE examples with exactly those bytes."""
    assert fm.crc16(b"123456789") == 0x29B1
    info = bytes.fromhex("A5 01 07 00 62 3B")
    info_ack = bytes.fromhex("5A 00 07 06 4F 53 01 00 02 02 1A 28")
    mmio = bytes.fromhex("A5 31 10 02 16 5A 90 1E")
    mmio_ack = bytes.fromhex("5A 00 10 00 CF EF")
    assert fm.request(fm.CmdInfo, 0x07) == info
    assert fm.request(fm.CmdMmioWrite, 0x10, bytes([22, 0x5A])) == mmio
    assert fm.response_frame(fm.StatusAck, 0x10) == mmio_ack
    assert fm.response_frame(fm.NakMmioLost, 0x10) == bytes.fromhex("5A 0B 10 00 3F 1E")
    assert fm.response_frame(fm.NakBadCrc, 0x10) == bytes.fromhex("5A 01 10 00 F8 DF")
    assert fm.response_frame(fm.NakFramingError, 0) == bytes.fromhex("5A 02 00 00 A2 FC")

    env = await started_env(dut, seed=100)
    expected = env.model.execute(info)
    if RAM_BANKS == 2:
        assert expected.frame() == info_ack, f"model gives {expected.frame().hex()}"
    answer = await env.transact(info)
    assert answer is not None and answer.frame() == expected.frame(), (
        f"INFO example answered {answer}, expected {expected.frame().hex()}")
    assert env.model.execute(mmio).frame() == mmio_ack
    answer = await env.transact(mmio)
    assert answer is not None and answer.frame() == mmio_ack, f"MMIO_WRITE example: {answer}"
    assert env.mmio_pins()[0] == 0x5A
    await env.check_state(registers=False)


# ---------------------------------------------------------------------------
# Every command
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_every_command(dut):
    env = await started_env(dut, seed=101)
    rng = env.rng
    model = env.model

    await env.command(fm.CmdInfo, expect=fm.StatusAck)
    await env.command(fm.CmdStatus, expect=fm.StatusAck)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)  # already halted: ACK with PC at once

    # Data RAM: first, last, bank edges and random bytes, read back in blocks of 1..32.
    addresses = sorted({0, 127, 128 % RAM_SIZE, RAM_SIZE - 1} | set(rng.sample(range(RAM_SIZE), 2)))
    for address in addresses:
        await poke(env, address, rng.randrange(256))
    for address, count in ((0, 32), (RAM_SIZE - 32, 32), (112, 1 + rng.randrange(16))):
        await env.command(fm.CmdRegRead, fm.reg_read_payload(address, count), expect=fm.StatusAck)
    await env.check_state(registers=False)

    # Every writable core register: the ranged ones at their limit, the others random.
    for index in ALL_REGISTERS:
        limit = fm.REGISTER_LIMIT[index]
        if limit is None:
            continue
        value = limit if limit < 0xFF else rng.randrange(256)
        if index == fm.DbgRegStatus:
            value |= 1 << fm.StatusZero  # bit 6 is ignored on write
        await poke(env, REG(index), value)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(REG(fm.DbgRegIntcon), 1),
                      expect=fm.StatusAck)
    await env.check_state(registers=False)
    for index in (fm.DbgRegIntcon, fm.DbgRegStatus, fm.DbgRegIntEn):
        await poke(env, REG(index), 1 if index == fm.DbgRegIntEn else 0)

    # Program memory: 1 and 16 words, at the bottom, the middle and the top (2048 - N).
    for base, count in ((0x000, 1), (0x7F0, 16), (0x7FF, 1)):
        words = [rng.randrange(fm.WORD_MAX + 1) for _ in range(count)]
        words[0] = fm.WORD_MAX
        await env.command(fm.CmdProgWrite, fm.prog_write_payload(base, words), expect=fm.StatusAck)
    await env.command(fm.CmdProgRead, fm.prog_read_payload(0x7F0, 16), expect=fm.StatusAck)
    await env.command(fm.CmdProgRead, fm.prog_read_payload(0x000, 1), expect=fm.StatusAck)
    await env.check_state(registers=False)

    # MMIO: every register written, seen on the mmio_value pins, and read back; each host
    # access raises its register's event for one clock, a refused one none.
    write_events = EventCounter(dut.mmio_write_event, fm.MmioCount)
    read_events = EventCounter(dut.mmio_read_event, fm.MmioCount)
    write_events.start()
    read_events.start()
    for index in range(fm.SfrMmioFirst, fm.SfrMmioLast + 1):
        await env.command(fm.CmdMmioWrite, bytes([index, rng.randrange(256)]), expect=fm.StatusAck)
        assert env.mmio_pins() == model.mmio, f"mmio_value {env.mmio_pins()} model {model.mmio}"
    read_indices = (fm.SfrMmioFirst, rng.randint(fm.SfrMmioFirst + 1, fm.SfrMmioLast - 1),
                    fm.SfrMmioLast)
    for index in read_indices:
        await env.command(fm.CmdMmioRead, bytes([index]), expect=fm.StatusAck)
    await env.command(fm.CmdMmioWrite, bytes([fm.SfrMmioLast + 1, 0x01]), expect=fm.NakBadArgument)
    await env.command(fm.CmdMmioRead, bytes([fm.SfrMmioFirst - 1]), expect=fm.NakBadArgument)
    write_events.stop()
    read_events.stop()
    assert write_events.counts == [1] * fm.MmioCount, f"write events {write_events.counts}"
    expected_reads = [int(fm.SfrMmioFirst + index in read_indices) for index in range(fm.MmioCount)]
    assert read_events.counts == expected_reads, f"read events {read_events.counts}"
    widths = set(write_events.widths + read_events.widths)
    assert widths == {1}, f"event pulse widths {widths} clocks"

    # STEP through a NOP and a jump, then at a jump to itself.
    env.load_program([fm.InsnNop, fm.goto(0x300)], base=0x200)
    env.load_program([fm.goto(0x300)], base=0x300)
    await set_pc(env, 0x200)
    for expected_pc in (0x201, 0x300, 0x300):
        await env.command(fm.CmdStep, expect=fm.StatusAck)
        assert model.core.pc == expected_pc

    # Commands while running: RUN again, INFO, STATUS, peeks, MMIO; then HALT with the PC.
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdInfo, expect=fm.StatusAck)
    await env.command(fm.CmdStatus, expect=fm.StatusAck)
    await env.command(fm.CmdMmioWrite, bytes([fm.SfrMmioFirst + 4, 0xA7]), expect=fm.StatusAck)
    await env.command(fm.CmdMmioRead, bytes([fm.SfrMmioFirst + 4]), expect=fm.StatusAck)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(RAM_SIZE - 32, 32), expect=fm.StatusAck)
    assert int(dut.core_running.value) == 1 and int(dut.core_halted.value) == 0
    await env.check_state(registers=False)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    assert int(dut.core_halted.value) == 1 and int(dut.core_running.value) == 0

    # RESET_CORE while halted and while running: reset values (the stack entries
    # included), the core left halted.
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await env.check_state(registers=False)
    await poke(env, REG(fm.DbgRegW), 0x5A)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await env.check_state()
    cover.hit("CMD-2", "at_limit")
    cover.hit("CMD-3", "one_word", "sixteen_words", "at_2048_minus_n")


STEP_PROGRAM = """
        ORG     0x008           ; interrupt service: clear IF0, return
ISR:    MOVLB   16
        BCF     0x12, 0
        MOVLB   0
        RETFIE
        ORG     0x040
MAIN:   MOVLW   0x21
        MOVLB   16              ; the SFR file
        MOVWF   0x16            ; MMIO 22 <- W (CPU write)
        MOVWF   0x15            ; FSR <- 0x21
        MOVLW   0x7E
        MOVWF   0x10            ; INDF: RAM 0x021 <- 0x7E
        MOVLB   0
        ADDWF   0x21, F         ; RAM 0x021 + W, all six flags
        INCFSZ  0x30, F         ; RAM 0x030 = 0xFF: taken skip
        GOTO    MAIN
        CALL    SUB
        SWAPF   0x21, W
        BTFSS   0x30, 0         ; RAM 0x030 = 0 after SUB: not taken
        MOVWF   0x31
        ADDLW   0x80
DONE:   GOTO    DONE
SUB:    DECF    0x30, F
        INCF    0x30, F
        RETLW   0x99
"""


@cocotb.test()
async def test_step_and_run_program(dut):
    """STEP through a program of RAM, SFR, MMIO, skip, call and return instructions, with an
    interrupt entry due at the end of one step; each step's PC and the registers against
    the ISA model. Then RUN to the end, HALT, and a STEP that faults (stack overflow)."""
    env = await started_env(dut, seed=110)
    model = env.model
    symbols = load_source(env, STEP_PROGRAM)
    await poke(env, 0x030, 0xFF)
    await set_pc(env, symbols["MAIN"])
    for count in range(12):
        if count == 6:
            # IE0 and IF0 set, GIE set: the entry is due at the end of the next step.
            await poke(env, REG(fm.DbgRegIntcon), 0x11)
            await poke(env, REG(fm.DbgRegStatus), 0x80 | model.core.status)
        await env.command(fm.CmdStep, expect=fm.StatusAck)
        env.check_observation_points()
        if count == 6:
            assert model.core.pc == fm.IrqVector and model.core.int_en == 0
            # In the interrupt service: STATUS and INFO report it in their state byte.
            await env.command(fm.CmdStatus, expect=fm.StatusAck)
            await env.command(fm.CmdInfo, expect=fm.StatusAck)
    await env.check_state(registers=False)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    assert model.core.pc == symbols["DONE"]
    await env.check_state(registers=False)

    # Eight entries in use: a CALL faults, the step still answers with the PC.
    await poke(env, REG(fm.DbgRegSp), fm.StackDepth)
    env.load_program([0x2000 | symbols["SUB"]], base=0x060)  # CALL SUB
    await set_pc(env, 0x060)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert model.faulted and model.core.fault_code == fm.FAULT_STACK_OVERFLOW
    await env.check_state(registers=False)
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await env.check_state()


# ---------------------------------------------------------------------------
# NAK causes, each with the state read back unchanged
# ---------------------------------------------------------------------------
async def seed_state(env):
    """Distinct known values in registers and MMIO, so an effect would show (the RAM starts
    random and the model holds its image)."""
    rng = env.rng
    for index, value in ((fm.DbgRegW, 0x33), (fm.DbgRegFsr, 0x44), (fm.DbgRegBank, 0x05),
                         (fm.DbgRegPcl, 0x21), (fm.DbgRegSp, 2), (fm.DbgRegStackFirst, 0x99)):
        await env.command(fm.CmdRegWrite, fm.reg_write_payload(REG(index), value))
    for index in (fm.SfrMmioFirst, fm.SfrMmioLast):
        await env.command(fm.CmdMmioWrite, bytes([index, rng.randrange(256)]))


async def expect_line_nak(env, code, line_idle_ps=None):
    """The one NAK of a framing error, break or timeout (SEQ 0), and nothing after it. With
    line_idle_ps (when the line went idle after the last character), the NAK must start
    one idle gap later."""
    if line_idle_ps is not None:
        start = await env.response_start(env.response_timeout_ps())
        assert start is not None, f"no {fm.STATUS_NAMES[code]} after the idle gap"
        gap_bits = (start - line_idle_ps) / env.bit_ps
        assert fm.IdleGapBits - 0.5 <= gap_bits <= fm.IdleGapBits + 1.5, (
            f"line-error NAK {gap_bits:.2f} bit times after the line went idle, "
            f"idle gap is {fm.IdleGapBits}")
    response = await env.receive()
    assert response == fm.Response(code, 0), (
        f"expected {fm.STATUS_NAMES[code]} seq 0, got {response}")
    await env.expect_silence()


@cocotb.test()
async def test_nak_framing_break_timeout(dut):
    env = await started_env(dut, seed=102)
    await seed_state(env)

    # Stop bit low in the middle of a frame (on addr_lo 0x10: a character with a 1 bit, so
    # not a break); the rest of the frame follows and is discarded.
    victim = fm.request(fm.CmdRegWrite, env.next_seq(), fm.reg_write_payload(0x10, 0xC3))
    await env.send(victim[:5])
    await env.send_raw_character(victim[5], stop_bit=0)
    await env.send(victim[6:])
    # The receiver may fall into step in the middle of a following character, which moves
    # the end of line activity: the idle-gap timing is checked on aligned characters below.
    await expect_line_nak(env, fm.NakFramingError)
    await env.check_state(registers=False)

    # Outside a frame; then a break in the same episode: the first error is reported.
    await env.send_raw_character(0x3C, stop_bit=0)
    await env.idle_bits(3)
    await env.send_break(bits=14)
    await expect_line_nak(env, fm.NakFramingError, line_idle_ps=now_ps())

    # Break in the middle of a frame; the rest of the frame follows.
    victim = fm.request(fm.CmdMmioWrite, env.next_seq(), bytes([fm.SfrMmioFirst, 0x5A]))
    await env.send(victim[:3])
    await env.send_break(bits=30)
    await env.idle_bits(2)
    await env.send(victim[3:])
    await expect_line_nak(env, fm.NakBreak, line_idle_ps=now_ps())
    await env.check_state(registers=False)

    # Line activity restarts the idle gap: bytes every 25 bit times (15 idle) hold the NAK
    # back until 20 bit times after the last one. 0xA5 among them starts no frame.
    await env.send_raw_character(0x55, stop_bit=0)
    for byte in (0x11, 0xA5, 0x22, 0x5A, 0x33):
        await env.idle_bits(fm.IdleGapBits - 5)
        assert int(dut.uart_txd.value) == 1 and not env.sink.active, "NAK before the idle gap"
        await env.send_raw_character(byte)
    await expect_line_nak(env, fm.NakFramingError, line_idle_ps=now_ps())
    await env.check_state(stack=False)
    cover.hit("FRM-2", "idle_gap_restarted")


@cocotb.test()
async def test_nak_timeout(dut):
    """Inter-byte timeout on both sides of the limit, after SOF alone and before CRC_LO."""
    env = await started_env(dut, seed=111)
    await seed_state(env)
    limit = fm.InterByteTimeoutBits

    # Beat to beat 29 bit times everywhere in the frame: accepted and executed.
    frame = fm.request(fm.CmdRegWrite, env.next_seq(), fm.reg_write_payload(0x7F, 0x5C))
    expected = env.model.execute(frame)
    await env.send_spaced(frame, gap_bits=limit - 1 - 10)
    response = await env.receive()
    assert fm.response_matches(expected, response), (
        f"29-bit gaps: expected {expected}, got {response}")

    # Beat to beat 31 bit times before CRC_LO: timeout; the late CRC_LO is discarded.
    frame = fm.request(fm.CmdRegWrite, env.next_seq(), fm.reg_write_payload(0x7F, 0x6D))
    await env.send(frame[:-1])
    await env.idle_bits(limit + 1 - 10)
    await env.send_raw_character(frame[-1])
    await expect_line_nak(env, fm.NakTimeout, line_idle_ps=now_ps())
    await env.check_state(registers=False)

    # A frame that stops: SOF alone, and the whole frame but CRC_LO. The NAK comes after
    # the timeout (30 bit times from the last beat) and at most one idle gap later.
    for frame_part in (bytes([fm.SofRequest]),
                       fm.request(fm.CmdMmioWrite, env.next_seq(), bytes([25, 0x01]))[:-1]):
        await env.send(frame_part)
        last_beat_ps = now_ps() - env.bit_ps * 5 // 16  # stop sample 11 of the last byte
        start = await env.response_start(env.response_timeout_ps())
        assert start is not None, "no timeout NAK"
        after_bits = (start - last_beat_ps) / env.bit_ps
        assert limit <= after_bits <= limit + fm.IdleGapBits + 1.5, (
            f"timeout NAK {after_bits:.2f} bit times after the last beat")
        dut._log.info("timeout NAK %.2f bit times after the last beat", after_bits)
        response = await env.receive()
        assert response == fm.Response(fm.NakTimeout, 0), f"expected timeout NAK, got {response}"
        await env.expect_silence()
    await env.check_state(stack=False)
    cover.hit("FRM-2", "timeout")


@cocotb.test()
async def test_nak_frame_checks(dut):
    env = await started_env(dut, seed=103)
    await seed_state(env)

    # Bad CRC on commands that would change state.
    for (command, payload), crc_xor in zip(
            ((fm.CmdRegWrite, fm.reg_write_payload(0x10, 0x77)),
             (fm.CmdProgWrite, fm.prog_write_payload(0x20, [0x1234])),
             (fm.CmdMmioWrite, bytes([fm.SfrMmioFirst, 0x01])),
             (fm.CmdResetCore, b""), (fm.CmdStep, b""), (fm.CmdRun, b"")),
            (0x0001, 0x8000, 0xFFFF, 0x0100, 0x0080, 0x1234)):
        await env.command(command, payload, crc_xor=crc_xor, expect=fm.NakBadCrc)
    await env.check_state(registers=False)

    # Unknown commands; bad CRC is checked before the command.
    for command, payload in ((0x00, b""), (0x07, b"\x01\x02"), (0x12, b""), (0x32, b"\x16"),
                             (0xA5, b""), (0xFF, b"\x01\x02\x03")):
        await env.command(command, payload, expect=fm.NakUnknownCommand)
    await env.command(0x07, b"", crc_xor=0x0100, expect=fm.NakBadCrc)

    # Bad lengths, payloads beyond the 34-byte buffer included; unknown command first.
    bad_lengths = [
        (fm.CmdInfo, 1), (fm.CmdHalt, 3), (fm.CmdRun, 1), (fm.CmdStep, 2),
        (fm.CmdResetCore, 1), (fm.CmdStatus, 6), (fm.CmdRegRead, 2), (fm.CmdRegWrite, 4),
        (fm.CmdProgWrite, 2), (fm.CmdProgWrite, 5), (fm.CmdProgWrite, 33),
        (fm.CmdProgWrite, 36), (fm.CmdProgWrite, 64), (fm.CmdProgRead, 4),
        (fm.CmdMmioRead, 0), (fm.CmdMmioWrite, 3),
    ]
    for command, length in bad_lengths:
        payload = bytes([fm.SfrMmioFirst] + [0x00] * (length - 1)) if length else b""
        await env.command(command, payload, expect=fm.NakBadLength)
    await env.command(0x40, bytes(5), expect=fm.NakUnknownCommand)
    await env.command(fm.CmdProgWrite, bytes(36), crc_xor=1, expect=fm.NakBadCrc)
    await env.check_state(registers=False)

    # 0xA5 inside a frame is data; bytes between frames that are not SOF are ignored.
    await env.send(bytes([0x00, 0x5A, 0xFF, 0x13]))
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(0x0A5, 0xA5), expect=fm.StatusAck)
    await env.send(bytes([0x5A, 0x00]))
    await env.command(fm.CmdMmioWrite, bytes([fm.SfrMmioFirst + 2, 0xA5]), expect=fm.StatusAck)
    await env.command(fm.CmdProgWrite, fm.prog_write_payload(0x0A5, [0x00A5, 0x25A5]),
                      expect=fm.StatusAck)
    await env.command(fm.CmdProgRead, fm.prog_read_payload(0x0A5, 2), expect=fm.StatusAck)
    await env.expect_silence(bits=40)
    await env.check_state(stack=False)
    cover.hit("CRC-1", "len_over_34")
    cover.hit("FRM-5", "sof_in_payload", "non_sof_between_frames")


@cocotb.test()
async def test_nak_bad_argument(dut):
    env = await started_env(dut, seed=104)
    await seed_state(env)
    register_end = fm.DbgRegBase + fm.DBG_REG_LAST
    bad_reads = [
        (0x0000, 0), (0x0000, 33), (RAM_SIZE, 1), (RAM_SIZE - 1, 2), (0x0FFF, 1),
        (fm.DbgRegBase - 1, 2), (register_end, 2), (register_end + 1, 1), (0xFFFF, 1),
        (REG(0x10), 32), (REG(0x06), 32),
    ]
    for address, count in bad_reads:
        await env.command(fm.CmdRegRead, fm.reg_read_payload(address, count),
                          expect=fm.NakBadArgument)

    bad_writes = [(RAM_SIZE, 0x00), (0x0FFF, 0x00), (register_end + 1, 0), (0x8000, 0)]
    bad_writes += [(REG(index), 0) for index in (fm.DbgRegFaultCode, fm.DbgRegFaultPcL,
                                                  fm.DbgRegFaultPcH, fm.DbgRegHaltCause)]
    bad_writes += [(REG(fm.DbgRegParityInject), 2), (REG(fm.DbgRegBp0H), 8),
                   (REG(fm.DbgRegBp1H), 0xFF), (REG(fm.DbgRegBpEnable), 4)]
    bad_writes += [(REG(fm.DbgRegBank), 0x20), (REG(fm.DbgRegPch), 8), (REG(fm.DbgRegSp), 9),
                   (REG(fm.DbgRegSp), 0x80), (REG(fm.DbgRegIntRegH), 8), (REG(fm.DbgRegIntEn), 2),
                   (REG(fm.DbgRegStackFirst + 1), 8), (REG(fm.DbgRegStackLast), 0xFF)]
    for address, data in bad_writes:
        await env.command(fm.CmdRegWrite, fm.reg_write_payload(address, data),
                          expect=fm.NakBadArgument)

    # Program load: past the end, or any word over 14 bits (even after good words).
    bad_loads = [(0x7FF, [0x0000, 0x0000]), (0x7F1, [0x0001] * 16), (0x800, [0x0000]),
                 (0xFFFF, [0x0000]), (0x100, [0x4000]), (0x100, [0x1111] * 15 + [0x8000])]
    for address, words in bad_loads:
        await env.command(fm.CmdProgWrite, fm.prog_write_payload(address, words),
                          expect=fm.NakBadArgument)
    for address, count in ((0x000, 0), (0x000, 17), (0x7FF, 2), (0x7F1, 16), (0xFFFF, 1)):
        await env.command(fm.CmdProgRead, fm.prog_read_payload(address, count),
                          expect=fm.NakBadArgument)

    for index in (0, 21, 32):
        await env.command(fm.CmdMmioRead, bytes([index]), expect=fm.NakBadArgument)
        await env.command(fm.CmdMmioWrite, bytes([index, 0x42]), expect=fm.NakBadArgument)
    await env.check_state(stack=False)
    cover.hit("CMD-2", "beyond_limit")


@cocotb.test()
async def test_nak_core_running_and_faulted(dut):
    env = await started_env(dut, seed=105)
    await seed_state(env)
    model = env.model

    # Running (jump to itself): program load, poke, program read and STEP are refused,
    # argument errors still come first; peeks and MMIO work.
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdProgWrite, fm.prog_write_payload(0x040, [0x0123, 0x0456]),
                      expect=fm.NakCoreRunning)
    await env.command(fm.CmdProgRead, fm.prog_read_payload(0x040, 2), expect=fm.NakCoreRunning)
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(0x10, 0x01), expect=fm.NakCoreRunning)
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(REG(fm.DbgRegW), 0x01),
                      expect=fm.NakCoreRunning)
    await env.command(fm.CmdStep, expect=fm.NakCoreRunning)
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(REG(fm.DbgRegSp), 9),
                      expect=fm.NakBadArgument)
    await env.command(fm.CmdProgWrite, fm.prog_write_payload(0x040, [0x4000]),
                      expect=fm.NakBadArgument)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(0x00, 32), expect=fm.StatusAck)
    await env.command(fm.CmdMmioWrite, bytes([fm.SfrMmioFirst + 3, 0x99]), expect=fm.StatusAck)
    await env.check_state(registers=False)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)

    # A fault by an undefined opcode reached by STEP, then RUN and STEP refused.
    env.load_program([fm.InsnNop, 0x0001], base=0x400)
    await set_pc(env, 0x400)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    await env.command(fm.CmdStep, expect=fm.StatusAck)  # the faulting step still ACKs with PC
    assert model.faulted and model.core.fault_pc == 0x401
    assert int(dut.fault_code.value) == fm.FAULT_UNDEFINED_OPCODE
    await env.command(fm.CmdStatus, expect=fm.StatusAck)
    await env.command(fm.CmdRun, expect=fm.NakCoreFaulted)
    await env.command(fm.CmdStep, expect=fm.NakCoreFaulted)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    await env.command(fm.CmdInfo, expect=fm.StatusAck)
    await env.check_state(registers=False)
    # Peeks, pokes and program loads still work on the faulted (halted) core.
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(0x7F, 0x18), expect=fm.StatusAck)
    await env.command(fm.CmdProgWrite, fm.prog_write_payload(0x402, [0x0000]),
                      expect=fm.StatusAck)
    await env.check_state(registers=False)

    # RESET_CORE clears the fault; a fault reached by RUN (0x3B00..0x3BFF is undefined too).
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    assert int(dut.core_faulted.value) == 0
    env.load_program([fm.InsnNop, fm.InsnNop, 0x3B5A], base=0x000)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdStatus, expect=fm.StatusAck)
    assert model.core.fault_pc == 0x002
    await env.command(fm.CmdRun, expect=fm.NakCoreFaulted)
    await env.check_state(registers=False)
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await env.check_state(stack=False)


@cocotb.test()
async def test_nak_busy(dut):
    env = await started_env(dut, seed=106)
    await seed_state(env)
    model = env.model

    # A long read, then a poke that completes while the read's response is still going out.
    read = fm.request(fm.CmdRegRead, env.next_seq(), fm.reg_read_payload(0x00, 32))
    poke_frame = fm.request(fm.CmdRegWrite, env.next_seq(), fm.reg_write_payload(0x00, 0x5A))
    expected_read = model.execute(read)
    await env.send(read + poke_frame)
    first = await env.receive()
    assert fm.response_matches(expected_read, first), f"expected {expected_read}, got {first}"
    second = await env.receive()
    assert second == fm.Response(fm.NakBusy, poke_frame[2]), f"expected busy NAK, got {second}"
    await env.expect_silence()
    await env.check_state(registers=False)

    # A frame-level NAK while a response is owed is answered busy too, with its SEQ.
    read = fm.request(fm.CmdRegRead, env.next_seq(), fm.reg_read_payload(0x40, 32))
    bad = fm.request(fm.CmdRegWrite, env.next_seq(), fm.reg_write_payload(0x01, 0x11), crc_xor=8)
    expected_read = model.execute(read)
    await env.send(read + bad)
    first = await env.receive()
    assert fm.response_matches(expected_read, first), f"expected {expected_read}, got {first}"
    second = await env.receive()
    assert second == fm.Response(fm.NakBusy, bad[2]), f"expected busy NAK, got {second}"
    await env.expect_silence()

    # A third frame completing while the busy NAK is owed is dropped without effect.
    read = fm.request(fm.CmdRegRead, env.next_seq(), fm.reg_read_payload(0x20, 32))
    poke_frame = fm.request(fm.CmdRegWrite, env.next_seq(), fm.reg_write_payload(0x10, 0xA5))
    mmio = fm.request(fm.CmdMmioWrite, env.next_seq(), bytes([fm.SfrMmioFirst + 1, 0xEE]))
    expected_read = model.execute(read)
    await env.send(read + poke_frame + mmio)
    first = await env.receive()
    assert fm.response_matches(expected_read, first), f"expected {expected_read}, got {first}"
    second = await env.receive()
    assert second == fm.Response(fm.NakBusy, poke_frame[2]), f"expected busy NAK, got {second}"
    await env.expect_silence()
    await env.check_state(stack=False)

    # Back to normal: the dropped MMIO_WRITE sent again executes.
    await env.frame(mmio, expect=fm.StatusAck)
    await env.check_state(registers=False)
    cover.hit("FRM-4", "busy_owed", "second_dropped")


# ---------------------------------------------------------------------------
# Retransmission
# ---------------------------------------------------------------------------
async def resend_identical(env, frame, original):
    again = await env.transact(frame)
    assert again is not None and again.frame() == original.frame(), (
        f"retransmission answered {again}, first answer {original}")
    cover.hit("FRM-3", fm.COMMAND_NAMES[frame[1]])


@cocotb.test()
async def test_retransmission(dut):
    """Each state-changing command sent twice with the same SEQ and CRC: executed once, the
    stored response resent in full. Between the two, something changes the state behind
    the host's back, so that a second execution would show."""
    env = await started_env(dut, seed=107)
    await seed_state(env)
    model = env.model

    # REG_WRITE of INTCON; an IRQ edge sets IF0 afterwards; the retransmission must not
    # clear it again. A bad-CRC frame in between is not an executed frame.
    frame = fm.request(fm.CmdRegWrite, env.next_seq(),
                       fm.reg_write_payload(REG(fm.DbgRegIntcon), 0))
    original = await env.frame(frame, expect=fm.StatusAck)
    await pulse_irq(env, 0)
    model.core.intcon |= 1 << fm.IntconIfLsb
    await env.command(fm.CmdRegRead, fm.reg_read_payload(REG(fm.DbgRegIntcon), 1), crc_xor=4,
                      expect=fm.NakBadCrc)
    await resend_identical(env, frame, original)
    await env.check_state(registers=False)

    # REG_WRITE of RAM; the byte is changed behind the host's back, then the frame repeated.
    frame = fm.request(fm.CmdRegWrite, env.next_seq(), fm.reg_write_payload(0x45, 0x12))
    original = await env.frame(frame, expect=fm.StatusAck)
    env.deposit_ram(0x45, 0x34)
    await ClockCycles(dut.clk, 2)
    assert env.ram_contents()[0x45] == 0x34, "test could not change the RAM byte"
    model.ram[0x45] = 0x34
    await resend_identical(env, frame, original)
    await env.check_state(registers=False)

    # A read sent twice may run again: the answer is the stored one or a fresh read.
    frame = fm.request(fm.CmdRegRead, env.next_seq(), fm.reg_read_payload(0x44, 4))
    original = await env.frame(frame, expect=fm.StatusAck)
    env.deposit_ram(0x46, 0xE1)
    model.ram[0x46] = 0xE1
    fresh = model.execute(frame)
    again = await env.transact(frame)
    assert again is not None and (again.frame() == original.frame()
                                  or fm.response_matches(fresh, again)), (
        f"repeated read answered {again}: neither {original} nor {fresh}")

    # PROG_WRITE; the memory model is changed, then the frame repeated.
    frame = fm.request(fm.CmdProgWrite, env.next_seq(),
                       fm.prog_write_payload(0x500, [0x1ABC, 0x0123]))
    original = await env.frame(frame, expect=fm.StatusAck)
    env.load_program([0x2222], base=0x500)
    await resend_identical(env, frame, original)
    await env.check_state(registers=False)

    # STEP through NOPs: the repeated STEP answers the stored PC and does not step again.
    env.load_program([fm.InsnNop, fm.InsnNop, fm.InsnNop], base=0x600)
    await set_pc(env, 0x600)
    frame = fm.request(fm.CmdStep, env.next_seq())
    original = await env.frame(frame, expect=fm.StatusAck)
    assert original.payload == b"\x06\x01"
    await resend_identical(env, frame, original)
    await env.command(fm.CmdStatus, expect=fm.StatusAck)  # PC still 0x601

    # MMIO_WRITE; the field port writes the register, then the frame repeated.
    frame = fm.request(fm.CmdMmioWrite, env.next_seq(), bytes([25, 0x77]))
    original = await env.frame(frame, expect=fm.StatusAck)
    await FallingEdge(dut.clk)
    dut.field_wr_addr.value = 25
    dut.field_wr_data.value = 0x55
    dut.field_wr_strobe.value = 1
    await FallingEdge(dut.clk)
    dut.field_wr_strobe.value = 0
    await ClockCycles(dut.clk, 2)
    model.mmio[25 - fm.SfrMmioFirst] = 0x55
    await resend_identical(env, frame, original)
    await env.check_state(registers=False)
    # The same content with a new SEQ is a new frame and runs.
    await env.command(fm.CmdMmioWrite, bytes([25, 0x77]), expect=fm.StatusAck)
    await env.check_state(registers=False)

    # RESET_CORE; an IRQ edge then sets IF1 (edges set IF while halted); the repeated reset
    # must not clear it.
    await poke(env, REG(fm.DbgRegW), 0x3C)
    frame = fm.request(fm.CmdResetCore, env.next_seq())
    original = await env.frame(frame, expect=fm.StatusAck)
    await pulse_irq(env, 1)
    model.core.intcon |= 1 << (fm.IntconIfLsb + 1)
    await resend_identical(env, frame, original)
    await env.check_state(registers=False)
    await poke(env, REG(fm.DbgRegIntcon), 0)

    # RUN into a fault: a second RUN would be refused (core faulted), the repeat gets the
    # stored ACK. Then RESET_CORE, RUN into a jump to itself, HALT with its PC, repeated.
    env.load_program([fm.InsnNop, fm.InsnNop, 0x0002], base=0x000)
    frame = fm.request(fm.CmdRun, env.next_seq())
    original = await env.frame(frame, expect=fm.StatusAck)
    assert model.faulted
    await resend_identical(env, frame, original)
    await env.check_state(registers=False)
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    env.load_program([fm.InsnNop, fm.goto(0x001)], base=0x000)
    run = fm.request(fm.CmdRun, env.next_seq())
    await env.frame(run, expect=fm.StatusAck)
    frame = fm.request(fm.CmdHalt, env.next_seq())
    original = await env.frame(frame, expect=fm.StatusAck)
    await resend_identical(env, frame, original)
    assert int(dut.core_halted.value) == 1
    # The RUN is no longer the last executed frame: sent again, it runs.
    await env.frame(run, expect=fm.StatusAck)
    assert int(dut.core_running.value) == 1
    await env.command(fm.CmdHalt, expect=fm.StatusAck)

    # A pin reset forgets the last frame: the same REG_WRITE of PCL runs again after it.
    frame = fm.request(fm.CmdRegWrite, env.next_seq(),
                       fm.reg_write_payload(REG(fm.DbgRegPcl), 0x33))
    await env.frame(frame, expect=fm.StatusAck)
    await env.pin_reset_keep_model()
    await env.frame(frame, expect=fm.StatusAck)
    assert model.core.pc == 0x033
    await env.check_state()


@cocotb.test()
async def test_read_ends_retransmission(dut):
    """A read executed with ACK is the last frame too: a STEP sent again with its SEQ and CRC
    after a read of RAM, of a core register, of STATUS, INFO, program memory or MMIO is
    no retransmission and steps again, answering the new PC."""
    env = await started_env(dut, seed=113)
    env.load_program([fm.InsnNop] * 8, base=0x600)
    await set_pc(env, 0x600)
    reads = ((fm.CmdRegRead, fm.reg_read_payload(0x45, 2)),
             (fm.CmdRegRead, fm.reg_read_payload(RAM_SIZE - 1, 1)),
             (fm.CmdRegRead, fm.reg_read_payload(REG(fm.DbgRegW), 1)),
             (fm.CmdStatus, b""),
             (fm.CmdInfo, b""),
             (fm.CmdProgRead, fm.prog_read_payload(0x600, 1)),
             (fm.CmdMmioRead, bytes([fm.SfrMmioFirst])))
    step = fm.request(fm.CmdStep, env.next_seq())
    answer = await env.frame(step, expect=fm.StatusAck)
    assert answer.payload == b"\x06\x01", f"first STEP answered {answer}"
    for count, (command, payload) in enumerate(reads, 2):
        await env.command(command, payload, expect=fm.StatusAck)
        answer = await env.frame(step, expect=fm.StatusAck)
        assert answer.payload == (0x600 + count).to_bytes(2, "big"), (
            f"STEP sent again after {fm.COMMAND_NAMES[command]} answered {answer}")
    # Right after the last step it is the last frame again: sent once more, not executed.
    await resend_identical(env, step, answer)
    await env.check_state(registers=False)


# ---------------------------------------------------------------------------
# Pin reset in the middle of a frame and of a character
# ---------------------------------------------------------------------------
async def collect_after_reset(env, bits):
    """Responses within the given bit times after a pin reset."""
    responses = []
    deadline = now_ps() + bits * env.bit_ps
    while now_ps() < deadline:
        response = await env.receive(deadline - now_ps())
        if response is not None:
            responses.append(response)
    return responses


async def clean_operation(env, trial):
    await env.command(fm.CmdInfo, expect=fm.StatusAck)
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(0x11, trial), expect=fm.StatusAck)
    await env.command(fm.CmdMmioWrite, bytes([fm.SfrMmioLast, trial]), expect=fm.StatusAck)
    await env.check_state(registers=False)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """The pin reset while a frame is on the line: held until the line is idle (no response
    at all), or released in the middle of a character (at most one garbled byte or line
    error: nothing, or one line-error NAK with SEQ 0). Program memory keeps its contents,
    the RAM initialization clears the RAM, the core and MMIO are reset, and the next frames
    work."""
    env = await started_env(dut, seed=109)
    rng = env.rng
    await seed_state(env)
    for trial in range(4):
        mid_character = trial % 2 == 1
        await env.command(fm.CmdMmioWrite, bytes([fm.SfrMmioFirst, 0x40 + trial]))
        frame = rng.choice([
            fm.request(fm.CmdRegWrite, env.next_seq(), fm.reg_write_payload(0x10, 0xEE)),
            fm.request(fm.CmdMmioWrite, env.next_seq(), bytes([fm.SfrMmioFirst, 0xEE])),
            fm.request(fm.CmdProgWrite, env.next_seq(), fm.prog_write_payload(0x10, [0x3FFF] * 8)),
        ])
        character = rng.randrange(len(frame) - 1)
        cut_ps = int((10 * character + rng.uniform(0.5, 8.5)) * env.bit_ps)
        env.source.write_nowait(frame)
        await Timer(cut_ps, unit="ps")
        dut.rst_n.value = 0
        env.source.clear()
        if mid_character:
            await ClockCycles(dut.clk, 10)
            dut.rst_n.value = 1
            await env.source.wait()
        else:
            await env.source.wait()  # the character on the line finishes; the line is idle
            await ClockCycles(dut.clk, 20 + trial)
            dut.rst_n.value = 1
        await ClockCycles(dut.clk, 10)
        env.model.pin_reset()
        responses = await collect_after_reset(
            env, fm.InterByteTimeoutBits + fm.IdleGapBits + 120)
        if mid_character:
            assert len(responses) <= 1 and all(
                response.status in LINE_ERROR_NAKS and response.seq == 0 and not response.payload
                for response in responses), f"after a reset in a character: {responses}"
        else:
            assert not responses, f"responses after a reset between characters: {responses}"
        await env.check_state()
        await clean_operation(env, trial)


# ---------------------------------------------------------------------------
# Halt latency of the HALT command
# ---------------------------------------------------------------------------
async def timed_halt(env):
    """Send HALT to the running core; return (command latency, halt latency, phase name):
    clocks from the CRC_LO beat on rx_bytes to dbg.halt_req, clocks from dbg.halt_req to
    core_halted, and the core phase in the clock of the request."""
    dut = env.dut
    top = env.top
    valid, ready = top.rx_bytes.valid, top.rx_bytes.ready
    halt_req = top.dbg.halt_req
    phase = top.u_core.phase_bus.phase
    frame = fm.request(fm.CmdHalt, env.next_seq())
    expected = env.model.execute(frame)
    beats = []

    async def watch_beats():
        while True:
            await RisingEdge(valid)
            await ReadOnly()
            if int(ready.value):
                beats.append(now_ps())

    watcher = cocotb.start_soon(watch_beats())
    sender = cocotb.start_soon(env.send(frame))
    request_edge = RisingEdge(halt_req)
    fired = await First(request_edge, Timer((len(frame) + 2) * 10 * env.bit_ps, unit="ps"))
    assert fired is request_edge, "HALT frame raised no dbg.halt_req"
    request_ps = now_ps()
    await ReadOnly()
    request_phase = PHASE_NAMES.get(int(phase.value), f"phase {int(phase.value):#x}")
    watcher.cancel()
    assert len(beats) == len(frame), f"{len(beats)} beats for a frame of {len(frame)} bytes"
    halted_edge = RisingEdge(dut.core_halted)
    fired = await First(halted_edge, Timer(40 * CLOCK_PS, unit="ps"))
    assert fired is halted_edge, "the core did not halt"
    halted_ps = now_ps()
    assert int(dut.uart_txd.value) == 1 and not env.sink.active, "HALT answered before halted"
    await sender
    response = await env.receive()
    assert fm.response_matches(expected, response), f"HALT: expected {expected}, got {response}"
    command_clocks = round((request_ps - beats[-1]) / CLOCK_PS)
    halt_clocks = round((halted_ps - request_ps) / CLOCK_PS)
    return command_clocks, halt_clocks, request_phase


@cocotb.test()
async def test_halt_latency(dut):
    """HALT frames to a running core, their start shifted by one baud tick at a time so that
    (with a BAUD_DIV not a multiple of 4) the request meets every phase. Targets: CRC_LO beat
    to dbg.halt_req <= 2 clocks, dbg.halt_req to core_halted <= 4 clocks."""
    env = await started_env(dut, seed=112)
    env.load_program([fm.InsnNop, fm.goto(0x123)], base=0x122)
    await set_pc(env, 0x122)
    command_latency = []
    halt_latency = []
    phases = set()
    # With BAUD_DIV a multiple of 4 every frame meets the same phase: four frames do.
    for shift in range(12 if BAUD_DIV % 4 else 4):
        await env.command(fm.CmdRun, expect=fm.StatusAck)
        if shift:
            await Timer(shift * BAUD_DIV * CLOCK_PS, unit="ps")
        command_clocks, halt_clocks, request_phase = await timed_halt(env)
        dut._log.info("HALT: beat to request %d clocks, request (%s) to halted %d clocks",
                      command_clocks, request_phase, halt_clocks)
        command_latency.append(command_clocks)
        halt_latency.append(halt_clocks)
        phases.add(request_phase)
    await env.check_state(registers=False)
    covered = ",".join(sorted(phases))
    print(f"FIGURE command latency, frame end to halt request: max {max(command_latency)} "
          f"clocks (limit {COMMAND_LATENCY_LIMIT}) over {len(command_latency)} HALT frames, "
          f"request phases {covered}, BAUD_DIV {BAUD_DIV}")
    print(f"FIGURE halt latency, request to halted (HALT frames): max {max(halt_latency)} "
          f"clocks (limit {HALT_LATENCY_LIMIT}) over {len(halt_latency)} HALT frames, "
          f"request phases {covered}, BAUD_DIV {BAUD_DIV}")
    assert max(command_latency) <= COMMAND_LATENCY_LIMIT, f"command latency {command_latency}"
    assert max(halt_latency) <= HALT_LATENCY_LIMIT, f"halt latency {halt_latency}"
    if BAUD_DIV % 4:
        assert phases == set(PHASE_NAMES.values()), f"request phases reached: {covered}"
