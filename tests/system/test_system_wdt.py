"""The sequencer, mmio_bridge and overseer_wdt together: the program of
tests/cases/wdt_service.asm configures the watchdog through the bridge and services it in
its loop. Every access the bridge makes on the watchdog's port is fed to the watchdog
model at its clk edge (the read data is checked against it), and every watchdog output
edge, the trip and the CAUSE that the program reads back are compared with the model."""

from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from model import wdt_model as wm
from model.assembler import assemble_with_symbols
from wdt.wdt_env import CLK_PERIOD, WdtEnv, now_ps

CASE = Path(__file__).resolve().parents[1] / "cases" / "wdt_service.asm"
PROGRAM_WORDS = 2048
UNUSED_WORD = 0x3BFF  # an undefined opcode: a runaway program faults at once
RDATA = 9
# wdt_clk about 3.1 clk periods; a tick of 8 wdt_clk clocks is about 25 clk clocks.
WDT_PERIOD = 84100
PRESCALE, CLOSED, OPEN = 7, 8, 40


class SystemEnv(WdtEnv):
    """WdtEnv's clocks, resets, monitors and model, with the bridge as the watchdog's
    register-port master."""

    def __init__(self, dut, program, seed):
        super().__init__(dut, WDT_PERIOD, seed)
        self.program = program
        self.accesses = []

    def drive_inputs(self, strap):
        self.dut.enable_strap.value = strap
        for address in range(PROGRAM_WORDS):
            self.dut.prog_mem[address].value = self.program[address]

    def start_monitors(self):
        super().start_monitors()
        for strobe in (self.dut.wdt_reg_write, self.dut.wdt_reg_read):
            self.monitors.append(cocotb.start_soon(self._port_monitor(strobe)))

    async def _port_monitor(self, strobe):
        """Each access the bridge makes (its strobes are at least four clocks apart)."""
        dut = self.dut
        while True:
            await RisingEdge(strobe)
            await ReadOnly()
            start = self.clk_rise_near(now_ps())
            address, write = int(dut.wdt_reg_addr.value), int(dut.wdt_reg_write.value)
            data = int(dut.wdt_reg_wdata.value if write else dut.wdt_reg_rdata.value)
            self.accesses.append((start, address, write, data))
            if write:
                self.model.write(address, data, start + CLK_PERIOD)
            else:
                allowed = self.model.read(address, start)
                assert data in allowed, (
                    f"watchdog read of {address:#x} at {start}: {data:#04x}, model allows "
                    f"{sorted(allowed)}")
            await RisingEdge(dut.clk)


def program_image(case=CASE, **symbols):
    source = "".join(f"{name} EQU {value:#x}\n" for name, value in symbols.items())
    words, _symbols, used = assemble_with_symbols(source + case.read_text())
    image = [UNUSED_WORD] * PROGRAM_WORDS
    for address in used:
        image[address] = words[address]
    return image


async def run_program(dut, delay, services, windows, seed):
    """Runs the program for about `windows` open windows; returns the bench."""
    image = program_image(PRESCALE=PRESCALE, CLOSED=CLOSED, OPEN=OPEN, DELAY=delay,
                          SERVICES=services)
    env = SystemEnv(dut, image, seed)
    await env.start()
    await env.wait_until(now_ps() + windows * (CLOSED + OPEN) * (PRESCALE + 1) * WDT_PERIOD)
    await env.settle()
    env.check_outputs()
    assert not int(dut.core_faulted.value), "the program faulted"
    return env


def services_seen(env):
    return sum(1 for _start, address, write, data in env.accesses
               if write and address == wm.RegKey and data == wm.KeySecond)


@cocotb.test()
async def serviced_loop(dut):
    """A loop of about half a window serviced in the open window: no trip for several
    windows."""
    env = await run_program(dut, delay=100, services=0, windows=6, seed=1)
    assert not env.trips(), f"trips {env.trips()}"
    assert services_seen(env) >= 6, f"only {services_seen(env)} services"
    env.stop()


@cocotb.test()
async def stalled_program(dut):
    """Three services, then a loop that only reads CAUSE: LATE, in the watchdog model and
    in what the program read back into RDATA."""
    env = await run_program(dut, delay=100, services=3, windows=4, seed=2)
    trips = env.trips()
    assert list(trips.values()) == [wm.LATE], f"trips {trips}"
    rdata = int(dut.mmio_value.value) >> (8 * RDATA) & 0xFF
    assert rdata == wm.LATE, f"the program read CAUSE {rdata:#04x}"
    env.stop()


@cocotb.test()
async def early_service(dut):
    """A loop shorter than the closed window: the first service trips it EARLY."""
    env = await run_program(dut, delay=2, services=0, windows=2, seed=3)
    trips = env.trips()
    assert list(trips.values()) == [wm.EARLY], f"trips {trips}"
    assert services_seen(env) >= 1
    env.stop()
