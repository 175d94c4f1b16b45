// uart_rx_state_probe: the receiver states that the uart_rx proof names,
// bound into uart_rx so that the harness reads them by name and not by
// their encoding.
module uart_rx_state_probe (
    input logic idle,
    input logic start,
    input logic data,
    input logic stop,
    input logic rearm
);
endmodule

bind uart_rx uart_rx_state_probe u_state_probe (
    .idle (state_q == RX_IDLE),
    .start(state_q == RX_START),
    .data (state_q == RX_DATA),
    .stop (state_q == RX_STOP),
    .rearm(state_q == RX_REARM)
);
