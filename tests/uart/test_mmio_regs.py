"""mmio_regs against a clock-level model written from the specification's MMIO window:
CPU > host > field priority for every combination and clock alignment, write_lost, the
field lost pulse, read and write events, combinational reads, field addresses outside
22..31, reset in operation and random traffic on a fixed seed."""

import itertools
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model.frame_model import PKG
from unit_harness import start_clock
from lib import cover

MMIO_COUNT = PKG["MmioCount"]
FIRST_ADDRESS = PKG["SfrMmioFirst"]
LAST_ADDRESS = PKG["SfrMmioLast"]
WRITERS = ("cpu", "host", "field")


@dataclass
class Stimulus:
    """The inputs of one clock. A write is (index, data), a read an index; field_write is
    (address, data) with the 5-bit field address. None means the strobe is low."""

    cpu_write: tuple = None
    cpu_read: int = None
    host_write: tuple = None
    host_read: int = None
    field_write: tuple = None
    reset: bool = False


class MmioModel:
    """Ten registers, reset to 0; in one clock on one register the CPU wins, then the
    host, then the field side. Events and field_lost are registered, the clock after."""

    def __init__(self):
        self.reset()

    @staticmethod
    def field_index(stimulus):
        if stimulus.field_write is None:
            return None
        address = stimulus.field_write[0]
        return address - FIRST_ADDRESS if FIRST_ADDRESS <= address <= LAST_ADDRESS else None

    @staticmethod
    def write_lost(stimulus):
        return int(
            stimulus.cpu_write is not None
            and stimulus.host_write is not None
            and stimulus.cpu_write[0] == stimulus.host_write[0]
        )

    def reset(self):
        self.registers = [0] * MMIO_COUNT
        self.write_event = 0
        self.read_event = 0
        self.field_lost = 0

    def clock(self, stimulus):
        if stimulus.reset:
            self.reset()
            return
        write_event = read_event = 0
        field_index = self.field_index(stimulus)
        cpu_index = host_index = None
        if stimulus.cpu_write is not None:
            cpu_index = stimulus.cpu_write[0]
            write_event |= 1 << cpu_index
        if stimulus.host_write is not None:
            host_index = stimulus.host_write[0]
            write_event |= 1 << host_index
        for index in (stimulus.cpu_read, stimulus.host_read):
            if index is not None:
                read_event |= 1 << index
        self.field_lost = int(field_index is not None and field_index in (cpu_index, host_index))
        # Lowest priority first, so a higher-priority write to the same register wins.
        if field_index is not None:
            self.registers[field_index] = stimulus.field_write[1]
        if host_index is not None:
            self.registers[host_index] = stimulus.host_write[1]
        if cpu_index is not None:
            self.registers[cpu_index] = stimulus.cpu_write[1]
        self.write_event = write_event
        self.read_event = read_event


class MmioBench:
    """Drives one Stimulus a clock at the falling edge and checks the registered outputs
    at the falling edge and the combinational ones once the inputs have settled."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = MmioModel()
        self.clock_count = 0

    def check_registered(self):
        dut, model = self.dut, self.model
        values = int(dut.mmio_value.value)
        actual = [(values >> (8 * index)) & 0xFF for index in range(MMIO_COUNT)]
        where = f"clock {self.clock_count}"
        assert actual == model.registers, f"{where}: registers {actual}, expected {model.registers}"
        assert int(dut.mmio_write_event.value) == model.write_event, (
            f"{where}: write_event {int(dut.mmio_write_event.value):#05x}, expected {model.write_event:#05x}"
        )
        assert int(dut.mmio_read_event.value) == model.read_event, (
            f"{where}: read_event {int(dut.mmio_read_event.value):#05x}, expected {model.read_event:#05x}"
        )
        assert int(dut.field_lost.value) == model.field_lost, (
            f"{where}: field_lost {int(dut.field_lost.value)}, expected {model.field_lost}"
        )

    def apply(self, stimulus):
        dut, rng = self.dut, self.rng
        dut.rst.value = int(stimulus.reset)
        # Indexes and data of strobes that are low are random: they must have no effect.
        cpu_index = rng.randrange(MMIO_COUNT)
        host_index = rng.randrange(MMIO_COUNT)
        if stimulus.cpu_write is not None:
            cpu_index = stimulus.cpu_write[0]
        elif stimulus.cpu_read is not None:
            cpu_index = stimulus.cpu_read
        if stimulus.host_write is not None:
            host_index = stimulus.host_write[0]
        elif stimulus.host_read is not None:
            host_index = stimulus.host_read
        for port, write, read, index in (
            ("cpu", stimulus.cpu_write, stimulus.cpu_read, cpu_index),
            ("host", stimulus.host_write, stimulus.host_read, host_index),
        ):
            if read is not None and read != index:
                raise ValueError(f"{port} reads and writes different registers in one clock")
            getattr(dut, f"{port}_index").value = index
            getattr(dut, f"{port}_write_strobe").value = int(write is not None)
            getattr(dut, f"{port}_write_data").value = write[1] if write is not None else rng.randrange(256)
            getattr(dut, f"{port}_read_strobe").value = int(read is not None)
        field = stimulus.field_write
        dut.field_strobe.value = int(field is not None)
        dut.field_addr.value = field[0] if field is not None else rng.randrange(32)
        dut.field_data.value = field[1] if field is not None else rng.randrange(256)
        return cpu_index, host_index

    async def step(self, stimulus):
        """One clock; returns write_lost as seen in the strobe clock."""
        self.check_registered()
        cpu_index, host_index = self.apply(stimulus)
        await ReadOnly()
        dut, model = self.dut, self.model
        where = f"clock {self.clock_count}"
        # Reads are combinational and see the value before this clock's writes.
        assert int(dut.cpu_read_data.value) == model.registers[cpu_index], (
            f"{where}: cpu_read_data of register {FIRST_ADDRESS + cpu_index}"
        )
        assert int(dut.host_read_data.value) == model.registers[host_index], (
            f"{where}: host_read_data of register {FIRST_ADDRESS + host_index}"
        )
        write_lost = int(dut.host_write_lost.value)
        if not stimulus.reset:
            assert write_lost == model.write_lost(stimulus), (
                f"{where}: write_lost {write_lost} for {stimulus}"
            )
        model.clock(stimulus)
        await FallingEdge(dut.clk)
        self.clock_count += 1
        return write_lost

    async def idle(self, count=1):
        for _ in range(count):
            await self.step(Stimulus())

    def registers(self):
        values = int(self.dut.mmio_value.value)
        return [(values >> (8 * index)) & 0xFF for index in range(MMIO_COUNT)]


async def start_bench(dut, seed):
    """Reset from the random initial state, then one idle clock so the model and the
    design agree on every output."""
    start_clock(dut)
    bench = MmioBench(dut, random.Random(seed))
    bench.apply(Stimulus(reset=True))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    await bench.step(Stimulus(reset=True))
    await bench.step(Stimulus(reset=True))
    return bench


def distinct_values(rng, count):
    return rng.sample(range(1, 256), count)


@cocotb.test()
async def test_reset_values(dut):
    """From random initial state: every register 0, no event and no lost pulse in and
    after reset, and the read ports read 0."""
    bench = await start_bench(dut, 1)
    for _ in range(3):
        await bench.step(Stimulus(reset=True))
    assert bench.registers() == [0] * MMIO_COUNT
    await bench.idle(4)


@cocotb.test()
async def test_write_priority_same_clock(dut):
    """Every register, every non-empty set of writers in one clock: the register gets
    the CPU value, else the host value, else the field value; write_lost when CPU and
    host collide; the field lost pulse and the write event the clock after."""
    bench = await start_bench(dut, 2)
    rng = bench.rng
    for index in range(MMIO_COUNT):
        for count in (1, 2, 3):
            for writers in itertools.combinations(WRITERS, count):
                data = dict(zip(WRITERS, distinct_values(rng, 3)))
                stimulus = Stimulus(
                    cpu_write=(index, data["cpu"]) if "cpu" in writers else None,
                    host_write=(index, data["host"]) if "host" in writers else None,
                    field_write=(FIRST_ADDRESS + index, data["field"]) if "field" in writers else None,
                )
                write_lost = await bench.step(stimulus)
                winner = next(writer for writer in WRITERS if writer in writers)
                label = f"register {FIRST_ADDRESS + index}, writers {'+'.join(writers)}"
                assert write_lost == int({"cpu", "host"} <= set(writers)), f"{label}: write_lost {write_lost}"
                assert bench.registers()[index] == data[winner], f"{label}: value is not the {winner}'s"
                event = int(bench.dut.mmio_write_event.value)
                assert event == (0 if writers == ("field",) else 1 << index), f"{label}: write_event {event:#05x}"
                lost = int(bench.dut.field_lost.value)
                assert lost == int("field" in writers and len(writers) > 1), f"{label}: field_lost {lost}"
                await bench.idle()
                assert int(bench.dut.mmio_write_event.value) == 0 and int(bench.dut.field_lost.value) == 0, (
                    f"{label}: event or lost pulse longer than one clock"
                )


@cocotb.test()
async def test_write_priority_every_alignment(dut):
    """Each writer absent or strobing in clock 0, 1 or 2, on one register: writes in
    different clocks all land in order (the last one stays), same-clock writes follow
    the priority; the model checks every clock."""
    bench = await start_bench(dut, 3)
    rng = bench.rng
    outcomes = set()
    for index in range(MMIO_COUNT):
        for timing in itertools.product((None, 0, 1, 2), repeat=3):
            data = {writer: distinct_values(rng, 1)[0] for writer in WRITERS}
            when = dict(zip(WRITERS, timing))
            lost_seen = []
            for clock in range(3):
                stimulus = Stimulus(
                    cpu_write=(index, data["cpu"]) if when["cpu"] == clock else None,
                    host_write=(index, data["host"]) if when["host"] == clock else None,
                    field_write=(FIRST_ADDRESS + index, data["field"]) if when["field"] == clock else None,
                )
                lost_seen.append(await bench.step(stimulus))
            await bench.idle()
            present = [writer for writer in WRITERS if when[writer] is not None]
            if present:
                # The last clock with a write decides; in it, the highest priority wins.
                last_clock = max(when[writer] for writer in present)
                winner = next(writer for writer in WRITERS if when[writer] == last_clock)
                assert bench.registers()[index] == data[winner], f"timing {when}: {winner} should have won"
                outcomes.add((winner, sum(lost_seen)))
    assert ("cpu", 1) in outcomes and ("host", 0) in outcomes and ("field", 0) in outcomes
    cover.hit("MMIO-1", "cpu_host", "host_field", "cpu_field", "all_three")


@cocotb.test()
async def test_different_registers_same_clock(dut):
    """CPU, host and field writing three different registers in one clock: all land,
    nothing is lost, the CPU and host registers raise their write events."""
    bench = await start_bench(dut, 4)
    rng = bench.rng
    for _ in range(60):
        cpu_index, host_index, field_index = rng.sample(range(MMIO_COUNT), 3)
        cpu_data, host_data, field_data = distinct_values(rng, 3)
        write_lost = await bench.step(
            Stimulus(
                cpu_write=(cpu_index, cpu_data),
                host_write=(host_index, host_data),
                field_write=(FIRST_ADDRESS + field_index, field_data),
            )
        )
        assert write_lost == 0
        values = bench.registers()
        assert (values[cpu_index], values[host_index], values[field_index]) == (cpu_data, host_data, field_data)
        assert int(bench.dut.mmio_write_event.value) == (1 << cpu_index) | (1 << host_index)
        assert int(bench.dut.field_lost.value) == 0
        await bench.idle(rng.randint(0, 2))


@cocotb.test()
async def test_field_address_outside_window(dut):
    """Field writes to addresses 0..21 change no register and raise no lost pulse, also
    when the CPU or the host writes the register whose index the address aliases."""
    bench = await start_bench(dut, 5)
    rng = bench.rng
    for index in range(MMIO_COUNT):
        await bench.step(Stimulus(host_write=(index, 0x40 + index)))
    for address in range(FIRST_ADDRESS):
        before = bench.registers()
        await bench.step(Stimulus(field_write=(address, rng.randrange(256))))
        assert bench.registers() == before, f"field write to address {address} changed a register"
        assert int(bench.dut.field_lost.value) == 0 and int(bench.dut.mmio_write_event.value) == 0
        # The CPU writes the register named by the address's low bits, the host the one
        # named by (address - 22) modulo 16: neither may make the field write collide.
        cpu_index = address % 16 if address % 16 < MMIO_COUNT else rng.randrange(MMIO_COUNT)
        host_index = (address - FIRST_ADDRESS) % 16
        if host_index >= MMIO_COUNT or host_index == cpu_index:
            host_index = (cpu_index + 1) % MMIO_COUNT
        await bench.step(
            Stimulus(
                cpu_write=(cpu_index, rng.randrange(256)),
                host_write=(host_index, rng.randrange(256)),
                field_write=(address, rng.randrange(256)),
            )
        )
        assert int(bench.dut.field_lost.value) == 0, f"lost pulse for field address {address}"
    await bench.idle(2)


@cocotb.test()
async def test_events_and_reads(dut):
    """Read and write events of CPU and host for every register: one clock, the clock
    after the strobe; one pulse for two strobes in one clock; back-to-back strobes give
    back-to-back pulses; a read in the clock of a write sees the old value."""
    bench = await start_bench(dut, 6)
    rng = bench.rng
    dut = bench.dut
    for index in range(MMIO_COUNT):
        for port in ("cpu", "host"):
            data = rng.randrange(256)
            await bench.step(Stimulus(**{f"{port}_write": (index, data), f"{port}_read": index}))
            assert bench.registers()[index] == data
            assert int(dut.mmio_write_event.value) == 1 << index
            assert int(dut.mmio_read_event.value) == 1 << index
            await bench.idle()
            assert int(dut.mmio_write_event.value) == 0 and int(dut.mmio_read_event.value) == 0
        # Both ports read the register in one clock: one pulse.
        await bench.step(Stimulus(cpu_read=index, host_read=index))
        assert int(dut.mmio_read_event.value) == 1 << index
        # Two reads in consecutive clocks: the event is high for two clocks.
        await bench.step(Stimulus(host_read=index))
        assert int(dut.mmio_read_event.value) == 1 << index
        await bench.idle()
        assert int(dut.mmio_read_event.value) == 0
        # A CPU and a host write in one clock: one pulse, coinciding with the new value.
        await bench.step(Stimulus(cpu_write=(index, 0x11), host_write=(index, 0x22)))
        assert int(dut.mmio_write_event.value) == 1 << index and bench.registers()[index] == 0x11
        await bench.idle()
    await bench.idle(2)
    cover.hit("MMIO-2", "cpu_write", "cpu_read", "host_write", "host_read")


@cocotb.test()
async def test_reset_in_operation(dut):
    """Reset with every register written and strobes active in the reset clocks: all
    registers 0, no event and no lost pulse afterwards."""
    bench = await start_bench(dut, 7)
    rng = bench.rng
    for _ in range(20):
        for index in range(MMIO_COUNT):
            await bench.step(Stimulus(field_write=(FIRST_ADDRESS + index, rng.randrange(1, 256))))
        collision = rng.randrange(MMIO_COUNT)
        busy = Stimulus(
            cpu_write=(collision, rng.randrange(256)),
            cpu_read=collision,
            host_write=(collision, rng.randrange(256)),
            host_read=collision,
            field_write=(FIRST_ADDRESS + collision, rng.randrange(256)),
        )
        await bench.step(busy)  # events and a lost pulse are pending at the reset edge
        for _ in range(rng.randint(1, 3)):
            busy.reset = True
            await bench.step(busy)
        assert bench.registers() == [0] * MMIO_COUNT
        assert int(bench.dut.mmio_write_event.value) == 0 and int(bench.dut.field_lost.value) == 0
        await bench.idle(rng.randint(1, 3))


def random_stimulus(rng):
    def index():
        # Collisions are frequent: half the strobes go to two registers.
        return rng.choice((3, 7)) if rng.random() < 0.5 else rng.randrange(MMIO_COUNT)

    cpu_index, host_index = index(), index()
    field_address = FIRST_ADDRESS + index() if rng.random() < 0.9 else rng.randrange(FIRST_ADDRESS)
    return Stimulus(
        cpu_write=(cpu_index, rng.randrange(256)) if rng.random() < 0.4 else None,
        cpu_read=cpu_index if rng.random() < 0.3 else None,
        host_write=(host_index, rng.randrange(256)) if rng.random() < 0.4 else None,
        host_read=host_index if rng.random() < 0.3 else None,
        field_write=(field_address, rng.randrange(256)) if rng.random() < 0.5 else None,
        reset=rng.random() < 0.01,
    )


@cocotb.test()
async def test_random_traffic(dut):
    """Random strobes on all three ports with frequent collisions and occasional resets,
    against the model in every clock; every outcome of the priority table occurs."""
    bench = await start_bench(dut, 8)
    rng = bench.rng
    seen = set()
    for _ in range(6000):
        stimulus = random_stimulus(rng)
        await bench.step(stimulus)
        if stimulus.reset:
            continue
        field_index = MmioModel.field_index(stimulus)
        cpu_index = stimulus.cpu_write[0] if stimulus.cpu_write else None
        host_index = stimulus.host_write[0] if stimulus.host_write else None
        if field_index is not None and field_index == cpu_index == host_index:
            seen.add("cpu+host+field")
        elif cpu_index is not None and cpu_index == host_index:
            seen.add("cpu+host")
        elif field_index is not None and field_index == cpu_index:
            seen.add("cpu+field")
        elif field_index is not None and field_index == host_index:
            seen.add("host+field")
    assert seen == {"cpu+host+field", "cpu+host", "cpu+field", "host+field"}, seen
