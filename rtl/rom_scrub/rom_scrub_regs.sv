// rom_scrub_regs: register file of overseer_rom_scrub: range, gap, mode,
// REF with LEARN and LOCK, the results of each pass, STATUS, the latched
// ERROR causes behind crc_error, and the latches for atomic RESULT and
// PASS_COUNT reads.
module rom_scrub_regs
  import reg_port_pkg::*;
  import rom_scrub_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst,
           reg_port_if.slave     port,
           rom_scrub_cfg_if.regs cfg,
           rom_scrub_crc_if.regs crc,
    input  logic                 rom_we,
    input  logic                 core_running,
    output logic                 crc_error,
    output logic                 pass_done
);

  logic                             cont_q;
  logic                             learn_q;
  logic                             lock_q;
  logic                             done_q;
  logic                             modified_q;
  logic [           ErrorWidth-1:0] error_q;
  logic                             crc_error_q;
  logic                             pass_done_q;
  logic [             GapWidth-1:0] gap_q;
  logic [         RomAddrWidth-1:0] start_q;
  logic [         RomAddrWidth-1:0] end_q;
  logic [             CrcWidth-1:0] ref_q;
  logic [             CrcWidth-1:0] result_q;
  logic [CrcWidth-RegDataWidth-1:0] result_hi_q;
  logic [       PassCountWidth-1:0] count_q;
  logic [         RegDataWidth-1:0] count_hi_q;

  logic                             ctrl_write;
  logic                             status_write;
  logic                             error_write;
  logic                             config_write;
  logic                             lock_write;
  logic                             learn_write;
  logic                             learn_now;
  logic                             mismatch;
  logic                             write_locked;
  logic [           ErrorWidth-1:0] error_set;
  logic [           ErrorWidth-1:0] error_clear;
  logic [           ErrorWidth-1:0] error_next;
  logic                             done_clear;
  logic                             modified_clear;
  logic [         RegDataWidth-1:0] ctrl_value;
  logic [         RegDataWidth-1:0] status_value;
  logic [         RegDataWidth-1:0] read_mux;

  assign ctrl_write = port.write && (port.addr == RegCtrl);
  assign status_write = port.write && (port.addr == RegStatus);
  assign error_write = port.write && (port.addr == RegError);
  // Range, gap, mode and REF ignore writes once locked.
  assign config_write = port.write && !lock_q;
  assign lock_write = ctrl_write && port.wdata[CtrlLockBit];
  assign learn_write = ctrl_write && port.wdata[CtrlLearnBit] && !lock_q;

  // End of a pass: a learning pass stores its result, any other compares.
  assign learn_now = crc.end_stage && learn_q;
  assign mismatch = crc.end_stage && !learn_q && (crc.final_crc != ref_q);
  assign write_locked = rom_we && lock_q;

  always_comb begin
    error_set                      = '0;
    error_set[ErrorMismatchBit]    = mismatch;
    error_set[ErrorWriteLockedBit] = write_locked;
  end
  // A locked scrubber's error stays until reset; a cause set at the
  // clearing edge stays set.
  assign error_clear = (error_write && !lock_q) ? port.wdata[ErrorWidth-1:0] : '0;
  assign error_next = (error_q & ~error_clear) | error_set;
  assign done_clear = status_write && port.wdata[StatusDoneBit];
  assign modified_clear = status_write && port.wdata[StatusModifiedBit];

  always_ff @(posedge clk) begin
    if (rst) begin
      cont_q      <= 1'b0;
      learn_q     <= 1'b0;
      lock_q      <= 1'b0;
      done_q      <= 1'b0;
      modified_q  <= 1'b0;
      error_q     <= '0;
      crc_error_q <= 1'b0;
      pass_done_q <= 1'b0;
      gap_q       <= '0;
      start_q     <= DefaultStart;
      end_q       <= DefaultEnd;
      ref_q       <= '0;
      result_q    <= '0;
      result_hi_q <= '0;
      count_q     <= '0;
      count_hi_q  <= '0;
    end else begin
      if (ctrl_write && !lock_q) begin
        cont_q <= port.wdata[CtrlContBit];
      end
      // LOCK drops an armed LEARN at its own edge; a new LEARN in the clock
      // of a result edge is kept for the pass after.
      if (lock_write) begin
        learn_q <= 1'b0;
      end else if (learn_write) begin
        learn_q <= 1'b1;
      end else if (crc.end_stage) begin
        learn_q <= 1'b0;
      end
      lock_q      <= lock_q || lock_write;
      done_q      <= (done_q && !done_clear) || crc.end_stage;
      modified_q  <= (modified_q && !modified_clear) || rom_we;
      error_q     <= error_next;
      crc_error_q <= |error_next;
      pass_done_q <= crc.end_stage;
      if (config_write && (port.addr == RegGapLo)) begin
        gap_q[7:0] <= port.wdata;
      end
      if (config_write && (port.addr == RegGapHi)) begin
        gap_q[15:8] <= port.wdata;
      end
      if (config_write && (port.addr == RegStartLo)) begin
        start_q[7:0] <= port.wdata;
      end
      if (config_write && (port.addr == RegStartHi)) begin
        start_q[RomAddrWidth-1:8] <= port.wdata[RomAddrWidth-9:0];
      end
      if (config_write && (port.addr == RegEndLo)) begin
        end_q[7:0] <= port.wdata;
      end
      if (config_write && (port.addr == RegEndHi)) begin
        end_q[RomAddrWidth-1:8] <= port.wdata[RomAddrWidth-9:0];
      end
      // A learn at a result edge replaces the whole of REF, over a REF byte
      // write in the same clock.
      if (learn_now) begin
        ref_q <= crc.final_crc;
      end else begin
        if (config_write && (port.addr == RegRef0)) begin
          ref_q[7:0] <= port.wdata;
        end
        if (config_write && (port.addr == RegRef1)) begin
          ref_q[15:8] <= port.wdata;
        end
        if (config_write && (port.addr == RegRef2)) begin
          ref_q[23:16] <= port.wdata;
        end
        if (config_write && (port.addr == RegRef3)) begin
          ref_q[31:24] <= port.wdata;
        end
      end
      if (crc.end_stage) begin
        result_q <= crc.final_crc;
        count_q  <= count_q + 1'b1;
      end
      if (port.read && (port.addr == RegResult0)) begin
        result_hi_q <= result_q[CrcWidth-1:RegDataWidth];
      end
      if (port.read && (port.addr == RegCountLo)) begin
        count_hi_q <= count_q[PassCountWidth-1:RegDataWidth];
      end
    end
  end

  always_comb begin
    ctrl_value                  = '0;
    ctrl_value[CtrlContBit]     = cont_q;
    ctrl_value[CtrlLearnBit]    = learn_q;
    ctrl_value[CtrlSelftestBit] = crc.selftest_armed;
    ctrl_value[CtrlLockBit]     = lock_q;
  end

  always_comb begin
    status_value                    = '0;
    status_value[StatusBusyBit]     = cfg.busy_run || crc.end_stage;
    status_value[StatusPausedBit]   = cfg.busy_run && !core_running;
    status_value[StatusGapBit]      = cfg.in_gap;
    status_value[StatusDoneBit]     = done_q;
    status_value[StatusModifiedBit] = modified_q;
    status_value[StatusRangeErrBit] = cfg.range_err;
  end

  always_comb begin
    unique case (port.addr)
      RegId:      read_mux = RomScrubId;
      RegVersion: read_mux = RomScrubVersion;
      RegCtrl:    read_mux = ctrl_value;
      RegStatus:  read_mux = status_value;
      RegError:   read_mux = RegDataWidth'(error_q);
      RegGapLo:   read_mux = gap_q[7:0];
      RegGapHi:   read_mux = gap_q[15:8];
      RegStartLo: read_mux = start_q[7:0];
      RegStartHi: read_mux = RegDataWidth'(start_q[RomAddrWidth-1:8]);
      RegEndLo:   read_mux = end_q[7:0];
      RegEndHi:   read_mux = RegDataWidth'(end_q[RomAddrWidth-1:8]);
      RegRef0:    read_mux = ref_q[7:0];
      RegRef1:    read_mux = ref_q[15:8];
      RegRef2:    read_mux = ref_q[23:16];
      RegRef3:    read_mux = ref_q[31:24];
      RegResult0: read_mux = result_q[7:0];
      RegResult1: read_mux = result_hi_q[7:0];
      RegResult2: read_mux = result_hi_q[15:8];
      RegResult3: read_mux = result_hi_q[23:16];
      RegCountLo: read_mux = count_q[7:0];
      RegCountHi: read_mux = count_hi_q;
      default:    read_mux = '0;
    endcase
  end

  assign port.rdata       = port.read ? read_mux : '0;

  assign cfg.cont         = cont_q;
  assign cfg.single_cmd   = ctrl_write && port.wdata[CtrlSingleBit];
  assign cfg.gap          = gap_q;
  assign cfg.start_addr   = start_q;
  assign cfg.end_addr     = end_q;
  assign cfg.range_err    = (start_q > end_q);

  assign crc.selftest_arm = ctrl_write && port.wdata[CtrlSelftestBit];

  assign crc_error        = crc_error_q;
  assign pass_done        = pass_done_q;

endmodule
