"""Top-level benches of tb_overseer_seq: commands and NAKs, races and halt timing, and the
glitch target split over two seeds so that each bench finishes in a few minutes."""

HARNESS = ["tests/tb/tb_overseer_seq.sv"]

BENCHES = [
    # About 580 ms of simulated time, mostly UART frames: several minutes.
    dict(
        name="top_commands",
        toplevel="tb_overseer_seq",
        test_module="test_commands",
        sources=HARNESS,
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 20, "ROM_SYNC_READ": 0},
        seed=5101,
        timeout_s=1500,
    ),
    # BAUD_DIV 21 (109.7 kbaud): the HALT frames then meet every phase of the core. About
    # 290 ms of simulated time; 16 banks simulate slower.
    dict(
        name="top_commands_banks16_sync",
        toplevel="tb_overseer_seq",
        test_module="test_commands_banks16",
        sources=HARNESS,
        parameters={"RAM_BANKS": 16, "BAUD_DIV": 21, "ROM_SYNC_READ": 1},
        seed=5102,
        timeout_s=1500,
    ),
    # An odd divisor: baud ticks then fall on every clock phase of the 16-clock CPU loops,
    # so the race sweeps reach every relative alignment.
    dict(
        name="top_races",
        toplevel="tb_overseer_seq",
        test_module="test_races",
        sources=HARNESS,
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 21, "ROM_SYNC_READ": 0},
        seed=5201,
        timeout_s=900,
    ),
    dict(
        name="top_glitch_a",
        toplevel="tb_overseer_seq",
        test_module="test_glitch_a",
        sources=HARNESS,
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 20, "ROM_SYNC_READ": 0},
        seed=5301,
        timeout_s=1500,
    ),
    dict(
        name="top_glitch_b",
        toplevel="tb_overseer_seq",
        test_module="test_glitch_b",
        sources=HARNESS,
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 20, "ROM_SYNC_READ": 1},
        seed=5302,
        timeout_s=1500,
    ),
]
