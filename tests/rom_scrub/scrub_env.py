"""Bench environment for overseer_rom_scrub in tb_rom_scrub: clock, reset, the sequencer's
bus (seq_bus), a register-port master and the model, in lock-step. Inputs change at
falling edges; every clock's outputs are read in one word and compared with the model,
and checked directly against the chapter's pass-through rules (write pins and rom_data are
wires, the sequencer owns the memory pins in its clocks, each fetch gets its own word).
PinTimes records, at simulation time, when the memory pins and the sequencer-side inputs
change and when clk rises, for the checks between two edges."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model import rom_scrub_model as rm
from model.reg_port import PortSample, check_clock
from seq_bus import BusPins, SequencerBus

CLK_PERIOD = 27128  # ps, about 36.864 MHz
HALF_PERIOD = CLK_PERIOD // 2
RESET_CLOCKS = 3
INPUTS = ("rst_n", "reg_addr", "reg_wdata", "reg_write", "reg_read", "rom_addr", "rom_re",
          "rom_we", "rom_wdata", "core_running", "bench_fetch")
# The shim's sequencer-side inputs and its multiplexed memory pins, as tb_rom_scrub names
# them (the harness can play the core, so the shim's inputs are its scrub_* nets).
SEQUENCER_SIDE = ("scrub_rom_addr", "scrub_rom_re", "scrub_rom_we", "scrub_core_running")
MEMORY_PINS = ("mem_addr", "mem_re")
# Fields of tb_rom_scrub.observed, least significant first: (name, width).
OBSERVED = (("rdata", 8), ("pass_done", 1), ("crc_error", 1), ("rom_data", 14),
            ("mem_data", 14), ("mem_wdata", 14), ("mem_we", 1), ("mem_re", 1),
            ("mem_addr", 11))
COMPARED = ("mem_addr", "mem_re", "mem_we", "mem_wdata", "rom_data", "crc_error",
            "pass_done", "rdata")


def decode(value):
    """The observed fields of a LogicArray; a field with an X or Z bit is None (at gate
    level, before the first edge in reset, the flops and what they drive are unknown)."""
    bits = str(value)[::-1]  # bit 0 first
    fields = {}
    for name, width in OBSERVED:
        field, bits = bits[:width][::-1], bits[width:]
        fields[name] = int(field, 2) if set(field) <= {"0", "1"} else None
    return fields


def random_image(rng):
    return [rng.randrange(1 << 14) for _ in range(rm.WORDS)]


def now_ps():
    return int(round(get_sim_time("ps")))


class PinTimes:
    """While started: (time in ps, value) of every change of the memory pins and of the
    shim's sequencer-side inputs, and the time of every clk rise, from value-change
    callbacks, so that nothing depends on the clocks the bench samples."""

    def __init__(self, dut):
        self.dut = dut
        self.changes = {name: [] for name in SEQUENCER_SIDE + MEMORY_PINS}
        self.rises = []
        self.tasks = []

    def start(self):
        now = now_ps()
        for name, changes in self.changes.items():
            changes.append((now, int(getattr(self.dut, name).value)))
            self.tasks.append(cocotb.start_soon(self._watch(name, changes)))
        self.tasks.append(cocotb.start_soon(self._rises()))

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    async def _watch(self, name, changes):
        signal = getattr(self.dut, name)
        while True:
            await signal.value_change
            changes.append((now_ps(), int(signal.value)))

    async def _rises(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.rises.append(now_ps())

    def value_at(self, name, time):
        """The value of a watched signal at the end of the time step `time`."""
        value = None
        for when, seen in self.changes[name]:
            if when > time:
                break
            value = seen
        return value

    def moves_between_edges(self):
        """(time, pin) of every change of a memory pin in a time step with neither a clk rise
        nor a change of a sequencer-side input: the chapter forbids them all."""
        causes = set(self.rises)
        for name in SEQUENCER_SIDE:
            causes.update(when for when, _ in self.changes[name][1:])
        return [(when, name) for name in MEMORY_PINS for when, _ in self.changes[name][1:]
                if when not in causes]

    def sequencer_moves(self, first, last):
        """Times of sequencer-side changes in first < time < last."""
        return sorted(when for name in SEQUENCER_SIDE for when, _ in self.changes[name][1:]
                      if first < when < last)


class ScrubEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sync_memory = int(dut.MEM_SYNC.value)
        self.model = rm.RomScrubModel(self.sync_memory)
        self.bus = SequencerBus(random.Random(seed + 1), pc=self.rng.randrange(rm.WORDS),
                                host_addr=self.rng.randrange(rm.WORDS))
        self.image = None  # the bench's own copy of the memory, for the fetch checks
        self.rst_n = 0
        self.driven = {}
        self.clock = None
        self.clocks = 0  # index of the next clock stepped
        self.pass_done_clocks = []  # clocks with pass_done = 1 on the pin
        self.fetch_checks = 0  # fetches and host reads whose sampled word was checked
        self.pending_fetch = None  # (address, kind) sampled at the end of the next clock
        self.last_pins = BusPins()
        self.last_outputs = None
        self.reads = []  # (clock, addr, value) of every register read
        self.trace = None  # a list: (clock, pins, outputs seen, bus phase) per clock, when set
        self.halted_clocks = 0  # clocks stepped with core_running = 0
        # The test drives rst_n itself at a time of its own; step() then only tells the
        # model its level for the clock.
        self.reset_pin_by_test = False

    # -- bring-up ---------------------------------------------------------------------------
    async def start(self, image=None):
        """Preloads the memory (random by default), pulses rst_n before the first clock
        edge, starts the clock and returns in the first clock out of reset."""
        dut = self.dut
        self.load_image(image if image is not None else random_image(self.rng))
        await Timer(2, unit="ps")
        for name in INPUTS:
            self._drive(name, 0)
        await Timer(1, unit="ns")
        self._drive("rst_n", 1)
        await Timer(1, unit="ns")
        self._drive("rst_n", 0)
        await Timer(1, unit="ns")
        self.clock = Clock(dut.clk, CLK_PERIOD, unit="ps", impl="gpi")
        self.clock.start(start_high=False)
        self.first_rise_ps = int(round(get_sim_time("ps"))) + HALF_PERIOD
        await Timer(CLK_PERIOD, unit="ps")  # to the first falling edge
        await self.idle(RESET_CLOCKS)
        self.rst_n = 1
        await self.idle(2)  # the release edge is the second after rst_n rises
        assert self.model.in_reset == 0, "model still in reset"

    def stop(self):
        if self.clock is not None:
            self.clock.stop()

    def load_image(self, image):
        """Deposits a whole memory image into the harness and the model."""
        assert len(image) == rm.WORDS
        memory = self.dut.prog_mem
        for index, word in enumerate(image):
            memory[index].value = word
        self.image = list(image)
        self.model.set_memory(image)

    def deposit(self, addr, word):
        """A word of the memory changed without a write strobe (a soft error), from the
        present clock on."""
        self.dut.prog_mem[addr].value = word
        self.image[addr] = word
        self.model.memory[addr] = word

    # -- one clock --------------------------------------------------------------------------
    def _drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    async def step(self, access=None):
        """One clock: the bus's pins and the access driven, every output checked, the model
        stepped. Returns the read data of a read."""
        pins = self.bus.pins()
        clock = self.clocks
        if not self.reset_pin_by_test:
            self._drive("rst_n", self.rst_n)
        for name in ("rom_addr", "rom_re", "rom_we", "rom_wdata", "core_running"):
            self._drive(name, getattr(pins, name))
        if access is not None:
            self._drive("reg_addr", access.addr)
            self._drive("reg_wdata", access.data if access.write else self.rng.randrange(256))
            self._drive("reg_write", int(access.write))
            self._drive("reg_read", int(not access.write))
        else:
            self._drive("reg_write", 0)
            self._drive("reg_read", 0)
        await ReadOnly()
        seen = decode(self.dut.observed.value)
        after_reset_edge = self.model.after_reset_edge
        expected = self.model.clock(pins, access, self.rst_n)
        where = f"clock {clock}"
        for name in COMPARED:
            value = getattr(expected, name)
            if value is not None and seen[name] != value:
                raise AssertionError(
                    f"{where}: {name} = {seen[name]:#x}, model {value:#x} (pins {pins}, "
                    f"access {access}, select {expected.select}, state {self.model.state})")
        self._check_rules(pins, seen, access, after_reset_edge, where)
        if seen["pass_done"] and expected.pass_done is not None:
            # (before the first edge in reset the flop is unknown)
            self.pass_done_clocks.append(clock)
        if not pins.core_running:
            self.halted_clocks += 1
        if self.trace is not None:
            self.trace.append((clock, pins, seen, self.bus.phase))
        if access is not None and not access.write:
            self.reads.append((clock, access.addr, seen["rdata"]))
        self.last_pins = pins
        self.last_outputs = seen
        self.clocks += 1
        await Timer(CLK_PERIOD, unit="ps")
        return seen["rdata"] if access is not None and not access.write else None

    def _check_rules(self, pins, seen, access, after_reset_edge, where):
        """The pass-through rules, independent of the model. The sequencer owns the memory
        pins in a clock with rom_re, rom_we or R = 1 or core_running = 0, and in every
        clock after an edge in reset (not in the clock in which rst_n falls)."""
        assert seen["mem_we"] == pins.rom_we and seen["mem_wdata"] == pins.rom_wdata, (
            f"{where}: write pins not passed through")
        assert seen["rom_data"] == seen["mem_data"], f"{where}: rom_data is not mem_data"
        sequencer_owns = (pins.rom_re or pins.rom_we or not pins.core_running
                          or self.last_pins.rom_re or after_reset_edge)
        if sequencer_owns:
            assert seen["mem_addr"] == pins.rom_addr and seen["mem_re"] == pins.rom_re, (
                f"{where}: the memory has {seen['mem_addr']:#05x}/re {seen['mem_re']} in a "
                f"sequencer clock (rom_addr {pins.rom_addr:#05x}, rom_re {pins.rom_re})")
        check_clock(PortSample(access.addr if access else 0, 0,
                               int(bool(access and access.write)),
                               int(bool(access and not access.write)), seen["rdata"]), where)
        # The word a fetch or a host read samples at the end of its second clock.
        if self.pending_fetch is not None:
            addr, running, word = self.pending_fetch
            # An asynchronous memory shows the word of the second clock, a synchronous one
            # the word that its first clock took.
            word = self.image[addr] if word is None else word
            kind = "fetch" if running else "host read"
            # Only when the second clock is still the same access (a core reset after Q1
            # ends the fetch, and the sequencer samples nothing).
            if pins.rom_addr == addr and pins.core_running == running and not pins.rom_re:
                assert seen["rom_data"] == word, (
                    f"{where}: {kind} of {addr:#05x} sampled {seen['rom_data']:#06x}, memory "
                    f"holds {word:#06x}")
                self.fetch_checks += 1
            self.pending_fetch = None
        if pins.rom_re:
            self.pending_fetch = (pins.rom_addr, pins.core_running,
                                  self.image[pins.rom_addr] if self.sync_memory else None)
        if pins.rom_we:
            self.image[pins.rom_addr] = pins.rom_wdata

    async def idle(self, count=1):
        for _ in range(count):
            await self.step()

    async def write(self, addr, data):
        await self.step(rm.Access(addr, True, data & 0xFF))

    async def read(self, addr):
        return await self.step(rm.Access(addr))

    async def reset_pulse(self, clocks=RESET_CLOCKS):
        """Reset in operation: rst_n low for `clocks` clocks from this one, then the two
        release clocks; the bus goes on as it was."""
        self.rst_n = 0
        await self.idle(clocks)
        self.rst_n = 1
        await self.idle(2)

    # -- sequences ------------------------------------------------------------------------
    async def write16(self, low_addr, value):
        await self.write(low_addr, value & 0xFF)
        await self.write(low_addr + 1, value >> 8 & 0xFF)

    async def set_range(self, start, end):
        await self.write16(rm.REG_START_LO, start)
        await self.write16(rm.REG_END_LO, end)

    async def set_gap(self, gap):
        await self.write16(rm.REG_GAP_LO, gap)

    async def set_ref(self, value):
        for index, addr in enumerate(rm.REG_REF):
            await self.write(addr, value >> 8 * index & 0xFF)

    async def read_result(self):
        value = 0
        for index, addr in enumerate(rm.REG_RESULT):
            value |= await self.read(addr) << 8 * index
        return value

    async def read_ref(self):
        value = 0
        for index, addr in enumerate(rm.REG_REF):
            value |= await self.read(addr) << 8 * index
        return value

    async def read_count(self):
        low = await self.read(rm.REG_COUNT_LO)
        return await self.read(rm.REG_COUNT_HI) << 8 | low

    async def run_until(self, condition, limit, what):
        """Steps until condition() holds before a clock; returns the clocks stepped."""
        for clocks in range(limit):
            if condition():
                return clocks
            await self.step()
        raise AssertionError(f"{what}: not within {limit} clocks")

    async def wait_results(self, count=1, limit=20000):
        """Steps until `count` more passes reached their result edge and pass_done came;
        returns the new results."""
        results = self.model.events.results
        first = len(results)
        pulses = len(self.pass_done_clocks)
        await self.run_until(lambda: len(results) >= first + count
                             and len(self.pass_done_clocks) >= pulses + count, limit,
                             f"{count} pass results")
        return results[first:first + count]

    async def run_core(self):
        """RUN from halted (a request pulse in the last clock stepped)."""
        if not self.bus.running:
            await self.run_until(lambda: not self.bus.host_busy(), 200, "host side idle")
            self.bus.run()
        await self.step()

    async def halt_core(self):
        """HALT: returns once the core is halted (in the first halted clock)."""
        self.bus.halt()
        await self.run_until(lambda: not self.bus.running, 8, "halt")

    def expected_crc(self, start, end):
        return rm.reference_crc(self.image, start, end)
