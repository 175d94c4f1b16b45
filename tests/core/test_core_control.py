"""Run control of the core at the top level, with requests driven on dbg_if inside the top in
exact clocks (as the verification plan allows where a clock-exact phase is needed): halt in
each phase with its latency figure, halt on a skip, a PCL write racing a halt, halt and step
into an interrupt entry, step of each class, edges while halted and faulted, RUN and STEP
refused while faulted, core reset in each phase, boot strap 1, RUN and STEP ignored during the
RAM initialization."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from core_harness import CLOCK_PS, RESET_SYNC_EDGES, CoreBench, CoreMismatch, case_image
from model.isa_model import FAULT_UNDEFINED_OPCODE, IRQ_VECTOR, IsaModel, decode

def dry_slots(image, ram_banks, count):
    """The first `count` slots of a run from reset (a dry run of the model)."""
    model = IsaModel(ram_banks=ram_banks, program=image)
    return [model.step() for _ in range(count)]


def first_clock_at(image, ram_banks, address, occurrence=1, limit=400):
    seen = 0
    for slot in dry_slots(image, ram_banks, limit):
        if slot.pc == address and slot.kind == "retire":
            seen += 1
            if seen == occurrence:
                return slot.first_clock
    raise AssertionError(f"{address:#x} not reached {occurrence} times")


async def started(dut):
    bench = CoreBench(dut)
    await bench.start()
    return bench


async def run_again(bench, model, name, retires=None):
    """RUN two clocks from now, then lockstep to the end (or for `retires` instructions)."""
    await bench.resume(model, "run_req", bench.now_clock() + 2)
    return await bench.run_lockstep(model, name=f"{name}, after RUN",
                                    stop_after_retires=retires)


@cocotb.test()
async def test_halt_request_in_each_phase(dut):
    """halt_req in Q1..Q4 halts at that instruction's boundary, 4..1 clocks later, with PC
    the next instruction; RUN then resumes with Q1 in the clock after run_req."""
    bench = await started(dut)
    image, _symbols = case_image("halt_loop")
    slots = dry_slots(image, bench.ram_banks, 40)
    for index in (9, 10, 11, 12):
        for phase in range(1, 5):
            request = slots[index].first_clock + phase - 1
            name = f"halt in Q{phase} of slot {index}"
            model = await bench.reset_with_program(image)
            results = await bench.run_lockstep(model, halt_at=[request], name=name)
            assert model.halted and results[-1].pc == slots[index].pc, name
            assert bench.halt_latencies[-1] == (phase, 5 - phase), bench.halt_latencies[-1]
            await run_again(bench, model, name, retires=6)
    latencies = [clocks for _phase, clocks in bench.halt_latencies]
    for phase in range(1, 5):
        measured = {clocks for each_phase, clocks in bench.halt_latencies if each_phase == phase}
        print(f"FIGURE halt latency, request in Q{phase}: {max(measured)} clocks, limit 4")
    print(f"FIGURE halt latency, request to halted: max {max(latencies)} clocks over "
          f"{len(latencies)} requests, limit 4")
    assert max(latencies) <= 4


@cocotb.test()
async def test_halt_on_a_skip(dut):
    """A halt request in any clock of a taken skip or of its squashed slot halts with
    PC = skip + 2: at the skip's boundary (slot dropped) up to its Q4, at the end of the slot
    after that. The skipped word, undefined, never executes after RUN."""
    bench = await started(dut)
    image, symbols = case_image("halt_skip")
    skip_q1 = first_clock_at(image, bench.ram_banks, symbols["SKIP"])
    for offset in range(8):
        name = f"halt in clock {offset} of the skip"
        model = await bench.reset_with_program(image)
        results = await bench.run_lockstep(model, halt_at=[skip_q1 + offset], name=name)
        expected_last = ("retire", symbols["SKIP"]) if offset < 4 else \
            ("squash", symbols["SKIP"] + 1)
        assert (results[-1].kind, results[-1].pc) == expected_last, f"{name}: {results[-1]}"
        assert model.pc == symbols["AFTER"], f"{name}: halted PC {model.pc:#x}"
        await run_again(bench, model, name)


@cocotb.test()
async def test_halt_on_a_skip_that_writes_pcl(dut):
    """INCFSZ PCL,F skips and jumps at once: a halt in any clock of it or of its squashed
    slot halts with PC = next PC + 1 = 0x001."""
    bench = await started(dut)
    image, symbols = case_image("skip_pcl")
    skip_q1 = first_clock_at(image, bench.ram_banks, symbols["SKIP"])
    for offset in range(8):
        name = f"halt in clock {offset} of INCFSZ PCL"
        model = await bench.reset_with_program(image)
        await bench.run_lockstep(model, halt_at=[skip_q1 + offset], name=name)
        assert model.pc == 0x001, f"{name}: halted PC {model.pc:#x}"
        await run_again(bench, model, name)


@cocotb.test()
async def test_pcl_write_racing_a_halt(dut):
    """A halt request in Q1..Q4 of MOVWF PCL halts at its boundary with PC = the computed
    target (the write is never lost, the target has not executed); a request in the next
    clock halts after the target instruction."""
    bench = await started(dut)
    image, symbols = case_image("pcl_halt")
    jump_q1 = first_clock_at(image, bench.ram_banks, symbols["JUMP"])
    for offset in range(5):
        name = f"halt in clock {offset} of the PCL write"
        model = await bench.reset_with_program(image)
        await bench.run_lockstep(model, halt_at=[jump_q1 + offset], name=name)
        expected_pc = symbols["TARGET"] if offset < 4 else symbols["TARGET"] + 1
        assert model.pc == expected_pc, f"{name}: halted PC {model.pc:#x}"
        await run_again(bench, model, name)


@cocotb.test()
async def test_halt_into_an_interrupt_entry(dut):
    """A halt at the boundary where an entry is due: the entry is made and the core halts at
    0x008, IntReg = the next PC; RUN goes on into the ISR."""
    bench = await started(dut)
    image, symbols = case_image("halt_entry")
    set_q1 = first_clock_at(image, bench.ram_banks, symbols["SET"])
    for offset in range(4):
        name = f"halt in Q{offset + 1} of the entry instruction"
        model = await bench.reset_with_program(image)
        results = await bench.run_lockstep(model, halt_at=[set_q1 + offset], name=name)
        assert results[-1].interrupt_entry and model.pc == IRQ_VECTOR, name
        assert model.intreg == symbols["SET"] + 1
        await run_again(bench, model, name)


async def step_once(bench, model, name):
    await bench.resume(model, "step_req", bench.now_clock() + 2)
    results = await bench.run_lockstep(model, single_step=True, name=name, check_end=False)
    assert model.halted and len(results) == 1
    return results[0]


async def check_if_timing_while_halted(bench, model, pin):
    """Pin raised mid-clock m while halted: IF reads 0 in clock m + 2 and 1 in m + 3."""
    rise_clock = bench.now_clock() + 2
    model.add_irq_edge(pin, rise_clock)
    await bench.wait_clock(rise_clock)
    bench.set_irq(bench.irq_level | 1 << pin)
    for clock in (rise_clock + 2, rise_clock + 3):
        await bench.wait_clock(clock, offset_ps=1)
        await ReadOnly()
        model.advance_to(clock)
        flag = int(bench.core.obs_intcon.value) >> pin & 1
        if flag != (clock == rise_clock + 3):
            raise CoreMismatch(f"IF{pin} = {flag} in clock {clock - rise_clock} after the "
                               f"pin rose (halted)")
        bench.compare_registers(model, f"halted, IF{pin} timing")
    await RisingEdge(bench.dut.clk)
    bench.set_irq(bench.irq_level & ~(1 << pin))


@cocotb.test()
async def test_step_each_class_and_into_an_interrupt_entry(dut):
    """Boot strap 1: the core stays halted. STEP through every instruction class; a step of a
    taken skip halts at PC + 2. With GIE and IE0 set, IRQ0 raised while halted sets IF0 at the
    third edge; the next STEP runs one instruction and the entry, halted at 0x008."""
    bench = await started(dut)
    image, symbols = case_image("timing_classes")
    model = await bench.reset_with_program(image, boot_halt=1)
    steps = 0
    raised = False
    while not model.at_self_loop() and steps < 80:
        mnemonic, _operands = decode(model.program[model.pc])
        if (not raised and model.status & 0x80 and model.intcon & 0x10
                and mnemonic not in ("RETFIE", "RETURN", "RETLW")):
            await check_if_timing_while_halted(bench, model, 0)
            raised = True
            slot = await step_once(bench, model, "step into the entry")
            assert slot.interrupt_entry and model.pc == IRQ_VECTOR, "step did not enter"
        else:
            slot = await step_once(bench, model, f"step {steps}")
            if slot.skip_taken and not slot.interrupt_entry:
                assert model.pc == (slot.pc + 2) & 0x7FF, "step of a taken skip: PC + 2"
        steps += 1
    assert raised and model.at_self_loop(), f"stepping stopped at {model.pc:#x}"
    await RisingEdge(dut.clk)
    await ReadOnly()
    model.advance_to(bench.now_clock())
    bench.compare_final_state(model, "after the steps")


@cocotb.test()
async def test_fault_refuses_run_and_step_until_core_reset(dut):
    """A step that faults; edges still set IF while faulted; RUN and STEP are ignored; a core
    reset clears the fault and every register (RAM and MMIO kept) and leaves the core
    halted; RUN then runs from 0x000 into the same fault."""
    bench = await started(dut)
    image, _symbols = case_image("step_fault")
    model = await bench.reset_with_program(image, boot_halt=1)
    for index in range(5):
        slot = await step_once(bench, model, f"step {index}")
    assert slot.kind == "fault" and model.fault_code == FAULT_UNDEFINED_OPCODE
    await check_if_timing_while_halted(bench, model, 2)
    for request in ("run_req", "step_req"):
        fetches = len(bench.fetch_ps)
        clock = bench.now_clock() + 2
        await bench.pulse(request, clock)
        await bench.wait_clock(clock + 8)
        await ReadOnly()
        model.advance_to(bench.now_clock())
        bench.compare_run_state(model, f"{request} while faulted")
        bench.compare_registers(model, f"{request} while faulted")
        if len(bench.fetch_ps) != fetches:
            raise CoreMismatch(f"{request} while faulted: the core fetched")
    await bench.core_reset(model, bench.now_clock() + 2, "core reset while faulted")
    results = await run_again(bench, model, "after the core reset")
    assert results[-1].kind == "fault" and model.fault_pc == 4


@cocotb.test()
async def test_core_reset_in_each_phase(dut):
    """reset_req in Q1..Q4 of a RAM-writing instruction: at the end of the request clock the
    registers are at reset values and the core is halted; the instruction in flight has no
    effect, RAM and MMIO are kept; RUN restarts at 0x000."""
    bench = await started(dut)
    image, symbols = case_image("core_reset")
    for phase in range(1, 5):
        name = f"core reset in Q{phase}"
        model = await bench.reset_with_program(image)
        await bench.run_lockstep(model, stop_after_retires=12, name=name, check_end=False)
        request = model.clock + phase - 1
        await bench.core_reset(model, request, name)
        assert model.pc == 0 and model.halted and model.mmio[1] == 0x3C
        await run_again(bench, model, name, retires=14)


@cocotb.test()
async def test_requests_without_effect(dut):
    """run_req and step_req in each phase while running are ignored (the lockstep goes on
    undisturbed); halt_req while halted has no effect (RUN still resumes where it halted)."""
    bench = await started(dut)
    image, _symbols = case_image("halt_loop")
    model = await bench.reset_with_program(image)
    await bench.run_lockstep(model, stop_after_retires=6, name="running", check_end=False)
    first = model.clock
    for phase, request in enumerate(("run_req", "step_req", "run_req", "step_req")):
        cocotb.start_soon(bench.pulse(request, first + 4 * phase + phase))
    await bench.run_lockstep(model, stop_after_retires=8, name="run/step while running")
    request = bench.now_clock() + 4
    results = await bench.run_lockstep(model, halt_at=[request], name="halt")
    halted_pc = model.pc
    assert model.halted and results
    for offset in range(4):
        await bench.pulse("halt_req", bench.now_clock() + 2 + offset)
    await bench.wait_clock(bench.now_clock() + 3)
    await ReadOnly()
    model.advance_to(bench.now_clock())
    bench.compare_run_state(model, "halt_req while halted")
    bench.compare_registers(model, "halt_req while halted")
    assert model.pc == halted_pc
    await run_again(bench, model, "after halt_req while halted", retires=8)


@cocotb.test()
async def test_halt_request_in_a_faulting_slot(dut):
    """A halt request in each phase of the faulting instruction: the fault wins (the core
    halts faulted, at the faulting PC); after a core reset, RUN runs from 0x000 with no halt
    left over, into the same fault."""
    bench = await started(dut)
    image, _symbols = case_image("step_fault")
    fault_q1 = dry_slots(image, bench.ram_banks, 5)[4].first_clock
    for phase in range(1, 5):
        name = f"halt in Q{phase} of the faulting slot"
        model = await bench.reset_with_program(image)
        results = await bench.run_lockstep(model, halt_at=[fault_q1 + phase - 1], name=name)
        assert results[-1].kind == "fault" and model.faulted and model.pc == 4, name
        await bench.core_reset(model, bench.now_clock() + 2, f"{name}: core reset")
        results = await run_again(bench, model, name)
        assert len(results) == 5 and results[-1].kind == "fault", f"{name}: {len(results)} slots"


@cocotb.test()
async def test_run_and_step_ignored_during_initialization(dut):
    """Strap 1: run_req and step_req in clocks 0 .. RAM_BANKS x 128 - 1 of the RAM
    initialization (the first, the middle, the last two) are ignored: no fetch, halted with
    cause boot. A request in the clock after the last initialization write is taken: RUN and
    STEP there start Q1 in the next clock."""
    bench = await started(dut)
    image, _symbols = case_image("halt_loop")
    last = bench.init_clocks - 1
    for late_request in ("run_req", "step_req"):
        model, release_ps = await bench.release_reset(image, boot_halt=1)
        # Model clock 0 is clock 0 of the initialization.
        bench.origin_ps = release_ps + (RESET_SYNC_EDGES - 0.5) * CLOCK_PS
        for request, clock in (("run_req", 0), ("step_req", 1), ("run_req", last // 2),
                               ("step_req", last - 1)):
            await bench.pulse(request, clock)
        if bench.fetch_ps:
            raise CoreMismatch(f"a fetch during the initialization, clock "
                               f"{bench.clock_of(bench.fetch_ps[0])}")
        bench.compare_run_state(model, "requests during the initialization")
        # One more in the clock of the last write, then the one that counts right after it:
        # the lockstep finds the first fetch in the clock after that one, not earlier.
        await bench.pulse("run_req", last)
        await bench.resume(model, late_request, last + 1)
        results = await bench.run_lockstep(model, stop_after_retires=6,
                                           single_step=late_request == "step_req",
                                           name=f"{late_request} right after the initialization")
        assert results and results[0].first_clock == last + 2
