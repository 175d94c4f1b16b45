bind bridge_seq bridge_seq_state_props u_state_props (
    .clk    (clk),
    .rst    (rst),
    .state_q(state_q)
);
