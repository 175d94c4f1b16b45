"""Clock-level model of overseer_safe_out, written from the specification's Safe-state
output driver chapter.

SafeOutModel holds the block's state in one clock and steps it at each rising edge from
the pins as they stand before that edge (pins change between edges): the reset
synchronizers, the input synchronizers, the safe-request capture flop and its
synchronizer, the output register and command, the prescaled settle timer, the readback
compare, the test-pulse scheduler, the causes (the software request and the fault inputs
included) and the keyed unlock. The register map gives what a read returns in a clock;
out_drive() the gated outputs. Constants are typed in from the specification;
package_mismatches() compares the ones it names with rtl/safe_out/safe_out_pkg.sv."""

from dataclasses import dataclass
from pathlib import Path

from model import reg_port
from model.reg_port import RegisterMap

PACKAGE_PATH = Path(__file__).resolve().parents[2] / "rtl" / "safe_out" / "safe_out_pkg.sv"

SPEC = {"SafeOutId": 0x53, "UnlockFirst": 0xC3, "UnlockSecond": 0x3C}
globals().update(SPEC)

ADDR_WIDTH = 5
MAX_OUTPUTS = 8
MAX_FAULT_INPUTS = 8
REG_ID, REG_STATUS, REG_CAUSE, REG_ACTIVE = 0x00, 0x01, 0x02, 0x03
REG_COMMAND, REG_DRIVE, REG_READBACK, REG_SAFE_VALUE = 0x04, 0x05, 0x06, 0x07
REG_RB_FAULT, REG_TP_FAULT, REG_TP_ENABLE, REG_KEY = 0x08, 0x09, 0x0A, 0x0B
REG_SETTLE_LO, REG_SETTLE_HI, REG_WIDTH_LO, REG_WIDTH_HI = 0x0C, 0x0D, 0x0E, 0x0F
REG_PERIOD_LO, REG_PERIOD_HI = 0x10, 0x11
REG_PRESCALE_LO, REG_PRESCALE_HI = 0x12, 0x13
REG_SAFE_REQUEST, REG_FAULT_CAUSE, REG_FAULT_ACTIVE = 0x14, 0x15, 0x16
REG_COUNT = 0x17  # addresses at and above read 0
# The configuration (R/W*): written only in the safe state.
CONFIG_REGISTERS = (REG_TP_ENABLE, *range(REG_SETTLE_LO, REG_PRESCALE_HI + 1))
WIDE_REGISTERS = {REG_SETTLE_LO: "settle", REG_WIDTH_LO: "width", REG_PERIOD_LO: "period",
                  REG_PRESCALE_LO: "prescale"}
REQUEST_BIT = 1  # SAFE_REQUEST bit 0

STATUS_SAFE, STATUS_ARMED, STATUS_SETTLED, STATUS_PULSE = 1, 2, 4, 8
READBACK, TEST_PULSE, WDT_TRIP, LOCKSTEP, SAFE_REQ, RESET, SOFTWARE, FAULT = (
    1 << bit for bit in range(8))
CAUSE_NAMES = {READBACK: "READBACK", TEST_PULSE: "TEST_PULSE", WDT_TRIP: "WDT_TRIP",
               LOCKSTEP: "LOCKSTEP", SAFE_REQ: "SAFE_REQ", RESET: "RESET",
               SOFTWARE: "SOFTWARE", FAULT: "FAULT"}
CAUSE_RESET_VALUE = RESET
CONFIG_RESET = {"tp_enable": 0x00, "settle": 0x0010, "width": 0x0020, "period": 0x0400,
                "prescale": 0x0000}
COUNTER_MAX = 0xFFFF  # the tick counts stop there
PRESCALE_MAX = 0xFFFF
CLOCK_HZ = 36.864e6


def package_mismatches(path=PACKAGE_PATH):
    """(name, specification value, package value) for every constant that differs."""
    return reg_port.package_mismatches(SPEC, path)


def reachable_seconds(prescale, ticks):
    """The time of `ticks` ticks at this PRESCALE (Timing prescaler: ticks x
    (PRESCALE + 1) clocks) at the specification's clock."""
    return ticks * (prescale + 1) / CLOCK_HZ


@dataclass
class Pins:
    """The input pins in one clock (their value just before the edge that ends it).
    safe_req_fell: safe_req_n was low at some time in the clock (a pulse shorter than the
    clock sets the capture flop asynchronously even when the pin is high again at the
    edge)."""

    rst_n: int = 1
    readback: int = 0
    wdt_trip: int = 0
    lockstep_error: int = 0
    safe_req_n: int = 1
    fault_in: int = 0
    addr: int = 0
    wdata: int = 0
    write: int = 0
    read: int = 0
    safe_req_fell: int = 0


class SafeOutModel:
    def __init__(self, outputs=8, safe_value=0, fault_inputs=2):
        if not 1 <= outputs <= MAX_OUTPUTS:
            raise ValueError(f"OUTPUTS {outputs}")
        if not 1 <= fault_inputs <= MAX_FAULT_INPUTS:
            raise ValueError(f"FAULT_INPUTS {fault_inputs}")
        self.outputs = outputs
        self.mask = (1 << outputs) - 1
        self.fault_inputs = fault_inputs
        self.fault_mask = (1 << fault_inputs) - 1
        self.safe_value = safe_value & self.mask
        # The two reset_syncs of rst_n (the companion blocks' Reset conditioning): a
        # release flop cleared by the pin at once (D = 1) and the reset flop, D = NOT release
        # flop, no reset. The block's reset rst is the reset flop; the gates' reset
        # gate_rst (ASSERT_AT_ONCE = 1) is the reset flop OR NOT the release flop. One pin
        # drives both, and once it has fallen (the bench pulses it before the first edge)
        # both hold the same values in a zero-delay model, so one pair stands for both.
        self.release_meta = 0
        self.rst_q = 1
        self.rst_n = 0
        self.capture_q = 0  # no reset of its own: the first edge in reset clears it
        self.apply_reset()
        self.regs = RegisterMap(ADDR_WIDTH)
        self._build_registers()

    # -- state ------------------------------------------------------------------------------
    def apply_reset(self):
        """Every flop with a reset at its reset value, as at an edge in reset."""
        self.safe = 1
        self.cause = CAUSE_RESET_VALUE
        self.fault_cause = 0
        self.command = self.safe_value
        self.out_q = self.safe_value
        self.armed = 0
        self.rb_fault = 0
        self.tp_fault = 0
        for name, value in CONFIG_RESET.items():
            setattr(self, name, value)
        self.settle_ticks = 0
        self.settle_prescale = 0
        self.hold_scheduler()
        self.readback_sync = [self.safe_value, self.safe_value]
        self.wdt_sync = [0, 0]
        self.lockstep_sync = [0, 0]
        self.fault_sync = [0, 0]
        self.catch_meta = 0
        self.caught = 0

    def hold_scheduler(self):
        self.slot = self.outputs - 1
        self.slot_count = 0  # clocks since the slot start (tick and prescale counts)
        self.pulse = 0
        self.pulse_count = 0

    def rst(self, pins=None):
        """The block's reset in the present clock: 1 from the 1st edge after rst_n falls to
        the 2nd edge after it rises. The edge that ends a clock with it is an edge in reset,
        at which every flop takes its reset value. (The pins do not change it between
        edges.)"""
        return self.rst_q

    def gate_rst(self, pins=None):
        """The gates' reset in a clock with these pins: also 1 at once while rst_n is low,
        and until the release flop is set again at an edge with rst_n high."""
        rst_n = self.rst_n if pins is None else pins.rst_n
        return int(self.rst_q or not self.release_meta or not rst_n)

    def pin_fell(self):
        """safe_req_n fell now, between edges (the clock stopped, or a bench without a
        pending clock): the capture flop's asynchronous set."""
        self.capture_q = 1

    # -- values in the current clock ------------------------------------------------------
    def tick_clocks(self):
        return self.prescale + 1

    def settled(self):
        return int(self.settle_ticks >= self.settle)

    def pulse_mask(self):
        return 1 << self.slot if self.pulse else 0

    def mismatches(self):
        """(readback mismatch bits, test-pulse mismatch bits) in this clock."""
        if not self.settled():
            return 0, 0
        if not self.safe and self.caught:
            return 0, 0  # the gates already force the outputs
        differ = (self.readback_sync[1] ^ self.out_q) & self.mask
        return differ & ~self.pulse_mask(), differ & self.pulse_mask()

    @staticmethod
    def software_request(pins):
        return int(bool(pins.write and not pins.read and pins.addr == REG_SAFE_REQUEST
                        and pins.wdata & REQUEST_BIT))

    def fault_active(self):
        return self.fault_sync[1] & self.fault_mask

    def active(self, pins=None):
        """The causes active in this clock; SOFTWARE only with the pins of a clock that
        writes SAFE_REQUEST (never in a read clock)."""
        readback, test_pulse = self.mismatches()
        return ((READBACK if readback else 0) | (TEST_PULSE if test_pulse else 0)
                | (WDT_TRIP if self.wdt_sync[1] else 0)
                | (LOCKSTEP if self.lockstep_sync[1] else 0)
                | (SAFE_REQ if self.caught else 0)
                | (SOFTWARE if pins is not None and self.software_request(pins) else 0)
                | (FAULT if self.fault_active() else 0))

    def status(self):
        return ((STATUS_SAFE if self.safe else 0) | (STATUS_ARMED if self.armed else 0)
                | (STATUS_SETTLED if self.settled() else 0)
                | (STATUS_PULSE if self.pulse else 0))

    def out_drive(self, pins):
        """The outputs after the gates: the safe values while forced by the safe-request
        pin or the gates' reset, out_q otherwise."""
        if not pins.safe_req_n or self.gate_rst(pins):
            return self.safe_value
        return self.out_q

    def read(self, address):
        return self.regs.read(address)

    # -- the edge ---------------------------------------------------------------------------
    def edge(self, pins):
        """Steps the state over the rising edge that ends a clock with these pins."""
        in_reset = self.rst_q
        # The reset synchronizers themselves: a low pin cleared the release flop during the
        # clock; the reset flop takes its complement at the edge.
        if not pins.rst_n:
            self.release_meta = 0
        self.rst_q = int(not self.release_meta)
        self.release_meta = int(bool(pins.rst_n))
        self.rst_n = pins.rst_n
        # The capture flop as the edge samples it: set by any low level in the clock.
        capture = int(bool(self.capture_q or pins.safe_req_fell or not pins.safe_req_n))
        pin_low = int(not pins.safe_req_n)
        if in_reset:
            self.apply_reset()
            self.capture_q = pin_low  # cleared by the reset's load unless the pin sets it
            return
        active = self.active(pins)
        readback_bits, test_pulse_bits = self.mismatches()
        settled = self.settled()
        held = self.safe and self.cause & SAFE_REQ
        clear = held and self.caught
        write = pins.write and not pins.read
        key = pins.wdata if write and pins.addr == REG_KEY else None
        old_out, old_command = self.out_q, self.command
        old_settle, old_prescale = self.settle, self.prescale
        fault_active = self.fault_active()

        # Synchronizers and the capture flop.
        self.readback_sync = [pins.readback & self.mask, self.readback_sync[0]]
        self.wdt_sync = [pins.wdt_trip, self.wdt_sync[0]]
        self.lockstep_sync = [pins.lockstep_error, self.lockstep_sync[0]]
        self.fault_sync = [pins.fault_in & self.fault_mask, self.fault_sync[0]]
        self.catch_meta, self.caught = capture, self.catch_meta
        self.capture_q = 1 if pin_low else int(capture and not clear)

        self.cause |= active
        self.fault_cause |= fault_active
        self.rb_fault |= readback_bits
        self.tp_fault |= test_pulse_bits

        if self.safe and write and pins.addr in CONFIG_REGISTERS:
            self._config_write(pins.addr, pins.wdata)

        if active:
            self.safe = 1
            self.armed = 0
            self.command = self.safe_value
            self.out_q = self.safe_value
            self.hold_scheduler()
        elif self.safe:
            if key is not None:
                self._key(key, settled)
            self.hold_scheduler()
        else:
            self._operate(pins, write, old_command)

        # The settle timer, with the settings of the clock before the edge.
        if self.out_q != old_out:
            self.settle_ticks, self.settle_prescale = 0, 0
        elif self.settle_ticks >= old_settle:
            pass
        elif self.settle_prescale >= old_prescale:
            self.settle_prescale = 0
            self.settle_ticks += 1
        else:
            self.settle_prescale += 1

    def _key(self, key, settled):
        if not self.armed:
            self.armed = int(key == UnlockFirst)
        elif key == UnlockSecond and settled:
            self.armed = 0
            self.safe = 0
            self.cause = 0
            self.fault_cause = 0
            self.rb_fault = 0
            self.tp_fault = 0
        else:
            self.armed = 0

    def _operate(self, pins, write, old_command):
        """Outside the safe state with no cause active: command write, pulse scheduler.
        The pulse and slot timers in clocks (PRESCALE cannot change here)."""
        ticks = self.tick_clocks()
        width = max(self.width, 1) * ticks
        period = max(self.period, 1) * ticks
        limit = (COUNTER_MAX + 1) * ticks  # beyond every rule's reach
        pulse_ends = self.pulse and self.pulse_count >= width - 1 and self.settled()
        slot_ends = self.slot_count >= period - 1 and not self.pulse
        if pulse_ends:
            self.pulse = 0
        elif self.pulse:
            self.pulse_count = min(self.pulse_count + 1, limit)
        if slot_ends:
            self.slot = (self.slot + 1) % self.outputs
            self.slot_count = 0
            if self.tp_enable >> self.slot & 1 and old_command >> self.slot & 1:
                self.pulse = 1
                self.pulse_count = 0
        else:
            self.slot_count = min(self.slot_count + 1, limit)
        if write and pins.addr == REG_COMMAND:
            self.command = pins.wdata & self.mask
        self.out_q = self.command & ~self.pulse_mask() & self.mask

    def _config_write(self, address, data):
        if address == REG_TP_ENABLE:
            self.tp_enable = data & self.mask
            return
        low = address - (address - REG_SETTLE_LO) % 2
        name = WIDE_REGISTERS[low]
        value = getattr(self, name)
        if address == low:
            value = value & 0xFF00 | data
        else:
            value = value & 0x00FF | data << 8
        setattr(self, name, value)

    # -- idle stretches ---------------------------------------------------------------------
    def quiet_clocks(self, pins):
        """How many edges in a row, from the one that ends this clock, do nothing but count
        the three timers when every clock has these pins (no strobe, every pin steady, a
        load that follows out_drive, a mismatch only where it is not yet compared). Used
        to skip long prescaled stretches exactly; 0 when the next edge may do more."""
        if (pins.write or pins.read or self.rst_q or not self.release_meta or not pins.rst_n
                or not pins.safe_req_n):
            return 0
        if pins.safe_req_fell or self.capture_q or self.catch_meta or self.caught:
            return 0
        steady = (self.readback_sync[0] == self.readback_sync[1] == pins.readback & self.mask
                  and self.wdt_sync[0] == self.wdt_sync[1] == pins.wdt_trip
                  and self.lockstep_sync[0] == self.lockstep_sync[1] == pins.lockstep_error
                  and self.fault_sync[0] == self.fault_sync[1]
                  == pins.fault_in & self.fault_mask)
        if not steady or self.active(pins):
            return 0
        ticks = self.tick_clocks()
        gaps = []
        if not self.settled():
            if self.settle_prescale > self.prescale:
                return 0  # wraps at the next edge
            gaps.append(self.settle * ticks - (self.settle_ticks * ticks + self.settle_prescale))
        if not self.safe:
            if self.pulse:
                left = max(self.width, 1) * ticks - 1 - self.pulse_count
                if left > 0:
                    gaps.append(left)
                elif self.settled():
                    return 0  # the pulse ends at this edge
            else:
                gaps.append(max(self.period, 1) * ticks - 1 - self.slot_count)
        return max(min(gaps), 0) if gaps else 1 << 40

    def skip(self, clocks):
        """Steps `clocks` edges at once; at most quiet_clocks() of them."""
        if not self.settled():
            ticks = self.tick_clocks()
            total = self.settle_ticks * ticks + self.settle_prescale + clocks
            self.settle_ticks, self.settle_prescale = divmod(total, ticks)
        if not self.safe:
            limit = (COUNTER_MAX + 1) * self.tick_clocks()
            if self.pulse:
                self.pulse_count = min(self.pulse_count + clocks, limit)
            self.slot_count = min(self.slot_count + clocks, limit)

    # -- registers --------------------------------------------------------------------------
    def _build_registers(self):
        regs = self.regs
        regs.register(REG_ID, lambda: SafeOutId)
        regs.register(REG_STATUS, self.status)
        regs.register(REG_CAUSE, lambda: self.cause)
        regs.register(REG_ACTIVE, self.active)
        regs.register(REG_COMMAND, lambda: self.command)
        regs.register(REG_DRIVE, lambda: self.out_q)
        regs.register(REG_READBACK, lambda: self.readback_sync[1])
        regs.register(REG_SAFE_VALUE, lambda: self.safe_value)
        regs.register(REG_RB_FAULT, lambda: self.rb_fault)
        regs.register(REG_TP_FAULT, lambda: self.tp_fault)
        regs.register(REG_TP_ENABLE, lambda: self.tp_enable)
        regs.register(REG_KEY, lambda: 0)
        for address, name in WIDE_REGISTERS.items():
            regs.register(address, lambda name=name: getattr(self, name) & 0xFF)
            regs.register(address + 1, lambda name=name: getattr(self, name) >> 8)
        regs.register(REG_SAFE_REQUEST, lambda: 0)
        regs.register(REG_FAULT_CAUSE, lambda: self.fault_cause)
        regs.register(REG_FAULT_ACTIVE, self.fault_active)
