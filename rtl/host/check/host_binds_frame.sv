// host_binds_frame: attaches the checkers of crc16, frame_rx, frame_tx and
// prog_mem_port to every instance of those units.
bind crc16 crc16_checker u_crc16_checker (
    .clk    (clk),
    .rst    (rst),
    .clear  (clear),
    .enable (enable),
    .data_in(data_in),
    .crc_out(crc_out)
);

bind frame_rx frame_rx_checker u_frame_rx_checker (
    .clk                (clk),
    .rst                (rst),
    .tick               (baud.tick),
    .rx_valid           (rx_in.valid),
    .rx_ready           (rx_in.ready),
    .rx_framing_error   (rx_in.framing_error),
    .rx_line_break      (rx_in.line_break),
    .rx_line_active     (rx_in.line_active),
    .cmd_valid          (cmd_out.valid),
    .cmd_error          (cmd_out.error),
    .cmd_command        (cmd_out.command),
    .cmd_sequence_number(cmd_out.sequence_number),
    .cmd_length         (cmd_out.length),
    .cmd_crc            (cmd_out.crc),
    .crc_value          (crc_value),
    .state_payload      (state == RX_PAYLOAD),
    .state_crc_lo       (state == RX_CRC_LO),
    .state_discard      (state == RX_DISCARD),
    .in_frame           (in_frame),
    .payload_index      (payload_index),
    .last_index         (last_index),
    .cmd_payload        (cmd_out.payload),
    .payload_hold       (cmd_out.payload_hold)
);

bind frame_tx frame_tx_checker u_frame_tx_checker (
    .clk(clk),
    .rst(rst),
    .hdr_valid(rsp_in.hdr_valid),
    .hdr_ready(rsp_in.hdr_ready),
    .status(rsp_in.status),
    .sequence_number(rsp_in.sequence_number),
    .length(rsp_in.length),
    .byte_valid(rsp_in.byte_valid),
    .byte_ready(rsp_in.byte_ready),
    .byte_data(rsp_in.byte_data),
    .idle(rsp_in.idle),
    .tx_valid(tx_out.valid),
    .tx_ready(tx_out.ready),
    .tx_data(tx_out.data),
    .state_legal    (state inside {TX_IDLE, TX_SOF, TX_STATUS, TX_SEQUENCE, TX_LENGTH, TX_PAYLOAD,
                                   TX_CRC_HI, TX_CRC_LO, TX_DRAIN}),
    .state_drain(state == TX_DRAIN)
);

bind prog_mem_port prog_mem_port_checker u_prog_mem_port_checker (
    .host_owns        (host_owns),
    .core_addr        (core_bus.addr),
    .core_read_enable (core_bus.read_enable),
    .core_write_strobe(core_bus.write_strobe),
    .core_read_data   (core_bus.read_data),
    .host_addr        (host_bus.addr),
    .host_read_enable (host_bus.read_enable),
    .host_write_strobe(host_bus.write_strobe),
    .host_write_data  (host_bus.write_data),
    .host_read_data   (host_bus.read_data),
    .rom_addr         (rom_addr),
    .rom_data         (rom_data),
    .rom_re           (rom_re),
    .rom_we           (rom_we),
    .rom_wdata        (rom_wdata)
);
