"""System benches: the sequencer and mmio_bridge (tb_seq_bridge) with overseer_wdt in
tb_system, running short programs that configure and service the watchdog; and the same
with overseer_safe_out beside the watchdog (SAFE_OUT): the sequencer drives the outputs
through the bridge and the watchdog's trip forces the safe state."""

# The harness shared by every system bench (tests/icap_system names them too).
HARNESS_SOURCES = ["tests/tb/tb_overseer_seq.sv", "tests/system/tb_seq_bridge.sv"]
SYSTEM_LISTS = ["rtl/overseer_seq.f", "rtl/overseer_seq_check.f",
                "rtl/mmio_bridge/mmio_bridge.f", "rtl/mmio_bridge/check.f",
                "rtl/wdt/wdt.f", "rtl/wdt/check.f"]
SAFE_SYSTEM_LISTS = SYSTEM_LISTS + ["rtl/safe_out/safe_out.f", "rtl/safe_out/check.f"]

BENCHES = [
    dict(name="system_wdt", toplevel="tb_system", test_module="test_system_wdt",
         sources=HARNESS_SOURCES + ["tests/system/tb_system.sv"], file_lists=SYSTEM_LISTS,
         parameters={"SAFE_OUT": 0}, seed=6301, timeout_s=600),
    dict(name="system_safe_out", toplevel="tb_system", test_module="test_system_safe",
         sources=HARNESS_SOURCES + ["tests/system/tb_system.sv"],
         file_lists=SAFE_SYSTEM_LISTS, parameters={"SAFE_OUT": 1}, seed=6302,
         timeout_s=600),
]
