// tb_scrub_system: system test harness, not a product top. overseer_seq_top fetches through
// overseer_rom_scrub from a 2048 x 14 program memory (asynchronous, or synchronous with one
// clock of latency, chosen at run time by mem_type); mmio_bridge reaches the scrubber as
// target 0 and overseer_safe_out as target 1, whose fault_in[0] is the scrubber's crc_error.
module tb_scrub_system #(
    parameter int unsigned RAM_BANKS = 2,
    parameter int unsigned BAUD_DIV  = 5
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         scrub_rst_n,    // resets the scrubber alone (ANDed with rst_n)
    input  logic         boot_halt,
    input  logic         host_txd,
    output logic         uart_txd,
    // 0: asynchronous; 1: synchronous, address taken at the edge ending a clock with
    // mem_re = 1; 2: synchronous, address taken at every edge
    input  logic [  1:0] mem_type,
    input  logic [  7:0] readback,
    input  logic         fault_in_1,     // the driver's second fault input
    input  logic         monitor_clear,  // clears the fetch monitor's counters
    output logic         crc_error,
    output logic         pass_done,
    output logic [  7:0] out_drive,
    output logic         safe_state,
    output logic         core_running,
    output logic         core_halted,
    output logic         core_faulted,
    // The pins of one clock in one word, so that the bench reads one value a clock.
    output logic [274:0] observed,
    // 1 in a clock whose observed word differs from the previous clock's: the bench lets
    // the simulator run free over clocks that repeat the last one.
    output logic         wake,
    // The core's registers, read by the bench at instruction boundaries.
    output logic [ 80:0] core_view
);

  localparam int unsigned Targets = 2;
  localparam int unsigned MemAsync = 0;
  localparam int unsigned MemSyncOnRead = 1;

  // Sequencer side of the shim.
  logic [       10:0] rom_addr;
  logic               rom_re;
  logic               rom_we;
  logic [       13:0] rom_wdata;
  logic [       13:0] rom_data;
  // Memory side.
  logic [       10:0] mem_addr;
  logic               mem_re;
  logic               mem_we;
  logic [       13:0] mem_wdata;
  logic [       13:0] mem_data;
  // MMIO and the bridge.
  logic [       79:0] mmio_value;
  logic [        9:0] mmio_write_event;
  logic [        4:0] field_wr_addr;
  logic [        7:0] field_wr_data;
  logic               field_wr_strobe;
  logic               field_wr_lost;
  logic [        2:0] fault_code;
  logic [        5:0] tgt_addr;
  logic [        7:0] tgt_wdata;
  logic [Targets-1:0] tgt_write;
  logic [Targets-1:0] tgt_read;
  logic [        7:0] scrub_rdata;
  logic [        7:0] safe_rdata;
  logic [        1:0] fault_in;
  logic               bridge_busy;
  logic               status_lost;

  // Program memory, preloaded and corrupted by cocotb; written by mem_we at the edge
  // ending its clock.
  logic [       13:0] prog_mem         [2048];
  logic [       13:0] sync_read_data;

  always_ff @(posedge clk) begin
    if (mem_we) begin
      prog_mem[mem_addr] <= mem_wdata;
    end
    if (mem_re || mem_type != 2'(MemSyncOnRead)) begin
      sync_read_data <= prog_mem[mem_addr];
    end
  end

  assign mem_data = (mem_type == 2'(MemAsync)) ? prog_mem[mem_addr] : sync_read_data;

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
      .uart_rxd        (host_txd),
      .uart_txd        (uart_txd),
      .irq             (4'b0000),
      .mmio_value      (mmio_value),
      .mmio_write_event(mmio_write_event),
      .mmio_read_event (),
      .field_wr_addr   (field_wr_addr),
      .field_wr_data   (field_wr_data),
      .field_wr_strobe (field_wr_strobe),
      .field_wr_lost   (field_wr_lost),
      .core_running    (core_running),
      .core_halted     (core_halted),
      .core_faulted    (core_faulted),
      .fault_code      (fault_code)
  );

  overseer_rom_scrub u_scrub (
      .clk         (clk),
      .rst_n       (rst_n & scrub_rst_n),
      .reg_addr    (tgt_addr[4:0]),
      .reg_wdata   (tgt_wdata),
      .reg_write   (tgt_write[0]),
      .reg_read    (tgt_read[0]),
      .reg_rdata   (scrub_rdata),
      .rom_addr    (rom_addr),
      .rom_re      (rom_re),
      .rom_we      (rom_we),
      .rom_wdata   (rom_wdata),
      .rom_data    (rom_data),
      .core_running(core_running),
      .mem_addr    (mem_addr),
      .mem_re      (mem_re),
      .mem_we      (mem_we),
      .mem_wdata   (mem_wdata),
      .mem_data    (mem_data),
      .crc_error   (crc_error),
      .pass_done   (pass_done)
  );

  mmio_bridge #(
      .TARGETS(Targets)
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
      .tgt_rdata       ({safe_rdata, scrub_rdata}),
      .bridge_busy     (bridge_busy),
      .status_lost     (status_lost)
  );

  // The scrubber's latched error is the driver's first fault input, with no glue.
  assign fault_in = {fault_in_1, crc_error};

  overseer_safe_out u_safe_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_addr      (tgt_addr[4:0]),
      .reg_wdata     (tgt_wdata),
      .reg_write     (tgt_write[1]),
      .reg_read      (tgt_read[1]),
      .reg_rdata     (safe_rdata),
      .out_drive     (out_drive),
      .readback      (readback),
      .wdt_trip      (1'b0),
      .lockstep_error(1'b0),
      .safe_req_n    (1'b1),
      .fault_in      (fault_in),
      .safe_state    (safe_state)
  );

  // Least significant field first; tests/scrub_system/scrub_system_env.py decodes it.
  assign observed = {
    status_lost,
    bridge_busy,
    mmio_value,
    mmio_write_event,
    u_top.dbg.reset_req,
    u_top.dbg.step_req,
    u_top.dbg.run_req,
    u_top.dbg.halt_req,
    core_faulted,
    u_top.u_core.obs_wr_data,
    u_top.u_core.obs_wr_addr,
    u_top.u_core.obs_wr_is_ram,
    u_top.u_core.obs_wr_valid,
    u_top.u_core.obs_retire_pc,
    u_top.u_core.obs_retire,
    field_wr_lost,
    field_wr_data,
    field_wr_addr,
    field_wr_strobe,
    safe_state,
    out_drive,
    safe_rdata,
    tgt_read[1],
    tgt_write[1],
    scrub_rdata,
    tgt_read[0],
    tgt_write[0],
    tgt_wdata,
    tgt_addr,
    pass_done,
    crc_error,
    rom_data,
    mem_data,
    mem_wdata,
    mem_we,
    mem_re,
    mem_addr,
    core_running,
    rom_wdata,
    rom_we,
    rom_re,
    rom_addr,
    rst_n & scrub_rst_n,
    rst_n
  };

  logic [274:0] observed_q;

  always_ff @(posedge clk) begin
    observed_q <= observed;
  end

  assign wake = observed != observed_q;

  assign core_view = {
    u_top.dbg.halt_cause,
    u_top.dbg.fault_pc,
    fault_code,
    u_top.u_core.obs_intreg,
    u_top.u_core.obs_int_en,
    u_top.u_core.obs_sp,
    u_top.u_core.obs_intcon,
    u_top.u_core.obs_fsr,
    u_top.u_core.obs_bank,
    u_top.u_core.obs_status,
    u_top.u_core.obs_w,
    u_top.u_core.obs_pc
  };

endmodule
