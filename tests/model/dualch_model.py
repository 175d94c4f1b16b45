"""Clock-level model of overseer_dualch, written from the specification's Dual-channel
safety input monitor chapter: the input synchronizers, the shared prescaler, the
debounce filters, the pair state machine with its row order, the discrepancy and button
tick counts, the clear rules, DEMAND_SEEN, CAUSE, SHORT_COUNT, PENDING, MASK and
pair_irq, LOCK and every register read.

clock(pins, access) returns the outputs of one clock (pair_release, pair_fault,
pair_irq and the read data) from the state in that clock, then moves the state over the
edge that ends it, with the pins as they stand before that edge. clock_in_reset() is a
clock whose ending edge the internal reset holds. Register numbers are typed in from the
specification; package_mismatches() compares the two names the specification gives with
rtl/dualch/dualch_pkg.sv."""

from dataclasses import dataclass, field
from pathlib import Path

from model import reg_port
from model.debounce import debounce_edge
from model.reg_port import Access, RegisterMap  # Access: the strobe that clock() takes

PACKAGE_PATH = Path(__file__).resolve().parents[2] / "rtl" / "dualch" / "dualch_pkg.sv"

ADDR_WIDTH = 6
DUALCH_ID = 0x44
VERSION = 0x12
PAIRS_MAX = 4
REG_ID, REG_VERSION, REG_PAIRS, REG_LOCK = 0x00, 0x01, 0x02, 0x03
REG_PRESCALE_LO, REG_PRESCALE_HI, REG_PENDING, REG_MASK = 0x04, 0x05, 0x06, 0x07
REG_RELEASE, REG_FAULT, REG_LEVEL_A, REG_LEVEL_B = 0x08, 0x09, 0x0A, 0x0B
REG_LEVEL_BTN, REG_CLEAR = 0x0C, 0x0D
REG_PAIR_CONFIG_BASE, PAIR_CONFIG_STRIDE = 0x10, 8
CFG_CONFIG, CFG_DEBOUNCE, CFG_DISC_LO, CFG_DISC_HI = 0, 1, 2, 3
CFG_RST_MIN_LO, CFG_RST_MIN_HI, CFG_RST_MAX_LO, CFG_RST_MAX_HI = 4, 5, 6, 7
REG_PAIR_STATUS_BASE, PAIR_STATUS_STRIDE = 0x30, 4
STS_STATE, STS_CAUSE, STS_SHORT_COUNT = 0, 1, 2
UNLISTED = (0x0E, 0x0F) + tuple(REG_PAIR_STATUS_BASE + PAIR_STATUS_STRIDE * p + 3
                                for p in range(PAIRS_MAX))

ENABLE, MODE, START = 0x01, 0x02, 0x04
CONFIG_BITS = ENABLE | MODE | START
LOCK_BIT = 0x01
WAIT_DEMAND, READY, RELEASED, FAULT = 0, 1, 2, 3
STATE_NAMES = {WAIT_DEMAND: "WAIT_DEMAND", READY: "READY", RELEASED: "RELEASED",
               FAULT: "FAULT"}
DEMAND_SEEN_BIT, OK_BIT, DEMAND_BIT, DISCREPANT_BIT = 0x04, 0x08, 0x10, 0x20
DISCREPANCY, ANTIVALENCE, RESET_STUCK = 0x01, 0x02, 0x04
SHORT_COUNT_MAX = 255
COUNT_MASK = 0xFFFF
SYNC_STAGES = 2
CLOCK_HZ = 36_864_000

# Package names that the specification and the shared port list give.
PACKAGE_NAMES = {"DualchId": DUALCH_ID, "DualchAddrWidth": ADDR_WIDTH}


def package_mismatches(path=PACKAGE_PATH):
    """(name, specification value, package value) for every constant that differs."""
    return reg_port.package_mismatches(PACKAGE_NAMES, path)


def config_addr(pair, offset=CFG_CONFIG):
    return REG_PAIR_CONFIG_BASE + PAIR_CONFIG_STRIDE * pair + offset


def status_addr(pair, offset=STS_STATE):
    return REG_PAIR_STATUS_BASE + PAIR_STATUS_STRIDE * pair + offset


def channel_terms(a, b, mode):
    """(OK, demand, discrepant) of the filtered levels in a MODE (Channel states)."""
    if mode:
        return int(a == 1 and b == 0), int(a == 0 and b == 1), int(a == b)
    return int(a == 1 and b == 1), int(a == 0 and b == 0), int(a != b)


def ok_levels(mode):
    """(a, b) contact levels that are OK, and those that are a demand, in a MODE."""
    return ((1, 0), (0, 1)) if mode else ((1, 1), (0, 0))


@dataclass
class Pins:
    """The asynchronous inputs, one bit per pair."""

    ch_a: int = 0
    ch_b: int = 0
    reset_btn: int = 0


@dataclass
class Filter:
    """A sync_2ff and the debounce filter behind it."""

    stage1: int = 0
    sample: int = 0  # s, the synchronizer's output
    level: int = 0  # L
    count: int = 0  # K

    def edge(self, pin, enable, debounce, tick):
        """Returns 1 when the edge accepts a change."""
        self.level, self.count, accepted = debounce_edge(self.sample, self.level, self.count,
                                                         enable, debounce, tick)
        assert self.count <= 0xFF, "K beyond 8 bits in the model"
        self.sample, self.stage1 = self.stage1, pin
        return int(accepted)


@dataclass
class Pair:
    config: int = 0
    debounce: int = 0
    disc_time: int = 0
    rst_min: int = 0
    rst_max: int = 0
    state: int = WAIT_DEMAND
    demand_seen: int = 0
    cause: int = 0
    short_count: int = 0
    disc_count: int = 0  # C
    hold_count: int = 0  # H
    button_before: int = 0  # r in the clock before
    press_clean: int = 0  # every clock of the press so far in READY with OK
    filters: list = field(default_factory=lambda: [Filter(), Filter(), Filter()])

    @property
    def enable(self):
        return self.config & ENABLE

    @property
    def mode(self):
        return int(bool(self.config & MODE))

    @property
    def manual(self):
        return self.config & START

    @property
    def levels(self):
        return tuple(flt.level for flt in self.filters)

    def terms(self):
        a, b, _ = self.levels
        return channel_terms(a, b, self.mode)

    def state_byte(self):
        ok, demand, discrepant = self.terms()
        return (self.state | (DEMAND_SEEN_BIT if self.demand_seen else 0)
                | (OK_BIT if ok else 0) | (DEMAND_BIT if demand else 0)
                | (DISCREPANT_BIT if discrepant else 0))


@dataclass
class Event:
    """Something the model decided at an edge (clock = the clock the edge ends)."""

    clock: int
    pair: int
    kind: str  # "state", "fault", "short", "press", "accept", "clear"
    detail: object = None


class DualchModel:
    def __init__(self, pairs=2):
        if not 1 <= pairs <= PAIRS_MAX:
            raise ValueError(f"PAIRS {pairs}")
        self.pairs = pairs
        self.vector_mask = (1 << pairs) - 1
        self.cycle = 0  # clocks modelled since construction
        self.events = []
        self.port = RegisterMap(ADDR_WIDTH)
        self._map_registers()
        self.reset()

    # -- state ----------------------------------------------------------------------------
    def reset(self):
        self.prescaler = 0
        self.prescale = 0
        self.lock = 0
        self.pending = 0
        self.mask = 0
        self.ack_block = 0
        self.pair = [Pair() for _ in range(self.pairs)]

    @property
    def tick(self):
        return self.prescaler == 0

    def clocks_to_tick(self):
        """Clocks from this one to the next tick clock (0 when this one is)."""
        return self.prescaler

    def vector(self, function):
        return sum(int(bool(function(pair))) << index for index, pair in enumerate(self.pair))

    @property
    def release(self):
        return self.vector(lambda pair: pair.state == RELEASED)

    @property
    def fault(self):
        return self.vector(lambda pair: pair.state == FAULT)

    @property
    def irq(self):
        return self.pending & self.mask & ~self.ack_block & self.vector_mask

    def outputs(self):
        return self.release, self.fault, self.irq

    def level(self, channel):
        """LEVEL_A (0), LEVEL_B (1) or LEVEL_BTN (2) vector."""
        return self.vector(lambda pair: pair.filters[channel].level)

    def events_since(self, index, kind=None, pair=None):
        return [event for event in self.events[index:]
                if (kind is None or event.kind == kind) and (pair is None or event.pair == pair)]

    # -- register map ---------------------------------------------------------------------
    def _map_registers(self):
        port = self.port
        port.register(REG_ID, lambda: DUALCH_ID)
        port.register(REG_VERSION, lambda: VERSION)
        port.register(REG_PAIRS, lambda: self.pairs)
        port.register(REG_LOCK, lambda: self.lock,
                      lambda data: self._next.update(lock=1) if data & LOCK_BIT else None)
        port.register(REG_PRESCALE_LO, lambda: self.prescale & 0xFF,
                      lambda data: self._config_write(None, "prescale_lo", data))
        port.register(REG_PRESCALE_HI, lambda: self.prescale >> 8,
                      lambda data: self._config_write(None, "prescale_hi", data))
        port.register(REG_PENDING, lambda: self.pending,
                      lambda data: self._next.update(pending_clear=data & self.vector_mask))
        port.register(REG_MASK, lambda: self.mask,
                      lambda data: self._next.update(mask=data & self.vector_mask))
        port.register(REG_RELEASE, lambda: self.release)
        port.register(REG_FAULT, lambda: self.fault)
        port.register(REG_LEVEL_A, lambda: self.level(0))
        port.register(REG_LEVEL_B, lambda: self.level(1))
        port.register(REG_LEVEL_BTN, lambda: self.level(2))
        port.register(REG_CLEAR, lambda: 0,
                      lambda data: self._next.update(clear=data & self.vector_mask))
        for index in range(self.pairs):
            self._map_pair(index)

    def _map_pair(self, index):
        port, pair = self.port, self.pair_of(index)
        fields = ("config", "debounce", "disc_lo", "disc_hi", "min_lo", "min_hi", "max_lo",
                  "max_hi")
        for offset, name in enumerate(fields):
            port.register(config_addr(index, offset),
                          lambda name=name: self._config_value(index, name),
                          lambda data, name=name: self._config_write(index, name, data))
        port.register(status_addr(index, STS_STATE), lambda: pair().state_byte())
        port.register(status_addr(index, STS_CAUSE), lambda: pair().cause)
        port.register(status_addr(index, STS_SHORT_COUNT), lambda: pair().short_count)

    def pair_of(self, index):
        return lambda: self.pair[index]

    def _config_value(self, index, name):
        pair = self.pair[index]
        return {"config": pair.config, "debounce": pair.debounce,
                "disc_lo": pair.disc_time & 0xFF, "disc_hi": pair.disc_time >> 8,
                "min_lo": pair.rst_min & 0xFF, "min_hi": pair.rst_min >> 8,
                "max_lo": pair.rst_max & 0xFF, "max_hi": pair.rst_max >> 8}[name]

    def _config_write(self, index, name, data):
        """A configuration write: ignored while LOCK = 1; else it lands at the edge and
        (a pair's register) returns that pair to WAIT_DEMAND (row 4)."""
        if self.lock:
            return
        self._next.setdefault("config", []).append((index, name, data))

    def _apply_config(self, index, name, data):
        if index is None:
            shift = 0 if name == "prescale_lo" else 8
            self.prescale = self.prescale & ~(0xFF << shift) | data << shift
            return
        pair = self.pair[index]
        if name == "config":
            pair.config = data & CONFIG_BITS
        elif name == "debounce":
            pair.debounce = data
        else:
            attribute = {"disc": "disc_time", "min": "rst_min", "max": "rst_max"}[
                name.split("_")[0]]
            shift = 0 if name.endswith("_lo") else 8
            value = getattr(pair, attribute)
            setattr(pair, attribute, value & ~(0xFF << shift) | data << shift)

    # -- one clock ------------------------------------------------------------------------
    def clock(self, pins, access=None):
        """Outputs of this clock: (release, fault, irq, rdata); then the state of the
        next clock."""
        release, fault, irq = self.outputs()
        self._next = {}
        rdata = self.port.strobe(access)
        self._edge(pins)
        self.cycle += 1
        return release, fault, irq, rdata

    def clock_in_reset(self):
        """A clock whose ending edge the internal reset holds: its outputs, then every
        flop at its reset value."""
        outputs = self.outputs()
        self.reset()
        self.cycle += 1
        return outputs

    def _edge(self, pins):
        updates = self._next
        tick = self.tick
        configured = {index for index, _name, _data in updates.get("config", [])
                      if index is not None}
        clear = updates.get("clear", 0)
        pending_set = 0
        for index, pair in enumerate(self.pair):
            changed, short = self._pair_edge(index, pair, tick, index in configured,
                                             clear >> index & 1)
            if changed or short:
                pending_set |= 1 << index
        for index, pair in enumerate(self.pair):
            pin_bits = (pins.ch_a >> index & 1, pins.ch_b >> index & 1,
                        pins.reset_btn >> index & 1)
            for channel, (flt, pin) in enumerate(zip(pair.filters, pin_bits)):
                if flt.edge(pin, pair.enable, pair.debounce, tick):
                    self.events.append(Event(self.cycle, index, "accept", (channel, flt.level)))
        self.pending = (self.pending & ~updates.get("pending_clear", 0)) | pending_set
        self.ack_block = updates.get("pending_clear", 0)
        if "mask" in updates:
            self.mask = updates["mask"]
        if "lock" in updates:
            self.lock = 1
        # Prescaler: the reload takes PRESCALE of this clock, before its write.
        self.prescaler = self.prescale if tick else self.prescaler - 1
        for index, name, data in updates.get("config", []):
            self._apply_config(index, name, data)

    def _pair_edge(self, index, pair, tick, configured, clear):
        """The pair's counts and state machine over one edge; returns (STATE changed, a
        short press ended)."""
        ok, demand, discrepant = pair.terms()
        button = pair.filters[2].level
        state = pair.state
        enabled = pair.enable
        # Discrepancy time.
        disc_fault = 0
        if not discrepant or not enabled or state == FAULT:
            pair.disc_count = 0
        elif tick:
            if pair.disc_count >= pair.disc_time:
                disc_fault = 1
            else:
                pair.disc_count += 1
        # Manual reset button.
        stuck = press_end = short = 0
        if not (pair.manual and enabled) or state == FAULT:
            pair.hold_count = 0
        elif button:
            if tick:
                if pair.hold_count >= pair.rst_max:
                    stuck = 1
                else:
                    pair.hold_count += 1
        else:
            if pair.button_before:
                if pair.hold_count >= pair.rst_min:
                    press_end = 1
                else:
                    short = 1
            pair.hold_count = 0
        ready_ok = int(state == READY and ok)
        press_clean = pair.press_clean
        if button:
            pair.press_clean = ready_ok if not pair.button_before else press_clean & ready_ok
        else:
            pair.press_clean = 0
        pair.button_before = button
        start = (not pair.manual) or (press_end and press_clean and ready_ok)
        if press_end:
            self.events.append(Event(self.cycle, index, "press", bool(press_clean and ready_ok)))
        # SHORT_COUNT: a clear outside FAULT, then a short press of the same clock.
        if clear and state != FAULT:
            pair.short_count = 0
        if short:
            pair.short_count = min(SHORT_COUNT_MAX, pair.short_count + 1)
            self.events.append(Event(self.cycle, index, "short"))
        # The state table, first row that holds.
        if state == FAULT and clear and pair.demand_seen and not button:
            pair.state, pair.cause, pair.demand_seen = READY, 0, 0
            self.events.append(Event(self.cycle, index, "clear"))
        elif state == FAULT:
            if demand:
                pair.demand_seen = 1
        elif disc_fault or stuck:
            pair.state = FAULT
            if disc_fault:
                pair.cause |= ANTIVALENCE if pair.mode else DISCREPANCY
            if stuck:
                pair.cause |= RESET_STUCK
            pair.demand_seen = 0
            self.events.append(Event(self.cycle, index, "fault",
                                     (DISCREPANCY if disc_fault and not pair.mode else 0)
                                     | (ANTIVALENCE if disc_fault and pair.mode else 0)
                                     | (RESET_STUCK if stuck else 0)))
        elif not enabled or configured:
            pair.state = WAIT_DEMAND
        elif state == WAIT_DEMAND and demand:
            pair.state = READY
        elif state == READY and ok and start:
            pair.state = RELEASED
        elif state == RELEASED and not ok:
            pair.state = WAIT_DEMAND
        changed = pair.state != state
        if changed:
            self.events.append(Event(self.cycle, index, "state", (state, pair.state)))
        return changed, short
