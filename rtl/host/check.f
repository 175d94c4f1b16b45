# host checkers and their bind files
rtl/host/check/crc16_checker.sv
rtl/host/check/frame_rx_checker.sv
rtl/host/check/frame_tx_checker.sv
rtl/host/check/prog_mem_port_checker.sv
rtl/host/check/host_binds_frame.sv
rtl/host/check/cmd_exec_checker.sv
rtl/host/check/host_binds_cmd.sv
rtl/host/check/host_init_checker.sv
rtl/host/check/host_binds_top.sv
rtl/host/check/host_reset_sync_binds.sv
