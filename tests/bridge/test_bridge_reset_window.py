"""mmio_bridge with a fall of its rst_n in the hold window of a command's clock edge, the
MMIO registers and the targets on another reset. A zero-delay simulation has no setup and
hold window, so the bench models it: each flop with an untimed path from the pin to its D
takes the new value at the edge or one edge later, a free choice per bit, and every target
access and field write must carry what one command gave (see reset_in_hold_window)."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model import bridge_model as bm

CLOCK_PS = 27126
ADDR, WDATA, CMD, RDATA = 6, 7, 8, 9  # the default MMIO indices
TRIALS = 1500
HELD_CLOCKS = 3  # the pin stays low this many clocks after the fall

# The registers of bridge_seq; every one reads the conditioned reset net rst.
BRIDGE_FLOPS = ("state_q", "cmd_q", "addr_q", "wdata_q", "rdata_q", "retry_q", "overrun_q",
                "lost_q", "status_lost_q")
# The flops of reset_sync with their D as a function of the other flops (the wrapper's
# description in the specification); its other objects are ports and its parameter.
SYNC_D = {
    "release_meta": lambda flops: 1,
    "release_sync": lambda flops: flops["release_meta"],
    "rst_q": lambda flops: 1 - flops["release_meta"],
}
SYNC_OTHERS = {"clk", "rst_n_async", "rst", "ASSERT_AT_ONCE"}

# The edges of each command by the chapter's timing, named by the states they join;
# edge 0 ends the clock of the CMD write event.
READ_EDGES = ("IDLE->ISSUE", "ISSUE->D_STRB", "D_STRB->D_WAIT", "D_WAIT->S_STRB",
              "S_STRB->S_WAIT", "S_WAIT->IDLE")
OTHER_EDGES = ("IDLE->ISSUE", "ISSUE->S_STRB", "S_STRB->S_WAIT", "S_WAIT->IDLE")


def edges_of(trial):
    """A READ to a target at or above TARGETS is BAD_CMD: no read, WRITE's timing."""
    return READ_EDGES if trial.read_ok else OTHER_EDGES


class Trial:
    def __init__(self, number, cmd, addr, wdata, edge, targets):
        self.number, self.cmd, self.addr, self.wdata, self.edge = number, cmd, addr, wdata, edge
        self.target, self.register = addr >> 6, addr & 0x3F
        in_range = self.target < targets
        self.write_ok = cmd == bm.CMD_WRITE and in_range
        self.read_ok = cmd == bm.CMD_READ and in_range
        self.status = bm.DONE | (0 if self.write_ok or self.read_ok else bm.BAD_CMD)
        self.accesses = []  # (kind, details) in clock order
        self.choices = {}  # window flop -> bits that took the new value at E
        self.window = []  # window flops found at the fall

    def describe(self):
        choices = ", ".join(f"{name} {mask:#x}" for name, mask in self.choices.items())
        return (f"trial {self.number}, CMD {self.cmd:#04x} ADDR {self.addr:#04x} WDATA "
                f"{self.wdata:#04x}, fall 1 ps after edge {edges_of(self)[self.edge]}; "
                f"window flops {self.window}; taken at E: {choices or 'none'}")


class ResetWindowBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.targets = len(dut.tgt_write)
        self.seq = dut.u_bridge.u_seq
        self.sync = dut.u_bridge.u_reset_sync
        # The bench's target register files; not reset with the bridge.
        self.target_regs = [[self.rng.randrange(1, 256) for _ in range(64)]
                            for _ in range(self.targets)]
        self.cpu_writes = []  # (index, data) for the coming clocks
        self.trial = None
        self.reset_values = {}
        self.sync_flops = []
        self.counts = {"window bits": 0, "taken at E": 0, "deposits": 0, "tgt_write": 0,
                       "tgt_read": 0, "field": 0, "bad": 0}
        self.edge_counts = {}
        self.window_seen = {}
        self.bad = []
        self.bad_kinds = {}  # "<access> wrong" or "<access> repeated": count
        self.first_bad = {}  # the same keys: the first such access

    async def start(self):
        dut = self.dut
        await Timer(2, unit="ps")
        dut.cpu_write_strobe.value = 0
        dut.cpu_index.value = 0
        dut.cpu_write_data.value = 0
        dut.tgt_rdata.value = 0
        dut.seq_rst_n.value = 0
        dut.bridge_rst_n.value = 0
        Clock(dut.clk, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
        for _ in range(4):
            await FallingEdge(dut.clk)
        # Reset values of the bridge's registers, as the design holds them in reset.
        self.reset_values = {name: int(getattr(self.seq, name).value) for name in BRIDGE_FLOPS}
        flops = {str(handle._name) for handle in self.seq if str(handle._name).endswith("_q")}
        assert flops == set(BRIDGE_FLOPS), f"bridge_seq flops {sorted(flops)}: not the known set"
        names = {str(handle._name) for handle in self.sync}
        unknown = names - set(SYNC_D) - SYNC_OTHERS
        assert not unknown, f"reset_sync holds {sorted(unknown)}, whose D the bench does not know"
        self.sync_flops = [name for name in SYNC_D if name in names]
        dut._log.info("reset_sync flops %s, bridge reset values %s", self.sync_flops,
                      self.reset_values)
        dut.seq_rst_n.value = 1
        dut.bridge_rst_n.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        assert not int(dut.bridge_busy.value), "bridge busy after reset"

    async def clock(self, fall=False):
        """From one falling edge to the next; fall: drop bridge_rst_n 1 ps after the edge."""
        await RisingEdge(self.dut.clk)
        if fall:
            await self.fall_in_hold_window()
        await FallingEdge(self.dut.clk)
        self.sample()
        self.drive()

    def sync_values(self):
        return {name: int(getattr(self.sync, name).value) for name in self.sync_flops}

    async def fall_in_hold_window(self):
        dut, trial = self.dut, self.trial
        await Timer(1, unit="ps")
        expected_state = edges_of(trial)[trial.edge].split("->")[1]
        state = bm.STATES[int(self.seq.state_q.value)]
        assert state == expected_state, (
            f"{trial.describe()}: state {state} after the edge, the chapter gives {expected_state}")
        reset_before = int(self.seq.rst.value)
        sync_before = self.sync_values()
        d_before = {name: SYNC_D[name](sync_before) for name in self.sync_flops}
        dut.bridge_rst_n.value = 0
        await Timer(1, unit="ps")
        # What the fall changed, before any deposit: the untimed paths from the pin.
        sync_after = self.sync_values()
        d_after = {name: SYNC_D[name](sync_after) for name in self.sync_flops}
        window = {}  # flop -> (handle, width, new value)
        if int(self.seq.rst.value) != reset_before:
            for name in BRIDGE_FLOPS:
                handle = getattr(self.seq, name)
                window[name] = (handle, len(handle), self.reset_values[name])
        for name in self.sync_flops:
            if d_after[name] != d_before[name]:
                window[name] = (getattr(self.sync, name), 1, d_after[name])
        trial.window = list(window)
        for name, (handle, width, new) in window.items():
            self.window_seen[name] = self.window_seen.get(name, 0) + 1
            mask = self.rng.getrandbits(width)
            trial.choices[name] = mask
            self.counts["window bits"] += width
            self.counts["taken at E"] += bin(mask).count("1")
            old = int(handle.value)
            value = (old & ~mask) | (new & mask)
            if value != old:
                self.counts["deposits"] += 1
                handle.value = value

    def drive(self):
        dut = self.dut
        if self.cpu_writes:
            index, data = self.cpu_writes.pop(0)
            dut.cpu_index.value = index
            dut.cpu_write_data.value = data
            dut.cpu_write_strobe.value = 1
        else:
            dut.cpu_write_strobe.value = 0
        # Each target's read data in this clock: its register at tgt_addr.
        register = int(dut.tgt_addr.value)
        dut.tgt_rdata.value = sum(self.target_regs[target][register] << (8 * target)
                                  for target in range(self.targets))

    def sample(self):
        """The accesses of the clock that ends at the next rising edge, where the targets and
        the MMIO registers take them."""
        dut, trial = self.dut, self.trial
        register = int(dut.tgt_addr.value)
        wdata = int(dut.tgt_wdata.value)
        writes, reads = int(dut.tgt_write.value), int(dut.tgt_read.value)
        for target in range(self.targets):
            if writes >> target & 1:
                self.counts["tgt_write"] += 1
                self.record("tgt_write", target, register, wdata)
                self.target_regs[target][register] = wdata
            if reads >> target & 1:
                self.counts["tgt_read"] += 1
                self.record("tgt_read", target, register, self.target_regs[target][register])
        if int(dut.field_wr_strobe.value):
            self.counts["field"] += 1
            self.record("field", int(dut.field_wr_addr.value), int(dut.field_wr_data.value))
        assert not int(dut.field_wr_lost.value), "a field write lost with no CPU write to it"

    def record(self, kind, *details):
        trial = self.trial
        problem = self.judge(trial, kind, *details)
        trial.accesses.append((kind, details))
        if problem:
            self.counts["bad"] += 1
            key = f"{kind} {'repeated' if problem.startswith('a second') else 'wrong'}"
            self.bad_kinds[key] = self.bad_kinds.get(key, 0) + 1
            self.first_bad.setdefault(key, f"{trial.describe()}: {problem}")
            self.bad.append(f"{trial.describe()}: {problem}")

    @staticmethod
    def judge(trial, kind, *details):
        """Why the access is not whole, or None."""
        if kind == "field":
            field_addr, data = details
            earlier = [access for access in trial.accesses
                       if access[0] == kind and access[1][0] == field_addr]
            what = f"field write {data:#04x} to {field_addr}"
            if field_addr == bm.MMIO_FIRST + RDATA:
                reads = [access for access in trial.accesses if access[0] == "tgt_read"]
                if not trial.read_ok or len(reads) != 1:
                    return f"RDATA {what} with no read of this command"
                if data != reads[0][1][2]:
                    return f"RDATA {what}, the command's read returned {reads[0][1][2]:#04x}"
            elif field_addr == bm.MMIO_FIRST + CMD:
                if data != trial.status:
                    return f"status {what}, the chapter gives {trial.status:#04x}"
            else:
                return f"{what}, neither RDATA nor CMD"
            return f"a second {what}" if earlier else None
        target, register, data = details
        earlier = [access for access in trial.accesses if access[0] == kind]
        what = f"{kind} target {target} register {register:#04x}"
        if kind == "tgt_write":
            if not trial.write_ok:
                return f"{what} data {data:#04x} by no write command"
            if (target, register, data) != (trial.target, trial.register, trial.wdata):
                return (f"{what} data {data:#04x}, the command gave target {trial.target} "
                        f"register {trial.register:#04x} data {trial.wdata:#04x}")
        else:
            if not trial.read_ok:
                return f"{what} by no read command"
            if (target, register) != (trial.target, trial.register):
                return (f"{what}, the command gave target {trial.target} register "
                        f"{trial.register:#04x}")
        return f"a second {what}" if earlier else None

    def draw_command(self):
        rng = self.rng
        kind = rng.choice(("write", "write", "read", "read", "read", "bad"))
        if kind == "bad":
            cmd = rng.choice((0x00, 0x03, 0x41, 0x7F))
        else:
            cmd = bm.CMD_WRITE if kind == "write" else bm.CMD_READ
        # Target selects at and above TARGETS too (BAD_CMD by target).
        addr = rng.randrange(256)
        wdata = rng.choice((0xFF, rng.randrange(256)))
        return cmd, addr, wdata

    async def run_trial(self, number):
        dut = self.dut
        cmd, addr, wdata = self.draw_command()
        self.trial = trial = Trial(number, cmd, addr, wdata, 0, self.targets)
        trial.edge = edge = self.rng.randrange(len(edges_of(trial)))
        name = edges_of(trial)[edge]
        self.edge_counts[name] = self.edge_counts.get(name, 0) + 1
        # The CPU's writes of ADDR, WDATA and CMD in three clocks, as a program does them.
        self.cpu_writes = [(ADDR, addr), (WDATA, wdata), (CMD, cmd)]
        for _ in range(8):
            await self.clock()
            if int(dut.mmio_write_event.value) >> CMD & 1:
                break
        else:
            raise AssertionError(f"{trial.describe()}: no CMD write event")
        # The next rising edge is edge 0 (IDLE->ISSUE).
        for index in range(edge + 1):
            await self.clock(fall=index == edge)
        for _ in range(HELD_CLOCKS):
            await self.clock()
        dut.bridge_rst_n.value = 1
        # Released at the 2nd or 3rd edge after the pin rises; then back in IDLE.
        for _ in range(4):
            await self.clock()
        assert not int(dut.bridge_busy.value), f"{trial.describe()}: busy after the reset"
        assert not self.cpu_writes


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_in_hold_window(dut):
    """Many trials, each a command by CPU writes of ADDR, WDATA and CMD, and a fall of
    bridge_rst_n 1 ps after one edge E of it: every edge from the Idle->Issue edge at which
    the command is latched to the one that returns to IDLE, placed by the chapter's timing
    from the CMD write event and checked against the state the chapter gives for it.

    Window flops are found by observation, not by a switch: the fall is at a time that is
    not a clock edge, so a net that changes then is on an untimed path from the pin. A
    register of bridge_seq (state_q, cmd_q, addr_q, wdata_q, rdata_q, retry_q and the flags
    overrun_q, lost_q, status_lost_q; every *_q of bridge_seq) is a window flop when the
    conditioned reset net it reads (bridge_seq's rst) changed at the fall; its new value is
    its reset value, observed in reset at the start. A flop inside reset_sync is a window
    flop when its D changed at the fall, its new value being the new D (release_meta: D = 1;
    release_sync: D = release_meta; rst_q: D = ~release_meta; any other flop fails the
    bench). For each bit of each window flop a seeded random choice: it took the new value
    at E (a deposit right after the fall) or only at E + 1 (left to the simulator).

    A consumer that the bridge's reset does not reach takes a whole group from one edge or
    nothing: each target write carries the command's target, register and data, each target
    read the command's target and register, at most one access per command; a field write
    goes to RDATA with the byte the command's read returned, or to CMD with the status byte
    the chapter gives for the command, each at most once (nothing writes the MMIO registers
    during a command, so no field write loses)."""
    bench = ResetWindowBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    for number in range(TRIALS):
        await bench.run_trial(number)
    counts = bench.counts
    dut._log.info(
        "FIGURE bridge reset window: %d trials (edges %s), window flops found %s, %d window "
        "flop bits, %d taken at E (%d deposits changed a flop); %d tgt_write, %d tgt_read, "
        "%d field writes; %d not whole %s", TRIALS, bench.edge_counts, bench.window_seen,
        counts["window bits"], counts["taken at E"], counts["deposits"], counts["tgt_write"],
        counts["tgt_read"], counts["field"], counts["bad"], bench.bad_kinds)
    # The bench must have reached what it judges: every edge, accesses of each kind.
    assert len(bench.edge_counts) == len(set(READ_EDGES) | set(OTHER_EDGES))
    assert counts["tgt_write"] and counts["tgt_read"] and counts["field"]
    assert bench.window_seen and counts["deposits"], "no window flop took the new value at E"
    assert not bench.bad, (f"{len(bench.bad)} accesses not whole; the first of each kind:\n  "
                           + "\n  ".join(bench.first_bad.values()))
