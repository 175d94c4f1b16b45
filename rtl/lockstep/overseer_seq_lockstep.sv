// overseer_seq_lockstep: two overseer_seq_top copies in lockstep, the shadow
// DELAY clocks behind the master on the same synchronized inputs, every output
// compared by lockstep_cmp in five groups. Only the master drives the pins.
module overseer_seq_lockstep
  import overseer_pkg::*;
  import reg_port_pkg::*;
  import lockstep_pkg::*;
  import seq_lockstep_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 2,   // passed to both copies
    parameter int unsigned BAUD_DIV  = 20,  // passed to both copies
    parameter int unsigned DELAY     = 2    // shadow lag and comparator delay, 1..15
) (
    input  logic                         clk,
    input  logic                         rst_n,             // asynchronous, active low
    input  logic                         boot_halt,         // asynchronous strap
    // Program memory bus
    output logic [          PcWidth-1:0] rom_addr,
    input  logic [        InsnWidth-1:0] rom_data,
    output logic                         rom_re,
    output logic                         rom_we,
    output logic [        InsnWidth-1:0] rom_wdata,
    // UART maintenance port
    input  logic                         uart_rxd,
    output logic                         uart_txd,
    // Interrupt requests, asynchronous, rising edge
    input  logic [         IrqCount-1:0] irq,
    // MMIO registers 22..31
    output logic [      MmioCount*8-1:0] mmio_value,
    output logic [        MmioCount-1:0] mmio_write_event,
    output logic [        MmioCount-1:0] mmio_read_event,
    // Field-side write port, synchronous to clk
    input  logic [                  4:0] field_wr_addr,
    input  logic [                  7:0] field_wr_data,
    input  logic                         field_wr_strobe,
    output logic                         field_wr_lost,
    // Core status
    output logic                         core_running,
    output logic                         core_halted,
    output logic                         core_faulted,
    output logic [   FaultCodeWidth-1:0] fault_code,
    // Comparator register port and errors
    input  logic [LockstepAddrWidth-1:0] reg_addr,
    input  logic [     RegDataWidth-1:0] reg_wdata,
    input  logic                         reg_write,
    input  logic                         reg_read,
    output logic [     RegDataWidth-1:0] reg_rdata,
    output logic                         lockstep_error,
    output logic                         selftest_error
);

  if (DELAY < 1 || DELAY > DelayMax) begin : g_bad_delay
    $error("DELAY must be 1..%0d", DelayMax);
  end
  if ($bits(seq_outputs_t) != total_width(SeqGroupWidths, SeqGroups)) begin : g_bad_groups
    $error("the compare groups do not cover the sequencer's outputs");
  end

  // ---------------------------------------------------------------------------
  // Shared input stage: each asynchronous input is synchronized once, so that
  // both copies see one sequence of values.
  // ---------------------------------------------------------------------------
  logic                               pair_rst;
  logic                               pair_rst_n;
  logic         [          DELAY-1:0] shadow_release_q;
  logic                               shadow_rst_n;
  logic         [AsyncInputWidth-1:0] async_sync;
  seq_inputs_t                        master_in;
  seq_inputs_t                        shadow_in;
  seq_outputs_t                       master_out;
  seq_outputs_t                       shadow_out;

  reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (pair_rst)
  );

  assign pair_rst_n = !pair_rst;

  sync_2ff #(
      .WIDTH      (AsyncInputWidth),
      .RESET_VALUE(AsyncInputResetValue)
  ) u_input_sync (
      .clk     (clk),
      .rst     (pair_rst),
      .async_in({boot_halt, uart_rxd, irq}),
      .sync_out(async_sync)
  );

  assign master_in.boot_halt       = async_sync[AsyncInputWidth-1];
  assign master_in.uart_rxd        = async_sync[AsyncInputWidth-2];
  assign master_in.irq             = async_sync[IrqCount-1:0];
  assign master_in.field_wr_addr   = field_wr_addr;
  assign master_in.field_wr_data   = field_wr_data;
  assign master_in.field_wr_strobe = field_wr_strobe;
  assign master_in.rom_data        = rom_data;

  // The memory answers the master's address; DELAY clocks later that word is
  // what the shadow's own address reads.
  lockstep_delay #(
      .WIDTH($bits(seq_inputs_t)),
      .DELAY(DELAY)
  ) u_shadow_input_delay (
      .clk     (clk),
      .data_in (master_in),
      .data_out(shadow_in)
  );

  // The shadow's reset asserts with the master's, so that the shadow never
  // runs from an unknown state, and releases exactly DELAY clocks after it:
  // a shift register of the release, cleared by the pair's reset.
  always_ff @(posedge clk) begin
    if (pair_rst) begin
      shadow_release_q <= '0;
    end else begin
      shadow_release_q[0] <= 1'b1;
      for (int unsigned i = 1; i < DELAY; i++) begin
        shadow_release_q[i] <= shadow_release_q[i-1];
      end
    end
  end

  assign shadow_rst_n = pair_rst_n && shadow_release_q[DELAY-1];

  // ---------------------------------------------------------------------------
  // The two copies, kept apart in synthesis
  // ---------------------------------------------------------------------------
  (* keep_hierarchy *)
  overseer_seq_top #(
      .RAM_BANKS(RAM_BANKS),
      .BAUD_DIV (BAUD_DIV)
  ) u_master (
      .clk             (clk),
      .rst_n           (pair_rst_n),
      .boot_halt       (master_in.boot_halt),
      .rom_addr        (master_out.rom_addr),
      .rom_data        (master_in.rom_data),
      .rom_re          (master_out.rom_re),
      .rom_we          (master_out.rom_we),
      .rom_wdata       (master_out.rom_wdata),
      .uart_rxd        (master_in.uart_rxd),
      .uart_txd        (master_out.uart_txd),
      .irq             (master_in.irq),
      .mmio_value      (master_out.mmio_value),
      .mmio_write_event(master_out.mmio_write_event),
      .mmio_read_event (master_out.mmio_read_event),
      .field_wr_addr   (master_in.field_wr_addr),
      .field_wr_data   (master_in.field_wr_data),
      .field_wr_strobe (master_in.field_wr_strobe),
      .field_wr_lost   (master_out.field_wr_lost),
      .core_running    (master_out.core_running),
      .core_halted     (master_out.core_halted),
      .core_faulted    (master_out.core_faulted),
      .fault_code      (master_out.fault_code)
  );

  (* keep_hierarchy *)
  overseer_seq_top #(
      .RAM_BANKS(RAM_BANKS),
      .BAUD_DIV (BAUD_DIV)
  ) u_shadow (
      .clk             (clk),
      .rst_n           (shadow_rst_n),
      .boot_halt       (shadow_in.boot_halt),
      .rom_addr        (shadow_out.rom_addr),
      .rom_data        (shadow_in.rom_data),
      .rom_re          (shadow_out.rom_re),
      .rom_we          (shadow_out.rom_we),
      .rom_wdata       (shadow_out.rom_wdata),
      .uart_rxd        (shadow_in.uart_rxd),
      .uart_txd        (shadow_out.uart_txd),
      .irq             (shadow_in.irq),
      .mmio_value      (shadow_out.mmio_value),
      .mmio_write_event(shadow_out.mmio_write_event),
      .mmio_read_event (shadow_out.mmio_read_event),
      .field_wr_addr   (shadow_in.field_wr_addr),
      .field_wr_data   (shadow_in.field_wr_data),
      .field_wr_strobe (shadow_in.field_wr_strobe),
      .field_wr_lost   (shadow_out.field_wr_lost),
      .core_running    (shadow_out.core_running),
      .core_halted     (shadow_out.core_halted),
      .core_faulted    (shadow_out.core_faulted),
      .fault_code      (shadow_out.fault_code)
  );

  // ---------------------------------------------------------------------------
  // Comparator: its own reset and the master's are the master's reset input,
  // the shadow's is the shadow's, so all three leave reset as the copies do.
  // ---------------------------------------------------------------------------
  lockstep_cmp #(
      .GROUPS      (SeqGroups),
      .GROUP_WIDTHS(SeqGroupWidths),
      .DELAY       (DELAY)
  ) u_cmp (
      .clk           (clk),
      .rst_n         (pair_rst_n),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_write     (reg_write),
      .reg_read      (reg_read),
      .reg_rdata     (reg_rdata),
      .master_rst_n  (pair_rst_n),
      .shadow_rst_n  (shadow_rst_n),
      .master_data   (master_out),
      .shadow_data   (shadow_out),
      .lockstep_error(lockstep_error),
      .selftest_error(selftest_error)
  );

  // ---------------------------------------------------------------------------
  // Pins: the master only
  // ---------------------------------------------------------------------------
  assign rom_addr         = master_out.rom_addr;
  assign rom_re           = master_out.rom_re;
  assign rom_we           = master_out.rom_we;
  assign rom_wdata        = master_out.rom_wdata;
  assign uart_txd         = master_out.uart_txd;
  assign mmio_value       = master_out.mmio_value;
  assign mmio_write_event = master_out.mmio_write_event;
  assign mmio_read_event  = master_out.mmio_read_event;
  assign field_wr_lost    = master_out.field_wr_lost;
  assign core_running     = master_out.core_running;
  assign core_halted      = master_out.core_halted;
  assign core_faulted     = master_out.core_faulted;
  assign fault_code       = master_out.fault_code;

endmodule
