"""Interrupt-driven programs on overseer_seq_lockstep: IRQ edges on the pins while a program
runs, reaching the master through the pair's synchronizer and the shadow DELAY clocks
later through its input delay. The ISA model follows every edge: an edge reaches the
master's own pins two clocks after the pair's pins (the pair's synchronizer), and the
specification's IF timing applies from there. Every fetch of the run (address and clock)
and every MMIO read and write event is compared with the model on the pins; after each run
the core is halted in its final jump to itself and the whole state is read back (RAM,
MMIO, registers, stack entries) against the model; a rise of lockstep_error fails the test
in any clock."""

import copy

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer, ValueChange

from core.random_program import FAULT_KINDS, generate
from model import frame_model as fm
from model.assembler import assemble_with_symbols
from pair_env import PairCommandEnv
from top.top_env import CLOCK_HALF_PS, CLOCK_PS, now_ps, set_pc

IRQ_PINS = 4
# Clocks from a change of the pair's irq pins to the same change at the master's: the
# pair's two-flop synchronizer ("Inputs to the two copies" of the lockstep chapter).
PAIR_SYNC_CLOCKS = 2
# Clocks a pin stays low between two pulses, and a pulse's shortest width: more than the
# two clocks a synchronizer needs to see a level.
MIN_LEVEL_CLOCKS = 4

COUNTING_PROGRAM = """
        ORG     0x000
        GOTO    MAIN
        ORG     0x008           ; one entry: count the flags seen, clear only those
ISR:    MOVLB   16
        MOVF    0x12, W         ; INTCON
        ANDLW   0x0F            ; the IF bits seen on entry
        MOVLB   0
        MOVWF   0x40
        BTFSC   0x40, 0
        INCF    0x30, F
        BTFSC   0x40, 1
        INCF    0x31, F
        BTFSC   0x40, 2
        INCF    0x32, F
        BTFSC   0x40, 3
        INCF    0x33, F
        INCF    0x34, F         ; entries
        COMF    0x40, W         ; IE3..IE0 and every flag set since the read are kept
        MOVLB   16
        ANDWF   0x12, F
        MOVLB   0
        MOVF    0x34, W
        MOVLB   16
        MOVWF   0x16            ; MMIO 22: entries so far
        MOVLB   0
ISR_END: RETFIE
MAIN:   MOVLW   LOOPS
        MOVWF   0x20
        MOVLB   16
        MOVLW   0xF0
        MOVWF   0x12            ; IE3..IE0, every flag cleared
        BSF     0x11, 7         ; GIE
        MOVLB   0
LOOP:   INCF    0x21, F
        DECFSZ  0x20, F
        GOTO    LOOP
DONE:   GOTO    DONE
"""
LOOPS = 40


def random_edges(rng, count, first_clock, last_clock):
    """(pin, rise clock, fall clock) pulses in model clocks; pulses on one pin keep apart,
    so that every pulse is a rising edge at the pins; some rise together on two pins."""
    edges = []
    while len(edges) < count:
        if edges and rng.random() < 0.2:
            rise = edges[-1][1]  # with the previous pulse, on another pin
        else:
            rise = rng.randrange(first_clock, last_clock)
        pin = rng.randrange(IRQ_PINS)
        fall = rise + rng.randrange(MIN_LEVEL_CLOCKS, 40)
        if all(other_pin != pin or fall + MIN_LEVEL_CLOCKS <= other_rise
               or other_fall + MIN_LEVEL_CLOCKS <= rise
               for other_pin, other_rise, other_fall in edges):
            edges.append((pin, rise, fall))
    return edges


class RunMonitor:
    """The run as the pair's pins show it, from its first fetch (model clock 0) on: every
    fetch (rom_re rising, with rom_addr) and every MMIO read and write event, in model
    clocks, as the core benches time them."""

    def __init__(self, dut):
        self.dut = dut
        self.origin = None  # time of the edge that starts model clock 0
        self.fetches = []  # (clock, address)
        self.events = {"read": [], "write": []}  # (clock, register)
        self.tasks = [cocotb.start_soon(self._fetches()),
                      cocotb.start_soon(self._events(dut.mmio_read_event, "read")),
                      cocotb.start_soon(self._events(dut.mmio_write_event, "write"))]

    def clock_of(self, time_ps):
        return (time_ps - self.origin) // CLOCK_PS

    async def _fetches(self):
        while True:
            await RisingEdge(self.dut.rom_re)
            await ReadOnly()
            if self.origin is None:
                self.origin = now_ps()
            self.fetches.append((self.clock_of(now_ps()), int(self.dut.rom_addr.value)))

    async def _events(self, signal, kind):
        previous = 0
        while True:
            await ValueChange(signal)
            await ReadOnly()
            value = int(signal.value)
            rises = value & ~previous
            previous = value
            for index in range(fm.MmioCount):
                if rises >> index & 1 and self.origin is not None:
                    self.events[kind].append((self.clock_of(now_ps()), fm.SfrMmioFirst + index))

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def compare(self, slots, end_clock, where):
        """Every slot fetched at its address in its Q1, every MMIO access's event in the
        clock the model gives (read: Q4 of the slot, write: the clock after it)."""
        fetches = [fetch for fetch in self.fetches if fetch[0] < end_clock]
        expected = [(slot.first_clock, slot.pc) for slot in slots]
        for index, (actual, modelled) in enumerate(zip(fetches, expected)):
            assert actual == modelled, (
                f"{where}: slot {index} fetched {actual[1]:#05x} in clock {actual[0]}, model "
                f"{modelled[1]:#05x} in clock {modelled[0]}")
        assert len(fetches) == len(expected), (
            f"{where}: {len(fetches)} fetches before clock {end_clock}, model {len(expected)}")
        for kind, offset, key in (("read", 3, "mmio_reads"), ("write", 4, "mmio_writes")):
            modelled = sorted((slot.first_clock + offset, register)
                              for slot in slots for register in getattr(slot, key))
            assert sorted(self.events[kind]) == modelled, (
                f"{where}: MMIO {kind} events (clock, register) {sorted(self.events[kind])}, "
                f"model {modelled}")


async def drive_edges(env, monitor, edges):
    """From the run's first fetch on, the pulses on the pair's irq pins, each change in the
    middle of its model clock."""
    while monitor.origin is None:
        await RisingEdge(env.dut.rom_re)
        await ReadOnly()
    changes = sorted([(rise, pin, 1) for pin, rise, _fall in edges]
                     + [(fall, pin, 0) for pin, _rise, fall in edges])
    level = 0
    for clock, pin, value in changes:
        target = monitor.origin + clock * CLOCK_PS + CLOCK_HALF_PS
        if target > now_ps():  # the changes of one clock are made together
            await Timer(target - now_ps(), unit="ps")
        level = level | 1 << pin if value else level & ~(1 << pin)
        env.dut.irq.value = level


async def run_with_edges(env, edges, where, slot_limit=2000):
    """RUN with the pulses on the irq pins, timed from the run's first fetch (model clock
    0, the Q1 of its first slot); the model follows the program and the edges until the
    core sits in its final jump to itself (or halts), and every fetch and MMIO event of
    the run is compared with it. Then HALT, as the model says, once every pin change is
    made and the model's last clock has passed. Returns the slots."""
    dut = env.dut
    monitor = RunMonitor(dut)
    driver = cocotb.start_soon(drive_edges(env, monitor, edges))
    await env.command(fm.CmdRun, expect=fm.StatusAck, follow_run=False)
    assert monitor.origin is not None, f"{where}: no fetch after RUN"
    rises = [(pin, rise + PAIR_SYNC_CLOCKS) for pin, rise, _fall in edges]
    slots, end_clock = env.model.follow_run(rises, slot_limit=slot_limit)
    await driver
    end_ps = monitor.origin + (end_clock + 8) * CLOCK_PS
    if end_ps > now_ps():
        await Timer(end_ps - now_ps(), unit="ps")
    monitor.stop()
    monitor.compare(slots, end_clock, where)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    entries = sum(1 for slot in slots if slot.interrupt_entry)
    dut._log.info("%s: %d slots, %d interrupt entries, %d pulses, %d MMIO events, last "
                  "model clock %d", where, len(slots), entries, len(edges),
                  sum(len(events) for events in monitor.events.values()), end_clock)
    return slots


@cocotb.test()
async def test_counting_isr(dut):
    """An ISR that counts the flags it sees per pin and clears only those, beside a counted
    loop with a skip; pulses on random pins at random clocks, some on two pins at once,
    some during the ISR and after the loop has ended. Three runs, the state read back
    after each; each run has interrupt entries, and a re-entry at the ISR's RETFIE comes
    in at least one."""
    env = PairCommandEnv(dut, seed=301)
    await env.start(boot_halt=1)
    env.fill_program_idle()
    words, symbols, used = assemble_with_symbols(f"LOOPS EQU {LOOPS}\n" + COUNTING_PROGRAM)
    for address in sorted(used):
        env.load_program([words[address]], base=address)
    rng = env.rng
    reentries = 0
    for run in range(3):
        await set_pc(env, symbols["MAIN"])
        loop_clocks = 4 * (3 * LOOPS + 10)
        edges = random_edges(rng, 10, 8, loop_clocks + 300)
        slots = await run_with_edges(env, edges, f"run {run}")
        pc = env.model.core.pc
        assert pc == symbols["DONE"] and not env.model.faulted, f"run {run}: halted at {pc:#05x}"
        entries = [slot for slot in slots if slot.interrupt_entry]
        assert len(entries) >= 3, f"run {run}: {len(entries)} interrupt entries"
        # An entry at the boundary of the ISR's own RETFIE: a flag set during the ISR.
        reentries += sum(1 for slot in entries if slot.pc == symbols["ISR_END"])
        await env.check_state()
    assert reentries, "no re-entry at a RETFIE in any run"


MAX_DRAWS = 20
SLOT_MARGIN = 400  # slots beyond the stream's own for the interrupt entries


def settles(model, edges, slot_limit):
    """The program settles (final jump to itself or a halt) with these pulses, on a copy
    of the frame model."""
    trial = copy.deepcopy(model)
    trial.execute(fm.request(fm.CmdRun, 0), follow_run=False)
    try:
        trial.follow_run([(pin, rise + PAIR_SYNC_CLOCKS) for pin, rise, _fall in edges],
                         slot_limit=slot_limit)
    except fm.ModelLimit:
        return False
    return True


def random_ram(rng, size):
    return bytes(rng.randrange(256) for _ in range(size))


@cocotb.test()
async def test_random_programs_with_irq_edges(dut):
    """Random programs (the core benches' generator, its interrupt prolog: an ISR that
    clears every flag, GIE and every IE set; the streams then write STATUS and INTCON at
    random) from a pin reset with random RAM, every other one ending in a fault of each
    kind in turn, four pulses each at random clocks while the stream runs: the model
    follows every slot to the final jump to itself or a fault; the state read back after
    each; interrupt entries in most runs."""
    env = PairCommandEnv(dut, seed=302)
    await env.start(boot_halt=1)
    rng = env.rng
    entries = 0
    faults = 0
    redrawn = 0
    streams = 10
    for stream in range(streams):
        if stream:
            await env.pin_reset()
        ram = random_ram(rng, env.ram_banks * fm.RamBankRows)
        env.deposit_ram_image(ram)
        end_fault = FAULT_KINDS[(stream // 2) % len(FAULT_KINDS)] if stream % 2 else None
        image, slots = generate(rng, ram, env.ram_banks, main_instructions=90,
                                end_fault=end_fault, interrupts=True)
        env.load_program(image)
        # An entry returns with BANK and W changed, so the stream may leave its plan, e.g. by
        # a computed jump backwards, and never settle: the frame model cannot then tell where
        # a HALT lands. Such pulse sets are drawn again, found on a copy of the model.
        for _attempt in range(MAX_DRAWS):
            edges = random_edges(rng, 4, 40, 4 * slots)
            if settles(env.model, edges, slots + SLOT_MARGIN):
                break
            redrawn += 1
        else:
            raise AssertionError(f"stream {stream}: no pulse set in {MAX_DRAWS} draws settles")
        results = await run_with_edges(env, edges, f"stream {stream}",
                                       slot_limit=slots + SLOT_MARGIN)
        entries += sum(1 for slot in results if slot.interrupt_entry)
        faults += env.model.faulted
        await env.check_state()
    dut._log.info("random programs with IRQ edges: %d interrupt entries, %d faulted runs, "
                  "%d pulse sets drawn again", entries, faults, redrawn)
    assert entries >= streams, f"only {entries} interrupt entries in {streams} streams"
