rtl/pkg/overseer_pkg.sv
rtl/if/baud_tick_if.sv
rtl/if/byte_stream_if.sv
rtl/if/uart_rx_if.sv
rtl/if/cmd_if.sv
rtl/if/rsp_if.sv
rtl/if/dbg_if.sv
rtl/if/prog_mem_if.sv
rtl/if/mmio_cpu_if.sv
rtl/if/mmio_host_if.sv
rtl/if/mmio_field_if.sv
rtl/lib/sync_2ff.sv
rtl/lib/reset_sync.sv
rtl/lib/ram_1r1w_flop.sv
-f rtl/uart/uart.f
-f rtl/host/host.f
-f rtl/mmio/mmio.f
-f rtl/core/core.f
rtl/top/overseer_seq_top.sv
