"""Random legal instruction streams that terminate: straight-line code with forward skips,
forward GOTOs and forward computed jumps (PCL/PCH writes), computed on the fly against the
model so that no instruction faults, and CALLs into one code region per stack level so that
every return lands on fresh code. A stream ends in a self loop or in a fault of a chosen
kind."""

from model.isa_model import (FAULT_RAM_RANGE, FAULT_RETFIE_OUTSIDE, FAULT_STACK_OVERFLOW,
                             FAULT_STACK_UNDERFLOW, FAULT_UNDEFINED_OPCODE, PC_MASK,
                             STACK_DEPTH, IsaModel, decode)

MAIN_REGION = (0x000, 0x400)
LEVEL_REGION_BASE = 0x400
LEVEL_REGION_SIZE = 0x80  # levels 1..8 fill 0x400..0x7FF
REGION_MARGIN = 8  # room kept for the forced return of a region
END_MARGIN = 16  # room kept at the end of the main region for the last block
# A computed jump lands at most this far ahead.
JUMP_REACH = 12
# Words outside the program fault at once if ever fetched.
UNUSED_WORD = 0x3BFF
# Squashed slots hold codes that would fault or jump if they were executed.
JUNK_SKIP_WORDS = (0x3B00, 0x0001, 0x0009, 0x0008, 0x2800, 0x3FFF)

BYTE_OPERATIONS = [0x2, 0x3, 0x4, 0x5, 0x6, 0x7, 0x8, 0x9, 0xA, 0xB, 0xC, 0xD, 0xE, 0xF]


def _region_of_level(level):
    if level == 0:
        return MAIN_REGION
    base = LEVEL_REGION_BASE + (level - 1) * LEVEL_REGION_SIZE
    return base, base + LEVEL_REGION_SIZE


def _file_address(rng, model):
    """An f field: mostly RAM rows in use or the SFR/MMIO file (INDF, STATUS, FSR...)."""
    if model.bank & 0x10:
        register = rng.choice([0x10, 0x10, 0x11, 0x12, 0x13, 0x13, 0x14, 0x15, 0x15]
                              + list(range(0x16, 0x20)))
        return (rng.randrange(8) << 4) | (register & 0xF)
    return rng.choice([rng.randrange(0x20, 0x30), rng.randrange(0x80)])


def _candidate(rng, model, level, can_call):
    """One random instruction word for the current state."""
    choice = rng.random()
    if choice < 0.40:
        operation = rng.choice(BYTE_OPERATIONS)
        return (operation << 8) | (rng.randrange(2) << 7) | _file_address(rng, model)
    if choice < 0.47:
        return 0x0080 | _file_address(rng, model)  # MOVWF
    if choice < 0.50:
        return rng.choice([0x0100 | rng.randrange(0x80), 0x0180 | _file_address(rng, model)])
    if choice < 0.65:
        operation = rng.randrange(4)
        return 0x1000 | (operation << 10) | (rng.randrange(8) << 7) | _file_address(rng, model)
    if choice < 0.83:
        high = rng.choice([0x30, 0x31, 0x33, 0x38, 0x39, 0x3A, 0x3C, 0x3D, 0x3E, 0x3F])
        return (high << 8) | rng.randrange(256)
    if choice < 0.88:
        banks = list(range(model.ram_banks)) + list(range(16, 32))
        return 0x0040 | rng.choice(banks)  # MOVLB
    if choice < 0.92:
        return 0x2800 | ((model.pc + rng.randrange(2, 6)) & PC_MASK)  # forward GOTO
    if choice < 0.95 and can_call:
        return 0x2000  # CALL, target filled in by the generator
    if choice < 0.98 and level > 0:
        return rng.choice([0x0008, 0x3400 | rng.randrange(256)])  # RETURN / RETLW
    return 0x0000


# For streams with IRQ edges: 0x000 jumps over an ISR at the vector (clear every IF, RETFIE)
# to a prolog that sets every IE and GIE; the random code follows it.
IRQ_PROLOG = {0x000: 0x280E,  # GOTO 0x00E
              0x008: 0x0050, 0x009: 0x30F0, 0x00A: 0x0592, 0x00B: 0x0009,  # MOVLB 16;
              # MOVLW 0xF0; ANDWF INTCON,F; RETFIE
              0x00E: 0x0050, 0x00F: 0x30F0, 0x010: 0x0092, 0x011: 0x1791,  # MOVLB 16;
              0x012: 0x0040}  # MOVLW 0xF0; MOVWF INTCON; BSF STATUS,7; MOVLB 0
IRQ_PROLOG_SLOTS = 6

FAULT_KINDS = (FAULT_UNDEFINED_OPCODE, FAULT_STACK_OVERFLOW, FAULT_STACK_UNDERFLOW,
               FAULT_RETFIE_OUTSIDE, FAULT_RAM_RANGE)


def _last_block(rng, model, end_fault):
    """Words for the end of the stream at model.pc (level 0): a self loop, or instructions
    that end in end_fault."""
    pc = model.pc
    if end_fault is None:
        return [0x2800 | pc]
    if end_fault == FAULT_UNDEFINED_OPCODE:
        return [rng.choice([rng.randint(0x0001, 0x0007), rng.randint(0x000A, 0x003F),
                            rng.randint(0x0060, 0x007F), rng.randint(0x3B00, 0x3BFF)])]
    if end_fault == FAULT_STACK_OVERFLOW:
        return [0x2000 | ((pc + 1 + level) & PC_MASK) for level in range(STACK_DEPTH + 1)]
    if end_fault == FAULT_STACK_UNDERFLOW:
        return [rng.choice([0x0008, 0x3400 | rng.randrange(256)])]
    if end_fault == FAULT_RETFIE_OUTSIDE:
        return [0x0009]
    # RAM range: the first bank beyond RAM_BANKS, direct or through INDF.
    bank = model.ram_banks
    if rng.randrange(2):
        return [0x0040 | bank, rng.choice([0x0800, 0x0080, 0x1C00]) | rng.randrange(0x80)]
    return [0x0040 | 0x10 | (bank & 0xE), 0x3000 | (bank & 1) << 7 | rng.randrange(0x80),
            0x0095, rng.choice([0x0810, 0x0090, 0x0A90])]


def generate(rng, ram, ram_banks, main_instructions=120, end_fault=None, interrupts=False):
    """Return (image of 2048 words, number of executed slots) for a program that runs
    main_instructions instructions at level 0, then loops on itself or, with end_fault, ends
    in that fault (FAULT_RAM_RANGE needs RAM_BANKS below 16). interrupts: the stream starts
    with IRQ_PROLOG."""
    model = IsaModel(ram_banks=ram_banks, ram=ram)
    image = {}
    if interrupts:
        image.update(IRQ_PROLOG)
        model.load_program([0x3BFF] * (PC_MASK + 1))
        for address, word in IRQ_PROLOG.items():
            model.program[address] = word
        for _ in range(IRQ_PROLOG_SLOTS):
            model.step()
    cursor = {level: _region_of_level(level)[0] for level in range(STACK_DEPTH + 1)}
    executed_in_level = {level: 0 for level in range(STACK_DEPTH + 1)}
    main_count = 0
    slots = IRQ_PROLOG_SLOTS if interrupts else 0
    while True:
        pc = model.pc
        level = model.sp()
        if model.squash_next:
            image.setdefault(pc, rng.choice(JUNK_SKIP_WORDS + (rng.randrange(0x4000),)))
            model.program[pc] = image[pc]
            model.step()
            slots += 1
            continue
        if pc in image:
            raise AssertionError(f"generator reached filled address {pc:#x}")
        _region_start, region_end = _region_of_level(level)
        near_end = pc >= region_end - (END_MARGIN if level == 0 else REGION_MARGIN)
        if level == 0 and (main_count >= main_instructions or near_end):
            for offset, word in enumerate(_last_block(rng, model, end_fault)):
                image[pc + offset] = word
                model.program[pc + offset] = word
            while True:
                slots += 1
                result = model.step()
                if result.kind == "fault" or model.at_self_loop():
                    break
            if result.kind != "fault" and end_fault is not None:
                raise AssertionError(f"the last block did not fault: {result}")
            if result.kind == "fault" and result.fault_code != end_fault:
                raise AssertionError(f"the last block faulted with {result.fault_code}")
            slots += end_fault is None
            break
        force_return = level > 0 and (near_end or executed_in_level[level] >= rng.randrange(3, 12))
        can_call = level < STACK_DEPTH and (
            cursor[level + 1] < _region_of_level(level + 1)[1] - 3 * REGION_MARGIN)
        for _attempt in range(200):
            if force_return:
                word = rng.choice([0x0008, 0x3400 | rng.randrange(256)])
            else:
                word = _candidate(rng, model, level, can_call)
            mnemonic, operands = decode(word)
            if mnemonic == "CALL":
                word = 0x2000 | cursor[level + 1]
            trial = model.clone()
            trial.program[pc] = word
            result = trial.step()
            if result.kind != "retire" or result.interrupt_entry:
                continue
            next_pc = trial.pc
            jumps = trial.sp() == level and next_pc != (pc + 1) & PC_MASK
            if jumps and not pc < next_pc <= pc + JUMP_REACH:
                continue
            landing = [next_pc, next_pc + 1] if trial.squash_next else [next_pc]
            if any(address in image or address == pc for address in landing):
                continue
            new_level = trial.sp()
            low, high = _region_of_level(new_level)
            if not all(low <= address < high for address in landing):
                continue
            break
        else:
            raise AssertionError(f"no legal instruction found at {pc:#x}")
        image[pc] = word
        model = trial
        slots += 1
        if level == 0:
            main_count += 1
        executed_in_level[level] += 1
        if mnemonic == "CALL":
            executed_in_level[level + 1] = 0
        if level > 0:
            cursor[level] = max(cursor[level], pc + 1)
        if model.sp() > level:
            cursor[level + 1] = max(cursor[level + 1], model.pc)
        # Words jumped over by a forward GOTO or computed jump are never executed: junk.
        if model.sp() == level and model.pc > pc + 1:
            for address in range(pc + 1, model.pc):
                image.setdefault(address, rng.randrange(0x4000))
        if level > 0 and model.sp() < level:
            cursor[level] += REGION_MARGIN // 2  # next subroutine of this level starts fresh
    words = [image.get(address, UNUSED_WORD) for address in range(PC_MASK + 1)]
    return words, slots
