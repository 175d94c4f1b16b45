// tb_seq_bridge: the part every system harness shares, not a product top. The
// sequencer's harness (with its program memory, preloaded by cocotb) and mmio_bridge
// on its MMIO registers and field port; the bridge's target ports go out.
module tb_seq_bridge #(
    parameter int unsigned RAM_BANKS = 2,
    parameter int unsigned BAUD_DIV  = 20,
    parameter int unsigned TARGETS   = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 boot_halt,
    input  logic                 host_txd,
    output logic                 uart_txd,
    input  logic [          3:0] irq,
    output logic [         79:0] mmio_value,
    output logic                 core_halted,
    output logic                 core_faulted,
    output logic [          5:0] tgt_addr,
    output logic [          7:0] tgt_wdata,
    output logic [  TARGETS-1:0] tgt_write,
    output logic [  TARGETS-1:0] tgt_read,
    input  logic [8*TARGETS-1:0] tgt_rdata
);

  logic [9:0] mmio_write_event;
  logic [4:0] field_wr_addr;
  logic [7:0] field_wr_data;
  logic       field_wr_strobe;
  logic       field_wr_lost;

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
      .irq             (irq),
      .mmio_value      (mmio_value),
      .mmio_write_event(mmio_write_event),
      .mmio_read_event (),
      .field_wr_addr   (field_wr_addr),
      .field_wr_data   (field_wr_data),
      .field_wr_strobe (field_wr_strobe),
      .field_wr_lost   (field_wr_lost),
      .core_running    (),
      .core_halted     (core_halted),
      .core_faulted    (core_faulted),
      .fault_code      (),
      .rom_addr        (),
      .rom_re          (),
      .rom_we          (),
      .rom_wdata       (),
      .rom_data        ()
  );

  mmio_bridge #(
      .TARGETS(TARGETS)
  ) u_bridge (
      .clk             (clk),
      .rst_n           (rst_n),
      .mmio_value      (mmio_value),
      .mmio_write_event(mmio_write_event),
      .field_wr_addr   (field_wr_addr),
      .field_wr_data   (field_wr_data),
      .field_wr_strobe (field_wr_strobe),
      .field_wr_lost   (field_wr_lost),
      .tgt_addr        (tgt_addr),
      .tgt_wdata       (tgt_wdata),
      .tgt_write       (tgt_write),
      .tgt_read        (tgt_read),
      .tgt_rdata       (tgt_rdata),
      .bridge_busy     (),
      .status_lost     ()
  );

endmodule
