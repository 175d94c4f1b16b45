"""Faults planted in the copies of overseer_seq_lockstep (a flop deposited with one bit
inverted, an output held by a force), in every compare group, in the shadow and in the
master: detected within the specification's latency (lockstep_error from 1 clock after a
shadow difference, DELAY + 1 after a master difference; the requirement: within DELAY + 1)
with that group's syndrome. A planted fault breaks the faulted copy's own invariants, so
this bench is built without the copies' bound checkers; the comparator's and the pair's
checkers are on."""

import cocotb
from cocotb.triggers import ClockCycles, ValueChange

from model import frame_model as fm
from model import lockstep_model as lm
from pair_env import DELAY, recover, started, syndrome_of
from top.top_env import CLOCK_PS, now_ps


FLOP_BITS = {lm.GROUP_ROM_BUS: 11, lm.GROUP_UART: 1, lm.GROUP_MMIO_VALUE: 80,
             lm.GROUP_MMIO_EVENT: 10, lm.GROUP_STATUS: 3}


@cocotb.test()
async def test_flop_faults(dut):
    """One flop inverted (deposited in the middle of a clock, at a random time) in the
    shadow and in the master, in each group, with the core running: lockstep_error from
    the clock after (shadow) and DELAY + 1 clocks after (master), within the requirement's
    DELAY + 1, the syndrome naming that group only. The latencies are printed, then
    checked."""
    env = await started(dut, seed=203)
    rng = env.rng
    bound = DELAY + 1
    latencies = {}
    for side in ("u_shadow", "u_master"):
        for group in range(len(lm.PAIR_GROUPS)):
            await env.command(fm.CmdRun, expect=fm.StatusAck)
            await ClockCycles(dut.clk, rng.randrange(4, 200))
            await env.flip_flop(side, group, rng.randrange(FLOP_BITS[group]))
            latency = await env.clocks_to_error(DELAY + 4)
            name = lm.PAIR_GROUPS[group][0]
            latencies[(side, name)] = latency
            syndrome = await env.reg_read(lm.REG_SYNDROME)
            assert syndrome == syndrome_of(group), f"{side} {name}: syndrome {syndrome:#04x}"
            status = await env.reg_read(lm.REG_STATUS)
            assert status & lm.STATUS_ERROR and not status & lm.STATUS_ST_ERROR
            await recover(env)
    for side in ("u_shadow", "u_master"):
        figures = ", ".join(f"{name} {latencies[(side, name)]}" for name, _ in lm.PAIR_GROUPS)
        print(f"FIGURE lockstep_pair single-flop fault latency, {side[2:]}, DELAY {DELAY}: "
              f"{figures} clocks (limit DELAY + 1 = {bound})")
    # The requirement's bound first, then the specification's latencies exactly.
    for (side, name), latency in latencies.items():
        assert latency is not None and latency <= bound, (
            f"{side} {name}: error after {latency} clocks, the requirement's bound is "
            f"DELAY + 1 = {bound}")
    for (side, name), latency in latencies.items():
        expected = 1 if side == "u_shadow" else DELAY + 1
        assert latency == expected, f"{side} {name}: error after {latency} clocks"


async def first_change(signal):
    await ValueChange(signal)
    return now_ps()


async def stuck_case(env, name, handle, frame, watched, expected_latency, group):
    """Force handle at its present value, send frame (answered by the master as the frame
    model says, unless the master's line is the stuck one), and check the error: latency
    from the first change of watched (the copy's output that the stuck one should follow),
    and the syndrome."""
    env.force(handle, int(handle.value))
    try:
        change = cocotb.start_soon(first_change(watched))
        expected = env.model.execute(frame)
        await env.send(frame)
        if watched is env.dut.uart_txd or watched is env.dut.mmio_value:
            answer = await env.receive()
            assert fm.response_matches(expected, answer), f"{name}: answered {answer}"
        else:
            await env.expect_silence()
        changed_ps = await change
        assert env.error_rises, f"{name}: no error"
        latency = round((env.error_rises[0] - changed_ps) / CLOCK_PS)
        assert latency == expected_latency, (
            f"{name}: error {latency} clocks after the output changed")
        syndrome = await env.reg_read(lm.REG_SYNDROME)
        assert syndrome == syndrome_of(group), f"{name}: syndrome {syndrome:#04x}"
    finally:
        env.release(handle)
    await recover(env)


@cocotb.test()
async def test_stuck_outputs(dut):
    """Outputs held by a force at their present value while they should move: the shadow's
    UART line (lockstep_error DELAY + 1 clocks after the master's response starts), the
    shadow's MMIO registers under a host MMIO_WRITE (DELAY + 1 clocks after the master's
    pins change), the master's UART line (one clock after the shadow's start bit; the
    host gets no answer)."""
    env = await started(dut, seed=204)
    shadow = env.side("u_shadow")
    master = env.side("u_master")
    await stuck_case(env, "shadow UART", shadow.u_uart_tx.line_q,
                     fm.request(fm.CmdInfo, env.next_seq()), dut.uart_txd, DELAY + 1,
                     lm.GROUP_UART)
    index = fm.SfrMmioFirst + env.rng.randrange(fm.MmioCount)
    await stuck_case(env, "shadow MMIO", shadow.u_mmio_regs.register_q,
                     fm.request(fm.CmdMmioWrite, env.next_seq(), bytes([index, 0xA5])),
                     dut.mmio_value, DELAY + 1, lm.GROUP_MMIO_VALUE)
    await stuck_case(env, "master UART", master.u_uart_tx.line_q,
                     fm.request(fm.CmdInfo, env.next_seq()), shadow.uart_txd, 1,
                     lm.GROUP_UART)
