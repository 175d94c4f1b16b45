"""Unit benches of mmio_bridge on the sequencer's MMIO registers: all four targets with
the default retry limit, and three targets (BAD_CMD by target) with one retry; and the
bridge's reset falling in the hold window of a command's edges, the MMIO registers and the
targets on another reset, at four and three targets."""

BRIDGE_LISTS = ["rtl/mmio_bridge/mmio_bridge.f", "rtl/mmio_bridge/check.f"]
RESET_SYNC_BINDS = "rtl/mmio_bridge/check/mmio_bridge_reset_sync_binds.sv"
MMIO_SOURCES = ["rtl/pkg/overseer_pkg.sv", "rtl/if/mmio_cpu_if.sv", "rtl/if/mmio_host_if.sv",
                "rtl/if/mmio_field_if.sv", "rtl/mmio/mmio_regs.sv"]
SOURCES = MMIO_SOURCES + ["tests/bridge/tb_mmio_bridge.sv", "tests/bridge/tb_mmio_bridge_binds.sv"]


# The reset-window harness, with the flops its bench deposits into made writable. Its
# deposits change reset_sync's rst_q off the clock edge, as the flop caught in the window
# would in silicon, so the reset_sync checkers' bind file is left out.
WINDOW_SOURCES = MMIO_SOURCES + [
    "tests/bridge/tb_bridge_reset_window.sv", "tests/bridge/reset_window.vlt"]

BENCHES = [
    dict(name="mmio_bridge_t4", toplevel="tb_mmio_bridge", test_module="test_mmio_bridge",
         file_lists=BRIDGE_LISTS, sources=SOURCES,
         parameters={"TARGETS": 4, "RETRY_LIMIT": 3}, seed=6201, timeout_s=300),
    dict(name="mmio_bridge_t3", toplevel="tb_mmio_bridge", test_module="test_mmio_bridge",
         file_lists=BRIDGE_LISTS, sources=SOURCES,
         parameters={"TARGETS": 3, "RETRY_LIMIT": 1}, seed=6202, timeout_s=300),
    dict(name="mmio_bridge_reset_window_t4", toplevel="tb_bridge_reset_window",
         test_module="test_bridge_reset_window", file_lists=BRIDGE_LISTS,
         left_out=[RESET_SYNC_BINDS], sources=WINDOW_SOURCES,
         parameters={"TARGETS": 4, "RETRY_LIMIT": 3}, seed=6203, timeout_s=300),
    dict(name="mmio_bridge_reset_window_t3", toplevel="tb_bridge_reset_window",
         test_module="test_bridge_reset_window", file_lists=BRIDGE_LISTS,
         left_out=[RESET_SYNC_BINDS], sources=WINDOW_SOURCES,
         parameters={"TARGETS": 3, "RETRY_LIMIT": 1}, seed=6204, timeout_s=300),
]
