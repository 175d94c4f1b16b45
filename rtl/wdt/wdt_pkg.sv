// wdt_pkg: register map, keys, defaults and the words that cross between the
// register domain (clk) and the watchdog domain (wdt_clk) of overseer_wdt.
package wdt_pkg;

  localparam int unsigned WdtAddrWidth = 4;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned PrescaleWidth = 8;
  localparam int unsigned CauseWidth = 3;

  // Register addresses
  localparam logic [WdtAddrWidth-1:0] RegId = 4'h0;
  localparam logic [WdtAddrWidth-1:0] RegCtrl = 4'h1;
  localparam logic [WdtAddrWidth-1:0] RegConfig = 4'h2;
  localparam logic [WdtAddrWidth-1:0] RegPrescale = 4'h3;
  localparam logic [WdtAddrWidth-1:0] RegClosedLo = 4'h4;
  localparam logic [WdtAddrWidth-1:0] RegClosedHi = 4'h5;
  localparam logic [WdtAddrWidth-1:0] RegOpenLo = 4'h6;
  localparam logic [WdtAddrWidth-1:0] RegOpenHi = 4'h7;
  localparam logic [WdtAddrWidth-1:0] RegWarnLo = 4'h8;
  localparam logic [WdtAddrWidth-1:0] RegWarnHi = 4'h9;
  localparam logic [WdtAddrWidth-1:0] RegKey = 4'hA;
  localparam logic [WdtAddrWidth-1:0] RegStatus = 4'hB;
  localparam logic [WdtAddrWidth-1:0] RegCause = 4'hC;
  localparam logic [WdtAddrWidth-1:0] RegCountLo = 4'hD;
  localparam logic [WdtAddrWidth-1:0] RegCountHi = 4'hE;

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
