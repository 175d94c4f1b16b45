"""System bench: the sequencer, mmio_bridge and overseer_wdt together in tb_system,
running short programs that configure and service the watchdog."""

SYSTEM_LISTS = ["rtl/overseer_seq.f", "rtl/overseer_seq_check.f",
                "rtl/mmio_bridge/mmio_bridge.f", "rtl/mmio_bridge/check.f",
                "rtl/wdt/wdt.f", "rtl/wdt/check.f"]

BENCHES = [
    dict(name="system_wdt", toplevel="tb_system", test_module="test_system_wdt",
         sources=["tests/system/tb_system.sv"], file_lists=SYSTEM_LISTS, seed=6301,
         timeout_s=600),
]

# The same with overseer_safe_out beside the watchdog (tb_system_safe): the sequencer
# drives the outputs through the bridge and the watchdog's trip forces the safe state.
SAFE_SYSTEM_LISTS = SYSTEM_LISTS + ["rtl/safe_out/safe_out.f", "rtl/safe_out/check.f"]
BENCHES += [
    dict(name="system_safe_out", toplevel="tb_system_safe", test_module="test_system_safe",
         sources=["tests/system/tb_system_safe.sv"], file_lists=SAFE_SYSTEM_LISTS,
         seed=6302, timeout_s=600),
]
