// frame_rx_state_probe: the frame states that the frame_rx proof names,
// bound into frame_rx so that the harness reads them by name and not by
// their encoding.
module frame_rx_state_probe (
    input logic hunt,
    input logic in_frame_crc_open,  // CMD..CRC_HI: the CRC unit still takes or awaits bytes
    input logic crc_lo
);
endmodule

bind frame_rx frame_rx_state_probe u_state_probe (
    .hunt             (state == RX_HUNT),
    .in_frame_crc_open(state inside {RX_COMMAND, RX_SEQUENCE, RX_LENGTH, RX_PAYLOAD, RX_CRC_HI}),
    .crc_lo           (state == RX_CRC_LO)
);
