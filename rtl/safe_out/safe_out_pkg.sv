// safe_out_pkg: register map, unlock key, cause and status bits and the
// reset configuration of overseer_safe_out.
package safe_out_pkg;

  localparam int unsigned SafeOutAddrWidth = 5;
  localparam int unsigned MaxOutputs = 8;
  localparam int unsigned MaxFaultInputs = 8;
  localparam int unsigned SlotWidth = $clog2(MaxOutputs);
  localparam int unsigned TimeWidth = 16;
  localparam int unsigned CauseWidth = 8;

  // Register addresses
  localparam logic [SafeOutAddrWidth-1:0] RegId = 5'h00;
  localparam logic [SafeOutAddrWidth-1:0] RegStatus = 5'h01;
  localparam logic [SafeOutAddrWidth-1:0] RegCause = 5'h02;
  localparam logic [SafeOutAddrWidth-1:0] RegActive = 5'h03;
  localparam logic [SafeOutAddrWidth-1:0] RegCommand = 5'h04;
  localparam logic [SafeOutAddrWidth-1:0] RegDrive = 5'h05;
  localparam logic [SafeOutAddrWidth-1:0] RegReadback = 5'h06;
  localparam logic [SafeOutAddrWidth-1:0] RegSafeValue = 5'h07;
  localparam logic [SafeOutAddrWidth-1:0] RegRbFault = 5'h08;
  localparam logic [SafeOutAddrWidth-1:0] RegTpFault = 5'h09;
  localparam logic [SafeOutAddrWidth-1:0] RegTpEnable = 5'h0A;
  localparam logic [SafeOutAddrWidth-1:0] RegKey = 5'h0B;
  localparam logic [SafeOutAddrWidth-1:0] RegSettleLo = 5'h0C;
  localparam logic [SafeOutAddrWidth-1:0] RegSettleHi = 5'h0D;
  localparam logic [SafeOutAddrWidth-1:0] RegWidthLo = 5'h0E;
  localparam logic [SafeOutAddrWidth-1:0] RegWidthHi = 5'h0F;
  localparam logic [SafeOutAddrWidth-1:0] RegPeriodLo = 5'h10;
  localparam logic [SafeOutAddrWidth-1:0] RegPeriodHi = 5'h11;
  localparam logic [SafeOutAddrWidth-1:0] RegPrescaleLo = 5'h12;
  localparam logic [SafeOutAddrWidth-1:0] RegPrescaleHi = 5'h13;
  localparam logic [SafeOutAddrWidth-1:0] RegSafeRequest = 5'h14;
  localparam logic [SafeOutAddrWidth-1:0] RegFaultCause = 5'h15;
  localparam logic [SafeOutAddrWidth-1:0] RegFaultActive = 5'h16;

  localparam logic [7:0] SafeOutId = 8'h53;
  localparam logic [7:0] UnlockFirst = 8'hC3;
  localparam logic [7:0] UnlockSecond = 8'h3C;

  // Cause bits (CAUSE and ACTIVE)
  localparam int unsigned CauseReadbackBit = 0;
  localparam int unsigned CauseTestPulseBit = 1;
  localparam int unsigned CauseWdtTripBit = 2;
  localparam int unsigned CauseLockstepBit = 3;
  localparam int unsigned CauseSafeReqBit = 4;
  localparam int unsigned CauseResetBit = 5;
  localparam int unsigned CauseSoftwareBit = 6;
  localparam int unsigned CauseFaultBit = 7;  // any fault input
  localparam logic [CauseWidth-1:0] ResetCause = CauseWidth'(1) << CauseResetBit;

  // STATUS bits
  localparam int unsigned StatusSafeBit = 0;
  localparam int unsigned StatusArmedBit = 1;
  localparam int unsigned StatusSettledBit = 2;
  localparam int unsigned StatusPulseBit = 3;

  // SAFE_REQUEST: a write with this bit set enters the safe state
  localparam int unsigned SafeRequestBit = 0;

  // Settle time, test-pulse width and slot length, in ticks of one every
  // prescale + 1 clocks
  typedef struct packed {
    logic [TimeWidth-1:0] settle;
    logic [TimeWidth-1:0] width;
    logic [TimeWidth-1:0] period;
    logic [TimeWidth-1:0] prescale;
  } safe_out_timing_t;

  localparam safe_out_timing_t DefaultTiming = '{
      settle: 16'd16,
      width: 16'd32,
      period: 16'd1024,
      prescale: 16'd0
  };

  // A timer of ticks: a prescale count and a tick count, restarted together
  typedef struct packed {
    logic [TimeWidth-1:0] ticks;
    logic [TimeWidth-1:0] prescale;
  } safe_out_timer_t;

endpackage
