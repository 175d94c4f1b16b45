"""Unit benches of overseer_icap on its flat top at CHANNELS = 4 (the default), 1 and 8,
each on its own fixed seed, with the block's checkers bound."""

ICAP_LISTS = ["rtl/icap/icap.f", "rtl/icap/check.f"]

BENCHES = [
    dict(name=f"icap_c{channels}", toplevel="overseer_icap", test_module="test_icap",
         file_lists=ICAP_LISTS, parameters={"CHANNELS": channels}, seed=seed, timeout_s=300)
    for channels, seed in ((4, 6501), (1, 6502), (8, 6503))
]
