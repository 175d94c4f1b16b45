// overseer_seq_top: the overseer-seq sequencer with its UART maintenance port.
// Flat pins only; the units talk through the interfaces in rtl/if.
module overseer_seq_top
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 2,  // data RAM banks of 128 bytes, 1..16
    parameter int unsigned BAUD_DIV  = 20  // clocks per 16x tick: 36.864 MHz / (16 x 115200)
) (
    input  logic                      clk,
    input  logic                      rst_n,             // asynchronous, active low
    input  logic                      boot_halt,         // 1: stay halted after reset
    // Program memory bus
    output logic [       PcWidth-1:0] rom_addr,
    input  logic [     InsnWidth-1:0] rom_data,
    output logic                      rom_re,
    output logic                      rom_we,
    output logic [     InsnWidth-1:0] rom_wdata,
    // UART maintenance port
    input  logic                      uart_rxd,
    output logic                      uart_txd,
    // Interrupt requests, asynchronous, rising edge
    input  logic [      IrqCount-1:0] irq,
    // MMIO registers 22..31: value of register 22+i at [8*i +: 8]
    output logic [   MmioCount*8-1:0] mmio_value,
    output logic [     MmioCount-1:0] mmio_write_event,
    output logic [     MmioCount-1:0] mmio_read_event,
    // Field-side write port, synchronous to clk
    input  logic [               4:0] field_wr_addr,
    input  logic [               7:0] field_wr_data,
    input  logic                      field_wr_strobe,
    output logic                      field_wr_lost,
    // Core status
    output logic                      core_running,
    output logic                      core_halted,
    output logic                      core_faulted,
    output logic [FaultCodeWidth-1:0] fault_code
);

  // Parameter legality is checked at elaboration (BAUD_DIV in baud_gen).
  if (RAM_BANKS < 1 || RAM_BANKS > RamBanksMax) begin : g_bad_ram_banks
    $error("RAM_BANKS must be 1..%0d", RamBanksMax);
  end

  // ---------------------------------------------------------------------------
  // Reset and synchronizers
  // ---------------------------------------------------------------------------
  logic                rst;
  logic [IrqCount-1:0] irq_sync;
  logic                boot_halt_sync;

  reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (rst)
  );

  sync_2ff #(
      .WIDTH      (IrqCount),
      .RESET_VALUE('0)
  ) u_irq_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(irq),
      .sync_out(irq_sync)
  );

  // Reset value 1: a strap that has not yet passed the synchronizer holds the core.
  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_boot_halt_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(boot_halt),
      .sync_out(boot_halt_sync)
  );

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  baud_tick_if baud ();
  uart_rx_if rx_bytes ();
  byte_stream_if tx_bytes ();
  cmd_if host_command ();
  rsp_if response ();
  dbg_if dbg ();
  prog_mem_if core_fetch ();
  prog_mem_if host_prog ();
  mmio_cpu_if mmio_cpu ();
  mmio_host_if mmio_host ();
  mmio_field_if mmio_field ();

  // ---------------------------------------------------------------------------
  // Host port: UART, frames, command execution
  // ---------------------------------------------------------------------------
  baud_gen #(
      .BAUD_DIV(BAUD_DIV)
  ) u_baud_gen (
      .clk     (clk),
      .rst     (rst),
      .tick_out(baud)
  );

  uart_rx u_uart_rx (
      .clk    (clk),
      .rst    (rst),
      .rx_line(uart_rxd),
      .baud   (baud),
      .rx_out (rx_bytes)
  );

  frame_rx u_frame_rx (
      .clk    (clk),
      .rst    (rst),
      .baud   (baud),
      .rx_in  (rx_bytes),
      .cmd_out(host_command)
  );

  cmd_exec #(
      .RAM_BANKS(RAM_BANKS)
  ) u_cmd_exec (
      .clk    (clk),
      .rst    (rst),
      .cmd_in (host_command),
      .rsp_out(response),
      .dbg    (dbg),
      .prog   (host_prog),
      .mmio   (mmio_host)
  );

  frame_tx u_frame_tx (
      .clk   (clk),
      .rst   (rst),
      .rsp_in(response),
      .tx_out(tx_bytes)
  );

  uart_tx u_uart_tx (
      .clk    (clk),
      .rst    (rst),
      .baud   (baud),
      .tx_in  (tx_bytes),
      .tx_line(uart_txd)
  );

  // ---------------------------------------------------------------------------
  // Core, program-memory port and MMIO
  // ---------------------------------------------------------------------------
  seq_core #(
      .RAM_BANKS(RAM_BANKS)
  ) u_core (
      .clk      (clk),
      .rst      (rst),
      .boot_halt(boot_halt_sync),
      .irq      (irq_sync),
      .fetch    (core_fetch),
      .mmio     (mmio_cpu),
      .dbg      (dbg)
  );

  // The bus owner follows the core's halted flag, which changes only at an
  // instruction boundary.
  prog_mem_port u_prog_mem_port (
      .host_owns(dbg.halted),
      .core_bus (core_fetch),
      .host_bus (host_prog),
      .rom_addr (rom_addr),
      .rom_data (rom_data),
      .rom_re   (rom_re),
      .rom_we   (rom_we),
      .rom_wdata(rom_wdata)
  );

  mmio_regs u_mmio_regs (
      .clk  (clk),
      .rst  (rst),
      .cpu  (mmio_cpu),
      .host (mmio_host),
      .field(mmio_field)
  );

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  assign mmio_value              = mmio_field.value;
  assign mmio_write_event        = mmio_field.write_event;
  assign mmio_read_event         = mmio_field.read_event;
  assign field_wr_lost           = mmio_field.field_lost;
  assign mmio_field.field_addr   = field_wr_addr;
  assign mmio_field.field_data   = field_wr_data;
  assign mmio_field.field_strobe = field_wr_strobe;

  assign core_running            = dbg.running;
  assign core_halted             = dbg.halted;
  assign core_faulted            = dbg.faulted;
  assign fault_code              = dbg.fault_code;

endmodule
