"""The sequencer, mmio_bridge and overseer_wdt together: the program of
tests/cases/wdt_service.asm configures the watchdog through the bridge and services it in
its loop; that of wdt_monitor.asm also switches the clock monitor on (its registers lie
above 0xF, on the 5-bit address) and reads CAUSE in its loop, while the bench stops
wdt_clk. Every access the bridge makes on the watchdog's port is fed to the watchdog
model at its clk edge (the read data is checked against it), and every watchdog output
edge, the trip and the CAUSE that the program reads back are compared with the model."""

import re

import cocotb

from model import wdt_model as wm
from model.assembler import AssemblyError, assemble
from system.system_harness import (CASES, RDATA, load_program, mmio_register, program_image,
                                   watch_port)
from wdt.wdt_env import CLK_PERIOD, WdtEnv, now_ps

CASE = CASES / "wdt_service.asm"
MONITOR_CASE = CASES / "wdt_monitor.asm"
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
        load_program(self.dut, self.program)

    def start_monitors(self):
        super().start_monitors()
        for write in (True, False):
            self.monitors.append(cocotb.start_soon(
                watch_port(self.dut, "wdt", self._port_access, write)))

    def _port_access(self, access):
        """Each access the bridge makes, fed to the model at its clk edge."""
        start = self.clk_rise_near(access.time)
        data = access.wdata if access.write else access.rdata
        self.accesses.append((start, access.address, access.write, data))
        if access.write:
            self.model.write(access.address, data, start + CLK_PERIOD)
        else:
            allowed = self.model.read(access.address, start)
            assert data in allowed, (
                f"watchdog read of {access.address:#x} at {start}: {data:#04x}, model "
                f"allows {sorted(allowed)}")


async def run_program(dut, delay, services, windows, seed):
    """Runs the program for about `windows` open windows; returns the bench."""
    image = program_image(CASE, PRESCALE=PRESCALE, CLOSED=CLOSED, OPEN=OPEN, DELAY=delay,
                          SERVICES=services)
    return await run_bench(SystemEnv(dut, image, seed), windows)


async def run_bench(env, windows):
    """Starts the bench and lets its program run for about `windows` open windows."""
    await env.start()
    await env.wait_until(now_ps() + windows * (CLOSED + OPEN) * (PRESCALE + 1) * WDT_PERIOD)
    await env.settle()
    env.check_outputs()
    assert not int(env.dut.core_faulted.value), "the program faulted"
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
    rdata = mmio_register(dut, RDATA)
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


@cocotb.test()
async def program_includes(dut):
    """The assembler's INCLUDE: both system programs assemble to the words of their text
    with each included file pasted in its place; an error in an included file names its
    line there; an INCLUDE in an included file, without an include folder, of a missing
    file or without quotes is refused with its line."""
    symbols = dict(PRESCALE=1, CLOSED=2, OPEN=3, DELAY=4, SERVICES=5, SETTLE=6, WIDTH=7,
                   PERIOD=8, TPEN=9, REQUEST=1, MON_WIN=10, MON_MIN=11, MON_MAX=12)
    header = "".join(f"{name} EQU {value}\n" for name, value in symbols.items())
    for case in (CASE, MONITOR_CASE, CASES / "safe_out_wdt.asm",
                 CASES / "safe_out_request.asm"):
        text = case.read_text()
        pasted = re.sub(r'^\s*INCLUDE\s+"([^"]+)"\s*$',
                        lambda match: (CASES / match.group(1)).read_text(), text,
                        flags=re.MULTILINE)
        assert "INCLUDE" in text and "INCLUDE" not in pasted
        expected = assemble(header + pasted)
        assert len(expected) > 40, f"{case.name}: only {len(expected)} words"
        assert program_image(case, **symbols)[:len(expected)] == expected, case.name
    refused = [
        ('  nop\n  INCLUDE "wdt_service.asm"\n', CASES,
         "of wdt_service.asm: INCLUDE inside an included file"),
        ('  INCLUDE "wdt_routines.asm"\n', CASES,
         "line 6 of wdt_routines.asm: unknown symbol 'SERVICES'"),
        ('  INCLUDE "bridge_access.asm"\n', None, "line 1: INCLUDE without an include folder"),
        ('  nop\n  INCLUDE "no_such_file.asm"\n', CASES, "line 2: no file"),
        ("  INCLUDE bridge_access.asm\n", CASES, 'line 1: INCLUDE takes "file"'),
    ]
    for source, include_dir, message in refused:
        try:
            assemble(source, include_dir=include_dir)
        except AssemblyError as error:
            assert message in str(error), f"{source!r}: {error}"
        else:
            raise AssertionError(f"{source!r} assembled")


@cocotb.test()
async def clock_monitor_trip(dut):
    """The program sets the clock monitor's window and band around the bench's wdt_clk
    (MW 200 clocks, x = 64.5 edges: the chapter's band 63..66), switches it on and
    services the watchdog, reading CAUSE in its loop; after two watchdog windows the
    bench stops wdt_clk. CLOCK trips the clk copy at the end of the window that the
    model's rule names, and the program reads CAUSE = CLOCK."""
    window = 200
    low, high = wm.window_count_range(window, CLK_PERIOD, WDT_PERIOD)
    image = program_image(MONITOR_CASE, PRESCALE=PRESCALE, CLOSED=CLOSED, OPEN=OPEN,
                          DELAY=100, SERVICES=0, MON_WIN=window, MON_MIN=low - 1,
                          MON_MAX=high + 1)
    env = SystemEnv(dut, image, seed=4)
    await env.start()
    await env.wait_until(now_ps() + 2 * (CLOSED + OPEN) * (PRESCALE + 1) * WDT_PERIOD)
    assert not env.trips() and not int(dut.trip.value), "a trip before the stop"
    env.model.advance_monitor(now_ps())
    assert env.model.monitor.on and len(env.model.monitor.windows) >= 3, "monitor not on"
    # Stop 50 clocks after a service, so that no start or service is still in flight.
    seen = services_seen(env)
    while services_seen(env) == seen:
        await env.clocks_wait(20)
    await env.clocks_wait(50)
    last_edge = await env.change_wdt_clock(None)
    # Three monitor windows for the trip, two loops of the program to read CAUSE after it.
    await env.wait_until(now_ps() + 3 * window * CLK_PERIOD
                         + 2 * (CLOSED + OPEN) * (PRESCALE + 1) * WDT_PERIOD)
    await env.settle()
    assert not int(dut.core_faulted.value), "the program faulted"
    tripped = env.model.monitor.trip_time
    assert tripped is not None and env.trip_rises() == [tripped], (
        f"trip rose at {env.trip_rises()}, model CLOCK at {tripped}")
    rdata = mmio_register(dut, RDATA)
    assert rdata == wm.CLOCK, f"the program read CAUSE {rdata:#04x}"
    print(f"FIGURE system_wdt clock monitor: CLOCK {(tripped - last_edge) / CLK_PERIOD:.1f} "
          f"clocks after the last wdt_clk edge (MW {window})")
    env.stop()
