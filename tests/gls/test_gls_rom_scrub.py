"""Gate-level test of overseer_rom_scrub's synthesized netlist (Icarus, the kit's cell
models) in the unit bench's harness with an asynchronous program memory, on the unit
bench's environment (ScrubEnv, the clock-level model of tests/model/rom_scrub_model.py):
started from X, every output known after reset; ID; then, with the core running, a single
pass over 17 words whose RESULT is binascii.crc32 of the memory image. The environment
compares every clock's memory pins, rom_data, crc_error, pass_done and read data with the
model; the runner's flop probe stops the run on any flop still unknown after reset (see
gls.py)."""

import cocotb

from model import rom_scrub_model as rm
from scrub_env import ScrubEnv

OUTPUTS = ("mem_addr", "mem_re", "mem_we", "mem_wdata", "rom_data", "crc_error", "pass_done",
           "reg_rdata")
START, END = 0x123, 0x133


@cocotb.test()
async def test_gate_level_rom_scrub(dut):
    env = ScrubEnv(dut, 1)
    await env.start()
    for name in OUTPUTS:
        value = getattr(dut, name).value
        assert value.is_resolvable, f"{name} = {value} after reset"
    assert await env.read(rm.REG_ID) == rm.SCRUB_ID
    await env.run_core()
    await env.set_range(START, END)
    await env.write(rm.REG_CTRL, rm.CTRL_SINGLE)
    for _ in range(4 * (END - START + 1) * 2 + 40):
        if not await env.read(rm.REG_STATUS) & rm.STATUS_BUSY:
            break
    else:
        raise AssertionError("BUSY still 1 after the pass")
    assert await env.read_result() == env.expected_crc(START, END)
    assert env.fetch_checks > 0, "no fetch was checked"
    env.stop()
