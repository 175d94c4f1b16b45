"""Payload ownership between frame_rx and cmd_exec at the smallest BAUD_DIV: PROG_WRITE
frames sent back to back without waiting for the responses, each 16-word frame followed at
once by another PROG_WRITE elsewhere, so that the next frame's bytes arrive while cmd_exec
still writes the previous one's words. Every response in order against the model, every
word read back (PROG_READ and the memory directly). The clocks of payload_hold per frame
are measured against the earliest arrival of the next payload byte."""

import cocotb
from cocotb.triggers import FallingEdge
from model import frame_model as fm
from release_env import BAUD_DIV, started_env

# Frame start to first payload byte: SOF, CMD, SEQ, LEN, 10 bits each, 16 ticks a bit.
FIRST_PAYLOAD_CLOCKS = 4 * 10 * 16 * BAUD_DIV


async def hold_lengths(dut, lengths):
    """Clocks of every payload_hold pulse."""
    hold = dut.u_top.host_command.payload_hold
    count = 0
    while True:
        await FallingEdge(dut.clk)
        if int(hold.value):
            count += 1
        elif count:
            lengths.append(count)
            count = 0


async def send_back_to_back(env, frames):
    expected = [env.model.execute(frame) for frame in frames]
    await env.send(b"".join(frames))
    for frame, modelled in zip(frames, expected):
        actual = await env.receive()
        assert fm.response_matches(modelled, actual), (
            f"frame {frame[:6].hex()}..: expected {modelled}, got {actual}")
        assert modelled.status == fm.StatusAck, f"the model refuses {frame.hex()}"
    await env.expect_silence(bits=40)


def random_words(rng, count):
    return [rng.randrange(fm.WORD_MAX + 1) for _ in range(count)]


@cocotb.test()
async def test_back_to_back_prog_writes(dut):
    env = await started_env(dut, seed=51)
    rng = env.rng
    lengths = []
    monitor = cocotb.start_soon(hold_lengths(dut, lengths))
    # Pairs of 16-word frames, the second far from the first; then 16-word frames each
    # followed by a short one.
    frames = []
    written = []
    for pair in range(8):
        for base in (0x000 + 0x20 * pair, 0x700 - 0x20 * pair):
            frames.append(fm.request(fm.CmdProgWrite, env.next_seq(),
                                     fm.prog_write_payload(base, random_words(rng, 16))))
            written.append((base, 16))
    await send_back_to_back(env, frames)
    frames = []
    for pair in range(6):
        long_base = 0x300 + 0x40 * pair
        short_base = 0x7F0 - 0x10 * pair
        short_count = (1, 2, 8, 15, 3, 16)[pair]
        frames.append(fm.request(fm.CmdProgWrite, env.next_seq(),
                                 fm.prog_write_payload(long_base, random_words(rng, 16))))
        frames.append(fm.request(fm.CmdProgWrite, env.next_seq(),
                                 fm.prog_write_payload(short_base, random_words(rng, short_count))))
        written += [(long_base, 16), (short_base, short_count)]
    await send_back_to_back(env, frames)
    monitor.cancel()
    for base, count in written:
        await env.command(fm.CmdProgRead, fm.prog_read_payload(base, count), expect=fm.StatusAck)
    await env.check_state()
    assert len(lengths) >= len(written), f"{len(lengths)} holds for {len(written)} frames"
    dut._log.info("payload_hold: %d holds, longest %d clocks; next payload byte at the "
                  "earliest %d clocks after a hand-over", len(lengths), max(lengths),
                  FIRST_PAYLOAD_CLOCKS)
    assert max(lengths) < FIRST_PAYLOAD_CLOCKS, f"payload_hold for {max(lengths)} clocks"
