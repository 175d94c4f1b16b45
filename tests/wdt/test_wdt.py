"""overseer_wdt directed tests against the model of tests/model/wdt_model.py: the
register port (the clock monitor's registers included) and its read side effect, enable
by register and strap, every trip cause,
each window edge at -1, 0 and +1 tick, the warning point, a new configuration at the next
service, the lock, the freeze, and a reset of either domain in operation. Every output
edge, STATUS and CAUSE are compared with the model; the trip edges also with the
specification's formula."""

import cocotb

from model import wdt_model as wm
from wdt_env import CLK_PERIOD, now_ps
from wdt_scenarios import (finish, fresh, min_prescale, running, timeout_edge, wait_edge,
                           wait_past_trip)

RESET_VALUES = {0x0: wm.WdtId, 0x1: 0, 0x2: 0, 0x3: 0xFF, 0x4: 0, 0x5: 0, 0x6: 0, 0x7: 0x04,
                0x8: 0, 0x9: 0, 0xA: 0, 0xB: 0, 0xC: 0, 0xD: 0, 0xE: 0, 0xF: 0,
                0x10: 0xFF, 0x11: 0xFF, 0x12: 0x01, 0x13: 0x00, 0x14: 0xFF, 0x15: 0xFF,
                0x16: 0, 0x17: 0, **dict.fromkeys(range(0x18, 0x20), 0)}
# The lockable registers: the watchdog's configuration and the clock monitor's settings.
CONFIG_REGISTERS = (*range(wm.RegConfig, wm.RegWarnHi + 1), *wm.MON_SETTINGS)
READ_ONLY = (wm.RegId, wm.RegStatus, wm.RegCause, wm.RegCountLo, wm.RegCountHi,
             wm.REG_MON_CNT_LO, wm.REG_MON_CNT_HI, *range(0x18, 0x20))


@cocotb.test()
async def package_constants(dut):
    """The package carries the specification's values."""
    assert not wm.package_mismatches(), wm.package_mismatches()


@cocotb.test()
async def register_port(dut):
    """Reset values, write and read back in the next clock, read-only and undecoded
    addresses, KEY reads 0, rdata 0 outside reads (checked after every access), and
    COUNT_LO latching COUNT_HI of the same snapshot while COUNT_HI reads have no effect."""
    env = await fresh(dut, 0.6, seed=11)
    for address, value in RESET_VALUES.items():
        assert await env.read(address) == value, f"reset value of {address:#x}"
    for address in READ_ONLY + (wm.RegKey,):
        await env.write(address, 0x5A ^ address)
        await env.read(address)
    for _round in range(3):
        for address in CONFIG_REGISTERS:
            await env.write(address, env.rng.randrange(256))
            await env.read(address)
    config = wm.Config(prescale=0, closed=3000, open=3000)
    await env.configure(config)
    await env.enable()
    await env.wait_until(now_ps() + 300 * env.wdt_period)
    for _round in range(8):
        await env.read(wm.RegCountLo)
        await env.clocks_wait(env.rng.randrange(1, 40))
        await env.read(wm.RegCountHi)
        await env.clocks_wait(env.rng.randrange(1, 40))
        await env.read(wm.RegCountHi)
        await env.read(wm.RegStatus)
    await finish(env, trips={})


@cocotb.test()
async def enable_by_register(dut):
    """CTRL with ENABLE = 0 does nothing; ENABLE = 1 starts it with the registers;
    ENABLE = 0 later does not stop it; a second start with another configuration is
    ignored: the timeout stays that of the first."""
    env = await fresh(dut, 1.3, seed=12)
    config = wm.Config(prescale=min_prescale(env), closed=4, open=5)
    await env.configure(config)
    await env.write(wm.RegCtrl, 0)
    await env.settle()
    assert not await env.read(wm.RegStatus) & 1 << wm.StatusEnabledBit
    start = await env.enable()
    await env.settle()
    await env.write(wm.RegCtrl, 0)
    await env.configure(wm.Config(prescale=config.prescale, closed=9, open=9))
    await env.write(wm.RegCtrl, 1 << wm.CtrlEnableBit)
    await env.read(wm.RegCtrl)
    late = timeout_edge(start, config)
    await wait_past_trip(env, late)
    await finish(env, trips={late: wm.LATE})


@cocotb.test()
async def enable_by_strap(dut):
    """The strap enables it with the defaults (no closed window), a service then loads
    the registers; with no service the default timeout is 1024 ticks of 256 clocks."""
    env = await fresh(dut, 0.6, seed=13)
    config = wm.Config(prescale=min_prescale(env), closed=3, open=4, warn=2)
    await env.configure(config)
    await env.set_pin("enable_strap", 1)
    await env.settle()
    acting = await env.service()
    await wait_past_trip(env, timeout_edge(acting, config))
    await finish(env, trips={timeout_edge(acting, config): wm.LATE})
    # The default configuration, at the fastest watchdog clock of the sweep.
    env = await fresh(dut, 1 / 7, strap=1, seed=14)
    start = env.model.expected_edges("enabled", now_ps())[0][0]
    late = timeout_edge(start, wm.DEFAULT_CONFIG)
    await wait_past_trip(env, late)
    await finish(env, trips={late: wm.LATE})


@cocotb.test()
async def trip_causes(dut):
    """EARLY, LATE and each kind of bad key: a wrong first byte, a wrong second byte,
    the first byte twice, the second byte first, and a key byte while BUSY."""
    closed, open_ticks = 6, 6
    for kind in ("early", "late", "bad_first", "bad_second", "first_twice", "second_first",
                 "busy"):
        env, config, start = await running(dut, closed, open_ticks, seed=20)
        expected = wm.BAD_KEY
        if kind == "early":
            await env.service_at_ticks(start, closed - 1, config.prescale)
            expected = wm.EARLY
        elif kind == "late":
            expected = wm.LATE
        elif kind == "bad_first":
            await env.write(wm.RegKey, 0x33)
        elif kind == "bad_second":
            await env.write(wm.RegKey, wm.KeyFirst)
            await env.read(wm.RegStatus)  # other accesses may come between the bytes
            await env.write(wm.RegPrescale, 7)
            await env.write(wm.RegKey, 0x5B)
        elif kind == "first_twice":
            await env.service(second=wm.KeyFirst)
        elif kind == "second_first":
            await env.write(wm.RegKey, wm.KeySecond)
        elif kind == "busy":
            await env.service_at_ticks(start, closed, config.prescale)
            await env.write(wm.RegKey, wm.KeyFirst)
        await wait_past_trip(env, timeout_edge(start, config) + 3 * (config.prescale + 1))
        _status, cause = await finish(env)
        assert cause == expected, f"{kind}: CAUSE {cause:#x}, scenario meant {expected:#x}"


@cocotb.test()
async def keys_ignored(dut):
    """Key bytes while not enabled and after a trip are ignored: no trip from the first,
    the cause of the second stays LATE."""
    env = await fresh(dut, 0.8, seed=21)
    config = wm.Config(prescale=min_prescale(env), closed=2, open=3)
    await env.configure(config)
    await env.write(wm.RegKey, 0x11)
    await env.settle()
    start = await env.enable()
    await env.settle()
    late = timeout_edge(start, config)
    await wait_past_trip(env, late)
    await env.settle()
    await env.write(wm.RegKey, 0x22)
    await env.service()
    await finish(env, trips={late: wm.LATE})


@cocotb.test()
async def window_edges(dut):
    """Services placed mid-tick after C - 1 (EARLY), C, C + 1 and C + O - 1 ticks, and
    around the warning point (C + O - W - 1, C + O - W, C + O - W + 1); the timeout at
    C + O ticks with the warning W ticks before it."""
    closed, open_ticks, warn = 6, 5, 2
    env, config, start = await running(dut, closed, open_ticks, warn, seed=30)
    for ticks in (closed, closed + 1, closed + open_ticks - 1, closed + open_ticks - warn - 1,
                  closed + open_ticks - warn, closed + open_ticks - warn + 1):
        start = await env.service_at_ticks(start, ticks, config.prescale)
        await env.settle()
        env.check_outputs()
    early = await env.service_at_ticks(start, closed - 1, config.prescale)
    await wait_past_trip(env, early)
    await finish(env, trips={early: wm.EARLY})
    env, config, start = await running(dut, closed, open_ticks, warn, seed=31)
    late = timeout_edge(start, config)
    await wait_past_trip(env, late)
    warn_rise = start + (closed + open_ticks - warn) * (config.prescale + 1)
    assert env.model.expected_edges("warn", now_ps())[0] == (warn_rise, 1)
    await finish(env, trips={late: wm.LATE})


@cocotb.test()
async def window_edges_exact(dut):
    """Services acted on at exactly one wdt_clk edge before, at and after the end of the
    closed window (EARLY, EARLY: the tick of that edge is not counted, valid) and of the
    open window (valid, valid: the service wins over the timeout tick, LATE)."""
    closed, open_ticks = 4, 3
    ratio = 1.3  # a wdt_clk period longer than the clk's: some clk edge hits each edge
    for offset in (-1, 0):
        env, config, start = await running(dut, closed, open_ticks, ratio=ratio, seed=32)
        acting = await env.service_acting_at(start + closed * (config.prescale + 1) + offset)
        await wait_past_trip(env, acting)
        await finish(env, trips={acting: wm.EARLY})
    env, config, start = await running(dut, closed, open_ticks, ratio=ratio, seed=33)
    start = await env.service_acting_at(start + closed * (config.prescale + 1) + 1)
    for offset in (-1, 0, 1):
        await env.settle()
        env.check_outputs()
        acting = await env.service_acting_at(timeout_edge(start, config) + offset)
        if offset < 1:
            start = acting
    late = timeout_edge(start, config)
    await wait_past_trip(env, acting)
    await finish(env, trips={late: wm.LATE})


@cocotb.test()
async def config_at_next_service(dut):
    """Configuration writes take effect only at the next service, both bytes of a 16-bit
    value together: a service after 7 ticks is valid under the first configuration and
    EARLY under the second."""
    env, config, start = await running(dut, 4, 4, seed=40)
    second = wm.Config(prescale=config.prescale, closed=8, open=6)
    await env.write(wm.RegClosedLo, second.closed)
    await env.write(wm.RegOpenLo, second.open)
    start = await env.service_at_ticks(start, 5, config.prescale)
    early = await env.service_at_ticks(start, 7, config.prescale)
    await wait_past_trip(env, early)
    await finish(env, trips={early: wm.EARLY})


@cocotb.test()
async def lock(dut):
    """LOCK freezes CONFIG, PRESCALE, CLOSED, OPEN and WARN, not ENABLE or KEY, and lasts
    until rst_n; a register-domain reset in operation leaves the watchdog counting with
    its active configuration, and the next service sends the new registers."""
    env = await fresh(dut, 0.9, seed=50)
    config = wm.Config(prescale=min_prescale(env), closed=5, open=8)
    await env.configure(config)
    await env.write(wm.RegCtrl, 1 << wm.CtrlLockBit)
    await env.read(wm.RegCtrl)
    await env.write(wm.RegCtrl, 0)  # writing 0 does not unlock
    for address in CONFIG_REGISTERS:
        await env.write(address, env.rng.randrange(256))
        await env.read(address)
    start = await env.enable()
    await env.settle()
    start = await env.service_at_ticks(start, 6, config.prescale)
    await env.settle()
    await env.reset_domain("clk")
    await env.settle()
    for address in list(CONFIG_REGISTERS) + [wm.RegCtrl, wm.RegStatus]:
        await env.read(address)
    second = wm.Config(prescale=config.prescale, closed=2, open=3)
    await env.configure(second)
    start = await env.service_at_ticks(start, 11, config.prescale)
    late = timeout_edge(start, second)
    await wait_past_trip(env, late)
    await finish(env, trips={late: wm.LATE})


@cocotb.test()
async def freeze(dut):
    """FREEZE = 1 with core_halted: no tick and no timeout while halted (past the
    deadline), STATUS.FROZEN; a service while frozen is judged on the held state (EARLY
    in the closed window, valid in the open one); FREEZE = 0 ignores core_halted."""
    closed, open_ticks = 5, 5
    for freeze_bit, halt_at, service_at in ((1, 2, None), (1, 2, "held"), (1, 7, "held"),
                                            (0, 2, None)):
        env, config, start = await running(dut, closed, open_ticks, freeze=freeze_bit, seed=60)
        period = config.prescale + 1
        await wait_edge(env, start + halt_at * period + period // 2)
        await env.set_pin("core_halted", 1)
        if service_at == "held":
            await env.wait_until(now_ps() + 4 * period * env.wdt_period)
            await env.service()
        await env.wait_until(now_ps() + (closed + open_ticks + 3) * period * env.wdt_period)
        await env.read(wm.RegStatus)
        await env.read(wm.RegCountLo)
        await env.read(wm.RegCountHi)
        await env.set_pin("core_halted", 0)
        await env.wait_until(now_ps() + (closed + open_ticks + 3) * period * env.wdt_period)
        await finish(env)
        causes = set(env.trips().values())
        expected = {wm.EARLY} if halt_at < closed and service_at else {wm.LATE}
        assert causes == expected, f"freeze {freeze_bit}: trips {env.trips()}"


@cocotb.test()
async def reset_clk_domain(dut):
    """rst_n after a trip: the watchdog domain stays tripped; trip and CAUSE come back
    from the next snapshot; the watchdog-domain outputs do not move."""
    env, config, start = await running(dut, 3, 3, seed=70)
    late = timeout_edge(start, config)
    await wait_past_trip(env, late)
    await env.settle()
    await env.check_registers()
    await env.reset_domain("clk")
    await env.clocks_wait(3)
    env.check_outputs()
    await finish(env, trips={late: wm.LATE})


@cocotb.test()
async def reset_wdt_domain(dut):
    """wdt_rst_n in operation: the watchdog domain restarts disabled, ARMED clears, the
    register domain keeps its configuration; CTRL.ENABLE starts it again. After a trip
    a wdt_rst_n clears the watchdog domain, while the clk copies stay latched. With the
    strap high a wdt_rst_n restarts it enabled with the defaults."""
    env, config, start = await running(dut, 4, 4, seed=80)
    await env.write(wm.RegKey, wm.KeyFirst)
    await env.settle()
    await env.read(wm.RegStatus)
    await env.reset_domain("wdt")
    await env.settle()
    for address in list(CONFIG_REGISTERS) + [wm.RegCtrl, wm.RegStatus]:
        await env.read(address)
    start = await env.enable()
    await env.settle()
    start = await env.service_at_ticks(start, 5, config.prescale)
    late = timeout_edge(start, config)
    await wait_past_trip(env, late)
    await env.settle()
    await env.check_registers()
    await env.reset_domain("wdt")
    await env.settle()
    await env.check_registers()
    await env.set_pin("enable_strap", 1)
    await env.settle()
    await env.reset_domain("wdt")
    await env.settle()
    await env.read(wm.RegStatus)
    acting = await env.service()  # the defaults have no closed window
    late_again = timeout_edge(acting, config)
    await wait_past_trip(env, late_again)
    await finish(env, trips={late: wm.LATE, late_again: wm.LATE})


@cocotb.test()
async def combined_causes(dut):
    """A slow watchdog clock (7 clk periods): a service and a key byte while BUSY reach
    the watchdog at one edge, in the closed window (EARLY and BAD_KEY) and in the open
    window (BAD_KEY only, the service is not taken). The service is acted on at the 4th
    wdt_clk edge after its second key byte, a bad key at the 3rd: the key byte is written
    one wdt_clk clock after the service, mid-clock, while BUSY is still 1."""
    for ticks, expected in ((1, wm.EARLY | wm.BAD_KEY), (4, wm.BAD_KEY)):
        env, config, start = await running(dut, 3, 4, ratio=7, seed=90)
        model = env.model
        end = env.service_end_for(start + ticks * (config.prescale + 1) + config.prescale // 2)
        acting = await env.service(end)
        # The clk edge nearest the middle of the wdt_clk clock after the one holding `end`.
        following = model.first_edge_after(end)
        key_end = env.clk_rise_near((model.edge_time(following) + model.edge_time(following + 1))
                                    // 2)
        assert (model.first_edge_after(key_end) == following + 1
                and key_end + 2 * CLK_PERIOD < model.edge_time(acting)), (
            "test set-up: no clk edge puts the bad key on the service's edge")
        await env.write(wm.RegKey, wm.KeyFirst, end_at=key_end)
        await wait_past_trip(env, acting)
        await finish(env, trips={acting: expected})
