"""Unit benches of overseer_wdt on its flat top, each on its own fixed seed: directed
tests of the register port, every trip cause, the window edges, lock, freeze and resets;
the clock-ratio and random-configuration sweeps; the clock monitor's tests; resets that
cut a crossing's transfer short; and rst_n falling inside the clock in which a start or a
service is handed to the watchdog domain."""

WDT_LISTS = ["rtl/wdt/wdt.f", "rtl/wdt/check.f"]

BENCHES = [
    dict(name="wdt_directed", toplevel="overseer_wdt", test_module="test_wdt",
         file_lists=WDT_LISTS, seed=6101, timeout_s=300),
    dict(name="wdt_sweep", toplevel="overseer_wdt", test_module="test_wdt_sweep",
         file_lists=WDT_LISTS, seed=6102, timeout_s=300),
    dict(name="wdt_clock_monitor", toplevel="overseer_wdt", test_module="test_wdt_clock",
         file_lists=WDT_LISTS, seed=6103, timeout_s=300),
    dict(name="wdt_reset", toplevel="overseer_wdt", test_module="test_wdt_reset",
         file_lists=WDT_LISTS, seed=6104, timeout_s=300),
    dict(name="wdt_handover", toplevel="overseer_wdt", test_module="test_wdt_handover",
         file_lists=WDT_LISTS, seed=6105, timeout_s=300),
]
