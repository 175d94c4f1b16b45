# frame_rx with free beats: ACK only with the CRC computed over the frame.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top frame_rx_formal -f rtl/overseer_seq.f formal/common/formal_reset.sv formal/frame_rx/frame_rx_state_probe.sv formal/frame_rx/frame_rx_formal.sv
prep -top frame_rx_formal

[files]
rtl ../../rtl
formal/frame_rx/frame_rx_formal.sv frame_rx_formal.sv
formal/frame_rx/frame_rx_state_probe.sv frame_rx_state_probe.sv
formal/common/formal_reset.sv ../common/formal_reset.sv
