// icap_pkg: register map, widths and field positions of overseer_icap, the
// debounced input-capture block with its sequence-of-events FIFO.
package icap_pkg;

  localparam int unsigned IcapAddrWidth = 6;
  localparam int unsigned ChannelsMax = 8;
  localparam int unsigned TimeWidth = 32;
  localparam int unsigned CaptureWidth = 16;
  localparam int unsigned PrescaleWidth = 16;
  localparam int unsigned DebounceWidth = 8;
  localparam int unsigned ChannelIndexWidth = $clog2(ChannelsMax);
  localparam int unsigned EventDepthMax = 64;
  localparam int unsigned EventCountWidth = $clog2(EventDepthMax + 1);
  localparam int unsigned LostWidth = 8;
  localparam logic [LostWidth-1:0] LostMax = 8'hFF;

  localparam logic [7:0] IcapId = 8'h49;

  // Global registers
  localparam logic [IcapAddrWidth-1:0] RegId = 6'h00;
  localparam logic [IcapAddrWidth-1:0] RegChannels = 6'h01;
  localparam logic [IcapAddrWidth-1:0] RegPrescaleLo = 6'h02;
  localparam logic [IcapAddrWidth-1:0] RegPrescaleHi = 6'h03;
  localparam logic [IcapAddrWidth-1:0] RegTimeLo = 6'h04;
  localparam logic [IcapAddrWidth-1:0] RegTimeHi = 6'h05;
  localparam logic [IcapAddrWidth-1:0] RegPending = 6'h06;
  localparam logic [IcapAddrWidth-1:0] RegMask = 6'h07;
  localparam logic [IcapAddrWidth-1:0] RegFull = 6'h08;
  localparam logic [IcapAddrWidth-1:0] RegOverrun = 6'h09;
  localparam logic [IcapAddrWidth-1:0] RegCapLevel = 6'h0A;
  localparam logic [IcapAddrWidth-1:0] RegLevel = 6'h0B;
  localparam logic [IcapAddrWidth-1:0] RegTime2 = 6'h0C;
  localparam logic [IcapAddrWidth-1:0] RegTime3 = 6'h0D;

  // Event FIFO, its interrupt mask, the command register and the TIME load value
  localparam logic [IcapAddrWidth-1:0] RegEvent0 = 6'h30;
  localparam logic [IcapAddrWidth-1:0] RegEvent1 = 6'h31;
  localparam logic [IcapAddrWidth-1:0] RegEvent2 = 6'h32;
  localparam logic [IcapAddrWidth-1:0] RegEvent3 = 6'h33;
  localparam logic [IcapAddrWidth-1:0] RegEvent4 = 6'h34;
  localparam logic [IcapAddrWidth-1:0] RegEventCount = 6'h35;
  localparam logic [IcapAddrWidth-1:0] RegEventLost = 6'h36;
  localparam logic [IcapAddrWidth-1:0] RegEventDepth = 6'h37;
  localparam logic [IcapAddrWidth-1:0] RegEventMask = 6'h38;
  localparam logic [IcapAddrWidth-1:0] RegCommand = 6'h39;
  localparam logic [IcapAddrWidth-1:0] RegTimeSet0 = 6'h3A;
  localparam logic [IcapAddrWidth-1:0] RegTimeSet1 = 6'h3B;
  localparam logic [IcapAddrWidth-1:0] RegTimeSet2 = 6'h3C;
  localparam logic [IcapAddrWidth-1:0] RegTimeSet3 = 6'h3D;

  // COMMAND bits: each written 1 acts once
  localparam int unsigned CmdFifoClearBit = 0;
  localparam int unsigned CmdLostClearBit = 1;
  localparam int unsigned CmdTimeLoadBit = 2;

  // EVENT_0: [7] VALID, [3] LEVEL, [2:0] CHANNEL
  localparam int unsigned Event0ValidBit = 7;
  localparam int unsigned Event0LevelBit = 3;

  // Per-channel registers: CONFIG_n, DEBOUNCE_n at base + n; CAP_LO_n,
  // CAP_HI_n at base + 2n and base + 2n + 1
  localparam logic [IcapAddrWidth-1:0] RegConfigBase = 6'h10;
  localparam logic [IcapAddrWidth-1:0] RegDebounceBase = 6'h18;
  localparam logic [IcapAddrWidth-1:0] RegCapBase = 6'h20;

  typedef enum logic [1:0] {
    EdgeOff     = 2'b00,
    EdgeRising  = 2'b01,
    EdgeFalling = 2'b10,
    EdgeBoth    = 2'b11
  } icap_edge_e;

  // CONFIG_n[2:0]: [2] ENABLE, [1:0] EDGE
  typedef struct packed {
    logic       enable;
    icap_edge_e edge_sel;
  } icap_config_t;

  // One FIFO entry: the event's channel, its new level and TIME of its clock
  typedef struct packed {
    logic [ChannelIndexWidth-1:0] channel;
    logic                         level;
    logic [TimeWidth-1:0]         timestamp;
  } icap_event_t;

  function automatic logic [IcapAddrWidth-1:0] config_addr(
      input logic [ChannelIndexWidth-1:0] channel);
    return RegConfigBase + IcapAddrWidth'(channel);
  endfunction

  function automatic logic [IcapAddrWidth-1:0] debounce_addr(
      input logic [ChannelIndexWidth-1:0] channel);
    return RegDebounceBase + IcapAddrWidth'(channel);
  endfunction

  function automatic logic [IcapAddrWidth-1:0] cap_lo_addr(
      input logic [ChannelIndexWidth-1:0] channel);
    return RegCapBase + IcapAddrWidth'({channel, 1'b0});
  endfunction

  function automatic logic [IcapAddrWidth-1:0] cap_hi_addr(
      input logic [ChannelIndexWidth-1:0] channel);
    return RegCapBase + IcapAddrWidth'({channel, 1'b1});
  endfunction

  // Whether an accepted change to new_level is an event under edge_sel. The
  // arms assign rather than return, so that line coverage counts each arm.
  function automatic logic edge_selected(input icap_edge_e edge_sel, input logic new_level);
    logic selected;
    unique case (edge_sel)
      EdgeRising:  selected = new_level;
      EdgeFalling: selected = !new_level;
      EdgeBoth:    selected = 1'b1;
      default:     selected = 1'b0;
    endcase
    return selected;
  endfunction

  // The EVENT_0 byte of an entry: VALID, LEVEL and CHANNEL
  function automatic logic [7:0] event0_byte(input logic valid, input logic level,
                                             input logic [ChannelIndexWidth-1:0] channel);
    logic [7:0] value;
    value = '0;
    value[Event0ValidBit] = valid;
    value[Event0LevelBit] = level;
    value[ChannelIndexWidth-1:0] = channel;
    return value;
  endfunction

endpackage
