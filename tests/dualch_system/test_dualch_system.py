"""System bench: the sequencer, mmio_bridge, overseer_dualch (target 0) and
overseer_safe_out (target 1) in tb_dualch_system. The program of
tests/cases/dualch_monitor.asm configures two pairs (equivalent and antivalent, automatic
start) and LOCK through the bridge, unlocks the driver, copies RELEASE into the driver's
COMMAND in its loop and, on each pair_irq edge (seen as an IF bit of INTCON),
acknowledges PENDING and stores PENDING, STATE_0 and STATE_1 in RAM. The bench closes and
opens the contacts with bounce and skew, then opens one channel of pair 0 alone: the
discrepancy fault's pair_fault drives the driver's fault input 0 and forces its outputs
safe.

Checks: every strobe on the monitor's port and its pins are replayed into the model of
tests/model/dualch_model.py (every read data and every change of pair_release,
pair_fault and pair_irq against it, clock by clock); the records in RAM are the model's
read data; every clock of the driver (out_drive, safe_state, its port's read data) is
checked against its model, fed with pair_fault as it stood in each clock and an ideal load
on the readback pins; the program's COMMAND writes are the RELEASE values it read; the
safe state comes at the third edge after pair_fault rises."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, First, ReadOnly, Timer, ValueChange

from dualch.dualch_stimulus import bounce_runs, merge_runs
from lib.regport_env import reset_before_clock
from model import dualch_model as dm
from model import safe_out_model as sm
from safe_out.safe_out_env import Load, check_clock_values
from system.system_harness import CASES, load_program, now_ps, program_image, watch_port

CASE = CASES / "dualch_monitor.asm"
CLK_PERIOD = 27128  # ps
RESET_CLOCKS = 10
RELEASE_CLOCKS = 2  # rst_n release to the block's first clock out of reset
PRESCALE, DEBOUNCE, DISC = 1, 2, 40
RECORDS = 0x20  # first RAM byte of the records
RECORD_BYTES = 3  # PENDING, STATE_0, STATE_1
RAM_WORD_WIDTH = 9
OUTPUTS = 8
QUIET = 1500  # clocks between contact events: the program's loop has served the last
FAULT_TO_SAFE_EDGES = 3  # fault_in rise to the safe state (Safe-state output driver)
SAFE_COMMAND = 0x04
SAFE_CAUSE = 0x02


class DualchSystemBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pairs = len(dut.ch_a)
        self.first_rise = None
        self.strobes = {}  # clock -> (Access, design rdata)
        self.changes = {name: [] for name in ("pair_release", "pair_fault", "pair_irq",
                                              "safe_state")}
        self.pins_at = [(0, dm.Pins())]  # (first clock, pins), in order
        self.pins = dm.Pins(ch_b=0b10)  # pair 1 (antivalent) starts at its demand
        self.looping = Event()
        self.safe_model = sm.SafeOutModel(OUTPUTS, 0, 2)
        self.safe_reads = []  # (clock, address, data) of the driver's port
        self.safe_writes = []
        self.load = Load()

    def clock_of(self, time):
        offset = time - self.first_rise
        assert offset % CLK_PERIOD == 0, f"change off a clock edge at {time} ps"
        return offset // CLK_PERIOD

    def now_clock(self):
        """The clock in progress (the bench acts at falling edges)."""
        return (now_ps() - self.first_rise) // CLK_PERIOD

    async def start(self, image):
        dut = self.dut
        self.drive_pins()
        load_program(dut, image)
        start = await reset_before_clock(dut.rst_n)
        Clock(dut.clk, CLK_PERIOD, unit="ps", impl="gpi").start(start_high=False)
        self.first_rise = start + CLK_PERIOD // 2
        self.pins_at = [(0, dm.Pins(self.pins.ch_a, self.pins.ch_b, self.pins.reset_btn))]
        for write in (True, False):
            cocotb.start_soon(watch_port(dut, "dualch", self._dualch_access, write))
        for name in self.changes:
            cocotb.start_soon(self._monitor(name))
        cocotb.start_soon(self._safe_observer())
        await Timer(CLK_PERIOD + RESET_CLOCKS * CLK_PERIOD, unit="ps")
        dut.rst_n.value = 1
        self.model_start = self.now_clock() + RELEASE_CLOCKS

    def drive_pins(self):
        self.dut.ch_a.value = self.pins.ch_a
        self.dut.ch_b.value = self.pins.ch_b
        self.dut.reset_btn.value = self.pins.reset_btn

    def _dualch_access(self, port_access):
        access = dm.Access(port_access.address, port_access.write, port_access.wdata)
        self.strobes[self.clock_of(port_access.time)] = (access, port_access.rdata)

    async def _monitor(self, name):
        signal = getattr(self.dut, name)
        while True:
            await ValueChange(signal)
            self.changes[name].append((self.clock_of(now_ps()), int(signal.value)))

    async def _safe_observer(self):
        """The driver's model stepped at every edge with the pins of the clock it ends:
        fault_in = pair_fault of that clock, readback from an ideal load."""
        dut, model = self.dut, self.safe_model
        pending, history, rst_n, checking = None, [], 0, False
        while True:
            await FallingEdge(dut.clk)
            if pending is not None:
                model.edge(pending)
                checking = True
            pins = sm.Pins(rst_n=rst_n, safe_req_n=1)
            history.append(model.out_drive(pins))
            del history[:-4]
            pins.readback = self.load.readback(history)
            dut.readback.value = pins.readback
            await ReadOnly()
            rst_n = pins.rst_n = int(dut.rst_n.value)
            pins.fault_in = int(dut.pair_fault.value) & 0b11
            pins.addr = int(dut.safe_reg_addr.value)
            pins.wdata = int(dut.safe_reg_wdata.value)
            pins.write = int(dut.safe_reg_write.value)
            pins.read = int(dut.safe_reg_read.value)
            rdata = int(dut.safe_reg_rdata.value)
            if checking:
                check_clock_values(model, pins, rdata, int(dut.out_drive.value),
                                   int(dut.safe_state.value), f"driver at {now_ps()} ps")
            clock = self.now_clock()
            if pins.read:
                self.safe_reads.append((clock, pins.addr, rdata))
            if pins.write:
                self.safe_writes.append((clock, pins.addr, pins.wdata))
                if pins.addr == SAFE_COMMAND:
                    self.looping.set()
            pending = pins

    # -- pins --------------------------------------------------------------------------------
    async def play(self, pair, runs_a, runs_b, hold=QUIET):
        """The two channels of a pair along their runs (level, clocks), then `hold`
        clocks with the pins steady."""
        for levels, clocks in merge_runs([runs_a, runs_b]):
            self.set_pair(pair, *levels)
            await Timer(clocks * CLK_PERIOD, unit="ps")
        await Timer(hold * CLK_PERIOD, unit="ps")

    def set_pair(self, pair, a, b):
        bit = 1 << pair
        self.pins.ch_a = self.pins.ch_a & ~bit | a << pair
        self.pins.ch_b = self.pins.ch_b & ~bit | b << pair
        self.drive_pins()
        self.pins_at.append((self.now_clock(),
                             dm.Pins(self.pins.ch_a, self.pins.ch_b, self.pins.reset_btn)))

    def contacts(self, pair, ok, skew):
        """Runs that take both channels of a pair to OK or to demand, each bouncing, B
        `skew` clocks after A."""
        mode = 1 if pair == 1 else 0
        a_to, b_to = dm.ok_levels(mode)[0 if ok else 1]
        a_now, b_now = self.pins.ch_a >> pair & 1, self.pins.ch_b >> pair & 1
        return (bounce_runs(self.rng, a_now, DEBOUNCE, PRESCALE, a_to),
                [(b_now, skew)] + bounce_runs(self.rng, b_now, DEBOUNCE, PRESCALE, b_to))

    # -- replay ----------------------------------------------------------------------------
    def replay(self, until):
        """The model over clocks model_start .. until - 1 with the recorded pins and
        strobes. Returns the model, its output changes by name and its reads (clock,
        address, data)."""
        model = dm.DualchModel(self.pairs)
        pins_index, pins = 0, self.pins_at[0][1]
        changes = {"pair_release": [], "pair_fault": [], "pair_irq": []}
        reads = []
        for clock in range(self.model_start, until):
            while pins_index < len(self.pins_at) and self.pins_at[pins_index][0] <= clock:
                pins = self.pins_at[pins_index][1]
                pins_index += 1
            strobe = self.strobes.get(clock)
            access = strobe[0] if strobe else None
            release, fault, irq, rdata = model.clock(pins, access)
            for name, value in zip(changes, (release, fault, irq)):
                if not changes[name] or changes[name][-1][1] != value:
                    changes[name].append((clock, value))
            if access is not None and not access.write:
                assert rdata == strobe[1], (
                    f"clock {clock}: read of {access.addr:#04x} gave {strobe[1]:#04x}, "
                    f"model {rdata:#04x}")
                reads.append((clock, access.addr, rdata))
        return model, changes, reads

    def read_ram(self, first, count):
        bits = self.dut.u_harness.u_seq.u_top.u_core.u_data_ram.storage.value.to_unsigned()
        mask = (1 << RAM_WORD_WIDTH) - 1
        return [(bits >> (RAM_WORD_WIDTH * (first + index))) & 0xFF for index in range(count)]


def states(record):
    return [record[1] & 0x3, record[2] & 0x3]


@cocotb.test()
async def pair_states_and_fault_to_safe(dut):
    """Both pairs armed from a demand and released with bouncing, skewed contacts (the
    driver's outputs 0 and 1 follow), pair 0 opened and closed again, pair 1 opened
    (antivalent), then pair 0's channel B opened alone: DISCREPANCY after DISC ticks,
    pair_fault[0], fault_in[0], the driver safe at the third edge with CAUSE = FAULT and
    FAULT_CAUSE = 1, its outputs 0, the program's COMMAND writes ignored."""
    bench = DualchSystemBench(dut, cocotb.RANDOM_SEED)
    await bench.start(program_image(CASE, PRESCALE=PRESCALE, DEBOUNCE=DEBOUNCE, DISC=DISC,
                                    RECORDS=RECORDS))
    timeout = Timer(60_000 * CLK_PERIOD, unit="ps")
    assert await First(bench.looping.wait(), timeout) is not timeout, "the loop never ran"
    await Timer(QUIET * CLK_PERIOD, unit="ps")  # the looping event came at a falling edge
    assert (now_ps() - bench.first_rise) % CLK_PERIOD == CLK_PERIOD // 2
    skew = 10  # with the bounce, well inside DISC x (P + 1) clocks
    rng = bench.rng
    for pair, ok in ((0, 1), (1, 1), (0, 0), (0, 1), (1, 0), (1, 1)):
        await bench.play(pair, *bench.contacts(pair, ok, rng.randrange(0, skew)))
    released = int(dut.out_drive.value)
    assert released == 0b11, f"outputs {released:#04x} with both pairs released"
    # Pair 0's channel B opens alone and stays open (after its bounce): a discrepancy fault.
    fault_pin = bench.now_clock()
    opening = bounce_runs(rng, 1, DEBOUNCE, PRESCALE, 0)
    settled_pin = fault_pin + sum(clocks for _level, clocks in opening[:-1])
    await bench.play(0, [(1, 1)], opening)
    end = bench.now_clock()
    assert not int(dut.core_faulted.value), "the sequencer faulted"

    model, changes, reads = bench.replay(end)
    for name, expected in changes.items():
        before = [value for clock, value in bench.changes[name] if clock <= bench.model_start]
        assert not before or before[-1] == 0, f"{name} not 0 out of reset"
        observed = [change for change in bench.changes[name]
                    if bench.model_start < change[0] < end]
        assert observed == expected[1:], (
            f"{name} changes: design {observed[:12]}, model {expected[1:13]}")
    assert dm.STATE_NAMES[model.pair[0].state] == "FAULT"
    assert model.pair[0].cause == dm.DISCREPANCY and model.pair[1].state == dm.RELEASED

    # The records: every PENDING, STATE_0, STATE_1 read of the loop, as the model gave it.
    fsr = int(dut.u_harness.u_seq.u_top.u_core.obs_fsr.value)
    stored = bench.read_ram(RECORDS, fsr - RECORDS)
    routine = [data for _clock, addr, data in reads
               if addr in (dm.REG_PENDING, dm.status_addr(0), dm.status_addr(1))]
    assert stored == routine, f"RAM {stored}, model's reads {routine}"
    records = [stored[index:index + RECORD_BYTES]
               for index in range(0, len(stored), RECORD_BYTES)]
    seen = [states(record) for record in records]
    assert [dm.RELEASED, dm.RELEASED] in seen, f"records {seen}"
    assert seen[-1] == [dm.FAULT, dm.RELEASED], f"last record {seen[-1]}"

    # The program's COMMAND writes: each the RELEASE value it read just before.
    release_reads = [data for _clock, addr, data in reads if addr == dm.REG_RELEASE]
    commands = [data for _clock, addr, data in bench.safe_writes if addr == SAFE_COMMAND]
    assert len(commands) >= 20 and commands == release_reads[:len(commands)], (
        f"COMMAND writes {commands[:12]}, RELEASE reads {release_reads[:12]}")
    assert {0b01, 0b11, 0b10} <= set(commands), f"COMMAND values {sorted(set(commands))}"

    # The fault path: pair_fault[0] rise, the safe state 3 edges later, outputs 0.
    fault_rises = [clock for clock, value in bench.changes["pair_fault"]
                   if value & 1 and clock > fault_pin]
    safe_rises = [clock for clock, value in bench.changes["safe_state"]
                  if value and clock > fault_pin]
    assert len(fault_rises) == 1 and len(safe_rises) == 1, (fault_rises, safe_rises)
    latency = safe_rises[0] - fault_rises[0]
    assert latency == FAULT_TO_SAFE_EDGES, f"safe state {latency} clocks after pair_fault"
    release_falls = [clock for clock, value in bench.changes["pair_release"]
                     if not value & 1 and clock > fault_pin]
    discrepant = fault_rises[0] - release_falls[0] + 1  # from the first discrepant clock
    period = PRESCALE + 1
    assert DISC * period + 1 <= discrepant <= (DISC + 1) * period, (
        f"fault after {discrepant} discrepant clocks")
    dut._log.info(f"FIGURE dualch_system pair fault to safe outputs: safe_state and "
                  f"out_drive = 0 {latency} clocks after pair_fault rises (the driver's "
                  f"fault input: the 3rd edge)")
    dut._log.info(f"FIGURE dualch_system discrepancy: pair_release[0] fell "
                  f"{release_falls[0] - settled_pin} clocks after the settled opening of "
                  f"channel B's pin (D = {DEBOUNCE}, P = {PRESCALE}); pair_fault after "
                  f"{discrepant} discrepant clocks (specification: T x (P + 1) + 1 = "
                  f"{DISC * period + 1} to (T + 1) x (P + 1) = {(DISC + 1) * period})")
    assert int(dut.safe_state.value) and int(dut.out_drive.value) == 0
    assert bench.safe_model.cause & sm.FAULT and bench.safe_model.fault_cause == 0b01
    cause_reads = [data for _clock, addr, data in bench.safe_reads if addr == SAFE_CAUSE]
    assert cause_reads[-1] & sm.FAULT, f"the program read CAUSE {cause_reads[-1]:#04x}"
    late = [data for clock, addr, data in bench.safe_writes
            if addr == SAFE_COMMAND and clock > safe_rises[0]]
    assert late and any(late), "no COMMAND write after the safe state to be ignored"
    dut._log.info(f"dualch system: {len(records)} records, {len(bench.strobes)} strobes on "
                  f"the monitor's port, {len(commands)} COMMAND writes")
    logging.getLogger("cocotb").info(f"states recorded: {seen}")
