"""The sequencer's program-memory pins, clock by clock, after the specification's
Four-phase cycle and Run control chapters: four-clock slots with rom_re in Q1, halts at
the edge ending Q4, RUN and STEP starting Q1 in the clock after the request, RESET_CORE
halting at the end of its request clock, and while halted PROG_WRITE (rom_we one clock a
word) and PROG_READ (rom_re one clock, the address held a second clock)."""

from dataclasses import dataclass

PC_MASK = 0x7FF
WORD_MASK = 0x3FFF


@dataclass(frozen=True)
class BusPins:
    """The sequencer-side inputs of the shim in one clock."""

    rom_addr: int = 0
    rom_re: int = 0
    rom_we: int = 0
    rom_wdata: int = 0
    core_running: int = 0


class SequencerBus:
    """Call pins() once per clock for that clock's pins. A request made after pins() has
    returned a clock is the debug request pulse of that clock: it acts at the edge that
    ends it, so RUN makes the next clock Q1 and RESET_CORE makes it halted."""

    def __init__(self, rng, pc=0, host_addr=0):
        self.rng = rng
        self.running = False
        self.phase = 0  # 1..4 while running, the phase of the clock last returned
        self.pc = pc & PC_MASK
        self.host_addr = host_addr & PC_MASK
        self.host_wdata = 0
        self.halt_pending = False
        self.stepping = False
        self.resume_next = False  # RUN or STEP taken: the next clock is Q1
        self.reset_now = False  # RESET_CORE in the next clock returned
        self.host_ops = []  # queued host clocks while halted: (addr, re, we, wdata)
        self.jump_rate = 0.1  # chance that an instruction jumps
        self.clock = 0
        self.slots = 0  # Q1 clocks returned
        self.cuts = []  # (clock, phase, why) of every stop of the core

    # -- requests -------------------------------------------------------------------------
    def run(self):
        assert not self.running, "RUN while running"
        self.resume_next = True
        self.stepping = False

    def step(self):
        assert not self.running, "STEP while running"
        self.resume_next = True
        self.stepping = True

    def halt(self):
        """HALT (or a fault, which stops at the same boundary on these pins)."""
        if self.running:
            self.halt_pending = True

    def reset_core(self):
        self.reset_now = True

    def prog_write(self, addr, words):
        assert not self.running, "PROG_WRITE while running"
        for offset, word in enumerate(words):
            self.host_ops.append(((addr + offset) & PC_MASK, 0, 1, word & WORD_MASK))

    def prog_read(self, addr, count=1):
        assert not self.running, "PROG_READ while running"
        for offset in range(count):
            where = (addr + offset) & PC_MASK
            self.host_ops.append((where, 1, 0, self.host_wdata))
            self.host_ops.append((where, 0, 0, self.host_wdata))

    def host_busy(self):
        return bool(self.host_ops)

    @property
    def next_is_q1(self):
        """The next clock returned is Q1 of a slot (the core running on)."""
        return (self.running and self.phase == 4 and not self.halt_pending
                and not self.stepping and not self.reset_now) or (
                    not self.running and self.resume_next and not self.reset_now)

    # -- one clock ------------------------------------------------------------------------
    def _next_pc(self):
        if self.rng.random() < self.jump_rate:
            return self.rng.randrange(PC_MASK + 1)
        return (self.pc + 1) & PC_MASK

    def pins(self):
        """The pins of the next clock; the state moves on by that clock."""
        clock = self.clock
        self.clock += 1
        if self.reset_now:
            # The reset request acted at the edge that ended the previous clock.
            self.reset_now = False
            if self.running:
                self.cuts.append((clock, self.phase, "reset"))
            self.running = False
            self.halt_pending = False
            self.stepping = False
            self.resume_next = False
            self.pc = 0
        elif self.running and self.phase == 4:
            self.pc = self._next_pc()
            if self.halt_pending or self.stepping:
                self.cuts.append((clock, 4, "step" if self.stepping else "halt"))
                self.running = False
                self.halt_pending = False
                self.stepping = False
            else:
                self.phase = 0
        elif not self.running and self.resume_next:
            self.resume_next = False
            self.running = True
            self.phase = 0
        if self.running:
            self.phase += 1
            if self.phase == 1:
                self.slots += 1
            return BusPins(self.pc, int(self.phase == 1), 0, self.host_wdata, 1)
        self.phase = 0
        if self.host_ops:
            addr, read, write, wdata = self.host_ops.pop(0)
            self.host_addr, self.host_wdata = addr, wdata
            return BusPins(addr, read, write, wdata, 0)
        return BusPins(self.host_addr, 0, 0, self.host_wdata, 0)
