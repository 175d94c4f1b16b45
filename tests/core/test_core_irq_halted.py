"""IF sets made while the core is halted, against the INTCON write of the first slot that a
RUN or STEP starts (Edge to IF): the IRQ0 edge swept over every clock from the slot before
the halt to the write's own edge, with requests and host writes driven on dbg_if in exact
clocks and the core compared with the model slot by slot. The expected flag of each case is
also stated from the specification: a set in an earlier, completed slot is cleared by a
plain INTCON write; a set at the halting boundary, while halted, at the edge ending the
request clock or in the write's own slot is kept; a host REG_WRITE of INTCON replaces IF,
ORing in only a set at its own edge. With the strap at 0, sets made since the block reset
(during the RAM initialization, while the core is halted by it) read 1 before the first
slot and are cleared by an INTCON write of the second slot; the first slot, at 0x000 with
BANK 0, cannot write INTCON."""

import cocotb
from cocotb.triggers import ReadOnly

from core_harness import CoreBench, CoreMismatch, case_image
from model import frame_model as fm
from model.assembler import assemble_with_symbols

# The INTCON-writing instruction at WRITE in irq_halted.asm (W = 0x10 there: IE0, IF 0).
WRITES = {"MOVWF": "MOVWF 0x12", "CLRF": "CLRF 0x12", "BCF": "BCF 0x12, 1"}
# IE bits that each write leaves (the program never sets IE before it).
WRITTEN_IE = {"MOVWF": 0x10, "CLRF": 0x00, "BCF": 0x00}
HALTED_CLOCKS = 24  # halted clocks from the halting boundary to the request clock
HOST_WRITE_CLOCK = 8  # halted clock of the host INTCON write, before the request
REQUESTS = ("step_req", "run_req")
IF0 = 1 << fm.IntconIfLsb


def write_image(write):
    words, _symbols, _used = assemble_with_symbols(f"        {WRITES[write]}\n")
    return case_image("irq_halted", WRITE_WORD=words[0])


async def started(dut):
    bench = CoreBench(dut)
    await bench.start()
    return bench


async def raise_pin(bench, clock):
    """IRQ0 raised mid-clock `clock` and held high (the pin rises once)."""
    await bench.wait_clock(clock)
    bench.set_irq(bench.irq_level | 1)


async def step(bench, model, clock, name):
    """step_req in model clock `clock`; the core runs one slot and halts."""
    if bench.now_clock() >= clock:
        raise CoreMismatch(f"{name}: request clock {clock} already past")
    await bench.resume(model, "step_req", clock)
    results = await bench.run_lockstep(model, single_step=True, name=name, check_end=False)
    assert model.halted and len(results) == 1, name
    return results[0]


async def halted_at_write(bench, write, offset, name):
    """Block reset (strap 1), STEP, STEP: halted before the INTCON write at WRITE. The pin
    sets IF0 to read 1 from `offset` clocks after the first halted clock (offset 0: the
    set at the halting boundary; negative: in the MOVLW slot); None: no edge. Returns the
    model and the first halted clock."""
    image, symbols = write_image(write)
    model = await bench.reset_with_program(image, boot_halt=1)
    first_request = bench.now_clock() + 2
    second_request = first_request + 8
    halted_clock = second_request + 5  # Q1 in the next clock, Q4 four clocks on
    if offset is not None:
        rise_clock = halted_clock + offset - 3  # IF reads 1 from the third clock after
        model.add_irq_edge(0, rise_clock)
        cocotb.start_soon(raise_pin(bench, rise_clock))
    await step(bench, model, first_request, f"{name}: STEP MOVLB")
    slot = await step(bench, model, second_request, f"{name}: STEP MOVLW")
    assert slot.first_clock + 4 == halted_clock and model.pc == symbols["WRITE"], name
    return model, halted_clock


async def resume_through_program(bench, model, request, clock, name):
    """The write's slot started by `request` in `clock`, then the rest of the program to
    its jump to itself, compared with the model throughout. Returns INTCON right after the
    write's slot as the model has it (after a STEP; None after a RUN)."""
    await bench.resume(model, request, clock)
    if request == "run_req":
        await bench.run_lockstep(model, name=f"{name}: the write and on")
        return None
    await bench.run_lockstep(model, single_step=True, name=f"{name}: the write",
                             check_end=False)
    after_write = model.intcon
    await bench.resume(model, "run_req", bench.now_clock() + 2)
    await bench.run_lockstep(model, name=f"{name}: to the end")
    return after_write


class Failures:
    """Mismatches of a sweep, collected so that the test reports every failing case (each
    case starts from a block reset), then fails if there is any."""

    def __init__(self, log, case_name="IF0 from halted clock +offset"):
        self.log = log
        self.case_name = case_name
        self.cases = {}

    def record(self, group, offset, error):
        self.log.error("%s", error)
        self.cases.setdefault(group, []).append(offset)

    def check(self):
        summary = "; ".join(f"{group}: {offsets}" for group, offsets in
                            self.cases.items())
        assert not self.cases, f"failing cases ({self.case_name}): {summary}"


def check_expected(model, after_write, expected, name):
    """The model's INTCON after the write and MMIO 22 (stored by the program from INTCON)
    against the value the specification gives."""
    if after_write is not None and after_write != expected:
        raise CoreMismatch(f"{name}: model INTCON {after_write:#04x} after the write, the "
                           f"specification {expected:#04x}")
    if model.mmio[0] != expected:
        raise CoreMismatch(f"{name}: model MMIO 22 = {model.mmio[0]:#04x}, the specification "
                           f"{expected:#04x}")


@cocotb.test()
async def test_set_while_halted_kept_by_the_first_write(dut):
    """IF0 set at every edge from Q1 of the slot before the halt (MOVLW) to the write's edge
    ending Q4, the write started by STEP and by RUN: a MOVWF of IE0 only and a CLRF keep
    every set from the halting boundary on (while halted, at the edge ending the request
    clock, in the write's own slot) and clear a set of the earlier, completed slot; a BCF
    of IF1 reads IF0 in Q3 and keeps it in every case. The program then stores INTCON to
    MMIO 22."""
    bench = await started(dut)
    failures = Failures(dut._log)
    for write in WRITES:
        for request in REQUESTS:
            for offset in range(-4, HALTED_CLOCKS + 6):
                name = f"{write} after {request}, IF0 from halted clock {offset:+d}"
                try:
                    model, halted_clock = await halted_at_write(bench, write, offset, name)
                    after_write = await resume_through_program(
                        bench, model, request, halted_clock + HALTED_CLOCKS, name)
                    is_kept = write == "BCF" or offset >= 0
                    check_expected(model, after_write, WRITTEN_IE[write] | IF0 * is_kept,
                                   name)
                except CoreMismatch as error:
                    failures.record(f"{write} after {request}", offset, error)
    failures.check()


@cocotb.test()
async def test_host_intcon_write_replaces_if(dut):
    """A host REG_WRITE of INTCON = 0 while halted, with IF0 set at every edge from the
    halting boundary to four clocks after the write: in the clock after the write, IF0 is
    set only by a set at the write's own edge (earlier sets are written away); the next
    STEP's MOVWF of IE0 only or CLRF then keeps a set at the write's edge or after it, and
    clears IF0 for a set written away."""
    bench = await started(dut)
    failures = Failures(dut._log)
    for write in ("MOVWF", "CLRF"):
        for offset in range(0, HOST_WRITE_CLOCK + 6):
            name = f"{write}, host INTCON write, IF0 from halted clock {offset:+d}"
            try:
                await host_write_case(bench, write, offset, name)
            except CoreMismatch as error:
                failures.record(f"{write} after the host write", offset, error)
    failures.check()


async def host_write_case(bench, write, offset, name):
    """One case of test_host_intcon_write_replaces_if."""
    model, halted_clock = await halted_at_write(bench, write, offset, name)
    write_clock = halted_clock + HOST_WRITE_CLOCK
    await bench.host_reg_write(fm.DbgRegIntcon, 0x00, write_clock)
    model.host_write_intcon(0x00, write_clock)
    await ReadOnly()
    if bench.now_clock() != write_clock + 1:
        raise CoreMismatch(f"{name}: host write checked in clock "
                           f"{bench.now_clock() - write_clock} after it")
    at_write = offset == HOST_WRITE_CLOCK + 1
    if model.intcon != IF0 * at_write:
        raise CoreMismatch(f"{name}: model INTCON {model.intcon:#04x} after the host "
                           f"write, the specification {IF0 * at_write:#04x}")
    bench.compare_registers(model, f"{name}: the clock after the host write")
    after_write = await resume_through_program(
        bench, model, "step_req", halted_clock + HALTED_CLOCKS, name)
    is_kept = offset > HOST_WRITE_CLOCK
    check_expected(model, after_write, WRITTEN_IE[write] | IF0 * is_kept, name)


@cocotb.test()
async def test_host_written_if_is_not_a_hardware_set(dut):
    """No pin edge: a host REG_WRITE sets IF0 (INTCON = 0x01) while halted. Only hardware
    sets are kept against an INTCON write: the next STEP's MOVWF of IE0 only or CLRF
    clears IF0 (a BCF of IF1 keeps it)."""
    bench = await started(dut)
    for write, request in (("MOVWF", "step_req"), ("CLRF", "step_req"), ("MOVWF", "run_req"),
                           ("BCF", "step_req")):
        name = f"{write} after {request}, IF0 written by the host"
        model, halted_clock = await halted_at_write(bench, write, None, name)
        write_clock = halted_clock + HOST_WRITE_CLOCK
        await bench.host_reg_write(fm.DbgRegIntcon, IF0, write_clock)
        model.host_write_intcon(IF0, write_clock)
        await ReadOnly()
        bench.compare_registers(model, f"{name}: the clock after the host write")
        after_write = await resume_through_program(
            bench, model, request, halted_clock + HALTED_CLOCKS, name)
        check_expected(model, after_write, WRITTEN_IE[write] | IF0 * (write == "BCF"), name)


@cocotb.test()
async def test_set_while_halted_kept_is_due_at_the_write(dut):
    """GIE on, halted before a MOVWF INTCON of IE0 only, IF0 set at every edge from Q1 of the
    slot before the halt to the write's edge ending Q4, the write started by STEP: a set
    kept by the write (from the halting boundary to the edge starting its Q4) makes the
    interrupt due at the write's own boundary (the STEP halts at 0x008, IntReg = the write
    + 1); a set at the write's edge ending Q4 is due at the next boundary; a set of the
    earlier slot is cleared and never enters. The ISR stores INTCON to MMIO 23."""
    bench = await started(dut)
    failures = Failures(dut._log)
    image, symbols = case_image("irq_halted_due")
    for offset in range(-4, HALTED_CLOCKS + 6):
        name = f"due after STEP, IF0 from halted clock {offset:+d}"
        try:
            await due_case(bench, image, symbols, offset, name)
        except CoreMismatch as error:
            failures.record("entry after STEP", offset, error)
    failures.check()


async def due_case(bench, image, symbols, offset, name):
    """One case of test_set_while_halted_kept_is_due_at_the_write: strap 1, STEP to the
    write (GOTO main, MOVLB, BSF, MOVLW, a request every 8 clocks), the set placed
    relative to the first clock halted after the last of them."""
    write = symbols["WRITE"]
    model = await bench.reset_with_program(image, boot_halt=1)
    requests = [bench.now_clock() + 2 + 8 * index for index in range(4)]
    halted_clock = requests[-1] + 5
    rise_clock = halted_clock + offset - 3
    model.add_irq_edge(0, rise_clock)
    cocotb.start_soon(raise_pin(bench, rise_clock))
    for index, request in enumerate(requests):
        slot = await step(bench, model, request, f"{name}: STEP {index}")
    assert slot.first_clock + 4 == halted_clock and model.pc == write, name
    await bench.resume(model, "step_req", halted_clock + HALTED_CLOCKS)
    results = await bench.run_lockstep(model, single_step=True, name=f"{name}: the write",
                                       check_end=False)
    entries = [result.pc for result in results if result.interrupt_entry]
    await bench.resume(model, "run_req", bench.now_clock() + 2)
    results = await bench.run_lockstep(model, name=f"{name}: to the end")
    entries += [result.pc for result in results if result.interrupt_entry]
    if offset < 0:
        expected = []
    elif offset <= HALTED_CLOCKS + 4:
        expected = [write]
    else:
        expected = [write + 1]
    if entries != expected:
        raise CoreMismatch(f"{name}: model entries at {[hex(pc) for pc in entries]}, the "
                           f"specification {[hex(pc) for pc in expected]}")
    if expected and (model.intreg, model.mmio[1]) != (expected[0] + 1, 0x10 | IF0):
        raise CoreMismatch(f"{name}: model IntReg {model.intreg:#x}, MMIO 23 "
                           f"{model.mmio[1]:#04x}")


# -- strap 0: the first slot after a block reset ----------------------------------------------
# The second instruction after a block reset with the strap at 0 (the first is MOVLB 16: BANK
# is 0 after the reset, so f is RAM and the first slot cannot write INTCON), and the flags the
# specification leaves in MMIO 22 for a set kept and for a set made before the second slot.
BOOT_CASES = {
    "CLRF": ("CLRF 0x12", IF0, 0x00),
    "MOVWF": ("MOVWF 0x12", IF0, 0x00),  # W = 0 after the reset
    "BCF": ("BCF 0x12, 1", IF0, IF0),  # read in Q3: IF0 read as 1 is written back
    "NOP": ("NOP", IF0, IF0),  # no write: the program reads what the edges set
}
# The second slot's window opens at the boundary ending the first slot, the edge starting
# model clock 4 (clock 0 is the first Q1): a pin first raised in clock 1 or later sets IF0 in
# the window, an earlier one in the first slot or during the initialization.
SECOND_WINDOW_RISE = 1
LAST_RISE = 7  # IF0 visible by the Q3 read of INTCON in the third slot


def boot_image(second):
    word = assemble_with_symbols(f"        {second}\n")[0][0]
    return case_image("boot_if", SECOND_WORD=word)


def boot_rises(init_clocks):
    """Pin rise clocks (model clocks): the first clocks of the initialization, its middle,
    the last eight clocks before the first Q1 and every clock of the first two slots."""
    return sorted({-init_clocks, -init_clocks + 1, -init_clocks + 2, -init_clocks // 2}
                  | set(range(-8, LAST_RISE + 1)))


def reg_view_byte(bench, index):
    return (bench.dbg.reg_view.value.to_unsigned() >> (8 * index)) & 0xFF


async def boot_case(bench, case, rise, held, name):
    """Block reset with the strap at 0: IRQ0 raised in model clock `rise` (None: no edge)
    or held high through the reset. Checks the host's view of INTCON (reg_view, what a
    REG_READ of INTCON returns) and the core's INTCON in the last clock of the
    initialization, then runs the program against the model and checks MMIO 22 against the
    specification."""
    second, kept, cleared = BOOT_CASES[case]
    image, _symbols = boot_image(second)
    init = bench.init_clocks
    seen = {}

    async def during_init():
        if rise is not None:
            cocotb.start_soon(raise_pin(bench, rise))
        await bench.wait_clock(-1)
        await ReadOnly()
        seen["view"] = reg_view_byte(bench, fm.DbgRegIntcon)
        seen["intcon"] = bench.registers()["intcon"]
        seen["halted"] = int(bench.dut.core_halted.value)

    model = await bench.reset_with_program(image, during_init=during_init, irq_level=held)
    if held:
        # The synchronizer leaves the reset at 0 and sees the pin high: one set early in the
        # initialization (the specification fixes no clock; any before the first Q1 fits).
        model.add_irq_edge(0, -init)
    elif rise is not None:
        model.add_irq_edge(0, rise)
    if "view" not in seen:
        raise CoreMismatch(f"{name}: the initialization's last clock was not observed")
    set_by_init = IF0 * (held or (rise is not None and rise + 3 <= -1))
    # Edges set IF while the core is halted by the initialization.
    if (seen["view"], seen["intcon"], seen["halted"]) != (set_by_init, set_by_init, 1):
        raise CoreMismatch(f"{name}: last initialization clock: INTCON reg_view "
                           f"{seen['view']:#04x}, core {seen['intcon']:#04x}, core_halted "
                           f"{seen['halted']}; the specification {set_by_init:#04x}, halted")
    await bench.run_lockstep(model, name=name)
    if rise is None and not held:
        expected = 0x00
    elif held or rise < SECOND_WINDOW_RISE:
        expected = cleared
    else:
        expected = kept
    if model.mmio[0] != expected:
        raise CoreMismatch(f"{name}: model MMIO 22 = {model.mmio[0]:#04x}, the specification "
                           f"{expected:#04x}")


@cocotb.test()
async def test_sets_since_reset_with_strap_0(dut):
    """Strap 0, IRQ0 raised in the first initialization clocks, its middle, the last eight
    clocks before the first Q1 and every clock of the first two slots, or held through the
    reset, or no edge. A set made during the initialization reads 1 in reg_view and in the
    core's INTCON in its last clock. The first slot is MOVLB 16 (BANK is 0 after the reset,
    so no instruction at 0x000 reaches INTCON and the first slot's keeping of the sets since
    the reset is not observable by a program); the second slot's CLRF or MOVWF of INTCON
    clears every set made before its own window (during the initialization and in the first
    slot up to the edge starting its Q4) and keeps the rest; a BCF of IF1 or a NOP there
    leaves IF0 set. The program stores INTCON to MMIO 22."""
    bench = await started(dut)
    failures = Failures(dut._log, "IRQ0")
    for case in BOOT_CASES:
        for rise in [None, "held"] + boot_rises(bench.init_clocks):
            held = int(rise == "held")
            pin_rise = None if held else rise
            label = "held through the reset" if held else (
                "no edge" if rise is None else f"raised in clock {rise:+d}")
            name = f"strap 0, MOVLB then {case}, IRQ0 {label}"
            try:
                await boot_case(bench, case, pin_rise, held, name)
            except CoreMismatch as error:
                failures.record(case, label, error)
    failures.check()
