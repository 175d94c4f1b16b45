"""Shared setup of the release benches: the top-level environment of tests/top at the RAM
size and BAUD_DIV of the bench, and the few requests they all use."""

import os
import sys
from pathlib import Path

# The top-level environment and the core benches' random program generator.
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "core"))

from model import frame_model as fm  # noqa: E402
from top_env import TopEnv, load_source, poke, pulse_irq, set_pc  # noqa: E402,F401

RAM_BANKS = int(os.environ["TOP_RAM_BANKS"])
BAUD_DIV = int(os.environ["TOP_BAUD_DIV"])
RAM_SIZE = RAM_BANKS * fm.RamBankRows
REG = fm.debug_register


async def started_env(dut, seed, boot_halt=1):
    """Block reset with the strap given, every program word a jump to itself."""
    env = TopEnv(dut, ram_banks=RAM_BANKS, baud_div=BAUD_DIV, seed=seed)
    await env.start(boot_halt=boot_halt)
    env.fill_program_idle()
    return env


async def read_registers(env, index, count):
    """REG_READ of core registers, checked against the model; returns the bytes."""
    response = await env.command(fm.CmdRegRead, fm.reg_read_payload(REG(index), count),
                                 expect=fm.StatusAck)
    return response.payload


async def status(env):
    """STATUS, checked against the model (halt cause in byte 6); returns the payload."""
    response = await env.command(fm.CmdStatus, expect=fm.StatusAck)
    assert len(response.payload) == fm.LenStatusResponse, f"STATUS payload {response}"
    return response.payload


async def expect_cause(env, cause):
    """The halt cause, by STATUS and by REG_READ, is the one the test expects (and the
    model's)."""
    assert env.model.core.halt_cause == cause, (
        f"test expects halt cause {cause}, model has {env.model.core.halt_cause}")
    payload = await status(env)
    assert payload[6] == cause, f"STATUS halt cause {payload[6]}, expected {cause}"
    value = await read_registers(env, fm.DbgRegHaltCause, 1)
    assert value[0] == cause, f"REG_READ halt cause {value[0]}, expected {cause}"


async def set_breakpoints(env, bp0=None, bp1=None, enable=0):
    for index, address in ((fm.DbgRegBp0L, bp0), (fm.DbgRegBp1L, bp1)):
        if address is not None:
            await poke(env, REG(index), address & 0xFF)
            await poke(env, REG(index + 1), address >> 8)
    await poke(env, REG(fm.DbgRegBpEnable), enable)


async def unmodelled_command(env, command, payload=b""):
    """A request whose effect the model cannot follow (a free-running loop): the response
    is checked for ACK and SEQ here, and the model remembers it as the last ACKed frame."""
    frame = fm.request(command, env.next_seq(), payload)
    response = await env.transact(frame)
    assert response is not None and response.status == fm.StatusAck and response.seq == frame[2], (
        f"request {frame.hex()} answered {response}")
    if command not in fm.READ_COMMANDS:
        env.model.last_ack = (frame[2], fm.frame_crc(frame), response)
    return response
