// cmd_exec_state_probe, frame_tx_state_probe: the states of cmd_exec and
// frame_tx that the cmd_exec proof names, bound into the units so that the
// harness reads them by name and not by their encoding.
module cmd_exec_state_probe (
    input logic idle,
    input logic check,
    input logic execute,
    input logic step_pulse,
    input logic reg_write_ram,
    input logic prog_write,
    input logic mmio_write,
    input logic header,
    input logic payload
);
endmodule

module frame_tx_state_probe (
    input logic idle,
    input logic sof,
    input logic status,
    input logic sequence_number,
    input logic length,
    input logic payload,
    input logic crc_hi,
    input logic crc_lo,
    input logic drain
);
endmodule

bind cmd_exec cmd_exec_state_probe u_state_probe (
    .idle         (state_q == S_IDLE),
    .check        (state_q == S_CHECK),
    .execute      (state_q == S_EXECUTE),
    .step_pulse   (state_q == S_STEP_PULSE),
    .reg_write_ram(state_q == S_REG_WRITE_RAM),
    .prog_write   (state_q == S_PROG_WRITE),
    .mmio_write   (state_q == S_MMIO_WRITE),
    .header       (state_q == S_HEADER),
    .payload      (state_q == S_PAYLOAD)
);

bind frame_tx frame_tx_state_probe u_state_probe (
    .idle           (state == TX_IDLE),
    .sof            (state == TX_SOF),
    .status         (state == TX_STATUS),
    .sequence_number(state == TX_SEQUENCE),
    .length         (state == TX_LENGTH),
    .payload        (state == TX_PAYLOAD),
    .crc_hi         (state == TX_CRC_HI),
    .crc_lo         (state == TX_CRC_LO),
    .drain          (state == TX_DRAIN)
);
