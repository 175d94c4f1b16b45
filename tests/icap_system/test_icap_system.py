"""System bench: overseer_icap's irq outputs on the sequencer's irq pins. The sequencer's
interrupt routine serves each pending channel as the Debounced input capture chapter
recommends (acknowledge; CAP_LEVEL, CAP_LO_n, CAP_HI_n, OVERRUN; clear its own OVERRUN
bit: writing back the whole byte read would clear another channel's flag), every
access through mmio_bridge, and stores a record per capture in RAM. The bench drives
bouncing pins, records the block's register-port strobes and irq, replays both into the
model of tests/model/icap_model.py, and reads the records back through the host
protocol (REG_READ). The start time of the program is not assumed: the bench waits for
the program's last configuration write on the port."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, First, ReadOnly, Timer, ValueChange
from cocotbext.uart import UartSink, UartSource

from icap.icap_env import reset_before_clock
from icap.icap_stimulus import bounce_runs, merge_runs
from model import frame_model as fm
from model import icap_model as im
from model.assembler import assemble

CLK_PERIOD = 27128  # ps
BAUD_DIV = 20
RESET_CLOCKS = 10
RELEASE_CLOCKS = 2  # rst_n release to the block's first clock out of reset
RECORD_BASE = 0x40
RECORD_BYTES = 5  # channel, CAP_LEVEL, CAP_LO_n, CAP_HI_n, OVERRUN
PRESCALE = 1
DEBOUNCE = 3
EVENTS_PER_CHANNEL = 5
READY_MARKER = 0xA5


def now_ps():
    return int(round(get_sim_time("ps")))


def program(channels):
    """Configuration through the bridge, then an idle loop; the interrupt routine serves
    each channel whose IF is set. Registers: SFR numbers with BANK = 16, so that INDF
    reaches RAM 0..255 through FSR."""
    serve_calls = "\n".join(f"        BTFSC   INTCON, {n}\n        CALL    serve{n}"
                            for n in range(channels))
    serves = "\n".join(f"""
serve{n}: BCF     INTCON, {n}
        MOVLW   {n}
        MOVWF   INDF
        INCF    FSR, F
        MOVLW   {1 << n}
        MOVWF   WDATA
        MOVLW   {im.REG_PENDING}
        CALL    bwrite
        MOVLW   {im.REG_CAP_LEVEL}
        CALL    bstore
        MOVLW   {im.cap_lo_addr(n)}
        CALL    bstore
        MOVLW   {im.cap_hi_addr(n)}
        CALL    bstore
        MOVLW   {im.REG_OVERRUN}
        CALL    bstore
        ANDLW   {1 << n}
        MOVWF   WDATA
        MOVLW   {im.REG_OVERRUN}
        GOTO    bwrite""" for n in range(channels))
    configuration = [(im.REG_PRESCALE_LO, PRESCALE)]
    for n in range(channels):
        configuration += [(im.debounce_addr(n), DEBOUNCE),
                          (im.config_addr(n), im.ENABLE | im.EDGE_BOTH)]
    configuration.append((im.REG_MASK, (1 << channels) - 1))
    configure = "\n".join(f"        MOVLW   {data}\n        MOVWF   WDATA\n"
                          f"        MOVLW   {addr}\n        CALL    bwrite"
                          for addr, data in configuration)
    return f"""
INDF    EQU     16
STATUS  EQU     17
INTCON  EQU     18
FSR     EQU     21
READY   EQU     23
ADDR    EQU     28
WDATA   EQU     29
CMD     EQU     30
RDATA   EQU     31
        GOTO    main
        ORG     8
{serve_calls}
        RETFIE
{serves}
; W = register address, WDATA set: one WRITE command, wait for DONE
bwrite: MOVWF   ADDR
        MOVLW   1
        MOVWF   CMD
wwait:  BTFSS   CMD, 7
        GOTO    wwait
        RETURN
; W = register address: one READ command; the byte goes to RAM[FSR++] and stays in W
bstore: MOVWF   ADDR
        MOVLW   2
        MOVWF   CMD
rwait:  BTFSS   CMD, 7
        GOTO    rwait
        MOVF    RDATA, W
        MOVWF   INDF
        INCF    FSR, F
        RETURN
main:   MOVLB   16
        MOVLW   {RECORD_BASE}
        MOVWF   FSR
{configure}
        MOVLW   {(0xF << 4) & 0xFF}
        MOVWF   INTCON
        BSF     STATUS, 7
        MOVLW   {READY_MARKER}
        MOVWF   READY
idle:   GOTO    idle
"""


class SystemBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.channels = len(dut.cap_in)
        self.bit_ps = 16 * BAUD_DIV * CLK_PERIOD
        self.first_rise = None
        self.strobes = {}  # clock -> (Access, design rdata)
        self.irq_changes = []  # (clock, value)
        self.pins_at = []  # (first clock, pins vector), in order
        self.configured = Event()
        self.seq = 0
        self.rx_buffer = bytearray()

    def clock_of(self, time):
        offset = time - self.first_rise
        assert offset % CLK_PERIOD == 0, f"change off a clock edge at {time} ps"
        return offset // CLK_PERIOD

    def now_clock(self):
        """The clock in progress (the bench acts at falling edges)."""
        return (now_ps() - self.first_rise) // CLK_PERIOD

    async def start(self, words):
        dut = self.dut
        dut.cap_in.value = 0
        dut.boot_halt.value = 0
        dut.host_txd.value = 1
        for address, word in enumerate(words):
            dut.u_seq.prog_mem[address].value = word
        start = await reset_before_clock(dut.rst_n)
        Clock(dut.clk, CLK_PERIOD, unit="ps", impl="gpi").start(start_high=False)
        self.first_rise = start + CLK_PERIOD // 2
        baud = 1e12 / self.bit_ps
        self.source = UartSource(dut.host_txd, baud=baud)
        self.sink = UartSink(dut.uart_txd, baud=baud)
        self.source.log.setLevel(logging.WARNING)
        self.sink.log.setLevel(logging.WARNING)
        for signal in (dut.icap_write, dut.icap_read):
            cocotb.start_soon(self._strobe_monitor(signal))
        cocotb.start_soon(self._irq_monitor())
        self.pins_at.append((0, 0))
        # At the falling edge of clock RESET_CLOCKS: release.
        await Timer(CLK_PERIOD + RESET_CLOCKS * CLK_PERIOD, unit="ps")
        dut.rst_n.value = 1
        self.model_start = self.now_clock() + RELEASE_CLOCKS

    async def _strobe_monitor(self, signal):
        dut = self.dut
        while True:
            await ValueChange(signal)
            if not int(signal.value):
                continue
            rose = now_ps()
            await ReadOnly()
            write = int(dut.icap_write.value)
            access = im.Access(int(dut.icap_addr.value), bool(write),
                               int(dut.icap_wdata.value))
            clock = self.clock_of(rose)
            self.strobes[clock] = (access, int(dut.icap_rdata.value))
            await ValueChange(signal)
            assert now_ps() - rose == CLK_PERIOD, f"strobe of clock {clock} not one clock"
            if write and access.addr == im.REG_MASK:
                self.configured.set()

    async def _irq_monitor(self):
        while True:
            await ValueChange(self.dut.irq)
            self.irq_changes.append((self.clock_of(now_ps()), int(self.dut.irq.value)))

    async def play(self, segments):
        for vector, clocks in segments:
            self.dut.cap_in.value = vector
            self.pins_at.append((self.now_clock(), vector))
            await Timer(clocks * CLK_PERIOD, unit="ps")

    # -- host protocol ---------------------------------------------------------------------
    async def reg_read(self, address, count):
        self.seq = (self.seq + 1) & 0xFF
        await self.source.write(fm.request(fm.CmdRegRead, self.seq,
                                           fm.reg_read_payload(address, count)))
        await self.source.wait()
        deadline = now_ps() + (8 + count) * 10 * self.bit_ps * 3
        while True:
            self.rx_buffer.extend(self.sink.read_nowait())
            responses, garbage = fm.split_responses(self.rx_buffer)
            assert not garbage, f"bytes outside a response: {garbage.hex()}"
            if responses:
                response = responses[0]
                assert (response.status, response.seq) == (fm.StatusAck, self.seq), (
                    f"REG_READ {address:#06x}: {response}")
                assert len(response.payload) == count
                return bytes(response.payload)
            remaining = deadline - now_ps()
            assert remaining > 0, f"no response to REG_READ {address:#06x}"
            await self.sink.wait(timeout=remaining, timeout_unit="ps")

    async def read_ram(self, first, count):
        data = b""
        while len(data) < count:
            chunk = min(fm.RegReadMaxCount, count - len(data))
            data += await self.reg_read(first + len(data), chunk)
        return data

    # -- replay ----------------------------------------------------------------------------
    def replay(self, until):
        """The model over clocks model_start..until-1 with the recorded pins and strobes.
        Returns (model, irq changes, expected records from the model's read data)."""
        model = im.IcapModel(self.channels)
        pins_index = 0
        pins = 0
        irq_changes = []
        records = []
        for clock in range(self.model_start, until):
            while pins_index < len(self.pins_at) and self.pins_at[pins_index][0] <= clock:
                pins = self.pins_at[pins_index][1]
                pins_index += 1
            # The synchronizers sample the pins of each clock at its ending edge.
            strobe = self.strobes.get(clock)
            access = strobe[0] if strobe else None
            irq, rdata = model.clock(pins, access)
            if not irq_changes or irq_changes[-1][1] != irq:
                irq_changes.append((clock, irq))
            if access is None:
                continue
            assert access.write or rdata == strobe[1], (
                f"clock {clock}: read of {access.addr:#04x} gave {strobe[1]:#04x}, "
                f"model {rdata:#04x}")
            if access.write and access.addr == im.REG_PENDING:
                records.append([access.data.bit_length() - 1])
            elif not access.write and records and len(records[-1]) < RECORD_BYTES:
                records[-1].append(rdata)
        return model, irq_changes, records


def pin_schedule(rng, channels):
    """A clean change on every channel in the same clock; then per channel bursts of
    bounce, each ending at the other level, with a quiet gap after each; on channel 1 two
    clean changes 40 clocks apart, the second an overrun."""
    per_channel = []
    for channel in range(channels):
        runs = [(0, 200), (1, 1500)]
        level = 1
        for event in range(EVENTS_PER_CHANNEL):
            runs += bounce_runs(rng, level, DEBOUNCE, PRESCALE, level ^ 1)
            level ^= 1
            runs.append((level, rng.randrange(1500, 2600)))
            if channel == 1 and event == 1:
                runs += [(level ^ 1, 40), (level, 1500)]
        per_channel.append(runs)
    return merge_runs(per_channel)


@cocotb.test()
async def captures_through_the_sequencer(dut):
    """Every capture is stored by the sequencer's interrupt routine as the model reads it,
    and the records are the model's captures, each once, with the overrun flagged."""
    bench = SystemBench(dut, cocotb.RANDOM_SEED)
    await bench.start(assemble(program(bench.channels)))
    configured = bench.configured.wait()
    timeout = Timer(200_000 * CLK_PERIOD, unit="ps")
    assert await First(configured, timeout) is not timeout, "the program never set MASK"
    await Timer(200 * CLK_PERIOD + CLK_PERIOD // 2, unit="ps")
    assert (now_ps() - bench.first_rise) % CLK_PERIOD == CLK_PERIOD // 2
    await bench.play(pin_schedule(bench.rng, bench.channels))
    await Timer(3000 * CLK_PERIOD, unit="ps")
    end = bench.now_clock()
    assert not int(dut.core_faulted.value), "the sequencer faulted"

    model, irq_changes, expected = bench.replay(end)
    before = [value for clock, value in bench.irq_changes if clock <= bench.model_start]
    assert not before or before[-1] == 0, "irq not 0 out of reset"
    observed = [change for change in bench.irq_changes if bench.model_start < change[0] < end]
    assert observed == irq_changes[1:], (
        f"irq changes: design {observed[:10]}, model {irq_changes[1:11]}")

    fsr = (await bench.reg_read(fm.DbgRegBase + fm.DbgRegFsr, 1))[0]
    stored = await bench.read_ram(RECORD_BASE, fsr - RECORD_BASE)
    records = [list(stored[index:index + RECORD_BYTES])
               for index in range(0, len(stored), RECORD_BYTES)]
    assert records == expected, f"RAM records {records}, model's reads {expected}"

    # The records against the model's captures: each capture once, in order per channel.
    captures = {channel: [(capture.time, capture.level) for capture in model.captures
                          if capture.channel == channel] for channel in range(bench.channels)}
    stored_captures = {channel: [] for channel in range(bench.channels)}
    overruns = []
    for channel, cap_level, low, high, overrun in records:
        stored_captures[channel].append((high << 8 | low, cap_level >> channel & 1))
        if overrun >> channel & 1:
            overruns.append(channel)
    assert stored_captures == captures, f"stored {stored_captures}, model {captures}"
    events = EVENTS_PER_CHANNEL + 1
    assert [len(captures[channel]) for channel in range(bench.channels)] == [
        events + (channel == 1) for channel in range(bench.channels)]
    assert overruns == ([1] if bench.channels > 1 else []), f"overruns stored on {overruns}"
    dut._log.info(f"system: {len(records)} captures stored by the interrupt routine, "
                  f"{len(bench.strobes)} register-port strobes, overruns on {overruns}")
