"""Clock-level model of overseer_icap, written from the specification's Debounced input
capture chapter: synchronizers, prescaler and the 32-bit TIME with its debug load, the
debounce and edge-select rule, captures of TIME[15:0] with overrun keeping the old
value, the read latches, PENDING, MASK and irq; the event FIFO (pushes in channel order
up to the room, drops counted in the saturating EVENT_LOST, the pop that latches an
entry's timestamp, FIFO_CLEAR and LOST_CLEAR), EVENT_MASK and event_irq.

clock(pins, access) returns the outputs of one clock (irq and the read data) from the
state in that clock and the inputs sampled at the edge that ends it, then moves the
state to the next clock; event_irq of that clock is left in last_event_irq.
clock_in_reset() is a clock whose ending edge the internal reset holds. Register numbers
are typed in from the specification."""

from collections import deque
from dataclasses import dataclass
from pathlib import Path

from model import reg_port
from model.debounce import debounce_edge
from model.reg_port import Access, RegisterMap  # Access: the strobe that clock() takes

PACKAGE_PATH = Path(__file__).resolve().parents[2] / "rtl" / "icap" / "icap_pkg.sv"

ADDR_WIDTH = 6
ICAP_ID = 0x49
CHANNELS_MAX = 8
REG_ID, REG_CHANNELS, REG_PRESCALE_LO, REG_PRESCALE_HI = 0x00, 0x01, 0x02, 0x03
REG_TIME_LO, REG_TIME_HI, REG_PENDING, REG_MASK = 0x04, 0x05, 0x06, 0x07
REG_FULL, REG_OVERRUN, REG_CAP_LEVEL, REG_LEVEL = 0x08, 0x09, 0x0A, 0x0B
REG_TIME_2, REG_TIME_3 = 0x0C, 0x0D
REG_CONFIG, REG_DEBOUNCE, REG_CAP = 0x10, 0x18, 0x20
REG_EVENT_0, REG_EVENT_1, REG_EVENT_2, REG_EVENT_3, REG_EVENT_4 = 0x30, 0x31, 0x32, 0x33, 0x34
REG_EVENT_COUNT, REG_EVENT_LOST, REG_EVENT_DEPTH = 0x35, 0x36, 0x37
REG_EVENT_MASK, REG_COMMAND, REG_TIME_SET = 0x38, 0x39, 0x3A
COMMAND_FIFO_CLEAR, COMMAND_LOST_CLEAR, COMMAND_TIME_LOAD = 0x01, 0x02, 0x04
EVENT_VALID = 0x80
EVENT_LEVEL_SHIFT = 3
LOST_MAX = 255
EVENT_DEPTH_DEFAULT = 16
EVENT_DEPTH_MAX = 64
TIME_MASK = 0xFFFF_FFFF
CAP_MASK = 0xFFFF
# The sustained event rate without loss under the five-read loop (EVENT_0, EVENT_1 ..
# EVENT_4 back to back), in clocks per event, and the clock it is quoted at.
SUSTAINED_CLOCKS_PER_EVENT = 5
CLOCK_HZ = 36_864_000
EDGE_OFF, EDGE_RISING, EDGE_FALLING, EDGE_BOTH = 0, 1, 2, 3
ENABLE = 1 << 2
CONFIG_BITS = 0x07
# Latency from a pin change to irq with D = 0, in clocks (the specification's figure).
LATENCY_D0 = 3
SYNC_STAGES = 2


# Package names of the values above, for package_mismatches().
PACKAGE_NAMES = {
    "IcapAddrWidth": ADDR_WIDTH, "ChannelsMax": CHANNELS_MAX, "IcapId": ICAP_ID,
    "RegId": REG_ID, "RegChannels": REG_CHANNELS, "RegPrescaleLo": REG_PRESCALE_LO,
    "RegPrescaleHi": REG_PRESCALE_HI, "RegTimeLo": REG_TIME_LO, "RegTimeHi": REG_TIME_HI,
    "RegPending": REG_PENDING, "RegMask": REG_MASK, "RegFull": REG_FULL,
    "RegOverrun": REG_OVERRUN, "RegCapLevel": REG_CAP_LEVEL, "RegLevel": REG_LEVEL,
    "RegConfigBase": REG_CONFIG, "RegDebounceBase": REG_DEBOUNCE, "RegCapBase": REG_CAP,
    "EdgeOff": EDGE_OFF, "EdgeRising": EDGE_RISING, "EdgeFalling": EDGE_FALLING,
    "EdgeBoth": EDGE_BOTH, "LostMax": LOST_MAX,
}


def package_mismatches(path=PACKAGE_PATH):
    """(name, specification value, package value) for every constant that differs."""
    return reg_port.package_mismatches(PACKAGE_NAMES, path)


def config_addr(channel):
    return REG_CONFIG + channel


def debounce_addr(channel):
    return REG_DEBOUNCE + channel


def cap_lo_addr(channel):
    return REG_CAP + 2 * channel


def cap_hi_addr(channel):
    return REG_CAP + 2 * channel + 1


def event_byte(channel, level):
    """EVENT_0 of a valid entry: VALID, LEVEL and CHANNEL."""
    return EVENT_VALID | level << EVENT_LEVEL_SHIFT | channel


def latency_clocks(debounce, prescale_zero=True):
    """The specification's pin-to-irq latency with P = 0: 3 clocks for D = 0, else D + 2."""
    assert prescale_zero
    return LATENCY_D0 if debounce == 0 else debounce + 2


def edge_selects(edge, level):
    """Does EDGE capture an accepted change to `level`?"""
    return bool(edge & (EDGE_RISING if level else EDGE_FALLING))


@dataclass
class Capture:
    channel: int
    clock: int
    time: int  # CAP_n: TIME[15:0] of the event clock
    level: int


@dataclass(frozen=True)
class Entry:
    """A FIFO entry; clock is the event clock (bookkeeping, not stored by the block)."""

    channel: int
    level: int
    timestamp: int
    clock: int

    @property
    def first_byte(self):
        return event_byte(self.channel, self.level)


class IcapModel:
    def __init__(self, channels=4, event_depth=EVENT_DEPTH_DEFAULT):
        if not 1 <= channels <= CHANNELS_MAX:
            raise ValueError(f"CHANNELS {channels}")
        if not (2 <= event_depth <= EVENT_DEPTH_MAX and event_depth & (event_depth - 1) == 0):
            raise ValueError(f"EVENT_DEPTH {event_depth}")
        self.channels = channels
        self.event_depth = event_depth
        self.vector_mask = (1 << channels) - 1
        self.cycle = 0  # clocks modelled since construction
        self.captures = []  # every capture load, in order
        self.overruns = []  # (channel, clock) of every event that set OVERRUN
        self.accepts = []  # (channel, clock, new level) of every accepted change
        self.events = []  # (channel, clock, new level) of every event
        self.pushes = []  # every Entry pushed into the FIFO, in order
        self.drops = []  # (channel, clock) of every event dropped for want of room
        self.pops = []  # (clock, Entry) of every pop
        self.max_count = 0  # the highest EVENT_COUNT since construction
        self.last_event_irq = 0
        self.port = RegisterMap(ADDR_WIDTH)
        self._map_registers()
        self.reset()

    # -- state ----------------------------------------------------------------------------
    def reset(self):
        count = self.channels
        self.stage1 = [0] * count
        self.level_s = [0] * count  # synchronizer stage 2: s
        self.prescaler = 0
        self.time = 0
        self.prescale = 0
        self.accepted = [0] * count  # L
        self.ticks = [0] * count  # K
        self.config = [0] * count
        self.debounce = [0] * count
        self.cap = [0] * count
        self.cap_level = 0
        self.full = 0
        self.pending = 0
        self.overrun = 0
        self.mask = 0
        self.time_hi = 0
        self.time_2 = 0
        self.time_3 = 0
        self.cap_hi = [0] * count
        self.ack_block = 0  # PENDING bits written 1 in the previous clock
        self.fifo = deque()  # entries, oldest first
        self.lost = 0
        self.entry_latch = 0  # timestamp latched by the last EVENT_0 read
        self.event_mask = 0
        self.time_set = 0

    @property
    def tick(self):
        return self.prescaler == 0

    @property
    def irq(self):
        return self.pending & self.mask & ~self.ack_block & self.vector_mask

    @property
    def event_irq(self):
        return int(bool(self.fifo) and self.event_mask & 1)

    @property
    def count(self):
        return len(self.fifo)

    def level_vector(self):
        return sum(level << channel for channel, level in enumerate(self.accepted))

    def clocks_to_tick(self):
        """Clocks from this one to the next tick clock (0 when this one is)."""
        return self.prescaler

    # -- register map ---------------------------------------------------------------------
    def _map_registers(self):
        port = self.port
        port.register(REG_ID, lambda: ICAP_ID)
        port.register(REG_CHANNELS, lambda: self.channels)
        port.register(REG_PRESCALE_LO, lambda: self.prescale & 0xFF,
                      lambda data: self._set_prescale(data, 0))
        port.register(REG_PRESCALE_HI, lambda: self.prescale >> 8,
                      lambda data: self._set_prescale(data, 8))
        port.register(REG_TIME_LO, lambda: self.time & 0xFF, read_effect=self._time_lo_read)
        port.register(REG_TIME_HI, lambda: self.time_hi)
        port.register(REG_TIME_2, lambda: self.time_2)
        port.register(REG_TIME_3, lambda: self.time_3)
        port.register(REG_PENDING, lambda: self.pending,
                      lambda data: self._next.update(pending_clear=data & self.vector_mask))
        port.register(REG_MASK, lambda: self.mask,
                      lambda data: self._next.update(mask=data & self.vector_mask))
        port.register(REG_FULL, lambda: self.full)
        port.register(REG_OVERRUN, lambda: self.overrun,
                      lambda data: self._next.update(overrun_clear=data & self.vector_mask))
        port.register(REG_CAP_LEVEL, lambda: self.cap_level)
        port.register(REG_LEVEL, self.level_vector)
        for channel in range(self.channels):
            self._map_channel(channel)
        port.register(REG_EVENT_0, self._event_0, read_effect=self._event_0_read)
        for index in range(4):
            port.register(REG_EVENT_1 + index,
                          lambda index=index: self.entry_latch >> (8 * index) & 0xFF)
        port.register(REG_EVENT_COUNT, lambda: len(self.fifo))
        port.register(REG_EVENT_LOST, lambda: self.lost)
        port.register(REG_EVENT_DEPTH, lambda: self.event_depth)
        port.register(REG_EVENT_MASK, lambda: self.event_mask,
                      lambda data: self._next.update(event_mask=data & 1))
        port.register(REG_COMMAND, lambda: 0,
                      lambda data: self._next.update(command=data & 0x07))
        for index in range(4):
            port.register(REG_TIME_SET + index,
                          lambda index=index: self.time_set >> (8 * index) & 0xFF,
                          lambda data, index=index: self._set_time_set(data, index))

    def _time_lo_read(self):
        self._next.update(time_hi=self.time >> 8 & 0xFF, time_2=self.time >> 16 & 0xFF,
                          time_3=self.time >> 24 & 0xFF)

    def _event_0(self):
        return self.fifo[0].first_byte if self.fifo else 0

    def _event_0_read(self):
        """Pop and latch at the edge; on an empty FIFO nothing is popped and 0 latched."""
        if self.fifo:
            self._next.update(pop=True, entry_latch=self.fifo[0].timestamp)
        else:
            self._next.update(entry_latch=0)

    def _set_time_set(self, data, index):
        current = self._next.get("time_set", self.time_set)
        self._next["time_set"] = current & ~(0xFF << (8 * index)) | data << (8 * index)

    def _map_channel(self, channel):
        port = self.port

        def set_config(data):
            self._next.setdefault("config", {})[channel] = data & CONFIG_BITS

        def set_debounce(data):
            self._next.setdefault("debounce", {})[channel] = data

        def cap_lo_read():
            self._next.setdefault("cap_hi", {})[channel] = self.cap[channel] >> 8
            self._next["cap_read"] = self._next.get("cap_read", 0) | 1 << channel

        port.register(config_addr(channel), lambda: self.config[channel], set_config)
        port.register(debounce_addr(channel), lambda: self.debounce[channel], set_debounce)
        port.register(cap_lo_addr(channel), lambda: self.cap[channel] & 0xFF,
                      read_effect=cap_lo_read)
        port.register(cap_hi_addr(channel), lambda: self.cap_hi[channel])

    def _set_prescale(self, data, shift):
        self._next["prescale"] = (self.prescale & ~(0xFF << shift)) | (data << shift)

    # -- one clock ------------------------------------------------------------------------
    def clock(self, pins, access=None):
        """Outputs of this clock: (irq, rdata); then the state of the next clock. pins is
        the cap_in vector at the edge that ends the clock."""
        irq = self.irq
        self.last_event_irq = self.event_irq
        self._next = {}
        rdata = self.port.strobe(access)
        self._edge(pins)
        self.cycle += 1
        return irq, rdata

    def clock_in_reset(self):
        """A clock whose ending edge the internal reset holds: irq of this clock, then
        every flop at its reset value."""
        irq = self.irq
        self.last_event_irq = self.event_irq
        self.reset()
        self.cycle += 1
        return irq

    def _edge(self, pins):
        updates = self._next
        tick = self.tick
        events = []
        for channel in range(self.channels):
            sample = self.level_s[channel]
            config = self.config[channel]
            debounce = self.debounce[channel]
            self.accepted[channel], self.ticks[channel], accepted = debounce_edge(
                sample, self.accepted[channel], self.ticks[channel], config & ENABLE, debounce,
                tick)
            assert self.ticks[channel] <= 254, "K beyond its range in the model"
            if accepted:
                self.accepts.append((channel, self.cycle, sample))
                if edge_selects(config & 0x3, sample):
                    events.append(channel)
                    self.events.append((channel, self.cycle, sample))
        cap_read = updates.get("cap_read", 0)
        pending_set = 0
        overrun_set = 0
        for channel in events:
            bit = 1 << channel
            if self.full & bit and not cap_read & bit:
                overrun_set |= bit
                self.overruns.append((channel, self.cycle))
                continue
            self.captures.append(Capture(channel, self.cycle, self.time & CAP_MASK,
                                         self.level_s[channel]))
            self.cap[channel] = self.time & CAP_MASK
            self.cap_level = (self.cap_level & ~bit) | self.level_s[channel] << channel
            self.full |= bit
            pending_set |= bit
        self.full &= ~(cap_read & ~pending_set)
        self.pending = (self.pending & ~updates.get("pending_clear", 0)) | pending_set
        self.overrun = (self.overrun & ~updates.get("overrun_clear", 0)) | overrun_set
        self.ack_block = updates.get("pending_clear", 0)
        if "mask" in updates:
            self.mask = updates["mask"]
        for channel, value in updates.get("config", {}).items():
            self.config[channel] = value
        for channel, value in updates.get("debounce", {}).items():
            self.debounce[channel] = value
        for channel, value in updates.get("cap_hi", {}).items():
            self.cap_hi[channel] = value
        if "time_hi" in updates:
            self.time_hi = updates["time_hi"]
            self.time_2 = updates["time_2"]
            self.time_3 = updates["time_3"]
        self._fifo_edge(events, updates)
        # Timebase: the reload takes PRESCALE of this clock, before its write; TIME_LOAD
        # takes TIME_SET of this clock and wins over the increment.
        command = updates.get("command", 0)
        if command & COMMAND_TIME_LOAD:
            self.time = self.time_set
        elif tick:
            self.time = (self.time + 1) & TIME_MASK
        if tick:
            self.prescaler = self.prescale
        else:
            self.prescaler -= 1
        if "prescale" in updates:
            self.prescale = updates["prescale"]
        if "event_mask" in updates:
            self.event_mask = updates["event_mask"]
        if "time_set" in updates:
            self.time_set = updates["time_set"]
        # Synchronizers.
        for channel in range(self.channels):
            self.level_s[channel] = self.stage1[channel]
            self.stage1[channel] = pins >> channel & 1

    def _fifo_edge(self, events, updates):
        """The pushes of this clock's events (channel order, one timestamp: TIME of this
        clock) into the room left after the clear or the pop; the rest are dropped."""
        command = updates.get("command", 0)
        if command & COMMAND_FIFO_CLEAR:
            self.fifo.clear()
        elif updates.get("pop"):
            self.pops.append((self.cycle, self.fifo.popleft()))
        if "entry_latch" in updates:
            self.entry_latch = updates["entry_latch"]
        room = self.event_depth - len(self.fifo)
        for channel in events[:room]:
            entry = Entry(channel, self.level_s[channel], self.time, self.cycle)
            self.fifo.append(entry)
            self.pushes.append(entry)
        dropped = events[room:]
        for channel in dropped:
            self.drops.append((channel, self.cycle))
        lost = 0 if command & COMMAND_LOST_CLEAR else self.lost
        self.lost = min(LOST_MAX, lost + len(dropped))
        self.max_count = max(self.max_count, len(self.fifo))
