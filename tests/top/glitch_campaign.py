"""Glitch target at the top level: frames that write random values (MMIO_WRITE, REG_WRITE to
the data RAM) sent by cocotbext-uart with isolated glitches of 1/16..3/16 bit XORed onto the
receive line at random clock positions (start, data and stop bits and the idle gaps). Each
frame's response is compared with the frame model and its effect is read directly from
mmio_value and the data RAM: received (the model's ACK and the right effect), rejected (NAKs
or no response, state unchanged) or executed wrongly (anything else)."""

import copy
from collections import Counter

import cocotb
from lib.line_glitch import drive_glitches, isolated_glitches
from model import frame_model as fm
from race_helpers import now_ps, wait_until
from top_env import CLOCK_PS, TopEnv

BAUD_DIV = 20  # 115200 baud at 36.864 MHz
RAM_BANKS = 2
REQUIRED_FRACTION = 0.99
TOTAL_FRAMES_REQUIRED = 1000  # over the glitch benches together (tests/top/benches.py)
SIXTEENTHS = 16
# Idle bits before a frame's SOF, and the share of later bytes sent after an idle gap.
PRE_GAP_BITS = (0.5, 2.0)
INTER_BYTE_GAP_SHARE = 0.25
INTER_BYTE_GAP_BITS = (0.5, 3.0)
GLITCH_TAIL_BITS = 2  # glitches continue this long after the last stop bit
# Listen this long for a (further) response after a NAK or none: inter-byte timeout (30
# bits), idle gap (20) and a NAK frame (60), with slack.
QUIET_BITS = 140
IDLE_AFTER_RESET_BITS = 2


def plan_frame(rng, model, seq):
    """A request that writes a value differing from the current one, so its effect shows."""
    if rng.random() < 0.5:
        register = rng.randint(fm.SfrMmioFirst, fm.SfrMmioLast)
        current = model.mmio[register - fm.SfrMmioFirst]
        data = rng.choice([value for value in range(256) if value != current])
        return fm.request(fm.CmdMmioWrite, seq, bytes([register, data]))
    address = rng.randrange(RAM_BANKS * fm.RamBankRows)
    current = model.ram[address]
    data = rng.choice([value for value in range(256) if value != current])
    return fm.request(fm.CmdRegWrite, seq, fm.reg_write_payload(address, data))


def line_schedule(rng, frame, first_ps, bit_ps):
    """(start time, bytes) of runs of back-to-back characters with idle gaps between them."""
    runs = []
    time_ps = first_ps + round(rng.uniform(*PRE_GAP_BITS) * bit_ps)
    current = bytearray()
    run_start = time_ps
    for position, byte in enumerate(frame):
        if position and rng.random() < INTER_BYTE_GAP_SHARE:
            runs.append((run_start, bytes(current)))
            time_ps += round(rng.uniform(*INTER_BYTE_GAP_BITS) * bit_ps)
            current = bytearray()
            run_start = time_ps
        current.append(byte)
        time_ps += 10 * bit_ps
    runs.append((run_start, bytes(current)))
    return runs, time_ps


def character_starts(runs, bit_ps):
    return [start + 10 * bit_ps * offset for start, data in runs for offset in range(len(data))]


def glitch_place(glitch_ps, starts, bit_ps):
    """'start', 'data', 'stop' or 'gap' for a glitch starting at glitch_ps."""
    for start in starts:
        if start <= glitch_ps < start + 10 * bit_ps:
            bit = (glitch_ps - start) // bit_ps
            return "start" if bit == 0 else "stop" if bit == 9 else "data"
    return "gap"


def describe_glitches(glitches, starts, bit_ps):
    """Each glitch as character number, bit and sixteenth inside it (or its gap), and width."""
    described = []
    for glitch_ps, width_ps in glitches:
        width = round(width_ps * SIXTEENTHS / bit_ps, 1)
        inside = [index for index, start in enumerate(starts)
                  if start <= glitch_ps < start + 10 * bit_ps]
        if inside:
            offset = glitch_ps - starts[inside[0]]
            described.append(f"char {inside[0]} bit {offset // bit_ps} "
                             f"+{(offset % bit_ps) * SIXTEENTHS / bit_ps:.1f}/16 w{width}/16")
        else:
            following = [start for start in starts if start > glitch_ps]
            before = (following[0] - glitch_ps) * SIXTEENTHS / bit_ps if following else None
            where = f"{before:.1f}/16 before a start" if before is not None else "after"
            described.append(f"gap {where} w{width}/16")
    return described


class GlitchCampaign:
    def __init__(self, dut, label, seed):
        self.dut = dut
        self.label = label
        self.env = TopEnv(dut, ram_banks=RAM_BANKS, baud_div=BAUD_DIV, seed=seed)
        self.rng = self.env.rng
        # cocotbext-uart times a bit in whole nanoseconds.
        self.source_bit_ps = None
        self.outcomes = Counter()
        self.nak_codes = Counter()
        self.places = Counter()
        self.widths = Counter()
        self.failures = []

    async def start(self):
        await self.env.start(boot_halt=1)
        # The receiver starts on a high-to-low change seen at two baud ticks: let it sample
        # the idle line after reset before the first start bit.
        await self.env.idle_bits(IDLE_AFTER_RESET_BITS)
        self.source_bit_ps = int(1e9 / self.env.baud) * 1000

    def state(self):
        return self.env.mmio_pins(), self.env.ram_contents()

    @staticmethod
    def modelled_state(model):
        return list(model.mmio), list(model.ram)

    async def collect_responses(self):
        """Responses until the line has been quiet for QUIET_BITS; stops early on an ACK."""
        responses = []
        while True:
            response = await self.env.receive(QUIET_BITS * self.env.bit_ps)
            if response is None:
                return responses
            responses.append(response)
            if response.status == fm.StatusAck:
                return responses

    async def send_frame(self, number):
        env = self.env
        model = env.model
        frame = plan_frame(self.rng, model, env.next_seq())
        first_ps = now_ps() + CLOCK_PS
        runs, end_ps = line_schedule(self.rng, frame, first_ps, self.source_bit_ps)
        glitches = isolated_glitches(self.rng, first_ps,
                                     end_ps - first_ps + GLITCH_TAIL_BITS * env.bit_ps,
                                     env.bit_ps, CLOCK_PS)
        assert glitches, "a frame without a glitch"
        starts = character_starts(runs, self.source_bit_ps)
        for glitch_ps, width_ps in glitches:
            self.places[glitch_place(glitch_ps, starts, self.source_bit_ps)] += 1
            self.widths[width_ps // CLOCK_PS] += 1
        glitch_task = cocotb.start_soon(drive_glitches(self.dut.line_glitch, glitches, 0))
        for run_start, data in runs:
            await wait_until(run_start)
            env.source.write_nowait(data)
        await env.source.wait()
        responses = await self.collect_responses()
        await glitch_task

        after = copy.deepcopy(model)
        expected = after.execute(frame)
        assert expected.status == fm.StatusAck, f"the model refuses {frame.hex()}: {expected}"
        actual = self.state()
        if responses == [expected] and actual == self.modelled_state(after):
            env.model = after
            self.outcomes["received"] += 1
            return
        if (all(response.status != fm.StatusAck for response in responses)
                and actual == self.modelled_state(model)):
            self.outcomes["rejected"] += 1
            self.nak_codes.update(fm.STATUS_NAMES.get(response.status, hex(response.status))
                                  for response in responses)
            if not responses:
                self.nak_codes["no response"] += 1
            self.dut._log.info("%s frame %d %s rejected (%s); glitches: %s", self.label, number,
                               frame.hex(), [str(response) for response in responses] or "none",
                               describe_glitches(glitches, starts, self.source_bit_ps))
            return
        self.outcomes["wrong"] += 1
        self.failures.append(f"frame {number} {frame.hex()}: responses "
                             f"{[str(response) for response in responses]}, state differs")
        self.dut._log.error("%s frame %d %s executed wrongly: responses %s; glitches: %s",
                            self.label, number, frame.hex(),
                            [str(response) for response in responses],
                            describe_glitches(glitches, starts, self.source_bit_ps))
        # Continue from what the block holds, so one fault is counted once.
        model.mmio, model.ram = actual[0], actual[1]

    async def run(self, frames):
        for number in range(frames):
            await self.send_frame(number)
        received = self.outcomes["received"]
        wrong = self.outcomes["wrong"]
        fraction = received / frames
        print(f"FIGURE glitch target, {self.label}: {received}/{frames} glitched frames received "
              f"correctly = {100 * fraction:.2f} % (limit >= {100 * REQUIRED_FRACTION:.0f} %); "
              f"this bench's share of the >= {TOTAL_FRAMES_REQUIRED}-frame target: {frames} frames")
        print(f"FIGURE glitch target, {self.label}: {wrong} corrupted frames executed (limit 0)")
        self.dut._log.info("%s: outcomes %s, NAKs %s, glitches by place %s, by width in clocks %s",
                           self.label, dict(self.outcomes), dict(self.nak_codes),
                           dict(self.places), dict(sorted(self.widths.items())))
        assert wrong == 0, f"{self.label}: corrupted frames executed: {self.failures[:5]}"
        assert fraction >= REQUIRED_FRACTION, (
            f"{self.label}: only {received}/{frames} glitched frames received")
        missing = {"start", "data", "stop", "gap"} - set(self.places)
        assert not missing, f"{self.label}: no glitch fell in {missing}"
