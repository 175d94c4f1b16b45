"""Glitch target: one bench's share of the glitched frames of the top-level target. The
benches of tests/top/benches.py split the frames over their own seeds, with both program
memory timings, and run in parallel."""

import os

import cocotb
from glitch_campaign import GlitchCampaign

FRAMES = int(os.environ["GLITCH_FRAMES"])
SEED = int(os.environ["GLITCH_SEED"])


@cocotb.test()
async def test_glitch_target(dut):
    campaign = GlitchCampaign(dut, os.environ["BENCH_NAME"], SEED)
    await campaign.start()
    await campaign.run(FRAMES)
