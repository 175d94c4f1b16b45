// uart_binds: attaches the uart checkers to every instance of their units.

bind baud_gen baud_gen_checker #(
    .BAUD_DIV(BAUD_DIV)
) u_baud_gen_checker (
    .clk  (clk),
    .rst  (rst),
    .tick (tick_out.tick),
    .count(count_q)
);

bind uart_rx uart_rx_checker u_uart_rx_checker (
    .clk            (clk),
    .rst            (rst),
    .tick           (baud.tick),
    .line_sync      (line_sync),
    .valid          (rx_out.valid),
    .ready          (rx_out.ready),
    .data           (rx_out.data),
    .framing_error  (rx_out.framing_error),
    .line_break     (rx_out.line_break),
    .overrun        (rx_out.overrun),
    .line_active    (rx_out.line_active),
    .overrun_pending(overrun_pending_q),
    .state_idle     (state_q == RX_IDLE),
    .state_rearm    (state_q == RX_REARM),
    .state_stop     (state_q == RX_STOP),
    .state_known    (state_q inside {RX_IDLE, RX_START, RX_DATA, RX_STOP, RX_REARM}),
    .sample_parked  (sample_idx_q == SampleParked),
    .vote_count     (vote_count_q),
    .start_restart  (start_restart),
    .sample_idx     (sample_idx_q),
    .state_start    (state_q == RX_START),
    .state_data     (state_q == RX_DATA),
    .shift_msb      (shift_q[7])
);

bind uart_tx uart_tx_checker u_uart_tx_checker (
    .clk       (clk),
    .rst       (rst),
    .tick      (baud.tick),
    .valid     (tx_in.valid),
    .ready     (tx_in.ready),
    .data      (tx_in.data),
    .tx_line   (tx_line),
    .state_idle(state_q == TX_IDLE),
    .loaded    (loaded_q)
);
