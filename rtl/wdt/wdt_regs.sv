// wdt_regs: the register domain (clk) of overseer_wdt. Register file with
// lock, the service key check, start and service events, the clock monitor's
// switch and settings, the latched clk copy of the trip and its cause, and
// the atomic counter readbacks.
module wdt_regs
  import reg_port_pkg::*;
  import wdt_pkg::*;
(
    input logic             clk,
    input logic             rst,        // rst_n only
    input logic             cross_rst,  // rst_n or wdt_rst_n
          reg_port_if.slave port,
          wdt_regs_if.regs  link,
          wdt_mon_if.regs   mon
);

  wdt_config_t                         config_q;
  logic                                lock_q;
  logic                                trip_q;
  logic            [ClkCauseWidth-1:0] cause_q;
  logic            [ RegDataWidth-1:0] count_hi_q;
  wdt_mon_config_t                     mon_config_q;
  logic                                mon_on_q;
  logic            [ RegDataWidth-1:0] mon_count_hi_q;
  logic                                armed_q;
  logic                                bad_key_q;
  wdt_snapshot_t                       snapshot_q;

  logic                                write_ctrl;
  logic                                snapshot_trip_taken;
  logic                                write_key;
  logic                                config_writable;
  logic                                key_active;
  logic                                key_service;
  logic                                key_bad;
  logic                                start_request;
  logic            [ RegDataWidth-1:0] status_byte;
  logic            [ RegDataWidth-1:0] read_mux;

  assign write_ctrl = port.write && (port.addr == RegCtrl);
  assign write_key = port.write && (port.addr == RegKey);
  assign config_writable = port.write && !lock_q;

  // Keys count only while the watchdog domain reports itself running.
  assign key_active = write_key && snapshot_q.enabled && !snapshot_q.tripped && !bad_key_q;
  assign key_service = key_active && !link.event_busy && armed_q && (port.wdata == KeySecond);
  assign key_bad = key_active && (link.event_busy
      || (!armed_q && (port.wdata != KeyFirst))
      || (armed_q && (port.wdata != KeySecond)));
  assign start_request = write_ctrl && port.wdata[CtrlEnableBit] && !snapshot_q.enabled
      && !link.event_busy;

  // The watchdog domain's cause is copied once, from the first snapshot that
  // shows the trip, whatever the clock monitor has set.
  assign snapshot_trip_taken = snapshot_q.tripped && (cause_q[CauseWidth-1:0] == '0);

  // Configuration, lock, the clock monitor and the clk copies of trip and
  // cause: rst_n only.
  always_ff @(posedge clk) begin
    if (rst) begin
      config_q       <= DefaultConfig;
      lock_q         <= 1'b0;
      trip_q         <= 1'b0;
      cause_q        <= '0;
      count_hi_q     <= '0;
      mon_config_q   <= DefaultMonConfig;
      mon_on_q       <= 1'b0;
      mon_count_hi_q <= '0;
    end else begin
      if (config_writable) begin
        unique case (port.addr)
          RegConfig:   config_q.freeze <= port.wdata[ConfigFreezeBit];
          RegPrescale: config_q.prescale <= port.wdata;
          RegClosedLo: config_q.closed_ticks[7:0] <= port.wdata;
          RegClosedHi: config_q.closed_ticks[15:8] <= port.wdata;
          RegOpenLo:   config_q.open_ticks[7:0] <= port.wdata;
          RegOpenHi:   config_q.open_ticks[15:8] <= port.wdata;
          RegWarnLo:   config_q.warn_ticks[7:0] <= port.wdata;
          RegWarnHi:   config_q.warn_ticks[15:8] <= port.wdata;
          RegMonWinLo: mon_config_q.window[7:0] <= port.wdata;
          RegMonWinHi: mon_config_q.window[15:8] <= port.wdata;
          RegMonMinLo: mon_config_q.min_count[7:0] <= port.wdata;
          RegMonMinHi: mon_config_q.min_count[15:8] <= port.wdata;
          RegMonMaxLo: mon_config_q.max_count[7:0] <= port.wdata;
          RegMonMaxHi: mon_config_q.max_count[15:8] <= port.wdata;
          default:     ;
        endcase
      end
      if (write_ctrl && port.wdata[CtrlLockBit]) begin
        lock_q <= 1'b1;
      end
      // Like the watchdog's enable: the strap or a write turns it on, and
      // nothing but rst_n turns it off.
      if (link.strap || (port.write && (port.addr == RegMonCtrl) && port.wdata[MonCtrlOnBit])) begin
        mon_on_q <= 1'b1;
      end
      // Taken from the held snapshot, one clock after it arrives.
      if (snapshot_trip_taken) begin
        trip_q                  <= 1'b1;
        cause_q[CauseWidth-1:0] <= snapshot_q.cause;
      end
      if (mon.clock_fault) begin
        trip_q                 <= 1'b1;
        cause_q[CauseClockBit] <= 1'b1;
      end
      // The high byte comes from the snapshot the low byte was read from.
      if (port.read && (port.addr == RegCountLo)) begin
        count_hi_q <= snapshot_q.count[15:8];
      end
      if (port.read && (port.addr == RegMonCntLo)) begin
        mon_count_hi_q <= mon.last_count[15:8];
      end
    end
  end

  // Key state, bad-key flag and snapshot: flushed by a reset of either domain.
  always_ff @(posedge clk) begin
    if (cross_rst) begin
      armed_q    <= 1'b0;
      bad_key_q  <= 1'b0;
      snapshot_q <= '0;
    end else begin
      if (link.snapshot_valid) begin
        snapshot_q <= link.snapshot;
      end
      if (key_bad) begin
        bad_key_q <= 1'b1;
        armed_q   <= 1'b0;
      end else if (key_service) begin
        armed_q <= 1'b0;
      end else if (key_active) begin
        armed_q <= 1'b1;
      end
    end
  end

  always_comb begin
    status_byte                   = '0;
    status_byte[StatusEnabledBit] = snapshot_q.enabled;
    status_byte[StatusTrippedBit] = trip_q;
    status_byte[StatusBusyBit]    = link.event_busy;
    status_byte[StatusWarnBit]    = snapshot_q.warn;
    status_byte[StatusOpenBit]    = snapshot_q.open_window;
    status_byte[StatusFrozenBit]  = snapshot_q.frozen;
    status_byte[StatusArmedBit]   = armed_q;
    status_byte[StatusLockedBit]  = lock_q;
  end

  always_comb begin
    read_mux = '0;
    unique case (port.addr)
      RegId:       read_mux = WdtId;
      RegCtrl: begin
        read_mux[CtrlEnableBit] = snapshot_q.enabled;
        read_mux[CtrlLockBit]   = lock_q;
      end
      RegConfig:   read_mux[ConfigFreezeBit] = config_q.freeze;
      RegPrescale: read_mux = config_q.prescale;
      RegClosedLo: read_mux = config_q.closed_ticks[7:0];
      RegClosedHi: read_mux = config_q.closed_ticks[15:8];
      RegOpenLo:   read_mux = config_q.open_ticks[7:0];
      RegOpenHi:   read_mux = config_q.open_ticks[15:8];
      RegWarnLo:   read_mux = config_q.warn_ticks[7:0];
      RegWarnHi:   read_mux = config_q.warn_ticks[15:8];
      RegStatus:   read_mux = status_byte;
      RegCause:    read_mux = RegDataWidth'(cause_q);
      RegCountLo:  read_mux = snapshot_q.count[7:0];
      RegCountHi:  read_mux = count_hi_q;
      RegMonCtrl:  read_mux[MonCtrlOnBit] = mon_on_q;
      RegMonWinLo: read_mux = mon_config_q.window[7:0];
      RegMonWinHi: read_mux = mon_config_q.window[15:8];
      RegMonMinLo: read_mux = mon_config_q.min_count[7:0];
      RegMonMinHi: read_mux = mon_config_q.min_count[15:8];
      RegMonMaxLo: read_mux = mon_config_q.max_count[7:0];
      RegMonMaxHi: read_mux = mon_config_q.max_count[15:8];
      RegMonCntLo: read_mux = mon.last_count[7:0];
      RegMonCntHi: read_mux = mon_count_hi_q;
      default:     read_mux = '0;
    endcase
  end

  assign port.rdata = port.read ? read_mux : '0;

  assign link.event_valid = key_service || start_request;
  assign link.event_word = '{kind: key_service ? EventService : EventStart, settings: config_q};
  assign link.bad_key = bad_key_q;
  assign link.trip = trip_q;
  assign mon.on = mon_on_q;
  assign mon.settings = mon_config_q;

endmodule
