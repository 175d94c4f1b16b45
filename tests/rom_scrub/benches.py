"""Unit benches of overseer_rom_scrub on its flat top inside tb_rom_scrub, with an
asynchronous and with a synchronous program memory, each on its own fixed seed: the
directed tests, and the random traffic test."""

ROM_SCRUB_LISTS = ["rtl/rom_scrub/rom_scrub.f", "rtl/rom_scrub/check.f"]
SOURCES = ["tests/rom_scrub/tb_rom_scrub.sv"]

BENCHES = [
    dict(name=f"rom_scrub_{kind}", toplevel="tb_rom_scrub", test_module="test_rom_scrub",
         file_lists=ROM_SCRUB_LISTS, sources=SOURCES, parameters={"MEM_SYNC": sync},
         seed=seed, timeout_s=300)
    for kind, sync, seed in (("async", 0, 7101), ("sync", 1, 7102))
] + [
    dict(name=f"rom_scrub_random_{kind}", toplevel="tb_rom_scrub",
         test_module="test_rom_scrub_random", file_lists=ROM_SCRUB_LISTS, sources=SOURCES,
         parameters={"MEM_SYNC": sync}, seed=seed, timeout_s=300)
    for kind, sync, seed in (("async", 0, 7103), ("sync", 1, 7104))
]
