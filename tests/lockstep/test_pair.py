"""Tests of overseer_seq_lockstep in its harness, from random initial state, with no fault
in either copy: the sequencer's command flow (frame model) and a random program (ISA
model) with no false mismatch; the self-test's pass path and its fail path (a forced
mismatch signal in the comparator); reset in operation with the enable timing of the
pair's reset table."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from core.random_program import generate
from model import frame_model as fm
from model import lockstep_model as lm
from pair_env import DELAY, LOOP_PROGRAM, started
from top.top_env import load_source, poke, pulse_irq, set_pc

REG = fm.debug_register
TOTAL_WIDTH = sum(lm.PAIR_WIDTHS)
# Clocks from the rst_n rise to the first compared clock: the pair's reset table (edge
# 5 + DELAY, compared from the clock after it) with the pin driven between edges.
FIRST_COMPARED_EDGE = 5 + DELAY
CMP_REGISTER_PORT_EDGE = 4
# Compared clocks from the clock in which rst_n falls (between edges): the pair's
# reset_sync asserts pair_rst_n at the 1st edge after the fall, and the comparator's
# copy of the shadow's reset input, asserted at once, is first 1 at the edge after that;
# the master's copy, a plain reset_sync, one edge later still.
COMPARED_AFTER_FALL = 2


@cocotb.test()
async def test_command_flow(dut):
    """INFO, STATUS, PROG_WRITE/READ, REG_WRITE/READ of RAM and registers, MMIO_WRITE/READ,
    a field-port write, STEP, RUN of a loop that writes MMIO, HALT, a bad CRC NAK and
    RESET_CORE, each answered as the frame model says, the state read back through the
    master; the comparator sees no difference from start to end."""
    env = await started(dut, seed=201)
    rng = env.rng
    model = env.model
    await env.command(fm.CmdInfo, expect=fm.StatusAck)
    await env.command(fm.CmdStatus, expect=fm.StatusAck)
    words = [rng.randrange(fm.WORD_MAX + 1) for _ in range(16)]
    await env.command(fm.CmdProgWrite, fm.prog_write_payload(0x7F0, words), expect=fm.StatusAck)
    await env.command(fm.CmdProgRead, fm.prog_read_payload(0x7F0, 16), expect=fm.StatusAck)
    for address in rng.sample(range(env.ram_banks * fm.RamBankRows), 4):
        await poke(env, address, rng.randrange(256))
    await env.command(fm.CmdRegRead, fm.reg_read_payload(0, 32), expect=fm.StatusAck)
    await poke(env, REG(fm.DbgRegW), rng.randrange(256))
    await poke(env, REG(fm.DbgRegFsr), rng.randrange(256))
    for index in (fm.SfrMmioFirst, fm.SfrMmioLast):
        await env.command(fm.CmdMmioWrite, bytes([index, rng.randrange(256)]),
                          expect=fm.StatusAck)
        await env.command(fm.CmdMmioRead, bytes([index]), expect=fm.StatusAck)
    # Field port: one write, seen by the shadow DELAY clocks later through its delay.
    await FallingEdge(dut.clk)
    field_index = fm.SfrMmioFirst + 3
    field_value = rng.randrange(256)
    dut.field_wr_addr.value = field_index
    dut.field_wr_data.value = field_value
    dut.field_wr_strobe.value = 1
    await FallingEdge(dut.clk)
    dut.field_wr_strobe.value = 0
    model.mmio[field_index - fm.SfrMmioFirst] = field_value
    await ClockCycles(dut.clk, 4)
    await env.check_state(registers=False)
    # IRQ edges while halted set the IF bits, through the pair's shared synchronizer.
    for line in range(4):
        await pulse_irq(env, line)
        model.core.intcon |= 1 << (fm.IntconIfLsb + line)
    await env.check_state()
    await poke(env, REG(fm.DbgRegIntcon), 0)
    await FallingEdge(dut.clk)
    symbols = load_source(env, LOOP_PROGRAM)
    await poke(env, 0x020, 20)
    await set_pc(env, symbols["LOOP"])
    for _ in range(3):
        await env.command(fm.CmdStep, expect=fm.StatusAck)
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    await ClockCycles(dut.clk, 20 * 8 * 4)
    await env.command(fm.CmdHalt, expect=fm.StatusAck)
    assert env.model.core.pc == symbols["DONE"]
    await env.check_state(registers=False)
    await env.command(fm.CmdResetCore, expect=fm.StatusAck)
    await env.command(fm.CmdInfo, crc_xor=0x0001, expect=fm.NakBadCrc)
    await env.check_state()
    await env.expect_comparing("after the command flow")


@cocotb.test()
async def test_random_program(dut):
    """A random program (forward jumps, skips, calls, MMIO and SFR accesses) run to its end
    by RUN, then HALT; RAM, MMIO, registers and stack entries as the ISA model says; no
    mismatch."""
    env = await started(dut, seed=202)
    rng = env.rng
    for run in range(2):
        ram = bytes(env.model.ram)
        image, slots = generate(rng, ram, env.ram_banks, main_instructions=70)
        await FallingEdge(dut.clk)  # program memory changes between clock edges
        env.load_program(image)
        await set_pc(env, 0x000)
        await env.command(fm.CmdRun, expect=fm.StatusAck)
        await ClockCycles(dut.clk, 4 * slots + 64)
        await env.command(fm.CmdHalt, expect=fm.StatusAck)
        # The stack entries too: those above SP hold the return addresses of the pushes.
        await env.check_state()
        await env.expect_comparing(f"random program {run}")


# ---------------------------------------------------------------------------
# Self-test
# ---------------------------------------------------------------------------
async def selftest_sequence(env):
    """ST_START, then STATUS read in each of the next 2 x TOTAL_WIDTH + 1 clocks."""
    accesses = [(1, 0, lm.REG_CTRL, lm.CTRL_ST_START)]
    accesses += [(0, 1, lm.REG_STATUS, 0)] * (2 * TOTAL_WIDTH + 1)
    return (await env.port_sequence(accesses))[1:]


@cocotb.test()
async def test_selftest(dut):
    """ID and CONFIG of the pair's comparator. Pass path on the running pair with a frame on
    the line: ST_BUSY for exactly 2 x TOTAL_WIDTH clocks, then ST_DONE, no error. Fail
    path: the comparator's group mismatch signals forced to 0 through a self-test: every
    group in ST_SYNDROME, selftest_error, and no lockstep_error."""
    env = await started(dut, seed=205)
    config = (DELAY << 4) | len(lm.PAIR_GROUPS)
    assert await env.reg_read(lm.REG_ID) == lm.LOCKSTEP_ID
    assert await env.reg_read(lm.REG_CONFIG) == config, "CONFIG"
    await env.command(fm.CmdRun, expect=fm.StatusAck)
    frame = fm.request(fm.CmdStatus, env.next_seq())
    expected = env.model.execute(frame)
    env.source.write_nowait(frame)
    await env.bit_times(15)
    statuses = await selftest_sequence(env)
    busy = [index for index, status in enumerate(statuses) if status & lm.STATUS_ST_BUSY]
    assert busy == list(range(2 * TOTAL_WIDTH)), f"ST_BUSY in {busy[:2]}..{busy[-2:]}"
    syndrome = await env.reg_read(lm.REG_SYNDROME)
    assert statuses[-1] == lm.STATUS_COMPARING | lm.STATUS_ST_DONE, (
        f"STATUS {statuses[-1]:#04x} after the self-test, SYNDROME {syndrome:#04x}, "
        f"lockstep_error rose at {env.error_rises} ps")
    answer = await env.receive()
    assert fm.response_matches(expected, answer), f"STATUS answered {answer}"
    await env.expect_comparing("after a passing self-test")
    assert await env.reg_read(lm.REG_ST_SYNDROME) == 0

    mismatch = dut.u_pair.u_cmp.u_compare.mismatch
    env.force(mismatch, 0)
    try:
        statuses = await selftest_sequence(env)
    finally:
        env.release(mismatch)
    every = (1 << len(lm.PAIR_GROUPS)) - 1
    assert statuses[-1] == (lm.STATUS_COMPARING | lm.STATUS_ST_DONE | lm.STATUS_ST_LAST_FAIL
                            | lm.STATUS_ST_ERROR), f"{statuses[-1]:#04x}"
    assert await env.reg_read(lm.REG_ST_SYNDROME) == every
    assert int(dut.selftest_error.value) == 1
    assert int(dut.lockstep_error.value) == 0 and not env.error_rises
    await env.pin_reset()
    await env.expect_comparing("after the reset that clears the self-test's error")


# ---------------------------------------------------------------------------
# Reset in operation
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_reset_in_operation(dut):
    """rst_n pulsed at random times while a program runs and a frame is on the line, for 1
    to 7 clocks: in the trials without a cut request the clock of the fall and the next
    are still compared and COMPARING is 0 from the 2nd edge after the fall (the shadow's
    reset input falls at the 1st, its copy in the comparator is first 1 at the next),
    with no mismatch while the copies enter reset; after the release the comparator's
    register port answers from the clock after edge 4, COMPARING rises in the clock after
    edge 5 + DELAY exactly, no mismatch before or after, and the pair then works as the
    frame model says from the reset state, halted or (boot strap low) running from
    0x000."""
    env = await started(dut, seed=206)
    rng = env.rng
    await FallingEdge(dut.clk)
    symbols = load_source(env, LOOP_PROGRAM)
    reads = 4 + DELAY + 4
    for trial in range(4):
        # The last two resets start the core from the boot strap (a jump to itself at 0).
        boot_halt = int(trial < 2)
        await poke(env, 0x020, 200)
        await set_pc(env, symbols["LOOP"])
        # RUN of a loop longer than the frame model follows; the reset comes while the
        # core runs, before, during or after the response, which is not checked.
        await env.send(fm.request(fm.CmdRun, env.next_seq()))
        await ClockCycles(dut.clk, rng.randrange(100, 6000))
        if trial % 2:
            # A request cut by the reset: the host stops sending at the reset.
            env.source.write_nowait(fm.request(fm.CmdMmioWrite, env.next_seq(),
                                               bytes([fm.SfrMmioFirst, 0x11])))
            await env.bit_times(rng.uniform(2, 30))
            env.source.clear()

        def fall():
            dut.rst_n.value = 0
            dut.boot_halt.value = boot_halt
        if trial % 2 == 0:
            # STATUS in the clock before the fall, the clock of the fall and the clocks
            # after it; the pin low for 4 to 7 clocks.
            around = await env.port_sequence(
                [(0, 1, lm.REG_STATUS, 0)] * (COMPARED_AFTER_FALL + 3), actions={1: fall})
            comparing = [status & lm.STATUS_COMPARING for status in around]
            expected = [lm.STATUS_COMPARING] * (1 + COMPARED_AFTER_FALL) + [0, 0]
            assert comparing == expected, f"trial {trial}: STATUS around the fall {around}"
            env.assert_no_error(f"trial {trial} at the fall")
            await ClockCycles(dut.clk, rng.randrange(0, 4))
        else:
            # A short pulse: the pin low for 1 to 5 clocks.
            await FallingEdge(dut.clk)
            fall()
            await ClockCycles(dut.clk, rng.randrange(1, 6))
        env.model.boot_halt = bool(boot_halt)
        await env.source.wait()
        dut.host_txd.value = 1
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # Reads in clocks 1 .. reads, clock k starting at edge k after the release.
        statuses = await env.port_sequence([(0, 1, lm.REG_STATUS, 0)] * reads)
        ids = await env.port_sequence([(0, 1, lm.REG_ID, 0)])
        comparing = [status & lm.STATUS_COMPARING for status in statuses]
        first = comparing.index(1) + 1 if any(comparing) else None
        assert first == FIRST_COMPARED_EDGE, (
            f"trial {trial}: first compared clock {first}, STATUS {statuses}")
        assert all(status == 0 for status in statuses[CMP_REGISTER_PORT_EDGE - 1:first - 1])
        assert all(status == lm.STATUS_COMPARING for status in statuses[first - 1:])
        assert ids == [lm.LOCKSTEP_ID]
        await ClockCycles(dut.clk, env.ram_banks * fm.RamBankRows + 10)
        await env.bit_times(fm.InterByteTimeoutBits + fm.IdleGapBits + 40)
        env.sink.clear()
        env.rx_buffer.clear()
        env.pending.clear()
        env.model.pin_reset()
        await env.check_state(registers=False)
        env.assert_no_error(f"trial {trial} after the reset")
        await env.command(fm.CmdInfo, expect=fm.StatusAck)
        await env.command(fm.CmdMmioWrite, bytes([fm.SfrMmioLast, trial]), expect=fm.StatusAck)
        await env.check_state()
        await env.command(fm.CmdHalt, expect=fm.StatusAck)
        await env.expect_comparing(f"trial {trial}")
