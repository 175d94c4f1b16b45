"""Top-level harness for the core tests: clock, reset, program preload, RAM seeding, requests
on dbg_if in exact clocks, and a lockstep runner that compares the core's observation points
with the instruction-set model slot by slot: fetch address and clock, retire PC, file write,
registers, MMIO events, faults, halts; and the clocks of every slot by class."""

import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge, Timer, ValueChange

# The model lives in tests/model; the runner's environment does not always carry tests/.
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from lib import cover
from model import isa_model
from model.assembler import assemble_with_symbols
from model.isa_model import (BANK_ROWS, HALT_CAUSE_NAMES, HALT_CAUSE_STEP, PC_MASK,
                             RAM_WORD_WIDTH, SFR_MMIO_FIRST, SFR_PCH, IsaModel,
                             decode, disassemble, ram_word)
from top.top_env import check_rom_timing

CLOCK_PS = 27126
HALF_CLOCK_PS = CLOCK_PS // 2
NOMINAL_CLOCK_MHZ = 36.864
CASES = Path(__file__).resolve().parents[1] / "cases"
PROGRAM_WORDS = PC_MASK + 1
# Words outside a program: an undefined opcode, so a runaway core faults at once.
UNUSED_WORD = 0x3BFF
MMIO_COUNT = 10
IRQ_PINS = 4
RESET_CLOCKS = 6
# The reset synchronizer releases the block reset at the second rising edge after rst_n
# rises; the RAM initialization then takes RAM_BANKS x 128 clocks, and with the strap at 0
# the first fetch is in the clock right after it (Initialization after reset).
RESET_SYNC_EDGES = 2
# Clocks a halted core (strap 1) is watched after the initialization for a stray fetch.
BOOT_HALT_WATCH = 16

# Clock counts of every slot timed in this simulation, by class.
TIMING_BY_CLASS = {}


def load_case(name):
    """Assemble tests/cases/<name>.asm; returns (words, symbols, used addresses)."""
    return assemble_with_symbols((CASES / f"{name}.asm").read_text())


def full_image(words, used=None, fill=UNUSED_WORD):
    image = [fill] * PROGRAM_WORDS
    for address, word in enumerate(words):
        if used is None or address in used:
            image[address] = word
    return image


def case_image(name, **defines):
    """(2048-word image, symbols) of tests/cases/<name>.asm, with the symbols the program
    leaves to the test given as keyword arguments."""
    source = "".join(f"{symbol} EQU {value:#x}\n" for symbol, value in defines.items())
    return source_image(source + (CASES / f"{name}.asm").read_text())


def source_image(source):
    words, symbols, used = assemble_with_symbols(source)
    return full_image(words, used), symbols


def slot_class(slot):
    """Timing class of a slot: byte, bit, literal, jump, return, skip, squashed slot,
    interrupt entry or fault."""
    if slot.kind == "squash":
        return "squashed slot"
    if slot.kind == "fault":
        return "fault"
    if slot.interrupt_entry:
        return "interrupt entry"
    if slot.skip_taken:
        return "skip"
    mnemonic, _operands = decode(slot.word)
    if mnemonic in ("RETURN", "RETLW", "RETFIE"):
        return "return"
    if mnemonic in ("CALL", "GOTO"):
        return "jump"
    group = slot.word >> 12
    return ("byte", "bit", "jump", "literal")[group]


class CoreMismatch(AssertionError):
    pass


class CoreBench:
    def __init__(self, dut):
        self.dut = dut
        self.core = dut.u_top.u_core
        self.dbg = dut.u_top.dbg
        self.storage = self.core.u_data_ram.storage
        self.ram_bytes = len(self.storage) // RAM_WORD_WIDTH
        self.ram_banks = self.ram_bytes // BANK_ROWS
        self.init_clocks = self.ram_bytes  # one RAM byte a clock
        self.irq_level = 0
        self.log = dut._log
        self.origin_ps = None  # edge starting model clock 0 (the first Q1 after reset)
        self.fetch_ps = []  # rising edges of rom_re since reset
        self.fetch_addr = []
        self.read_events = []  # (ps, register) of mmio_read_event pulses since reset
        self.write_events = []
        self.slots = []  # every model slot since reset, in order
        self.timed = 0  # slots whose clock count has been recorded
        self.expected_reads = []  # (model clock, register)
        self.expected_writes = []
        self.halt_latencies = []  # (phase, clocks)

    async def start(self):
        dut = self.dut
        dut.boot_halt.value = 0
        dut.host_txd.value = 1
        dut.line_glitch.value = 0
        dut.irq.value = 0
        dut.field_wr_addr.value = 0
        dut.field_wr_data.value = 0
        dut.field_wr_strobe.value = 0
        # A real falling edge on rst_n asserts the reset synchronizer before the first clock
        # edge, whatever the random initial state.
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        check_rom_timing(dut)
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False)
        cocotb.start_soon(self._monitor_fetches())
        cocotb.start_soon(self._monitor_events(dut.mmio_read_event, self.read_events))
        cocotb.start_soon(self._monitor_events(dut.mmio_write_event, self.write_events))
        await self.clocks(RESET_CLOCKS)

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def _monitor_fetches(self):
        while True:
            await RisingEdge(self.dut.rom_re)
            await ReadOnly()
            self.fetch_ps.append(get_sim_time("ps"))
            self.fetch_addr.append(int(self.dut.rom_addr.value))

    async def _monitor_events(self, signal, events):
        previous = 0
        while True:
            await ValueChange(signal)
            await ReadOnly()
            value = int(signal.value)
            for index in range(MMIO_COUNT):
                if value >> index & 1 and not previous >> index & 1:
                    events.append((get_sim_time("ps"), SFR_MMIO_FIRST + index))
            previous = value

    # -- clock grid -----------------------------------------------------------------------------
    def clock_of(self, time_ps):
        """Model clock that contains time_ps."""
        return int((time_ps - self.origin_ps) // CLOCK_PS)

    def time_of(self, clock):
        """Time of the rising edge that starts model clock `clock`."""
        return self.origin_ps + clock * CLOCK_PS

    def now_clock(self):
        return self.clock_of(get_sim_time("ps"))

    async def wait_clock(self, clock, offset_ps=HALF_CLOCK_PS):
        """Wait until offset_ps into model clock `clock`."""
        target = self.time_of(clock) + offset_ps
        now = get_sim_time("ps")
        if target < now:
            raise CoreMismatch(f"model clock {clock} is in the past")
        if target > now:
            await Timer(target - now, unit="ps")

    # -- RAM -----------------------------------------------------------------------------------
    def read_ram_words(self):
        """Every 9-bit RAM word {parity, byte}."""
        value = self.storage.value.to_unsigned()
        mask = (1 << RAM_WORD_WIDTH) - 1
        return [(value >> (RAM_WORD_WIDTH * index)) & mask for index in range(self.ram_bytes)]

    def read_ram(self):
        return bytearray(word & 0xFF for word in self.read_ram_words())

    def bad_parity_addresses(self):
        return {address for address, word in enumerate(self.read_ram_words())
                if word != ram_word(word & 0xFF)}

    def write_ram(self, content):
        """Deposit a RAM image with good parity (the checkers follow parity only through
        the write port)."""
        packed = 0
        for index, byte in enumerate(content):
            packed |= ram_word(byte) << (RAM_WORD_WIDTH * index)
        self.storage.value = packed

    def check_ram_initialized(self, where):
        """Every RAM word as the initialization leaves it: byte 0, parity 0."""
        words = self.read_ram_words()
        wrong = [f"{address:#05x}: {word:#05x}" for address, word in enumerate(words) if word]
        if wrong:
            raise CoreMismatch(f"{where}: {len(wrong)} RAM words not zero after the "
                               f"initialization: {wrong[:8]}")

    # -- reset and program ---------------------------------------------------------------------
    async def enter_reset(self):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.set_irq(0)
        await self.clocks(RESET_CLOCKS)
        await FallingEdge(self.dut.clk)

    def load_program(self, image):
        memory = self.dut.prog_mem
        for address, word in enumerate(image):
            memory[address].value = word

    async def release_reset(self, image, boot_halt, irq_level=0):
        """Block reset with the program preloaded, released between two clock edges; the
        records of the previous run are cleared. Returns the model after the block reset
        and the time rst_n rose. Clock 0 of the RAM initialization starts at the edge
        RESET_SYNC_EDGES after it. irq_level: the pins held through the reset."""
        await self.enter_reset()
        self.set_irq(irq_level)
        self.load_program(image)
        self.dut.boot_halt.value = boot_halt
        await FallingEdge(self.dut.clk)
        model = IsaModel(ram_banks=self.ram_banks, program=image)
        model.block_reset(boot_halt=bool(boot_halt))
        self.origin_ps = None
        self.fetch_ps.clear()
        self.fetch_addr.clear()
        self.read_events.clear()
        self.write_events.clear()
        self.slots = []
        self.timed = 0
        self.expected_reads = []
        self.expected_writes = []
        self.dut.rst_n.value = 1
        return model, get_sim_time("ps")

    async def reset_with_program(self, image, ram=None, boot_halt=0, during_init=None,
                                 irq_level=0):
        """Block reset with the program preloaded; returns the model. The RAM initialization
        clears every byte, and the first fetch (strap 0) must come in the clock right after
        it; the RAM image, when given, is deposited once the initialization is over (in the
        Q2 clock of the first instruction, before its Q3 read), and the model takes the
        same image.
        With boot_halt = 0 the core runs: the first fetch sets the clock grid (model clock
        0). during_init (strap 0 only): a coroutine function started right after the release
        with the grid set where the first fetch is due, so that it acts in the clocks of the
        initialization (model clocks -RAM_BANKS x 128 .. -1). irq_level: the pins held
        through the reset."""
        model, release_ps = await self.release_reset(image, boot_halt, irq_level)
        # Rising edge that starts clock D = RAM_BANKS x 128 after the block reset's release.
        first_fetch_edge = RESET_SYNC_EDGES + self.init_clocks
        first_fetch_ps = release_ps + (first_fetch_edge - 0.5) * CLOCK_PS
        if during_init is not None:
            if boot_halt:
                raise ValueError("during_init is for the strap at 0")
            self.origin_ps = int(first_fetch_ps)
            cocotb.start_soon(during_init())
        if boot_halt:
            await Timer(int(first_fetch_ps - release_ps) + BOOT_HALT_WATCH * CLOCK_PS,
                        unit="ps")
            await ReadOnly()
            if self.fetch_ps or not self.dut.core_halted.value:
                raise CoreMismatch("boot strap 1: the core did not stay halted")
            self.check_ram_initialized("boot strap 1")
            cover.hit("RUN-3", "boot_strap_1")
            await FallingEdge(self.dut.clk)
            if ram is not None:
                self.write_ram(ram)
            # Model clock 0 is set to the next rising edge; requests are placed from there.
            await RisingEdge(self.dut.clk)
            self.origin_ps = get_sim_time("ps")
        else:
            # Watch from the clock before the first fetch is due: no fetch before it.
            await Timer(int(first_fetch_ps - release_ps) - CLOCK_PS, unit="ps")
            if self.fetch_ps:
                raise CoreMismatch(f"fetch before the end of the RAM initialization, "
                                   f"{self.fetch_ps[0] - release_ps} ps after rst_n rose")
            await First(RisingEdge(self.dut.rom_re), Timer(2 * CLOCK_PS, unit="ps"))
            await ReadOnly()
            if not self.dut.rom_re.value or get_sim_time("ps") != first_fetch_ps:
                raise CoreMismatch(f"first fetch not at rising edge {first_fetch_edge} after "
                                   f"rst_n rose (RAM_BANKS x 128 = {self.init_clocks} clocks of "
                                   f"initialization); rom_re = {self.dut.rom_re.value} at "
                                   f"{get_sim_time('ps') - release_ps} ps")
            cover.hit("RUN-3", "boot_strap_0")
            self.origin_ps = get_sim_time("ps")
            self.check_ram_initialized("first fetch")
            if ram is not None:
                # In Q2 of the first instruction: after the clock in which the checkers find
                # the RAM all zero, before the first Q3 read.
                await FallingEdge(self.dut.clk)
                await FallingEdge(self.dut.clk)
                self.write_ram(ram)
        if ram is not None:
            model.ram = bytearray(ram)
        return model

    def set_irq(self, level):
        self.irq_level = level
        self.dut.irq.value = level

    @staticmethod
    def _pin_changes(edges):
        changes = []
        for pin, rise_clock, fall_clock in edges:
            changes.append((rise_clock, pin, 1))
            changes.append((fall_clock, pin, 0))
        return sorted(changes)

    def pin_rises(self, edges):
        """(pin, clock) of every real rising edge that drive_irq(edges) makes: the changes of
        one clock take effect together, and a pulse that overlaps another on the same pin
        raises nothing (the pin is already high, or goes low and high in the same clock)."""
        level = self.irq_level
        rises = []
        changes = self._pin_changes(edges)
        for clock in sorted({change[0] for change in changes}):
            new_level = level
            for _clock, pin, pin_level in (change for change in changes if change[0] == clock):
                new_level = new_level | 1 << pin if pin_level else new_level & ~(1 << pin)
            rises += [(pin, clock) for pin in range(IRQ_PINS) if (new_level & ~level) >> pin & 1]
            level = new_level
        return rises

    async def drive_irq(self, edges):
        """edges: (pin, rise clock, fall clock) in model clocks; pins change mid-clock."""
        for clock, pin, level in self._pin_changes(edges):
            await self.wait_clock(clock)
            level_mask = 1 << pin
            self.set_irq(self.irq_level | level_mask if level else self.irq_level & ~level_mask)

    async def pulse(self, request, clock):
        """A one-clock request on dbg_if (halt_req, run_req, step_req, reset_req) in model
        clock `clock`, forced in place of cmd_exec."""
        signal = getattr(self.dbg, request)
        await self.wait_clock(clock, offset_ps=CLOCK_PS // 8)
        signal.value = Force(1)
        await self.wait_clock(clock + 1, offset_ps=CLOCK_PS // 8)
        signal.value = Release()

    async def host_reg_write(self, index, data, clock):
        """A one-clock reg_write on dbg_if (core halted) of debug register `index` with
        `data` in model clock `clock`, forced in place of cmd_exec; written at the edge
        ending that clock."""
        signals = ((self.dbg.reg_index, index), (self.dbg.reg_wdata, data),
                   (self.dbg.reg_write, 1))
        await self.wait_clock(clock, offset_ps=CLOCK_PS // 8)
        for signal, value in signals:
            signal.value = Force(value)
        await self.wait_clock(clock + 1, offset_ps=CLOCK_PS // 8)
        for signal, _value in signals:
            signal.value = Release()

    # -- observation ----------------------------------------------------------------------------
    def registers(self):
        core = self.core
        return {
            "pc": int(core.obs_pc.value), "w": int(core.obs_w.value),
            "status": int(core.obs_status.value), "bank": int(core.obs_bank.value),
            "fsr": int(core.obs_fsr.value), "intcon": int(core.obs_intcon.value),
            "sp": int(core.obs_sp.value), "int_en": int(core.obs_int_en.value),
            "intreg": int(core.obs_intreg.value),
        }

    @staticmethod
    def model_registers(model):
        return {"pc": model.pc, "w": model.w, "status": model.status, "bank": model.bank,
                "fsr": model.fsr, "intcon": model.intcon, "sp": model.sp(),
                "int_en": model.int_en, "intreg": model.intreg}

    def compare_registers(self, model, where):
        actual = self.registers()
        expected = self.model_registers(model)
        differences = {name: (f"{actual[name]:#x}", f"{expected[name]:#x}")
                       for name in expected if actual[name] != expected[name]}
        if differences:
            raise CoreMismatch(f"{where}: registers differ (rtl, model): {differences}")

    def compare_run_state(self, model, where):
        """core_halted, core_faulted, fault_code, fault PC against the model."""
        dut = self.dut
        actual = (int(dut.core_halted.value), int(dut.core_running.value),
                  int(dut.core_faulted.value), int(dut.fault_code.value))
        expected = (int(model.halted), int(not model.halted), int(model.faulted),
                    model.fault_code)
        if actual != expected:
            raise CoreMismatch(f"{where}: (halted, running, faulted, fault_code) rtl {actual} "
                               f"model {expected}")
        if model.faulted and int(self.dbg.fault_pc.value) != model.fault_pc:
            raise CoreMismatch(f"{where}: fault PC {int(self.dbg.fault_pc.value):#05x}, "
                               f"model {model.fault_pc:#05x}")
        halt_cause = int(self.dbg.halt_cause.value)
        if halt_cause != model.halt_cause:
            raise CoreMismatch(f"{where}: halt cause {HALT_CAUSE_NAMES.get(halt_cause)}, "
                               f"model {HALT_CAUSE_NAMES[model.halt_cause]}")

    def compare_final_state(self, model, where):
        ram = self.read_ram()
        wrong = [f"{address:#05x}: rtl {ram[address]:#04x} model {model.ram[address]:#04x}"
                 for address in range(self.ram_bytes) if ram[address] != model.ram[address]]
        if wrong:
            raise CoreMismatch(f"{where}: {len(wrong)} RAM bytes differ: {wrong[:8]}")
        bad_parity = self.bad_parity_addresses()
        if bad_parity != model.ram_bad_parity:
            raise CoreMismatch(f"{where}: RAM words with bad parity {sorted(bad_parity)}, "
                               f"model {sorted(model.ram_bad_parity)}")
        mmio = int(self.dut.mmio_value.value)
        for index, expected in enumerate(model.mmio):
            actual = (mmio >> (8 * index)) & 0xFF
            if actual != expected:
                raise CoreMismatch(f"{where}: MMIO {SFR_MMIO_FIRST + index} rtl {actual:#04x} "
                                   f"model {expected:#04x}")
        self.compare_registers(model, where)
        self.compare_run_state(model, where)
        self._compare_events(where)

    # -- lockstep -------------------------------------------------------------------------------
    async def run_lockstep(self, model, max_slots=2000, irq_edges=(), name="program",
                           stop_at_self_loop=True, stop_after_retires=None, halt_at=(),
                           single_step=False, check_end=True):
        """Run the core against the model until the model halts (fault, halt request), a
        self loop, stop_after_retires retired instructions or max_slots slots.
        irq_edges: (pin, rise clock, fall clock); halt_at: clocks of halt_req pulses; both in
        model clocks. single_step: the core was resumed by step_req, so it halts after one
        slot. Returns the SlotResults of this call."""
        rises = self.pin_rises(irq_edges)
        for pin, rise_clock in rises:
            model.add_irq_edge(pin, rise_clock)
        irq_driver = cocotb.start_soon(self.drive_irq(irq_edges)) if irq_edges else None
        pending_halts = sorted(halt_at)
        for clock in pending_halts:
            cocotb.start_soon(self.pulse("halt_req", clock))
        results = []
        retires = 0
        while len(results) < max_slots and not model.halted:
            status_before = model.status
            slot = model.step()
            results.append(slot)
            self.slots.append(slot)
            index = len(self.slots) - 1
            where = f"{name}: slot {index} pc {slot.pc:#05x} {disassemble(slot.word)}"
            self.expected_reads += [(slot.first_clock + 3, reg) for reg in slot.mmio_reads]
            self.expected_writes += [(slot.first_clock + 4, reg) for reg in slot.mmio_writes]
            request = next((clock for clock in pending_halts
                            if clock <= slot.first_clock + 3), None)
            if request is not None and slot.kind != "fault":
                pending_halts.remove(request)
                model.halt()
                # (phase 1..4 of the request, clocks to the halted clock)
                self.halt_latencies.append((request - slot.first_clock + 1,
                                            slot.first_clock + 4 - request))
            elif request is not None:
                pending_halts.remove(request)
            if single_step and not model.halted:
                model.halt(HALT_CAUSE_STEP)
            if slot.kind == "retire":
                await self._expect_retire(slot, model, where)
                cover_retire(slot, status_before, model.status)
                retires += 1
            else:
                await self._expect_silent_slot(slot, where)
            if model.halted:
                await self._expect_halted(model, slot, where)
                if slot.kind == "fault":
                    cover.hit("RUN-4", isa_model.FAULT_NAMES[slot.fault_code])
            self._time_slots(where)
            if stop_after_retires is not None and retires >= stop_after_retires:
                break
            mnemonic, operands = decode(slot.word)
            if (stop_at_self_loop and slot.kind == "retire" and mnemonic == "GOTO"
                    and operands["k"] == slot.pc and not slot.interrupt_entry
                    and not pending_halts):
                break
        if irq_driver is not None and not irq_driver.done():
            # Pin changes planned beyond the end of the run are not made, nor are their flags.
            irq_driver.cancel()
            now = self.now_clock()
            unmade = {(rise + 3, 1 << pin) for pin, rise in rises if rise >= now}
            model.irq_flag_sets = [entry for entry in model.irq_flag_sets
                                   if entry not in unmade]
        if check_end:
            if not model.halted:
                # The next fetch times the last slot.
                await self._expect_fetch(len(self.slots), model.clock, model.pc, f"{name} end")
                self._time_slots(f"{name} end")
                await RisingEdge(self.dut.clk)
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if model.halted:
                model.advance_to(self.now_clock())
            self.compare_final_state(model, f"{name} end")
        # Pins whose rising edges were made, their IF sets compared instruction by instruction.
        for pin, rise_clock in rises:
            if rise_clock < self.now_clock():
                cover.hit("IRQ-1", f"pin{pin}")
        return results

    async def _expect_fetch(self, index, clock, address, where):
        """Slot `index` since reset fetched `address` at the edge starting model clock
        `clock`."""
        if len(self.fetch_ps) <= index:
            await self.wait_clock(clock, offset_ps=1)
            await ReadOnly()
        if len(self.fetch_ps) <= index:
            raise CoreMismatch(f"{where}: no fetch (rom_re) at clock {clock}")
        actual_clock = self.clock_of(self.fetch_ps[index])
        if (actual_clock, self.fetch_addr[index]) != (clock, address):
            raise CoreMismatch(f"{where}: fetch of {self.fetch_addr[index]:#05x} at clock "
                               f"{actual_clock}; model: {address:#05x} at clock {clock}")

    async def _expect_retire(self, slot, model, where):
        core = self.core
        q4_clock = slot.first_clock + 3
        await First(RisingEdge(core.obs_retire), RisingEdge(self.dut.core_halted),
                    Timer(CLOCK_PS * 12, unit="ps"))
        await ReadOnly()
        if not core.obs_retire.value:
            raise CoreMismatch(f"{where}: expected a retire in clock {q4_clock}; halted="
                               f"{self.dut.core_halted.value} faulted={self.dut.core_faulted.value}"
                               f" fault_code={self.dut.fault_code.value}")
        if self.now_clock() != q4_clock:
            raise CoreMismatch(f"{where}: retired in clock {self.now_clock()}, model Q4 is "
                               f"clock {q4_clock}")
        if self.dut.core_halted.value:
            raise CoreMismatch(f"{where}: core_halted = 1 in the Q4 clock")
        await self._expect_fetch(len(self.slots) - 1, slot.first_clock, slot.pc, where)
        self._compare_retire(slot, where)
        await FallingEdge(core.obs_retire)
        await ReadOnly()
        self.compare_registers(model, where)

    async def _expect_silent_slot(self, slot, where):
        """A squashed or faulting slot: fetched, no retire in its Q4."""
        await self._expect_fetch(len(self.slots) - 1, slot.first_clock, slot.pc, where)
        await self.wait_clock(slot.first_clock + 3, offset_ps=1)
        await ReadOnly()
        if self.core.obs_retire.value:
            raise CoreMismatch(f"{where}: obs_retire = 1 in a {slot.kind} slot")
        if self.dut.core_halted.value:
            raise CoreMismatch(f"{where}: core_halted = 1 in the Q4 clock of a {slot.kind} slot")
        await RisingEdge(self.dut.clk)

    async def _expect_halted(self, model, slot, where):
        """The clock after the boundary: halted (and faulted) as the model says; no fetch."""
        await self.wait_clock(slot.first_clock + 4, offset_ps=1)
        await ReadOnly()
        self.compare_run_state(model, where)
        self.compare_registers(model, where)
        if len(self.fetch_ps) > len(self.slots):
            raise CoreMismatch(f"{where}: a fetch after the core should have halted")

    def _compare_retire(self, slot, where):
        core = self.core
        retire_pc = int(core.obs_retire_pc.value)
        if retire_pc != slot.pc:
            raise CoreMismatch(f"{where}: obs_retire_pc {retire_pc:#05x}")
        wr_valid = int(core.obs_wr_valid.value)
        if slot.write is None:
            if wr_valid:
                raise CoreMismatch(f"{where}: unexpected write to {int(core.obs_wr_addr.value):#x}")
            return
        if not wr_valid:
            raise CoreMismatch(f"{where}: expected a write {slot.write}, obs_wr_valid = 0")
        is_ram, address, data = slot.write
        actual = (int(core.obs_wr_is_ram.value), int(core.obs_wr_addr.value),
                  int(core.obs_wr_data.value))
        # PCH keeps three bits; the observation may show the byte or its three bits.
        data_ok = actual[2] == data or (address == SFR_PCH and not is_ram
                                        and actual[2] == data & 0x7)
        if actual[0] != int(is_ram) or actual[1] != address or not data_ok:
            raise CoreMismatch(f"{where}: write (is_ram, addr, data) rtl "
                               f"({actual[0]}, {actual[1]:#x}, {actual[2]:#04x}) model "
                               f"({int(is_ram)}, {address:#x}, {data:#04x})")

    def _fetch_span(self, first, last):
        """Clocks from fetch `first` to fetch `last` (both since reset)."""
        return round((self.fetch_ps[last] - self.fetch_ps[first]) / CLOCK_PS)

    def _time_slots(self, where):
        """Clock count of every slot whose successor has been fetched without a halt in
        between (Q1 to Q1), and of every faulting slot (Q1 to the halted clock)."""
        while self.timed < len(self.slots):
            slot = self.slots[self.timed]
            if slot.kind == "fault":
                # Fetched in its Q1 clock, running in Q4, halted in the clock after Q4: all
                # three checked by the lockstep before the slot is timed.
                clocks = 4
            elif self.timed + 1 < len(self.fetch_ps) and self.timed + 1 < len(self.slots):
                following = self.slots[self.timed + 1]
                if following.first_clock != slot.first_clock + 4:
                    self.timed += 1  # a halt in between: not a duration
                    continue
                clocks = self._fetch_span(self.timed, self.timed + 1)
            elif self.timed + 1 == len(self.slots) and self.timed + 1 < len(self.fetch_ps):
                clocks = self._fetch_span(self.timed, self.timed + 1)
            else:
                return
            TIMING_BY_CLASS.setdefault(slot_class(slot), []).append(clocks)
            if clocks != 4:
                raise CoreMismatch(f"{where}: slot at {slot.pc:#05x} ({slot_class(slot)}) took "
                                   f"{clocks} clocks")
            self.timed += 1

    def _compare_events(self, where):
        actual_reads = sorted((self.clock_of(ps), reg) for ps, reg in self.read_events)
        actual_writes = sorted((self.clock_of(ps), reg) for ps, reg in self.write_events)
        if actual_reads != sorted(self.expected_reads):
            raise CoreMismatch(f"{where}: MMIO read events (clock, register) rtl "
                               f"{actual_reads} model {sorted(self.expected_reads)}")
        if actual_writes != sorted(self.expected_writes):
            raise CoreMismatch(f"{where}: MMIO write events (clock, register) rtl "
                               f"{actual_writes} model {sorted(self.expected_writes)}")

    # -- run control from the test --------------------------------------------------------------
    async def resume(self, model, request, clock):
        """run_req or step_req in model clock `clock`; the core's next Q1 is clock + 1."""
        await self.pulse(request, clock)
        model.resume(clock + 1)

    async def core_reset(self, model, clock, where):
        """reset_req in model clock `clock`: the slot in flight is abandoned without effect;
        from the next clock the registers are at reset values and the core is halted."""
        await self.pulse("reset_req", clock)
        await ReadOnly()
        # The abandoned slot was fetched but has no place in the model's slot list.
        del self.fetch_ps[len(self.slots):]
        del self.fetch_addr[len(self.slots):]
        model.reset()
        model.advance_to(clock + 1)
        self.compare_final_state(model, where)


STATUS_SFR = 0x11
COVERED_FLAGS = {"C": 0, "DC": 1, "Z": 2, "N": 3, "OV": 4, "DE": 5}  # STATUS bits


def cover_retire(slot, status_before, status_after):
    """Cover point ISA-1 of a retired instruction that matched the model: its mnemonic (with
    d), and each flag it set or cleared (STATUS as its destination aside)."""
    mnemonic, operands = decode(slot.word)
    cover.hit("ISA-1", f"{mnemonic}_d{operands['d']}" if "d" in operands else mnemonic)
    if slot.write and not slot.write[0] and slot.write[1] == STATUS_SFR:
        return
    for flag, bit in COVERED_FLAGS.items():
        before, after = status_before >> bit & 1, status_after >> bit & 1
        if before != after:
            cover.hit("ISA-1", f"{flag}_{'set' if after else 'cleared'}")
