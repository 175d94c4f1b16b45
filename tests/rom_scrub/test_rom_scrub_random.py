"""overseer_rom_scrub under mixed random traffic on a fixed seed: the sequencer running,
halting, stepping, resetting, loading and reading words in any phase, register accesses
of every kind, soft errors in the memory, LEARN, SELFTEST, LOCK and block resets. Every
clock is compared with the model (scrub_env); every pass without a self-test word is also
compared with binascii.crc32 of the memory image as it stood at the pass's start."""

import random
from dataclasses import replace

import cocotb

from model import rom_scrub_model as rm
from scrub_env import ScrubEnv
from seq_bus import SequencerBus

STEPS = 4000


class PassChecker:
    """Snapshots of the image at every pass start; each result against binascii, after
    every step of the environment (attach wraps env.step)."""

    def __init__(self, env):
        self.env = env
        self.snapshots = []  # (start clock, image)
        self.checked = 0
        self.results_seen = 0

    @classmethod
    def attach(cls, env):
        checker = cls(env)
        original_step = env.step

        async def step(access=None):
            value = await original_step(access)
            checker.after_step()
            return value

        env.step = step
        return checker

    def after_step(self):
        events = self.env.model.events
        while len(self.snapshots) < len(events.starts):
            self.snapshots.append((events.starts[len(self.snapshots)][0], list(self.env.image)))
        while self.results_seen < len(events.results):
            result = events.results[self.results_seen]
            self.results_seen += 1
            if result.inverted:
                continue
            starts = [image for clock, image in self.snapshots if clock < result.clock - 1]
            expected = rm.reference_crc(starts[-1], result.start, result.last)
            assert result.value == expected, (
                f"pass {result.start:#x}..{result.last:#x} ending in clock {result.clock}: "
                f"{result.value:#010x}, binascii {expected:#010x}")
            self.checked += 1


@cocotb.test()
async def random_traffic(dut):
    """Random sequences of every sequencer and register event on a fixed seed: the
    sequencer keeps to its bus behaviour; every pass result against binascii."""
    env = ScrubEnv(dut, cocotb.RANDOM_SEED + 40)
    await env.start()
    rng = env.rng
    model = env.model
    bus = env.bus
    checker = PassChecker.attach(env)
    counts = {"reset_core": 0, "halt": 0, "step": 0, "load": 0, "host_read": 0,
              "soft_error": 0, "block_reset": 0, "lock": 0, "selftest": 0, "learn": 0}

    async def configure():
        length = rng.choice((1, 1, 2, 3, 8, 20, 48))
        start = rng.randrange(rm.WORDS - length + 1)
        if rng.random() < 0.05:
            await env.set_range(start + 1, start)  # RANGE_ERR for a while
        else:
            await env.set_range(start, start + length - 1)
        await env.set_gap(rng.choice((0, 0, 1, 2, 5)))
        if rng.random() < 0.3:
            await env.set_ref(rng.randrange(1 << 32))
        await env.write(rm.REG_CTRL, rng.choice((rm.CTRL_CONT, rm.CTRL_SINGLE,
                                                  rm.CTRL_CONT | rm.CTRL_LEARN)))

    await configure()
    bus.jump_rate = 0.2
    for _ in range(STEPS):
        choice = rng.random()
        if choice < 0.18:
            # The sequencer: run, halt, step, core reset, in whatever phase it is in.
            if not bus.running and not bus.host_busy():
                if rng.random() < 0.3:
                    bus.step()
                    counts["step"] += 1
                else:
                    bus.run()
                await env.idle(rng.randrange(1, 12))
            elif bus.running:
                if rng.random() < 0.3:
                    bus.reset_core()
                    counts["reset_core"] += 1
                else:
                    bus.halt()
                    counts["halt"] += 1
                await env.idle(rng.randrange(1, 8))
        elif choice < 0.24:
            if not bus.running and not bus.host_busy() and not bus.resume_next:
                addr = rng.randrange(rm.WORDS)
                if rng.random() < 0.5:
                    bus.prog_write(addr, [rng.randrange(1 << 14)
                                          for _ in range(rng.randrange(1, 4))])
                    counts["load"] += 1
                else:
                    bus.prog_read(addr, rng.randrange(1, 4))
                    counts["host_read"] += 1
                await env.idle(rng.randrange(1, 9))
        elif choice < 0.30:
            # A soft error, outside a pass so that the snapshot check holds.
            if model.state != rm.RUN and not model.end_stage:
                addr = rng.randrange(rm.WORDS)
                env.deposit(addr, env.image[addr] ^ 1 << rng.randrange(14))
                counts["soft_error"] += 1
            await env.idle(1)
        elif choice < 0.38:
            if model.state == rm.IDLE and not model.end_stage:
                await configure()
            else:
                await env.idle(rng.randrange(1, 20))
        elif choice < 0.62:
            await env.read(rng.randrange(1 << rm.ADDR_WIDTH))
        elif choice < 0.70:
            addr = rng.choice((rm.REG_STATUS, rm.REG_ERROR, rm.REG_ID, rm.REG_RESULT[1],
                               rm.REG_COUNT_LO, 0x05, 0x1F, *rm.REG_REF))
            await env.write(addr, rng.randrange(256))
        elif choice < 0.74:
            bit = rng.choice((rm.CTRL_SELFTEST, rm.CTRL_LEARN, rm.CTRL_SINGLE))
            counts["selftest" if bit == rm.CTRL_SELFTEST else "learn"] += 1
            await env.write(rm.REG_CTRL, bit | model.cont)
        elif choice < 0.745:
            await env.write(rm.REG_CTRL, rm.CTRL_LOCK | model.cont)
            counts["lock"] += 1
        elif choice < 0.76 or (model.lock and choice < 0.80):
            await env.reset_pulse(rng.randrange(1, 4))
            counts["block_reset"] += 1
            await configure()
        else:
            await env.idle(rng.randrange(1, 40 if not bus.running else 120))
    # Let the last pass finish where it can, then the summary.
    if not bus.running and not bus.host_busy():
        bus.run()
    await env.idle(300)
    events = model.events
    cuts = sum(1 for read in events.reads if not read.clean)
    mismatches = sum(1 for result in events.results if result.mismatch)
    dut._log.info(
        f"random run: {env.clocks} clocks, {len(events.results)} passes ({checker.checked} "
        f"against binascii, {mismatches} mismatches), {len(events.aborts)} aborts, {cuts} cut "
        f"reads, {len(events.refused)} refused starts, {env.fetch_checks} fetches and host "
        f"reads checked; {counts}")
    assert checker.checked >= 40, "too few passes checked"
    assert len(events.aborts) >= 3 and cuts >= 3 and mismatches >= 3, "random run too quiet"
    assert all(counts[name] > 0 for name in counts), f"an event never came: {counts}"
    env.stop()


class DisturbedBus(SequencerBus):
    """A running sequencer's pins with a random pin flipped now and then: rom_re outside
    Q1 or missing in Q1, rom_we while running, core_running dropped or raised for one
    clock. Bad input for the shim, which must keep the select rule in every clock and take
    stolen reads only in slots that fit the tracker."""

    def __init__(self, rng, rate):
        super().__init__(rng, pc=rng.randrange(rm.WORDS))
        self.flip_rng = random.Random(rng.randrange(1 << 30))
        self.rate = rate
        self.flips = 0

    def pins(self):
        pins = super().pins()
        if self.running and self.phase == 4 and self.flip_rng.random() < 0.02:
            self.halt()  # a few halts, so that the core is not always running
        if not self.running and not self.resume_next and self.flip_rng.random() < 0.3:
            self.run()
        if self.flip_rng.random() >= self.rate:
            return pins
        self.flips += 1
        name = self.flip_rng.choice(("rom_re",) * 4 + ("core_running",) * 3 + ("rom_we",))
        return replace(pins, **{name: 1 - getattr(pins, name)})


@cocotb.test()
async def disturbed_pins(dut):
    """Bad input: sequencer pins with random flips (5 % of the clocks) while passes run
    over random ranges and gaps: every clock against the model and the select rule, and
    every pass without a program write in it against binascii."""
    env = ScrubEnv(dut, cocotb.RANDOM_SEED + 41)
    env.bus = DisturbedBus(random.Random(cocotb.RANDOM_SEED + 42), 0.05)
    await env.start()
    rng = env.rng
    model = env.model
    checker = PassChecker.attach(env)
    for _round in range(40):
        length = rng.choice((1, 4, 16, 40))
        start = rng.randrange(rm.WORDS - length + 1)
        await env.write(rm.REG_CTRL, 0)
        await env.run_until(lambda: model.state == rm.IDLE and not model.end_stage, 3000,
                            "idle")
        await env.set_range(start, start + length - 1)
        await env.set_gap(rng.choice((0, 1, 3)))
        await env.write(rm.REG_CTRL, rm.CTRL_CONT)
        for _ in range(rng.randrange(100, 400)):
            if rng.random() < 0.1:
                await env.read(rng.randrange(1 << rm.ADDR_WIDTH))
            else:
                await env.step()
    events = model.events
    cuts = sum(1 for read in events.reads if not read.clean)
    dut._log.info(f"disturbed pins: {env.clocks} clocks, {env.bus.flips} flipped pins, "
                  f"{len(events.results)} passes ({checker.checked} against binascii), "
                  f"{len(events.aborts)} aborts, {cuts} cut "
                  f"reads, {sum(read.clean for read in events.reads)} clean reads")
    assert checker.checked > 40 and cuts > 20 and len(events.aborts) > 5, (
        "disturbed run too quiet")
    env.stop()
