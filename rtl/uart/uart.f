# uart unit sources, repository-relative; one file a line
rtl/uart/baud_gen.sv
rtl/uart/uart_rx.sv
rtl/uart/uart_tx.sv
