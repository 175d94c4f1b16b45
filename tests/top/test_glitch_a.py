"""Glitch target, bench a: half of the glitched frames of the top-level target, with an
asynchronous program memory (ROM_SYNC_READ 0); bench b runs the other half."""

import cocotb
from glitch_campaign import GlitchCampaign

FRAMES = 500
SEED = 2101


@cocotb.test()
async def test_glitch_target_a(dut):
    campaign = GlitchCampaign(dut, "bench a", SEED)
    await campaign.start()
    await campaign.run(FRAMES)
