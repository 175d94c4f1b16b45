// dualch_pkg: widths, register map, field positions, pair states and cause
// bits of overseer_dualch, the dual-channel safety input monitor.
package dualch_pkg;

  localparam int unsigned DualchAddrWidth = 6;
  localparam int unsigned MaxPairs = 4;
  localparam int unsigned PairIndexWidth = $clog2(MaxPairs);
  localparam int unsigned PrescaleWidth = 16;
  localparam int unsigned DebounceWidth = 8;
  localparam int unsigned TimerWidth = 16;  // discrepancy time and button limits, in ticks
  localparam int unsigned ShortCountWidth = 8;
  localparam int unsigned CauseWidth = 3;
  localparam logic [ShortCountWidth-1:0] ShortCountMax = 8'hFF;

  localparam logic [7:0] DualchId = 8'h44;  // "D"
  localparam logic [7:0] DualchVersion = 8'h12;  // release 1.2

  // Global registers
  localparam logic [DualchAddrWidth-1:0] RegId = 6'h00;
  localparam logic [DualchAddrWidth-1:0] RegVersion = 6'h01;
  localparam logic [DualchAddrWidth-1:0] RegPairs = 6'h02;
  localparam logic [DualchAddrWidth-1:0] RegLock = 6'h03;
  localparam logic [DualchAddrWidth-1:0] RegPrescaleLo = 6'h04;
  localparam logic [DualchAddrWidth-1:0] RegPrescaleHi = 6'h05;
  localparam logic [DualchAddrWidth-1:0] RegPending = 6'h06;
  localparam logic [DualchAddrWidth-1:0] RegMask = 6'h07;
  localparam logic [DualchAddrWidth-1:0] RegRelease = 6'h08;
  localparam logic [DualchAddrWidth-1:0] RegFault = 6'h09;
  localparam logic [DualchAddrWidth-1:0] RegLevelA = 6'h0A;
  localparam logic [DualchAddrWidth-1:0] RegLevelB = 6'h0B;
  localparam logic [DualchAddrWidth-1:0] RegLevelBtn = 6'h0C;
  localparam logic [DualchAddrWidth-1:0] RegClear = 6'h0D;

  // Per-pair configuration: CONFIG_p .. RST_MAX_HI_p at RegConfigBase + 8p + offset
  localparam logic [DualchAddrWidth-1:0] RegConfigBase = 6'h10;
  localparam logic [2:0] OffConfig = 3'd0;
  localparam logic [2:0] OffDebounce = 3'd1;
  localparam logic [2:0] OffDiscLo = 3'd2;
  localparam logic [2:0] OffDiscHi = 3'd3;
  localparam logic [2:0] OffRstMinLo = 3'd4;
  localparam logic [2:0] OffRstMinHi = 3'd5;
  localparam logic [2:0] OffRstMaxLo = 3'd6;
  localparam logic [2:0] OffRstMaxHi = 3'd7;

  // Per-pair status: STATE_p, CAUSE_p, SHORT_COUNT_p at RegStatusBase + 4p + offset
  localparam logic [DualchAddrWidth-1:0] RegStatusBase = 6'h30;
  localparam logic [1:0] OffState = 2'd0;
  localparam logic [1:0] OffCause = 2'd1;
  localparam logic [1:0] OffShortCount = 2'd2;

  // LOCK: [0] set by writing 1, cleared only by reset
  localparam int unsigned LockBit = 0;

  // STATE_p fields above the 2-bit state
  localparam int unsigned StateDemandSeenBit = 2;
  localparam int unsigned StateOkBit = 3;
  localparam int unsigned StateDemandBit = 4;
  localparam int unsigned StateDiscrepantBit = 5;

  // CAUSE_p bits
  localparam int unsigned CauseDiscrepancyBit = 0;
  localparam int unsigned CauseAntivalenceBit = 1;
  localparam int unsigned CauseResetStuckBit = 2;

  typedef enum logic [1:0] {
    StateWaitDemand = 2'd0,
    StateReady      = 2'd1,
    StateReleased   = 2'd2,
    StateFault      = 2'd3
  } dualch_state_e;

  // CONFIG_p[2:0]: [2] START (1 manual), [1] MODE (1 antivalent), [0] ENABLE
  typedef struct packed {
    logic start_manual;
    logic antivalent;
    logic enable;
  } dualch_config_t;

  // Address of a pair's configuration register at offset
  function automatic logic [DualchAddrWidth-1:0] config_addr(input logic [PairIndexWidth-1:0] pair,
                                                             input logic [2:0] offset);
    return RegConfigBase + DualchAddrWidth'({pair, offset});
  endfunction

  // Address of a pair's status register at offset
  function automatic logic [DualchAddrWidth-1:0] status_addr(input logic [PairIndexWidth-1:0] pair,
                                                             input logic [1:0] offset);
    return RegStatusBase + DualchAddrWidth'({pair, offset});
  endfunction

  // Channel states of a pair from its filtered levels (the chapter's table
  // of channel states). In antivalent mode A is the normally closed contact.
  function automatic logic channels_ok(input logic level_a, input logic level_b,
                                       input logic antivalent);
    return level_a && (level_b != antivalent);
  endfunction

  function automatic logic channels_demand(input logic level_a, input logic level_b,
                                           input logic antivalent);
    return !level_a && (level_b == antivalent);
  endfunction

  function automatic logic channels_discrepant(input logic level_a, input logic level_b,
                                               input logic antivalent);
    return (level_a != level_b) != antivalent;
  endfunction

endpackage
