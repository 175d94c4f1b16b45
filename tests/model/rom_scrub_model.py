"""Clock-level model of overseer_rom_scrub and the program memory behind it, from the
specification's Program-memory CRC scrubber chapter. clock(pins, access, rst_n) gives one
clock's outputs, then steps over its ending edge. The running CRC is kept in binascii's
form (C is its complement) and each word is folded in by binascii.crc32 over its two
bytes, low byte first. Register numbers are typed in from the specification. The block's
reset is its reset_sync's flop (the companion blocks' Reset conditioning): rst_n low
clears the release flop at once, the reset flop takes its complement at each edge, so the
reset is 1 from the 1st edge after the fall and every flop takes it at the 2nd. Up to that
edge the block runs on; the reset is no term of SELECT, and the edge that takes it clears
T and FIRST_OK, so SELECT is 0 in every clock after an edge in reset."""

import binascii
from dataclasses import dataclass, field
from pathlib import Path

from model import reg_port
from model.reg_port import Access, RegisterMap  # Access: the strobe that clock() takes

PACKAGE_PATH = Path(__file__).resolve().parents[2] / "rtl" / "rom_scrub" / "rom_scrub_pkg.sv"

WORDS = 2048
ADDR_MASK = WORDS - 1
WORD_MASK = 0x3FFF
ADDR_WIDTH = 5
SCRUB_ID = 0x52
VERSION = 0x11
CRC_MASK = 0xFFFFFFFF

REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_ERROR = 0x00, 0x01, 0x02, 0x03, 0x04
REG_GAP_LO, REG_GAP_HI, REG_START_LO, REG_START_HI = 0x06, 0x07, 0x08, 0x09
REG_END_LO, REG_END_HI = 0x0A, 0x0B
REG_REF = (0x0C, 0x0D, 0x0E, 0x0F)
REG_RESULT = (0x10, 0x11, 0x12, 0x13)
REG_COUNT_LO, REG_COUNT_HI = 0x14, 0x15
LISTED = {REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_ERROR, REG_GAP_LO, REG_GAP_HI,
          REG_START_LO, REG_START_HI, REG_END_LO, REG_END_HI, *REG_REF, *REG_RESULT,
          REG_COUNT_LO, REG_COUNT_HI}
LOCKABLE = {REG_GAP_LO, REG_GAP_HI, REG_START_LO, REG_START_HI, REG_END_LO, REG_END_HI,
            *REG_REF}

CTRL_CONT, CTRL_SINGLE, CTRL_LEARN, CTRL_SELFTEST, CTRL_LOCK = 0x01, 0x02, 0x04, 0x08, 0x80
STATUS_BUSY, STATUS_PAUSED, STATUS_GAP, STATUS_DONE = 0x01, 0x02, 0x04, 0x08
STATUS_MODIFIED, STATUS_RANGE_ERR = 0x10, 0x20
ERROR_MISMATCH, ERROR_WRITE_LOCKED = 0x01, 0x02

# Pass states and tracker values (names of the chapter; the codes are the model's).
IDLE, RUN, GAP = "IDLE", "RUN", "GAP"
T_NONE, T_Q2, T_Q3, T_Q4 = 0, 2, 3, 4
# Self-test inversion mask on the 16-bit word {2'b00, w}.
SELFTEST_MASK = 0x0001

# Package names of the values above, for package_mismatches(): the two the chapter names.
PACKAGE_NAMES = {"ScrubAddrWidth": ADDR_WIDTH, "RomScrubId": SCRUB_ID}


def package_mismatches(path=PACKAGE_PATH):
    """(name, specification value, package value) for every constant that differs."""
    return reg_port.package_mismatches(PACKAGE_NAMES, path)


def word_bytes(word):
    """The two bytes of a 14-bit word in the signature: low byte, then bits 13:8."""
    return bytes((word & 0xFF, (word >> 8) & 0x3F))


def image_of(words):
    return b"".join(word_bytes(word) for word in words)


def range_addresses(start, end):
    return list(range(start, end + 1))


def reference_crc(memory, start, end):
    """binascii.crc32 of the byte image of memory[start..end]: the expected RESULT."""
    return binascii.crc32(image_of(memory[start:end + 1]))


@dataclass
class Outputs:
    """The block's outputs in one clock, as the model predicts them. None: not known (a
    synchronous memory's output before its first read, flops before the first reset)."""

    mem_addr: int
    mem_re: int
    mem_we: int
    mem_wdata: int
    rom_data: object
    crc_error: object
    pass_done: object
    rdata: object
    select: int = 0


@dataclass
class PassResult:
    clock: int  # the clock with END_STAGE = 1 (its ending edge is the result edge)
    value: int  # F
    start: int
    last: int
    learned: bool
    mismatch: bool
    inverted: bool  # the pass holds a self-test word


@dataclass
class StolenRead:
    clock: int  # the first clock (T = Q3)
    addr: int
    clean: bool = False  # both clocks selected, word sampled


@dataclass
class Events:
    reads: list = field(default_factory=list)  # StolenRead, in order
    entered: list = field(default_factory=list)  # (clock, addr, word, inverted)
    results: list = field(default_factory=list)  # PassResult
    aborts: list = field(default_factory=list)  # (clock, addr at the abort)
    starts: list = field(default_factory=list)  # (clock of the start edge, START, END)
    refused: list = field(default_factory=list)  # clock of every start refused by RANGE_ERR


class RomScrubModel:
    def __init__(self, sync_memory=False, memory=None):
        self.sync_memory = bool(sync_memory)
        self.memory = list(memory) if memory is not None else [0] * WORDS
        self.sync_read = None  # a synchronous memory's output register; None = unknown
        self.cycle = 0
        self.events = Events()
        self.port = RegisterMap(ADDR_WIDTH)
        self._map_registers()
        # reset_sync: release_meta (cleared by rst_n at once, D = 1) and rst_q (D = NOT
        # release_meta, no reset). The benches pull rst_n low before the first clock edge
        # and step the model from the clock after that edge: release_meta is clear, rst_q
        # is 1, and every other flop is unknown until the edge that ends this clock.
        self.release_meta = 0
        self.rst_q = 1
        self.known = False
        self.edge_in_reset = False  # the edge that began the present clock was in reset
        self.reset()

    # -- state ------------------------------------------------------------------------------
    def reset(self):
        self.tracker = T_NONE
        self.prev_re = 0  # R
        self.first_ok = 0
        self.state = IDLE
        self.addr = 0
        self.last = 0
        self.gap_count = 0
        self.crc = 0  # binascii form: C = crc ^ 0xFFFFFFFF, so C = 0xFFFFFFFF here
        self.word = 0
        self.word_addr = 0
        self.word_valid = 0
        self.end_stage = 0
        self.pass_start = 0
        self.pass_inverted = False  # the pass in progress holds a self-test word
        self.ending_pass = (0, 0, False)  # START, LAST, inverted of the pass at its end stage
        self.cont = 0
        self.learn = 0
        self.selftest = 0
        self.lock = 0
        self.done = 0
        self.modified = 0
        self.error = 0
        self.gap = 0
        self.start = 0
        self.end = ADDR_MASK
        self.ref = 0
        self.result = 0
        self.count = 0
        self.result_latch = 0  # RESULT[31:8] of the last RESULT_0 read
        self.count_latch = 0
        self.crc_error_q = 0
        self.pass_done_q = 0

    @property
    def range_err(self):
        return int(self.start > self.end)

    @property
    def in_reset(self):
        """The internal reset in the present clock: 1 from the 1st edge after rst_n falls,
        0 from the 2nd edge after it rises. The edge that ends a clock with it is an edge in
        reset: every flop takes its reset value there."""
        return self.rst_q

    @property
    def after_reset_edge(self):
        """The present clock follows an edge in reset: SELECT is 0 and the memory has the
        sequencer's address and read enable (`Select rule`_, `Reset`_)."""
        return self.edge_in_reset

    def set_memory(self, memory):
        self.memory = list(memory)

    # -- register map -----------------------------------------------------------------------
    def _map_registers(self):
        port = self.port
        port.register(REG_ID, lambda: SCRUB_ID)
        port.register(REG_VERSION, lambda: VERSION)
        port.register(REG_CTRL, self.ctrl_value, self._write_ctrl)
        port.register(REG_STATUS, lambda: self.status_value(self._running),
                      lambda data: self._next.update(status_clear=data))
        port.register(REG_ERROR, lambda: self.error,
                      lambda data: self._next.update(error_clear=data))
        port.register(REG_GAP_LO, lambda: self.gap & 0xFF,
                      lambda data: self._lockable("gap", self.gap & 0xFF00 | data))
        port.register(REG_GAP_HI, lambda: self.gap >> 8,
                      lambda data: self._lockable("gap", self.gap & 0xFF | data << 8))
        port.register(REG_START_LO, lambda: self.start & 0xFF,
                      lambda data: self._lockable("start", self.start & 0x700 | data))
        port.register(REG_START_HI, lambda: self.start >> 8,
                      lambda data: self._lockable("start", self.start & 0xFF | (data & 7) << 8))
        port.register(REG_END_LO, lambda: self.end & 0xFF,
                      lambda data: self._lockable("end", self.end & 0x700 | data))
        port.register(REG_END_HI, lambda: self.end >> 8,
                      lambda data: self._lockable("end", self.end & 0xFF | (data & 7) << 8))
        for index, addr in enumerate(REG_REF):
            shift = 8 * index
            port.register(addr, lambda shift=shift: self.ref >> shift & 0xFF,
                          lambda data, shift=shift: self._lockable(
                              "ref", self.ref & ~(0xFF << shift) & CRC_MASK | data << shift))
        port.register(REG_RESULT[0], lambda: self.result & 0xFF,
                      read_effect=lambda: self._next.update(result_latch=self.result >> 8))
        for index, addr in enumerate(REG_RESULT[1:]):
            port.register(addr, lambda shift=8 * index: self.result_latch >> shift & 0xFF)
        port.register(REG_COUNT_LO, lambda: self.count & 0xFF,
                      read_effect=lambda: self._next.update(count_latch=self.count >> 8))
        port.register(REG_COUNT_HI, lambda: self.count_latch)

    def ctrl_value(self):
        return (self.cont * CTRL_CONT | self.learn * CTRL_LEARN
                | self.selftest * CTRL_SELFTEST | self.lock * CTRL_LOCK)

    def status_value(self, core_running):
        return (STATUS_BUSY * int(self.state == RUN or bool(self.end_stage))
                | STATUS_PAUSED * int(self.state == RUN and not core_running)
                | STATUS_GAP * int(self.state == GAP)
                | STATUS_DONE * self.done | STATUS_MODIFIED * self.modified
                | STATUS_RANGE_ERR * self.range_err)

    def _write_ctrl(self, data):
        self._next["ctrl"] = data

    def _lockable(self, name, value):
        if not self.lock:
            self._next[name] = value

    # -- one clock --------------------------------------------------------------------------
    def select_of(self, pins):
        """SELECT from T, R, FIRST_OK, the pass state and the sequencer's pins only: the
        reset reaches it through the flops that the first edge in reset clears. None
        before the first edge in reset, while those flops are unknown, unless a pin forces
        it to 0."""
        if pins.rom_re or pins.rom_we or not pins.core_running:
            return 0
        if not self.known:
            return None
        want = ((self.tracker == T_Q3 and self.state == RUN)
                or (self.tracker == T_Q4 and self.first_ok))
        return int(bool(want and not self.prev_re))

    def mem_data_for(self, mem_addr):
        if self.sync_memory:
            return self.sync_read
        return self.memory[mem_addr]

    def clock(self, pins, access=None, rst_n=1):
        """Outputs of this clock; then the state of the next clock."""
        rst = self.rst_q
        if not rst_n:
            self.release_meta = 0  # the pin clears it at once, whatever the clock does
        select = self.select_of(pins)
        if select is None:
            mem_addr = mem_re = mem_data = None
        elif select:
            mem_addr, mem_re = self.addr, int(self.tracker == T_Q3)
        else:
            mem_addr, mem_re = pins.rom_addr & ADDR_MASK, pins.rom_re
        if select is not None:
            mem_data = self.mem_data_for(mem_addr)
        self._next = {}
        self._running = pins.core_running
        rdata = self.port.strobe(access)
        known = self.known
        outputs = Outputs(mem_addr, mem_re, pins.rom_we, pins.rom_wdata & WORD_MASK, mem_data,
                          self.crc_error_q if known else None,
                          self.pass_done_q if known else None,
                          rdata if known else None, select)
        if rst:
            # A stolen read in this clock still reads at its end (the memory takes its
            # address), but its word is not taken: the reset wins at this edge.
            self.reset()
            self.known = True
        else:
            self._edge(pins, select, mem_data)
        self.edge_in_reset = rst
        # The memory, which no reset touches.
        if mem_re is None:
            self.sync_read = None
        elif mem_re:
            self.sync_read = self.memory[mem_addr]
        if pins.rom_we:
            self.memory[pins.rom_addr & ADDR_MASK] = pins.rom_wdata & WORD_MASK
        self.rst_q = int(not self.release_meta)
        if rst_n:
            self.release_meta = 1
        self.cycle += 1
        return outputs

    def _start(self):
        """*start*: RUN at START with LAST := END, or IDLE while RANGE_ERR = 1. Returns the
        new state and (ADDR, LAST), or None when refused."""
        if self.start > self.end:
            self.events.refused.append(self.cycle)
            return IDLE, None
        self.events.starts.append((self.cycle, self.start, self.end))
        return RUN, (self.start, self.end)

    def _edge(self, pins, select, mem_data):
        updates = self._next
        cycle = self.cycle
        running = pins.core_running
        ctrl = updates.get("ctrl")
        single = ctrl is not None and bool(ctrl & CTRL_SINGLE)
        slot_end = self.tracker == T_Q4 and running
        # Tracker, R, FIRST_OK and the word register.
        if not running:
            tracker = T_NONE
        elif pins.rom_re:
            tracker = T_Q2
        elif self.tracker == T_Q2:
            tracker = T_Q3
        elif self.tracker == T_Q3:
            tracker = T_Q4
        else:
            tracker = T_NONE
        first_ok = int(self.tracker == T_Q3 and bool(select))
        if first_ok:
            self.events.reads.append(StolenRead(cycle, self.addr))
        sample = self.tracker == T_Q4 and bool(select)
        if sample:
            assert self.events.reads and self.events.reads[-1].clock == cycle - 1
            self.events.reads[-1].clean = True
            assert mem_data is not None, "stolen read sampled an unknown memory output"
        # Pass state, in the chapter's order of priority.
        state, addr, last, gap_count = self.state, self.addr, self.last, self.gap_count
        crc = self.crc
        end_stage = 0
        enter = False
        starting = None
        if self.state == RUN and pins.rom_we:
            self.events.aborts.append((cycle, self.addr))
            crc = 0
            state, starting = self._start()
        elif self.state == RUN and self.word_valid and self.addr == self.last:
            enter = True
            end_stage = 1
            if self.cont and self.gap == 0:
                state, starting = self._start()
            elif self.cont:
                state, gap_count = GAP, self.gap
            else:
                state = IDLE
        elif self.state == RUN and self.word_valid:
            enter = True
            addr = (self.addr + 1) & ADDR_MASK
        elif self.state == GAP and not self.cont:
            state = IDLE
        elif self.state == GAP and slot_end and self.gap_count == 1:
            state, starting = self._start()
        elif self.state == GAP and slot_end and self.gap_count > 1:
            gap_count = self.gap_count - 1
        elif self.state == IDLE and (self.cont or (single and not self.range_err)):
            state, starting = self._start()
        # The end stage: the result edge of the pass that ended at the previous edge.
        error_set = 0
        learn = self.learn
        ref = self.ref
        if self.end_stage:
            assert not enter, "a word entered C at a result edge"
            value = self.crc
            learned = bool(self.learn)
            mismatch = not learned and value != self.ref
            if learned:
                ref = value
                learn = 0
            elif mismatch:
                error_set |= ERROR_MISMATCH
            start, last_addr, inverted = self.ending_pass
            self.events.results.append(PassResult(cycle, value, start, last_addr, learned,
                                                  mismatch, inverted))
            self.result = value
            self.count = (self.count + 1) & 0xFFFF
            crc = 0
        # The word enters C (rows 2 and 3), bit 0 inverted by an armed self-test.
        selftest = self.selftest
        if enter:
            mask = SELFTEST_MASK if self.selftest else 0
            crc = binascii.crc32(word_bytes(self.word ^ mask), crc)
            self.events.entered.append((cycle, self.word_addr, self.word, bool(mask)))
            if mask:
                selftest = 0
                self.pass_inverted = True
            if end_stage:
                self.ending_pass = (self.pass_start, self.last, self.pass_inverted)
        if state == RUN and starting is not None:
            self.pass_start = starting[0]
            self.pass_inverted = False
        if starting is not None:
            addr, last = starting
        if pins.rom_we and self.lock:
            error_set |= ERROR_WRITE_LOCKED
        # Registers; a write lands at this edge, a bit set at it wins over a W1C clear.
        lock = self.lock
        cont = self.cont
        if ctrl is not None:
            if ctrl & CTRL_SELFTEST:
                selftest = 1
            if ctrl & CTRL_LEARN and not self.lock:
                learn = 1
            if not self.lock:
                cont = int(bool(ctrl & CTRL_CONT))
            if ctrl & CTRL_LOCK and not self.lock:
                # A LEARN still armed is dropped at the locking edge (a result edge at this
                # edge has learned above).
                learn = 0
                lock = 1
        status_clear = updates.get("status_clear", 0)
        if status_clear & STATUS_DONE:
            self.done = 0
        if self.end_stage:
            self.done = 1
        if status_clear & STATUS_MODIFIED:
            self.modified = 0
        if pins.rom_we:
            self.modified = 1
        error = self.error
        if "error_clear" in updates and not self.lock:
            error &= ~updates["error_clear"]
        self.error = (error | error_set) & (ERROR_MISMATCH | ERROR_WRITE_LOCKED)
        self.crc_error_q = int(self.error != 0)
        self.pass_done_q = self.end_stage
        for name in ("gap", "start", "end"):
            if name in updates:
                setattr(self, name, updates[name])
        if "ref" in updates and not (self.end_stage and self.learn):
            ref = updates["ref"]  # a learning result edge overrides a REF byte write
        self.ref, self.learn, self.selftest = ref, learn, selftest
        self.lock, self.cont = lock, cont
        if "result_latch" in updates:
            self.result_latch = updates["result_latch"]
        if "count_latch" in updates:
            self.count_latch = updates["count_latch"]
        self.state, self.addr, self.last, self.gap_count = state, addr, last, gap_count
        self.crc = crc
        self.end_stage = end_stage
        self.tracker = tracker
        self.prev_re = pins.rom_re
        self.first_ok = first_ok
        if sample:
            self.word = mem_data
            self.word_addr = self.addr
        self.word_valid = int(sample)
