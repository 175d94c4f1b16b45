"""A fall of rst_n in the hold window of a clock edge during a PROG_WRITE burst, modelled
directly: the program memory, which the reset does not reach, must take every word whole
or not at all.

The core is halted (strap 1) and one PROG_WRITE of four words at 0x123 is sent after a
block reset. A run without a fall (the control) gives the edge at which the write strobe
rises for each word, and the writes the memory takes. Each trial repeats that run and drops
rst_n 1 ps after one edge E: two edges before the burst's first strobe edge, each word's
strobe edge, and the two edges after the last one, so that every word and both gaps are
hit.

A zero-delay simulation has no setup and hold window, so the bench models its effect. A
flop has an untimed path from the pin to its D input when its D changed at the fall, a
time that is no clock edge; such a flop (a window flop) may have taken its new D at E or
take it only at E + 1. Which flops those are is observed in each trial, in the time step
of the fall once it has settled, before anything is deposited:

* each flop of the PROG_WRITE group, the address, data and write strobe registers of
  cmd_exec (prog_addr_q, prog_wdata_q, prog_write_strobe_q) and the core's halted flag
  (run_ctrl's halted_q, which gates the strobe onto rom_we in prog_mem_port), is a window
  flop when the conditioned reset its unit reads (the unit's rst) changed at the fall;
  its new D is then its reset value, observed while the block is held in reset;
* a flop of reset_sync without an asynchronous clear is a window flop when its D changed
  at the fall: rst_q, whose D is ~release_meta, with 1 as its new D. release_meta (and
  release_sync, which drives rst only with ASSERT_AT_ONCE = 1, not in the sequencer)
  takes the fall through its asynchronous clear, not through a clock.

For each window flop, each bit separately, a seeded random choice: it took the new D at
E (the bit is deposited right after the fall) or takes it at E + 1 (left alone).

The memory model reads rom_we, rom_addr and rom_wdata in the second half of every clock
and records a write at the rising edge that ends the clock (Host load (PROG_WRITE)). Every
trial checks: the writes taken at E and before are the control's, in order; every write
after the fall carries the address and the word of one word of the command (0x123 + k,
word k); none is taken after E + 2, as every flop takes the reset at the 2nd edge after the
fall (Reset conditioning), E + 2, or at E + 1 where E took the fall, so that the last word
loaded out of reset is loaded at E + 1 and written at E + 2; and the harness's program
memory holds what the recorded writes put there, every other word unchanged. A FIGURE line
gives the trials, the choices and the writes checked.
"""

import os
import random

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, ReadWrite, RisingEdge, Timer
from model import frame_model as fm
from top_env import CLOCK_PS, TopEnv, now_ps

RAM_BANKS = 2
BAUD_DIV = int(os.environ.get("BENCH_BAUD_DIV", "4"))
SEED = 0x7E5E
BASE = 0x123
WORDS = (0x3FFF, 0x2A5B, 0x15A6, 0x3C3D)
COMMAND_WRITES = {(BASE + index, word) for index, word in enumerate(WORDS)}
# The same frame in every run: each run starts after a block reset, which forgets the last
# frame, so it is never taken for a retransmission.
FRAME = fm.request(fm.CmdProgWrite, 0x41, fm.prog_write_payload(BASE, WORDS))
EDGES_BEFORE = 2  # trial edges before the first strobe edge
EDGES_AFTER = 2  # and after the last one
TRIALS_PER_EDGE = 32
RESET_CLOCKS = 10
LAST_WRITE_AFTER_FALL = 2  # edges: the reset has reached every flop of the block by then
WATCH_CLOCKS = LAST_WRITE_AFTER_FALL + 4  # edges watched after the fall
CONTROL_LIMIT_CLOCKS = (len(FRAME) + 4) * 10 * 16 * BAUD_DIV
# The PROG_WRITE group: unit below u_top and flop.
GROUP = (("u_cmd_exec", "prog_addr_q"), ("u_cmd_exec", "prog_wdata_q"),
         ("u_cmd_exec", "prog_write_strobe_q"), ("u_core.u_run_ctrl", "halted_q"))


def descend(handle, path):
    for name in path.split("."):
        handle = getattr(handle, name)
    return handle


class GroupFlop:
    def __init__(self, top, unit, name):
        self.name = name
        self.flop = descend(top, f"{unit}.{name}")
        self.reset_net = descend(top, f"{unit}.rst")
        self.width = len(self.flop)
        self.reset_value = None  # observed in reset

    def value(self):
        return int(self.flop.value)


class WindowBench:
    def __init__(self, dut):
        self.dut = dut
        self.env = TopEnv(dut, ram_banks=RAM_BANKS, baud_div=BAUD_DIV, seed=SEED)
        self.top = self.env.top
        self.rng = random.Random(SEED)
        self.group = [GroupFlop(self.top, unit, name) for unit, name in GROUP]
        self.reset_sync = self.top.u_reset_sync
        self.image = []
        self.choices = 0

    # --- the block reset between runs -------------------------------------------
    async def reset_held(self):
        """rst_n low (it may be already) for RESET_CLOCKS; the group's values in reset are
        its reset values, the same in every reset."""
        await Timer(CLOCK_PS // 4, unit="ps")  # out of the ReadOnly phase, between edges
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, RESET_CLOCKS)
        await FallingEdge(self.dut.clk)
        values = [flop.value() for flop in self.group]
        if self.group[0].reset_value is None:
            for flop, value in zip(self.group, values):
                flop.reset_value = value
        held = [flop.reset_value for flop in self.group]
        assert values == held, f"group in reset {values}, in the first reset {held}"

    async def release(self):
        await RisingEdge(self.dut.clk)
        await Timer(CLOCK_PS // 4, unit="ps")  # between edges
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, RAM_BANKS * fm.RamBankRows + 10)
        await self.env.idle_bits(2)
        self.env.model.pin_reset()

    # --- one run: the frame, the fall, the writes -------------------------------
    def reset_sync_plain_flops(self):
        """{name: (handle, D)} of reset_sync's flops without an asynchronous clear: rst_q
        (Reset conditioning); none in a reset_sync without it."""
        flops = {}
        try:
            rst_q = self.reset_sync.rst_q
        except AttributeError:
            return flops
        flops["rst_q"] = (rst_q, lambda: 1 - int(self.reset_sync.release_meta.value))
        return flops

    async def fall(self, label):
        """rst_n falls now (1 ps after edge E); the window flops are observed and each of
        their bits takes its new D now or at E + 1 by a free choice. Returns the choices
        as text."""
        dut = self.dut
        plain = self.reset_sync_plain_flops()
        reset_before = [int(flop.reset_net.value) for flop in self.group]
        d_before = {name: d() for name, (_, d) in plain.items()}
        # Written at once, so that the model is evaluated with it before the ReadWrite phase
        # of this time step; the deposits below, made in that phase, are evaluated before
        # the next edge.
        dut.rst_n.value = Immediate(0)
        await ReadWrite()
        assert int(dut.rst_n.value) == 0, f"{label}: rst_n did not fall"
        window = []  # (name, handle, width, new D)
        for flop, before in zip(self.group, reset_before):
            if int(flop.reset_net.value) != before:
                window.append((flop.name, flop.flop, flop.width, flop.reset_value))
        for name, (handle, d) in plain.items():
            if d() != d_before[name]:
                window.append((name, handle, 1, d()))
        # Some flop always has the fall on its D: a unit's reset, or a flop of reset_sync.
        assert window, f"{label}: the fall changed neither a unit's reset nor a D in reset_sync"
        described = []
        for name, handle, width, new in window:
            taken = self.rng.getrandbits(width)
            self.choices += width
            current = int(handle.value)
            value = (current & ~taken) | (new & taken)
            if value != current:
                handle.value = value
            described.append(f"{name} at E in bits {taken:#x} of {(1 << width) - 1:#x}"
                             if width > 1 else f"{name} at {'E' if taken else 'E + 1'}")
        return "; ".join(described)

    async def run(self, fall_edge=None, label="control"):
        """One PROG_WRITE from a block reset; rst_n falls 1 ps after edge fall_edge (counted
        from the frame's start), or not at all. Returns the writes (edge, address, word) and
        the choices."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(CLOCK_PS // 4, unit="ps")
        self.env.source.write_nowait(FRAME)
        writes = []
        choices = ""
        edge = 0
        while True:
            await RisingEdge(dut.clk)
            edge += 1
            rise_ps = now_ps()
            if edge == fall_edge:
                await Timer(1, unit="ps")
                choices = await self.fall(label)
            await FallingEdge(dut.clk)
            await ReadOnly()
            assert now_ps() - rise_ps < CLOCK_PS, f"{label}: a clock of edge {edge} not sampled"
            if int(dut.rom_we.value):
                writes.append((edge + 1, int(dut.rom_addr.value), int(dut.rom_wdata.value)))
            if fall_edge is not None:
                if edge >= fall_edge + WATCH_CLOCKS:
                    return writes, choices
            elif len(writes) >= len(WORDS) and edge > writes[-1][0] + WATCH_CLOCKS:
                return writes, choices
            assert edge < CONTROL_LIMIT_CLOCKS, f"{label}: {len(writes)} writes in {edge} clocks"

    def check_memory(self, writes, label):
        """The harness's program memory holds what the recorded writes put there, every
        other word as preloaded; then the preloaded words are put back."""
        expected = list(self.image)
        for _, address, word in writes:
            expected[address] = word
        actual = self.env.prog_contents()
        wrong = [address for address, (held, meant) in enumerate(zip(actual, expected))
                 if held != meant]
        assert not wrong, (
            f"{label}: program memory differs from the recorded writes at "
            + ", ".join(f"{address:#05x} ({actual[address]:#06x}, expected "
                        f"{expected[address]:#06x})" for address in wrong[:4]))
        for address in {address for _, address, _ in writes}:
            self.dut.prog_mem[address].value = self.image[address]


def format_writes(writes):
    return ", ".join(f"({edge}: {address:#05x} {word:#06x})" for edge, address, word in writes) \
        or "none"


@cocotb.test()
async def test_reset_in_prog_write_window(dut):
    bench = WindowBench(dut)
    env = bench.env
    await env.start(boot_halt=1)
    rng = random.Random(SEED + 1)
    bench.image = [rng.randrange(fm.WORD_MAX + 1) for _ in range(fm.PROG_WORDS)]
    for index, word in enumerate(WORDS):
        bench.image[BASE + index] = word ^ 0x1555  # every preloaded word differs from the new
    for address, word in enumerate(bench.image):
        dut.prog_mem[address].value = word
    await bench.reset_held()
    await bench.release()

    # Control: no fall. The four words in order, at the command's addresses, and the ACK.
    env.sink.clear()
    expected_response = env.model.execute(FRAME)
    control, _ = await bench.run()
    assert [(address, word) for _, address, word in control] == [
        (BASE + index, word) for index, word in enumerate(WORDS)], (
        f"control: writes {format_writes(control)}")
    response = await env.receive()
    assert expected_response.status == fm.StatusAck and fm.response_matches(
        expected_response, response), f"control: expected {expected_response}, got {response}"
    await env.source.wait()
    await bench.reset_held()
    bench.check_memory(control, "control")
    await bench.release()
    strobe_edges = [edge - 1 for edge, _, _ in control]
    dut._log.info("control: strobe edges %s, writes %s", strobe_edges, format_writes(control))

    edges = (list(range(strobe_edges[0] - EDGES_BEFORE, strobe_edges[0])) + strobe_edges
             + list(range(strobe_edges[-1] + 1, strobe_edges[-1] + 1 + EDGES_AFTER)))
    names = {edge: f"S0{edge - strobe_edges[0]:+d}" for edge in edges}
    names.update({edge: f"word {index}" for index, edge in enumerate(strobe_edges)})
    failures = []
    writes_checked = len(control)
    after_fall = 0
    trials = 0
    for repeat in range(TRIALS_PER_EDGE):
        for fall_edge in edges:
            label = f"trial {trials} (edge {fall_edge}, {names[fall_edge]})"
            writes, choices = await bench.run(fall_edge, label)
            trials += 1
            await env.source.wait()
            await bench.reset_held()
            dut._log.info("%s: window flops %s; writes %s", label, choices, format_writes(writes))
            bench.check_memory(writes, label)
            before = [write for write in writes if write[0] <= fall_edge]
            after = [write for write in writes if write[0] > fall_edge]
            writes_checked += len(writes)
            after_fall += len(after)
            problems = []
            expected_before = [write for write in control if write[0] <= fall_edge]
            if before != expected_before:
                problems.append(f"writes before the fall {format_writes(before)}, the "
                                f"control's {format_writes(expected_before)}")
            bad = [write for write in after if write[1:] not in COMMAND_WRITES]
            if bad:
                problems.append(f"bad write {format_writes(bad)}: no word of the command")
            late = [write for write in after if write[0] > fall_edge + LAST_WRITE_AFTER_FALL]
            if late:
                problems.append(f"write {format_writes(late)} more than "
                                f"{LAST_WRITE_AFTER_FALL} edges after the fall")
            if problems:
                failures.append(f"{label}, rst_n falls 1 ps after the edge; window flops: "
                                f"{choices}: " + "; ".join(problems))
                dut._log.error(failures[-1])
            await bench.release()

    print(f"FIGURE reset window, PROG_WRITE: {trials} trials at {len(edges)} edges, "
          f"{bench.choices} window-flop bit choices, {writes_checked} writes checked "
          f"({after_fall} after the fall), {len(failures)} trials with a bad write "
          f"(limit 0)")
    assert not failures, f"{len(failures)} of {trials} trials fail; first: {failures[0]}"
