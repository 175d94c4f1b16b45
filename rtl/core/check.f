# core checkers and their bind files
rtl/core/check/phase_gen_checker.sv
rtl/core/check/decoder_checker.sv
rtl/core/check/alu_checker.sv
rtl/core/check/regfile_checker.sv
rtl/core/check/pc_stack_checker.sv
rtl/core/check/irq_ctrl_checker.sv
rtl/core/check/run_ctrl_checker.sv
rtl/core/check/core_ports_checker.sv
rtl/core/check/seq_core_checker.sv
rtl/core/check/ram_init_checker.sv
rtl/core/check/ram_parity_checker.sv
rtl/core/check/breakpoint_checker.sv
rtl/core/check/core_binds.sv
