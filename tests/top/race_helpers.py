"""Helpers of the top-level race tests: a clock grid anchored at the core's first Q1 after
RUN, frame starts that keep one alignment to the free-running baud tick, per-clock sampling
of one MMIO register, and a per-clock model of the CPU > host > field write priority."""

import bisect
from dataclasses import dataclass

from cocotb.simtime import get_sim_time
from cocotb.triggers import First, ReadOnly, RisingEdge, Timer
from model import frame_model as fm
from model.assembler import assemble
from top_env import CLOCK_HALF_PS, CLOCK_PS

# Undefined opcode: a core that runs away from the test program faults at once.
UNUSED_WORD = 0x3BFF
CPU, HOST, FIELD = "cpu", "host", "field"
WRITERS = (CPU, HOST, FIELD)  # priority order of mmio_regs


def now_ps():
    return round(get_sim_time("ps"))


def program_image(source):
    words = assemble(source, fill_word=UNUSED_WORD)
    return words + [UNUSED_WORD] * (fm.PROG_WORDS - len(words))


async def wait_until(time_ps):
    delay_ps = time_ps - now_ps()
    if delay_ps < 0:
        raise AssertionError(f"schedule slipped: {time_ps} ps is {-delay_ps} ps in the past")
    if delay_ps:
        await Timer(delay_ps, unit="ps")


async def edge_time(signal, timeout_ps):
    """Time of the next rising edge of signal, or None after timeout_ps."""
    edge = RisingEdge(signal)
    fired = await First(edge, Timer(timeout_ps, unit="ps"))
    return now_ps() if fired is edge else None


def sweep_step_clocks(baud_div, period_clocks, minimum_clocks):
    """Smallest spacing of frame starts, at least minimum_clocks, that is a whole number of
    baud ticks (every frame then meets the tick grid the same way, so its reception takes
    the same number of clocks) and one clock more than a whole number of CPU loop periods
    (so each frame lands one clock later in the loop than the one before)."""
    spacing = -(-minimum_clocks // baud_div) * baud_div
    for _ in range(period_clocks):
        if spacing % period_clocks == 1 % period_clocks:
            return spacing
        spacing += baud_div
    raise ValueError("BAUD_DIV and the loop period must be coprime")


class FrameGrid:
    """Frame start times that all have the same alignment to the baud-tick grid. The tick
    runs free from reset every BAUD_DIV clocks; starts are mid-clock, so no line change
    meets a clock edge."""

    def __init__(self, anchor_ps, baud_div):
        self.anchor_ps = anchor_ps + CLOCK_HALF_PS
        self.step_ps = baud_div * CLOCK_PS

    def aligned(self, time_ps):
        return (time_ps - self.anchor_ps) % self.step_ps == 0

    def next_start(self, earliest_ps):
        steps = -(-(earliest_ps - self.anchor_ps) // self.step_ps)
        return self.anchor_ps + steps * self.step_ps


class CoreClock:
    """Clock c spans the edges origin + c*T .. origin + (c+1)*T; clock 0 is Q1 of the first
    slot after RUN, so slot s is clocks 4s .. 4s+3 while the core runs."""

    def __init__(self, origin_ps):
        self.origin_ps = origin_ps

    def index(self, edge_ps):
        offset = edge_ps - self.origin_ps
        assert offset % CLOCK_PS == 0, f"{edge_ps} ps is not a clock edge"
        return offset // CLOCK_PS

    def index_of_time(self, time_ps):
        return (time_ps - self.origin_ps) // CLOCK_PS

    def edge_ps(self, clock):
        return self.origin_ps + clock * CLOCK_PS


@dataclass
class Sample:
    """One MMIO register and the write ports, read in one clock (after its starting edge)."""

    value: int
    write_event: int
    read_event: int
    field_lost: int
    host_strobe: int
    host_index: int
    host_data: int
    host_lost: int
    cpu_strobe: int
    cpu_index: int


def take_sample(dut, register):
    top = dut.u_top
    index = register - fm.SfrMmioFirst
    return Sample(
        value=(dut.mmio_value.value.to_unsigned() >> (8 * index)) & 0xFF,
        write_event=(int(dut.mmio_write_event.value) >> index) & 1,
        read_event=(int(dut.mmio_read_event.value) >> index) & 1,
        field_lost=int(dut.field_wr_lost.value),
        host_strobe=int(top.mmio_host.write_strobe.value),
        host_index=int(top.mmio_host.index.value),
        host_data=int(top.mmio_host.write_data.value),
        host_lost=int(top.mmio_host.write_lost.value),
        cpu_strobe=int(top.mmio_cpu.write_strobe.value),
        cpu_index=int(top.mmio_cpu.index.value),
    )


async def sample_clocks(dut, clock, register, first, last):
    """Samples of clocks first..last (sampled once their starting edge has passed)."""
    await wait_until(clock.edge_ps(first) - CLOCK_HALF_PS)
    samples = {}
    for index in range(first, last + 1):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert clock.index(now_ps()) == index
        samples[index] = take_sample(dut, register)
    return samples


async def drive_field_write(dut, clock, strobe_clock, register, data):
    """Field write with the strobe in clock strobe_clock: driven from mid-clock to mid-clock,
    so the edge that ends strobe_clock is the only one that samples it high."""
    await wait_until(clock.edge_ps(strobe_clock) + CLOCK_HALF_PS)
    dut.field_wr_addr.value = register
    dut.field_wr_data.value = data
    dut.field_wr_strobe.value = 1
    await Timer(CLOCK_PS, unit="ps")
    dut.field_wr_strobe.value = 0


class RegisterHistory:
    """Every write that landed on one MMIO register, as (landing clock, value) in clock order;
    a write lands at the edge that ends its strobe clock, so it shows from the next clock."""

    def __init__(self, initial):
        self.landed = [(-(1 << 40), initial)]

    def add(self, landing_clock, value):
        bisect.insort(self.landed, (landing_clock, value))

    def value_in(self, clock):
        return self.landed[bisect.bisect_right(self.landed, (clock, 1 << 16)) - 1][1]


def resolve_writes(writes):
    """writes: clock -> {writer: value} on one register. Returns (winners, losers): clock ->
    (writer, value), and the set of (writer, clock) that lost to a higher-priority writer of
    the same clock."""
    winners = {}
    losers = set()
    for clock, by_writer in writes.items():
        ranked = [writer for writer in WRITERS if writer in by_writer]
        winners[clock] = (ranked[0], by_writer[ranked[0]])
        losers.update((writer, clock) for writer in ranked[1:])
    return winners, losers


class CoreTimeline:
    """The ISA model stepped slot by slot in step with the running core (slot s = clocks
    4s .. 4s+3); every CPU write to a watched MMIO register goes into its history."""

    def __init__(self, model, histories):
        self.model = model
        self.histories = histories
        self.slots = 0
        self.cpu_writes = {register: {} for register in histories}  # strobe clock -> value

    def advance_through(self, slot):
        while self.slots <= slot:
            result = self.model.step()
            assert result.kind == "retire", f"slot {self.slots}: model {result.kind}"
            strobe_clock = 4 * self.slots + 3
            for register in result.mmio_writes:
                if register in self.histories:
                    value = self.model.mmio[register - fm.SfrMmioFirst]
                    self.histories[register].add(strobe_clock + 1, value)
                    self.cpu_writes[register][strobe_clock] = value
            self.slots += 1

    def writes_in(self, register, first, last):
        """clock -> {CPU: value} for the CPU strobes on register in clocks first..last."""
        self.advance_through(last // 4 + 1)
        return {clock: {CPU: value} for clock, value in self.cpu_writes[register].items()
                if first <= clock <= last}


def check_window(samples, register, history, writes, label):
    """Compare per-clock samples with the priority model. writes holds every strobe on the
    register in the sampled clocks (CPU ones from the ISA model); history already holds the
    CPU writes and every earlier landed write. Returns (winners, losers)."""
    winners, losers = resolve_writes(writes)
    for clock, (writer, value) in winners.items():
        if writer != CPU:
            history.add(clock + 1, value)
    index = register - fm.SfrMmioFirst
    for clock, sample in sorted(samples.items()):
        where = f"{label}, clock {clock}"
        in_clock = writes.get(clock, {})
        cpu_seen = int(sample.cpu_strobe == 1 and sample.cpu_index == index)
        assert cpu_seen == int(CPU in in_clock), (
            f"{where}: CPU write strobe on register {register} = {cpu_seen}, the ISA model "
            f"has {int(CPU in in_clock)} (Q4 of a writing instruction)")
        expected = history.value_in(clock)
        assert sample.value == expected, (
            f"{where}: register {register} = {sample.value:#04x}, expected {expected:#04x} "
            f"(strobes {dict(sorted(writes.items()))})")
        previous = writes.get(clock - 1, {})
        event_expected = int(CPU in previous or HOST in previous)
        assert sample.write_event == event_expected, (
            f"{where}: mmio_write_event[{index}] = {sample.write_event}, expected "
            f"{event_expected} (strobes of the previous clock: {sorted(previous)})")
        lost_expected = int((FIELD, clock - 1) in losers)
        assert sample.field_lost == lost_expected, (
            f"{where}: field_wr_lost = {sample.field_lost}, expected {lost_expected}")
        if HOST in in_clock:
            host_lost_expected = int((HOST, clock) in losers)
            assert sample.host_lost == host_lost_expected, (
                f"{where}: mmio_host.write_lost = {sample.host_lost}, expected "
                f"{host_lost_expected}")
    return winners, losers
