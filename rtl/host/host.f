# host unit sources, repository-relative; one file a line
rtl/host/crc16.sv
rtl/host/frame_rx.sv
rtl/host/cmd_exec.sv
rtl/host/frame_tx.sv
rtl/host/prog_mem_port.sv
