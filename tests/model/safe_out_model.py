"""Clock-level model of overseer_safe_out, written from the specification's Safe-state
output driver chapter.

SafeOutModel holds the block's state in one clock and steps it at each rising edge from
the pins as they stand before that edge (pins change between edges): the reset
synchronizer, the input synchronizers, the output register and command, the settle timer,
the readback compare, the test-pulse scheduler, the causes and the keyed unlock. The
register map gives what a read returns in a clock; out_drive() the gated outputs.
Constants are typed in from the specification; package_mismatches() compares the ones it
names with rtl/safe_out/safe_out_pkg.sv."""

from dataclasses import dataclass
from pathlib import Path

from model.isa_model import load_package_constants
from model.reg_port import RegisterMap

PACKAGE_PATH = Path(__file__).resolve().parents[2] / "rtl" / "safe_out" / "safe_out_pkg.sv"

SPEC = {"SafeOutId": 0x53, "UnlockFirst": 0xC3, "UnlockSecond": 0x3C}
globals().update(SPEC)

ADDR_WIDTH = 5
MAX_OUTPUTS = 8
REG_ID, REG_STATUS, REG_CAUSE, REG_ACTIVE = 0x00, 0x01, 0x02, 0x03
REG_COMMAND, REG_DRIVE, REG_READBACK, REG_SAFE_VALUE = 0x04, 0x05, 0x06, 0x07
REG_RB_FAULT, REG_TP_FAULT, REG_TP_ENABLE, REG_KEY = 0x08, 0x09, 0x0A, 0x0B
REG_SETTLE_LO, REG_SETTLE_HI, REG_WIDTH_LO, REG_WIDTH_HI = 0x0C, 0x0D, 0x0E, 0x0F
REG_PERIOD_LO, REG_PERIOD_HI = 0x10, 0x11
REG_COUNT = 0x12  # addresses at and above read 0
CONFIG_REGISTERS = range(REG_TP_ENABLE, REG_PERIOD_HI + 1)  # KEY excluded below

STATUS_SAFE, STATUS_ARMED, STATUS_SETTLED, STATUS_PULSE = 1, 2, 4, 8
READBACK, TEST_PULSE, WDT_TRIP, LOCKSTEP, SAFE_REQ, RESET = (1 << bit for bit in range(6))
CAUSE_RESET_VALUE = RESET
CONFIG_RESET = {"tp_enable": 0x00, "settle": 0x0010, "width": 0x0020, "period": 0x0400}
COUNTER_MAX = 0xFFFF


def package_mismatches(path=PACKAGE_PATH):
    """(name, specification value, package value) for every constant that differs."""
    found = load_package_constants(path)
    return [(name, value, found.get(name)) for name, value in SPEC.items()
            if found.get(name) != value]


@dataclass
class Pins:
    """The input pins in one clock (their value just before the edge that ends it)."""

    rst_n: int = 1
    readback: int = 0
    wdt_trip: int = 0
    lockstep_error: int = 0
    safe_req_n: int = 1
    addr: int = 0
    wdata: int = 0
    write: int = 0
    read: int = 0


class SafeOutModel:
    def __init__(self, outputs=8, safe_value=0):
        if not 1 <= outputs <= MAX_OUTPUTS:
            raise ValueError(f"OUTPUTS {outputs}")
        self.outputs = outputs
        self.mask = (1 << outputs) - 1
        self.safe_value = safe_value & self.mask
        # The reset synchronizer: rst = NOT rst_n OR NOT its second stage.
        self.reset_stage1 = 0
        self.reset_stage2 = 0
        self.rst_n = 0
        self.apply_reset()
        self.regs = RegisterMap(ADDR_WIDTH)
        self._build_registers()

    # -- state ------------------------------------------------------------------------------
    def apply_reset(self):
        """Every flop at its reset value, as at an edge in reset."""
        self.safe = 1
        self.cause = CAUSE_RESET_VALUE
        self.command = self.safe_value
        self.out_q = self.safe_value
        self.armed = 0
        self.rb_fault = 0
        self.tp_fault = 0
        self.tp_enable = CONFIG_RESET["tp_enable"]
        self.settle = CONFIG_RESET["settle"]
        self.width = CONFIG_RESET["width"]
        self.period = CONFIG_RESET["period"]
        self.timer = 0
        self.hold_scheduler()
        self.readback_sync = [self.safe_value, self.safe_value]
        self.wdt_sync = [0, 0]
        self.lockstep_sync = [0, 0]
        self.safe_req_sync = [1, 1]

    def hold_scheduler(self):
        self.slot = self.outputs - 1
        self.slot_count = 0
        self.pulse = 0
        self.pulse_count = 0

    def rst(self, pins=None):
        """The block's reset in a clock with these pins."""
        rst_n = self.rst_n if pins is None else pins.rst_n
        return int(not rst_n or not self.reset_stage2)

    # -- values in the current clock ------------------------------------------------------
    def settled(self):
        return int(self.timer >= self.settle)

    def pulse_mask(self):
        return 1 << self.slot if self.pulse else 0

    def mismatches(self):
        """(readback mismatch bits, test-pulse mismatch bits) in this clock."""
        if not self.settled():
            return 0, 0
        if not self.safe and not self.safe_req_sync[1]:
            return 0, 0  # the gates already force the outputs
        differ = (self.readback_sync[1] ^ self.out_q) & self.mask
        return differ & ~self.pulse_mask(), differ & self.pulse_mask()

    def active(self):
        readback, test_pulse = self.mismatches()
        return ((READBACK if readback else 0) | (TEST_PULSE if test_pulse else 0)
                | (WDT_TRIP if self.wdt_sync[1] else 0)
                | (LOCKSTEP if self.lockstep_sync[1] else 0)
                | (SAFE_REQ if not self.safe_req_sync[1] else 0))

    def status(self):
        return ((STATUS_SAFE if self.safe else 0) | (STATUS_ARMED if self.armed else 0)
                | (STATUS_SETTLED if self.settled() else 0)
                | (STATUS_PULSE if self.pulse else 0))

    def out_drive(self, pins):
        """The outputs after the gates: the safe values while forced by the safe-request
        pin or the reset, out_q otherwise."""
        if not pins.safe_req_n or self.rst(pins):
            return self.safe_value
        return self.out_q

    def read(self, address):
        return self.regs.read(address)

    # -- the edge ---------------------------------------------------------------------------
    def edge(self, pins):
        """Steps the state over the rising edge that ends a clock with these pins."""
        in_reset = self.rst(pins)
        # The reset synchronizer itself.
        if not pins.rst_n:
            self.reset_stage1, self.reset_stage2 = 0, 0
        else:
            self.reset_stage1, self.reset_stage2 = 1, self.reset_stage1
        self.rst_n = pins.rst_n
        if in_reset:
            self.apply_reset()
            return
        active = self.active()
        readback_bits, test_pulse_bits = self.mismatches()
        settled = self.settled()
        write = pins.write and not pins.read
        key = pins.wdata if write and pins.addr == REG_KEY else None
        old_out, old_command, old_settle = self.out_q, self.command, self.settle

        # Synchronizers.
        self.readback_sync = [pins.readback & self.mask, self.readback_sync[0]]
        self.wdt_sync = [pins.wdt_trip, self.wdt_sync[0]]
        self.lockstep_sync = [pins.lockstep_error, self.lockstep_sync[0]]
        self.safe_req_sync = [pins.safe_req_n, self.safe_req_sync[0]]

        self.cause |= active
        self.rb_fault |= readback_bits
        self.tp_fault |= test_pulse_bits

        if self.safe and write and pins.addr in CONFIG_REGISTERS and pins.addr != REG_KEY:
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

        if self.out_q != old_out:
            self.timer = 0
        elif self.timer < old_settle:
            self.timer += 1

    def _key(self, key, settled):
        if not self.armed:
            self.armed = int(key == UnlockFirst)
        elif key == UnlockSecond and settled:
            self.armed = 0
            self.safe = 0
            self.cause = 0
            self.rb_fault = 0
            self.tp_fault = 0
        else:
            self.armed = 0

    def _operate(self, pins, write, old_command):
        """Outside the safe state with no cause active: command write, pulse scheduler."""
        width = max(self.width, 1)
        period = max(self.period, 1)
        pulse_ends = self.pulse and self.pulse_count >= width - 1 and self.settled()
        slot_ends = self.slot_count >= period - 1 and not self.pulse
        if pulse_ends:
            self.pulse = 0
        elif self.pulse:
            self.pulse_count = min(self.pulse_count + 1, COUNTER_MAX)
        if slot_ends:
            self.slot = (self.slot + 1) % self.outputs
            self.slot_count = 0
            if self.tp_enable >> self.slot & 1 and old_command >> self.slot & 1:
                self.pulse = 1
                self.pulse_count = 0
        else:
            self.slot_count = min(self.slot_count + 1, COUNTER_MAX)
        if write and pins.addr == REG_COMMAND:
            self.command = pins.wdata & self.mask
        self.out_q = self.command & ~self.pulse_mask() & self.mask

    def _config_write(self, address, data):
        if address == REG_TP_ENABLE:
            self.tp_enable = data & self.mask
            return
        name = {REG_SETTLE_LO: "settle", REG_SETTLE_HI: "settle", REG_WIDTH_LO: "width",
                REG_WIDTH_HI: "width", REG_PERIOD_LO: "period", REG_PERIOD_HI: "period"}[address]
        value = getattr(self, name)
        if (address - REG_SETTLE_LO) % 2 == 0:
            value = value & 0xFF00 | data
        else:
            value = value & 0x00FF | data << 8
        setattr(self, name, value)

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
        for address, name in ((REG_SETTLE_LO, "settle"), (REG_WIDTH_LO, "width"),
                              (REG_PERIOD_LO, "period")):
            regs.register(address, lambda name=name: getattr(self, name) & 0xFF)
            regs.register(address + 1, lambda name=name: getattr(self, name) >> 8)
