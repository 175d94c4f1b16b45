// seq_core: the overseer-seq sequencer core. Four clocks an instruction
// (Q1 fetch, Q2 decode, Q3 execute, Q4 writeback), no overlap; the units talk
// through the core_*_if interfaces. Holds the data RAM and the verification
// observation points.
module seq_core
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 2  // data RAM banks of 128 bytes, 1..16
) (
    input logic                             clk,
    input logic                             rst,
    input logic                             boot_halt,  // synchronized strap
    input logic              [IrqCount-1:0] irq,        // synchronized pins
          prog_mem_if.master                fetch,
          mmio_cpu_if.cpu                   mmio,
          dbg_if.core                       dbg
);

  core_phase_if phase_bus ();
  core_decode_if decode_bus ();
  core_alu_if alu_bus ();
  core_state_if state_bus ();
  core_wb_if wb_bus ();
  core_ctrl_if ctrl_bus ();
  core_ram_if ram_bus ();

  phase_gen u_phase_gen (
      .clk      (clk),
      .rst      (rst),
      .phase_bus(phase_bus.gen)
  );

  decoder u_decoder (
      .clk       (clk),
      .rst       (rst),
      .fetch_word(fetch.read_data),
      .ctrl      (ctrl_bus.decoder),
      .dec       (decode_bus.decoder)
  );

  alu u_alu (
      .dec    (decode_bus.unit),
      .alu_bus(alu_bus.alu)
  );

  regfile #(
      .RAM_BANKS(RAM_BANKS)
  ) u_regfile (
      .clk    (clk),
      .rst    (rst),
      .dec    (decode_bus.unit),
      .alu_bus(alu_bus.user),
      .ctrl   (ctrl_bus.regfile),
      .state  (state_bus.regfile),
      .wb     (wb_bus.regfile),
      .ram    (ram_bus.access),
      .mmio   (mmio)
  );

  pc_stack u_pc_stack (
      .clk  (clk),
      .rst  (rst),
      .dec  (decode_bus.unit),
      .ctrl (ctrl_bus.pcstack),
      .state(state_bus.pcstack),
      .wb   (wb_bus.pcstack)
  );

  irq_ctrl u_irq_ctrl (
      .clk  (clk),
      .rst  (rst),
      .irq  (irq),
      .dec  (decode_bus.unit),
      .ctrl (ctrl_bus.irq),
      .state(state_bus.irq),
      .wb   (wb_bus.irq)
  );

  ram_init #(
      .RAM_BANKS(RAM_BANKS)
  ) u_ram_init (
      .clk (clk),
      .rst (rst),
      .ctrl(ctrl_bus.init)
  );

  run_ctrl u_run_ctrl (
      .clk      (clk),
      .rst      (rst),
      .boot_halt(boot_halt),
      .phase_bus(phase_bus.ctrl),
      .ctrl     (ctrl_bus.ctrl),
      .state    (state_bus.ctrl)
  );

  // Data RAM: physical address {bank[3:0], row[6:0]}; banks at or above
  // RAM_BANKS are caught as range faults before they reach the array. Words
  // are {parity, byte}, even parity in bit 8.
  ram_1r1w_flop #(
      .WIDTH     (RamWordWidth),
      .DEPTH     (RAM_BANKS * RamBankRows),
      .ADDR_WIDTH(RamAddrWidth)
  ) u_data_ram (
      .clk         (clk),
      .read_addr   (ram_bus.read_addr),
      .read_data   (ram_bus.read_data),
      .write_enable(ram_bus.write_enable),
      .write_addr  (ram_bus.write_addr),
      .write_data  (ram_bus.write_data)
  );

  core_ports u_core_ports (
      .dbg      (dbg),
      .fetch    (fetch),
      .phase_bus(phase_bus.fetch),
      .ctrl     (ctrl_bus.debug),
      .state    (state_bus.debug),
      .ram      (ram_bus.host)
  );

  // ---------------------------------------------------------------------------
  // Verification observation points (unused by the design). They tap the
  // buses of this module directly: they are not a unit, and the testbenches
  // and seq_core_checker find them here by name.
  // ---------------------------------------------------------------------------
  logic                     obs_retire;
  logic [      PcWidth-1:0] obs_retire_pc;
  logic                     obs_wr_valid;
  logic                     obs_wr_is_ram;
  logic [ RamAddrWidth-1:0] obs_wr_addr;
  logic [    DataWidth-1:0] obs_wr_data;
  logic [      PcWidth-1:0] obs_pc;
  logic [    DataWidth-1:0] obs_w;
  logic [    DataWidth-1:0] obs_status;
  logic [    BankWidth-1:0] obs_bank;
  logic [    DataWidth-1:0] obs_fsr;
  logic [    DataWidth-1:0] obs_intcon;
  logic [StackPtrWidth-1:0] obs_sp;
  logic                     obs_int_en;
  logic [      PcWidth-1:0] obs_intreg;

  assign obs_retire    = ctrl_bus.commit & !ctrl_bus.squash;
  assign obs_retire_pc = state_bus.pc;
  assign obs_wr_valid  = obs_retire & wb_bus.file_write;
  assign obs_wr_is_ram = wb_bus.file_is_ram;
  assign obs_wr_addr   = wb_bus.file_addr;
  assign obs_wr_data   = wb_bus.file_value;
  assign obs_pc        = state_bus.pc;
  assign obs_w         = state_bus.w;
  assign obs_status    = state_bus.status;
  assign obs_bank      = state_bus.bank;
  assign obs_fsr       = state_bus.fsr;
  assign obs_intcon    = state_bus.intcon;
  assign obs_sp        = state_bus.sp;
  assign obs_int_en    = state_bus.int_en;
  assign obs_intreg    = state_bus.intreg;

endmodule
