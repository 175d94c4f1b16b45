"""Bench environment of tb_scrub_system: the sequencer fetching through overseer_rom_scrub,
mmio_bridge with the scrubber as target 0 and overseer_safe_out as target 1 (fault_in[0]
= crc_error), a UART host with the frame model, and four models stepped in every clock
on the pins that the harness packs into one word:

* the scrubber's clock-level model (tests/model/rom_scrub_model.py) on the sequencer's
  pins and the bridge's accesses: the memory-side pins, rom_data, crc_error, pass_done
  and the read data are compared in every clock;
* the bridge model on the MMIO pins: strobes, addresses, data and the field writes;
* the driver's model on its port and fault inputs, with an ideal load on the readback;
* the instruction-set model following the core slot by slot: the fetch address in Q1,
  the word the core takes at the end of Q2 (the memory image's word), the retire and its
  file write in Q4, and every register at each boundary; the bridge's field writes enter
  the model's MMIO registers at the edge where the sequencer takes them, and the host's
  run-control requests (HALT, STEP, RUN, RESET_CORE) are taken from the pins.

Every clock also checks the pass-through rules directly (the memory has the sequencer's
address and read enable in each fetch clock, the write pins and rom_data are wires), as
the bound fetch monitor does in the harness. The bench drives its own pins (reset, memory
deposits, the second fault input) at a falling edge, through actions that the clock loop
runs before it samples that clock."""

import binascii
import logging
import os
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, FallingEdge, First, ReadOnly, RisingEdge, Timer
from cocotbext.uart import UartSink, UartSource

from model import bridge_model as bm
from model import frame_model as fm
from model import isa_model
from model import rom_scrub_model as rm
from model import safe_out_model as sm
from model.isa_model import IsaModel, disassemble
from rom_scrub.seq_bus import BusPins
from safe_out.safe_out_env import Load, check_clock_values
from system.system_harness import CASES, UNUSED_WORD, program_image

CLK_PERIOD = 27128  # ps, about 36.864 MHz
BAUD_DIV = int(os.environ.get("BENCH_BAUD_DIV", "5"))
RAM_BANKS = int(os.environ.get("BENCH_RAM_BANKS", "2"))
MEM_TYPES = {"async": 0, "sync": 1, "sync_every_clock": 2}
RESET_CLOCKS = 4
WORDS = 2048
PROGRAM = CASES / "scrub_system.asm"
# RAM addresses of tests/cases/scrub_system.asm.
FLAGS, FAULT_FLAG, LOOPS, SUM, LOADS, RECORD = 0x20, 0x21, 0x22, 0x23, 0x24, 0x30
RECORD_FIELDS = ("status", "result_0", "result_1", "result_2", "result_3", "count_lo",
                 "count_hi", "error", "ref_0", "ref_1", "ref_2", "ref_3", "cause",
                 "fault_cause")
SAFE_OUTPUTS = 8
MMIO_FIRST = isa_model.SFR_MMIO_FIRST

# Fields of tb_scrub_system.observed and core_view, least significant first.
OBSERVED = (
    ("rst_n", 1), ("scrub_rst_n", 1), ("rom_addr", 11), ("rom_re", 1), ("rom_we", 1),
    ("rom_wdata", 14), ("core_running", 1), ("mem_addr", 11), ("mem_re", 1), ("mem_we", 1),
    ("mem_wdata", 14), ("mem_data", 14), ("rom_data", 14), ("crc_error", 1),
    ("pass_done", 1), ("tgt_addr", 6), ("tgt_wdata", 8), ("scrub_write", 1),
    ("scrub_read", 1), ("scrub_rdata", 8), ("safe_write", 1), ("safe_read", 1),
    ("safe_rdata", 8), ("out_drive", 8), ("safe_state", 1), ("field_strobe", 1),
    ("field_addr", 5), ("field_data", 8), ("field_lost", 1), ("retire", 1),
    ("retire_pc", 11), ("wr_valid", 1), ("wr_is_ram", 1), ("wr_addr", 11), ("wr_data", 8),
    ("core_faulted", 1), ("halt_req", 1), ("run_req", 1), ("step_req", 1),
    ("reset_req", 1), ("write_event", 10), ("mmio_value", 80), ("bridge_busy", 1),
    ("status_lost", 1))
CORE_VIEW = (("pc", 11), ("w", 8), ("status", 8), ("bank", 5), ("fsr", 8), ("intcon", 8),
             ("sp", 4), ("int_en", 1), ("intreg", 11), ("fault_code", 3), ("fault_pc", 11),
             ("halt_cause", 3))


def _decoder(fields):
    """A function from the packed word to a dict of its fields. It is generated as one
    dict display with constant shifts and masks: the bench decodes a word every clock."""
    items = []
    shift = 0
    for name, width in fields:
        items.append(f"{name!r}: word >> {shift} & {(1 << width) - 1:#x}")
        shift += width
    namespace = {}
    exec(f"def decode(word):\n    return {{{', '.join(items)}}}\n", namespace)
    return namespace["decode"]


decode_observed = _decoder(OBSERVED)
decode_core_view = _decoder(CORE_VIEW)


def now_ps():
    return int(round(get_sim_time("ps")))


def signature(words):
    """binascii.crc32 of the words as the specification's byte image: each word's low
    byte, then bits 13:8 with zeros above them."""
    image = bytearray()
    for word in words:
        image += bytes((word & 0xFF, word >> 8 & 0x3F))
    return binascii.crc32(bytes(image))


def scrub_image(data, **symbols):
    """The program of tests/cases/scrub_system.asm with its symbols over `data` (random
    words: what the scrubber reads besides the program), and the program's last address."""
    program = program_image(PROGRAM, **symbols)
    used = [address for address, word in enumerate(program) if word != UNUSED_WORD]
    image = list(data)
    for address in used:
        image[address] = program[address]
    return image, max(used)


def program_symbols(start, end, gap=0, ref=0, mode=rm.CTRL_CONT,
                    relearn=rm.CTRL_CONT | rm.CTRL_LEARN):
    return dict(START_LO=start & 0xFF, START_HI=start >> 8, END_LO=end & 0xFF,
                END_HI=end >> 8, GAP_LO=gap & 0xFF, GAP_HI=gap >> 8,
                REF_0=ref & 0xFF, REF_1=ref >> 8 & 0xFF, REF_2=ref >> 16 & 0xFF,
                REF_3=ref >> 24 & 0xFF, MODE=mode, RELEARN=relearn)


class BenchError(AssertionError):
    pass


@dataclass
class Slot:
    first: int  # the Q1 clock
    pc: int
    word: int = None  # rom_data at the end of Q2


@dataclass
class Cut:
    """A stop of the running core in a slot: the clock, the phase (1..4) it came in, why."""

    clock: int
    phase: int
    why: str


@dataclass
class Counts:
    clocks: int = 0
    running_clocks: int = 0
    slots: int = 0
    retires: int = 0
    field_writes: int = 0
    scrub_accesses: int = 0
    safe_accesses: int = 0
    bridge_commands: int = 0
    skipped: int = 0  # clocks the simulator ran free over
    ram_checks: int = 0
    sleeps: int = 0
    resumes: dict = field(default_factory=dict)


class ScrubSystemEnv:
    def __init__(self, dut):
        self.dut = dut
        self.mem_type = MEM_TYPES[os.environ.get("SCRUB_MEM_TYPE", "async")]
        self.bit_ps = 16 * BAUD_DIV * CLK_PERIOD
        self.clock = -1  # index of the clock the loop sampled last
        self.counts = Counts()
        self.actions = []  # functions run at the next falling edge, before sampling
        self.watchers = []  # functions called with (clock, fields) after each clock
        self.cuts = []
        self.resume_q1_clocks = []  # the first Q1 after each RUN or STEP (not the strap)
        self.pass_done_clocks = []
        self.seq = 0
        self.rx_buffer = bytearray()
        self.loop_task = None
        self.action_event = Event()
        self.stopping = False
        self.safe_quiet_pins = None
        self.safe_quiet = 0
        self.first_fall = None
        self.clock_driver = None
        self.last = None  # the fields of the previous clock
        self.high_clocks = 0  # clocks in a row with rst_n = 1, this one included
        # The reset of the blocks on rst_n (sequencer, bridge, driver), as each reset_sync
        # gives it (the companion blocks' Reset conditioning): the release flop, cleared by
        # the pin at once, and the reset flop, its complement at each edge; every flop takes
        # the reset at an edge ending a clock with the reset flop at 1. The pin falls before
        # the first edge, so the reset flop is 1 in clock 0 (the clock after that edge), in
        # which the blocks' flops are still unknown.
        self.release_meta = 0
        self.system_rst = 1  # the reset flop in this clock
        self.system_known = False  # an edge in reset has come
        self.reset_edge_before = False  # the edge that began this clock was in reset
        self.reset_check = None  # the clock after a core reset
        self.scrub_known = False  # the scrubber's model knows its flops in this clock
        self.boundary_check = None  # a RAM check asked for at the next boundary
        self.changes = {"crc_error": [], "safe_state": [], "out_drive": []}

    # -- bring-up ---------------------------------------------------------------------------
    async def start(self, image):
        """Loads the memory, pulses rst_n before the first clock edge, starts the clock, the
        UART models and the clock loop; returns once the block reset is released."""
        dut = self.dut
        self.image = list(image)
        self.scrub = rm.RomScrubModel(sync_memory=self.mem_type != MEM_TYPES["async"],
                                      memory=self.image)
        self.bridge = bm.BridgeModel(targets=2)
        self.safe = sm.SafeOutModel(SAFE_OUTPUTS, 0, 2)
        self.load = Load()
        self.drive_history = [0]
        self.readback = 0
        self.safe_pins = None
        self.block = fm.BlockModel(RAM_BANKS, boot_halt=False)
        self.block.prog = list(self.image)
        self._isa_block_reset()
        dut.mem_type.value = self.mem_type
        dut.boot_halt.value = 0
        dut.host_txd.value = 1
        dut.scrub_rst_n.value = 1
        dut.readback.value = 0
        dut.fault_in_1.value = 0
        dut.monitor_clear.value = 1
        self.rst_n = 0
        self.scrub_rst_n = 1
        self.fault_in_1 = 0
        memory = dut.prog_mem
        for address, word in enumerate(self.image):
            memory[address].value = word
        # A real falling edge of rst_n before the first clock edge asserts every reset
        # synchronizer whatever its random initial state.
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        self.clock_driver = Clock(dut.clk, CLK_PERIOD, unit="ps", impl="gpi")
        self.clock_driver.start(start_high=False)
        baud = 1e12 / self.bit_ps
        self.source = UartSource(dut.host_txd, baud=baud)
        self.sink = UartSink(dut.uart_txd, baud=baud)
        self.source.log.setLevel(logging.WARNING)
        self.sink.log.setLevel(logging.WARNING)
        self.loop_task = cocotb.start_soon(self._clock_loop())
        await self.clocks(RESET_CLOCKS)
        self.act(self._release_reset)
        await self.clocks(3)

    def _release_reset(self):
        self.dut.rst_n.value = 1
        self.dut.monitor_clear.value = 0
        self.rst_n = 1

    async def stop(self):
        """Ends the clock loop (at its next clock) and the clock."""
        if self.loop_task is not None and not self.loop_task.done():
            self.stopping = True
            self.action_event.set()
            await self.loop_task
        if self.clock_driver is not None:
            self.clock_driver.stop()

    async def clocks(self, count):
        await Timer(count * CLK_PERIOD, unit="ps")

    async def at_clock(self, clock):
        """Waits until the falling edge of `clock` (the bench acts at falling edges)."""
        target = self.first_fall + clock * CLK_PERIOD
        if target < now_ps():
            raise BenchError(f"clock {clock} is past")
        if target > now_ps():
            await Timer(target - now_ps(), unit="ps")

    def act(self, action):
        """Runs action() at the next falling edge, before that clock is sampled: the pins it
        drives belong to that clock."""
        self.actions.append(action)
        self.action_event.set()

    # -- bench pins -------------------------------------------------------------------------
    def deposit(self, address, word):
        """Changes a memory word without a write strobe (a soft error) from the next clock."""
        def change():
            self.dut.prog_mem[address].value = word
            self.image[address] = word
            self.scrub.memory[address] = word
            self.block.prog[address] = word
        self.act(change)

    def set_reset(self, level):
        def change():
            self.dut.rst_n.value = level
            self.rst_n = level
        self.act(change)

    def set_scrub_reset(self, level):
        def change():
            self.dut.scrub_rst_n.value = level
            self.scrub_rst_n = level
        self.act(change)

    def set_fault_in_1(self, level):
        def change():
            self.dut.fault_in_1.value = level
            self.fault_in_1 = level
        self.act(change)

    # -- the clock loop ---------------------------------------------------------------------
    async def _clock_loop(self):
        dut = self.dut
        # Clock 0 follows the first rising edge (clk may start at 1 and fall at once).
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.first_fall = now_ps()
        slept = False
        while not self.stopping:
            drove = bool(self.actions)
            while self.actions:
                self.actions.pop(0)()
            self.action_event.clear()
            if slept:
                clock = round((now_ps() - self.first_fall) / CLK_PERIOD)
                if clock - self.clock - 1:
                    self._skip_clocks(clock - self.clock - 1)
                slept = False
            else:
                clock = self.clock + 1
            self.clock = clock
            # The driver's model over the rising edge that ended the previous clock; then
            # the readback pins of this clock from the ideal load.
            self._safe_edge()
            pins = sm.Pins(rst_n=self.rst_n)
            self.drive_history.append(self.safe.out_drive(pins))
            del self.drive_history[:-4]
            readback = self.load.readback(self.drive_history)
            if readback != self.readback:
                dut.readback.value = readback
                self.readback = readback
            pins.readback = readback
            if drove:
                await ReadOnly()
            fields = decode_observed(dut.observed.value.to_unsigned())
            where = f"clock {clock}"
            quiet = self._quiet(fields)
            if quiet:
                scrub_state = self._scrub_state()
            self._scrub_clock(fields, where)
            self._bridge_clock(fields, where)
            self._safe_clock(fields, pins, where)
            self._isa_clock(clock, fields, where)
            self._record(clock, fields)
            for watcher in list(self.watchers):
                watcher(clock, fields)
            self.last = fields
            self._system_reset_edge(fields["rst_n"])
            if quiet and scrub_state == self._scrub_state() and not int(dut.wake.value):
                # This clock repeats the previous one and leaves every model where it was:
                # let the simulator run free until the pins change or the bench acts.
                self.counts.sleeps += 1
                slept = True
                if not self.actions:
                    await First(RisingEdge(dut.wake), self.action_event.wait())
            await FallingEdge(dut.clk)

    def _quiet(self, fields):
        """Nothing moves in this clock: core halted, no memory or register access, no
        request, the bridge idle, every reset released."""
        return (not fields["core_running"] and not fields["rom_re"] and not fields["rom_we"]
                and not fields["scrub_write"] and not fields["scrub_read"]
                and not fields["safe_write"] and not fields["safe_read"]
                and not fields["field_strobe"] and not fields["bridge_busy"]
                and not fields["write_event"] and not fields["pass_done"]
                and not (fields["halt_req"] or fields["run_req"] or fields["step_req"]
                         or fields["reset_req"])
                and fields["rst_n"] and fields["scrub_rst_n"] and self.high_clocks > 2
                and self.field_pending is None and self.slot is None
                and self.boundary is None and self.reset_check is None)

    def _system_reset_edge(self, rst_n):
        """The rst_n blocks' reset over the edge that ends this clock."""
        self.reset_edge_before = bool(self.system_rst)
        self.system_known = self.system_known or self.reset_edge_before
        if not rst_n:
            self.release_meta = 0
        self.system_rst = int(not self.release_meta)
        self.release_meta = int(bool(rst_n))

    def _scrub_state(self):
        return tuple(value for name, value in sorted(vars(self.scrub).items())
                     if name not in ("cycle", "events", "port", "memory", "_next",
                                     "_running"))

    def _skip_clocks(self, count):
        """Clocks that repeated the last one sampled: the scrubber's model is at a fixed
        point of those pins, the bridge idle, the core halted; the driver's model counts
        its timers over them."""
        self.scrub.cycle += count
        self.high_clocks += count
        self.counts.clocks += count
        self.counts.skipped += count
        self._safe_edge(count)

    def _safe_edge(self, edges=1):
        """The driver's model over `edges` edges with the pins of the last clock sampled:
        whole quiet stretches by the model's skip()."""
        pins = self.safe_pins
        if pins is None:
            return
        while edges:
            if pins != self.safe_quiet_pins:
                self.safe_quiet_pins = pins
                self.safe_quiet = self.safe.quiet_clocks(pins)
            if self.safe_quiet:
                count = min(self.safe_quiet, edges)
                self.safe.skip(count)
                self.safe_quiet -= count
            else:
                count = 1
                self.safe.edge(pins)
                self.safe_quiet_pins = None
            edges -= count

    def _scrub_clock(self, fields, where):
        pins = BusPins(fields["rom_addr"], fields["rom_re"], fields["rom_we"],
                       fields["rom_wdata"], fields["core_running"])
        access = None
        if fields["scrub_write"] or fields["scrub_read"]:
            access = rm.Access(fields["tgt_addr"] & 0x1F, bool(fields["scrub_write"]),
                               fields["tgt_wdata"])
            self.counts.scrub_accesses += 1
        if fields["scrub_write"] and fields["scrub_read"]:
            raise BenchError(f"{where}: write and read strobes together on the scrubber")
        before = self.scrub.memory[fields["mem_addr"]]
        expected = self.scrub.clock(pins, access, fields["scrub_rst_n"])
        # Before the scrubber's first edge in reset its flops, pass_done among them, are
        # unknown.
        self.scrub_known = expected.pass_done is not None
        if self.mem_type == MEM_TYPES["sync_every_clock"]:
            self.scrub.sync_read = before  # this memory takes its address at every edge
        seen = (fields["mem_addr"], fields["mem_re"], fields["mem_we"], fields["mem_wdata"],
                fields["rom_data"], fields["crc_error"], fields["pass_done"],
                fields["scrub_rdata"])
        if seen != (expected.mem_addr, expected.mem_re, expected.mem_we, expected.mem_wdata,
                    expected.rom_data, expected.crc_error, expected.pass_done,
                    expected.rdata):
            for name, value in zip(("mem_addr", "mem_re", "mem_we", "mem_wdata", "rom_data",
                                    "crc_error", "pass_done", "rdata"), seen):
                model_value = getattr(expected, name)
                if model_value is not None and value != model_value:
                    raise BenchError(
                        f"{where}: scrubber {name} = {value:#x}, model {model_value:#x} (pins "
                        f"{pins}, access {access}, select {expected.select}, state "
                        f"{self.scrub.state}, ADDR {self.scrub.addr:#05x})")
        if fields["rom_we"]:
            # The memory writes at the edge that ends this clock.
            self.image[fields["rom_addr"]] = fields["rom_wdata"]

    def _bridge_clock(self, fields, where):
        self.high_clocks = self.high_clocks + 1 if fields["rst_n"] else 0
        if not self.system_known:
            self.bridge.reset()  # its flops are unknown before the first edge in reset
            return
        if self.reset_edge_before:
            # The bridge took its reset at the edge that began this clock. While the edge
            # that ends it is in reset too, nothing of this clock is taken: no strobe.
            self.bridge.reset()
            if self.system_rst:
                if fields["field_strobe"] or fields["scrub_write"] or fields["scrub_read"]:
                    raise BenchError(f"{where}: a bridge strobe in reset")
                return
        if (self.bridge.state == "IDLE" and not self.bridge.status_lost_next
                and not fields["write_event"] >> self.bridge.cmd_index & 1):
            # IDLE without a CMD event stays IDLE and drives nothing.
            if (fields["scrub_write"] or fields["scrub_read"] or fields["safe_write"]
                    or fields["safe_read"] or fields["field_strobe"] or fields["bridge_busy"]
                    or fields["status_lost"]):
                raise BenchError(f"{where}: bridge outputs in IDLE without a command")
            return
        value = fields["mmio_value"]
        inputs = bm.Inputs([value >> (8 * index) & 0xFF for index in range(10)],
                           fields["write_event"], fields["field_lost"],
                           [fields["scrub_rdata"], fields["safe_rdata"]])
        expected = self.bridge.clock(inputs)
        actual = bm.Outputs(
            state=expected.state, tgt_addr=fields["tgt_addr"], tgt_wdata=fields["tgt_wdata"],
            tgt_write=fields["scrub_write"] | fields["safe_write"] << 1,
            tgt_read=fields["scrub_read"] | fields["safe_read"] << 1,
            field_strobe=fields["field_strobe"], field_addr=fields["field_addr"],
            field_data=fields["field_data"], busy=fields["bridge_busy"],
            status_lost=fields["status_lost"])
        differences = expected.compare(actual)
        if differences:
            raise BenchError(f"{where}: bridge (design, model) {differences}, state "
                             f"{expected.state}")
        if expected.state == "ISSUE":
            self.counts.bridge_commands += 1

    def _safe_clock(self, fields, pins, where):
        pins.fault_in = fields["crc_error"] | self.fault_in_1 << 1
        pins.write = fields["safe_write"]
        pins.read = fields["safe_read"]
        if pins.write or pins.read:
            # Address and data matter only in a strobe clock.
            pins.addr = fields["tgt_addr"] & 0x1F
            pins.wdata = fields["tgt_wdata"]
        if self.safe_pins is not None:
            if pins.write or pins.read or self.safe.rst(pins) or (
                    fields["out_drive"] != self.safe.out_q
                    or fields["safe_state"] != self.safe.safe):
                check_clock_values(self.safe, pins, fields["safe_rdata"],
                                   fields["out_drive"], fields["safe_state"],
                                   f"{where}: driver")
            elif fields["safe_rdata"]:
                raise BenchError(f"{where}: driver rdata outside a read strobe")
        if pins.write or pins.read:
            self.counts.safe_accesses += 1
        self.safe_pins = pins

    def _record(self, clock, fields):
        self.counts.clocks += 1
        self.counts.running_clocks += fields["core_running"]
        if fields["pass_done"] and self.scrub_known:
            self.pass_done_clocks.append(clock)
        if self.high_clocks > 2:
            # Out of reset: every change of these pins.
            for name, changes in self.changes.items():
                if not changes or changes[-1][1] != fields[name]:
                    changes.append((clock, fields[name]))

    # -- the instruction-set model ------------------------------------------------------------
    def _isa_block_reset(self):
        self.block.pin_reset()  # the frame model's view of the block
        self.isa = IsaModel(ram_banks=RAM_BANKS)
        self.isa.program = self.image  # the bench's image of the memory, shared
        self.isa.block_reset(boot_halt=True)
        self.halted = True
        self.slot = None
        self.boundary = None  # the Q4 clock of the slot that just ended
        self.stepping = False
        self.halt_requested = False
        self.resume_request = "strap"  # the first start after a block reset
        self.field_pending = None  # (clock, register, data) of a strobe in the last clock
        self.field_writes = []  # resolved, not lost, not yet in the model
        self.cpu_mmio_writes = {}  # register -> Q4 clock of the CPU's last write

    def _isa_clock(self, clock, fields, where):
        if not self.system_known or self.reset_edge_before:
            # The sequencer took its reset at the edge that began this clock (it runs on up
            # to that edge, the 2nd after rst_n falls): a slot in flight ended there.
            if self.slot is not None and self.system_known:
                self.cuts.append(Cut(clock - 1, clock - self.slot.first, "block reset"))
            self._isa_block_reset()
            if not fields["rst_n"]:
                return
        # The field port: a strobe's loss shows in the clock after it.
        if self.field_pending is not None:
            if not fields["field_lost"]:
                self.field_writes.append(self.field_pending)
                self.counts.field_writes += 1
            self.field_pending = None
        if fields["field_strobe"]:
            self.field_pending = (clock, MMIO_FIRST - 22 + fields["field_addr"],
                                  fields["field_data"])
        if self.boundary is not None and clock == self.boundary + 1:
            self._after_boundary(clock, fields, where)
        if fields["halt_req"] and not self.halted:
            self.halt_requested = True  # latched; no effect while halted
        if fields["reset_req"]:
            # The core reset acts at the edge ending this clock: a slot in flight (one whose
            # Q1 is this clock included) is abandoned without effect.
            first = self.slot.first if self.slot is not None else None
            if first is None and fields["rom_re"] and fields["core_running"]:
                first = clock
            if first is not None:
                self.cuts.append(Cut(clock, clock - first + 1, "reset"))
            self.slot = None
            self.boundary = None
            self.isa.reset()
            self.halted = True
            self.stepping = False
            self.halt_requested = False
            self.resume_request = None
            self.reset_check = clock + 1
            return
        if self.reset_check == clock:
            self.reset_check = None
            if fields["core_running"]:
                raise BenchError(f"{where}: running after a core reset")
            self._compare_core(where + " after a core reset")
        if fields["run_req"] or fields["step_req"]:
            self.resume_request = "step" if fields["step_req"] else "run"
        if fields["rom_re"] and fields["core_running"]:
            self._q1(clock, fields, where)
        elif self.slot is not None:
            phase = clock - self.slot.first + 1
            if not fields["core_running"]:
                raise BenchError(f"{where}: the core stopped in phase {phase} of the slot at "
                                 f"{self.slot.pc:#05x} without a core reset")
            if phase == 2:
                self.slot.word = fields["rom_data"]
            elif phase == 4:
                self._q4(clock, fields, where)
        elif fields["core_running"] and self.boundary is None:
            raise BenchError(f"{where}: running outside a slot")

    def _q1(self, clock, fields, where):
        if self.slot is not None:
            raise BenchError(f"{where}: a fetch in phase {clock - self.slot.first + 1}")
        if self.halted:
            if self.resume_request is None:
                raise BenchError(f"{where}: the core started without RUN or STEP")
            if self.isa.faulted:
                raise BenchError(f"{where}: the core started while faulted")
            self.counts.resumes[self.resume_request] = (
                self.counts.resumes.get(self.resume_request, 0) + 1)
            if self.resume_request != "strap":
                self.resume_q1_clocks.append(clock)
            self.stepping = self.resume_request == "step"
            self.resume_request = None
            self.halt_requested = False
            self.halted = False
            self.isa.halted = False
            if self.last is not None and self.last["core_running"]:
                raise BenchError(f"{where}: a resume without a halted clock before it")
        if fields["rom_addr"] != self.isa.pc:
            raise BenchError(f"{where}: fetch of {fields['rom_addr']:#05x}, model PC "
                             f"{self.isa.pc:#05x}")
        self.slot = Slot(clock, fields["rom_addr"])
        self.counts.slots += 1

    def _apply_field_writes(self, up_to):
        """The bridge's field writes whose edge is at or before the edge ending clock
        `up_to`, into the model's MMIO registers; a CPU write at a later edge wins."""
        remaining = []
        for clock, register, data in self.field_writes:
            if clock > up_to:
                remaining.append((clock, register, data))
            elif self.cpu_mmio_writes.get(register, -1) < clock:
                self.isa.mmio[register - MMIO_FIRST] = data
        self.field_writes = remaining

    def _q4(self, clock, fields, where):
        slot = self.slot
        # The operand read in Q3 sees the field writes up to the edge ending Q2.
        self._apply_field_writes(slot.first + 1)
        self.isa.clock = slot.first
        result = self.isa.step()
        where = f"{where}: slot at {slot.pc:#05x} {disassemble(result.word)}"
        if slot.word != result.word:
            raise BenchError(f"{where}: the core took {slot.word:#06x} at the end of Q2, the "
                             f"memory holds {result.word:#06x}")
        if result.kind == "retire":
            self._compare_retire(result, fields, where)
            self.counts.retires += 1
        elif fields["retire"]:
            raise BenchError(f"{where}: obs_retire in a {result.kind} slot")
        if result.write is not None and not result.write[0] and (
                MMIO_FIRST <= result.write[1] <= isa_model.SFR_MMIO_LAST):
            self.cpu_mmio_writes[result.write[1]] = clock
        self.slot = None
        self.boundary = clock

    def _after_boundary(self, clock, fields, where):
        """The clock after a boundary: running on (a Q1) or halted, as the model says."""
        self.boundary = None
        if not fields["core_running"]:
            if not self.isa.halted:
                if self.stepping:
                    self.isa.halt(isa_model.HALT_CAUSE_STEP)
                elif self.halt_requested:
                    self.isa.halt(isa_model.HALT_CAUSE_HALT)
                else:
                    raise BenchError(f"{where}: halted without a request, a fault or a "
                                     f"breakpoint")
            if self.isa.faulted:
                why = "fault"
            elif self.isa.halt_cause in isa_model.HALT_CAUSE_BREAK:
                why = "breakpoint"
            else:
                why = "step" if self.stepping else "halt"
            self.cuts.append(Cut(clock, 4, why))
            self.halted = True
            self.stepping = False
            self.halt_requested = False
        elif self.isa.halted:
            raise BenchError(f"{where}: the core runs on; the model halted "
                             f"({isa_model.HALT_CAUSE_NAMES[self.isa.halt_cause]})")
        elif self.stepping or self.halt_requested:
            raise BenchError(f"{where}: the core runs on after a "
                             f"{'STEP' if self.stepping else 'HALT request'}")
        if self.halted and fields["core_faulted"] != int(self.isa.faulted):
            raise BenchError(f"{where}: core_faulted {fields['core_faulted']}")
        self._compare_core(where)
        if self.boundary_check is not None:
            self.check_ram(f"{where} ({self.boundary_check})")
            self.boundary_check = None

    def _compare_retire(self, result, fields, where):
        if not fields["retire"] or fields["retire_pc"] != result.pc:
            raise BenchError(f"{where}: obs_retire {fields['retire']} at "
                             f"{fields['retire_pc']:#05x}")
        if result.write is None:
            if fields["wr_valid"]:
                raise BenchError(f"{where}: unexpected write to {fields['wr_addr']:#x}")
            return
        is_ram, address, data = result.write
        actual = (fields["wr_is_ram"], fields["wr_addr"], fields["wr_data"])
        data_ok = actual[2] == data or (address == isa_model.SFR_PCH and not is_ram
                                        and actual[2] == data & 0x7)
        if not fields["wr_valid"] or actual[:2] != (int(is_ram), address) or not data_ok:
            raise BenchError(f"{where}: write (is_ram, addr, data) {actual}, model "
                             f"{(int(is_ram), address, data)}")

    def _compare_core(self, where):
        view = decode_core_view(self.dut.core_view.value.to_unsigned())
        isa = self.isa
        expected = {"pc": isa.pc, "w": isa.w, "status": isa.status, "bank": isa.bank,
                    "fsr": isa.fsr, "intcon": isa.intcon, "sp": isa.sp(),
                    "int_en": isa.int_en, "intreg": isa.intreg}
        if self.halted:
            expected.update(fault_code=isa.fault_code, halt_cause=isa.halt_cause)
            if isa.faulted:
                expected["fault_pc"] = isa.fault_pc
        differences = {name: (view[name], value) for name, value in expected.items()
                       if view[name] != value}
        if differences:
            raise BenchError(f"{where}: core registers (design, model) {differences}")

    # -- state read-back ------------------------------------------------------------------------
    def ram_words(self):
        bits = self.dut.u_top.u_core.u_data_ram.storage.value.to_unsigned()
        width = isa_model.RAM_WORD_WIDTH
        return [bits >> (width * index) & ((1 << width) - 1)
                for index in range(RAM_BANKS * isa_model.BANK_ROWS)]

    def check_ram(self, where):
        """Every RAM word (parity included) against the instruction-set model, at a
        boundary or while halted."""
        words = self.ram_words()
        wrong = [f"{address:#04x}: {word:#05x} model {self.isa.ram[address]:#04x}"
                 for address, word in enumerate(words)
                 if word != isa_model.ram_word(self.isa.ram[address],
                                               address in self.isa.ram_bad_parity)]
        if wrong:
            raise BenchError(f"{where}: RAM words differ: {wrong[:6]}")
        self.counts.ram_checks += 1

    async def check_running_state(self, where, limit=200):
        """The RAM against the model at the next boundary of the running core (the
        registers are compared at every boundary), and the memory against the image."""
        self.boundary_check = where
        await self.wait_for(lambda: self.boundary_check is None, limit,
                            f"{where}: a boundary", step=4)
        self.check_memory(where)
        self.check_monitor(where)

    def check_memory(self, where):
        memory = [int(self.dut.prog_mem[address].value) for address in range(WORDS)]
        if memory != self.image:
            wrong = [address for address in range(WORDS) if memory[address] != self.image[address]]
            raise BenchError(f"{where}: memory words differ from the image at {wrong[:6]}")

    def check_final_state(self, where):
        """Halted and quiet: the RAM (parity included), the MMIO registers and the core's
        registers against the instruction-set model; the memory against the bench's image;
        no fetch-monitor violation."""
        if not self.halted:
            raise BenchError(f"{where}: check_final_state while running")
        self._apply_field_writes(self.clock)
        self.check_ram(where)
        self._compare_core(where)
        value = self.last["mmio_value"]
        mmio = [value >> (8 * index) & 0xFF for index in range(10)]
        if mmio != self.isa.mmio:
            raise BenchError(f"{where}: MMIO {mmio}, model {self.isa.mmio}")
        self.check_memory(where)
        self.check_monitor(where)

    def check_monitor(self, where):
        monitor = self.dut.u_fetch_monitor
        violations = int(monitor.violations.value)
        fetches = int(monitor.fetch_clocks.value)
        if violations:
            raise BenchError(f"{where}: the fetch monitor counted {violations} violations")
        if fetches == 0:
            raise BenchError(f"{where}: the fetch monitor checked no fetch")
        return fetches, int(monitor.host_clocks.value)

    def record(self):
        """The program's record in RAM, as the model has it (the model follows the core)."""
        return dict(zip(RECORD_FIELDS, self.isa.ram[RECORD:RECORD + len(RECORD_FIELDS)]))

    # -- waiting ----------------------------------------------------------------------------------
    async def wait_for(self, condition, limit, what, step=64):
        """Polls condition() every `step` clocks; returns the clocks waited."""
        waited = 0
        while not condition():
            if waited >= limit:
                raise BenchError(f"{what}: not within {limit} clocks")
            await self.clocks(step)
            waited += step
        return waited

    async def wait_configured(self, limit=40000):
        await self.wait_for(lambda: self.isa.ram[FLAGS] & 1, limit, "the program's set-up")

    async def wait_passes(self, count, limit):
        """Waits for `count` more pass results of the scrubber's model (its pass_done)."""
        target = len(self.scrub.events.results) + count
        await self.wait_for(lambda: len(self.pass_done_clocks) >= target and
                            len(self.scrub.events.results) >= target, limit,
                            f"{count} passes")
        return self.scrub.events.results[target - count:target]

    # -- the host -------------------------------------------------------------------------------
    def next_seq(self):
        self.seq = (self.seq + 1) & 0xFF
        return self.seq

    async def send(self, command, payload=b""):
        frame = fm.request(command, self.next_seq(), payload)
        await self.source.write(frame)
        await self.source.wait()
        return frame

    async def receive(self, payload_bytes=fm.MaxResponsePayload):
        deadline = now_ps() + (6 + payload_bytes + 12) * 10 * self.bit_ps
        while True:
            self.rx_buffer.extend(self.sink.read_nowait())
            responses, garbage = fm.split_responses(self.rx_buffer)
            if garbage:
                raise BenchError(f"bytes outside a response: {garbage.hex()}")
            if responses:
                if len(responses) > 1:
                    raise BenchError(f"two responses to one request: {responses}")
                return responses[0]
            remaining = deadline - now_ps()
            if remaining <= 0:
                raise BenchError("no response")
            await self.sink.wait(timeout=remaining, timeout_unit="ps")

    async def transact(self, command, payload=b"", expected=None):
        """One request; the response is checked against `expected` (a Response, or a
        function of the frame giving one, evaluated once the response is in)."""
        frame = await self.send(command, payload)
        response = await self.receive()
        if callable(expected):
            expected = expected(frame)
        if expected is not None and not fm.response_matches(expected, response):
            raise BenchError(f"{fm.COMMAND_NAMES.get(command, command)}: {response}, "
                             f"expected {expected}")
        return response

    def ack(self, payload=b""):
        return fm.Response(fm.StatusAck, self.seq, bytes(payload))

    async def halt(self):
        response = await self.transact(fm.CmdHalt)
        expected = self.ack(fm.be16(self.isa.pc))
        if not self.halted or not fm.response_matches(expected, response):
            raise BenchError(f"HALT: {response}, model {expected} (halted {self.halted})")
        return response

    async def run(self):
        await self.transact(fm.CmdRun, expected=lambda frame: self.ack())

    async def step(self):
        response = await self.transact(fm.CmdStep)
        expected = self.ack(fm.be16(self.isa.pc))
        if not self.halted or not fm.response_matches(expected, response):
            raise BenchError(f"STEP: {response}, model {expected}")

    async def reset_core(self):
        await self.transact(fm.CmdResetCore, expected=lambda frame: self.ack())
        if not self.halted:
            raise BenchError("RESET_CORE: the model is not halted")

    async def read_ram(self, first, count):
        """REG_READ of RAM while halted, checked against the model's RAM."""
        if not self.halted:
            raise BenchError("read_ram while running")
        response = await self.transact(fm.CmdRegRead, fm.reg_read_payload(first, count))
        expected = self.ack(self.isa.ram[first:first + count])
        if not fm.response_matches(expected, response):
            raise BenchError(f"REG_READ {first:#04x}: {response}, model {expected}")
        return bytes(response.payload)

    async def write_ram(self, address, value):
        """REG_WRITE of a RAM byte while halted; the model takes it with the ACK."""
        await self.transact(fm.CmdRegWrite, fm.reg_write_payload(address, value),
                            expected=lambda frame: self.ack())
        self.isa.write_ram(address, value)

    async def set_breakpoint(self, address, enable):
        """REG_WRITEs of breakpoint 0 while halted: its address bytes where they differ
        from the model's, then the enable; the model takes each with its ACK."""
        writes = [(fm.DbgRegBp0L, address & 0xFF, self.isa.breakpoints[0] & 0xFF),
                  (fm.DbgRegBp0H, address >> 8, self.isa.breakpoints[0] >> 8),
                  (fm.DbgRegBpEnable, int(enable), None)]
        for index, value, held in writes:
            if value == held:
                continue
            await self.transact(fm.CmdRegWrite,
                                fm.reg_write_payload(fm.debug_register(index), value),
                                expected=lambda frame: self.ack())
        self.isa.breakpoints[0] = address
        self.isa.breakpoint_enable = int(enable)

    async def prog_read(self, address, count):
        """PROG_READ while halted, answered as the frame model says from its words."""
        self.block.halted = self.halted
        frame = await self.send(fm.CmdProgRead, fm.prog_read_payload(address, count))
        expected = self.block.execute(frame)
        response = await self.receive()
        if not fm.response_matches(expected, response):
            raise BenchError(f"PROG_READ: {response}, frame model {expected}")
        return response

    async def prog_write(self, address, words):
        """PROG_WRITE; the frame model (told whether the core is halted) gives the
        response and keeps the words it loads."""
        self.block.halted = self.halted
        frame = await self.send(fm.CmdProgWrite, fm.prog_write_payload(address, words))
        expected = self.block.execute(frame)
        response = await self.receive()
        if not fm.response_matches(expected, response):
            raise BenchError(f"PROG_WRITE while {'halted' if self.halted else 'running'}: "
                             f"{response}, frame model {expected}")
        return response
