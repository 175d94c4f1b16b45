# cmd_exec with frame_tx, free core side: one header per descriptor, error descriptors without effect.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang --top cmd_exec_formal -f rtl/overseer_seq.f formal/common/formal_reset.sv formal/cmd_exec/cmd_exec_state_probe.sv formal/cmd_exec/cmd_exec_formal.sv
prep -top cmd_exec_formal

[files]
rtl ../../rtl
formal/cmd_exec/cmd_exec_formal.sv cmd_exec_formal.sv
formal/cmd_exec/cmd_exec_state_probe.sv cmd_exec_state_probe.sv
formal/common/formal_reset.sv ../common/formal_reset.sv
