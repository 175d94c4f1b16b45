# mmio_bridge checkers and their bind files
-f rtl/lib/reset_sync_check.f
rtl/mmio_bridge/check/bridge_seq_ref.sv
rtl/mmio_bridge/check/bridge_seq_checker.sv
rtl/mmio_bridge/check/mmio_bridge_checker.sv
rtl/mmio_bridge/check/mmio_bridge_binds.sv
rtl/mmio_bridge/check/mmio_bridge_reset_sync_binds.sv
