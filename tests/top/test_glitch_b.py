"""Glitch target, bench b: half of the glitched frames of the top-level target, with a
program memory of one clock read latency (ROM_SYNC_READ 1); bench a runs the other half."""

import cocotb
from glitch_campaign import GlitchCampaign

FRAMES = 500
SEED = 2102


@cocotb.test()
async def test_glitch_target_b(dut):
    campaign = GlitchCampaign(dut, "bench b", SEED)
    await campaign.start()
    await campaign.run(FRAMES)
