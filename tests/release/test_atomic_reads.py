"""Atomic core-register reads: a loop of NOPs across the page boundary 0x0FF/0x100 keeps
PCL and PCH of the debug map a valid pair at every boundary. While it runs, REG_READs of the
pair (alone, and inside a read of W .. the parity arm) started at every alignment of the
frame to the loop must always show one of the loop's addresses, never a torn pair such as
0x1FF or 0x000."""

import cocotb
from cocotb.triggers import Timer
from model import frame_model as fm
from release_env import BAUD_DIV, REG, load_source, set_pc, started_env, unmodelled_command
from top_env import CLOCK_PS

READS = 100
LOOP = """
        ORG     0x0FC
START:  NOP
        NOP
        NOP
        NOP                     ; 0x0FF
        NOP                     ; 0x100
        NOP
        NOP
        NOP
        GOTO    START           ; 0x104
"""
LOOP_PCS = set(range(0x0FC, 0x105))
NEAR_CROSSINGS = {0x0FF, 0x100, 0x104, 0x0FC}  # next PC at a boundary that changes PCH
LOOP_CLOCKS = 4 * len(LOOP_PCS)


@cocotb.test()
async def test_pc_pair_never_torn(dut):
    env = await started_env(dut, seed=41)
    rng = env.rng
    symbols = load_source(env, LOOP)
    await set_pc(env, symbols["START"])
    await unmodelled_command(env, fm.CmdRun)
    seen = []
    for number in range(READS):
        # Frame starts spread over every clock of the loop and every baud tick phase.
        await Timer(rng.randrange(LOOP_CLOCKS * BAUD_DIV) * CLOCK_PS, unit="ps")
        if number % 2:
            response = await unmodelled_command(
                env, fm.CmdRegRead, fm.reg_read_payload(REG(fm.DbgRegPcl), 2))
            low, high = response.payload
        else:
            response = await unmodelled_command(
                env, fm.CmdRegRead, fm.reg_read_payload(REG(fm.DbgRegW),
                                                        fm.DbgRegParityInject + 1))
            registers = response.payload
            low, high = registers[fm.DbgRegPcl], registers[fm.DbgRegPch]
            # Everything else holds still in this loop.
            assert registers[fm.DbgRegW] == 0 and registers[fm.DbgRegSp] == 0, registers.hex()
        pc = (high << 8) | low
        assert pc in LOOP_PCS, f"read {number}: PCH:PCL = {high:#x}:{low:#04x}, a torn pair"
        seen.append(pc)
    near = sum(pc in NEAR_CROSSINGS for pc in seen)
    dut._log.info("%d reads, %d at a PC next to a page change, %d distinct PCs", len(seen),
                  near, len(set(seen)))
    assert len(set(seen)) == len(LOOP_PCS), f"reads met only PCs {sorted(set(seen))}"
    halted = await unmodelled_command(env, fm.CmdHalt)
    halted_pc = (halted.payload[0] << 8) | halted.payload[1]
    assert halted_pc in LOOP_PCS
    model = env.model
    model.core.pc = halted_pc
    model.halted = True
    model.core.halt_cause = fm.HALT_CAUSE_HALT
    await env.check_state()
