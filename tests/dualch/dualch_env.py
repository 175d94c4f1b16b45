"""Bench environment for overseer_dualch on its flat top: the register-port bench
environment of tests/lib/regport_env.py with the contact and button pins and the
clock-level model of tests/model/dualch_model.py; the monitored outputs are
pair_release, pair_fault and pair_irq."""

from cocotb.triggers import Timer

from lib.regport_env import CLK_PERIOD, RegPortEnv
from model import dualch_model as dm

# Filtered level, edge to edge, with D = 0: two synchronizer stages and the filter.
PIN_TO_LEVEL_D0 = dm.SYNC_STAGES + 1


class DualchEnv(RegPortEnv):
    OUTPUTS = ("pair_release", "pair_fault", "pair_irq")
    INPUTS = ("ch_a", "ch_b", "reset_btn")
    RESET_CLOCKS = 3

    def __init__(self, dut, seed=1):
        self.pairs = len(dut.ch_a)
        self.all_pairs = (1 << self.pairs) - 1
        super().__init__(dut, dm.DualchModel(self.pairs), seed)
        self.pins = dm.Pins()

    def _model_outputs(self, access):
        *outputs, rdata = self.model.clock(self.pins, access)
        return outputs, rdata

    def _model_reset_outputs(self):
        return self.model.clock_in_reset()

    # -- time and pins ---------------------------------------------------------------------
    async def idle_until(self, predicate, limit, what="the condition"):
        """Idle until predicate(model) holds in the clock the bench is at (the model runs
        ahead with the pins as they are); returns the clocks idled."""
        await self._drop_strobes()
        clocks = 0
        while not predicate(self.model):
            assert clocks < limit, f"clock {self.clock_index}: no {what} in {limit} clocks"
            self._model_clocks(1)
            clocks += 1
        if clocks:
            await Timer(clocks * CLK_PERIOD, unit="ps")
        return clocks

    def _drive_pins(self):
        self.dut.ch_a.value = self.pins.ch_a
        self.dut.ch_b.value = self.pins.ch_b
        self.dut.reset_btn.value = self.pins.reset_btn

    def set_pins(self, ch_a=None, ch_b=None, reset_btn=None):
        """The pins from this clock on (sampled at the edge that ends it)."""
        if ch_a is not None:
            self.pins.ch_a = ch_a & self.all_pairs
        if ch_b is not None:
            self.pins.ch_b = ch_b & self.all_pairs
        if reset_btn is not None:
            self.pins.reset_btn = reset_btn & self.all_pairs
        self._drive_pins()

    @staticmethod
    def _with(vector, pair, level):
        return vector & ~(1 << pair) | (level & 1) << pair

    def set_pair(self, pair, a=None, b=None, button=None):
        pins = self.pins
        self.set_pins(None if a is None else self._with(pins.ch_a, pair, a),
                      None if b is None else self._with(pins.ch_b, pair, b),
                      None if button is None else self._with(pins.reset_btn, pair, button))

    def set_contacts(self, pair, ok, mode):
        """Both channels of a pair at their OK (ok = 1) or demand (ok = 0) levels."""
        a, b = dm.ok_levels(mode)[0 if ok else 1]
        self.set_pair(pair, a, b)

    def pin(self, pair, channel):
        vector = (self.pins.ch_a, self.pins.ch_b, self.pins.reset_btn)[channel]
        return vector >> pair & 1

    # -- registers -------------------------------------------------------------------------
    async def set_prescale(self, value):
        await self.write16(dm.REG_PRESCALE_LO, value)

    async def configure(self, pair, enable=1, mode=0, manual=0, debounce=0, disc=4,
                        rst_min=2, rst_max=20):
        """Times first (each write returns the pair to WAIT_DEMAND), CONFIG last."""
        await self.write(dm.config_addr(pair, dm.CFG_DEBOUNCE), debounce)
        await self.write16(dm.config_addr(pair, dm.CFG_DISC_LO), disc)
        await self.write16(dm.config_addr(pair, dm.CFG_RST_MIN_LO), rst_min)
        await self.write16(dm.config_addr(pair, dm.CFG_RST_MAX_LO), rst_max)
        await self.write(dm.config_addr(pair), (dm.ENABLE if enable else 0)
                         | (dm.MODE if mode else 0) | (dm.START if manual else 0))

    async def state(self, pair):
        """STATE_p as read (checked against the model); returns the state field."""
        return await self.read(dm.status_addr(pair)) & 0x3

    # -- checks ----------------------------------------------------------------------------
    def _steps(self, name, pair, after, observed, level_to):
        """Clocks after `after` in which the output bit of a pair changed to level_to
        (design or model)."""
        changes = self.observed_changes(name) if observed else self.expected_changes(name)
        result = []
        previous = None
        for clock, value in changes:
            level = value >> pair & 1
            if previous == 1 - level_to and level == level_to and clock > after:
                result.append(clock)
            previous = level
        return result

    def rises(self, name, pair, after, observed=True):
        """Clocks after `after` in which the output bit of a pair rose (design or model)."""
        return self._steps(name, pair, after, observed, 1)

    def falls(self, name, pair, after, observed=True):
        return self._steps(name, pair, after, observed, 0)
