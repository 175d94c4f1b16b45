"""Clock-level model of lockstep_cmp, written from the specification's Lockstep comparator
chapter: the three reset conditioners (the comparator's and the master's plain, the copy
of the shadow's asserted at once), the enable rule, the master side through DELAY clocks of
delay and the shadow side compared in its own clock, the group compare with the
self-test's injection, the error latch and syndrome, the self-test's pass, fail and abandon
paths, and the register map.

One call of LockstepCmpModel.clock() is one clock: it takes the pin levels and data that
hold at the edge ending the clock, returns what the outputs show in that clock, then
applies the edge. Constants are typed in from the specification."""

from dataclasses import dataclass
from pathlib import Path

from model.isa_model import load_package_constants
from model.reg_port import RegisterMap

RTL = Path(__file__).resolve().parents[2] / "rtl" / "lockstep"

ADDR_WIDTH = 4
REG_ID = 0x0
REG_CTRL = 0x1
REG_STATUS = 0x2
REG_SYNDROME = 0x3
REG_ST_SYNDROME = 0x4
REG_CONFIG = 0x5
LOCKSTEP_ID = 0x4C
CTRL_ST_START = 1 << 0
STATUS_COMPARING = 1 << 0
STATUS_ERROR = 1 << 1
STATUS_ST_BUSY = 1 << 2
STATUS_ST_DONE = 1 << 3
STATUS_ST_LAST_FAIL = 1 << 4
STATUS_ST_ABORT = 1 << 5
STATUS_ST_ERROR = 1 << 6
GROUPS_MAX = 8
WIDTH_MAX = 255
DELAY_MAX = 15
RESET_SYNC_CLOCKS = 2  # a reset_sync releases two clocks after its pin rises

# The pair's compare groups (overseer_seq_lockstep): name, width.
PAIR_GROUPS = (("GroupRomBus", 27), ("GroupUart", 1), ("GroupMmioValue", 80),
               ("GroupMmioEvent", 21), ("GroupStatus", 6))
PAIR_WIDTHS = tuple(width for _name, width in PAIR_GROUPS)
GROUP_ROM_BUS, GROUP_UART, GROUP_MMIO_VALUE, GROUP_MMIO_EVENT, GROUP_STATUS = range(5)

# The specification's values under the packages' names, for package_mismatches().
SPEC = {
    "lockstep_pkg.sv": {
        "LockstepAddrWidth": ADDR_WIDTH, "GroupsMax": GROUPS_MAX, "DelayMax": DELAY_MAX,
        "TotalWidthMax": 1024, "RegId": REG_ID, "RegCtrl": REG_CTRL, "RegStatus": REG_STATUS,
        "RegSyndrome": REG_SYNDROME, "RegStSyndrome": REG_ST_SYNDROME, "RegConfig": REG_CONFIG,
        "LockstepId": LOCKSTEP_ID, "CtrlStStartBit": 0, "StatusComparingBit": 0,
        "StatusErrorBit": 1, "StatusStBusyBit": 2, "StatusStDoneBit": 3,
        "StatusStLastFailBit": 4, "StatusStAbortBit": 5, "StatusStErrorBit": 6,
    },
    "seq_lockstep_pkg.sv": {
        "SeqGroups": len(PAIR_GROUPS),
        **{name: index for index, (name, _width) in enumerate(PAIR_GROUPS)},
    },
}


def package_mismatches():
    """(package, name, specification value, package value) for every constant that
    differs or is missing."""
    found = []
    for package, expected in SPEC.items():
        constants = load_package_constants(RTL / package)
        for name, value in expected.items():
            if constants.get(name) != value:
                found.append((package, name, value, constants.get(name)))
    return found


def group_offsets(widths):
    offsets = [0]
    for width in widths:
        offsets.append(offsets[-1] + width)
    return offsets


def pack_widths(widths):
    """GROUP_WIDTHS as the parameter's packed value: entry g in bits [8g+7:8g]."""
    return sum(width << (8 * group) for group, width in enumerate(widths))


class ResetConditioner:
    """A reset_sync seen clock by clock (Reset conditioning in Companion blocks), as its
    reset holds at the edge ending a clock. Plain: a flop of the clock, active in a clock
    when its pin was low in one of the two clocks before, so a pin that falls inside
    clock c gives the reset from clock c + 1 and the domain's flops take it at the edge
    ending c + 1. at_once (ASSERT_AT_ONCE = 1): also active in the clock in which the pin
    is low. Both release in the same clock, the second after the pin rises."""

    def __init__(self, at_once=False):
        self.at_once = at_once
        self.history = [0] * RESET_SYNC_CLOCKS  # pin levels of the last clocks, newest last

    def active(self, pin):
        released = all(self.history) and (pin or not self.at_once)
        return not released

    def push(self, pin):
        self.history = self.history[1:] + [pin]


@dataclass
class ClockOutputs:
    comparing: int
    lockstep_error: int | None  # None: not known yet (before the first reset edge)
    selftest_error: int | None
    rdata: int | None
    mismatch: int  # per group, injection included
    real_mismatch: int


class LockstepCmpModel:
    def __init__(self, widths, delay):
        if not 1 <= len(widths) <= GROUPS_MAX:
            raise ValueError(f"{len(widths)} groups")
        if not all(1 <= width <= WIDTH_MAX for width in widths):
            raise ValueError(f"group widths {widths}")
        if not 1 <= delay <= DELAY_MAX:
            raise ValueError(f"DELAY {delay}")
        self.widths = list(widths)
        self.groups = len(widths)
        self.delay = delay
        self.offsets = group_offsets(widths)
        self.total = self.offsets[-1]
        self.bit_group = [group for group, width in enumerate(widths) for _ in range(width)]
        self.cmp_reset = ResetConditioner()
        self.master_reset = ResetConditioner()
        self.shadow_reset = ResetConditioner(at_once=True)
        # Comparator or master reset active at the edges ending the last DELAY clocks,
        # newest last, and the copy of the shadow's at the edge ending the last clock:
        # the enable rule looks at edges only.
        self.blocked = [True] * delay
        self.shadow_blocked = True
        # The delay line: master_data of the last DELAY clocks, oldest first. The shadow
        # word is compared in its own clock.
        self.master_line = [None] * delay
        self.known = False
        # A planted fault on the groups' mismatch signals (a bench forces the net): groups
        # whose mismatch reads 0 whatever the operands, and groups whose mismatch reads 1.
        self.stuck_zero = 0
        self.stuck_one = 0
        self.clear()
        self.regs = RegisterMap(ADDR_WIDTH)
        self.regs.register(REG_ID, reader=lambda: LOCKSTEP_ID)
        self.regs.register(REG_CTRL, reader=lambda: 0)
        self.regs.register(REG_STATUS, reader=self.status)
        self.regs.register(REG_SYNDROME, reader=lambda: self.syndrome)
        self.regs.register(REG_ST_SYNDROME, reader=lambda: self.st_syndrome)
        self.regs.register(REG_CONFIG, reader=lambda: (self.delay << 4) | self.groups)
        self.comparing = 0

    def clear(self):
        """What the comparator's reset clears."""
        self.error = 0
        self.syndrome = 0
        self.st_busy = 0
        self.st_bit = 0
        self.st_clean = 0  # 0: the injection clock of st_bit, 1: the clean clock after it
        self.st_done = 0
        self.st_last_fail = 0
        self.st_abort = 0
        self.st_error = 0
        self.st_syndrome = 0

    def group_of_bit(self, bit):
        return self.bit_group[bit]

    def status(self):
        return ((self.comparing and STATUS_COMPARING) | (self.error and STATUS_ERROR)
                | (self.st_busy and STATUS_ST_BUSY) | (self.st_done and STATUS_ST_DONE)
                | (self.st_last_fail and STATUS_ST_LAST_FAIL)
                | (self.st_abort and STATUS_ST_ABORT) | (self.st_error and STATUS_ST_ERROR))

    def group_differences(self, master, shadow):
        difference = master ^ shadow
        result = 0
        for group in range(self.groups):
            if (difference >> self.offsets[group]) & ((1 << self.widths[group]) - 1):
                result |= 1 << group
        return result

    def clock(self, rst_n=1, master_rst_n=1, shadow_rst_n=1, master_data=0, shadow_data=0,
              write=0, read=0, addr=0, wdata=0):
        cmp_active = self.cmp_reset.active(rst_n)
        master_active = self.master_reset.active(master_rst_n)
        shadow_active = self.shadow_reset.active(shadow_rst_n)
        blocked_now = cmp_active or master_active
        comparing = int(not any(self.blocked) and not self.shadow_blocked)
        self.comparing = comparing
        master_q = self.master_line[0]
        shadow_operand = shadow_data
        injected_group = None
        if self.known and self.st_busy and not self.st_clean:
            # The injection: master operand 0, shadow operand 1 on the walked bit.
            bit = 1 << self.st_bit
            injected_group = self.group_of_bit(self.st_bit)
            master_q = None if master_q is None else master_q & ~bit
            shadow_operand = None if shadow_operand is None else shadow_operand | bit
        mismatch = 0
        if comparing:
            if master_q is None or shadow_operand is None:
                raise AssertionError("model: compared an operand from before the first clock")
            mismatch = self.group_differences(master_q, shadow_operand)
        mismatch = (mismatch & ~self.stuck_zero) | self.stuck_one
        real = mismatch if injected_group is None else mismatch & ~(1 << injected_group)
        rdata = 0
        if read and self.known:
            rdata = self.regs.read(addr)
        elif read:
            rdata = None
        outputs = ClockOutputs(
            comparing=comparing,
            lockstep_error=self.error if self.known else None,
            selftest_error=self.st_error if self.known else None,
            rdata=rdata, mismatch=mismatch, real_mismatch=real)
        # The edge ending this clock.
        if cmp_active:
            self.clear()
            self.known = True
        elif self.known:
            if not self.error and real:
                self.error = 1
                self.syndrome = real
            started = (write and (addr & 0xF) == REG_CTRL and wdata & CTRL_ST_START
                       and comparing and not self.st_busy)
            if self.st_busy:
                self.judge(comparing, mismatch, injected_group)
            if started:
                self.st_done = self.st_last_fail = self.st_abort = 0
                self.st_busy = 1
                self.st_bit = 0
                self.st_clean = 0
        self.blocked = self.blocked[1:] + [blocked_now]
        self.shadow_blocked = shadow_active
        self.master_line = self.master_line[1:] + [master_data]
        self.cmp_reset.push(rst_n)
        self.master_reset.push(master_rst_n)
        self.shadow_reset.push(shadow_rst_n)
        return outputs

    def judge(self, comparing, mismatch, group):
        """The self-test at the edge ending one of its clocks: an injection clock is
        judged, a clean clock moves to the next bit or ends the walk."""
        if not comparing:
            self.st_busy = 0
            self.st_abort = 1
            return
        if not self.st_clean:
            if not mismatch >> group & 1:
                self.st_syndrome |= 1 << group
                self.st_last_fail = 1
                self.st_error = 1
            self.st_clean = 1
        elif self.st_bit == self.total - 1:
            self.st_busy = 0
            self.st_done = 1
        else:
            self.st_bit += 1
            self.st_clean = 0
