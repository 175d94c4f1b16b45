"""The sequencer, mmio_bridge, overseer_wdt and overseer_safe_out together: the programs
of tests/cases/safe_out_wdt.asm and safe_out_request.asm configure both blocks through
the bridge, unlock the driver, write its COMMAND and service the watchdog in their loops;
the second then writes the driver's SAFE_REQUEST (a program's software safe request) and
goes on servicing and reading CAUSE. The watchdog is checked against its model as in the
watchdog system bench; every clock of the driver (out_drive, safe_state, the bridge's
accesses and their read data) is checked against the driver's model, fed with the
watchdog's trip pin as it stood at each edge, with the fault inputs as the bench drives
them and with an ideal load on the readback pins."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from model import safe_out_model as sm
from model import wdt_model as wm
from safe_out.safe_out_env import Load, check_clock_values
from system.system_harness import CASES, RDATA, mmio_register, program_image
from system.test_system_wdt import CLOSED, OPEN, PRESCALE, SystemEnv, run_bench
from wdt.wdt_env import CLK_PERIOD, now_ps

CASE = CASES / "safe_out_wdt.asm"
REQUEST_CASE = CASES / "safe_out_request.asm"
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
        self.requests = 0  # SAFE_REQUEST writes with bit 0 = 1
        self.fault_level = 0  # fault_in as the bench drives it from the next clock

    def drive_inputs(self, strap):
        super().drive_inputs(strap)
        self.dut.readback.value = 0
        self.dut.lockstep_error.value = 0
        self.dut.safe_req_n.value = 1
        self.dut.fault_in.value = 0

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
            pins = sm.Pins(rst_n=rst_n, safe_req_n=1, fault_in=self.fault_level)
            history.append(model.out_drive(pins))
            del history[:-4]
            pins.readback = self.load.readback(history)
            dut.readback.value = pins.readback
            dut.fault_in.value = pins.fault_in
            await ReadOnly()
            rst_n = pins.rst_n = int(dut.rst_n.value)
            pins.addr = int(dut.safe_reg_addr.value)
            pins.wdata = int(dut.safe_reg_wdata.value)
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
            self.requests += model.software_request(pins)
            pending = pins


async def run_program(dut, services, windows, seed):
    image = program_image(CASE, PRESCALE=PRESCALE, CLOSED=CLOSED, OPEN=OPEN, DELAY=100,
                          SERVICES=services, SETTLE=SETTLE, WIDTH=WIDTH, PERIOD=PERIOD,
                          TPEN=TPEN)
    return await run_bench(SafeSystemEnv(dut, image, seed), windows)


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
    rdata = mmio_register(dut, RDATA)
    assert rdata == sm.WDT_TRIP, f"the program read CAUSE {rdata:#04x}"
    assert len(env.drives) >= 3, f"out_drive took only {sorted(env.drives)}"
    env.stop()


async def run_request_program(dut, services, request, windows, seed, fault_after=None):
    """The program of safe_out_request.asm; with fault_after, the bench raises fault_in[0]
    for 30 clocks once the program has written COMMAND that many times."""
    image = program_image(REQUEST_CASE, PRESCALE=PRESCALE, CLOSED=CLOSED, OPEN=OPEN,
                          DELAY=100, SERVICES=services, SETTLE=SETTLE, WIDTH=WIDTH,
                          PERIOD=PERIOD, TPEN=TPEN, REQUEST=request)
    env = SafeSystemEnv(dut, image, seed)

    async def raise_fault():
        while env.commands < fault_after:
            await Timer(5, unit="us")
        env.fault_level = 1
        await Timer(30 * CLK_PERIOD, unit="ps")
        env.fault_level = 0

    if fault_after is not None:
        cocotb.start_soon(raise_fault())
    return await run_bench(env, windows)


@cocotb.test()
async def software_request_forces_safe(dut):
    """Three loops, then the program writes SAFE_REQUEST = 1 through the bridge: the driver
    enters the safe state at the edge ending the write clock (outputs at the safe value
    0), with CAUSE = SOFTWARE; the program's COMMAND writes after it are ignored, it keeps
    servicing the watchdog (no trip) and reads CAUSE = SOFTWARE into RDATA."""
    env = await run_request_program(dut, services=3, request=1, windows=6, seed=7)
    assert not env.trips(), f"watchdog trips {env.trips()}"
    assert env.requests == 1, f"{env.requests} software requests"
    assert int(dut.safe_state.value), "no safe state after the software request"
    assert int(dut.out_drive.value) == 0, f"out_drive {int(dut.out_drive.value):#04x}"
    assert env.safe_model.cause == sm.SOFTWARE, f"CAUSE {env.safe_model.cause:#04x}"
    rdata = mmio_register(dut, RDATA)
    assert rdata == sm.SOFTWARE, f"the program read CAUSE {rdata:#04x}"
    assert len(env.drives) >= 3, f"out_drive took only {sorted(env.drives)}"
    env.stop()


@cocotb.test()
async def fault_input_forces_safe(dut):
    """The serviced loop with the bench raising fault_in[0] for 30 clocks after the second
    COMMAND write: the safe state at the 3rd edge, CAUSE = FAULT and FAULT_CAUSE = 1
    (sticky after the pin falls), the later COMMAND writes ignored, no watchdog trip; the
    program (SAFE_REQUEST written with bit 0 = 0, no effect) reads CAUSE = FAULT."""
    env = await run_request_program(dut, services=4, request=0, windows=7, seed=8,
                                    fault_after=2)
    assert not env.trips(), f"watchdog trips {env.trips()}"
    assert env.requests == 0
    assert int(dut.safe_state.value), "no safe state after fault_in"
    assert int(dut.out_drive.value) == 0, f"out_drive {int(dut.out_drive.value):#04x}"
    assert env.safe_model.cause == sm.FAULT, f"CAUSE {env.safe_model.cause:#04x}"
    assert env.safe_model.fault_cause == 1, f"FAULT_CAUSE {env.safe_model.fault_cause:#04x}"
    rdata = mmio_register(dut, RDATA)
    assert rdata == sm.FAULT, f"the program read CAUSE {rdata:#04x}"
    env.stop()
