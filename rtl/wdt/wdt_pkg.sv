// wdt_pkg: register map, keys, defaults, the clock monitor's settings and the
// words that cross between the register domain (clk) and the watchdog domain
// (wdt_clk) of overseer_wdt.
package wdt_pkg;

  localparam int unsigned WdtAddrWidth = 5;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned PrescaleWidth = 8;
  localparam int unsigned CauseWidth = 3;  // the watchdog domain's causes
  localparam int unsigned ClkCauseWidth = 4;  // clk copy: those and CLOCK
  localparam int unsigned MonWidth = 16;  // monitor window, band and count

  // Register addresses
  localparam logic [WdtAddrWidth-1:0] RegId = 5'h00;
  localparam logic [WdtAddrWidth-1:0] RegCtrl = 5'h01;
  localparam logic [WdtAddrWidth-1:0] RegConfig = 5'h02;
  localparam logic [WdtAddrWidth-1:0] RegPrescale = 5'h03;
  localparam logic [WdtAddrWidth-1:0] RegClosedLo = 5'h04;
  localparam logic [WdtAddrWidth-1:0] RegClosedHi = 5'h05;
  localparam logic [WdtAddrWidth-1:0] RegOpenLo = 5'h06;
  localparam logic [WdtAddrWidth-1:0] RegOpenHi = 5'h07;
  localparam logic [WdtAddrWidth-1:0] RegWarnLo = 5'h08;
  localparam logic [WdtAddrWidth-1:0] RegWarnHi = 5'h09;
  localparam logic [WdtAddrWidth-1:0] RegKey = 5'h0A;
  localparam logic [WdtAddrWidth-1:0] RegStatus = 5'h0B;
  localparam logic [WdtAddrWidth-1:0] RegCause = 5'h0C;
  localparam logic [WdtAddrWidth-1:0] RegCountLo = 5'h0D;
  localparam logic [WdtAddrWidth-1:0] RegCountHi = 5'h0E;
  localparam logic [WdtAddrWidth-1:0] RegMonCtrl = 5'h0F;
  localparam logic [WdtAddrWidth-1:0] RegMonWinLo = 5'h10;
  localparam logic [WdtAddrWidth-1:0] RegMonWinHi = 5'h11;
  localparam logic [WdtAddrWidth-1:0] RegMonMinLo = 5'h12;
  localparam logic [WdtAddrWidth-1:0] RegMonMinHi = 5'h13;
  localparam logic [WdtAddrWidth-1:0] RegMonMaxLo = 5'h14;
  localparam logic [WdtAddrWidth-1:0] RegMonMaxHi = 5'h15;
  localparam logic [WdtAddrWidth-1:0] RegMonCntLo = 5'h16;
  localparam logic [WdtAddrWidth-1:0] RegMonCntHi = 5'h17;

  localparam logic [7:0] WdtId = 8'h57;
  localparam logic [7:0] KeyFirst = 8'h5A;
  localparam logic [7:0] KeySecond = 8'hA5;

  // Bit positions
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlLockBit = 1;
  localparam int unsigned ConfigFreezeBit = 0;
  localparam int unsigned StatusEnabledBit = 0;
  localparam int unsigned StatusTrippedBit = 1;
  localparam int unsigned StatusBusyBit = 2;
  localparam int unsigned StatusWarnBit = 3;
  localparam int unsigned StatusOpenBit = 4;
  localparam int unsigned StatusFrozenBit = 5;
  localparam int unsigned StatusArmedBit = 6;
  localparam int unsigned StatusLockedBit = 7;
  localparam int unsigned CauseEarlyBit = 0;
  localparam int unsigned CauseLateBit = 1;
  localparam int unsigned CauseBadKeyBit = 2;
  localparam int unsigned CauseClockBit = 3;  // clk copy only: the clock monitor
  localparam int unsigned MonCtrlOnBit = 0;

  // wdt_clk clocks of the reset request after a trip
  localparam int unsigned ResetPulseCycles = 16;
  localparam int unsigned PulseCountWidth = $clog2(ResetPulseCycles + 1);

  typedef enum logic {
    PhaseClosed = 1'b0,
    PhaseOpen   = 1'b1
  } wdt_phase_e;

  typedef enum logic {
    EventStart   = 1'b0,
    EventService = 1'b1
  } wdt_event_kind_e;

  typedef struct packed {
    logic                     freeze;
    logic [PrescaleWidth-1:0] prescale;
    logic [CountWidth-1:0]    closed_ticks;
    logic [CountWidth-1:0]    open_ticks;
    logic [CountWidth-1:0]    warn_ticks;
  } wdt_config_t;

  // Register reset values and the configuration of a strap-enabled watchdog
  localparam wdt_config_t DefaultConfig = '{
      freeze: 1'b0,
      prescale: 8'hFF,
      closed_ticks: 16'd0,
      open_ticks: 16'd1024,
      warn_ticks: 16'd0
  };

  // The clock monitor's settings, in clk clocks and counted wdt_clk edges
  typedef struct packed {
    logic [MonWidth-1:0] window;
    logic [MonWidth-1:0] min_count;
    logic [MonWidth-1:0] max_count;
  } wdt_mon_config_t;

  // Register reset values: a monitor that trips only on a wdt_clk without an
  // edge in 65,535 clocks
  localparam wdt_mon_config_t DefaultMonConfig = '{
      window: 16'd65535,
      min_count: 16'd1,
      max_count: 16'd65535
  };

  // clk -> wdt_clk: a start (CTRL.ENABLE) or a service, with the configuration
  typedef struct packed {
    wdt_event_kind_e kind;
    wdt_config_t     settings;
  } wdt_event_t;

  // wdt_clk -> clk: the watchdog state of one wdt_clk edge
  typedef struct packed {
    logic                  enabled;
    logic                  tripped;
    logic [CauseWidth-1:0] cause;
    logic                  warn;
    logic                  open_window;
    logic                  frozen;
    logic [CountWidth-1:0] count;
  } wdt_snapshot_t;

endpackage
