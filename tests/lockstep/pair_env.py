"""Environment of the lockstep pair's harness: the sequencer's top-level environment
(frame model, UART models, program memory, state read-back through the master copy), plus
the comparator's register port, a watch on lockstep_error, and single-flop faults
deposited or forced in either copy. PairCommandEnv is the environment in which the
sequencer's top-level tests run on the pair: any mismatch fails the test at once."""

import os

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange

from model import lockstep_model as lm
from model.isa_model import RAM_WORD_WIDTH, ram_word
from model.reg_port import PortSample, check_clock
from top.top_env import CLOCK_PS, TopEnv, clock_index, deposit_ram_word, now_ps

RAM_BANKS = int(os.environ.get("TOP_RAM_BANKS", "2"))
BAUD_DIV = int(os.environ.get("TOP_BAUD_DIV", "4"))
DELAY = int(os.environ.get("LOCKSTEP_DELAY", "2"))
SIDES = ("u_master", "u_shadow")

# One output flop per compare group, inside a copy (overseer_seq_top), whose output
# reaches that group's signals and no other group's in the same clock.
GROUP_FLOPS = {
    lm.GROUP_ROM_BUS: "u_core.u_pc_stack.pc_q",  # rom_addr while the core runs
    lm.GROUP_UART: "u_uart_tx.line_q",  # uart_txd
    lm.GROUP_MMIO_VALUE: "u_mmio_regs.register_q",  # mmio_value
    lm.GROUP_MMIO_EVENT: "u_mmio_regs.write_event_q",  # mmio_write_event
    lm.GROUP_STATUS: "u_core.u_run_ctrl.fault_code_q",  # fault_code
}


class PairEnv(TopEnv):
    TOP_PATH = "u_pair.u_master"
    # A rise of lockstep_error fails the test in the clock it happens.
    FAIL_ON_MISMATCH = False

    def __init__(self, dut, seed=1, ram_banks=RAM_BANKS, baud_div=BAUD_DIV):
        super().__init__(dut, ram_banks=ram_banks, baud_div=baud_div, seed=seed)
        self.delay = DELAY
        self.error_rises = []  # times at which lockstep_error rose
        self.watch = None
        self.harness_writes = []  # program-memory and RAM writes for the next falling edge
        self.writer = None

    async def start(self, boot_halt=1):
        for name in ("reg_addr", "reg_wdata", "reg_write", "reg_read"):
            getattr(self.dut, name).value = 0
        self.watch = cocotb.start_soon(self._watch_error())
        await super().start(boot_halt=boot_halt)

    async def _watch_error(self):
        signal = self.dut.lockstep_error
        while True:
            await ValueChange(signal)
            if int(signal.value) == 1:
                self.error_rises.append(now_ps())
                if self.FAIL_ON_MISMATCH:
                    raise AssertionError(
                        f"lockstep_error rose at {now_ps()} ps (clock {clock_index(now_ps())}): "
                        "the copies differed (a shadow output 1 clock before, a master "
                        "output DELAY + 1)")

    def side(self, name):
        return getattr(self.dut.u_pair, name)

    def flop(self, side, group):
        handle = self.side(side)
        for name in GROUP_FLOPS[group].split("."):
            handle = getattr(handle, name)
        return handle

    def assert_no_error(self, where):
        """No mismatch since the last pin reset, on the pin and on the watch."""
        assert int(self.dut.lockstep_error.value) == 0, f"{where}: lockstep_error = 1"
        assert int(self.dut.selftest_error.value) == 0, f"{where}: selftest_error = 1"
        assert not self.error_rises, f"{where}: lockstep_error rose at {self.error_rises}"

    async def pin_reset(self, clocks=10, sync_memories=True):
        await super().pin_reset(clocks=clocks, sync_memories=sync_memories)
        self.error_rises.clear()

    # --- writes behind the host's back (core halted) --------------------------------
    # Made in the middle of a clock, at the next falling edge: a program word changed in
    # the time step of a rising edge would race the sampling of rom_data by the master and
    # by the shadow's input delay (the pair's checker compares the two).
    def between_edges(self, write):
        self.harness_writes.append(write)
        if self.writer is None or self.writer.done():
            self.writer = cocotb.start_soon(self._write_between_edges())

    async def _write_between_edges(self):
        await FallingEdge(self.dut.clk)
        while self.harness_writes:
            self.harness_writes.pop(0)()

    def load_program(self, words, base=0):
        """The model at once, the program memory at the next falling edge."""
        words = list(words)
        for offset, word in enumerate(words):
            self.model.prog[base + offset] = word

        def write():
            for offset, word in enumerate(words):
                self.dut.prog_mem[base + offset].value = word
        self.between_edges(write)

    def deposit_ram(self, address, value):
        """The byte changed in both copies, in the middle of a clock: in the master at the
        next falling edge, in the shadow DELAY clocks later, so that the shadow still runs
        the master's sequence of states DELAY clocks later."""
        self.between_edges(lambda: self._deposit_both(
            lambda top: deposit_ram_word(top, address, value)))

    def deposit_ram_image(self, ram):
        """Every RAM byte of both copies, with good parity, as deposit_ram does; the model
        takes the image."""
        bits = 0
        for address, value in enumerate(ram):
            bits |= ram_word(value) << (RAM_WORD_WIDTH * address)

        def write(top):
            top.u_core.u_data_ram.storage.value = bits
        self.between_edges(lambda: self._deposit_both(write))
        self.model.ram = list(ram)
        self.model.ram_bad_parity = set()

    def _deposit_both(self, write):
        write(self.top)

        async def shadow_later():
            await Timer(self.delay * CLOCK_PS, unit="ps")
            write(self.side("u_shadow"))
        cocotb.start_soon(shadow_later())

    # --- the comparator's register port -------------------------------------------
    async def port_sequence(self, accesses, actions=None):
        """Register-port accesses in consecutive clocks from the next falling edge, each
        (write, read, addr, wdata); returns rdata of each clock. actions: {index: function}
        called at the falling edge of access index, before the access is driven."""
        dut = self.dut
        values = []
        actions = actions or {}
        for index, (write, read, addr, wdata) in enumerate(accesses):
            await FallingEdge(dut.clk)
            if index in actions:
                actions[index]()
            dut.reg_write.value = write
            dut.reg_read.value = read
            dut.reg_addr.value = addr
            dut.reg_wdata.value = wdata
            await ReadOnly()
            rdata = int(dut.reg_rdata.value)
            check_clock(PortSample(addr, wdata, write, read, rdata), "pair register port")
            values.append(rdata)
        await FallingEdge(dut.clk)
        dut.reg_write.value = 0
        dut.reg_read.value = 0
        return values

    async def reg_read(self, addr):
        return (await self.port_sequence([(0, 1, addr, 0)]))[0]

    async def reg_write(self, addr, data):
        await self.port_sequence([(1, 0, addr, data)])

    async def expect_comparing(self, where):
        """STATUS reads COMPARING with no error and no failed self-test."""
        status = await self.reg_read(lm.REG_STATUS)
        assert status & ~(lm.STATUS_ST_DONE) == lm.STATUS_COMPARING, (
            f"{where}: comparator STATUS {status:#04x}")
        self.assert_no_error(where)

    # --- faults ------------------------------------------------------------------------
    async def flip_flop(self, side, group, bit=0):
        """Deposit one flop of a copy with one bit inverted, just after a clock edge, so
        that the difference lasts at least to the next edge."""
        await FallingEdge(self.dut.clk)
        handle = self.flop(side, group)
        handle.value = int(handle.value) ^ (1 << bit)

    async def clocks_to_error(self, limit):
        """Edges, from the current clock, until lockstep_error reads 1 (None if not within
        limit)."""
        for count in range(1, limit + 1):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.lockstep_error.value):
                return count
        return None

    @staticmethod
    def force(handle, value):
        handle.value = Force(value)

    @staticmethod
    def release(handle):
        handle.value = Release()

    async def bit_times(self, bits):
        await Timer(int(bits * self.bit_ps), unit="ps")


class PairCommandEnv(PairEnv):
    """The pair as the sequencer's top-level tests see it (TOP_ENV of their benches): the
    master's pins and views, every lockstep_error rise a failure; each state read-back also
    finds the comparator comparing, with no error, and the halted or idle shadow in the
    master's state (its RAM and architectural registers)."""

    FAIL_ON_MISMATCH = True

    async def check_state(self, registers=True, stack=True):
        await super().check_state(registers=registers, stack=stack)
        self.check_shadow_state()
        await self.expect_comparing("state read-back")

    def check_shadow_state(self):
        shadow = self.side("u_shadow")
        master_ram = self.top.u_core.u_data_ram.storage.value.to_unsigned()
        shadow_ram = shadow.u_core.u_data_ram.storage.value.to_unsigned()
        assert shadow_ram == master_ram, "the shadow's RAM differs from the master's"
        for name in ("obs_pc", "obs_w", "obs_status", "obs_bank", "obs_fsr", "obs_intcon",
                     "obs_sp", "obs_int_en", "obs_intreg"):
            master_value = int(getattr(self.top.u_core, name).value)
            shadow_value = int(getattr(shadow.u_core, name).value)
            assert shadow_value == master_value, (
                f"shadow {name} = {shadow_value:#x}, master {master_value:#x}")


# A counted loop of MMIO writes and reads (RAM 0x020 counts), ending in a jump to itself.
LOOP_PROGRAM = """
        ORG     0x100
LOOP:   MOVLB   16
        MOVLW   0x3C
        MOVWF   0x16
        INCF    0x17, F
        MOVF    0x18, W
        MOVLB   0
        DECFSZ  0x20, F
        GOTO    LOOP
DONE:   GOTO    DONE
"""


async def started(dut, seed):
    """The pair out of its first reset with every program word a jump to itself."""
    env = PairEnv(dut, seed=seed)
    await env.start(boot_halt=1)
    await FallingEdge(dut.clk)  # program memory changes between clock edges
    env.fill_program_idle()
    await env.expect_comparing("after the first reset")
    return env


def syndrome_of(group):
    return 1 << group


async def recover(env):
    """Pin reset after a fault; a character the fault put on the line is discarded."""
    await env.pin_reset()
    await env.bit_times(12)
    env.sink.clear()
    env.rx_buffer.clear()
    env.pending.clear()
    await env.expect_comparing("after the recovery reset")
