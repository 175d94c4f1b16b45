"""An IRQ edge that arrives while the core is halted, against the INTCON write of the next
instruction, through the UART protocol against the frame model (Edge to IF: a set while
halted is kept by the first slot a RUN or STEP starts). Program irq_halted.asm with a MOVWF
of IE0 only or a CLRF of INTCON at WRITE; strap 1, RESET_CORE, STEP, STEP (halted at the
write), IRQ0 raised and held, REG_READ INTCON; then STEP, or RUN and HALT; REG_READ INTCON,
and the INTCON value the program stores to MMIO 22."""

import os
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles
from model import frame_model as fm
from model.assembler import assemble_with_symbols
from top.top_env import TopEnv, load_source

# The bench's parameters, from tests/run.py.
RAM_BANKS = int(os.environ.get("BENCH_RAM_BANKS", "2"))
BAUD_DIV = int(os.environ.get("BENCH_BAUD_DIV", "20"))
CASE = Path(__file__).resolve().parents[1] / "cases" / "irq_halted.asm"
INTCON = fm.debug_register(fm.DbgRegIntcon)
IF0 = 1 << fm.IntconIfLsb
IRQ_SETTLE_CLOCKS = 20  # pin raised to REG_READ: the synchronizer and the edge detector
# The write at WRITE, and INTCON after it by the specification: its IE bits and IF0 kept.
WRITES = {"MOVWF": ("MOVWF 0x12", 0x10 | IF0), "CLRF": ("CLRF 0x12", IF0)}


async def started_env(dut, write, seed):
    env = TopEnv(dut, ram_banks=RAM_BANKS, baud_div=BAUD_DIV, seed=seed)
    await env.start(boot_halt=1)
    env.fill_program_idle()
    words, _symbols, _used = assemble_with_symbols(f"        {WRITES[write][0]}\n")
    symbols = load_source(env, f"WRITE_WORD EQU {words[0]:#x}\n" + CASE.read_text())
    return env, symbols


async def read_intcon(env):
    response = await env.command(fm.CmdRegRead, fm.reg_read_payload(INTCON, 1),
                                 expect=fm.StatusAck)
    return response.payload[0]


async def halted_at_write_with_irq(env, symbols):
    """RESET_CORE, STEP, STEP: halted before the write; IRQ0 raised and held high; INTCON
    then reads IF0 set (and no IE: the write has not run)."""
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert env.model.core.pc == symbols["WRITE"]
    env.dut.irq.value = 1
    await ClockCycles(env.dut.clk, IRQ_SETTLE_CLOCKS)
    env.model.irq_flags_set_while_halted(1)
    intcon = await read_intcon(env)
    assert intcon == IF0, f"INTCON {intcon:#04x} with IRQ0 raised while halted"


async def check_write_kept_the_flag(env, write, when):
    intcon = await read_intcon(env)
    expected = WRITES[write][1]
    assert intcon == expected, (
        f"{write} INTCON {when}: INTCON {intcon:#04x}, the specification {expected:#04x}")


async def check_stored_value(env, write):
    """MOVF INTCON,W; MOVWF 22 after the write: MMIO 22 holds INTCON as the write left it."""
    response = await env.command(fm.CmdMmioRead, bytes([fm.SfrMmioFirst]), expect=fm.StatusAck)
    expected = WRITES[write][1]
    assert response.payload[0] == expected, (
        f"{write}: MMIO 22 = {response.payload[0]:#04x}, the specification {expected:#04x}")
    await env.check_state(registers=False)
    env.dut.irq.value = 0


async def stepped(dut, write, seed):
    env, symbols = await started_env(dut, write, seed)
    await halted_at_write_with_irq(env, symbols)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    await check_write_kept_the_flag(env, write, "after a STEP")
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert env.model.core.pc == symbols["DONE"]
    await check_stored_value(env, write)


async def run_then_halted(dut, write, seed):
    env, symbols = await started_env(dut, write, seed)
    await halted_at_write_with_irq(env, symbols)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    assert env.model.core.pc == symbols["DONE"]
    await check_write_kept_the_flag(env, write, "after RUN and HALT")
    await check_stored_value(env, write)


@cocotb.test()
async def test_irq_while_halted_kept_by_stepped_movwf_intcon(dut):
    await stepped(dut, "MOVWF", seed=1401)


@cocotb.test()
async def test_irq_while_halted_kept_by_stepped_clrf_intcon(dut):
    await stepped(dut, "CLRF", seed=1402)


@cocotb.test()
async def test_irq_while_halted_kept_by_run_movwf_intcon(dut):
    await run_then_halted(dut, "MOVWF", seed=1403)


@cocotb.test()
async def test_irq_while_halted_kept_by_run_clrf_intcon(dut):
    await run_then_halted(dut, "CLRF", seed=1404)
