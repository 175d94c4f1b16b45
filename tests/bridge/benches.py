"""Unit benches of mmio_bridge on the sequencer's MMIO registers: all four targets with
the default retry limit, and three targets (BAD_CMD by target) with one retry."""

BRIDGE_LISTS = ["rtl/mmio_bridge/mmio_bridge.f", "rtl/mmio_bridge/check.f"]
SOURCES = ["rtl/pkg/overseer_pkg.sv", "rtl/if/mmio_cpu_if.sv", "rtl/if/mmio_host_if.sv",
           "rtl/if/mmio_field_if.sv", "rtl/mmio/mmio_regs.sv", "tests/bridge/tb_mmio_bridge.sv"]

BENCHES = [
    dict(name="mmio_bridge_t4", toplevel="tb_mmio_bridge", test_module="test_mmio_bridge",
         file_lists=BRIDGE_LISTS, sources=SOURCES,
         parameters={"TARGETS": 4, "RETRY_LIMIT": 3}, seed=6201, timeout_s=300),
    dict(name="mmio_bridge_t3", toplevel="tb_mmio_bridge", test_module="test_mmio_bridge",
         file_lists=BRIDGE_LISTS, sources=SOURCES,
         parameters={"TARGETS": 3, "RETRY_LIMIT": 1}, seed=6202, timeout_s=300),
]
