"""Hardware breakpoints and the halt cause through the protocol, against the frame and ISA
models: a breakpoint in a loop hit on every pass with RUN; after a taken skip (hit at the
skipping boundary) and on the skipped word (never hit); on 0x008 with an IRQ, by RUN and by
STEP; a breakpoint and a HALT frame at the same boundary; a breakpoint on a faulting
instruction (halt before it, then the fault wins); STEP onto and off a breakpoint; both
breakpoints on one address. The halt cause is read (STATUS byte 6 and REG_READ) in every
case: boot, HALT, STEP, breakpoint 0, breakpoint 1, fault, reset."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from model import frame_model as fm
from release_env import (REG, expect_cause, load_source, poke, pulse_irq, set_breakpoints,
                         set_pc, started_env, status)
from top_env import CLOCK_PS, now_ps

BREAK0, BREAK1 = fm.HALT_CAUSE_BREAK0, fm.HALT_CAUSE_BREAK1
HALT_LATENCY_LIMIT = 4  # clocks, dbg.halt_req to core_halted


@cocotb.test()
async def test_breakpoint_in_a_loop(dut):
    """Every RUN from the breakpoint makes one pass and halts on it again; HALT while halted
    keeps the cause."""
    env = await started_env(dut, seed=21)
    model = env.model
    await expect_cause(env, fm.HALT_CAUSE_BOOT)
    symbols = load_source(env, """
            ORG     0x100
    LOOP:   INCF    0x20, F
    BP:     NOP
            GOTO    LOOP
    """)
    await set_pc(env, symbols["LOOP"])
    await set_breakpoints(env, bp0=symbols["BP"], enable=1)
    for passes in range(1, 6):
        await env.command(fm.CmdRun, expect=fm.StatusAck)
        assert model.halted and model.core.pc == symbols["BP"] and model.ram[0x20] == passes
        await env.check_state(stack=False)
        await expect_cause(env, BREAK0)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    await expect_cause(env, BREAK0)


@cocotb.test()
async def test_breakpoints_around_a_skip(dut):
    """A taken skip: a breakpoint on the skipped word never matches, one on the word after
    it halts at the skipping instruction's boundary (PC = that word, squashed slot dropped).
    Not taken: the word after the skip instruction executes and its breakpoint matches."""
    env = await started_env(dut, seed=22)
    model = env.model
    symbols = load_source(env, """
            ORG     0x110
    START:  BTFSS   0x21, 0
    SKIPPED:INCF    0x22, F
    AFTER:  INCF    0x23, F
    DONE:   GOTO    DONE
    """)
    await poke(env, 0x21, 0x01)  # bit set: the skip is taken
    # Breakpoint 0 on the skipped word only: never hit; the core settles in DONE.
    await set_breakpoints(env, bp0=symbols["SKIPPED"], bp1=symbols["AFTER"], enable=1)
    await set_pc(env, symbols["START"])
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    assert not model.halted and model.core.pc == symbols["DONE"]
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    await expect_cause(env, fm.HALT_CAUSE_HALT)
    await env.check_state(stack=False)
    # Breakpoint 1 on the word after the skipped one: halted there at the skip's boundary.
    await poke(env, REG(fm.DbgRegBpEnable), 3)
    await set_pc(env, symbols["START"])
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    assert model.halted and model.core.pc == symbols["AFTER"] and model.ram[0x22] == 0
    await env.check_state(stack=False)
    await expect_cause(env, BREAK1)
    # The same by STEP: the step completes at the skip's boundary, breakpoint 1 wins.
    await set_pc(env, symbols["START"])
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert model.core.pc == symbols["AFTER"]
    await expect_cause(env, BREAK1)
    # Skip not taken: the word after the skip executes next, and breakpoint 0 on it halts.
    await poke(env, 0x21, 0x00)
    await set_pc(env, symbols["START"])
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    assert model.halted and model.core.pc == symbols["SKIPPED"]
    await env.check_state(stack=False)
    await expect_cause(env, BREAK0)


ISR_AND_MAIN = """
        ORG     0x008
ISR:    MOVLB   16
        BCF     0x12, 0         ; clear IF0
        MOVLB   0
        RETFIE
        ORG     0x120
MAIN:   GOTO    MAIN
"""


@cocotb.test()
async def test_breakpoint_on_the_interrupt_vector(dut):
    """GIE and IE0 set, IF0 raised by the pin while halted: RUN makes the entry and halts at
    0x008 on breakpoint 0 (IntReg = the return address, in interrupt); STEP off it runs the
    ISR's first instruction; RUN returns to MAIN, where STATUS shows the cause kept while
    running. STEP into the entry halts at 0x008 with cause breakpoint, not step."""
    env = await started_env(dut, seed=23)
    model = env.model
    symbols = load_source(env, ISR_AND_MAIN)
    for command in (fm.CmdRun, fm.CmdStep):
        await env.command(fm.CmdResetCore, expect=fm.StatusAck)
        await set_pc(env, symbols["MAIN"])
        await poke(env, REG(fm.DbgRegStatus), 1 << fm.StatusGie)
        await poke(env, REG(fm.DbgRegIntcon), 1 << fm.IntconIeLsb)
        await set_breakpoints(env, bp0=fm.IrqVector, enable=1)
        await pulse_irq(env, 0)
        model.core.intcon |= 1 << fm.IntconIfLsb
        await env.command(command, expect=fm.StatusAck)
        assert model.halted and model.core.pc == fm.IrqVector, f"command {command:#x}"
        assert model.core.int_en == 0 and model.core.intreg == symbols["MAIN"]
        await env.check_state(stack=False)
        await expect_cause(env, BREAK0)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert model.core.pc == fm.IrqVector + 1
    await expect_cause(env, fm.HALT_CAUSE_STEP)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    assert not model.halted and model.core.pc == symbols["MAIN"] and model.core.int_en == 1
    # Running: the cause keeps its value; breakpoints are written only while halted.
    payload = await status(env)
    assert payload[0] & 1 << fm.StateRunning and payload[6] == fm.HALT_CAUSE_STEP
    await env.command(fm.CmdRegWrite, fm.reg_write_payload(REG(fm.DbgRegBp0L), 0),
                      expect=fm.NakCoreRunning)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    await env.check_state(stack=False)
    await expect_cause(env, fm.HALT_CAUSE_HALT)


@cocotb.test()
async def test_breakpoint_on_a_faulting_instruction(dut):
    """The core halts before the faulting instruction (cause breakpoint); RUN or STEP then
    executes it, it faults, and the cause is fault. RESET_CORE: cause reset, breakpoints
    cleared."""
    env = await started_env(dut, seed=24)
    model = env.model
    symbols = load_source(env, """
            ORG     0x130
    START:  NOP
    BAD:    DW      0x3BFF          ; undefined
    """)
    for command in (fm.CmdRun, fm.CmdStep):
        await env.command(fm.CmdResetCore, expect=fm.StatusAck)
        await expect_cause(env, fm.HALT_CAUSE_RESET)
        await set_pc(env, symbols["START"])
        await set_breakpoints(env, bp1=symbols["BAD"], enable=2)
        await env.command(command, expect=fm.StatusAck)
        assert model.halted and not model.faulted and model.core.pc == symbols["BAD"]
        await expect_cause(env, BREAK1)
        await env.command(command, expect=fm.StatusAck)
        assert model.faulted and model.core.fault_pc == symbols["BAD"]
        await env.check_state(stack=False)
        await expect_cause(env, fm.HALT_CAUSE_FAULT)
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(REG(fm.DbgRegBp0L), 5),
                      expect=fm.StatusAck)
    await expect_cause(env, fm.HALT_CAUSE_RESET)


@cocotb.test()
async def test_step_onto_and_off_a_breakpoint_and_both_on_one_address(dut):
    env = await started_env(dut, seed=25)
    model = env.model
    symbols = load_source(env, """
            ORG     0x140
    START:  NOP
    BP:     NOP
            NOP
            GOTO    START
    """)
    await set_pc(env, symbols["START"])
    await set_breakpoints(env, bp0=symbols["BP"], bp1=0x7FF, enable=3)
    await env.command(fm.CmdStep, expect=fm.StatusAck)  # onto the breakpoint
    assert model.core.pc == symbols["BP"]
    await expect_cause(env, BREAK0)
    await env.command(fm.CmdStep, expect=fm.StatusAck)  # off it: no check before the step
    assert model.core.pc == symbols["BP"] + 1
    await expect_cause(env, fm.HALT_CAUSE_STEP)
    # Both breakpoints on BP: breakpoint 0 names the cause; with only breakpoint 1, it does.
    await set_breakpoints(env, bp1=symbols["BP"], enable=3)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    assert model.core.pc == symbols["BP"]
    await expect_cause(env, BREAK0)
    await poke(env, REG(fm.DbgRegBpEnable), 2)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    assert model.core.pc == symbols["BP"]
    await expect_cause(env, BREAK1)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    await env.check_state()


# ---------------------------------------------------------------------------
# A breakpoint and a HALT frame at the same boundary
# ---------------------------------------------------------------------------
async def run_then_halt(env, gap_bits):
    """RUN, then HALT gap_bits after RUN's last bit, started at a baud tick so that two calls
    have the same timing. Returns (halt_req clock, halted clock) counted from the first Q1
    after RUN, the halted PC from the HALT ACK, and the HALT frame with its response."""
    dut = env.dut
    times = {}

    async def mark(name, signal):
        await RisingEdge(signal)
        times[name] = now_ps()

    watchers = [cocotb.start_soon(mark(name, signal)) for name, signal in (
        ("running", dut.core_running), ("request", dut.u_top.dbg.halt_req),
        ("halted", dut.core_halted))]
    await RisingEdge(dut.u_top.baud.tick)
    await FallingEdge(dut.clk)
    run = fm.request(fm.CmdRun, env.next_seq())
    halt = fm.request(fm.CmdHalt, env.next_seq())
    await env.send(run)
    await Timer(int(gap_bits * env.bit_ps), unit="ps")
    await env.send(halt)
    run_ack = await env.receive()
    halt_ack = await env.receive()
    for watcher in watchers:
        watcher.cancel()
    assert run_ack == fm.Response(fm.StatusAck, run[2]), f"RUN answered {run_ack}"
    assert halt_ack is not None and halt_ack.status == fm.StatusAck and halt_ack.seq == halt[2]
    assert set(times) == {"running", "request", "halted"}, f"edges seen: {sorted(times)}"
    request_clock = round((times["request"] - times["running"]) / CLOCK_PS)
    halted_clock = round((times["halted"] - times["running"]) / CLOCK_PS)
    halted_pc = (halt_ack.payload[0] << 8) | halt_ack.payload[1]
    return request_clock, halted_clock, halted_pc, halt, halt_ack


@cocotb.test()
async def test_breakpoint_and_halt_frame_at_one_boundary(dut):
    """A NOP sled from 0x000: RUN, then a HALT frame at a fixed time. Without a breakpoint it
    halts at PC P after P instructions of 4 clocks, within 4 clocks of the request. Repeated
    with the same timing and breakpoint 0 (and, once, breakpoint 1) on P: the request comes
    in the same clock and the core halts at the same boundary, once, with cause breakpoint
    (before HALT in the order of causes). The HALT frame is moved by one baud tick at a time
    so that the request meets each of the four phases."""
    env = await started_env(dut, seed=26)
    model = env.model
    env.load_program([fm.InsnNop] * (fm.PROG_WORDS - 1) + [fm.goto(fm.PROG_WORDS - 1)])
    phases = set()
    for shift in range(4):
        gap_bits = 20 + shift / fm.OversampleRate
        outcomes = []
        for trial, enable in enumerate((0, 1, 2) if shift == 0 else (0, 1)):
            await set_pc(env, 0x000)
            if enable:
                breakpoint = outcomes[0][2]
                await set_breakpoints(env, bp0=breakpoint, bp1=breakpoint, enable=enable)
            request_clock, halted_clock, halted_pc, halt, halt_ack = await run_then_halt(
                env, gap_bits)
            dut._log.info("shift %d trial %d: request in clock %d, halted in clock %d, PC %#x",
                          shift, trial, request_clock, halted_clock, halted_pc)
            # The core ran NOPs from 0x000 in 4-clock slots, Q1 of the first in clock 0.
            assert halted_clock % 4 == 0 and halted_pc == halted_clock // 4, (
                f"halted in clock {halted_clock} with PC {halted_pc:#x}")
            outcomes.append((request_clock, halted_clock, halted_pc))
            # The model follows the sled to the PC reported: only PC changes.
            model.core.pc = halted_pc
            model.halted = True
            model.core.halt_cause = (fm.HALT_CAUSE_HALT, BREAK0, BREAK1)[trial]
            model.last_ack = (halt[2], fm.frame_crc(halt), halt_ack)
            await env.check_state(stack=False)
            await expect_cause(env, model.core.halt_cause)
            await poke(env, REG(fm.DbgRegBpEnable), 0)
        request_clock, halted_clock, _pc = outcomes[0]
        assert 0 < halted_clock - request_clock <= HALT_LATENCY_LIMIT, f"shift {shift}: {outcomes}"
        assert all(outcome == outcomes[0] for outcome in outcomes), (
            f"shift {shift}: (request clock, halted clock, PC) differ between trials: {outcomes}")
        phases.add(request_clock % 4)
    assert phases == {0, 1, 2, 3}, f"requests met phases {sorted(phase + 1 for phase in phases)}"
