// tb_overseer_seq: top-level test harness. Adds a program memory model on the
// ROM bus and a glitch overlay on the UART receive line; cocotb drives the rest.
// The read timing is a run-time input (plusarg ROM_SYNC_READ, default the parameter), so
// that benches of both timings share one build.
module tb_overseer_seq #(
    parameter int unsigned RAM_BANKS = 2,
    parameter int unsigned BAUD_DIV = 20,
    parameter bit ROM_SYNC_READ = 1'b0  // 1: ROM_DATA one clock after the address
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        boot_halt,
    input  logic        host_txd,          // driven by the UART source model
    input  logic        line_glitch,       // XORed onto the line
    output logic        uart_txd,
    input  logic [ 3:0] irq,
    output logic [79:0] mmio_value,
    output logic [ 9:0] mmio_write_event,
    output logic [ 9:0] mmio_read_event,
    input  logic [ 4:0] field_wr_addr,
    input  logic [ 7:0] field_wr_data,
    input  logic        field_wr_strobe,
    output logic        field_wr_lost,
    output logic        core_running,
    output logic        core_halted,
    output logic        core_faulted,
    output logic [ 2:0] fault_code,
    output logic [10:0] rom_addr,
    output logic        rom_re,
    output logic        rom_we,
    output logic [13:0] rom_wdata,
    output logic [13:0] rom_data
);

  // Program memory: 2048 x 14, written by the strobe, preloaded by cocotb.
  logic [13:0] prog_mem[2048];
  logic [13:0] sync_read_data;

  always_ff @(posedge clk) begin
    if (rom_we) begin
      prog_mem[rom_addr] <= rom_wdata;
    end
    sync_read_data <= prog_mem[rom_addr];
  end

  int unsigned rom_sync_read;

  initial begin
    if (!$value$plusargs("ROM_SYNC_READ=%d", rom_sync_read)) begin
      rom_sync_read = 32'(ROM_SYNC_READ);
    end
  end

  assign rom_data = (rom_sync_read != 0) ? sync_read_data : prog_mem[rom_addr];

  overseer_seq_top #(
      .RAM_BANKS(RAM_BANKS),
      .BAUD_DIV (BAUD_DIV)
  ) u_top (
      .clk             (clk),
      .rst_n           (rst_n),
      .boot_halt       (boot_halt),
      .rom_addr        (rom_addr),
      .rom_data        (rom_data),
      .rom_re          (rom_re),
      .rom_we          (rom_we),
      .rom_wdata       (rom_wdata),
      .uart_rxd        (host_txd ^ line_glitch),
      .uart_txd        (uart_txd),
      .irq             (irq),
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
      .fault_code      (fault_code)
  );

endmodule
