// regfile: W, STATUS, BANK and FSR, the data-memory map (RAM, INDF, SFRs,
// MMIO 22..31) with the RAM range and parity checks, the operand read of Q3
// into the operand register, the writeback of Q4, and the RAM ports shared by
// the core, the host and the initialization, with the parity generation.
module regfile
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 2
) (
    input logic                 clk,
    input logic                 rst,
          core_decode_if.unit   dec,
          core_alu_if.user      alu_bus,
          core_ctrl_if.regfile  ctrl,
          core_state_if.regfile state,
          core_wb_if.regfile    wb,
          core_ram_if.access    ram,
          mmio_cpu_if.cpu       mmio
);

  logic [     DataWidth-1:0] w_q;
  logic [     DataWidth-1:0] status_q;
  logic [     BankWidth-1:0] bank_q;
  logic [     DataWidth-1:0] fsr_q;
  // File operand read in Q3 and held for the ALU of Q4: the RAM read port and
  // the MMIO read data belong to others in Q4, and the register splits the RAM
  // read mux from the ALU and writeback (two half-length timing paths). A RAM
  // operand keeps its parity bit beside the byte, checked in Q4.
  logic [  RamWordWidth-1:0] operand_q;
  logic                      parity_inject_q;

  logic                      sfr_space;
  logic [SfrNumberWidth-1:0] sfr_number;
  logic                      target_indf;
  logic                      target_ram;
  logic                      target_mmio;
  logic [  RamAddrWidth-1:0] core_ram_addr;
  logic                      fetch_target_indf;
  logic [  RamAddrWidth-1:0] fetch_ram_addr;
  logic                      ram_bank_valid;
  logic [     DataWidth-1:0] sfr_value;
  logic [     DataWidth-1:0] file_value;
  logic                      write_status;
  logic                      write_fsr;
  logic [     DataWidth-1:0] status_flagged;
  logic [     DataWidth-1:0] status_next;
  logic                      core_ram_write;
  logic                      host_ram_write;
  logic                      host_read_grant;
  logic                      inject_write;
  logic [     DataWidth-1:0] write_byte;
  logic                      write_parity;

  // ---------------------------------------------------------------------------
  // Data memory map: BANK[4] = 0 is RAM {BANK[3:0], f}; BANK[4] = 1 is the
  // SFR file {1, f[3:0]}, where INDF is RAM {BANK[3:1], FSR}.
  // ---------------------------------------------------------------------------
  assign sfr_space = bank_q[BankWidth-1];
  assign sfr_number = {1'b1, dec.sfr_select};
  assign target_indf = sfr_space && (sfr_number == SfrIndf);
  assign target_ram = !sfr_space || target_indf;
  assign target_mmio = sfr_space && (sfr_number >= SfrMmioFirst);

  // The RAM address is formed at the end of Q2 from the word entering the
  // instruction register (BANK and FSR change only at the edge ending Q4), so
  // that the Q3 read starts from a register into the wide read mux.
  assign fetch_target_indf = sfr_space && (dec.fetch_file_addr[SfrSelectWidth-1:0] == SfrIndf[SfrSelectWidth-1:0]);
  assign fetch_ram_addr = fetch_target_indf ?
      {bank_q[RamBankWidth-1:1], fsr_q} : {bank_q[RamBankWidth-1:0], dec.fetch_file_addr};

  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      core_ram_addr <= '0;
    end else if (ctrl.fetch_capture) begin
      core_ram_addr <= fetch_ram_addr;
    end
  end

  if (RAM_BANKS >= RamBanksMax) begin : g_all_banks
    assign ram_bank_valid = 1'b1;
  end else begin : g_some_banks
    assign ram_bank_valid = (core_ram_addr[RamAddrWidth-1:RamRowWidth] < RamBankWidth'(RAM_BANKS));
  end

  assign ctrl.fault_ram_range  = (dec.reads_file | dec.dest_file) & target_ram & !ram_bank_valid;
  // Even parity over the captured word, in Q4, for the instructions that use
  // the byte (MOVWF and CLRF only write it; a squashed slot is a NOP). A range
  // fault reads no RAM and reports itself.
  assign ctrl.fault_ram_parity = dec.reads_file & target_ram & ram_bank_valid & (^operand_q);

  always_comb begin
    unique case (sfr_number)
      SfrStatus: sfr_value = status_q;
      SfrIntcon: sfr_value = state.intcon;
      SfrPcl:    sfr_value = state.pc_plus1[PcLowWidth-1:0];
      SfrPch:    sfr_value = DataWidth'(state.pc_plus1[PcWidth-1-:PcHighWidth]);
      SfrFsr:    sfr_value = fsr_q;
      default:   sfr_value = mmio.read_data;
    endcase
  end

  // The RAM read data is the late arrival: it enters the last mux stage.
  assign file_value = target_ram ? ram.read_data[DataWidth-1:0] : sfr_value;

  always_ff @(posedge clk) begin
    if (rst) begin
      operand_q <= '0;
    end else if (ctrl.exec_capture) begin
      operand_q <= {ram.read_data[DataWidth], file_value};
    end
  end

  // The ALU works in Q4 on the held operand; W and STATUS.C are unchanged
  // until the edge ending Q4.
  assign alu_bus.operand_a = dec.use_literal ? dec.literal : operand_q[DataWidth-1:0];
  assign alu_bus.w         = w_q;
  assign alu_bus.carry_in  = status_q[StatusC];

  // ---------------------------------------------------------------------------
  // Writeback
  // ---------------------------------------------------------------------------
  assign write_status      = dec.dest_file && sfr_space && (sfr_number == SfrStatus);
  assign write_fsr         = dec.dest_file && sfr_space && (sfr_number == SfrFsr);

  always_comb begin
    status_flagged = status_q;
    if (dec.flags_arith) begin
      status_flagged[StatusC]  = alu_bus.carry;
      status_flagged[StatusDc] = alu_bus.digit_carry;
      status_flagged[StatusZ]  = alu_bus.zero;
      status_flagged[StatusN]  = alu_bus.negative;
      status_flagged[StatusOv] = alu_bus.overflow;
      status_flagged[StatusDe] = alu_bus.decimal_error;
    end
    if (dec.flags_zero) begin
      status_flagged[StatusZ] = alu_bus.zero;
    end
    if (dec.flags_carry) begin
      status_flagged[StatusC] = alu_bus.carry;
    end
  end

  // A write to STATUS as the destination wins over the flag update.
  assign status_next = write_status ? (alu_bus.result & StatusWriteMask) : status_flagged;

  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      w_q      <= '0;
      status_q <= '0;
      bank_q   <= '0;
      fsr_q    <= '0;
    end else if (ctrl.commit) begin
      if (dec.dest_w) begin
        w_q <= alu_bus.result;
      end
      status_q <= status_next;
      if (write_fsr) begin
        fsr_q <= alu_bus.result;
      end
      if (dec.is_movlb) begin
        bank_q <= dec.bank_literal;
      end
    end else if (ctrl.reg_write_en) begin
      unique case (ctrl.reg_index)
        DbgRegW:      w_q <= ctrl.reg_wdata;
        DbgRegStatus: status_q <= ctrl.reg_wdata & StatusWriteMask;
        DbgRegBank:   bank_q <= ctrl.reg_wdata[BankWidth-1:0];
        DbgRegFsr:    fsr_q <= ctrl.reg_wdata;
        default:      ;
      endcase
    end
  end

  assign wb.data          = alu_bus.result;
  assign wb.skip          = alu_bus.skip;
  assign wb.write_pcl     = dec.dest_file && sfr_space && (sfr_number == SfrPcl);
  assign wb.write_pch     = dec.dest_file && sfr_space && (sfr_number == SfrPch);
  assign wb.write_intcon  = dec.dest_file && sfr_space && (sfr_number == SfrIntcon);
  assign wb.gie_next      = status_next[StatusGie];
  assign wb.file_write    = dec.dest_file;
  assign wb.file_is_ram   = target_ram;
  assign wb.file_addr     = target_ram ? core_ram_addr : RamAddrWidth'(sfr_number);
  assign wb.file_value    = write_status ? status_next : alu_bus.result;

  assign state.w          = w_q;
  assign state.status     = status_q;
  assign state.bank       = bank_q;
  assign state.fsr        = fsr_q;

  // ---------------------------------------------------------------------------
  // RAM ports: the core reads in Q3 and writes in Q4; the host reads in every
  // other clock and writes only while halted. The initialization after a
  // block reset owns the write port and nothing is granted meanwhile.
  // ---------------------------------------------------------------------------
  assign core_ram_write   = ctrl.commit & dec.dest_file & target_ram;
  assign host_ram_write   = ram.host_write & ctrl.halted & !ctrl.ram_init_busy;
  assign host_read_grant  = ram.host_read & !ctrl.ram_read_phase & !ctrl.ram_init_busy;
  // The read port follows the phase alone (Q3 of a running core is the
  // core's, even in a clock that a core reset abandons).
  assign ram.read_addr    = ctrl.ram_read_phase ? core_ram_addr : ram.host_addr;
  assign ram.write_enable = ctrl.ram_init_busy | core_ram_write | host_ram_write;

  always_comb begin
    if (ctrl.ram_init_busy) begin
      ram.write_addr = ctrl.ram_init_addr;
      write_byte     = '0;
    end else if (ctrl.halted) begin
      ram.write_addr = ram.host_addr;
      write_byte     = ram.host_wdata;
    end else begin
      ram.write_addr = core_ram_addr;
      write_byte     = alu_bus.result;
    end
  end

  // Every writer stores even parity beside the byte; an armed inversion
  // applies to the next core or host write, never to the initialization.
  assign write_parity = (^write_byte) ^ (parity_inject_q & !ctrl.ram_init_busy);
  assign ram.write_data = {write_parity, write_byte};
  assign ram.host_rdata = ram.read_data[DataWidth-1:0];
  assign ram.host_grant = host_read_grant | host_ram_write;
  assign ram.host_parity_error = host_read_grant & (^ram.read_data);

  // The one-shot arm: set or cleared by its debug register (only while
  // halted), cleared by the write it inverts; a faulting instruction writes
  // nothing and leaves it set.
  assign inject_write = ctrl.reg_write_en & (ctrl.reg_index == DbgRegParityInject);

  always_ff @(posedge clk) begin
    if (rst || ctrl.core_reset) begin
      parity_inject_q <= 1'b0;
    end else if (inject_write) begin
      parity_inject_q <= ctrl.reg_wdata[0];
    end else if (core_ram_write || host_ram_write) begin
      parity_inject_q <= 1'b0;
    end
  end

  assign ram.parity_inject = parity_inject_q;

  // ---------------------------------------------------------------------------
  // MMIO 22..31: read strobe in Q3, write strobe in Q4
  // ---------------------------------------------------------------------------
  assign mmio.index        = target_mmio ? MmioIndexWidth'(sfr_number - SfrMmioFirst) : '0;
  assign mmio.read_strobe  = ctrl.exec_capture & dec.reads_file & target_mmio;
  assign mmio.write_strobe = ctrl.commit & dec.dest_file & target_mmio;
  assign mmio.write_data   = alu_bus.result;

endmodule
