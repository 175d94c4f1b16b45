"""Clock-level model of mmio_bridge, written from the specification's MMIO bridge chapter:
command start on the CMD write event, one target access, the RDATA and status writes
through the field port with their retries, OVERRUN, BAD_CMD, LOST and status_lost.
clock(inputs) gives the outputs of one clock and moves to the next."""

from dataclasses import dataclass

MMIO_FIRST = 22
CMD_WRITE = 0x01
CMD_READ = 0x02
DONE, LOST, BAD_CMD, OVERRUN = 1 << 7, 1 << 6, 1 << 5, 1 << 4
TARGET_ADDR_BITS = 6
STATES = ("IDLE", "ISSUE", "D_STRB", "D_WAIT", "S_STRB", "S_WAIT")


@dataclass
class Inputs:
    mmio_value: list  # ten bytes
    write_event: int  # ten bits
    field_lost: int
    tgt_rdata: list  # a byte per target


@dataclass
class Outputs:
    state: str
    tgt_addr: int = 0
    tgt_wdata: int = 0
    tgt_write: int = 0  # a bit per target
    tgt_read: int = 0
    field_strobe: int = 0
    field_addr: int = 0
    field_data: int = 0
    busy: int = 0
    status_lost: int = 0

    def compare(self, actual):
        """Differences to the design's outputs of the same clock; addresses and data
        only where a strobe makes them matter."""
        names = ["tgt_write", "tgt_read", "field_strobe", "busy", "status_lost"]
        if self.tgt_write or self.tgt_read:
            names += ["tgt_addr"]
        if self.tgt_write:
            names += ["tgt_wdata"]
        if self.field_strobe:
            names += ["field_addr", "field_data"]
        return {name: (getattr(actual, name), getattr(self, name)) for name in names
                if getattr(actual, name) != getattr(self, name)}


@dataclass
class Command:
    cmd: int
    addr: int
    wdata: int
    status: int = DONE
    rdata: int = 0
    tries: int = 0
    written: int = 0  # the status byte of the last status strobe


class BridgeModel:
    def __init__(self, addr_index=6, wdata_index=7, cmd_index=8, rdata_index=9, targets=4,
                 retry_limit=3):
        self.addr_index = addr_index
        self.wdata_index = wdata_index
        self.cmd_index = cmd_index
        self.rdata_index = rdata_index
        self.targets = targets
        self.retry_limit = retry_limit
        self.completed = []  # (command, status written or None)
        self.reset()

    def reset(self):
        self.state = "IDLE"
        self.command = None
        self.status_lost_next = 0

    def _target(self):
        return self.command.addr >> TARGET_ADDR_BITS

    def clock(self, inputs):
        """Outputs of this clock, from the state and the inputs sampled in it; then the
        state of the next clock."""
        state = self.state
        out = Outputs(state=state, busy=int(state != "IDLE"),
                      status_lost=self.status_lost_next)
        self.status_lost_next = 0
        event = inputs.write_event >> self.cmd_index & 1
        command = self.command
        if state == "IDLE":
            if event:
                value = inputs.mmio_value
                self.command = Command(value[self.cmd_index], value[self.addr_index],
                                       value[self.wdata_index])
                self.state = "ISSUE"
            return out
        # A CMD write while busy is dropped; it shows in every later status strobe.
        if event:
            command.status |= OVERRUN
        if state == "ISSUE":
            good = command.cmd in (CMD_WRITE, CMD_READ) and self._target() < self.targets
            if not good:
                command.status |= BAD_CMD
                self.state = "S_STRB"
            else:
                out.tgt_addr = command.addr & ((1 << TARGET_ADDR_BITS) - 1)
                bit = 1 << self._target()
                if command.cmd == CMD_WRITE:
                    out.tgt_write, out.tgt_wdata = bit, command.wdata
                    self.state = "S_STRB"
                else:
                    out.tgt_read = bit
                    command.rdata = inputs.tgt_rdata[self._target()]
                    self.state = "D_STRB"
            command.tries = 0
        elif state in ("D_STRB", "S_STRB"):
            out.field_strobe = 1
            if state == "D_STRB":
                out.field_addr, out.field_data = MMIO_FIRST + self.rdata_index, command.rdata
            else:
                out.field_addr, out.field_data = MMIO_FIRST + self.cmd_index, command.status
                command.written = command.status
            command.tries += 1
            self.state = "D_WAIT" if state == "D_STRB" else "S_WAIT"
        elif state in ("D_WAIT", "S_WAIT"):
            data_write = state == "D_WAIT"
            if inputs.field_lost and command.tries <= self.retry_limit:
                self.state = "D_STRB" if data_write else "S_STRB"
            elif data_write:
                if inputs.field_lost:
                    command.status |= LOST
                command.tries = 0
                self.state = "S_STRB"
            else:
                status = None if inputs.field_lost else command.written
                self.status_lost_next = int(inputs.field_lost)
                self.completed.append((command, status))
                self.command = None
                self.state = "IDLE"
        return out

