# mmio_bridge sources, repository-relative; one file a line
rtl/lib/reset_sync.sv
rtl/mmio_bridge/mmio_bridge_pkg.sv
rtl/mmio_bridge/bridge_mmio_if.sv
rtl/mmio_bridge/bridge_bus_if.sv
rtl/mmio_bridge/bridge_seq.sv
rtl/mmio_bridge/bridge_fanout.sv
rtl/mmio_bridge/mmio_bridge.sv
