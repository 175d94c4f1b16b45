# bridge_seq's state register holds a named state in every clock after the
# first reset clock, at three parameter sets (every input free, PDR): the
# proof behind the coverage exclusion of the state case's default arm.
# Run from this directory: sby -f bridge_state.sby
[tasks]
default
t3r1
t1r15

[options]
mode prove

[engines]
abc pdr

[script]
default: read_slang --top bridge_seq_top mmio_bridge_pkg.sv bridge_mmio_if.sv bridge_bus_if.sv bridge_seq.sv bridge_seq_state_props.sv bridge_seq_state_bind.sv bridge_seq_top.sv
t3r1: read_slang --top bridge_seq_top -G TARGETS=3 -G RETRY_LIMIT=1 mmio_bridge_pkg.sv bridge_mmio_if.sv bridge_bus_if.sv bridge_seq.sv bridge_seq_state_props.sv bridge_seq_state_bind.sv bridge_seq_top.sv
t1r15: read_slang --top bridge_seq_top -G TARGETS=1 -G RETRY_LIMIT=15 mmio_bridge_pkg.sv bridge_mmio_if.sv bridge_bus_if.sv bridge_seq.sv bridge_seq_state_props.sv bridge_seq_state_bind.sv bridge_seq_top.sv
prep -top bridge_seq_top

[files]
../../rtl/mmio_bridge/mmio_bridge_pkg.sv
../../rtl/mmio_bridge/bridge_mmio_if.sv
../../rtl/mmio_bridge/bridge_bus_if.sv
../../rtl/mmio_bridge/bridge_seq.sv
bridge_seq_state_props.sv
bridge_seq_state_bind.sv
bridge_seq_top.sv
