"""crc16 against the independent reference binascii.crc_hqx(data, 0xFFFF): the
check value, random strings of every length up to 64 bytes with random enable gaps,
clear between strings and in the middle of one, reset in operation."""

import binascii
import random

import cocotb
from cocotb.triggers import FallingEdge

from unit_harness import as_int, reset, start_clock

CRC_INIT = 0xFFFF
CHECK_STRING = b"123456789"
CHECK_VALUE = 0x29B1
MAX_STRING = 64


def reference_crc(data):
    return binascii.crc_hqx(bytes(data), CRC_INIT)


async def idle_inputs(dut):
    dut.clear.value = 0
    dut.enable.value = 0
    dut.data_in.value = 0


async def clear_crc(dut):
    dut.clear.value = 1
    dut.enable.value = 0
    await FallingEdge(dut.clk)
    dut.clear.value = 0
    assert as_int(dut.crc_out) == CRC_INIT, f"after clear crc_out = {as_int(dut.crc_out):#06x}"


async def feed_and_check(dut, data, rng=None, gap_probability=0.0):
    """Feed data one byte a clock (with random idle clocks) and check the registered
    output after every byte and every idle clock against the reference."""
    fed = bytearray()
    for value in data:
        while rng is not None and rng.random() < gap_probability:
            dut.enable.value = 0
            dut.data_in.value = rng.randrange(256)  # ignored without enable
            await FallingEdge(dut.clk)
            assert as_int(dut.crc_out) == reference_crc(fed), "crc changed without enable"
        dut.enable.value = 1
        dut.data_in.value = value
        await FallingEdge(dut.clk)
        fed.append(value)
        expected = reference_crc(fed)
        actual = as_int(dut.crc_out)
        assert actual == expected, (
            f"after {len(fed)} bytes {bytes(fed).hex()}: crc_out {actual:#06x}, expected {expected:#06x}"
        )
    dut.enable.value = 0
    return reference_crc(fed)


@cocotb.test()
async def test_check_value(dut):
    """CRC-16/CCITT with init 0xFFFF over '123456789' is 0x29B1."""
    assert reference_crc(CHECK_STRING) == CHECK_VALUE
    start_clock(dut)
    await idle_inputs(dut)
    await reset(dut)
    await clear_crc(dut)
    final = await feed_and_check(dut, CHECK_STRING)
    await FallingEdge(dut.clk)
    assert as_int(dut.crc_out) == CHECK_VALUE == final


@cocotb.test()
async def test_random_strings_with_clear(dut):
    """Random strings of every length 0..64 (twice each, shuffled), random idle clocks,
    clear between strings."""
    rng = random.Random(16_1021)
    start_clock(dut)
    await idle_inputs(dut)
    await reset(dut)
    lengths = list(range(MAX_STRING + 1)) * 2
    rng.shuffle(lengths)
    for length in lengths:
        await clear_crc(dut)
        data = bytes(rng.randrange(256) for _ in range(length))
        await feed_and_check(dut, data, rng, gap_probability=0.3)
        # The value holds while enable is low.
        for _ in range(rng.randint(0, 3)):
            dut.data_in.value = rng.randrange(256)
            await FallingEdge(dut.clk)
            assert as_int(dut.crc_out) == reference_crc(data)


@cocotb.test()
async def test_clear_in_mid_string(dut):
    """A clear in the middle of a string restarts the CRC from 0xFFFF."""
    rng = random.Random(77)
    start_clock(dut)
    await idle_inputs(dut)
    await reset(dut)
    for _ in range(50):
        await clear_crc(dut)
        await feed_and_check(dut, bytes(rng.randrange(256) for _ in range(rng.randint(1, 10))))
        await clear_crc(dut)
        await feed_and_check(dut, bytes(rng.randrange(256) for _ in range(rng.randint(1, 10))))


@cocotb.test()
async def test_reset_in_operation(dut):
    """Reset in the middle of a string, then a clean string after clear."""
    rng = random.Random(5)
    start_clock(dut)
    await idle_inputs(dut)
    await reset(dut)
    await clear_crc(dut)
    await feed_and_check(dut, bytes(rng.randrange(256) for _ in range(7)))
    await reset(dut)
    await clear_crc(dut)
    await feed_and_check(dut, CHECK_STRING)
    assert as_int(dut.crc_out) == CHECK_VALUE
