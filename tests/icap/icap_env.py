"""Bench environment for overseer_icap: the register-port bench environment of
tests/lib/regport_env.py with the cap_in pins and the clock-level model of
tests/model/icap_model.py; the monitored outputs are irq and event_irq. The bench's
EVENT_DEPTH comes from the runner's BENCH_EVENT_DEPTH (the default when unset)."""

import os

# CLK_PERIOD and now_ps for the gate-level test, which takes them from here.
from lib.regport_env import CLK_PERIOD, RegPortEnv, now_ps  # noqa: F401
from model import icap_model as im


class IcapEnv(RegPortEnv):
    OUTPUTS = ("irq", "event_irq")
    INPUTS = ("cap_in",)
    RESET_CLOCKS = 4

    def __init__(self, dut, seed=1):
        self.channels = len(dut.cap_in)
        self.all_channels = (1 << self.channels) - 1
        self.event_depth = int(os.environ.get("BENCH_EVENT_DEPTH", im.EVENT_DEPTH_DEFAULT))
        super().__init__(dut, im.IcapModel(self.channels, self.event_depth), seed)
        self.pins = 0

    def _model_outputs(self, access):
        irq, rdata = self.model.clock(self.pins, access)
        return (irq, self.model.last_event_irq), rdata

    def _model_reset_outputs(self):
        irq = self.model.clock_in_reset()
        return irq, self.model.last_event_irq

    # -- pins ------------------------------------------------------------------------------
    def set_pins(self, value):
        """The cap_in pins from this clock on (sampled at the edge that ends it)."""
        self.pins = value & self.all_channels
        self.dut.cap_in.value = self.pins

    def set_pin(self, channel, level):
        self.set_pins(self.pins & ~(1 << channel) | level << channel)

    async def pulse(self, channel, clocks):
        """The pin of `channel` inverted for `clocks` clocks from this one, then back."""
        level = self.pins >> channel & 1
        self.set_pin(channel, level ^ 1)
        await self.idle(clocks)
        self.set_pin(channel, level)

    # -- registers -------------------------------------------------------------------------
    async def configure(self, channel, edge=im.EDGE_BOTH, enable=1, debounce=0):
        await self.write(im.debounce_addr(channel), debounce)
        await self.write(im.config_addr(channel), edge | (im.ENABLE if enable else 0))

    async def set_prescale(self, value):
        await self.write(im.REG_PRESCALE_LO, value & 0xFF)
        await self.write(im.REG_PRESCALE_HI, value >> 8)

    async def acknowledge_and_read(self, channel):
        """The specification's interrupt routine for one channel: acknowledge, then
        CAP_LEVEL, CAP_LO_n, CAP_HI_n, then OVERRUN cleared by writing it back. Returns
        (time, level, overrun)."""
        await self.write(im.REG_PENDING, 1 << channel)
        level = await self.read(im.REG_CAP_LEVEL) >> channel & 1
        time = await self.read16(im.cap_lo_addr(channel))
        overrun = await self.read(im.REG_OVERRUN)
        if overrun:
            await self.write(im.REG_OVERRUN, overrun)
        return time, level, overrun >> channel & 1

    # -- checks ----------------------------------------------------------------------------
    @property
    def observed_irq(self):
        return self.observed["irq"]

    @property
    def expected_irq(self):
        return self.expected["irq"]

    def irq_at(self, clock, event=False):
        """The design's irq vector (or event_irq) in a clock, from the recorded changes."""
        return self.output_at("event_irq" if event else "irq", clock)

    async def check_irq(self):
        """Every change of irq and of event_irq since reset came at the model's clock with
        the model's value."""
        await self.check_outputs()

    def captures_since(self, index):
        return self.model.captures[index:]
