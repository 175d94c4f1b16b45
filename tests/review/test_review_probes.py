"""Review probes of the release additions. Expected values come from the specification
(overview, boot strap; memory map, internal registers note 1 and data RAM parity) and from
the frame and ISA models, not from the design."""

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "release"))

from model import frame_model as fm  # noqa: E402
from release_env import REG, load_source, poke, read_registers, set_pc, started_env  # noqa: E402
from top_env import TopEnv  # noqa: E402

RAM_BANKS = int(os.environ["TOP_RAM_BANKS"])
BAUD_DIV = int(os.environ["TOP_BAUD_DIV"])
INIT_CLOCKS = RAM_BANKS * fm.RamBankRows
# The strap must be stable only until 4 clocks after the internal reset falls; the reset
# synchronizer adds a few clocks after the pin, so 16 clocks after the pin is well past it.
STRAP_STABLE_CLOCKS = 16


@cocotb.test()
async def test_strap_change_during_initialization(dut):
    """The strap is 1 at the block reset and for 16 clocks after it, then falls while the
    RAM initialization still runs. The core takes the strap once, and later changes of the
    pin have no effect until the next block reset: it stays halted, halt cause BOOT."""
    env = TopEnv(dut, ram_banks=RAM_BANKS, baud_div=BAUD_DIV, seed=91)
    await env.start(boot_halt=1)
    env.fill_program_idle()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, STRAP_STABLE_CLOCKS)
    assert STRAP_STABLE_CLOCKS < INIT_CLOCKS
    dut.boot_halt.value = 0
    await ClockCycles(dut.clk, INIT_CLOCKS + 10)
    await env.idle_bits(2)
    env.model.pin_reset()  # the model took the strap at 1
    env.sync_model_memories()
    assert int(dut.core_halted.value) == 1 and int(dut.core_running.value) == 0, (
        "the core started on a strap change after the strap was taken")
    response = await env.command(fm.CmdStatus, expect=fm.StatusAck)
    assert response.payload[6] == fm.HALT_CAUSE_BOOT, f"halt cause {response.payload[6]}"


@cocotb.test()
async def test_arm_kept_by_a_faulting_ram_write(dut):
    """A faulting instruction writes nothing and leaves the parity arm set, also when it is
    an instruction that would write a RAM byte: INCF on a byte with bad parity faults with
    FAULT_RAM_PARITY, the byte keeps its value and bad parity, and the arm still reads 1."""
    env = await started_env(dut, seed=92)
    model = env.model
    address = 0x24
    await poke(env, REG(fm.DbgRegParityInject), 1)
    await poke(env, address, 0x5A)  # the armed host write: bad parity
    assert address in model.ram_bad_parity and model.core.parity_inject == 0
    load_source(env, "ORG 0x180\nINCF 0x24, F")
    await set_pc(env, 0x180)
    await poke(env, REG(fm.DbgRegParityInject), 1)
    await env.command(fm.CmdStep, expect=fm.StatusAck)
    assert model.faulted and model.core.fault_code == fm.FAULT_RAM_PARITY
    assert model.core.parity_inject == 1
    assert (await read_registers(env, fm.DbgRegParityInject, 1)) == b"\x01"
    await env.check_state(stack=False)
