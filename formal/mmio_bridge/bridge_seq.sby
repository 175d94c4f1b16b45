# The bridge's command properties on bridge_seq with every input free after
# reset: bounded busy time, strobes, retries and the status byte (PDR).
# Run from this directory: sby -f bridge_seq.sby
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bridge_seq_top mmio_bridge_pkg.sv bridge_mmio_if.sv bridge_bus_if.sv bridge_seq.sv bridge_seq_ref.sv bridge_seq_props.sv bridge_seq_props_bind.sv bridge_seq_top.sv
prep -top bridge_seq_top

[files]
../../rtl/mmio_bridge/mmio_bridge_pkg.sv
../../rtl/mmio_bridge/bridge_mmio_if.sv
../../rtl/mmio_bridge/bridge_bus_if.sv
../../rtl/mmio_bridge/bridge_seq.sv
../../rtl/mmio_bridge/check/bridge_seq_ref.sv
bridge_seq_props.sv
bridge_seq_props_bind.sv
bridge_seq_top.sv
