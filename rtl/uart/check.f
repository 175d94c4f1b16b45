# uart checkers and their bind files
rtl/uart/check/baud_gen_checker.sv
rtl/uart/check/uart_rx_checker.sv
rtl/uart/check/uart_tx_checker.sv
rtl/uart/check/uart_binds.sv
