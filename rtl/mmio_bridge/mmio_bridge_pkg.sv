// mmio_bridge_pkg: the sequencer's MMIO window as the bridge sees it, the
// command and status encodings, and the bridge's states.
package mmio_bridge_pkg;

  localparam int unsigned MmioCount = 10;  // registers 22..31
  localparam logic [4:0] MmioFirst = 5'd22;
  localparam int unsigned TargetsMax = 4;
  localparam int unsigned TargetSelectWidth = 2;  // ADDR[7:6]
  localparam int unsigned TargetAddrWidth = 6;  // ADDR[5:0]
  localparam int unsigned RetryLimitMax = 15;
  localparam int unsigned RetryCountWidth = 4;

  localparam logic [7:0] CmdWrite = 8'h01;
  localparam logic [7:0] CmdRead = 8'h02;

  localparam int unsigned StatusDoneBit = 7;
  localparam int unsigned StatusLostBit = 6;
  localparam int unsigned StatusBadCmdBit = 5;
  localparam int unsigned StatusOverrunBit = 4;

  typedef enum logic [2:0] {
    StateIdle         = 3'd0,
    StateIssue        = 3'd1,
    StateDataStrobe   = 3'd2,
    StateDataWait     = 3'd3,
    StateStatusStrobe = 3'd4,
    StateStatusWait   = 3'd5
  } bridge_state_e;

endpackage
