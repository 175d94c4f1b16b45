"""Random instruction streams on fixed seeds, compared with the model slot by slot (fetch,
retire PC, W, STATUS and the other registers, the written location) and at the end (all RAM
through u_data_ram.storage, MMIO, run state); random RAM deposited after the initialization;
streams that end in a fault of each kind; block reset in operation."""

import random

import cocotb
from cocotb.triggers import Timer

from core_harness import CLOCK_PS, CoreBench
from model.isa_model import FAULT_NAMES, FAULT_RAM_RANGE
from random_program import FAULT_KINDS, generate

STREAM_COUNT = 60
STREAM_LENGTH = 160
RESET_RUNS = 6
IRQ_STREAM_COUNT = 24


def random_ram(rng, size):
    return bytes(rng.randrange(256) for _ in range(size))


@cocotb.test()
async def test_random_streams(dut):
    """The first stream starts from the RAM as the initialization leaves it (all zero, from
    the simulator's random initial state), the others from freshly randomised RAM deposited
    after the initialization. Every other stream ends in a fault, the kinds in turn."""
    rng = random.Random(0xC0DE)
    bench = CoreBench(dut)
    await bench.start()
    kinds = [kind for kind in FAULT_KINDS if kind != FAULT_RAM_RANGE or bench.ram_banks < 16]
    retired = 0
    faults = []
    for stream in range(STREAM_COUNT):
        await bench.enter_reset()
        ram = bytes(bench.ram_bytes) if stream == 0 else random_ram(rng, bench.ram_bytes)
        end_fault = kinds[(stream // 2) % len(kinds)] if stream % 2 else None
        image, slots = generate(rng, ram, bench.ram_banks, STREAM_LENGTH, end_fault)
        model = await bench.reset_with_program(image, ram=None if stream == 0 else ram)
        results = await bench.run_lockstep(model, max_slots=slots + 4, name=f"stream {stream}")
        if end_fault is None:
            assert results[-1].kind == "retire" and model.at_self_loop(), \
                f"stream {stream} did not reach its end"
        else:
            assert results[-1].kind == "fault" and results[-1].fault_code == end_fault, \
                f"stream {stream}: expected {FAULT_NAMES[end_fault]} at the end"
            faults.append(end_fault)
        retired += sum(1 for slot in results if slot.kind == "retire")
    assert set(faults) == set(kinds)
    dut._log.info("random streams: %d instructions compared", retired)


@cocotb.test()
async def test_reset_in_operation(dut):
    """rst_n asserted at a random moment mid-program; after release the program runs again
    from 0x000 and matches the model from reset (RAM restored to the first run's content)."""
    rng = random.Random(0x5EED)
    bench = CoreBench(dut)
    await bench.start()
    for run in range(RESET_RUNS):
        await bench.enter_reset()
        ram = random_ram(rng, bench.ram_bytes)
        image, slots = generate(rng, ram, bench.ram_banks, 80)
        model = await bench.reset_with_program(image, ram=ram)
        stop_after = rng.randrange(5, 60)
        await bench.run_lockstep(model, max_slots=slots + 4, name=f"reset run {run} first",
                                 stop_after_retires=stop_after, check_end=False)
        # Asynchronous assertion anywhere inside the next instruction.
        await Timer(rng.randrange(1, 4 * CLOCK_PS), unit="ps")
        dut.rst_n.value = 0
        model = await bench.reset_with_program(image, ram=ram)
        assert model.pc == 0 and model.sp() == 0
        results = await bench.run_lockstep(model, max_slots=slots + 4,
                                           name=f"reset run {run} after reset")
        assert results[0].pc == 0 and model.at_self_loop(), f"reset run {run} did not finish"


@cocotb.test()
async def test_random_streams_with_irq_edges(dut):
    """IRQ edges at random clocks on random pins while random streams run with GIE and every
    IE set at the start (the streams then write STATUS and INTCON at random). The ISR clears
    the flags and returns with BANK and W changed, so what follows an entry is not the planned
    stream; the model still predicts every slot until a fault, a self loop or the slot
    limit."""
    rng = random.Random(0x1E0)
    bench = CoreBench(dut)
    await bench.start()
    entries = 0
    for stream in range(IRQ_STREAM_COUNT):
        await bench.enter_reset()
        ram = random_ram(rng, bench.ram_bytes)
        image, slots = generate(rng, ram, bench.ram_banks, STREAM_LENGTH, interrupts=True)
        model = await bench.reset_with_program(image, ram=ram)
        edges = []
        for _ in range(4):
            rise_clock = rng.randrange(40, 4 * slots)
            edges.append((rng.randrange(4), rise_clock, rise_clock + rng.randrange(3, 40)))
        results = await bench.run_lockstep(model, max_slots=slots + 200, irq_edges=edges,
                                           name=f"irq stream {stream}")
        entries += sum(1 for slot in results if slot.interrupt_entry)
    dut._log.info("random streams with IRQ edges: %d interrupt entries", entries)
    assert entries >= IRQ_STREAM_COUNT // 4, f"only {entries} interrupt entries"
