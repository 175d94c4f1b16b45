"""Top-level races: CPU and host writes to one MMIO register over every clock alignment of a
CPU loop (with and without a field write in the host's clock), host against field, CPU
against field, and a PCL/PCH write racing a HALT frame in each phase of the instruction."""

import os

import cocotb
from model import frame_model as fm
from model.isa_model import IsaModel
from race_helpers import (
    CPU,
    FIELD,
    HOST,
    CoreClock,
    CoreTimeline,
    FrameGrid,
    RegisterHistory,
    check_window,
    drive_field_write,
    edge_time,
    now_ps,
    program_image,
    sample_clocks,
    sweep_step_clocks,
    take_sample,
    wait_until,
)
from cocotb.triggers import ReadOnly, RisingEdge
from top_env import CLOCK_PS, TopEnv

RAM_BANKS = 2
# The bench's divisor, from tests/run.py: coprime with the 4-, 16- and 20-clock CPU loops,
# so ticks meet every clock of them.
BAUD_DIV = int(os.environ.get("BENCH_BAUD_DIV", "21"))
MMIO_RESET = 0
REQUEST_AND_ACK_BITS = 160  # MMIO_WRITE (8 bytes) and its ACK (6 bytes), with slack
CALIBRATION_SAMPLES = 24  # clocks sampled after the host strobe of the first frame
WINDOW_BEFORE = 16  # clocks sampled before the predicted host strobe
WINDOW_AFTER = 24
CPU_VALUE = 0xC3  # what the race programs write, from W
IDLE_AFTER_RESET_BITS = 2


def sfr_operand(register):
    """f field of an SFR or MMIO register with BANK[4] = 1."""
    return register & 0x0F


async def started_env(dut, seed):
    env = TopEnv(dut, ram_banks=RAM_BANKS, baud_div=BAUD_DIV, seed=seed)
    await env.start(boot_halt=1)
    # The receiver starts on a high-to-low change seen at two baud ticks: let it sample the
    # idle line after reset before the first start bit.
    await env.idle_bits(IDLE_AFTER_RESET_BITS)
    return env


async def run_program(env, words, registers=()):
    """Load words, poke (debug index, value) registers while halted, RUN. Returns the ISA
    model in the same state and the clock grid whose clock 0 is the first Q1."""
    env.load_program(words)
    model = IsaModel(ram_banks=RAM_BANKS, program=words, ram=env.ram_contents())
    for index, value in registers:
        await env.command(fm.CmdRegWrite, fm.reg_write_payload(fm.debug_register(index), value),
                          expect=fm.StatusAck)
        if index == fm.DbgRegW:
            model.w = value
        elif index == fm.DbgRegBank:
            model.bank = value
        else:
            raise ValueError(f"register {index:#x} not used by these tests")
    clock = CoreClock(await run_core(env))
    return model, clock


async def run_core(env):
    """RUN with its ACK; returns the time of the edge that starts the first Q1."""
    running = cocotb.start_soon(edge_time(env.dut.core_running, env.response_timeout_ps()))
    seq = env.next_seq()
    response = await env.transact(fm.request(fm.CmdRun, seq))
    assert response == fm.Response(fm.StatusAck, seq), f"RUN: {response}"
    run_ps = await running
    assert run_ps is not None, "core_running never rose after RUN"
    return run_ps


class MmioSweep:
    """MMIO_WRITE frames against a running program, one frame start every step clocks (a whole
    number of baud ticks), checked clock by clock against the ISA model and the priority
    rules. The first frame measures the frame-start-to-strobe latency; later frames sample
    a window around the strobe it predicts."""

    def __init__(self, env, model, clock, registers, period_clocks):
        self.env = env
        self.dut = env.dut
        self.clock = clock
        self.histories = {register: RegisterHistory(MMIO_RESET) for register in registers}
        self.timeline = CoreTimeline(model, self.histories)
        self.period = period_clocks
        minimum = REQUEST_AND_ACK_BITS * env.bit_ps // CLOCK_PS
        self.step_ps = sweep_step_clocks(env.baud_div, period_clocks, minimum) * CLOCK_PS
        self.first_start_ps = None
        self.frames_sent = 0
        self.latency = None  # clocks from the frame-start clock to the host strobe clock
        self.outcomes = []  # (strobe clock mod period, host lost)

    def next_start_ps(self):
        if self.first_start_ps is None:
            # Far enough ahead for the model to be stepped and the line to be idle.
            self.first_start_ps = self.clock.edge_ps(
                self.clock.index_of_time(now_ps()) + 64) + CLOCK_PS // 2
        return self.first_start_ps + self.frames_sent * self.step_ps

    async def _calibration_samples(self, register, timeout_ps):
        strobe_ps = await edge_time(self.dut.u_top.mmio_host.write_strobe, timeout_ps)
        assert strobe_ps is not None, "no host MMIO write strobe for the MMIO_WRITE frame"
        await ReadOnly()
        first = self.clock.index(strobe_ps)
        samples = {first: take_sample(self.dut, register)}
        for index in range(first + 1, first + CALIBRATION_SAMPLES):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            samples[index] = take_sample(self.dut, register)
        return samples

    def predicted_strobe(self, start_ps):
        return None if self.latency is None else self.clock.index_of_time(start_ps) + self.latency

    async def frame(self, register, host_value, field=None):
        """One MMIO_WRITE; field = (strobe clock, value) of a field write on the same register.
        Returns (strobe clock, host lost)."""
        env = self.env
        start_ps = self.next_start_ps()
        self.frames_sent += 1
        seq = env.next_seq()
        request = fm.request(fm.CmdMmioWrite, seq, bytes([register, host_value]))
        predicted = self.predicted_strobe(start_ps)
        if predicted is None:
            monitor = cocotb.start_soon(self._calibration_samples(
                register, start_ps - now_ps() + env.response_timeout_ps()))
        else:
            monitor = cocotb.start_soon(sample_clocks(
                self.dut, self.clock, register, predicted - WINDOW_BEFORE,
                predicted + WINDOW_AFTER))
        if field is not None:
            cocotb.start_soon(drive_field_write(self.dut, self.clock, field[0], register, field[1]))
        await wait_until(start_ps)
        response = await env.transact(request)
        samples = await monitor
        index = register - fm.SfrMmioFirst
        strobes = [clock for clock, sample in samples.items()
                   if sample.host_strobe and sample.host_index == index]
        assert len(strobes) == 1, (
            f"frame {self.frames_sent - 1}: host write strobes on register {register} in clocks "
            f"{strobes} of the sampled window {min(samples)}..{max(samples)}")
        strobe = strobes[0]
        assert samples[strobe].host_data == host_value, "host strobe carries the wrong data"
        if self.latency is None:
            self.latency = strobe - self.clock.index_of_time(start_ps)

        # One clock before the window too: its strobes decide the first sampled clock.
        writes = self.timeline.writes_in(register, min(samples) - 1, max(samples))
        writes.setdefault(strobe, {})[HOST] = host_value
        if field is not None:
            writes.setdefault(field[0], {})[FIELD] = field[1]
        label = f"frame {self.frames_sent - 1} (register {register}, host strobe clock {strobe})"
        _winners, losers = check_window(samples, register, self.histories[register], writes,
                                        label)
        host_lost = (HOST, strobe) in losers
        expected = fm.Response(fm.NakMmioLost if host_lost else fm.StatusAck, seq)
        assert response == expected, f"{label}: response {response}, expected {expected}"
        after = samples[strobe + 1].value
        if host_lost:
            assert after != host_value and after == writes[strobe][CPU], (
                f"{label}: NakMmioLost but the register holds {after:#04x}, not the CPU value")
        else:
            assert after == host_value, f"{label}: ACK but the register holds {after:#04x}"
        self.outcomes.append((strobe % self.period, host_lost))
        return strobe, host_lost

    def check_sweep_coverage(self, outcomes, what):
        alignments = {alignment for alignment, _lost in outcomes}
        assert alignments == set(range(self.period)), (
            f"{what}: host strobe met loop clocks {sorted(alignments)}, not all {self.period}")
        results = {lost for _alignment, lost in outcomes}
        assert results == {False, True}, f"{what}: outcomes {results}: ACK and NakMmioLost needed"


def other_value(rng, *taken):
    while True:
        value = rng.randrange(256)
        if value not in taken:
            return value


LOOP_SOURCE = """
        ORG 0
        MOVLB 16
        MOVLW {value}
        GOTO loop
loop:   MOVWF {f}
        MOVWF {f}
        MOVWF {f}
        GOTO loop
"""
LOOP_CLOCKS = 16


@cocotb.test()
async def test_mmio_cpu_host_loop(dut):
    """A 16-clock loop writes register 25 in three of its four instructions; the host
    MMIO_WRITE frame start moves one clock per frame over the loop, once alone and once with
    a field write in the host's strobe clock (all three writers)."""
    env = await started_env(dut, seed=1101)
    rng = env.rng
    register = 25
    words = program_image(LOOP_SOURCE.format(value=CPU_VALUE, f=sfr_operand(register)))
    model, clock = await run_program(env, words)
    sweep = MmioSweep(env, model, clock, [register], LOOP_CLOCKS)

    for _ in range(LOOP_CLOCKS):
        await sweep.frame(register, other_value(rng, CPU_VALUE))
    sweep.check_sweep_coverage(sweep.outcomes, "CPU/host")
    dut._log.info("CPU/host sweep: %s", sweep.outcomes)

    triple = []
    field_lost_seen = 0
    for _ in range(LOOP_CLOCKS):
        host_value = other_value(rng, CPU_VALUE)
        field_value = other_value(rng, CPU_VALUE, host_value)
        field_clock = sweep.predicted_strobe(sweep.next_start_ps())
        strobe, host_lost = await sweep.frame(register, host_value, (field_clock, field_value))
        triple.append((strobe % LOOP_CLOCKS, host_lost))
        field_lost_seen += strobe == field_clock
    assert field_lost_seen == LOOP_CLOCKS, (
        f"the field write met the host strobe in {field_lost_seen} of {LOOP_CLOCKS} frames")
    sweep.check_sweep_coverage(triple, "CPU/host/field")


@cocotb.test()
async def test_mmio_cpu_host_every_instruction(dut):
    """Every word of program memory writes register 22 (PC wraps), so the CPU writes in every
    instruction; the host frame start moves one clock per frame over two instruction slots."""
    env = await started_env(dut, seed=1102)
    rng = env.rng
    register = 22
    word = 0x0080 | sfr_operand(register)  # MOVWF, the exact code range of the specification
    words = [word] * fm.PROG_WORDS
    model, clock = await run_program(
        env, words, registers=((fm.DbgRegBank, 16), (fm.DbgRegW, CPU_VALUE)))
    slot_clocks = 4
    sweep = MmioSweep(env, model, clock, [register], slot_clocks)
    for _ in range(2 * slot_clocks):
        await sweep.frame(register, other_value(rng, CPU_VALUE))
    sweep.check_sweep_coverage(sweep.outcomes, "CPU/host, a write in every instruction")
    lost = sum(host_lost for _alignment, host_lost in sweep.outcomes)
    assert lost == 2, f"{lost} of 8 host writes lost; exactly the two strobes in Q4 must lose"


@cocotb.test()
async def test_mmio_field_races(dut):
    """Host against field on a register the CPU does not write (field strobe -2..+2 clocks
    from the host's), then CPU against field on the loop's register at every loop clock."""
    env = await started_env(dut, seed=1103)
    rng = env.rng
    cpu_register = 25
    shared_register = 30
    words = program_image(LOOP_SOURCE.format(value=CPU_VALUE, f=sfr_operand(cpu_register)))
    model, clock = await run_program(env, words)
    sweep = MmioSweep(env, model, clock, [cpu_register, shared_register], LOOP_CLOCKS)

    await sweep.frame(shared_register, other_value(rng, MMIO_RESET))  # measures the latency
    coincident = 0
    for offset in (-2, -1, 0, 1, 2) * 2:
        host_value = other_value(rng)
        field_value = other_value(rng, host_value)
        field_clock = sweep.predicted_strobe(sweep.next_start_ps()) + offset
        strobe, host_lost = await sweep.frame(shared_register, host_value,
                                              (field_clock, field_value))
        assert not host_lost, "a host write lost on a register the CPU does not write"
        coincident += strobe == field_clock
    assert coincident >= 2, f"field and host strobes met in the same clock {coincident} times"

    # CPU against field: one field write every 17 clocks meets each of the 16 loop clocks.
    history = sweep.histories[cpu_register]
    first = clock.index_of_time(now_ps()) + 64
    spacing = LOOP_CLOCKS + 1
    field_writes = {first + spacing * count: other_value(rng, CPU_VALUE)
                    for count in range(2 * LOOP_CLOCKS)}
    last = max(field_writes) + 8

    async def drive_all():
        for strobe_clock, value in sorted(field_writes.items()):
            await drive_field_write(dut, clock, strobe_clock, cpu_register, value)

    cocotb.start_soon(drive_all())
    samples = await sample_clocks(dut, clock, cpu_register, first - 2, last)
    writes = sweep.timeline.writes_in(cpu_register, first - 3, last)
    for strobe_clock, value in field_writes.items():
        writes.setdefault(strobe_clock, {})[FIELD] = value
    _winners, losers = check_window(samples, cpu_register, history, writes, "CPU/field")
    lost_alignments = {strobe % LOOP_CLOCKS for _writer, strobe in losers}
    kept_alignments = {strobe % LOOP_CLOCKS for strobe in field_writes} - lost_alignments
    assert {strobe % LOOP_CLOCKS for strobe in field_writes} == set(range(LOOP_CLOCKS))
    assert len(lost_alignments) == 3 and kept_alignments, (
        f"field writes lost at loop clocks {sorted(lost_alignments)}: expected the three Q4 "
        f"clocks of the writing instructions")


# ---------------------------------------------------------------------------
# A PCL or PCH write racing a HALT frame
# ---------------------------------------------------------------------------
COUNTER_ADDRESS = 0x35  # data RAM byte counted up through INDF
PCL_WRITER = 0x121
PCH_WRITER = 0x123
PCH_TARGET = 0x024
PC_RACE_SOURCE = f"""
        ORG 0
        MOVLB 16
        MOVLW {COUNTER_ADDRESS}
        MOVWF 0x15              ; FSR
        MOVLW 1
        GOTO 0x120
        ORG {PCH_TARGET}
        INCF 0x16,F             ; MMIO 22 counts loop passes
        GOTO 0x120
        ORG 0x120
        INCF 0x10,F             ; INDF: RAM[COUNTER_ADDRESS] + 1
        ADDWF 0x13,F            ; PCL = (PC+1)[7:0] + W: jump over the next word
        INCF 0x17,F             ; MMIO 23: runs only if the PCL write were lost
        CLRF 0x14               ; PCH = 0: jump to {PCH_TARGET:#x}
        INCF 0x18,F             ; MMIO 24: runs only if the PCH write were lost
"""
PC_WRITER_TARGETS = {PCL_WRITER: 0x123, PCH_WRITER: PCH_TARGET}
HALT_TARGETS = [(address, phase) for address in (PCL_WRITER, PCH_WRITER) for phase in range(4)]
HALT_TARGETS.append((PCH_TARGET, 0))  # the clock after the PCH writer's Q4
MAX_HALT_ATTEMPTS = 24
SEARCH_SLOTS = 5 * BAUD_DIV * 4  # five-slot loop times the tick period, with margin


def slot_pcs(model, count):
    """Addresses of the next count slots of a copy of the model."""
    probe = model.clone()
    addresses = []
    for _ in range(count):
        addresses.append(probe.pc)
        probe.step()
    return addresses


def debug_register_image(model):
    """The 14 bytes REG_READ returns from DbgRegBase, as the ISA model has them."""
    return bytes([
        model.w, model.status, model.bank, model.fsr, model.intcon, model.pc & 0xFF,
        model.pc >> 8, model.sp(), model.intreg & 0xFF, model.intreg >> 8, model.int_en,
        model.fault_code, model.fault_pc & 0xFF, model.fault_pc >> 8,
    ])


async def compare_halted_state(env, model, label):
    dut = env.dut
    ram = env.ram_contents()
    differences = [address for address in range(len(ram)) if ram[address] != model.ram[address]]
    assert not differences, (
        f"{label}: RAM differs at {[hex(address) for address in differences[:8]]} "
        f"(counter RAM[{COUNTER_ADDRESS:#x}] = {ram[COUNTER_ADDRESS]:#04x}, model "
        f"{model.ram[COUNTER_ADDRESS]:#04x})")
    assert env.mmio_pins() == model.mmio, f"{label}: MMIO {env.mmio_pins()} model {model.mmio}"
    assert int(dut.u_top.dbg.pc.value) == model.pc, (
        f"{label}: dbg.pc {int(dut.u_top.dbg.pc.value):#05x}, model {model.pc:#05x}")
    seq = env.next_seq()
    response = await env.transact(fm.request(fm.CmdRegRead, seq,
                                             fm.reg_read_payload(fm.DbgRegBase, 14)))
    expected = fm.Response(fm.StatusAck, seq, debug_register_image(model))
    assert response == expected, f"{label}: registers {response}, model {expected}"


@cocotb.test()
async def test_pcl_write_racing_halt(dut):
    """RUN, then a HALT frame placed so that halt_req comes in a chosen phase of the PCL
    writer, the PCH writer or the target's Q1; the halted PC, the counters in RAM and MMIO
    and every register must match the ISA model run to that boundary."""
    env = await started_env(dut, seed=1104)
    words = program_image(PC_RACE_SOURCE)
    env.load_program(words)
    model = IsaModel(ram_banks=RAM_BANKS, program=words, ram=env.ram_contents())
    grid = None
    halt_latency_ps = None  # HALT frame start to the halt_req edge, on the tick grid
    covered = set()
    pending = list(HALT_TARGETS)
    attempts = 0
    while pending:
        attempts += 1
        assert attempts <= MAX_HALT_ATTEMPTS, f"halt_req never reached {pending}"
        run_ps = await run_core(env)
        clock = CoreClock(run_ps)
        if grid is None:
            grid = FrameGrid(run_ps, env.baud_div)
        earliest = now_ps() + 4 * env.bit_ps
        target = pending[0]
        if halt_latency_ps is None:
            start_ps = grid.next_start(earliest)
        else:
            start_ps = halt_frame_start(model, clock, grid, halt_latency_ps, target, earliest)
        halt_req = cocotb.start_soon(edge_time(dut.u_top.dbg.halt_req, 4 * env.bit_ps
                                               + env.response_timeout_ps() + start_ps - now_ps()))
        halted = cocotb.start_soon(edge_time(dut.core_halted, 4 * env.bit_ps
                                             + env.response_timeout_ps() + start_ps - now_ps()))
        await wait_until(start_ps)
        seq = env.next_seq()
        response = await env.transact(fm.request(fm.CmdHalt, seq))
        request_ps = await halt_req
        halted_ps = await halted
        assert request_ps is not None and halted_ps is not None, "HALT: no halt_req or no halt"
        if halt_latency_ps is None:
            halt_latency_ps = request_ps - start_ps
        request_clock = clock.index(request_ps)
        slot, phase = divmod(request_clock, 4)
        address = slot_pcs(model, slot + 1)[slot]
        label = f"attempt {attempts}: halt_req in Q{phase + 1} of {address:#05x}"
        for _ in range(slot + 1):
            result = model.step()
            assert result.kind == "retire", f"{label}: model {result.kind}"
        assert clock.index(halted_ps) == 4 * (slot + 1), (
            f"{label}: core_halted rose in clock {clock.index(halted_ps)}, expected "
            f"{4 * (slot + 1)} (the boundary of that instruction)")
        expected = fm.Response(fm.StatusAck, seq, fm.be16(model.pc))
        assert response == expected, f"{label}: HALT response {response}, model {expected}"
        if address in PC_WRITER_TARGETS:
            assert model.pc == PC_WRITER_TARGETS[address], "model and computed target disagree"
        await compare_halted_state(env, model, label)
        dut._log.info("%s: halted at %#05x", label, model.pc)
        covered.add((address, phase))
        pending = [entry for entry in HALT_TARGETS if entry not in covered]
    skipped = [env.mmio_pins()[register - fm.SfrMmioFirst] for register in (23, 24)]
    assert skipped == [MMIO_RESET, MMIO_RESET], f"a jumped-over word ran: MMIO 23/24 = {skipped}"


def halt_frame_start(model, clock, grid, latency_ps, target, earliest_ps):
    """Start of a HALT frame on the tick grid whose halt_req falls in the target (address,
    phase), found among the next slots of the model."""
    address, phase = target
    first_slot = clock.index_of_time(earliest_ps + latency_ps) // 4 + 1
    # Loop period and tick period are coprime: every alignment recurs within their product.
    addresses = slot_pcs(model, first_slot + SEARCH_SLOTS)
    for slot in range(first_slot, len(addresses)):
        if addresses[slot] != address:
            continue
        start_ps = clock.edge_ps(4 * slot + phase) - latency_ps
        if start_ps >= earliest_ps and grid.aligned(start_ps):
            return start_ps
    raise AssertionError(f"no tick-aligned HALT start reaches {target}")
