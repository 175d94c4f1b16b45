"""System bench: overseer_icap's irq outputs on the sequencer's irq pins. The sequencer's
interrupt routine serves each pending channel as the Debounced input capture chapter
recommends (acknowledge; CAP_LEVEL, CAP_LO_n, CAP_HI_n, OVERRUN; clear its own OVERRUN
bit: writing back the whole byte read would clear another channel's flag), every
access through mmio_bridge, and stores a record per capture in RAM. In the second test
event_irq drives irq pin 3 and the routine of tests/cases/icap_fifo.asm drains the event
FIFO into RAM. The bench drives bouncing pins, records the block's register-port strobes,
irq and event_irq, replays them into the model of tests/model/icap_model.py, and reads
the records back through the host protocol (REG_READ). The start time of the program is
not assumed: the bench waits for the program's last configuration write on the port."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, First, Timer, ValueChange
from cocotbext.uart import UartSink, UartSource

from icap.icap_stimulus import bounce_runs, merge_runs
from lib.regport_env import reset_before_clock
from model import frame_model as fm
from model import icap_model as im
from system.system_harness import CASES, load_program, program_image, watch_port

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
EVENT_DEPTH = int(os.environ.get("BENCH_EVENT_DEPTH", im.EVENT_DEPTH_DEFAULT))
# The event FIFO program (tests/cases/icap_fifo.asm) and its pins.
FIFO_CASE = CASES / "icap_fifo.asm"
FIFO_RECORDS = 0x08  # first RAM byte of the records; FSR runs up to 0xFF
FIFO_ENTRY_BYTES = 5  # EVENT_0, EVENT_1..EVENT_4
FIFO_MARKER_BYTES = 2  # the empty read's 0x00, EVENT_LOST
BURSTS = 6  # every channel changes in one clock, BURST_GAP clocks apart
BURST_GAP = 20


def now_ps():
    return int(round(get_sim_time("ps")))


def program(channels):
    """Configuration through the bridge, then an idle loop; the interrupt routine serves
    each channel whose IF is set. Registers: SFR numbers with BANK = 16, so that INDF
    reaches RAM 0..255 through FSR. The bridge's registers and its read and write
    routines come from tests/cases/bridge_access.asm."""
    serve_calls = "\n".join(f"        BTFSC   INTCON, {n}\n        CALL    serve{n}"
                            for n in range(channels))
    serves = "\n".join(f"""
serve{n}: BCF     INTCON, {n}
        MOVLW   {n}
        MOVWF   INDF
        INCF    FSR, F
        MOVLW   {im.REG_PENDING}
        MOVWF   ADDR
        MOVLW   {1 << n}
        CALL    write
        MOVLW   {im.REG_CAP_LEVEL}
        CALL    bstore
        MOVLW   {im.cap_lo_addr(n)}
        CALL    bstore
        MOVLW   {im.cap_hi_addr(n)}
        CALL    bstore
        MOVLW   {im.REG_OVERRUN}
        CALL    bstore
        ANDLW   {1 << n}        ; ADDR still OVERRUN: write back bit {n} only
        GOTO    write""" for n in range(channels))
    configuration = [(im.REG_PRESCALE_LO, PRESCALE)]
    for n in range(channels):
        configuration += [(im.debounce_addr(n), DEBOUNCE),
                          (im.config_addr(n), im.ENABLE | im.EDGE_BOTH)]
    configuration.append((im.REG_MASK, (1 << channels) - 1))
    configure = "\n".join(f"        MOVLW   {addr}\n        MOVWF   ADDR\n"
                          f"        MOVLW   {data}\n        CALL    write"
                          for addr, data in configuration)
    return f"""
INDF    EQU     16
STATUS  EQU     17
INTCON  EQU     18
FSR     EQU     21
READY   EQU     23
        GOTO    main
        ORG     8
{serve_calls}
        RETFIE
{serves}
; W = register address: one READ; the byte goes to RAM[FSR++] and stays in W
bstore: CALL    read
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
        INCLUDE "bridge_access.asm"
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
        self.event_irq_changes = []
        self.last_config_addr = im.REG_MASK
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

    async def start(self, image, event_irq_on_pin3=False):
        dut = self.dut
        dut.cap_in.value = 0
        dut.event_irq_on_pin3.value = int(event_irq_on_pin3)
        dut.boot_halt.value = 0
        dut.host_txd.value = 1
        load_program(dut, image)
        start = await reset_before_clock(dut.rst_n)
        Clock(dut.clk, CLK_PERIOD, unit="ps", impl="gpi").start(start_high=False)
        self.first_rise = start + CLK_PERIOD // 2
        baud = 1e12 / self.bit_ps
        self.source = UartSource(dut.host_txd, baud=baud)
        self.sink = UartSink(dut.uart_txd, baud=baud)
        self.source.log.setLevel(logging.WARNING)
        self.sink.log.setLevel(logging.WARNING)
        for write in (True, False):
            cocotb.start_soon(watch_port(dut, "icap", self._port_access, write))
        cocotb.start_soon(self._irq_monitor(dut.irq, self.irq_changes))
        cocotb.start_soon(self._irq_monitor(dut.event_irq, self.event_irq_changes))
        self.pins_at.append((0, 0))
        # At the falling edge of clock RESET_CLOCKS: release.
        await Timer(CLK_PERIOD + RESET_CLOCKS * CLK_PERIOD, unit="ps")
        dut.rst_n.value = 1
        self.model_start = self.now_clock() + RELEASE_CLOCKS

    def _port_access(self, port_access):
        access = im.Access(port_access.address, port_access.write, port_access.wdata)
        self.strobes[self.clock_of(port_access.time)] = (access, port_access.rdata)
        if access.write and access.addr == self.last_config_addr:
            self.configured.set()

    async def _irq_monitor(self, signal, changes):
        while True:
            await ValueChange(signal)
            changes.append((self.clock_of(now_ps()), int(signal.value)))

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
        Returns (model, irq changes, expected records from the model's read data); the
        event_irq changes are left in self.model_event_irq, the reads (clock, address,
        data) in self.model_reads."""
        model = im.IcapModel(self.channels, EVENT_DEPTH)
        pins_index = 0
        pins = 0
        irq_changes = []
        event_changes = self.model_event_irq = []
        reads = self.model_reads = []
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
            if not event_changes or event_changes[-1][1] != model.last_event_irq:
                event_changes.append((clock, model.last_event_irq))
            if access is None:
                continue
            assert access.write or rdata == strobe[1], (
                f"clock {clock}: read of {access.addr:#04x} gave {strobe[1]:#04x}, "
                f"model {rdata:#04x}")
            if not access.write:
                reads.append((clock, access.addr, rdata))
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
    await bench.start(program_image(program(bench.channels)), event_irq_on_pin3=False)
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


def fifo_schedule(rng, channels):
    """Pins segments (vector, clocks): BURSTS changes of every channel in one clock,
    BURST_GAP clocks apart, which overfill the FIFO; a quiet time for the drain; then one
    bouncing change at a time, each drained alone; then clean changes on channels in
    turn about 150 clocks apart, which race the routine's drain loop; a quiet end."""
    segments = [(0, 200)]
    pins = 0
    everything = (1 << channels) - 1
    for _burst in range(BURSTS):
        pins ^= everything
        segments.append((pins, BURST_GAP))
    segments.append((pins, 7000))
    for event in range(4):
        channel = rng.randrange(channels)
        level = pins >> channel & 1
        for run_level, clocks in bounce_runs(rng, level, DEBOUNCE, PRESCALE, level ^ 1):
            pins = pins & ~(1 << channel) | run_level << channel
            segments.append((pins, clocks))
        segments.append((pins, 2500))
    for event in range(6):
        pins ^= 1 << (event % channels)
        segments.append((pins, rng.randrange(120, 180)))
    segments.append((pins, 5000))
    return segments


def parse_fifo_records(stored):
    """RAM bytes to records: ("entry", channel, level, timestamp) for a valid EVENT_0
    and its four bytes, ("drained", EVENT_LOST) for the empty read and EVENT_LOST."""
    records = []
    index = 0
    while index < len(stored):
        first = stored[index]
        if first & im.EVENT_VALID:
            assert index + FIFO_ENTRY_BYTES <= len(stored), f"entry cut at {index}"
            timestamp = int.from_bytes(stored[index + 1:index + FIFO_ENTRY_BYTES], "little")
            records.append(("entry", first & 0x07, first >> im.EVENT_LEVEL_SHIFT & 1,
                            timestamp))
            index += FIFO_ENTRY_BYTES
        else:
            assert first == 0 and index + FIFO_MARKER_BYTES <= len(stored), (
                f"bad record byte {first:#04x} at {index}")
            records.append(("drained", stored[index + 1]))
            index += FIFO_MARKER_BYTES
    return records


@cocotb.test()
async def fifo_drained_by_the_sequencer(dut):
    """event_irq on irq pin 3: the sequencer's routine drains the FIFO through the bridge
    after each rising edge. Bursts on every channel overfill it (the highest channels of
    the burst that meets a full FIFO dropped, EVENT_LOST counting them); later single and
    racing events are all stored. The records in RAM are the model's read data, every
    entry the model pushed, in order, once, and the last EVENT_LOST its drop count."""
    bench = SystemBench(dut, cocotb.RANDOM_SEED + 1)
    bench.last_config_addr = im.REG_EVENT_MASK
    image = program_image(FIFO_CASE, PRESCALE=PRESCALE, DEBOUNCE=DEBOUNCE,
                          RECORDS=FIFO_RECORDS)
    await bench.start(image, event_irq_on_pin3=True)
    configured = bench.configured.wait()
    timeout = Timer(200_000 * CLK_PERIOD, unit="ps")
    assert await First(configured, timeout) is not timeout, "the program never set EVENT_MASK"
    await Timer(200 * CLK_PERIOD + CLK_PERIOD // 2, unit="ps")
    await bench.play(fifo_schedule(bench.rng, bench.channels))
    end = bench.now_clock()
    assert not int(dut.core_faulted.value), "the sequencer faulted"

    model, irq_changes, _ = bench.replay(end)
    for name, changes, expected in (("irq", bench.irq_changes, irq_changes),
                                    ("event_irq", bench.event_irq_changes,
                                     bench.model_event_irq)):
        before = [value for clock, value in changes if clock <= bench.model_start]
        assert not before or before[-1] == 0, f"{name} not 0 out of reset"
        observed = [change for change in changes if bench.model_start < change[0] < end]
        assert observed == expected[1:], (
            f"{name} changes: design {observed[:10]}, model {expected[1:11]}")

    fsr = (await bench.reg_read(fm.DbgRegBase + fm.DbgRegFsr, 1))[0]
    assert fsr > FIFO_RECORDS, "nothing stored"
    stored = await bench.read_ram(FIFO_RECORDS, fsr - FIFO_RECORDS)
    records = parse_fifo_records(stored)
    # The routine's reads of EVENT_0 .. EVENT_LOST, as the model gives them.
    routine_reads = [data for _clock, addr, data in bench.model_reads
                     if im.REG_EVENT_0 <= addr <= im.REG_EVENT_LOST]
    assert list(stored) == [data for data in routine_reads], "RAM differs from the reads"
    entries = [record[1:] for record in records if record[0] == "entry"]
    pushed = [(entry.channel, entry.level, entry.timestamp) for entry in model.pushes]
    assert entries == pushed, f"stored entries {entries[:6]}, model's pushes {pushed[:6]}"
    assert model.count == 0 and records[-1][0] == "drained", "the FIFO was not drained"
    # The bursts: channel order, one timestamp each; only the bursts lose events.
    burst_events = BURSTS * bench.channels
    first_burst = model.pushes[:min(burst_events, EVENT_DEPTH)]
    for index, entry in enumerate(first_burst):
        assert entry.channel == index % bench.channels, f"entry {index}: {entry}"
        assert entry.timestamp == first_burst[index - index % bench.channels].timestamp
    assert model.drops, "test set-up: the bursts did not overfill the FIFO"
    # In each clock with a drop, the dropped events are the highest channels of it.
    for clock in {clock for _channel, clock in model.drops}:
        events = [channel for channel, event_clock, _ in model.events if event_clock == clock]
        dropped = [channel for channel, drop_clock in model.drops if drop_clock == clock]
        assert events[len(events) - len(dropped):] == dropped, f"clock {clock}: {dropped}"
    last_burst_clock = model.events[burst_events - 1][1]
    assert all(clock <= last_burst_clock for _channel, clock in model.drops)
    assert len(model.pushes) + len(model.drops) == len(model.events)
    assert records[-1][1] == len(model.drops), (
        f"EVENT_LOST {records[-1][1]}, model dropped {len(model.drops)}")
    drains = sum(1 for record in records if record[0] == "drained")
    # The routine's pace: clocks between the EVENT_0 reads of one drain's entries.
    pops = [clock for clock, addr, data in bench.model_reads
            if addr == im.REG_EVENT_0 and data & im.EVENT_VALID]
    pace = min(later - earlier for earlier, later in zip(pops, pops[1:]))
    dut._log.info(f"system FIFO: {len(model.events)} events, {len(entries)} stored by the "
                  f"routine in {drains} drains, {len(model.drops)} dropped (EVENT_LOST "
                  f"{records[-1][1]}), EVENT_DEPTH {EVENT_DEPTH}; the routine reads an "
                  f"entry every {pace} clocks at best")
