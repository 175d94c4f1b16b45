"""Instruction-set model of the overseer-seq core, written from the specification: ISA, memory
map, flags, stack, interrupts (with the IRQ-to-IF timing of the clock grid), faults, data RAM
parity and its one-shot inversion, the RAM initialization, hardware breakpoints and the halt
cause.
Constants are typed in from the specification; package_mismatches() compares them with
rtl/pkg/overseer_pkg.sv.
Time: a slot (one instruction or one squashed slot) occupies four model clocks, Q1..Q4."""

import copy
import re
from dataclasses import dataclass, field
from pathlib import Path

PACKAGE_PATH = Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "overseer_pkg.sv"


def _sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d*)'([sS]?)([bBdDhHoO])([0-9a-fA-FxXzZ]+)", text)
    if match:
        base = {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(3).lower()]
        return int(match.group(4), base)
    return int(text, 0)


def load_package_constants(path=PACKAGE_PATH):
    """Every localparam and enum member of the package with a literal value, by name."""
    source = re.sub(r"//[^\n]*", "", Path(path).read_text())
    constants = {}
    for name, value in re.findall(r"localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", source):
        try:
            constants[name] = _sv_number(value)
        except ValueError:
            continue  # an expression of other constants; not needed by the model
    for body in re.findall(r"typedef\s+enum[^{]*\{([^}]*)\}", source):
        for name, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", body):
            constants[name] = _sv_number(value)
    return constants


# Values as the specification gives them (Instruction set, Memory map, Faults). The model
# does not take them from the package; package_mismatches() checks that the two agree.
SPEC = {
    "PcWidth": 11, "ResetVector": 0x000, "IrqVector": 0x008, "StackDepth": 8,
    "RamBankRows": 128,
    "ClassByte": 0b00, "ClassBit": 0b01, "ClassJump": 0b10, "ClassLiteral": 0b11,
    "ByteOpMisc": 0x0, "ByteOpClr": 0x1, "ByteOpSubwf": 0x2, "ByteOpDecf": 0x3,
    "ByteOpIorwf": 0x4, "ByteOpAndwf": 0x5, "ByteOpXorwf": 0x6, "ByteOpAddwf": 0x7,
    "ByteOpMovf": 0x8, "ByteOpComf": 0x9, "ByteOpIncf": 0xA, "ByteOpDecfsz": 0xB,
    "ByteOpRrf": 0xC, "ByteOpRlf": 0xD, "ByteOpSwapf": 0xE, "ByteOpIncfsz": 0xF,
    "InsnNop": 0x0000, "InsnReturn": 0x0008, "InsnRetfie": 0x0009,
    "InsnMovlbBase": 0x0040, "InsnMovlbMask": 0x3FE0,
    "InsnMovwfBase": 0x0080, "InsnMovwfMask": 0x3F80,
    "BitOpBcf": 0, "BitOpBsf": 1, "BitOpBtfsc": 2, "BitOpBtfss": 3,
    "JumpOpCall": 0, "JumpOpGoto": 1,
    "LitOpMovlw": 0b00, "LitOpRetlw": 0b01, "LitOpIorlw": 0x8, "LitOpAndlw": 0x9,
    "LitOpXorlw": 0xA, "LitOpUndefined": 0xB, "LitOpSublw": 0b110, "LitOpAddlw": 0b111,
    "SfrIndf": 16, "SfrStatus": 17, "SfrIntcon": 18, "SfrPcl": 19, "SfrPch": 20,
    "SfrFsr": 21, "SfrMmioFirst": 22, "SfrMmioLast": 31,
    "StatusC": 0, "StatusDc": 1, "StatusZ": 2, "StatusN": 3, "StatusOv": 4, "StatusDe": 5,
    "StatusZero": 6, "StatusGie": 7, "StatusWriteMask": 0xBF, "PchReadMask": 0x07,
    "IntconIfLsb": 0, "IntconIeLsb": 4,
    "FAULT_NONE": 0, "FAULT_UNDEFINED_OPCODE": 1, "FAULT_STACK_OVERFLOW": 2,
    "FAULT_STACK_UNDERFLOW": 3, "FAULT_RETFIE_OUTSIDE": 4, "FAULT_RAM_RANGE": 5,
    "FAULT_RAM_PARITY": 6,
    "HALT_CAUSE_NONE": 0, "HALT_CAUSE_BOOT": 1, "HALT_CAUSE_HALT": 2, "HALT_CAUSE_STEP": 3,
    "HALT_CAUSE_BREAK0": 4, "HALT_CAUSE_BREAK1": 5, "HALT_CAUSE_FAULT": 6,
    "HALT_CAUSE_RESET": 7,
    "BreakpointCount": 2,
}
RAM_WORD_WIDTH = 9  # the specification's RamWordWidth: {parity, byte}


def package_mismatches(path=PACKAGE_PATH):
    """Names whose value in the package differs from the specification's, or is missing."""
    package = load_package_constants(path)
    return {name: (package.get(name), value) for name, value in SPEC.items()
            if package.get(name) != value}


PC_MASK = (1 << SPEC["PcWidth"]) - 1
IRQ_VECTOR = SPEC["IrqVector"]
RESET_VECTOR = SPEC["ResetVector"]
STACK_DEPTH = SPEC["StackDepth"]
BANK_ROWS = SPEC["RamBankRows"]
SFR_INDF = SPEC["SfrIndf"]
SFR_STATUS = SPEC["SfrStatus"]
SFR_INTCON = SPEC["SfrIntcon"]
SFR_PCL = SPEC["SfrPcl"]
SFR_PCH = SPEC["SfrPch"]
SFR_FSR = SPEC["SfrFsr"]
SFR_MMIO_FIRST = SPEC["SfrMmioFirst"]
SFR_MMIO_LAST = SPEC["SfrMmioLast"]
STATUS_WRITE_MASK = SPEC["StatusWriteMask"]
BIT_C = 1 << SPEC["StatusC"]
BIT_DC = 1 << SPEC["StatusDc"]
BIT_Z = 1 << SPEC["StatusZ"]
BIT_N = 1 << SPEC["StatusN"]
BIT_OV = 1 << SPEC["StatusOv"]
BIT_DE = 1 << SPEC["StatusDe"]
BIT_GIE = 1 << SPEC["StatusGie"]
ADD_SUB_FLAGS = BIT_C | BIT_DC | BIT_Z | BIT_N | BIT_OV | BIT_DE

FAULT_NONE = SPEC["FAULT_NONE"]
FAULT_UNDEFINED_OPCODE = SPEC["FAULT_UNDEFINED_OPCODE"]
FAULT_STACK_OVERFLOW = SPEC["FAULT_STACK_OVERFLOW"]
FAULT_STACK_UNDERFLOW = SPEC["FAULT_STACK_UNDERFLOW"]
FAULT_RETFIE_OUTSIDE = SPEC["FAULT_RETFIE_OUTSIDE"]
FAULT_RAM_RANGE = SPEC["FAULT_RAM_RANGE"]
FAULT_RAM_PARITY = SPEC["FAULT_RAM_PARITY"]
FAULT_NAMES = {value: name for name, value in SPEC.items() if name.startswith("FAULT_")}
HALT_CAUSE_NONE = SPEC["HALT_CAUSE_NONE"]
HALT_CAUSE_BOOT = SPEC["HALT_CAUSE_BOOT"]
HALT_CAUSE_HALT = SPEC["HALT_CAUSE_HALT"]
HALT_CAUSE_STEP = SPEC["HALT_CAUSE_STEP"]
HALT_CAUSE_BREAK = (SPEC["HALT_CAUSE_BREAK0"], SPEC["HALT_CAUSE_BREAK1"])
HALT_CAUSE_FAULT = SPEC["HALT_CAUSE_FAULT"]
HALT_CAUSE_RESET = SPEC["HALT_CAUSE_RESET"]
HALT_CAUSE_NAMES = {value: name for name, value in SPEC.items()
                    if name.startswith("HALT_CAUSE_")}
BREAKPOINT_COUNT = SPEC["BreakpointCount"]
PARITY_BIT = 1 << (RAM_WORD_WIDTH - 1)


def parity(byte):
    """Even parity of a byte: the XOR of its 8 bits, stored in bit 8 of the RAM word."""
    return bin(byte & 0xFF).count("1") & 1


def ram_word(byte, bad_parity=False):
    """The 9-bit RAM word {parity, byte}; bad_parity stores the inverted bit."""
    return ((parity(byte) ^ int(bad_parity)) << 8) | (byte & 0xFF)

BYTE_MNEMONICS = {0x2: "SUBWF", 0x3: "DECF", 0x4: "IORWF", 0x5: "ANDWF", 0x6: "XORWF",
                  0x7: "ADDWF", 0x8: "MOVF", 0x9: "COMF", 0xA: "INCF", 0xB: "DECFSZ",
                  0xC: "RRF", 0xD: "RLF", 0xE: "SWAPF", 0xF: "INCFSZ"}
BIT_MNEMONICS = {0: "BCF", 1: "BSF", 2: "BTFSC", 3: "BTFSS"}


def decode(word):
    """(mnemonic, operands dict) of a 14-bit word; mnemonic 'UNDEFINED' for undefined codes."""
    word &= 0x3FFF
    group = word >> 12
    if group == SPEC["ClassByte"]:
        operation = (word >> 8) & 0xF
        file_address = word & 0x7F
        destination = (word >> 7) & 1
        if operation == SPEC["ByteOpMisc"]:
            if word == SPEC["InsnNop"]:
                return "NOP", {}
            if word == SPEC["InsnReturn"]:
                return "RETURN", {}
            if word == SPEC["InsnRetfie"]:
                return "RETFIE", {}
            if word & SPEC["InsnMovlbMask"] == SPEC["InsnMovlbBase"]:
                return "MOVLB", {"k": word & 0x1F}
            if word & SPEC["InsnMovwfMask"] == SPEC["InsnMovwfBase"]:
                return "MOVWF", {"f": file_address}
            return "UNDEFINED", {}
        if operation == SPEC["ByteOpClr"]:
            return ("CLRF", {"f": file_address}) if destination else ("CLRW", {})
        return BYTE_MNEMONICS[operation], {"f": file_address, "d": destination}
    if group == SPEC["ClassBit"]:
        return BIT_MNEMONICS[(word >> 10) & 3], {"f": word & 0x7F, "b": (word >> 7) & 7}
    if group == SPEC["ClassJump"]:
        mnemonic = "GOTO" if (word >> 11) & 1 == SPEC["JumpOpGoto"] else "CALL"
        return mnemonic, {"k": word & 0x7FF}
    literal = word & 0xFF
    operation = (word >> 8) & 0xF
    if operation >> 2 == SPEC["LitOpMovlw"]:
        return "MOVLW", {"k": literal}
    if operation >> 2 == SPEC["LitOpRetlw"]:
        return "RETLW", {"k": literal}
    if operation == SPEC["LitOpIorlw"]:
        return "IORLW", {"k": literal}
    if operation == SPEC["LitOpAndlw"]:
        return "ANDLW", {"k": literal}
    if operation == SPEC["LitOpXorlw"]:
        return "XORLW", {"k": literal}
    if operation == SPEC["LitOpUndefined"]:
        return "UNDEFINED", {}
    if operation >> 1 == SPEC["LitOpSublw"]:
        return "SUBLW", {"k": literal}
    return "ADDLW", {"k": literal}


def disassemble(word):
    mnemonic, operands = decode(word)
    if "d" in operands:
        return f"{mnemonic} {operands['f']:#04x},{'F' if operands['d'] else 'W'}"
    if "b" in operands:
        return f"{mnemonic} {operands['f']:#04x},{operands['b']}"
    if operands:
        return f"{mnemonic} {next(iter(operands.values())):#x}"
    return mnemonic if mnemonic != "UNDEFINED" else f"UNDEFINED {word:#06x}"


def add_flags(first, second):
    """Result and the six flags of first + second."""
    total = first + second
    result = total & 0xFF
    flags = 0
    flags |= BIT_C if total > 0xFF else 0
    flags |= BIT_DC if (first & 0xF) + (second & 0xF) > 0xF else 0
    flags |= BIT_OV if (first ^ result) & (second ^ result) & 0x80 else 0
    return result, flags | _result_flags(result)


def sub_flags(minuend, subtrahend):
    """Result and the six flags of minuend - subtrahend; C and DC are not-borrow."""
    result = (minuend - subtrahend) & 0xFF
    flags = 0
    flags |= BIT_C if minuend >= subtrahend else 0
    flags |= BIT_DC if (minuend & 0xF) >= (subtrahend & 0xF) else 0
    flags |= BIT_OV if (minuend ^ subtrahend) & (minuend ^ result) & 0x80 else 0
    return result, flags | _result_flags(result)


def _result_flags(result):
    flags = BIT_Z if result == 0 else 0
    flags |= BIT_N if result & 0x80 else 0
    flags |= BIT_DE if (result & 0xF) > 9 or (result >> 4) > 9 else 0
    return flags


@dataclass
class SlotResult:
    """What one slot did, in the terms of the observation points."""
    kind: str  # "retire", "squash" or "fault"
    pc: int  # address of the slot
    word: int = 0
    first_clock: int = 0  # model clock of its Q1
    write: tuple = None  # (is_ram, address, data) when a file register was written
    fault_code: int = FAULT_NONE
    skip_taken: bool = False  # the next slot is squashed (or dropped by an entry or halt)
    interrupt_entry: bool = False
    saved_intreg: int = None  # IntReg written by an interrupt entry at its boundary
    breakpoint: int = None  # index of the breakpoint the core halted on at its boundary
    mmio_reads: list = field(default_factory=list)  # register numbers 22..31
    mmio_writes: list = field(default_factory=list)
    next_pc: int = 0


class FaultTaken(Exception):
    def __init__(self, code):
        super().__init__(FAULT_NAMES.get(code, code))
        self.code = code


class IsaModel:
    """Architectural state and one-slot-at-a-time execution on a clock grid.

    Model clock c is the c-th clock after the Q1 of the first slot. A running core executes
    slot after slot, each four clocks; halt() stops it at the boundary just executed and
    resume(clock) restarts it with Q1 in the given clock. Hardware IF sets are scheduled with
    add_irq_edge() and take effect by the clock-grid rule of the specification."""

    def __init__(self, ram_banks=2, program=None, ram=None, bad_parity=()):
        """ram: the RAM image (default: as the initialization leaves it, all zero);
        bad_parity: addresses whose stored parity bit is inverted."""
        self.ram_banks = ram_banks
        self.program = [0] * (PC_MASK + 1)
        if program is not None:
            self.load_program(program)
        self.block_reset()
        if ram is not None:
            self.ram = bytearray(ram)
            self.ram_bad_parity = set(bad_parity)

    def load_program(self, words, base=0):
        for offset, word in enumerate(words):
            self.program[(base + offset) & PC_MASK] = word & 0x3FFF

    def block_reset(self, boot_halt=False):
        """Reset pin: the RAM initialization (every byte 0 with good parity), a core reset,
        the MMIO registers to 0; with boot strap 0 the core runs from 0x000 with the first Q1
        in model clock 0 (the clock that follows the initialization)."""
        self.ram = bytearray(self.ram_banks * BANK_ROWS)
        self.ram_bad_parity = set()
        self.mmio = [0] * (SFR_MMIO_LAST - SFR_MMIO_FIRST + 1)
        self.reset()
        self.halted = bool(boot_halt)
        self.halt_cause = HALT_CAUSE_BOOT if boot_halt else HALT_CAUSE_NONE
        self.clock = 0

    def reset(self):
        """Core reset (RESET_CORE): architectural registers to their reset values, fault
        cleared, core halted, pending IF sets forgotten; RAM and MMIO keep their content."""
        self.w = 0
        self.status = 0
        self.bank = 0
        self.fsr = 0
        self.intcon = 0
        self.pc = RESET_VECTOR
        self.stack = []
        self.intreg = 0
        self.int_en = 1
        self.fault_code = FAULT_NONE
        self.fault_pc = 0
        self.faulted = False
        self.halted = True
        self.squash_next = False
        # Hardware IF sets, as (first model clock in which IF reads 1, bit mask)
        self.irq_flag_sets = []
        # IF bits set by hardware while halted (from the halting boundary on, the last host
        # INTCON write aside): the first slot a RUN or STEP starts keeps them against its
        # INTCON write, as it keeps the sets of its own slot.
        self.flags_while_halted = 0
        self.breakpoints = [0] * BREAKPOINT_COUNT
        self.breakpoint_enable = 0
        self.parity_inject = 0
        self.halt_cause = HALT_CAUSE_RESET

    def clone(self):
        return copy.deepcopy(self)

    # -- run control ---------------------------------------------------------------------------
    def halt(self, cause=HALT_CAUSE_HALT):
        """Halt at the boundary of the slot just executed. A squashed slot still due is
        dropped: the halted PC is the address after the skipped word. A core that is halted
        already (by a fault or a breakpoint at this boundary) keeps its cause."""
        if self.halted:
            return
        if self.squash_next:
            self.pc = (self.pc + 1) & PC_MASK
            self.squash_next = False
        self.halted = True
        self.halt_cause = cause

    def next_instruction(self):
        """Address of the instruction that would execute next: after a taken skip, the
        address after the skipped word."""
        return (self.pc + 1) & PC_MASK if self.squash_next else self.pc

    def matching_breakpoint(self):
        """Index of the first enabled breakpoint on the next instruction, or None."""
        for index in range(BREAKPOINT_COUNT):
            if (self.breakpoint_enable >> index & 1
                    and self.breakpoints[index] == self.next_instruction()):
                return index
        return None

    def resume(self, q1_clock):
        """RUN or STEP: the next slot starts Q1 in model clock q1_clock. A set at the edge
        that starts this Q1 stays scheduled: it belongs to the slot's INTCON write window."""
        if self.faulted:
            raise RuntimeError("RUN and STEP are refused while faulted")
        self.advance_to(q1_clock - 1)
        self.halted = False
        self.clock = q1_clock

    def advance_to(self, clock):
        """Let time pass while halted: IF sets visible by this clock enter INTCON."""
        if not self.halted:
            raise RuntimeError("advance_to while running; use step")
        flags = self._take_flag_sets_until(clock)
        self.intcon |= flags
        self.flags_while_halted |= flags

    def host_write_intcon(self, value, clock):
        """REG_WRITE of INTCON in model clock `clock` (written at the edge ending it, core
        halted): the value replaces IE and IF; only a hardware set at that same edge
        (visible from clock + 1) is ORed in. Sets written away are gone, and are no longer
        kept against the next slot's INTCON write; the set at the write's edge is."""
        self.advance_to(clock)
        flags_at_write = self._take_flag_sets_until(clock + 1)
        self.intcon = (value & 0xFF) | flags_at_write
        self.flags_while_halted = flags_at_write

    # -- interrupt flag timing -----------------------------------------------------------------
    def add_irq_edge(self, pin, pin_rise_clock):
        """Pin rises during model clock m: first sampled at the edge ending m, synchronized
        after the next edge, IF set at the third edge: IF reads 1 from clock m + 3."""
        self.irq_flag_sets.append((pin_rise_clock + 3, 1 << pin))

    def _take_flag_sets_until(self, last_clock):
        """OR of the sets visible by last_clock, removed from the schedule once applied."""
        mask = self._flag_sets_between(-(1 << 40), last_clock)
        self.irq_flag_sets = [entry for entry in self.irq_flag_sets if entry[0] > last_clock]
        return mask

    def _flag_sets_between(self, first_clock, last_clock):
        mask = 0
        for visible_clock, bits in self.irq_flag_sets:
            if first_clock <= visible_clock <= last_clock:
                mask |= bits
        return mask

    # -- memory map ----------------------------------------------------------------------------
    def ram_address(self, file_address):
        """Physical RAM address of a file access, or None for an SFR; faults on range."""
        if self.bank & 0x10:
            if file_address & 0xF != SFR_INDF & 0xF:
                return None
            physical = ((self.bank & 0xE) << 7) | self.fsr
        else:
            physical = ((self.bank & 0xF) << 7) | file_address
        if physical >> 7 >= self.ram_banks:
            raise FaultTaken(FAULT_RAM_RANGE)
        return physical

    @staticmethod
    def _sfr_number(file_address):
        return 0x10 | (file_address & 0xF)

    def _read_file(self, file_address, context):
        physical = self.ram_address(file_address)
        if physical is not None:
            if physical in self.ram_bad_parity:
                raise FaultTaken(FAULT_RAM_PARITY)
            return self.ram[physical]
        register = self._sfr_number(file_address)
        next_sequential = (self.pc + 1) & PC_MASK
        if register == SFR_STATUS:
            return self.status
        if register == SFR_INTCON:
            return self.intcon | context["flags_before_read"]
        if register == SFR_PCL:
            return next_sequential & 0xFF
        if register == SFR_PCH:
            return (next_sequential >> 8) & SPEC["PchReadMask"]
        if register == SFR_FSR:
            return self.fsr
        context["mmio_reads"].append(register)
        return self.mmio[register - SFR_MMIO_FIRST]

    def _plan_write(self, file_address, value, context):
        """Record a file write; applied after the instruction in _commit."""
        physical = self.ram_address(file_address)
        if physical is not None:
            context["write"] = (True, physical, value)
        else:
            context["write"] = (False, self._sfr_number(file_address), value)

    # -- execution -----------------------------------------------------------------------------
    def step(self):
        """Execute one slot and return its SlotResult. A fault leaves the state untouched
        but the fault record, and halts."""
        if self.halted:
            raise RuntimeError("model is halted" + (" (faulted)" if self.faulted else ""))
        first_clock = self.clock
        # IF bits set before the edge that starts this Q1 are simply in the register; the
        # sets from that edge on are the slot's own (see _commit).
        self.intcon |= self._take_flag_sets_until(first_clock - 1)
        slot_pc = self.pc
        word = self.program[slot_pc]
        if self.squash_next:
            self.squash_next = False
            result = SlotResult(kind="squash", pc=slot_pc, word=word, first_clock=first_clock)
            mnemonic, operands = "NOP", {}
        else:
            result = SlotResult(kind="retire", pc=slot_pc, word=word, first_clock=first_clock)
            mnemonic, operands = decode(word)
        context = {
            "write": None,
            # Sets while halted, kept by the INTCON write of the first slot after a RUN or
            # STEP (the edge ending the request clock plays the boundary's part).
            "flags_while_halted": self.flags_while_halted,
            "mmio_reads": result.mmio_reads,
            # The operand is read in Q3: flags set from the edge starting Q1 to the edge
            # ending Q2 are seen.
            "flags_before_read": self._flag_sets_between(first_clock, first_clock + 2),
        }
        self.clock = first_clock + 4
        self.flags_while_halted = 0
        try:
            outcome = self._execute(mnemonic, operands, context)
        except FaultTaken as fault:
            self.faulted = True
            self.halted = True
            self.fault_code = fault.code
            self.fault_pc = slot_pc
            self.halt_cause = HALT_CAUSE_FAULT
            # Edges keep setting IF while faulted; the register takes them as time passes.
            self.intcon |= self._take_flag_sets_until(first_clock + 4)
            return SlotResult(kind="fault", pc=slot_pc, word=word, first_clock=first_clock,
                              fault_code=fault.code, next_pc=slot_pc)
        self._commit(outcome, context, result, first_clock)
        return result

    def _execute(self, mnemonic, operands, context):
        """Compute the instruction's effects without applying them; may raise FaultTaken."""
        next_pc = (self.pc + 1) & PC_MASK
        outcome = {"w": None, "flags_mask": 0, "flags": 0, "next_pc": next_pc, "skip": False,
                   "push": None, "pop": False, "bank": None, "int_en": None}
        w_value = self.w
        status_c = self.status & BIT_C
        file_address = operands.get("f")
        destination = operands.get("d", 1)

        def to_destination(value):
            if destination:
                self._plan_write(file_address, value, context)
            else:
                outcome["w"] = value

        def set_flags(mask, flags):
            outcome["flags_mask"] = mask
            outcome["flags"] = flags & mask

        if mnemonic == "UNDEFINED":
            raise FaultTaken(FAULT_UNDEFINED_OPCODE)
        if mnemonic == "NOP":
            pass
        elif mnemonic == "MOVWF":
            self._plan_write(file_address, w_value, context)
        elif mnemonic == "CLRW":
            outcome["w"] = 0
        elif mnemonic == "CLRF":
            self._plan_write(file_address, 0, context)
        elif mnemonic == "MOVLB":
            outcome["bank"] = operands["k"]
        elif mnemonic in ("RETURN", "RETLW"):
            if not self.stack:
                raise FaultTaken(FAULT_STACK_UNDERFLOW)
            outcome["pop"] = True
            outcome["next_pc"] = self.stack[-1]
            if mnemonic == "RETLW":
                outcome["w"] = operands["k"]
        elif mnemonic == "RETFIE":
            if self.int_en:
                raise FaultTaken(FAULT_RETFIE_OUTSIDE)
            outcome["next_pc"] = self.intreg
            outcome["int_en"] = 1
        elif mnemonic in BYTE_MNEMONICS.values():
            operand = self._read_file(file_address, context)
            if mnemonic == "SUBWF":
                value, flags = sub_flags(operand, w_value)
                set_flags(ADD_SUB_FLAGS, flags)
            elif mnemonic == "ADDWF":
                value, flags = add_flags(operand, w_value)
                set_flags(ADD_SUB_FLAGS, flags)
            else:
                value = {
                    "DECF": (operand - 1) & 0xFF, "DECFSZ": (operand - 1) & 0xFF,
                    "INCF": (operand + 1) & 0xFF, "INCFSZ": (operand + 1) & 0xFF,
                    "IORWF": operand | w_value, "ANDWF": operand & w_value,
                    "XORWF": operand ^ w_value, "MOVF": operand, "COMF": operand ^ 0xFF,
                    "RRF": (status_c << 7) | (operand >> 1),
                    "RLF": ((operand << 1) & 0xFF) | status_c,
                    "SWAPF": ((operand << 4) | (operand >> 4)) & 0xFF,
                }[mnemonic]
                if mnemonic in ("DECF", "INCF", "IORWF", "ANDWF", "XORWF", "MOVF", "COMF"):
                    set_flags(BIT_Z, BIT_Z if value == 0 else 0)
                elif mnemonic == "RRF":
                    set_flags(BIT_C, BIT_C if operand & 1 else 0)
                elif mnemonic == "RLF":
                    set_flags(BIT_C, BIT_C if operand & 0x80 else 0)
                elif mnemonic in ("DECFSZ", "INCFSZ"):
                    outcome["skip"] = value == 0
            to_destination(value)
        elif mnemonic in BIT_MNEMONICS.values():
            operand = self._read_file(file_address, context)
            bit = 1 << operands["b"]
            if mnemonic == "BCF":
                self._plan_write(file_address, operand & ~bit & 0xFF, context)
            elif mnemonic == "BSF":
                self._plan_write(file_address, operand | bit, context)
            elif mnemonic == "BTFSC":
                outcome["skip"] = not operand & bit
            else:
                outcome["skip"] = bool(operand & bit)
        elif mnemonic == "CALL":
            if len(self.stack) >= STACK_DEPTH:
                raise FaultTaken(FAULT_STACK_OVERFLOW)
            outcome["push"] = next_pc
            outcome["next_pc"] = operands["k"]
        elif mnemonic == "GOTO":
            outcome["next_pc"] = operands["k"]
        elif mnemonic == "MOVLW":
            outcome["w"] = operands["k"]
        elif mnemonic in ("IORLW", "ANDLW", "XORLW"):
            literal = operands["k"]
            value = {"IORLW": w_value | literal, "ANDLW": w_value & literal,
                     "XORLW": w_value ^ literal}[mnemonic]
            outcome["w"] = value
            set_flags(BIT_Z, BIT_Z if value == 0 else 0)
        elif mnemonic == "SUBLW":
            outcome["w"], flags = sub_flags(operands["k"], w_value)
            set_flags(ADD_SUB_FLAGS, flags)
        elif mnemonic == "ADDLW":
            outcome["w"], flags = add_flags(operands["k"], w_value)
            set_flags(ADD_SUB_FLAGS, flags)
        else:
            raise AssertionError(f"no model for {mnemonic}")
        return outcome

    def _commit(self, outcome, context, result, first_clock):
        """Apply the instruction's writes at the edge ending Q4, then the boundary decision."""
        # The IF bits of an INTCON write are ORed with every hardware set of the slot: the
        # edges from the one that starts Q1 (visible in Q1) up to the write's own edge ending
        # Q4 (visible from the next Q1). The decision sees IF as it is during Q4. In the first
        # slot after a RUN or STEP, the sets made while halted count as sets of the slot.
        flags_in_slot = self._flag_sets_between(first_clock, first_clock + 4)
        flags_by_q4 = self._flag_sets_between(first_clock, first_clock + 3)
        intcon_for_decision = self.intcon | flags_by_q4
        self.status = (self.status & ~outcome["flags_mask"]) | outcome["flags"]
        next_pc = outcome["next_pc"]
        write = context["write"]
        if write is not None:
            is_ram, address, value = write
            if is_ram:
                self.write_ram(address, value)
            elif address == SFR_STATUS:
                self.status = value  # the written value wins over the flag update
            elif address == SFR_INTCON:
                intcon_for_decision = value | flags_by_q4 | context["flags_while_halted"]
            elif address == SFR_PCL:
                next_pc = (next_pc & 0x700) | value
            elif address == SFR_PCH:
                next_pc = ((value & 0x7) << 8) | (next_pc & 0xFF)
            elif address == SFR_FSR:
                self.fsr = value
            else:
                self.mmio[address - SFR_MMIO_FIRST] = value
                result.mmio_writes.append(address)
        self.status &= STATUS_WRITE_MASK
        if write is not None and not write[0] and write[1] == SFR_STATUS:
            write = (False, SFR_STATUS, self.status)
        result.write = write
        self.intcon = intcon_for_decision | flags_in_slot
        # A set at this boundary stays scheduled: it also opens the next slot's window.
        self._take_flag_sets_until(first_clock + 3)
        if outcome["w"] is not None:
            self.w = outcome["w"]
        if outcome["bank"] is not None:
            self.bank = outcome["bank"]
        if outcome["pop"]:
            self.stack.pop()
        if outcome["push"] is not None:
            self.stack.append(outcome["push"])
        if outcome["int_en"] is not None:
            self.int_en = outcome["int_en"]
        self.squash_next = outcome["skip"]
        result.skip_taken = outcome["skip"]
        # Interrupt entry on the values after this instruction's writes.
        enabled_flags = (intcon_for_decision >> 4) & intcon_for_decision & 0xF
        if self.status & BIT_GIE and self.int_en and enabled_flags:
            self.intreg = (next_pc + 1) & PC_MASK if self.squash_next else next_pc
            self.squash_next = False  # the squashed slot is dropped
            self.int_en = 0
            next_pc = IRQ_VECTOR
            result.interrupt_entry = True
            result.saved_intreg = self.intreg
        self.pc = next_pc
        result.next_pc = next_pc
        # Halt part of the boundary decision: the next instruction at an enabled breakpoint.
        breakpoint = self.matching_breakpoint()
        if breakpoint is not None:
            self.halt(HALT_CAUSE_BREAK[breakpoint])
            result.breakpoint = breakpoint

    def write_ram(self, address, value):
        """A RAM write by the core or the host: good parity, or inverted once when armed."""
        self.ram[address] = value & 0xFF
        if self.parity_inject:
            self.ram_bad_parity.add(address)
            self.parity_inject = 0
        else:
            self.ram_bad_parity.discard(address)

    # -- convenience -----------------------------------------------------------------------------
    def sp(self):
        return len(self.stack)

    def interrupt_due(self):
        """The entry condition on the current registers (GIE, INT_EN, IE and IF)."""
        enabled_flags = (self.intcon >> 4) & self.intcon & 0xF
        return bool(self.status & BIT_GIE and self.int_en and enabled_flags)

    def at_self_loop(self):
        """True when the next instruction is GOTO to its own address (program end)."""
        mnemonic, operands = decode(self.program[self.pc])
        return not self.squash_next and mnemonic == "GOTO" and operands["k"] == self.pc
