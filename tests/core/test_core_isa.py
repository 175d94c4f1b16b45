"""Directed core tests at the top level: every instruction with both values of d and every
flag case, STATUS as destination, undefined encodings (also in squashed slots), stack and
RAM-range faults, INDF across banks, computed jumps, PC wrap, MOVLB and MMIO, each compared
with the instruction-set model slot by slot."""

import random

import cocotb

from core_harness import CoreBench, case_image, load_case, source_image
from model.isa_model import (BIT_C, BIT_DC, BIT_DE, BIT_N, BIT_OV, BIT_Z, FAULT_RAM_RANGE,
                             FAULT_RETFIE_OUTSIDE, FAULT_STACK_OVERFLOW,
                             FAULT_STACK_UNDERFLOW, FAULT_UNDEFINED_OPCODE, IsaModel,
                             add_flags, decode, package_mismatches, sub_flags)
from model.assembler import BYTE_OPS
from lib import cover

# The check vectors of the specification (Instruction set, Flags): (a, b, r, flags).
SPEC_ADD_VECTORS = [
    (0x7F, 0x01, 0x80, BIT_DC | BIT_N | BIT_OV),
    (0xFF, 0x01, 0x00, BIT_C | BIT_DC | BIT_Z),
    (0x45, 0x38, 0x7D, BIT_DE),
]
SPEC_SUB_VECTORS = [
    (0x10, 0x01, 0x0F, BIT_C | BIT_DE),
    (0x00, 0x01, 0xFF, BIT_N | BIT_DE),
    (0x80, 0x01, 0x7F, BIT_C | BIT_OV | BIT_DE),
    (0x42, 0x42, 0x00, BIT_C | BIT_DC | BIT_Z),
]
# Further hand-worked cases: carry and no carry, DC both ways, OV for both sign cases, DE for
# each nibble, Z.
ADD_CASES = SPEC_ADD_VECTORS + [
    (0x00, 0x00, 0x00, BIT_Z),
    (0x0F, 0x01, 0x10, BIT_DC),
    (0x80, 0x80, 0x00, BIT_C | BIT_Z | BIT_OV),
    (0x05, 0x05, 0x0A, BIT_DE),
    (0x50, 0x50, 0xA0, BIT_DE | BIT_N | BIT_OV),
    (0x99, 0x01, 0x9A, BIT_DE | BIT_N),
    (0x45, 0x54, 0x99, BIT_N | BIT_OV),
    (0x38, 0x19, 0x51, BIT_DC),
    (0xF0, 0x20, 0x10, BIT_C),
]
SUB_CASES = SPEC_SUB_VECTORS + [
    (0x05, 0x03, 0x02, BIT_C | BIT_DC),
    (0x03, 0x05, 0xFE, BIT_N | BIT_DE),
    (0x7F, 0xFF, 0x80, BIT_DC | BIT_N | BIT_OV),
    (0x99, 0x09, 0x90, BIT_C | BIT_DC | BIT_N),
    (0x20, 0x01, 0x1F, BIT_C | BIT_DE),
    (0xA0, 0x01, 0x9F, BIT_C | BIT_N | BIT_DE),
]
FLAG_PRESETS = (0x00, 0x3F)

# Undefined encodings: first and last code of each range and random codes inside.
UNDEFINED_RANGES = [(0x0001, 0x0007), (0x000A, 0x003F), (0x0060, 0x007F), (0x3B00, 0x3BFF)]


def undefined_codes():
    rng = random.Random(0x0BAD)
    codes = []
    for first, last in UNDEFINED_RANGES:
        codes += [first, last] + [rng.randint(first, last) for _ in range(3)]
    return sorted(set(codes))


def sfr_prolog():
    """BANK 16 (SFR file), FSR = 0x20: INDF is RAM 0x020, STATUS is f = 0x11."""
    return ["        MOVLB   16", "        MOVLW   0x20", "        MOVWF   0x15"]


def flag_program():
    """ADDWF (d = 0 and 1), ADDLW, SUBWF (d = 0 and 1) and SUBLW on every flag case, from both
    flag presets."""
    lines = sfr_prolog()
    for preset in FLAG_PRESETS:
        for first, second, _result, _flags in ADD_CASES:
            for destination in ("W", "F"):
                lines += [f"        MOVLW   {preset:#x}", "        MOVWF   0x11",
                          f"        MOVLW   {first:#x}", "        MOVWF   0x10",
                          f"        MOVLW   {second:#x}", f"        ADDWF   0x10, {destination}"]
            lines += [f"        MOVLW   {preset:#x}", "        MOVWF   0x11",
                      f"        MOVLW   {first:#x}", f"        ADDLW   {second:#x}"]
        for first, second, _result, _flags in SUB_CASES:
            for destination in ("W", "F"):
                lines += [f"        MOVLW   {preset:#x}", "        MOVWF   0x11",
                          f"        MOVLW   {first:#x}", "        MOVWF   0x10",
                          f"        MOVLW   {second:#x}", f"        SUBWF   0x10, {destination}"]
            lines += [f"        MOVLW   {preset:#x}", "        MOVWF   0x11",
                      f"        MOVLW   {second:#x}", f"        SUBLW   {first:#x}"]
    lines.append("done:   GOTO    done")
    return "\n".join(lines)


# Operand values for the byte-oriented sweep: zero and non-zero results for every operation.
BYTE_SWEEP_VALUES = [(0x00, 0x00), (0x01, 0x01), (0xFF, 0x01), (0x80, 0x7F), (0x5A, 0xA5),
                     (0x0F, 0xF0), (0x81, 0x00)]


def byte_sweep_program():
    """Every byte-oriented operation with d = 0 and d = 1 on RAM through INDF, with results
    zero and non-zero, each from a clear and from a full flag preset (C in both values for
    the rotates); a NOP after each skipping one fills the squashed slot. Then every bit
    operation on every bit, set and clear."""
    lines = sfr_prolog()
    for mnemonic in BYTE_OPS:
        for index, (file_value, w_value) in enumerate(BYTE_SWEEP_VALUES):
            for destination, preset in (("W", (0x00, 0x3F)[index & 1]),
                                        ("F", (0x3F, 0x00)[index & 1])):
                lines += [f"        MOVLW   {preset:#x}", "        MOVWF   0x11",
                          f"        MOVLW   {file_value:#x}", "        MOVWF   0x10",
                          f"        MOVLW   {w_value:#x}",
                          f"        {mnemonic:7s} 0x10, {destination}"]
                if mnemonic in ("DECFSZ", "INCFSZ"):
                    lines.append("        NOP")
    for value in (0x00, 0xFF, 0xA5):
        lines += [f"        MOVLW   {value:#x}", "        MOVWF   0x10"]
        for bit in range(8):
            lines += [f"        BTFSC   0x10, {bit}", "        NOP",
                      f"        BTFSS   0x10, {bit}", "        NOP",
                      f"        BSF     0x10, {bit}", f"        BTFSS   0x10, {bit}", "        NOP",
                      f"        BCF     0x10, {bit}", f"        BTFSC   0x10, {bit}", "        NOP"]
    lines += ["        CLRF    0x10", "        MOVLW   0x55", "        CLRW",
              "        MOVWF   0x10", "done:   GOTO    done"]
    return "\n".join(lines)


def literal_sweep_program():
    """Every literal instruction, don't-care bits set and clear, zero and non-zero results."""
    lines = sfr_prolog()
    literal_codes = [0x3000, 0x3100, 0x3200, 0x3300, 0x3800, 0x3900, 0x3A00, 0x3C00, 0x3D00,
                     0x3E00, 0x3F00]
    for code in literal_codes:
        for w_value, literal in ((0x00, 0x00), (0x5A, 0x5A), (0x0F, 0xF0), (0xFF, 0x01),
                                 (0x80, 0x80)):
            for preset in (0x00, 0x3F):
                lines += [f"        MOVLW   {preset:#x}", "        MOVWF   0x11",
                          f"        MOVLW   {w_value:#x}", f"        DW      {code | literal:#06x}"]
    lines.append("done:   GOTO    done")
    return "\n".join(lines)


def status_destination_program():
    """STATUS as the destination of every class: byte (with and without own flags), bit
    (bit 6 written 1), MOVWF and CLRF; with d = 0 the flags update normally."""
    lines = ["        MOVLB   16"]
    cases = [
        ("0x01", ["        DECF    0x11, F"]),  # the specification's example: 0x00
        ("0x00", ["        MOVLW   0xFF", "        ADDWF   0x11, F"]),
        ("0x3F", ["        MOVLW   0x01", "        SUBWF   0x11, F"]),
        ("0x00", ["        COMF    0x11, F"]),
        ("0x00", ["        INCF    0x11, F"]),
        ("0x81", ["        RRF     0x11, F"]),
        ("0x81", ["        RLF     0x11, F"]),
        ("0x12", ["        SWAPF   0x11, F"]),
        ("0x00", ["        DECFSZ  0x11, F", "        NOP"]),
        ("0xFF", ["        INCFSZ  0x11, F", "        NOP"]),
        ("0x04", ["        MOVF    0x11, F"]),
        ("0x00", ["        MOVLW   0x40", "        IORWF   0x11, F"]),
        ("0x00", ["        BSF     0x11, 6"]),
        ("0x3F", ["        BCF     0x11, 2"]),
        ("0x00", ["        BSF     0x11, 7"]),
        ("0x00", ["        MOVLW   0xFF", "        MOVWF   0x11"]),
        ("0x3F", ["        CLRF    0x11"]),
        ("0x3F", ["        MOVLW   0x01", "        ADDWF   0x11, W"]),
        ("0x00", ["        DECF    0x11, W"]),
    ]
    for preset, body in cases:
        lines += [f"        MOVLW   {preset}", "        MOVWF   0x11"] + body
    lines += ["        CLRF    0x11", "done:   GOTO    done"]
    return "\n".join(lines)


def ram_range_program(kind, bank, ram_banks):
    """One access of `kind` (direct/indf, read/write) to the last good bank, then one to
    `bank`."""
    last_good = ram_banks - 1
    lines = ["        MOVLW   0x3C"]
    for target in (last_good, bank):
        row = 0x7F if target == last_good else 0x00
        if kind.startswith("direct"):
            lines.append(f"        MOVLB   {target}")
            operand = f"{row:#x}"
        else:
            # INDF bank = {BANK[3:1], FSR[7]}
            lines += [f"        MOVLB   {16 | (target & 0xE)}",
                      f"        MOVLW   {(target & 1) << 7 | row:#x}", "        MOVWF   0x15"]
            operand = "0x10"
        lines.append(f"        MOVWF   {operand}" if kind.endswith("write")
                     else f"        MOVF    {operand}, W")
    lines.append("done:   GOTO    done")
    return "\n".join(lines)


def indf_all_banks_program(ram_banks):
    """INDF with every BANK 16..31 and FSR[7] = 0 and 1: a write, a read-modify-write and a
    direct read back where the bank is RAM; the first bank beyond RAM_BANKS faults."""
    lines = []
    for bank in range(16, 32):
        for upper in (0, 1):
            physical_bank = (bank & 0xE) | upper
            row = (bank * 5 + upper * 3) & 0x7F
            lines += [f"        MOVLB   {bank}", f"        MOVLW   {upper << 7 | row:#x}",
                      "        MOVWF   0x15", f"        MOVLW   {bank << 1 | upper:#x}",
                      "        MOVWF   0x10", "        INCF    0x10, F", "        MOVF    0x10, W"]
            if physical_bank < ram_banks:
                lines += [f"        MOVLB   {physical_bank}", f"        MOVF    {row:#x}, W"]
    lines.append("done:   GOTO    done")
    return "\n".join(lines)


def undefined_in_squashed_slots_program():
    """Each undefined range's first and last code in the squashed slot of a BTFSS, and two
    more in the squashed slot of a DECFSZ: no fault."""
    lines = ["        MOVLB   16", "        BSF     0x11, 0"]
    for first, last in UNDEFINED_RANGES:
        for code in (first, last):
            lines += ["        BTFSS   0x11, 0", f"        DW      {code:#06x}"]
    lines.append("        MOVLB   0")
    for code in (0x0001, 0x3BFF):
        lines += ["        MOVLW   1", "        MOVWF   0x30", "        DECFSZ  0x30, F",
                  f"        DW      {code:#06x}"]
    lines.append("done:   GOTO    done")
    return "\n".join(lines)


async def run_image(bench, image, name, expect_fault=None, max_slots=6000):
    model = await bench.reset_with_program(image)
    results = await bench.run_lockstep(model, max_slots=max_slots, name=name)
    last = results[-1]
    if expect_fault is None:
        assert last.kind == "retire" and model.at_self_loop(), f"{name}: did not reach its end"
    else:
        assert last.kind == "fault" and last.fault_code == expect_fault, \
            f"{name}: the model did not predict fault {expect_fault}: {last}"
    return model, results


async def run_case(bench, name, expect_fault=None):
    image, _symbols = case_image(name)
    return await run_image(bench, image, name, expect_fault)


async def run_source(bench, source, name, expect_fault=None, max_slots=6000):
    image, _symbols = source_image(source)
    return await run_image(bench, image, name, expect_fault, max_slots)


async def started(dut):
    bench = CoreBench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_flag_cases(dut):
    """The model's flags equal the specification's check vectors and the hand-worked cases;
    the core's equal the model's on ADDWF, ADDLW, SUBWF and SUBLW, d = 0 and 1, from both
    flag presets."""
    for first, second, result, flags in ADD_CASES:
        assert add_flags(first, second) == (result, flags), f"model add {first:#x}+{second:#x}"
    for first, second, result, flags in SUB_CASES:
        assert sub_flags(first, second) == (result, flags), f"model sub {first:#x}-{second:#x}"
    bench = await started(dut)
    await run_source(bench, flag_program(), "add_sub_flags")


@cocotb.test()
async def test_byte_and_bit_instruction_sweep(dut):
    bench = await started(dut)
    _model, results = await run_source(bench, byte_sweep_program(), "byte_bit_sweep",
                                       max_slots=12000)
    mnemonics = {decode(slot.word)[0] for slot in results if slot.kind == "retire"}
    assert set(BYTE_OPS) | {"BCF", "BSF", "BTFSC", "BTFSS", "CLRF", "CLRW"} <= mnemonics
    assert sum(1 for slot in results if slot.kind == "squash") >= 40


@cocotb.test()
async def test_literal_instruction_sweep(dut):
    bench = await started(dut)
    await run_source(bench, literal_sweep_program(), "literal_sweep")


@cocotb.test()
async def test_byte_oriented_instructions(dut):
    bench = await started(dut)
    await run_case(bench, "byte_ops")


@cocotb.test()
async def test_bit_instructions_and_skips(dut):
    bench = await started(dut)
    _model, results = await run_case(bench, "bit_skip")
    squashed = sum(1 for slot in results if slot.kind == "squash")
    assert squashed >= 6, f"only {squashed} skips taken"


@cocotb.test()
async def test_rotates_swap_and_flagless_instructions(dut):
    bench = await started(dut)
    await run_case(bench, "status_flags")


@cocotb.test()
async def test_status_as_destination(dut):
    """The written value wins over the flag update; bit 6 stays 0."""
    bench = await started(dut)
    image, _symbols = source_image(status_destination_program())
    # The specification's example, on the model alone: DECF STATUS,f with STATUS = 0x01.
    model = IsaModel(ram_banks=bench.ram_banks, program=image)
    for _ in range(4):
        model.step()
    assert model.status == 0x00, f"model: DECF STATUS,F left {model.status:#x}"
    model, results = await run_image(bench, image, "status_destination")
    status_writes = [slot.write[2] for slot in results if slot.write and slot.write[1] == 0x11
                     and not slot.write[0]]
    assert all(not value & 0x40 for value in status_writes) and len(status_writes) >= 30
    cover.hit("ISA-3", "each_class")


@cocotb.test()
async def test_call_return_eight_levels(dut):
    bench = await started(dut)
    model, _results = await run_case(bench, "call_return")
    assert model.ram[0x20] == 0x47


@cocotb.test()
async def test_defined_codes_next_to_undefined_ranges(dut):
    bench = await started(dut)
    await run_case(bench, "defined_neighbours")


@cocotb.test()
async def test_undefined_opcodes_fault(dut):
    """Every undefined class: FAULT_UNDEFINED_OPCODE, fault PC at the code, no effect."""
    bench = await started(dut)
    for code in undefined_codes():
        image, _symbols = case_image("undefined_opcode", UNDEFINED_CODE=code)
        model, _results = await run_image(bench, image, f"undefined {code:#06x}",
                                          FAULT_UNDEFINED_OPCODE)
        assert model.fault_pc == 3 and model.w == 0x00 and model.ram[0x30] == 0x5A
    cover.hit("ISA-2", "every_range")


@cocotb.test()
async def test_undefined_codes_in_squashed_slots(dut):
    bench = await started(dut)
    _model, results = await run_source(bench, undefined_in_squashed_slots_program(),
                                       "undefined in squashed slots")
    squashed = [slot.word for slot in results if slot.kind == "squash"]
    assert sum(1 for word in squashed if decode(word)[0] == "UNDEFINED") == 10
    cover.hit("ISA-2", "squashed_slot")


@cocotb.test()
async def test_operands_of_squashed_words_untouched(dut):
    """Squashed words that name an MMIO register, a RAM byte or an INDF byte of bank 15: the
    operand address is taken from the incoming word at the end of Q2, but a squashed word is
    not decoded, so no MMIO read or write event, no write and no RAM-range fault."""
    bench = await started(dut)
    image, _symbols = case_image("squash_operands")
    model, results = await run_image(bench, image, "squash_operands")
    squashed = [slot for slot in results if slot.kind == "squash"]
    assert len(squashed) == 7 and all(not slot.mmio_reads for slot in squashed)
    squashed_clocks = {clock for slot in squashed
                       for clock in range(slot.first_clock, slot.first_clock + 5)}
    events = [(bench.clock_of(ps), register)
              for ps, register in bench.read_events + bench.write_events]
    assert not [event for event in events if event[0] in squashed_clocks], \
        f"MMIO events (clock, register) in squashed slots: {events}"
    assert model.w == 0x5A and model.ram[0x21] == 0x5A and model.mmio[1:3] == [0, 0]


@cocotb.test()
async def test_stack_overflow_fault(dut):
    bench = await started(dut)
    model, _results = await run_case(bench, "stack_overflow", FAULT_STACK_OVERFLOW)
    _words, symbols, _used = load_case("stack_overflow")
    assert model.fault_pc == symbols["LEVEL8"] + 1 and model.sp() == 8 and model.w == 0x99


@cocotb.test()
async def test_stack_underflow_faults(dut):
    bench = await started(dut)
    model, _results = await run_case(bench, "stack_underflow", FAULT_STACK_UNDERFLOW)
    assert model.fault_pc == 2 and model.w == 0x5A
    model, _results = await run_case(bench, "retlw_underflow", FAULT_STACK_UNDERFLOW)
    assert model.fault_pc == 1 and model.w == 0x12


@cocotb.test()
async def test_retfie_outside_interrupt_faults(dut):
    bench = await started(dut)
    model, _results = await run_case(bench, "retfie_outside", FAULT_RETFIE_OUTSIDE)
    assert model.fault_pc == 1 and model.int_en == 1


@cocotb.test()
async def test_ram_range_direct_and_indirect(dut):
    """Direct and INDF, read and write: the last good bank works, the first bad bank faults
    with nothing written. The programs of tests/cases run too."""
    bench = await started(dut)
    banks = bench.ram_banks
    for kind in ("direct read", "direct write", "indf read", "indf write"):
        bad_bank = banks if banks < 16 else banks - 1
        image, symbols = source_image(ram_range_program(kind, bad_bank, banks))
        model, _results = await run_image(bench, image, f"ram range {kind}",
                                          FAULT_RAM_RANGE if banks < 16 else None)
        if banks < 16:
            # The access to the last good bank retired; the one to the first bad bank, the
            # last word before the end, faulted.
            assert model.fault_pc == symbols["DONE"] - 1, f"{kind}: fault at {model.fault_pc:#x}"
    expected = FAULT_RAM_RANGE if banks < 16 else None
    await run_case(bench, "ram_range_direct", expected)
    await run_case(bench, "ram_range_indf", expected)
    if banks < 16:  # the first bad bank exists
        cover.hit("ISA-4", "range_direct_read", "range_direct_write", "range_indirect_read",
                  "range_indirect_write")


@cocotb.test()
async def test_indf_fsr_across_banks(dut):
    bench = await started(dut)
    expected = FAULT_RAM_RANGE if bench.ram_banks < 16 else None
    await run_case(bench, "indf_banks", expected)
    _model, results = await run_source(bench, indf_all_banks_program(bench.ram_banks),
                                      "indf all banks", expected)
    reached = {slot.write[1] >> 7 for slot in results if slot.write and slot.write[0]}
    assert reached == set(range(min(bench.ram_banks, 16))), f"INDF reached banks {reached}"
    if bench.ram_banks == 16:
        cover.hit("ISA-4", "indf_every_bank_pair")


@cocotb.test()
async def test_computed_jumps(dut):
    bench = await started(dut)
    model, results = await run_case(bench, "computed_jump")
    visited = {slot.pc for slot in results}
    assert {0x10D, 0x011, 0x032, 0x734, 0x7FF, 0x040} <= visited, "jump path not taken"
    assert model.fsr == 0x33
    model, results = await run_case(bench, "pcl_examples")
    visited = [slot.pc for slot in results]
    for address in (0x1F0, 0x1F4, 0x1FE, 0x102, 0x1FF, 0x203, 0x706, 0x7FE, 0x7FF):
        assert address in visited, f"{address:#x} not reached"
    assert visited.count(0x000) == 2, "PC did not wrap from 0x7FF to 0x000"
    assert sum(1 for slot in results if decode(slot.word)[0] == "MOVLB") == 2 + 1 + 32
    assert model.bank == 31
    cover.hit("ISA-5", "pcl_write", "pch_write", "page_wrap", "pc_wrap")


@cocotb.test()
async def test_mmio_from_the_cpu(dut):
    """Writes to every MMIO register reach the mmio_value pins; reads and writes raise their
    events in the clock after the strobe."""
    bench = await started(dut)
    model, _results = await run_case(bench, "mmio")
    assert model.mmio[26 - 22] == 0x5A
    assert len(bench.expected_writes) >= 10 and bench.expected_reads


@cocotb.test()
async def test_package_constants_match_the_specification(dut):
    """The model types its constants from the specification; the package must agree. (Last
    in the file: it does not touch the simulation.)"""
    mismatches = package_mismatches()
    assert not mismatches, f"package differs from the specification (package, spec): {mismatches}"
    assert sum(1 for word in range(0x4000) if decode(word)[0] == "UNDEFINED") == 349
