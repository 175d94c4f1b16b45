// tb_icap_system: system test harness, not a product top. The sequencer's
// harness (with its program memory), mmio_bridge on its MMIO registers, and
// overseer_icap on the bridge's target 0, its irq outputs on the irq pins.
module tb_icap_system #(
    parameter int unsigned RAM_BANKS = 2,
    parameter int unsigned BAUD_DIV  = 20,
    parameter int unsigned CHANNELS  = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                boot_halt,
    input  logic                host_txd,
    output logic                uart_txd,
    input  logic [CHANNELS-1:0] cap_in,
    output logic [CHANNELS-1:0] irq,
    output logic [         5:0] icap_addr,
    output logic [         7:0] icap_wdata,
    output logic                icap_write,
    output logic                icap_read,
    output logic [         7:0] icap_rdata,
    output logic                core_halted,
    output logic                core_faulted
);

  localparam int unsigned IrqPins = 4;

  logic [79:0] mmio_value;
  logic [ 9:0] mmio_write_event;
  logic [ 9:0] mmio_read_event;
  logic [ 4:0] field_wr_addr;
  logic [ 7:0] field_wr_data;
  logic        field_wr_strobe;
  logic        field_wr_lost;
  logic        core_running;
  logic [ 2:0] fault_code;
  logic [10:0] rom_addr;
  logic        rom_re;
  logic        rom_we;
  logic [13:0] rom_wdata;
  logic [13:0] rom_data;
  logic        bridge_busy;
  logic        status_lost;

  // The sequencer with its program memory model (preloaded by cocotb).
  tb_overseer_seq #(
      .RAM_BANKS(RAM_BANKS),
      .BAUD_DIV (BAUD_DIV)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .boot_halt       (boot_halt),
      .host_txd        (host_txd),
      .line_glitch     (1'b0),
      .uart_txd        (uart_txd),
      .irq             (IrqPins'(irq)),
      .mmio_value      (mmio_value),
      .mmio_write_event(mmio_write_event),
      .mmio_read_event (mmio_read_event),
      .field_wr_addr   (field_wr_addr),
      .field_wr_data   (field_wr_data),
      .field_wr_strobe (field_wr_strobe),
      .field_wr_lost   (field_wr_lost),
      .core_running    (core_running),
      .core_halted     (core_halted),
      .core_faulted    (core_faulted),
      .fault_code      (fault_code),
      .rom_addr        (rom_addr),
      .rom_re          (rom_re),
      .rom_we          (rom_we),
      .rom_wdata       (rom_wdata),
      .rom_data        (rom_data)
  );

  mmio_bridge #(
      .TARGETS(1)
  ) u_bridge (
      .clk             (clk),
      .rst_n           (rst_n),
      .mmio_value      (mmio_value),
      .mmio_write_event(mmio_write_event),
      .field_wr_addr   (field_wr_addr),
      .field_wr_data   (field_wr_data),
      .field_wr_strobe (field_wr_strobe),
      .field_wr_lost   (field_wr_lost),
      .tgt_addr        (icap_addr),
      .tgt_wdata       (icap_wdata),
      .tgt_write       (icap_write),
      .tgt_read        (icap_read),
      .tgt_rdata       (icap_rdata),
      .bridge_busy     (bridge_busy),
      .status_lost     (status_lost)
  );

  overseer_icap #(
      .CHANNELS(CHANNELS)
  ) u_icap (
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_addr (icap_addr),
      .reg_wdata(icap_wdata),
      .reg_write(icap_write),
      .reg_read (icap_read),
      .reg_rdata(icap_rdata),
      .cap_in   (cap_in),
      .irq      (irq)
  );

endmodule
