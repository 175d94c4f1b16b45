"""Top-level test environment for tb_overseer_seq: clock, reset, UART models on the
host lines, the program-memory model, state read-back and a frame model that gives
the expected response of every request."""

import logging
import os
import random

import cocotb
from lib import cover
from model import frame_model as fm
from model.assembler import assemble_with_symbols
from model.isa_model import FAULT_NAMES, HALT_CAUSE_NAMES, RAM_WORD_WIDTH, ram_word
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge, Timer, ValueChange
from cocotbext.uart import UartSink, UartSource

CLOCK_PS = 27126  # 36.864 MHz
CLOCK_HALF_PS = CLOCK_PS // 2
RESPONSE_SLACK_BITS = 80  # idle gap, timeout and processing before a response starts


def clock_index(time_ps):
    """Index of the clock period that contains time_ps (edges at multiples of CLOCK_PS)."""
    return int(time_ps // CLOCK_PS)


def now_ps():
    return int(round(get_sim_time("ps")))


def check_rom_timing(dut):
    """tb_overseer_seq takes its program-memory timing at run time (plusarg ROM_SYNC_READ,
    passed by tests/run.py; set by an initial block, so read after time 0): it must be the
    bench's."""
    if "BENCH_ROM_SYNC_READ" in os.environ and dut._name == "tb_overseer_seq":
        expected = int(os.environ["BENCH_ROM_SYNC_READ"])
        assert int(dut.rom_sync_read.value) == expected, (
            f"harness ROM_SYNC_READ {int(dut.rom_sync_read.value)}, the bench's {expected}")


class TopEnv:
    # The sequencer instance whose internals the direct views read, below the harness.
    TOP_PATH = "u_top"

    def __init__(self, dut, ram_banks=2, baud_div=20, seed=1):
        self.dut = dut
        self.ram_banks = ram_banks
        self.baud_div = baud_div
        self.bit_ps = 16 * baud_div * CLOCK_PS
        # The UART models run at the rate the simulated clock implies.
        self.baud = 1e12 / self.bit_ps
        self.rng = random.Random(seed)
        self.model = fm.BlockModel(ram_banks, boot_halt=True)
        self.seq = 0
        self.rx_buffer = bytearray()
        self.pending = []
        self.garbage = bytearray()
        self.source = None
        self.sink = None

    @property
    def top(self):
        handle = self.dut
        for name in self.TOP_PATH.split("."):
            handle = getattr(handle, name)
        return handle

    # --- bring-up -----------------------------------------------------------
    async def start(self, boot_halt=1):
        dut = self.dut
        dut.line_glitch.value = 0
        dut.irq.value = 0
        dut.field_wr_addr.value = 0
        dut.field_wr_data.value = 0
        dut.field_wr_strobe.value = 0
        dut.boot_halt.value = boot_halt
        self.model.boot_halt = bool(boot_halt)
        dut.host_txd.value = 1
        # Reset low from time 0, then a real falling edge on the pin: the reset synchronizer
        # asserts asynchronously on it, so reset is on before the first clock edge whatever
        # the initial state of its flops.
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        check_rom_timing(dut)
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        # First rising edge half a period in, after the reset pin is low: no flop or
        # checker sees a clock before reset.
        Clock(dut.clk, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
        self.source = UartSource(dut.host_txd, baud=self.baud)
        self.sink = UartSink(dut.uart_txd, baud=self.baud)
        # One log line per UART byte would dominate the run time.
        self.source.log.setLevel(logging.WARNING)
        self.sink.log.setLevel(logging.WARNING)
        await self.pin_reset()

    async def pin_reset(self, clocks=10, sync_memories=True):
        """Reset pin pulse; the model forgets everything the reset clears (the RAM
        initialization leaves every byte 0 with good parity)."""
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, clocks)
        self.dut.rst_n.value = 1
        # The RAM initialization ends before the direct views of the RAM are compared; the
        # receiver detects a start only after a baud tick that saw the line high: the host
        # waits a little after reset before it sends.
        await ClockCycles(self.dut.clk, self.ram_banks * fm.RamBankRows + 10)
        await self.idle_bits(2)
        self.model.pin_reset()
        if sync_memories:
            self.sync_model_memories()

    async def pin_reset_keep_model(self):
        """Reset pin pulse in operation: program memory must keep its contents, the RAM is
        cleared by the initialization."""
        await self.pin_reset(sync_memories=False)

    def sync_model_memories(self):
        """Program memory is outside the block and starts random: the model takes its
        contents once, so later checks compare every word. The RAM needs no copy: after
        the initialization the model knows it."""
        self.model.prog = self.prog_contents()

    # --- direct views of the memories and pins ---------------------------------
    def ram_words(self):
        """Every 9-bit RAM word {parity, byte}."""
        bits = self.top.u_core.u_data_ram.storage.value.to_unsigned()
        mask = (1 << RAM_WORD_WIDTH) - 1
        return [(bits >> (RAM_WORD_WIDTH * word)) & mask
                for word in range(self.ram_banks * fm.RamBankRows)]

    def ram_contents(self):
        return [word & 0xFF for word in self.ram_words()]

    def ram_bad_parity(self):
        return {address for address, word in enumerate(self.ram_words())
                if word != ram_word(word & 0xFF)}

    def deposit_ram(self, address, value):
        """Change one RAM byte behind the host's back, with good parity (core halted)."""
        deposit_ram_word(self.top, address, value)

    def prog_contents(self):
        return [int(self.dut.prog_mem[index].value) for index in range(fm.PROG_WORDS)]

    def load_program(self, words, base=0):
        """Write the program-memory model directly (the core must be halted)."""
        for offset, word in enumerate(words):
            self.dut.prog_mem[base + offset].value = word
            self.model.prog[base + offset] = word

    def fill_program_idle(self):
        """Every word a jump to itself: the model can follow RUN, STEP and HALT anywhere."""
        self.load_program([fm.goto(address) for address in range(fm.PROG_WORDS)])

    def mmio_pins(self):
        value = self.dut.mmio_value.value.to_unsigned()
        return [(value >> (8 * index)) & 0xFF for index in range(fm.MmioCount)]

    # --- frames -----------------------------------------------------------------
    def next_seq(self):
        self.seq = (self.seq + 1) & 0xFF
        return self.seq

    async def send(self, frame):
        await self.source.write(frame)
        await self.source.wait()

    def response_timeout_ps(self, payload_bytes=fm.MaxResponsePayload):
        return (6 + payload_bytes + RESPONSE_SLACK_BITS // 10 + 1) * 10 * self.bit_ps

    async def receive(self, timeout_ps=None):
        """Next response frame from the block, or None when none completes in time."""
        if timeout_ps is None:
            timeout_ps = self.response_timeout_ps()
        deadline = now_ps() + int(timeout_ps)
        while True:
            self.rx_buffer.extend(self.sink.read_nowait())
            responses, garbage = fm.split_responses(self.rx_buffer)
            self.garbage.extend(garbage)
            assert not garbage, f"bytes outside a response frame: {garbage.hex()}"
            self.pending.extend(responses)
            if self.pending:
                response = self.pending.pop(0)
                if response.status in fm.STATUS_NAMES and response.status != fm.StatusAck:
                    cover.hit("FRM-1", fm.STATUS_NAMES[response.status])
                return response
            remaining = deadline - now_ps()
            if remaining <= 0:
                return None
            await self.sink.wait(timeout=remaining, timeout_unit="ps")

    async def response_start(self, timeout_ps):
        """Time of the next start bit on uart_txd (the first byte of a response), or None."""
        line = self.dut.uart_txd
        if int(line.value) == 0:
            raise AssertionError("uart_txd is already low: a response is under way")
        edge = FallingEdge(line)
        fired = await First(edge, Timer(int(timeout_ps), unit="ps"))
        return now_ps() if fired is edge else None

    async def expect_silence(self, bits=RESPONSE_SLACK_BITS + 40):
        """No response within the given number of bit times."""
        response = await self.receive(bits * self.bit_ps)
        assert response is None, f"unexpected response {response}"

    async def transact(self, frame, timeout_ps=None):
        await self.send(frame)
        return await self.receive(timeout_ps)

    async def command(self, command, payload=b"", expect=None, mmio_lost=False,
                      follow_run=True, **frame_args):
        """Send one request with the next SEQ; check the response against the model."""
        frame = fm.request(command, self.next_seq(), payload, **frame_args)
        return await self.frame(frame, expect=expect, mmio_lost=mmio_lost,
                                follow_run=follow_run)

    async def frame(self, frame, expect=None, mmio_lost=False, follow_run=True):
        """follow_run=False: the model only starts the core on a RUN (the frame model's
        follow_run() follows the program)."""
        state = "halted" if self.model.halted else "running"
        last = self.model.last_ack
        repeated = last is not None and last[:2] == (frame[2], fm.frame_crc(frame))
        expected = self.model.execute(frame, mmio_lost=mmio_lost, follow_run=follow_run)
        actual = await self.transact(frame)
        assert fm.response_matches(expected, actual), (
            f"request {frame.hex()}: expected {expected}, got {actual}")
        if expect is not None:
            assert expected.status == expect, (
                f"test expects status {expect:#x}, model gives {expected}")
        if expected.status == fm.StatusAck and frame[1] in fm.COMMAND_NAMES:
            name = fm.COMMAND_NAMES[frame[1]]
            if repeated and frame[1] not in fm.READ_COMMANDS:
                cover.hit("FRM-3", name)  # the stored response resent, not executed again
            elif state == "halted" or frame[1] in cover.RUNNING_COMMANDS:
                cover.hit("CMD-1", f"{name}_{state}")
            if frame[1] == fm.CmdStatus:
                cover.hit("HC-1", HALT_CAUSE_NAMES[expected.payload[-1]])
        return actual

    # --- state read-back ------------------------------------------------------
    async def check_state(self, registers=True, stack=True):
        """Every byte of RAM, program memory and MMIO, and every core register, as modelled:
        the memories and pins directly, the registers through the core's observation points
        and (with registers) through REG_READ (the stack entries too, with stack) and
        STATUS."""
        ram = self.ram_contents()
        for address, (modelled, actual) in enumerate(zip(self.model.ram, ram)):
            assert modelled is None or modelled == actual, (
                f"RAM[{address:#05x}] = {actual:#04x}, model {modelled:#04x}")
        bad_parity = self.ram_bad_parity()
        assert bad_parity == self.model.ram_bad_parity, (
            f"RAM words with bad parity {sorted(bad_parity)}, "
            f"model {sorted(self.model.ram_bad_parity)}")
        prog = self.prog_contents()
        for address, (modelled, actual) in enumerate(zip(self.model.prog, prog)):
            assert modelled is None or modelled == actual, (
                f"program word {address:#05x} = {actual:#06x}, model {modelled:#06x}")
        assert self.mmio_pins() == self.model.mmio, (
            f"MMIO pins {self.mmio_pins()} model {self.model.mmio}")
        self.check_status_pins()
        # A running core is always in a jump to itself here: its registers hold still.
        self.check_observation_points()
        if registers:
            # W .. the parity arm (halt cause included) in one read.
            await self.command(fm.CmdRegRead, fm.reg_read_payload(
                fm.DbgRegBase, fm.DbgRegParityInject + 1), expect=fm.StatusAck)
            if stack:
                await self.command(fm.CmdRegRead, fm.reg_read_payload(
                    fm.DbgRegBase + fm.DbgRegStackFirst, 16), expect=fm.StatusAck)
            await self.command(fm.CmdStatus, expect=fm.StatusAck)

    def check_status_pins(self):
        dut = self.dut
        model = self.model
        pins = (int(dut.core_running.value), int(dut.core_halted.value),
                int(dut.core_faulted.value), int(dut.fault_code.value))
        modelled = (int(not model.halted), int(model.halted), int(model.faulted),
                    model.core.fault_code)
        assert pins == modelled, f"running/halted/faulted/fault_code {pins}, model {modelled}"
        if model.faulted:
            fault_pc = int(self.top.dbg.fault_pc.value)
            assert fault_pc == model.core.fault_pc, (
                f"fault PC {fault_pc:#05x}, model {model.core.fault_pc:#05x}")
            cover.hit("RUN-4", FAULT_NAMES[model.core.fault_code])

    def check_observation_points(self):
        """The architectural registers of the halted core, straight from seq_core."""
        core = self.top.u_core
        modelled = self.model.core
        for name, value in (("obs_pc", modelled.pc), ("obs_w", modelled.w),
                            ("obs_status", modelled.status), ("obs_bank", modelled.bank),
                            ("obs_fsr", modelled.fsr), ("obs_intcon", modelled.intcon),
                            ("obs_sp", modelled.sp), ("obs_int_en", modelled.int_en),
                            ("obs_intreg", modelled.intreg)):
            actual = int(getattr(core, name).value)
            assert actual == value, f"{name} = {actual:#x}, model {value:#x}"

    # --- raw line control, for bad characters ----------------------------------
    async def send_raw_character(self, data, stop_bit=1):
        """One 8N1 character with a chosen stop bit level, driven directly on the line."""
        await self.source.wait()
        line = self.dut.host_txd
        levels = [0] + [(data >> bit) & 1 for bit in range(8)] + [stop_bit]
        for level in levels:
            line.value = level
            await Timer(self.bit_ps, unit="ps")
        line.value = 1

    async def send_spaced(self, data, gap_bits):
        """Bytes with gap_bits idle bit times before each one after the first: start bit to
        start bit, and so beat to beat, is 10 + gap_bits bit times."""
        for index, byte in enumerate(bytes(data)):
            if index:
                await self.idle_bits(gap_bits)
            await self.send_raw_character(byte)

    async def send_break(self, bits=24):
        await self.source.wait()
        self.dut.host_txd.value = 0
        await Timer(int(bits * self.bit_ps), unit="ps")
        self.dut.host_txd.value = 1

    async def idle_bits(self, bits):
        await Timer(int(round(bits * self.bit_ps)), unit="ps")


def deposit_ram_word(top, address, value):
    """One RAM byte of the overseer_seq_top instance top, with good parity, by a deposit."""
    storage = top.u_core.u_data_ram.storage
    bits = storage.value.to_unsigned()
    shift = RAM_WORD_WIDTH * address
    mask = (1 << RAM_WORD_WIDTH) - 1
    storage.value = (bits & ~(mask << shift)) | (ram_word(value) << shift)


class EventCounter:
    """Pulses on each bit of an event vector (mmio_write_event, mmio_read_event) while
    started: counts per bit, and every pulse's width in clocks."""

    def __init__(self, signal, width):
        self.signal = signal
        self.counts = [0] * width
        self.widths = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._watch())

    def stop(self):
        self.task.cancel()

    async def _watch(self):
        previous = int(self.signal.value)
        rise_ps = {}
        while True:
            await ValueChange(self.signal)
            value = int(self.signal.value)
            for bit in range(len(self.counts)):
                was, now = previous >> bit & 1, value >> bit & 1
                if now and not was:
                    self.counts[bit] += 1
                    rise_ps[bit] = now_ps()
                elif was and not now:
                    self.widths.append(round((now_ps() - rise_ps.pop(bit)) / CLOCK_PS))
            previous = value


def load_source(env, text):
    """Assemble text and place the words it defines (other words stay as they are)."""
    words, symbols, used = assemble_with_symbols(text)
    for address in sorted(used):
        env.load_program([words[address]], base=address)
    return symbols


async def set_pc(env, address):
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(
        fm.debug_register(fm.DbgRegPch), address >> 8), expect=fm.StatusAck)
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(
        fm.debug_register(fm.DbgRegPcl), address & 0xFF), expect=fm.StatusAck)


async def poke(env, address, value):
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(address, value), expect=fm.StatusAck)


async def pulse_irq(env, line):
    """A pulse on one IRQ pin, long enough for the synchronizer and the edge detector."""
    env.dut.irq.value = 1 << line
    await ClockCycles(env.dut.clk, 8)
    env.dut.irq.value = 0
    await ClockCycles(env.dut.clk, 8)


async def clock_edges_until(dut, signal, value=1, limit=1000):
    """Clocks (sampled mid-period) until signal reads value; None if it never does."""
    for count in range(limit):
        await FallingEdge(dut.clk)
        if int(signal.value) == value:
            return count
    return None


async def rising(signal):
    await RisingEdge(signal)
    return now_ps()
