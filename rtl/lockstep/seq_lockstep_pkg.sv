// seq_lockstep_pkg: the compare groups of overseer_seq_lockstep and the
// layout of one sequencer copy's outputs and (synchronized) inputs.
package seq_lockstep_pkg;
  import overseer_pkg::*;
  import lockstep_pkg::*;

  localparam int unsigned SeqGroups = 5;
  localparam int unsigned GroupRomBus = 0;
  localparam int unsigned GroupUart = 1;
  localparam int unsigned GroupMmioValue = 2;
  localparam int unsigned GroupMmioEvent = 3;
  localparam int unsigned GroupStatus = 4;

  localparam int unsigned RomBusWidth = PcWidth + 2 + InsnWidth;
  localparam int unsigned UartWidth = 1;
  localparam int unsigned MmioValueWidth = MmioCount * 8;
  localparam int unsigned MmioEventWidth = 2 * MmioCount + 1;
  localparam int unsigned StatusWidth = 3 + FaultCodeWidth;

  localparam group_widths_t SeqGroupWidths = {
    8'd0,
    8'd0,
    8'd0,
    8'(StatusWidth),
    8'(MmioEventWidth),
    8'(MmioValueWidth),
    8'(UartWidth),
    8'(RomBusWidth)
  };

  // Every output of one copy; the packed word is the compared word, group 0
  // (the ROM bus) at the least significant end.
  typedef struct packed {
    logic [FaultCodeWidth-1:0] fault_code;        // status
    logic                      core_faulted;
    logic                      core_halted;
    logic                      core_running;
    logic                      field_wr_lost;     // MMIO events
    logic [MmioCount-1:0]      mmio_read_event;
    logic [MmioCount-1:0]      mmio_write_event;
    logic [MmioCount*8-1:0]    mmio_value;        // MMIO values
    logic                      uart_txd;          // UART
    logic [InsnWidth-1:0]      rom_wdata;         // ROM bus
    logic                      rom_we;
    logic                      rom_re;
    logic [PcWidth-1:0]        rom_addr;
  } seq_outputs_t;

  // Every input of one copy except clock and reset, the asynchronous ones
  // already synchronized by the pair.
  typedef struct packed {
    logic                 boot_halt;
    logic                 uart_rxd;
    logic [IrqCount-1:0]  irq;
    logic [4:0]           field_wr_addr;
    logic [7:0]           field_wr_data;
    logic                 field_wr_strobe;
    logic [InsnWidth-1:0] rom_data;
  } seq_inputs_t;

  localparam int unsigned AsyncInputWidth = 2 + IrqCount;
  // Reset values of the pair's synchronizer: boot_halt 1 (hold the core),
  // uart_rxd 1 (idle line), irq 0.
  localparam logic [AsyncInputWidth-1:0] AsyncInputResetValue = {1'b1, 1'b1, IrqCount'(0)};

endpackage
