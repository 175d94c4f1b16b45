"""Interrupt tests at the top level, compared with the model slot by slot, with the expected
outcome of each corner case also stated from the specification's tables: IRQ-to-IF timing,
an IRQ edge in every phase of a taken skip (DECFSZ, INCFSZ, BTFSC, BTFSS) and of its squashed
slot, RETFIE in and outside an ISR, an IRQ edge racing an INTCON write and the window of
hardware sets an INTCON write keeps, GIE and IE written at the boundary, every IE/IF
combination; and the clocks-per-instruction figure by class."""

import cocotb

from core_harness import (NOMINAL_CLOCK_MHZ, TIMING_BY_CLASS, CoreBench, case_image,
                          source_image)
from model.isa_model import FAULT_RETFIE_OUTSIDE, IRQ_VECTOR, IsaModel, decode
from lib import cover

PULSE_CLOCKS = 6
TIMING_CLASSES = ("byte", "bit", "literal", "jump", "return", "skip", "squashed slot",
                  "interrupt entry", "fault")

# Skipping instruction on RAM 0x020 and the operand that makes it taken, for irq_skip.asm.
SKIPS = {"DECFSZ": (0x0BA0, 0x01), "INCFSZ": (0x0FA0, 0xFF), "BTFSC": (0x1820, 0xFE),
         "BTFSS": (0x1C20, 0x01)}


def first_clock_of(image, address, ram_banks, limit=400):
    """Model clock of the Q1 of the first instruction executed at address (a dry run)."""
    model = IsaModel(ram_banks=ram_banks, program=image)
    for _ in range(limit):
        slot = model.step()
        if slot.pc == address and slot.kind == "retire":
            return slot.first_clock
    raise AssertionError(f"address {address:#x} never reached")


def retires_until(image, address, ram_banks, limit=400):
    """Instructions retired up to and including the first one at address (a dry run)."""
    model = IsaModel(ram_banks=ram_banks, program=image)
    retired = 0
    for _ in range(limit):
        slot = model.step()
        retired += slot.kind == "retire"
        if slot.pc == address and slot.kind == "retire":
            return retired
    raise AssertionError(f"address {address:#x} never reached")


async def run_with_edges(bench, image, edges, name, max_slots=600):
    model = await bench.reset_with_program(image)
    results = await bench.run_lockstep(model, max_slots=max_slots, irq_edges=edges, name=name)
    return model, results


def entries_of(results):
    return [slot for slot in results if slot.interrupt_entry]


async def started(dut):
    bench = CoreBench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_irq_on_taken_skip_every_phase(dut):
    """The IRQ0 pin first sampled at each edge from Q4 of the instruction before the skip to
    Q4 of the squashed slot. By the specification's table: entry at the skip's own boundary
    (squashed slot dropped) for edges up to its Q2, at the squashed slot's boundary for
    edges from the skip's Q3 to the slot's Q2, IntReg = skip + 2 in both; later edges enter
    after the instruction that follows."""
    bench = await started(dut)
    for skip in SKIPS:
        skip_word, operand = SKIPS[skip]
        image, symbols = case_image("irq_skip", SKIP_WORD=skip_word, OPERAND=operand)
        assert decode(skip_word)[0] == skip
        skip_pc, after = symbols["SKIP"], symbols["AFTER"]
        assert after == skip_pc + 2
        skip_q1 = first_clock_of(image, skip_pc, bench.ram_banks)
        outcomes = {}
        for edge in range(-2, 8):  # pin first sampled at the edge starting clock skip_q1 + edge
            rise_clock = skip_q1 + edge - 1
            name = f"{skip}: pin first sampled at the edge starting skip clock {edge}"
            model, results = await run_with_edges(bench, image,
                                                  [(0, rise_clock, rise_clock + PULSE_CLOCKS)],
                                                  name)
            entries = entries_of(results)
            assert len(entries) == 1 and model.ram[0x50] == 1, f"{name}: {len(entries)} entries"
            entry = entries[0]
            if edge <= 1:
                expected = ("retire", skip_pc, after)
            elif edge <= 5:
                expected = ("squash", skip_pc + 1, after)
            else:
                expected = ("retire", after, after + 1)
            assert (entry.kind, entry.pc, model.intreg) == expected, \
                f"{name}: entry at ({entry.kind}, {entry.pc:#x}), IntReg {model.intreg:#x}; " \
                f"the specification says {expected}"
            assert all(slot.pc != skip_pc + 1 or slot.kind == "squash" for slot in results)
            outcomes[edge] = (entry.kind, entry.pc)
        dut._log.info("%s: entry by edge %s", skip, outcomes)
    cover.hit("IRQ-2", *(f"phase{phase}" for phase in range(1, 9)))


@cocotb.test()
async def test_irq_on_a_skip_that_writes_pcl(dut):
    """INCFSZ PCL,F skips and jumps at once (next PC 0x000): an entry at its boundary or at
    the squashed slot's saves next PC + 1 = 0x001."""
    bench = await started(dut)
    image, symbols = case_image("skip_pcl")
    skip_q1 = first_clock_of(image, symbols["SKIP"], bench.ram_banks)
    for edge in range(-2, 6):
        rise_clock = skip_q1 + edge - 1
        name = f"INCFSZ PCL: pin first sampled at the edge starting skip clock {edge}"
        model, results = await run_with_edges(bench, image,
                                              [(0, rise_clock, rise_clock + PULSE_CLOCKS)], name)
        entries = entries_of(results)
        assert len(entries) == 1 and model.ram[0x50] == 1, f"{name}: {len(entries)} entries"
        expected = ("retire", symbols["SKIP"]) if edge <= 1 else ("squash", 0x000)
        assert (entries[0].kind, entries[0].pc) == expected and model.intreg == 0x001, \
            f"{name}: entry at ({entries[0].kind}, {entries[0].pc:#x}), IntReg {model.intreg:#x}"
        assert model.pc == symbols["DONE"]


@cocotb.test()
async def test_if_timing_and_due_at_q4(dut):
    """IF reads 1 from the third edge after the pin is first sampled high: a MOVF INTCON,W in
    Q3 sees it only when the pin was sampled at or before the edge starting its Q1. With GIE
    and IE0 set, an IF set at the edge starting Q4 is due at this boundary, one set at the
    edge ending Q4 at the next."""
    bench = await started(dut)
    image, symbols = case_image("if_timing")
    probe_q1 = first_clock_of(image, symbols["PROBE"], bench.ram_banks)
    for pin in range(4):
        for offset in range(-4, 2):
            rise_clock = probe_q1 + offset
            model = await bench.reset_with_program(image)
            await bench.run_lockstep(model, irq_edges=[(pin, rise_clock, rise_clock + 3)],
                                     name=f"IF timing pin {pin} rise at probe clock {offset}",
                                     stop_after_retires=retires_until(image, symbols["PROBE"],
                                                                      bench.ram_banks))
            seen = bool(model.w & (1 << pin))
            # Visible in Q3 (probe_q1 + 2) when rise_clock + 3 <= probe_q1 + 2.
            assert seen == (offset <= -1), f"pin {pin} offset {offset}: MOVF INTCON saw {seen}"
    target = symbols["TARGET"]
    target_q1 = first_clock_of(image, target, bench.ram_banks)
    for offset in range(-4, 2):
        rise_clock = target_q1 + offset  # IF from clock rise_clock + 3
        model, results = await run_with_edges(bench, image,
                                              [(0, rise_clock, rise_clock + 3)],
                                              f"due at Q4: rise at target clock {offset}")
        entry = [slot for slot in entries_of(results) if slot.pc >= target - 3]
        expected_pc = target if rise_clock + 3 <= target_q1 + 3 else target + 1
        if rise_clock + 3 <= target_q1 - 1:
            expected_pc = target - 1  # already set during the previous instruction's Q4
        assert entry and entry[0].pc == expected_pc, \
            f"offset {offset}: entry at {[hex(slot.pc) for slot in entry]}, " \
            f"expected {expected_pc:#x}"


@cocotb.test()
async def test_retfie_inside_isr(dut):
    """Nothing pending: RETFIE is a plain return, no re-entry. IRQ0 and IRQ1 together: the ISR
    clears IF0 only and RETFIE re-enters at once for IF1, with IntReg = the RETFIE target."""
    bench = await started(dut)
    image, symbols = case_image("retfie_isr")
    rise_clock = first_clock_of(image, symbols["MAIN"] + 8, bench.ram_banks)
    for pins, expected_entries in (((0,), 1), ((1,), 1), ((0, 1), 2)):
        edges = [(pin, rise_clock, rise_clock + PULSE_CLOCKS) for pin in pins]
        model, results = await run_with_edges(bench, image, edges, f"retfie_isr pins {pins}")
        entries = entries_of(results)
        assert len(entries) == expected_entries == model.ram[0x60], \
            f"pins {pins}: {len(entries)} entries, counter {model.ram[0x60]}"
        assert model.int_en == 1 and model.pc == symbols["DONE"]
        # Each entry is taken after a NOP of main, or (the second) at the RETFIE itself.
        assert entries[0].saved_intreg == entries[0].pc + 1
        if expected_entries == 2:
            second = entries[1]
            assert decode(second.word)[0] == "RETFIE" and second.next_pc == IRQ_VECTOR
            assert second.saved_intreg == entries[0].saved_intreg, \
                "re-entry must save the RETFIE target"
        retfies = [slot for slot in results if decode(slot.word)[0] == "RETFIE"]
        assert len(retfies) == expected_entries and all(slot.kind == "retire" for slot in retfies)
    cover.hit("IRQ-3", "inside_nothing_pending", "inside_flag_pending")


@cocotb.test()
async def test_retfie_outside_isr_faults(dut):
    """RETFIE with no interrupt in service faults: at reset, and after an ISR has returned."""
    bench = await started(dut)
    image, _symbols = case_image("retfie_outside")
    model, results = await run_with_edges(bench, image, [], "retfie_outside")
    assert results[-1].fault_code == FAULT_RETFIE_OUTSIDE and model.faulted
    image, symbols = case_image("retfie_after_isr")
    model, results = await run_with_edges(bench, image, [], "retfie after the ISR returned")
    assert len(entries_of(results)) == 1
    assert results[-1].kind == "fault" and results[-1].fault_code == FAULT_RETFIE_OUTSIDE
    assert model.fault_pc == symbols["LATE"] and model.int_en == 1
    cover.hit("IRQ-3", "outside")


@cocotb.test()
async def test_irq_edge_racing_intcon_write(dut):
    """IF0 set by the pin at each edge around an INTCON write (GIE off): a read-modify-write
    setting IE1, a plain write of IE2 only, and a BCF clearing IF0 that software had set. A
    flag set by hardware in the writing slot (the edges from the boundary that starts its
    Q1 up to the write's own edge ending Q4) is never lost; one set before that boundary is
    cleared by the plain write and the BCF."""
    bench = await started(dut)
    image, symbols = case_image("intcon_race")
    for label in ("RMW", "WRITE", "CLEAR"):
        first_clock = first_clock_of(image, symbols[label], bench.ram_banks)
        for offset in range(-1, 6):  # IF0 reads 1 from clock first_clock + offset
            rise_clock = first_clock + offset - 3
            model = await bench.reset_with_program(image)
            await bench.run_lockstep(model, irq_edges=[(0, rise_clock, rise_clock + 2)],
                                     name=f"intcon race {label}: IF from clock {offset:+d}",
                                     stop_after_retires=retires_until(image, symbols[label],
                                                                      bench.ram_banks) + 1)
            expected = label == "RMW" or offset >= 0
            assert bool(model.intcon & 0x01) == expected, \
                f"{label} IF from clock {offset:+d}: IF0 = {model.intcon & 1}"


@cocotb.test()
async def test_intcon_write_window_of_hardware_sets(dut):
    """IF0 set by the pin at every edge over the two slots before an INTCON write that clears
    IF and over the write's own slot (GIE off): a MOVWF with W = IE2 only, a CLRF, and the
    second of two CLRFs back to back. The write keeps exactly the sets from the boundary
    that starts its Q1 (IF visible in its Q1) up to its own edge ending Q4; a set one edge
    before that boundary, or at the boundary two slots back, is cleared. Before the second
    CLRF, a set in the first one's window survives the first write and is cleared by the
    second; a set at the boundary between them survives both."""
    bench = await started(dut)
    image, symbols = case_image("intcon_window")
    assert symbols["SECOND"] == symbols["FIRST"] + 1
    for label in ("WRITE", "CLEAR", "SECOND"):
        write_q1 = first_clock_of(image, symbols[label], bench.ram_banks)
        retires = retires_until(image, symbols[label], bench.ram_banks)
        kept = []
        for offset in range(-8, 5):  # IF0 reads 1 from clock write_q1 + offset
            rise_clock = write_q1 + offset - 3
            model = await bench.reset_with_program(image)
            await bench.run_lockstep(model, irq_edges=[(0, rise_clock, rise_clock + 2)],
                                     name=f"INTCON window {label}: IF from clock {offset:+d}",
                                     stop_after_retires=retires + 1)
            flag = model.intcon & 0x01
            assert flag == (offset >= 0), \
                f"{label}, IF0 set at the edge starting clock {offset:+d} of the write slot: " \
                f"IF0 = {flag} after the write"
            if flag:
                kept.append(offset)
        dut._log.info("%s: IF0 kept for sets visible from clock %s", label, kept)
    # Right after the first CLRF: its window (relative to the second CLRF's Q1) is -4..0.
    second_q1 = first_clock_of(image, symbols["SECOND"], bench.ram_banks)
    retires = retires_until(image, symbols["FIRST"], bench.ram_banks)
    for offset in range(-5, 1):
        rise_clock = second_q1 + offset - 3
        model = await bench.reset_with_program(image)
        await bench.run_lockstep(model, irq_edges=[(0, rise_clock, rise_clock + 2)],
                                 name=f"INTCON window FIRST: IF from clock {offset:+d}",
                                 stop_after_retires=retires)
        flag = model.intcon & 0x01
        assert flag == (offset >= -4), \
            f"first CLRF, IF0 set at the edge starting clock {offset:+d} of the second: " \
            f"IF0 = {flag} after the first write"
    cover.hit("IRQ-4", "sweep_both_limits")


@cocotb.test()
async def test_if_kept_by_intcon_write_is_due_at_its_boundary(dut):
    """GIE on, MOVWF INTCON with W = IE0 only: an IF0 set at the boundary that starts the
    write is kept and, being set during Q4, makes the interrupt due at the write's own
    boundary, as do sets at the edges ending Q1..Q3; a set at the write's edge ending Q4 is
    due at the next boundary; a set before the write's slot is cleared and never enters."""
    bench = await started(dut)
    image, symbols = case_image("intcon_window_due")
    write = symbols["WRITE"]
    write_q1 = first_clock_of(image, write, bench.ram_banks)
    for offset in range(-8, 5):  # IF0 reads 1 from clock write_q1 + offset
        rise_clock = write_q1 + offset - 3
        name = f"INTCON write due: IF from clock {offset:+d}"
        model, results = await run_with_edges(bench, image, [(0, rise_clock, rise_clock + 2)],
                                              name)
        entries = [slot.pc for slot in entries_of(results)]
        if offset < 0:
            expected = []
        elif offset <= 3:
            expected = [write]
        else:
            expected = [write + 1]
        assert entries == expected, \
            f"{name}: entries at {[hex(pc) for pc in entries]}, expected " \
            f"{[hex(pc) for pc in expected]}"
        assert model.ram[0x50] == len(expected) and model.pc == symbols["DONE"], name


@cocotb.test()
async def test_gie_and_ie_written_at_the_boundary(dut):
    """BSF STATUS,7 with a flag pending enters at its own boundary; BCF STATUS,7 and an INTCON
    write clearing IE0 prevent entry at their boundary though IF0 is set during them."""
    bench = await started(dut)
    image, symbols = case_image("gie_pending")
    _model, results = await run_with_edges(bench, image, [], "GIE set with a flag pending")
    entries = entries_of(results)
    assert len(entries) == 1 and entries[0].pc == symbols["SET"]
    for label, block_word in (("GIE", 0x1391), ("IE", 0x0192)):  # BCF STATUS,7; CLRF INTCON
        image, symbols = case_image("gie_block", BLOCK_WORD=block_word)
        block_q1 = first_clock_of(image, symbols["BLOCK"], bench.ram_banks)
        # IF0 visible from Q1 (set at the boundary that starts the blocking instruction),
        # Q2, Q3 or Q4.
        for offset in (0, 1, 2, 3):
            rise_clock = block_q1 + offset - 3
            _model, results = await run_with_edges(bench, image,
                                                   [(0, rise_clock, rise_clock + 2)],
                                                   f"{label} cleared, IF from clock {offset}")
            assert not entries_of(results), f"{label} cleared at the boundary: entry taken"


@cocotb.test()
async def test_every_ie_if_combination(dut):
    """Every IE and IF value written by software, with GIE 1 and 0: an entry exactly when
    GIE = 1 and IE & IF != 0 (175 of the 256 combinations)."""
    bench = await started(dut)
    lines = ["        GOTO    main", "        ORG     8", "        CLRF    0x12",
             "        INCF    0x10, F", "        RETFIE", "main:   MOVLB   16",
             "        MOVLW   0x50", "        MOVWF   0x15", "        CLRF    0x10",
             "        BSF     0x11, 7"]
    for gie in (1, 0):
        if not gie:
            lines.append("        BCF     0x11, 7")
        for value in range(256):
            lines += [f"        MOVLW   {value:#x}", "        MOVWF   0x12"]
    lines.append("done:   GOTO    done")
    image, _symbols = source_image("\n".join(lines))
    model, results = await run_with_edges(bench, image, [], "IE/IF combinations",
                                          max_slots=4000)
    expected = sum(1 for value in range(256) if (value >> 4) & value & 0xF)
    assert expected == 175
    assert len(entries_of(results)) == expected == model.ram[0x50]
    cover.hit("IRQ-1", "ie_if_gie0", "ie_if_gie1")


@cocotb.test()
async def test_clocks_per_instruction(dut):
    """Every slot class takes exactly 4 clocks, Q1 to Q1 (a fault: Q1 to the halted clock),
    and a taken skip reaches the next retired instruction in 8. Figures over every slot timed
    in this simulation."""
    bench = await started(dut)
    image, symbols = case_image("timing_classes")
    rise_clock = first_clock_of(image, symbols["LOW_TARGET"], bench.ram_banks)
    _model, results = await run_with_edges(bench, image,
                                           [(0, rise_clock, rise_clock + PULSE_CLOCKS)],
                                           "timing_classes")
    assert entries_of(results)
    skip_spans = []
    for index, slot in enumerate(bench.slots[:-2]):
        if slot.skip_taken and not slot.interrupt_entry:
            skip_spans.append(bench._fetch_span(index, index + 2))
    image, _symbols = case_image("retfie_outside")
    await run_with_edges(bench, image, [], "fault slot")
    missing = [name for name in TIMING_CLASSES if not TIMING_BY_CLASS.get(name)]
    assert not missing, f"classes not timed: {missing}"
    all_counts = []
    for name in TIMING_CLASSES:
        counts = TIMING_BY_CLASS[name]
        all_counts += counts
        print(f"FIGURE clocks per instruction [{name}]: {max(counts)} (min {min(counts)}, "
              f"{len(counts)} slots), limit exactly 4")
    print(f"FIGURE clocks from a taken skip to the next retired instruction: {max(skip_spans)} "
          f"(min {min(skip_spans)}, {len(skip_spans)} skips), limit exactly 8")
    average = sum(all_counts) / len(all_counts)
    print(f"FIGURE instruction rate: {NOMINAL_CLOCK_MHZ / average:.3f} MIPS at "
          f"{NOMINAL_CLOCK_MHZ} MHz ({average:g} clocks per slot), limit 9.216 MIPS")
    assert set(all_counts) == {4}, "a slot class did not take exactly 4 clocks"
    assert set(skip_spans) == {8}
