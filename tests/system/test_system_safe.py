"""The sequencer, mmio_bridge, overseer_wdt and overseer_safe_out together: the program
of tests/cases/safe_out_wdt.asm configures both blocks through the bridge, unlocks the
driver, writes its COMMAND and services the watchdog in its loop. The watchdog is checked
against its model as in the watchdog system bench; every clock of the driver (out_drive,
safe_state, the bridge's accesses and their read data) is checked against the driver's
model, fed with the watchdog's trip pin as it stood at each edge and with an ideal load
on the readback pins."""

from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from model import safe_out_model as sm
from model import wdt_model as wm
from safe_out.safe_out_env import Load, check_clock_values
from system.test_system_wdt import RDATA, WDT_PERIOD, SystemEnv, program_image
from wdt.wdt_env import CLK_PERIOD, now_ps

CASE = Path(__file__).resolve().parents[1] / "cases" / "safe_out_wdt.asm"
PRESCALE, CLOSED, OPEN = 7, 8, 40
SETTLE, WIDTH, PERIOD, TPEN = 8, 12, 40, 0xF0
OUTPUTS = 8


class SafeSystemEnv(SystemEnv):
    """The watchdog system bench with the driver beside the watchdog and an observer
    that steps the driver's model in every clock."""

    def __init__(self, dut, program, seed):
        super().__init__(dut, program, seed)
        self.safe_model = sm.SafeOutModel(OUTPUTS, 0)
        self.load = Load()
        self.drives = set()  # every out_drive value seen outside the safe state
        self.pulse_clocks = 0
        self.commands = 0

    def drive_inputs(self, strap):
        super().drive_inputs(strap)
        self.dut.readback.value = 0
        self.dut.lockstep_error.value = 0
        self.dut.safe_req_n.value = 1

    def start_monitors(self):
        super().start_monitors()
        self.monitors.append(cocotb.start_soon(self._safe_observer()))

    def trip_at(self, time):
        """The watchdog's trip pin just before `time` (its edges never meet clk's)."""
        value = 0
        for change, level in self.changes["wdt_trip"]:
            if change < time:
                value = level
        return value

    async def _safe_observer(self):
        dut, model = self.dut, self.safe_model
        pending, history, rst_n, checking = None, [], 0, False
        while True:
            await FallingEdge(dut.clk)
            if pending is not None:
                pending.wdt_trip = self.trip_at(now_ps() - CLK_PERIOD // 2)
                model.edge(pending)
                checking = True
            pins = sm.Pins(rst_n=rst_n, safe_req_n=1)
            history.append(model.out_drive(pins))
            del history[:-4]
            pins.readback = self.load.readback(history)
            dut.readback.value = pins.readback
            await ReadOnly()
            rst_n = pins.rst_n = int(dut.rst_n.value)
            pins.addr = int(dut.safe_reg_addr.value)
            pins.wdata = int(dut.wdt_reg_wdata.value)
            pins.write = int(dut.safe_reg_write.value)
            pins.read = int(dut.safe_reg_read.value)
            if checking:
                check_clock_values(model, pins, int(dut.safe_reg_rdata.value),
                                   int(dut.out_drive.value), int(dut.safe_state.value),
                                   f"driver at {now_ps()} ps")
            if not model.safe:
                self.drives.add(model.out_q)
                self.pulse_clocks += model.pulse
            self.commands += pins.write and pins.addr == sm.REG_COMMAND
            pending = pins


async def run_program(dut, services, windows, seed):
    image = program_image(CASE, PRESCALE=PRESCALE, CLOSED=CLOSED, OPEN=OPEN, DELAY=100,
                          SERVICES=services, SETTLE=SETTLE, WIDTH=WIDTH, PERIOD=PERIOD,
                          TPEN=TPEN)
    env = SafeSystemEnv(dut, image, seed)
    await env.start()
    await env.wait_until(now_ps() + windows * (CLOSED + OPEN) * (PRESCALE + 1) * WDT_PERIOD)
    await env.settle()
    env.check_outputs()
    assert not int(dut.core_faulted.value), "the program faulted"
    return env


@cocotb.test()
async def commanded_outputs(dut):
    """A serviced loop: the driver stays unlocked, its outputs take every commanded
    count, test pulses run on the enabled outputs with the ideal load, no cause."""
    env = await run_program(dut, services=0, windows=6, seed=4)
    assert not env.trips(), f"watchdog trips {env.trips()}"
    assert not int(dut.safe_state.value), "the driver left its unlocked state"
    assert env.safe_model.cause == 0, f"CAUSE {env.safe_model.cause:#04x}"
    assert env.commands >= 5, f"only {env.commands} COMMAND writes"
    assert len(env.drives) >= 5, f"out_drive took only {sorted(env.drives)}"
    assert env.pulse_clocks > 0, "no test pulse"
    env.stop()


@cocotb.test()
async def watchdog_trip_forces_safe(dut):
    """Three loops, then a stalled program: the watchdog trips LATE, its trip pin puts the
    driver into the safe state (outputs at the safe value 0), and the program reads the
    driver's CAUSE = WDT_TRIP into RDATA."""
    env = await run_program(dut, services=3, windows=4, seed=5)
    assert list(env.trips().values()) == [wm.LATE], f"watchdog trips {env.trips()}"
    assert int(dut.wdt_trip.value), "watchdog trip pin low"
    assert int(dut.safe_state.value), "no safe state after the watchdog trip"
    assert int(dut.out_drive.value) == 0, f"out_drive {int(dut.out_drive.value):#04x}"
    assert env.safe_model.cause == sm.WDT_TRIP, f"CAUSE {env.safe_model.cause:#04x}"
    rdata = int(dut.mmio_value.value) >> (8 * RDATA) & 0xFF
    assert rdata == sm.WDT_TRIP, f"the program read CAUSE {rdata:#04x}"
    assert len(env.drives) >= 3, f"out_drive took only {sorted(env.drives)}"
    env.stop()
