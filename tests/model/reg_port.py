"""The companion register port, from the specification's Register port section: a
protocol check of one clock's signals, and a register map whose reads may have side
effects; the strobe of one clock as the models take it; and the check of the constants
that a block's specification names against its RTL package. Master and slave models of
every companion block build on it."""

from dataclasses import dataclass

from model.isa_model import load_package_constants

DATA_MASK = 0xFF
ADDR_WIDTH_MIN = 4
ADDR_WIDTH_MAX = 6


class ProtocolError(AssertionError):
    pass


@dataclass
class PortSample:
    """The port's signals in one clock, as seen before the edge that ends it."""

    addr: int
    wdata: int
    write: int
    read: int
    rdata: int


@dataclass
class Access:
    """A register-port strobe of one clock."""

    addr: int
    write: bool = False
    data: int = 0


def package_mismatches(names, path):
    """(name, specification value, package value) for every constant of `names` (package
    name -> the specification's value) that differs in the package at `path`."""
    found = load_package_constants(path)
    return [(name, value, found.get(name)) for name, value in names.items()
            if found.get(name) != value]


def check_clock(sample, where=""):
    """The rules that hold in every clock: never write and read together, and read data
    0 outside a read strobe (so that a master may OR several slaves)."""
    if sample.write and sample.read:
        raise ProtocolError(f"{where}: write and read strobes in one clock")
    if not sample.read and sample.rdata != 0:
        raise ProtocolError(f"{where}: rdata {sample.rdata:#04x} outside a read strobe")


class RegisterMap:
    """A slave's registers on the port: a write lands at the edge ending its clock, a
    read returns the register's value in its strobe clock and applies the register's
    read side effect (if any) at that edge; an address that no register decodes reads 0,
    ignores writes and has no side effect."""

    def __init__(self, addr_width):
        if not ADDR_WIDTH_MIN <= addr_width <= ADDR_WIDTH_MAX:
            raise ValueError(f"register port address width {addr_width}")
        self.addr_width = addr_width
        self.readers = {}  # address -> function returning the value read
        self.writers = {}  # address -> function taking the byte written
        self.read_effects = {}  # address -> function called at the edge ending the read

    def register(self, address, reader=None, writer=None, read_effect=None):
        self.readers[address] = reader
        self.writers[address] = writer
        if read_effect is not None:
            self.read_effects[address] = read_effect

    def read(self, address):
        """Value in the strobe clock; then the side effect of the edge that ends it."""
        address &= (1 << self.addr_width) - 1
        reader = self.readers.get(address)
        value = reader() if reader is not None else 0
        effect = self.read_effects.get(address)
        if effect is not None:
            effect()
        return value

    def write(self, address, data):
        address &= (1 << self.addr_width) - 1
        writer = self.writers.get(address)
        if writer is not None:
            writer(data & DATA_MASK)

    def strobe(self, access):
        """The strobe of one clock (an Access, or None): a read's value, else 0."""
        if access is None:
            return 0
        if access.write:
            self.write(access.addr, access.data)
            return 0
        return self.read(access.addr)
