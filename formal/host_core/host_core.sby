# cmd_exec with seq_core and prog_mem_port: program memory written and read only while halted.
[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang --top host_core_formal -f rtl/overseer_seq.f formal/common/formal_reset.sv formal/cmd_exec/cmd_exec_state_probe.sv formal/host_core/host_core_formal.sv
prep -top host_core_formal

[files]
rtl ../../rtl
formal/host_core/host_core_formal.sv host_core_formal.sv
formal/cmd_exec/cmd_exec_state_probe.sv ../cmd_exec/cmd_exec_state_probe.sv
formal/common/formal_reset.sv ../common/formal_reset.sv
