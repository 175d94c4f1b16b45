# uart_rx with a free line and tick: a short run inside the vote window keeps the bit.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top uart_rx_formal -f rtl/overseer_seq.f formal/common/formal_reset.sv formal/uart_rx/uart_rx_state_probe.sv formal/uart_rx/uart_rx_formal.sv
prep -top uart_rx_formal

[files]
rtl ../../rtl
formal/uart_rx/uart_rx_formal.sv uart_rx_formal.sv
formal/uart_rx/uart_rx_state_probe.sv uart_rx_state_probe.sv
formal/common/formal_reset.sv ../common/formal_reset.sv
