"""The command tests with 16 RAM banks (the largest data RAM), a program memory with one
clock of read latency and an odd BAUD_DIV (set in benches.py): not a multiple of the four
phases, so the HALT latency sweep meets every phase of the core. The tests whose outcome
depends on the RAM size, the program-memory timing or the phase alignment run here, with
the random command sequences (over the whole 2 KiB RAM) and a frame of every legal LEN;
the rest run in top_commands only, to keep both benches short."""

import copy

import cocotb
from lib import cover
from model import frame_model as fm
from test_commands import (  # noqa: F401  (the tests, collected by cocotb)
    ALL_REGISTERS,
    RAM_SIZE,
    REG,
    started_env,
    test_halt_latency,
    test_nak_bad_argument,
    test_step_and_run_program,
    test_worked_examples,
)


@cocotb.test()
async def test_every_legal_length(dut):
    """A frame of every legal LEN: PROG_WRITE of 1..16 words (LEN 4..34, all even lengths),
    INFO (0), MMIO_READ (1), MMIO_WRITE (2), REG_READ (3); each ACKed with its effect."""
    env = await started_env(dut, seed=113)
    rng = env.rng
    for count in range(1, fm.ProgMaxWords + 1):
        address = rng.randrange(fm.PROG_WORDS - count + 1)
        words = [rng.randrange(fm.WORD_MAX + 1) for _ in range(count)]
        await env.command(fm.CmdProgWrite, fm.prog_write_payload(address, words),
                          expect=fm.StatusAck)
    await env.command(fm.CmdInfo, expect=fm.StatusAck)
    await env.command(fm.CmdMmioWrite, bytes([fm.SfrMmioFirst + 5, 0xC9]), expect=fm.StatusAck)
    await env.command(fm.CmdMmioRead, bytes([fm.SfrMmioFirst + 5]), expect=fm.StatusAck)
    await env.command(fm.CmdRegRead, fm.reg_read_payload(RAM_SIZE - 3, 3), expect=fm.StatusAck)
    await env.check_state(registers=False)
    cover.hit("CRC-1", "every_legal_len")


# ---------------------------------------------------------------------------
# Random command sequences against the model
# ---------------------------------------------------------------------------
def random_request(env):
    """One random request: mostly legal, some with bad arguments or a bad frame."""
    rng = env.rng
    seq = env.next_seq()
    choice = rng.random()
    if choice < 0.18:
        address = rng.choice([rng.randrange(RAM_SIZE),
                              fm.DbgRegBase + rng.choice(ALL_REGISTERS), rng.randrange(0x10000)])
        limit = fm.REGISTER_LIMIT.get(address - fm.DbgRegBase) if address >= RAM_SIZE else 0xFF
        data = rng.randint(0, limit) if limit and rng.random() < 0.85 else rng.randrange(256)
        if address == REG(fm.DbgRegPch) and data > 3:
            data &= 3  # program words above 0x3FF are random, the PC stays below
        return fm.request(fm.CmdRegWrite, seq, fm.reg_write_payload(address, data))
    if choice < 0.34:
        if rng.random() < 0.5:
            address = rng.randrange(RAM_SIZE)
        else:
            address = fm.DbgRegBase + rng.choice(ALL_REGISTERS)
        count = rng.choice([1, 1, 2, 4, 14, 32, rng.randint(0, 40)])
        return fm.request(fm.CmdRegRead, seq, fm.reg_read_payload(address, count))
    if choice < 0.44:
        count = rng.randint(1, 16)
        address = rng.randrange(0x400, 0x800 - (count if rng.random() < 0.9 else 0))
        words = [rng.randrange(0x4000) for _ in range(count)]
        if rng.random() < 0.1:
            words[rng.randrange(count)] |= 0x4000
        return fm.request(fm.CmdProgWrite, seq, fm.prog_write_payload(address, words))
    if choice < 0.52:
        count = rng.randint(0, 17)
        return fm.request(fm.CmdProgRead, seq, fm.prog_read_payload(rng.randrange(0x800), count))
    if choice < 0.64:
        index = rng.choice([rng.randint(fm.SfrMmioFirst, fm.SfrMmioLast)] * 9
                           + [rng.randrange(256)])
        return fm.request(fm.CmdMmioWrite, seq, bytes([index, rng.randrange(256)]))
    if choice < 0.72:
        index = rng.choice([rng.randint(fm.SfrMmioFirst, fm.SfrMmioLast)] * 9
                           + [rng.randrange(256)])
        return fm.request(fm.CmdMmioRead, seq, bytes([index]))
    if choice < 0.93:
        command = rng.choice([fm.CmdInfo, fm.CmdStatus, fm.CmdHalt, fm.CmdRun, fm.CmdRun,
                              fm.CmdStep, fm.CmdStep, fm.CmdResetCore])
        return fm.request(command, seq)
    kind = rng.choice(["crc", "command", "length"])
    if kind == "crc":
        return fm.request(fm.CmdRegWrite, seq, fm.reg_write_payload(rng.randrange(RAM_SIZE), 0),
                          crc_xor=1 << rng.randrange(16))
    if kind == "command":
        return fm.request(rng.choice([0x07, 0x13, 0x33, 0x99]), seq, bytes(rng.randint(0, 3)))
    return fm.request(fm.CmdMmioWrite, seq, bytes(rng.choice([0, 1, 3, 5])))


@cocotb.test()
async def test_random_sequences(dut):
    """Random requests on a fixed seed; every response against the model, the whole state
    read back at intervals. The program is all jumps to themselves (random words only above
    0x3FF, where the PC is never set), so RUN, STEP and HALT stay predictable."""
    env = await started_env(dut, seed=108)
    for count in range(45):
        frame = random_request(env)
        if frame[1] in (fm.CmdRun, fm.CmdStep) and env.model.frame_check(frame) is None:
            trial = copy.deepcopy(env.model)
            try:
                trial.execute(frame)
            except fm.ModelLimit:
                # An interrupt flag and enable set by random pokes may lead the core away.
                await env.command(fm.CmdResetCore, expect=fm.StatusAck)
                frame = fm.request(frame[1], env.next_seq())
        await env.frame(frame)
        if count % 15 == 14:
            await env.check_state(registers=False)
    if not env.model.halted:
        await env.command(fm.CmdHalt, expect=fm.StatusAck)
    await env.check_state()
