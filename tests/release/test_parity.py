"""Data RAM parity through the protocol, against the frame and ISA models: a byte corrupted
with the one-shot inversion (DbgRegParityInject, then a host REG_WRITE or a core write) and
read by every instruction that uses a file register byte (byte ops with d = 0 and 1, bit
ops and skips, INDF): fault FAULT_RAM_PARITY, PC latched, nothing executed; MOVWF and CLRF
overwrite a bad byte with good parity; a squashed slot reads nothing; a host REG_READ range
with a bad byte answers NakRamParity with no data; the arm cleared by RESET_CORE, kept by a
faulting instruction, not taken by an SFR write; random instruction streams over RAM with
bad bytes planted through the protocol. The whole state is read back after each case (RAM
bytes and their parity bits directly, registers, STATUS with the halt cause)."""

import cocotb
from model import frame_model as fm
from model.assembler import BIT_OPS, BYTE_OPS
from release_env import (RAM_BANKS, RAM_SIZE, REG, expect_cause, load_source, poke,
                         read_registers, set_pc, started_env)
from random_program import generate  # on the path that release_env sets

SFR_BANK = 16  # MOVLB value that maps the SFR file (INDF reaches RAM banks 0 and 1)
INDF = fm.SfrIndf & 0xF
FSR = fm.SfrFsr & 0xF
CASE_PC = 0x200
RANDOM_STREAMS = 16
STREAM_INSTRUCTIONS = 60
BAD_BYTES_IN_USE = 4  # among the rows the streams use most (0x20..0x2F of each bank)
BAD_BYTES_ANYWHERE = 4


async def arm(env):
    await poke(env, REG(fm.DbgRegParityInject), 1)


async def corrupt_by_host(env, address, value):
    await arm(env)
    await poke(env, address, value)
    assert address in env.model.ram_bad_parity


async def corrupt_by_core(env, address, value):
    """MOVWF from the instruction before the case address, after the arm."""
    load_source(env, f"ORG {CASE_PC - 1:#x}\nMOVWF {address:#x}")
    await poke(env, REG(fm.DbgRegW), value)
    await arm(env)
    await set_pc(env, CASE_PC - 1)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert address in env.model.ram_bad_parity and env.model.core.pc == CASE_PC


async def expect_parity_fault(env, fault_pc, where):
    model = env.model
    assert model.faulted and model.core.fault_code == fm.FAULT_RAM_PARITY, (
        f"{where}: model fault {model.core.fault_code}")
    assert model.core.fault_pc == fault_pc and model.core.pc == fault_pc, where
    assert int(env.dut.fault_code.value) == fm.FAULT_RAM_PARITY, (
        f"{where}: fault_code pin {int(env.dut.fault_code.value)}")
    await env.check_state(stack=False)
    await expect_cause(env, fm.HALT_CAUSE_FAULT)


def reading_cases(rng):
    """(source line at CASE_PC, BANK, FSR, address of the byte read) for every class."""
    cases = []
    for index, mnemonic in enumerate(BYTE_OPS):
        address = 0x20 + index
        cases.append((f"{mnemonic} {address:#x}, {'FW'[index % 2]}", 0, 0, address))
    for index, mnemonic in enumerate(BIT_OPS):
        address = 0x40 + index
        cases.append((f"{mnemonic} {address:#x}, {rng.randrange(8)}", 0, 0, address))
    for index, mnemonic in enumerate(("MOVF", "INCFSZ", "BSF", "BTFSS")):
        address = 0x50 + index
        operand = f"{INDF:#x}, {'W' if index % 2 else 'F'}" if index < 2 else f"{INDF:#x}, 2"
        cases.append((f"{mnemonic} {operand}", SFR_BANK, address, address))
    # Bank 1 through INDF: FSR[7] = 1 selects it with BANK 16.
    cases.append((f"ADDWF {INDF:#x}, F", SFR_BANK, 0xC4, 0xC4))
    return cases


@cocotb.test()
async def test_each_reading_class_faults(dut):
    env = await started_env(dut, seed=11)
    rng = env.rng
    for number, (line, bank, fsr, address) in enumerate(reading_cases(rng)):
        await env.command(fm.CmdResetCore, expect=fm.StatusAck)
        await poke(env, REG(fm.DbgRegW), rng.randrange(256))
        await poke(env, REG(fm.DbgRegStatus), rng.randrange(256) & 0x3F)
        value = rng.randrange(256)
        # Host and core writes take turns to plant the bad byte; INDF cases by the host.
        if bank or number % 2 == 0:
            await corrupt_by_host(env, address, value)
            await set_pc(env, CASE_PC)
        else:
            await corrupt_by_core(env, address, value)
        await poke(env, REG(fm.DbgRegBank), bank)
        await poke(env, REG(fm.DbgRegFsr), fsr)
        load_source(env, f"ORG {CASE_PC:#x}\n{line}")
        await env.command(fm.CmdStep, expect=fm.StatusAck)
        await expect_parity_fault(env, CASE_PC, line)
    # Reached by RUN: the instructions before run, the reading one faults.
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await corrupt_by_host(env, 0x66, 0x81)
    symbols = load_source(env, """
            ORG     0x210
    START:  MOVLW   0x05
            MOVWF   0x67
    READ:   SUBWF   0x66, F
    DONE:   GOTO    DONE
    """)
    await set_pc(env, symbols["START"])
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await expect_parity_fault(env, symbols["READ"], "SUBWF reached by RUN")
    await env.command(fm.CmdRun, expect=fm.NakCoreFaulted)
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await env.check_state()


@cocotb.test()
async def test_overwrite_and_squashed_read(dut):
    """MOVWF and CLRF write a bad byte without reading it: no fault, good parity, and a read
    afterwards works. A bad byte in a squashed slot is not read."""
    env = await started_env(dut, seed=12)
    model = env.model
    await corrupt_by_host(env, 0x30, 0x11)
    await corrupt_by_host(env, 0x31, 0x22)
    await corrupt_by_host(env, 0x32, 0x33)
    await poke(env, 0x33, 0x01)  # a good byte with bit 0 set
    symbols = load_source(env, """
            ORG     0x220
    START:  MOVLW   0x77
            MOVWF   0x30            ; bad byte overwritten, not read
            MOVF    0x30, W
            CLRF    0x31            ; bad byte cleared, not read
            INCF    0x31, F
            BTFSS   0x33, 0         ; bit set: the next slot is squashed
            MOVF    0x32, W         ; bad byte, never read
            NOP
    DONE:   GOTO    DONE
    """)
    await set_pc(env, symbols["START"])
    for _ in range(5):
        await env.command(fm.CmdStep, expect=fm.StatusAck)
        assert not model.faulted
    assert not {0x30, 0x31} & model.ram_bad_parity and 0x32 in model.ram_bad_parity
    await env.command(fm.CmdRegRead, fm.reg_read_payload(0x30, 2), expect=fm.StatusAck)
    await expect_cause(env, fm.HALT_CAUSE_STEP)
    # RUN through the skip: the squashed slot holds the read of the bad byte.
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    assert not model.faulted and model.core.pc == symbols["DONE"]
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    await env.check_state(stack=False)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(0x32, 1), expect=fm.NakRamParity)


@cocotb.test()
async def test_host_read_range_with_bad_byte(dut):
    """A REG_READ range with a bad byte in the middle: NakRamParity, LEN 0, the byte keeps
    its bad parity; halted and running; ranges beside it read normally."""
    env = await started_env(dut, seed=13)
    rng = env.rng
    for address in range(0x40, 0x50):
        await poke(env, address, rng.randrange(256))
    await corrupt_by_host(env, 0x48, 0xA5)
    for address, count in ((0x40, 16), (0x48, 1), (0x47, 2), (0x30, 32)):
        response = await env.command(fm.CmdRegRead, fm.reg_read_payload(address, count),
                                     expect=fm.NakRamParity)
        assert response.payload == b"", f"NakRamParity with data {response.payload.hex()}"
    for address, count in ((0x40, 8), (0x49, 7), (0x00, 32)):
        await env.command(fm.CmdRegRead, fm.reg_read_payload(address, count),
                          expect=fm.StatusAck)
    await env.check_state()
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(0x41, 16), expect=fm.NakRamParity)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(0x49, 16), expect=fm.StatusAck)
    await env.check_state(registers=False)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    await env.check_state()


@cocotb.test()
async def test_inversion_arm(dut):
    """The arm reads back 1; RESET_CORE disarms it (the next host write has good parity);
    writing 0 disarms it; a faulting instruction leaves it armed; a core write to an SFR
    does not take it, the next RAM write does; it is refused while running."""
    env = await started_env(dut, seed=14)
    model = env.model
    await arm(env)
    assert (await read_registers(env, fm.DbgRegParityInject, 1)) == b"\x01"
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    assert (await read_registers(env, fm.DbgRegParityInject, 1)) == b"\x00"
    await poke(env, 0x70, 0x3C)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(0x70, 1), expect=fm.StatusAck)
    await arm(env)
    await poke(env, REG(fm.DbgRegParityInject), 0)
    await poke(env, 0x71, 0x3D)
    await env.check_state(stack=False)

    # A faulting instruction writes nothing and keeps the arm.
    load_source(env, "ORG 0x240\nDW 0x3BFF")
    await set_pc(env, 0x240)
    await arm(env)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert model.core.fault_code == fm.FAULT_UNDEFINED_OPCODE
    assert (await read_registers(env, fm.DbgRegParityInject, 1)) == b"\x01"
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)

    # An SFR write does not take the arm; the next RAM write does.
    symbols = load_source(env, f"""
            ORG     0x250
    START:  MOVLW   0x30
            MOVLB   {SFR_BANK}
            MOVWF   {FSR:#x}           ; FSR <- 0x30 (an SFR write)
            MOVLB   0
            MOVWF   0x30            ; the armed RAM write
    DONE:   GOTO    DONE
    """)
    await set_pc(env, symbols["START"])
    await arm(env)
    for _ in range(4):
        await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert model.core.parity_inject == 1
    assert (await read_registers(env, fm.DbgRegParityInject, 1)) == b"\x01"
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert model.core.parity_inject == 0 and 0x30 in model.ram_bad_parity
    await env.check_state(stack=False)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(0x30, 1), expect=fm.NakRamParity)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(REG(fm.DbgRegParityInject), 1),
                      expect=fm.NakCoreRunning)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    await env.check_state()


@cocotb.test()
async def test_random_streams_over_bad_bytes(dut):
    """Random instruction streams (the core benches' generator, planned on the RAM as the
    initialization leaves it) after a block reset, with some RAM bytes rewritten to 0 with
    bad parity through the protocol. RUN: the core faults (FAULT_RAM_PARITY) at the first
    instruction that uses a bad byte, or runs to the stream's end where a core write
    repaired the byte or nothing read it. Both outcomes, fault and end, must occur;
    everything against the model."""
    env = await started_env(dut, seed=15)
    rng = env.rng
    model = env.model
    busy_rows = [bank * fm.RamBankRows + row for bank in range(RAM_BANKS)
                 for row in range(0x20, 0x30)]
    faults = 0
    repaired = 0
    for stream in range(RANDOM_STREAMS):
        await env.pin_reset_keep_model()
        image, _slots = generate(rng, bytes(RAM_SIZE), RAM_BANKS, STREAM_INSTRUCTIONS)
        env.load_program(image)
        bad = (set(rng.sample(busy_rows, BAD_BYTES_IN_USE))
               | set(rng.sample(range(RAM_SIZE), BAD_BYTES_ANYWHERE)))
        for address in sorted(bad):
            await corrupt_by_host(env, address, 0x00)
        await env.command(fm.CmdRun, expect=fm.StatusAck)
        if model.faulted:
            assert model.core.fault_code == fm.FAULT_RAM_PARITY, f"stream {stream}"
            faults += 1
        else:
            await env.command(fm.CmdHalt, expect=fm.StatusAck)
        repaired += len(bad - model.ram_bad_parity)
        await env.check_state(stack=False)
    dut._log.info("random streams over bad bytes: %d parity faults in %d streams, %d bad "
                  "bytes repaired by core writes", faults, RANDOM_STREAMS, repaired)
    assert 0 < faults < RANDOM_STREAMS, f"{faults} parity faults in {RANDOM_STREAMS} streams"
