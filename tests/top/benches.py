"""Top-level benches of tb_overseer_seq: commands and NAKs, races and halt timing, a reset
in the window of a PROG_WRITE edge, and the glitch target split over four seeds so that the
benches run in parallel.

The functional benches run at a small legal BAUD_DIV (the specification's minimum is 4), as
their UART frames take most of the simulated time; the benches that measure a figure the
specification states at a BAUD_DIV (glitch target at 20, halt latency at 20 and 21) run at
it. timeout_s also orders the pool: longest first."""

HARNESS = ["tests/tb/tb_overseer_seq.sv"]

GLITCH_FRAMES = 250  # per bench; the target needs at least 1000 frames in all
GLITCH_SEEDS = {"a": 2101, "b": 2102, "c": 2103, "d": 2104}

BENCHES = [
    # A multiple of 4, as 20 is: each HALT frame meets the core in the same phase.
    dict(
        name="top_commands",
        toplevel="tb_overseer_seq",
        test_module="test_commands",
        sources=HARNESS,
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 4, "ROM_SYNC_READ": 0},
        seed=5101,
        skip_tests=["test_halt_latency"],
        timeout_s=900,
    ),
    dict(
        name="top_halt_latency",
        toplevel="tb_overseer_seq",
        test_module="test_commands",
        sources=HARNESS,
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 20, "ROM_SYNC_READ": 0},
        seed=5101,
        tests=["test_halt_latency"],
        timeout_s=600,
    ),
    # An odd divisor: the HALT frames meet every phase of the core.
    dict(
        name="top_commands_banks16_sync",
        toplevel="tb_overseer_seq",
        test_module="test_commands_banks16",
        sources=HARNESS,
        parameters={"RAM_BANKS": 16, "BAUD_DIV": 5, "ROM_SYNC_READ": 1},
        seed=5102,
        skip_tests=["test_halt_latency"],
        timeout_s=900,
    ),
    # BAUD_DIV 21 (109.7 kbaud): the halt latency figure over all four phases.
    dict(
        name="top_halt_banks16_sync",
        toplevel="tb_overseer_seq",
        test_module="test_commands_banks16",
        sources=HARNESS,
        parameters={"RAM_BANKS": 16, "BAUD_DIV": 21, "ROM_SYNC_READ": 1},
        seed=5102,
        tests=["test_halt_latency"],
        timeout_s=600,
    ),
    # An IRQ edge while halted against the next instruction's INTCON write, on the builds of
    # top_halt_latency (115200 baud) and top_commands_banks16_sync (16 banks, synchronous
    # program memory).
    dict(
        name="top_irq_halted",
        toplevel="tb_overseer_seq",
        test_module="test_irq_halted",
        sources=HARNESS,
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 20, "ROM_SYNC_READ": 0},
        seed=5401,
        timeout_s=600,
    ),
    dict(
        name="top_irq_halted_banks16_sync",
        toplevel="tb_overseer_seq",
        test_module="test_irq_halted",
        sources=HARNESS,
        parameters={"RAM_BANKS": 16, "BAUD_DIV": 5, "ROM_SYNC_READ": 1},
        seed=5402,
        timeout_s=600,
    ),
    # Coprime with the 4-, 16- and 20-clock CPU loops: baud ticks then fall on every clock
    # of them, so the race sweeps reach every relative alignment.
    dict(
        name="top_races",
        toplevel="tb_overseer_seq",
        test_module="test_races",
        sources=HARNESS,
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 7, "ROM_SYNC_READ": 0},
        seed=5201,
        timeout_s=900,
    ),
    # rst_n falling in the hold window of the edges of a PROG_WRITE burst, each flop whose
    # D the fall reaches taking it at that edge or the next; its own control file makes the
    # flops it deposits into writable.
    dict(
        name="top_reset_window",
        toplevel="tb_overseer_seq",
        test_module="test_reset_window",
        # Its deposits change reset_sync's rst_q off the clock edge, as the flop caught in
        # the window would in silicon, so the reset_sync checker's bind file is left out.
        left_out=["rtl/host/check/host_reset_sync_binds.sv"],
        sources=HARNESS + ["tests/top/reset_window.vlt"],
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 4, "ROM_SYNC_READ": 0},
        seed=5501,
        timeout_s=900,
    ),
] + [
    # The glitch target at BAUD_DIV 20 (115200 baud), both program memory timings.
    dict(
        name=f"top_glitch_{letter}",
        toplevel="tb_overseer_seq",
        test_module="test_glitch",
        sources=HARNESS,
        parameters={"RAM_BANKS": 2, "BAUD_DIV": 20, "ROM_SYNC_READ": index % 2},
        environment={"GLITCH_FRAMES": GLITCH_FRAMES, "GLITCH_SEED": seed},
        seed=5301 + index,
        timeout_s=1200,
    )
    for index, (letter, seed) in enumerate(GLITCH_SEEDS.items())
]

assert GLITCH_FRAMES * len(GLITCH_SEEDS) >= 1000, "the glitch target needs 1000 frames"
