"""Outcomes of a reset that cuts a start or service short (Windowed watchdog, Resets): one
model per outcome the specification allows (delivered, and a copy with the event dropped),
each check keeping the models it matches; reset pins placed off every clock edge; sweeps
of rounds on fresh benches. Shared by the wdt_reset and wdt_handover benches."""

import copy

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model import wdt_model as wm
from model.reg_port import PortSample, RegisterMap, check_clock
from wdt_env import CLK_PERIOD, now_ps


# -- outcomes ---------------------------------------------------------------------------------
def without_event(model, kind, edge):
    """A copy of the model in which the `kind` event due at wdt_clk edge `edge` is dropped
    (the register map is rebuilt on the copy: its readers refer to the model)."""
    dropped = copy.deepcopy(model)
    dropped.map = RegisterMap(wm.WdtAddrWidth)
    dropped._registers()
    events = dropped.pending.get(edge, [])
    kept = [event for event in events if event[0] != kind]
    assert len(kept) == len(events) - 1, f"test set-up: no {kind} event due at edge {edge}"
    dropped.pending[edge] = kept
    return dropped


class Outcomes:
    """The models of the outcomes still allowed; every check removes those it
    contradicts, and fails when none is left."""

    def __init__(self, env, models, label):
        self.env = env
        self.models = dict(models)
        self.label = label
        self.rejected = {}

    def _keep(self, name, error):
        if error is None:
            return
        self.rejected[name] = str(error)
        del self.models[name]

    def _verdict(self, what):
        if not self.models:
            reasons = "; ".join(f"{name}: {reason}" for name, reason in self.rejected.items())
            raise AssertionError(f"{self.label}: {what} matches no outcome the specification "
                                 f"allows ({reasons})")

    def reset(self, domains, asserted, released):
        for model in self.models.values():
            model.advance(asserted)
            if "wdt" in domains:
                model.wdt_reset(asserted, released)
            if "clk" in domains:
                model.clk_reset(asserted, released)

    def check_outputs(self):
        for name, model in list(self.models.items()):
            self.env.model = model
            try:
                self.env.check_outputs()
                error = None
            except wm.Ambiguous:
                raise
            except AssertionError as failure:
                error = failure
            self._keep(name, error)
        self._verdict("the outputs")
        self.env.model = next(iter(self.models.values()))

    async def read(self, address):
        value, end = await raw_read(self.env, address)
        for name, model in list(self.models.items()):
            allowed = model.read(address, end - CLK_PERIOD)
            error = None
            if value not in allowed:
                error = (f"read of {address:#x} at {end} ps gave {value:#04x}, outcome "
                         f"allows {sorted(hex(v) for v in allowed)}")
            elif address == wm.RegCountLo:
                model.count_read(value)
            self._keep(name, error)
        self._verdict(f"a read of {address:#x}")
        self.env.model = next(iter(self.models.values()))
        return value

    async def finish(self):
        """Settle, then STATUS, CAUSE, COUNT and every output against the outcomes left."""
        env = self.env
        await env.settle()
        status = await self.read(wm.RegStatus)
        cause = await self.read(wm.RegCause)
        await self.read(wm.RegCountLo)
        await self.read(wm.RegCountHi)
        self.check_outputs()
        return status, cause, sorted(self.models)


async def raw_read(env, address):
    """One read at the next clock; returns (value, time of the edge ending it)."""
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.reg_addr.value = address
    dut.reg_wdata.value = env.rng.randrange(256)
    dut.reg_write.value = 0
    dut.reg_read.value = 1
    await ReadOnly()
    value = int(dut.reg_rdata.value)
    await RisingEdge(dut.clk)
    end = now_ps()
    await Timer(2, unit="ps")
    dut.reg_read.value = 0
    await ReadOnly()
    check_clock(PortSample(int(dut.reg_addr.value), 0, 0, 0, int(dut.reg_rdata.value)),
                "clock after a read")
    return value, end


# -- reset pins --------------------------------------------------------------------------------
def pin_time(env, time):
    """`time` moved (later, by 2 ps steps) to an even picosecond that is no clk rising
    edge: wdt_clk edges are odd, so a pin edge there meets neither clock's edge."""
    time += time % 2
    while (time - env.clk_first) % CLK_PERIOD == 0:
        time += 2
    assert env.model.edge_index_at(time) is None
    return time


async def pulse(env, pins, fall, rise):
    """The reset pins `pins` low from `fall` to `rise` (ps)."""
    assert now_ps() < fall < rise, (now_ps(), fall, rise)
    assert pin_time(env, fall) == fall and pin_time(env, rise) == rise
    await env.wait_until(fall)
    for name in pins:
        getattr(env.dut, name).value = 0
    await env.wait_until(rise)
    for name in pins:
        getattr(env.dut, name).value = 1


async def cut_by_rst_n(env, kind, acting, fall, rise, label):
    """Pulse rst_n alone from fall to rise across an event of kind acted on at wdt_clk edge
    acting: (in flight, the outcomes to check). An event still in flight at the fall may be
    delivered or dropped (Resets), so both models are offered."""
    models = {"delivered": env.model}
    in_flight = fall < env.model.edge_time(acting)
    if in_flight:
        models["dropped"] = without_event(env.model, kind, acting)
    outcomes = Outcomes(env, models, label)
    await pulse(env, ("rst_n",), fall, rise)
    outcomes.reset(("clk",), fall, rise)
    return in_flight, outcomes


class Rounds:
    """A sweep's rounds: each runs on a fresh bench, stopped after it whatever happened; a
    round that fails is recorded and the sweep goes on, and the test fails at the end
    with the count and the first messages (a set-up error, Ambiguous, ends it at once)."""

    def __init__(self, name):
        self.name = name
        self.count = 0
        self.failures = []
        self.env = None

    async def run(self, coroutine):
        self.count += 1
        try:
            await coroutine
        except wm.Ambiguous:
            raise
        except AssertionError as failure:
            self.failures.append(str(failure).split("\n")[0])
        finally:
            env, self.env = self.env, None
            if env is not None:
                for task in env.monitors:
                    task.cancel()
                for clock in env.clocks:
                    clock.stop()
                env.monitors.clear()
                env.clocks.clear()

    def verdict(self, log):
        log.info(f"{self.name}: {self.count} rounds, {len(self.failures)} failed")
        for message in self.failures:
            log.error(message)
        assert not self.failures, (
            f"{self.name}: {len(self.failures)} of {self.count} rounds failed; first: "
            + " | ".join(self.failures[:3]))
