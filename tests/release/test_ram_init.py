"""Defined state after reset, through the protocol: from random initial state every data
RAM byte reads zero (REG_READ of the whole RAM, and the 9-bit words directly), the stack
entries read zero, RESET_CORE keeps the RAM and resets the stack entries, breakpoints and
parity arm; a block reset clears the RAM again; with the strap at 0 the first fetch is in
the clock right after the RAM_BANKS x 128 clocks of initialization."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from model import frame_model as fm
from model.isa_model import RAM_WORD_WIDTH, ram_word
from release_env import (RAM_SIZE, REG, expect_cause, load_source, poke, read_registers,
                         started_env)

# rst_n rises between two clock edges; the reset synchronizer releases the block reset at
# the second rising edge after it, and clock 0 of the initialization follows that edge.
RESET_SYNC_EDGES = 2


def random_words_at_time_zero(dut):
    """The RAM words as the simulator's random initial state left them."""
    bits = dut.u_top.u_core.u_data_ram.storage.value.to_unsigned()
    mask = (1 << RAM_WORD_WIDTH) - 1
    return [(bits >> (RAM_WORD_WIDTH * index)) & mask for index in range(RAM_SIZE)]


async def read_whole_ram(env):
    for address in range(0, RAM_SIZE, fm.RegReadMaxCount):
        await env.command(fm.CmdRegRead, fm.reg_read_payload(address, fm.RegReadMaxCount),
                          expect=fm.StatusAck)


@cocotb.test()
async def test_ram_and_stack_defined_after_reset(dut):
    initial = random_words_at_time_zero(dut)
    assert sum(word != 0 for word in initial) > RAM_SIZE // 4, (
        "the RAM does not start random: the test would prove nothing")
    assert any(word != ram_word(word & 0xFF) for word in initial), "no bad parity at start"
    env = await started_env(dut, seed=1)
    rng = env.rng
    model = env.model
    assert all(byte == 0 for byte in model.ram) and not model.ram_bad_parity
    await read_whole_ram(env)
    await env.check_state()
    await expect_cause(env, fm.HALT_CAUSE_BOOT)

    # Data everywhere the reset should clear or keep: RAM bytes, stack entries, SP, the
    # breakpoints and the parity arm.
    addresses = sorted({0, RAM_SIZE - 1} | set(rng.sample(range(RAM_SIZE), 6)))
    for address in addresses:
        await poke(env, address, rng.randrange(1, 256))
    for index in range(fm.DbgRegStackFirst, fm.DbgRegStackLast + 1):
        await poke(env, REG(index), rng.randrange(1, 8 if index % 2 else 256))
    await poke(env, REG(fm.DbgRegSp), 5)
    await poke(env, REG(fm.DbgRegBp0L), 0x34)
    await poke(env, REG(fm.DbgRegBp1H), 0x05)
    await poke(env, REG(fm.DbgRegBpEnable), 3)
    await poke(env, REG(fm.DbgRegParityInject), 1)
    await read_registers(env, fm.DbgRegW, fm.DbgRegParityInject + 1)
    await env.check_state()

    # RESET_CORE while halted: RAM kept, every register, stack entry, breakpoint and the arm
    # reset; the next host write has good parity.
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    assert [model.ram[address] for address in addresses] != [0] * len(addresses)
    for address in addresses:
        await env.command(fm.CmdRegRead, fm.reg_read_payload(address, 1), expect=fm.StatusAck)
    await read_registers(env, fm.DbgRegBp0L, fm.DBG_REG_LAST - fm.DbgRegBp0L + 1)
    await env.check_state()
    await expect_cause(env, fm.HALT_CAUSE_RESET)
    await poke(env, addresses[0], 0x5A)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(addresses[0], 1), expect=fm.StatusAck)

    # RESET_CORE while running a program that writes RAM: what it wrote stays.
    symbols = load_source(env, """
            ORG     0x040
    MAIN:   MOVLW   0xC3
            MOVWF   0x33
            INCF    0x34, F
    DONE:   GOTO    DONE
    """)
    await poke(env, REG(fm.DbgRegPcl), symbols["MAIN"])
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await env.check_state()
    await env.command(fm.CmdRegRead, fm.reg_read_payload(0x33, 2), expect=fm.StatusAck)

    # A block reset runs the initialization again: every byte 0, good parity, stack 0.
    await env.pin_reset_keep_model()
    assert all(byte == 0 for byte in model.ram)
    await env.check_state()
    await expect_cause(env, fm.HALT_CAUSE_BOOT)
    for address in addresses:
        await env.command(fm.CmdRegRead, fm.reg_read_payload(address, 1), expect=fm.StatusAck)


@cocotb.test()
async def test_first_fetch_after_initialization(dut):
    """Strap 0: halted through the whole initialization, first fetch (rom_re, address 0x000)
    at the rising edge that starts clock RAM_BANKS x 128 after the block reset's release;
    the program then sees the initialized RAM (0 + 1 written by the core). Halt cause none
    while running from the strap, HALT afterwards."""
    env = await started_env(dut, seed=2)
    model = env.model
    load_source(env, """
            ORG     0x000
            INCF    0x10, F
    DONE:   GOTO    DONE
    """)
    init_clocks = RAM_SIZE
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.boot_halt.value = 0
    for _ in range(10):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    edges = 0
    while True:
        await RisingEdge(dut.clk)
        edges += 1
        await ReadOnly()
        if int(dut.rom_re.value):
            break
        assert int(dut.core_halted.value) == 1 and int(dut.core_running.value) == 0, (
            f"core not halted at edge {edges}, during the initialization")
        assert edges <= RESET_SYNC_EDGES + init_clocks + 4, "no fetch after the initialization"
    assert int(dut.rom_addr.value) == 0x000, f"first fetch of {int(dut.rom_addr.value):#x}"
    assert edges == RESET_SYNC_EDGES + init_clocks, (
        f"first fetch at rising edge {edges} after rst_n rose; the specification: edge "
        f"{RESET_SYNC_EDGES} releases the reset, then {init_clocks} clocks of initialization")
    dut._log.info("first fetch at rising edge %d after rst_n rose (RAM_BANKS x 128 = %d)",
                  edges, init_clocks)
    await Timer(2 * env.bit_ps, unit="ps")
    model.boot_halt = False
    model.pin_reset()
    model.run_until_settled()
    assert model.ram[0x10] == 1 and not model.halted
    await env.check_state(registers=False)
    await expect_cause(env, fm.HALT_CAUSE_NONE)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    await env.check_state()
    await expect_cause(env, fm.HALT_CAUSE_HALT)
    dut.boot_halt.value = 1
