"""Frame model of the overseer-seq maintenance port: request/response framing, CRC,
and the expected response and effect of every command on a model of the block state
(RAM initialization and parity, breakpoints and halt cause included).
Written from the specification's frame protocol; constants come from the shared package.
"""

import binascii
import re
from dataclasses import dataclass, field
from pathlib import Path

from model import isa_model

PACKAGE_PATH = Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "overseer_pkg.sv"

_LITERAL = re.compile(r"^(?:(\d+)?'([hdb]))?([0-9a-fA-F_]+)$")


def _parse_literal(text):
    match = _LITERAL.match(text.strip())
    if not match:
        raise ValueError(f"unsupported literal {text!r}")
    base = {"h": 16, "d": 10, "b": 2, None: 10}[match.group(2)]
    return int(match.group(3).replace("_", ""), base)


def load_package(path=PACKAGE_PATH):
    """Every localparam and enum member of the package, by name."""
    values = {}
    text = path.read_text()
    for name, literal in re.findall(r"localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", text):
        try:
            values[name] = _parse_literal(literal)
        except ValueError:
            pass  # derived expressions are not needed by the model
    for name, literal in re.findall(r"\b([A-Z][A-Z0-9_]+)\s*=\s*(\d+'[hdb][0-9a-fA-F_]+)", text):
        values[name] = _parse_literal(literal)
    return values


PKG = load_package()
globals().update({name: value for name, value in PKG.items()})  # CmdInfo, NakBadCrc, ...

COMMAND_NAMES = {
    value: name for name, value in PKG.items() if name.startswith("Cmd")
}
STATUS_NAMES = {
    value: name for name, value in PKG.items() if name.startswith("Nak") or name == "StatusAck"
}
READ_COMMANDS = {CmdInfo, CmdStatus, CmdRegRead, CmdProgRead, CmdMmioRead}
DBG_REG_LAST = 0x24  # the specification's DbgRegLast, the last debug register index
PROG_WORDS = 2048
WORD_MAX = 0x3FFF


def crc16(data):
    """CRC-16/CCITT, init 0xFFFF, MSB first, no final XOR."""
    return binascii.crc_hqx(bytes(data), CrcInit)


def build_frame(sof, first, seq, payload=b"", length=None, crc_xor=0):
    """A frame; length and a CRC error can be forced for bad-frame tests."""
    payload = bytes(payload)
    length = len(payload) if length is None else length
    body = bytes([first & 0xFF, seq & 0xFF, length & 0xFF]) + payload
    crc = crc16(body) ^ crc_xor
    return bytes([sof]) + body + bytes([crc >> 8, crc & 0xFF])


def request(command, seq, payload=b"", **kwargs):
    return build_frame(SofRequest, command, seq, payload, **kwargs)


def response_frame(status, seq, payload=b""):
    return build_frame(SofResponse, status, seq, payload)


def frame_crc(frame):
    return (frame[-2] << 8) | frame[-1]


@dataclass(frozen=True)
class Response:
    status: int
    seq: int
    payload: bytes = b""

    def frame(self):
        return response_frame(self.status, self.seq, self.payload)

    def __str__(self):
        name = STATUS_NAMES.get(self.status, f"0x{self.status:02x}")
        return f"{name} seq={self.seq} payload={self.payload.hex()}"


class FrameError(Exception):
    pass


def parse_response(raw):
    """Validate one complete response frame (SOF, LEN, CRC)."""
    raw = bytes(raw)
    if len(raw) < 6 or raw[0] != SofResponse:
        raise FrameError(f"not a response frame: {raw.hex()}")
    length = raw[3]
    if len(raw) != 6 + length:
        raise FrameError(f"length {length} does not match {len(raw)} bytes: {raw.hex()}")
    if crc16(raw[1:-2]) != frame_crc(raw):
        raise FrameError(f"bad response CRC: {raw.hex()}")
    return Response(raw[1], raw[2], raw[4:-2])


def split_responses(buffer):
    """Take complete response frames off the front of a bytearray.

    Returns (responses, garbage): bytes before a SOF are garbage; a frame
    with a bad CRC raises FrameError, because frame_tx must never send one."""
    responses = []
    garbage = bytearray()
    while buffer:
        if buffer[0] != SofResponse:
            garbage.append(buffer.pop(0))
            continue
        if len(buffer) < 4 or len(buffer) < 6 + buffer[3]:
            break
        size = 6 + buffer[3]
        raw = bytes(buffer[:size])
        del buffer[:size]
        responses.append(parse_response(raw))
    return responses, bytes(garbage)


# ---------------------------------------------------------------------------
# Payload builders
# ---------------------------------------------------------------------------
def be16(value):
    return bytes([(value >> 8) & 0xFF, value & 0xFF])


def reg_read_payload(address, count):
    return be16(address) + bytes([count])


def reg_write_payload(address, data):
    return be16(address) + bytes([data])


def prog_write_payload(address, words):
    return be16(address) + b"".join(be16(word) for word in words)


def prog_read_payload(address, count):
    return be16(address) + bytes([count])


def debug_register(index):
    return DbgRegBase + index


# ---------------------------------------------------------------------------
# Instruction words used by the tests
# ---------------------------------------------------------------------------
def goto(target):
    return (ClassJump << 12) | (JumpOpGoto << 11) | (target & 0x7FF)


def is_undefined(word):
    return isa_model.decode(word)[0] == "UNDEFINED"


class ModelLimit(Exception):
    """The model cannot predict this case (an unknown program word, RAM byte or stack entry,
    or a program that does not settle in a jump to itself)."""


# Writable range of each core register through REG_WRITE (None: read only)
REGISTER_LIMIT = {
    DbgRegW: 0xFF, DbgRegStatus: 0xFF, DbgRegBank: 0x1F, DbgRegFsr: 0xFF,
    DbgRegIntcon: 0xFF, DbgRegPcl: 0xFF, DbgRegPch: 0x07, DbgRegSp: StackDepth,
    DbgRegIntRegL: 0xFF, DbgRegIntRegH: 0x07, DbgRegIntEn: 1,
    DbgRegFaultCode: None, DbgRegFaultPcL: None, DbgRegFaultPcH: None,
    DbgRegHaltCause: None, DbgRegParityInject: 1,
    DbgRegBp0L: 0xFF, DbgRegBp0H: 0x07, DbgRegBp1L: 0xFF, DbgRegBp1H: 0x07,
    DbgRegBpEnable: (1 << BreakpointCount) - 1,
}
for _entry in range(StackDepth):
    REGISTER_LIMIT[DbgRegStackFirst + 2 * _entry] = 0xFF
    REGISTER_LIMIT[DbgRegStackFirst + 2 * _entry + 1] = 0x07


@dataclass
class CoreState:
    w: int = 0
    status: int = 0
    bank: int = 0
    fsr: int = 0
    intcon: int = 0
    # IF bits set by hardware while halted, kept against the next slot's INTCON write
    flags_while_halted: int = 0
    pc: int = ResetVector
    sp: int = 0
    intreg: int = 0
    int_en: int = 1
    fault_code: int = FAULT_NONE
    fault_pc: int = 0
    halt_cause: int = HALT_CAUSE_RESET
    breakpoints: list = field(default_factory=lambda: [0] * BreakpointCount)
    breakpoint_enable: int = 0
    parity_inject: int = 0
    # Stack entries reset to 0 at a block and a core reset
    stack_low: list = field(default_factory=lambda: [0] * StackDepth)
    stack_high: list = field(default_factory=lambda: [0] * StackDepth)


class BlockModel:
    """State of the block as the host sees it, and the expected response of each frame.

    Unknown values (program words before they are loaded, RAM bytes a test deposits) are
    None. STEP executes any instruction through the ISA model (tests/model/isa_model.py);
    RUN and HALT are modelled for programs that settle in a jump to itself, a breakpoint or
    a fault, since the instruction at which a running core halts depends on timing. With
    the strap at 0 the core runs from 0x000 after the reset: the program must settle."""

    def __init__(self, ram_banks=2, boot_halt=True):
        self.ram_banks = ram_banks
        self.boot_halt = boot_halt
        self.prog = [None] * PROG_WORDS
        self.core = CoreState()
        self.pin_reset()

    # --- resets -------------------------------------------------------------
    def pin_reset(self):
        """Block reset: the RAM initialization (every byte 0, good parity), core registers,
        stack entries and MMIO to their reset values, the last frame forgotten; the program
        memory keeps its words. The halt cause tells the strap."""
        self.core_reset()
        self.ram = [0] * (self.ram_banks * RamBankRows)
        self.ram_bad_parity = set()  # addresses stored with inverted parity
        self.mmio = [0] * MmioCount
        self.last_ack = None  # (seq, crc, Response) of the last frame executed with ACK
        self.halted = self.boot_halt
        self.core.halt_cause = HALT_CAUSE_BOOT if self.boot_halt else HALT_CAUSE_NONE

    def core_reset(self):
        """RESET_CORE: every architectural register, the stack entries, the breakpoints and
        the parity arm to their reset values, the fault cleared, the core halted with cause
        reset. RAM, program memory and MMIO keep their contents."""
        self.core = CoreState()
        self.halted = True

    def irq_flags_set_while_halted(self, flags):
        """IF bits (mask of IF3..IF0) set by pin edges while the core is halted, at no
        edge of a host INTCON write (the frame model keeps no clock): they read as set and
        the first slot of the next RUN or STEP keeps them against its INTCON write."""
        if not self.halted:
            raise AssertionError("irq_flags_set_while_halted: the core is running")
        self.core.intcon |= flags << IntconIfLsb
        self.core.flags_while_halted |= flags << IntconIfLsb

    # --- state views --------------------------------------------------------
    @property
    def faulted(self):
        return self.core.fault_code != FAULT_NONE

    def state_byte(self):
        running = not self.halted
        return ((running << StateRunning) | (self.halted << StateHalted)
                | (self.faulted << StateFaulted) | ((self.core.int_en == 0) << StateInInterrupt))

    def ram_size(self):
        return self.ram_banks * RamBankRows

    def valid_debug_address(self, address):
        if address < self.ram_size():
            return True
        index = address - DbgRegBase
        return 0 <= index <= DBG_REG_LAST and index in REGISTER_LIMIT

    def read_debug(self, address):
        """The value REG_READ returns at a valid debug address (None if unknown)."""
        if address < self.ram_size():
            return self.ram[address]
        core = self.core
        index = address - DbgRegBase
        if DbgRegStackFirst <= index <= DbgRegStackLast:
            entry = (index - DbgRegStackFirst) // 2
            return core.stack_low[entry] if index % 2 == 0 else core.stack_high[entry]
        return {
            DbgRegW: core.w, DbgRegStatus: core.status, DbgRegBank: core.bank,
            DbgRegFsr: core.fsr, DbgRegIntcon: core.intcon, DbgRegPcl: core.pc & 0xFF,
            DbgRegPch: core.pc >> 8, DbgRegSp: core.sp, DbgRegIntRegL: core.intreg & 0xFF,
            DbgRegIntRegH: core.intreg >> 8, DbgRegIntEn: core.int_en,
            DbgRegFaultCode: core.fault_code, DbgRegFaultPcL: core.fault_pc & 0xFF,
            DbgRegFaultPcH: core.fault_pc >> 8, DbgRegHaltCause: core.halt_cause,
            DbgRegParityInject: core.parity_inject,
            DbgRegBp0L: core.breakpoints[0] & 0xFF, DbgRegBp0H: core.breakpoints[0] >> 8,
            DbgRegBp1L: core.breakpoints[1] & 0xFF, DbgRegBp1H: core.breakpoints[1] >> 8,
            DbgRegBpEnable: core.breakpoint_enable,
        }[index]

    def write_debug(self, address, data):
        core = self.core
        if address < self.ram_size():
            # A host RAM write stores good parity, or the inverted bit once when armed.
            self.ram[address] = data
            if core.parity_inject:
                self.ram_bad_parity.add(address)
                core.parity_inject = 0
            else:
                self.ram_bad_parity.discard(address)
            return
        index = address - DbgRegBase
        breakpoint_bytes = {DbgRegBp0L: (0, 0), DbgRegBp0H: (0, 8), DbgRegBp1L: (1, 0),
                            DbgRegBp1H: (1, 8)}
        if index in breakpoint_bytes:
            entry, shift = breakpoint_bytes[index]
            keep = 0x0FF if shift else 0x700
            core.breakpoints[entry] = (core.breakpoints[entry] & keep) | (data << shift)
            return
        if index == DbgRegBpEnable:
            core.breakpoint_enable = data
            return
        if index == DbgRegParityInject:
            core.parity_inject = data
            return
        if DbgRegStackFirst <= index <= DbgRegStackLast:
            entry = (index - DbgRegStackFirst) // 2
            if index % 2 == 0:
                core.stack_low[entry] = data
            else:
                core.stack_high[entry] = data
            return
        if index == DbgRegW:
            core.w = data
        elif index == DbgRegStatus:
            core.status = data & StatusWriteMask
        elif index == DbgRegBank:
            core.bank = data
        elif index == DbgRegFsr:
            core.fsr = data
        elif index == DbgRegIntcon:
            # Replaces IF: the sets made while halted so far are written away.
            core.intcon = data
            core.flags_while_halted = 0
        elif index == DbgRegPcl:
            core.pc = (core.pc & 0x700) | data
        elif index == DbgRegPch:
            core.pc = (data << 8) | (core.pc & 0xFF)
        elif index == DbgRegSp:
            core.sp = data
        elif index == DbgRegIntRegL:
            core.intreg = (core.intreg & 0x700) | data
        elif index == DbgRegIntRegH:
            core.intreg = (data << 8) | (core.intreg & 0xFF)
        elif index == DbgRegIntEn:
            core.int_en = data
        else:
            raise AssertionError(f"write to read-only register {index:#x}")

    # --- the core: the ISA model executes one slot at a time on this state ---------
    def _isa(self):
        """An ISA model holding this block state (every value it needs must be known)."""
        core = self.core
        if any(byte is None for byte in self.ram):
            raise ModelLimit("data RAM content unknown")
        isa = isa_model.IsaModel(self.ram_banks, ram=bytes(self.ram),
                                 bad_parity=self.ram_bad_parity)
        isa.program = [0 if word is None else word for word in self.prog]
        isa.breakpoints = list(core.breakpoints)
        isa.breakpoint_enable = core.breakpoint_enable
        isa.parity_inject = core.parity_inject
        isa.halt_cause = core.halt_cause
        isa.w, isa.status, isa.bank, isa.fsr = core.w, core.status, core.bank, core.fsr
        isa.intcon, isa.pc, isa.intreg, isa.int_en = core.intcon, core.pc, core.intreg, core.int_en
        isa.flags_while_halted = core.flags_while_halted
        # Every entry, in use or not: a push writes entry SP, a pop leaves its entry as it
        # is, so an entry above SP holds what was last written to it (the specification's
        # stack). Unknown entries are carried as None; popping one is a model limit.
        isa.stack_entries = [
            None if core.stack_low[entry] is None or core.stack_high[entry] is None
            else (core.stack_high[entry] << 8) | core.stack_low[entry]
            for entry in range(StackDepth)]
        isa.stack = isa.stack_entries[:core.sp]
        isa.mmio = list(self.mmio)
        return isa

    def _take_isa(self, isa):
        core = self.core
        self.ram = list(isa.ram)
        self.ram_bad_parity = set(isa.ram_bad_parity)
        core.parity_inject = isa.parity_inject
        core.halt_cause = isa.halt_cause
        self.mmio = list(isa.mmio)
        core.w, core.status, core.bank, core.fsr = isa.w, isa.status, isa.bank, isa.fsr
        core.intcon, core.pc, core.intreg, core.int_en = isa.intcon, isa.pc, isa.intreg, isa.int_en
        core.flags_while_halted = isa.flags_while_halted
        core.sp = len(isa.stack)
        for entry, address in enumerate(isa.stack_entries):
            if address is not None:
                core.stack_low[entry] = address & 0xFF
                core.stack_high[entry] = address >> 8
        if isa.faulted:
            core.fault_code = isa.fault_code
            core.fault_pc = isa.fault_pc
        if isa.halted:
            self.halted = True

    @staticmethod
    def _isa_interrupt_due(isa):
        enabled = (isa.intcon >> IntconIeLsb) & (isa.intcon >> IntconIfLsb) & 0xF
        return bool(isa.status >> StatusGie & 1) and isa.int_en == 1 and enabled != 0

    def _isa_slot(self, isa):
        """One slot of the ISA model, refusing cases the known state cannot decide."""
        if self.prog[isa.pc] is None:
            raise ModelLimit(f"program word at {isa.pc:#05x} unknown")
        mnemonic = isa_model.decode(isa.program[isa.pc])[0]
        if not isa.squash_next and mnemonic in ("RETURN", "RETLW") and isa.stack \
                and isa.stack[-1] is None:
            raise ModelLimit("return to an unknown stack entry")
        depth = len(isa.stack)
        slot = isa.step()
        if len(isa.stack) > depth:
            isa.stack_entries[depth] = isa.stack[-1]  # the push wrote entry SP
        return slot

    def step_instruction(self):
        """STEP: one instruction plus a due interrupt entry, then halted (no breakpoint check
        before it). A taken skip halts after the skip with PC = the address after the
        skipped word. Cause: fault, else a breakpoint on the next instruction, else step."""
        isa = self._isa()
        self._isa_slot(isa)
        isa.halt(HALT_CAUSE_STEP)
        self._take_isa(isa)

    def run_until_settled(self, limit=256):
        """RUN: execute until the core sits in a jump to itself (with no breakpoint on it),
        halts on a breakpoint or faults. The first instruction is not checked."""
        isa = self._isa()
        for _ in range(limit):
            if (isa.at_self_loop() and not self._isa_interrupt_due(isa)
                    and isa.matching_breakpoint() is None):
                self._take_isa(isa)
                return
            self._isa_slot(isa)
            if isa.halted:
                self._take_isa(isa)
                return
        raise ModelLimit("the program does not settle in a jump to itself")

    def follow_run(self, irq_rises=(), slot_limit=2000):
        """The program a RUN started (execute with follow_run=False), with IRQ pin rises:
        each (pin, clock) rises at the core's own pin during that model clock, clock 0 being
        the Q1 of the run's first slot. Executes slot by slot, the IF sets timed by the ISA
        model, until the core sits in a jump to itself with every IF set made and no
        interrupt due, or halts (breakpoint, fault). Returns the SlotResults and the first
        model clock from which the state holds still: the first slot not executed, and no
        IF set still to come."""
        if self.halted:
            raise AssertionError("follow_run: the core is halted")
        isa = self._isa()
        for pin, clock in irq_rises:
            isa.add_irq_edge(pin, clock)
        last_set = max((clock for clock, _bits in isa.irq_flag_sets), default=-1)
        slots = []
        for _ in range(slot_limit):
            if (isa.clock > last_set and isa.at_self_loop()
                    and not self._isa_interrupt_due(isa) and isa.matching_breakpoint() is None):
                break
            slots.append(self._isa_slot(isa))
            if isa.halted:
                # Edges set IF while the core is halted too.
                isa.advance_to(max(isa.clock, last_set))
                break
        else:
            raise ModelLimit(f"the program does not settle within {slot_limit} slots")
        self._take_isa(isa)
        return slots, max(isa.clock, last_set + 1)

    # --- commands -------------------------------------------------------------
    @staticmethod
    def legal_length(command, length):
        if command in (CmdInfo, CmdHalt, CmdRun, CmdStep, CmdResetCore, CmdStatus):
            return length == LenNone
        if command == CmdProgWrite:
            return LenProgWriteMin <= length <= LenProgWriteMax and length % 2 == 0
        return length == {CmdRegRead: LenRegRead, CmdRegWrite: LenRegWrite,
                          CmdProgRead: LenProgRead, CmdMmioRead: LenMmioRead,
                          CmdMmioWrite: LenMmioWrite}.get(command, -1)

    def frame_check(self, frame):
        """Frame-level NAK (CRC, command, length) of a complete request, else None."""
        if len(frame) != 6 + frame[3]:
            raise ModelLimit("LEN does not match the bytes of the frame")
        body = frame[1:-2]
        if crc16(body) != frame_crc(frame):
            return Response(NakBadCrc, frame[2])
        if frame[1] not in COMMAND_NAMES:
            return Response(NakUnknownCommand, frame[2])
        if not self.legal_length(frame[1], frame[3]):
            return Response(NakBadLength, frame[2])
        return None

    def execute(self, frame, mmio_lost=False, follow_run=True):
        """Expected response of one complete request frame; applies its effect.

        mmio_lost: the test knows that this MMIO_WRITE collides with a CPU write.
        follow_run=False: a RUN only starts the core; the test follows the program with
        follow_run() (for programs that IRQ edges reach while they run)."""
        frame = bytes(frame)
        nak = self.frame_check(frame)
        if nak is not None:
            return nak
        command, seq = frame[1], frame[2]
        crc = frame_crc(frame)
        if (self.last_ack is not None and self.last_ack[:2] == (seq, crc)
                and command not in READ_COMMANDS):
            return self.last_ack[2]
        response = self._execute(command, seq, frame[4:-2], mmio_lost, follow_run)
        if response.status == StatusAck:
            self.last_ack = (seq, crc, response)
        return response

    def _pc_payload(self):
        return be16(self.core.pc)

    def _execute(self, command, seq, payload, mmio_lost, follow_run=True):
        core = self.core

        def ack(data=b""):
            return Response(StatusAck, seq, bytes(data))

        def nak(code):
            return Response(code, seq)

        if command == CmdInfo:
            return ack([InfoId0, InfoId1, VersionMajor, VersionMinor, self.ram_banks,
                        self.state_byte()])
        if command == CmdStatus:
            return ack([self.state_byte(), core.fault_code]
                       + list(be16(core.fault_pc)) + list(be16(core.pc)) + [core.halt_cause])
        if command == CmdHalt:
            if not self.halted:
                self.run_until_settled()
                if not self.halted:
                    self.halted = True
                    core.halt_cause = HALT_CAUSE_HALT
            return ack(self._pc_payload())
        if command == CmdRun:
            if self.faulted:
                return nak(NakCoreFaulted)
            if self.halted:
                self.halted = False
                if not follow_run:
                    return ack()
                self.run_until_settled()
                if self.faulted:
                    self.halted = True
            return ack()
        if command == CmdStep:
            if self.faulted:
                return nak(NakCoreFaulted)
            if not self.halted:
                return nak(NakCoreRunning)
            self.step_instruction()
            return ack(self._pc_payload())
        if command == CmdResetCore:
            self.core_reset()
            return ack()
        if command == CmdRegRead:
            address = (payload[0] << 8) | payload[1]
            count = payload[2]
            if not 1 <= count <= RegReadMaxCount or not all(
                    self.valid_debug_address(address + offset) for offset in range(count)):
                return nak(NakBadArgument)
            if any(address + offset in self.ram_bad_parity for offset in range(count)):
                return nak(NakRamParity)
            return ReadResponse(StatusAck, seq, tuple(
                self.read_debug(address + offset) for offset in range(count)))
        if command == CmdRegWrite:
            address = (payload[0] << 8) | payload[1]
            data = payload[2]
            if not self.valid_debug_address(address):
                return nak(NakBadArgument)
            if address >= self.ram_size():
                limit = REGISTER_LIMIT[address - DbgRegBase]
                if limit is None or data > limit:
                    return nak(NakBadArgument)
            if not self.halted:
                return nak(NakCoreRunning)
            self.write_debug(address, data)
            return ack()
        if command == CmdProgWrite:
            address = (payload[0] << 8) | payload[1]
            words = [(payload[index] << 8) | payload[index + 1]
                     for index in range(2, len(payload), 2)]
            if address + len(words) > PROG_WORDS or any(word > WORD_MAX for word in words):
                return nak(NakBadArgument)
            if not self.halted:
                return nak(NakCoreRunning)
            for offset, word in enumerate(words):
                self.prog[address + offset] = word
            return ack()
        if command == CmdProgRead:
            address = (payload[0] << 8) | payload[1]
            count = payload[2]
            if not 1 <= count <= ProgMaxWords or address + count > PROG_WORDS:
                return nak(NakBadArgument)
            if not self.halted:
                return nak(NakCoreRunning)
            words = self.prog[address:address + count]
            return ReadResponse(StatusAck, seq, tuple(
                byte for word in words
                for byte in ((None, None) if word is None else (word >> 8, word & 0xFF))))
        if command == CmdMmioRead:
            index = payload[0]
            if not SfrMmioFirst <= index <= SfrMmioLast:
                return nak(NakBadArgument)
            return ack([self.mmio[index - SfrMmioFirst]])
        if command == CmdMmioWrite:
            index, data = payload
            if not SfrMmioFirst <= index <= SfrMmioLast:
                return nak(NakBadArgument)
            if mmio_lost:
                return nak(NakMmioLost)
            self.mmio[index - SfrMmioFirst] = data
            return ack()
        raise AssertionError(f"command {command:#x} passed the frame check")


class ReadResponse(Response):
    """An ACK whose payload may hold unknown bytes (None) that are not compared."""

    def __init__(self, status, seq, values):
        known = bytes(value if value is not None else 0 for value in values)
        object.__setattr__(self, "status", status)
        object.__setattr__(self, "seq", seq)
        object.__setattr__(self, "payload", known)
        object.__setattr__(self, "values", values)

    def matches(self, actual):
        return (actual.status == self.status and actual.seq == self.seq
                and len(actual.payload) == len(self.values)
                and all(value is None or value == byte
                        for value, byte in zip(self.values, actual.payload)))

    def __str__(self):
        shown = "".join("??" if value is None else f"{value:02x}" for value in self.values)
        return f"StatusAck seq={self.seq} payload={shown}"


def response_matches(expected, actual):
    """Compare a received response with the model's expectation."""
    if actual is None:
        return False
    if isinstance(expected, ReadResponse):
        return expected.matches(actual)
    return (expected.status, expected.seq, bytes(expected.payload)) == (
        actual.status, actual.seq, bytes(actual.payload))
