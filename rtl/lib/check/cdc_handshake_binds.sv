// cdc_handshake_binds: attaches the handshake checker to every cdc_handshake.
bind cdc_handshake cdc_handshake_checker #(
    .WIDTH(WIDTH)
) u_cdc_handshake_checker (
    .src_clk   (src_clk),
    .src_rst   (src_rst),
    .src_valid (src_valid),
    .src_data  (src_data),
    .src_busy  (src_busy),
    .req_q     (req_q),
    .req_to_dst(req_to_dst),
    .ack_sync  (ack_sync),
    .data_q    (data_q),
    .dst_clk   (dst_clk),
    .dst_rst   (dst_rst),
    .req_sync  (req_sync),
    .ack_q     (ack_q),
    .ack_to_src(ack_to_src),
    .dst_valid (dst_valid),
    .dst_data  (dst_data)
);
