# core unit sources, repository-relative; one file a line
# interfaces between the core units first
rtl/core/core_phase_if.sv
rtl/core/core_decode_if.sv
rtl/core/core_alu_if.sv
rtl/core/core_state_if.sv
rtl/core/core_wb_if.sv
rtl/core/core_ctrl_if.sv
rtl/core/core_ram_if.sv
rtl/core/phase_gen.sv
rtl/core/decoder.sv
rtl/core/alu.sv
rtl/core/regfile.sv
rtl/core/pc_stack.sv
rtl/core/irq_ctrl.sv
rtl/core/ram_init.sv
rtl/core/run_ctrl.sv
rtl/core/core_ports.sv
rtl/core/seq_core.sv
