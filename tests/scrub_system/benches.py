"""System benches of the program-memory CRC scrubber: overseer_seq_top fetching through
overseer_rom_scrub, with mmio_bridge reaching the scrubber (target 0) and
overseer_safe_out (target 1, fault_in[0] = crc_error), every block with its checkers
bound. One build serves both memory types: the harness takes the type as a run-time
input, which each bench sets through SCRUB_MEM_TYPE. BAUD_DIV 5, a small legal divisor
coprime with the 4-clock slot, so that host requests meet the core in every phase."""

SOURCES = ["tests/scrub_system/tb_scrub_system.sv", "tests/scrub_system/scrub_fetch_monitor.sv",
           "tests/scrub_system/scrub_system_binds.sv"]
FILE_LISTS = ["rtl/overseer_seq.f", "rtl/overseer_seq_check.f",
              "rtl/mmio_bridge/mmio_bridge.f", "rtl/mmio_bridge/check.f",
              "rtl/rom_scrub/rom_scrub.f", "rtl/rom_scrub/check.f",
              "rtl/safe_out/safe_out.f", "rtl/safe_out/check.f"]
PARAMETERS = {"RAM_BANKS": 2, "BAUD_DIV": 5}

BENCHES = [
    dict(name=f"scrub_system_{kind}", toplevel="tb_scrub_system",
         test_module="test_scrub_system", sources=SOURCES, file_lists=FILE_LISTS,
         parameters=PARAMETERS, environment={"SCRUB_MEM_TYPE": kind}, seed=seed,
         timeout_s=900)
    for kind, seed in (("async", 7401), ("sync", 7402))
] + [
    # A synchronous memory that takes its address at every edge (the chapter: it works
    # the same way): the reference passes and the corrupted word only.
    dict(name="scrub_system_sync_every_clock", toplevel="tb_scrub_system",
         test_module="test_scrub_system", sources=SOURCES, file_lists=FILE_LISTS,
         parameters=PARAMETERS, environment={"SCRUB_MEM_TYPE": "sync_every_clock"},
         seed=7403, tests=["passes_match_reference", "corrupted_word_detected"], timeout_s=600),
]
