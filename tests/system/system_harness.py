"""What the system benches share: their harnesses wire the sequencer, its program memory
and mmio_bridge once, in tb_seq_bridge (instance u_harness), and hand the bridge's target
ports out as <block>_reg_addr, _wdata, _write, _read and _rdata. Here: building and
loading a program image, reading an MMIO register, and watching a target port."""

from dataclasses import dataclass
from pathlib import Path

from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge

from model.assembler import assemble_with_symbols

CASES = Path(__file__).resolve().parents[1] / "cases"
PROGRAM_WORDS = 2048
UNUSED_WORD = 0x3BFF  # an undefined opcode: a runaway program faults at once
RDATA = 9  # the bridge's RDATA register (MMIO 31) as an index into mmio_value


@dataclass
class PortAccess:
    time: int  # ps, the clk edge that starts the strobe's clock
    address: int
    write: bool
    wdata: int
    rdata: int  # the target's read data in that clock


def program_image(source, **symbols):
    """The 2048 program words of `source` (text, or a file in tests/cases) with the given
    symbols defined ahead of it; INCLUDE names files in tests/cases."""
    if isinstance(source, Path):
        source = source.read_text()
    header = "".join(f"{name} EQU {value:#x}\n" for name, value in symbols.items())
    words, _symbols, used = assemble_with_symbols(header + source, include_dir=CASES)
    image = [UNUSED_WORD] * PROGRAM_WORDS
    for address in used:
        image[address] = words[address]
    return image


def load_program(dut, image):
    """Writes the image into every word of the harness's program memory."""
    memory = dut.u_harness.u_seq.prog_mem
    for address in range(PROGRAM_WORDS):
        memory[address].value = image[address]


def mmio_register(dut, index):
    """MMIO register 22 + index as the sequencer drives it."""
    return int(dut.mmio_value.value) >> (8 * index) & 0xFF


async def watch_port(dut, block, on_access, write=True):
    """Calls on_access(PortAccess) for each write (or, write=False, read) strobe on the
    block's target port, sampled in its clock; each strobe lasts exactly one clock."""
    def signal(name):
        return getattr(dut, f"{block}_reg_{name}")
    strobe = signal("write" if write else "read")
    while True:
        await RisingEdge(strobe)
        rose = now_ps()
        await ReadOnly()
        on_access(PortAccess(rose, int(signal("addr").value), write,
                             int(signal("wdata").value), int(signal("rdata").value)))
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(strobe.value), f"{block} strobe from {rose} ps longer than a clock"


def now_ps():
    return int(round(get_sim_time("ps")))
