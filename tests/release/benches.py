"""Top-level benches of the release additions, all through the protocol: RAM initialization
at every RAM size, data RAM parity, breakpoints and halt cause, atomic register reads, and
payload ownership at the smallest BAUD_DIV. Short functional benches use small divisors."""

HARNESS = ["tests/tb/tb_overseer_seq.sv"]


def release_bench(name, test_module, ram_banks, baud_div, seed, rom_sync_read=0, timeout_s=600):
    return dict(
        name=name,
        toplevel="tb_overseer_seq",
        test_module=test_module,
        sources=HARNESS,
        parameters={"RAM_BANKS": ram_banks, "BAUD_DIV": baud_div, "ROM_SYNC_READ": rom_sync_read},
        seed=seed,
        timeout_s=timeout_s,
        environment={"TOP_RAM_BANKS": str(ram_banks), "TOP_BAUD_DIV": str(baud_div)},
    )


BENCHES = [
    release_bench("release_init_banks1", "test_ram_init", 1, 4, 6101),
    release_bench("release_init_banks2", "test_ram_init", 2, 4, 6102, rom_sync_read=1),
    # BAUD_DIV 5 as top_commands_banks16_sync, the other bench of 16 banks: one build.
    release_bench("release_init_banks16", "test_ram_init", 16, 5, 6103, timeout_s=900),
    release_bench("release_parity", "test_parity", 2, 5, 6201),
    # BAUD_DIV 5 is not a multiple of 4: frame ends meet every core phase.
    release_bench("release_breakpoints", "test_breakpoints", 2, 5, 6301),
    release_bench("release_atomic_reads", "test_atomic_reads", 2, 5, 6401, rom_sync_read=1),
    # The specification's BaudDivMin: frames as close together as the line allows.
    release_bench("release_payload", "test_payload", 2, 4, 6501),
]
