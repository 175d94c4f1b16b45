// icap_pkg: register map, widths and field positions of overseer_icap, the
// debounced input-capture block.
package icap_pkg;

  localparam int unsigned IcapAddrWidth = 6;
  localparam int unsigned ChannelsMax = 8;
  localparam int unsigned TimeWidth = 16;
  localparam int unsigned PrescaleWidth = 16;
  localparam int unsigned DebounceWidth = 8;
  localparam int unsigned ChannelIndexWidth = $clog2(ChannelsMax);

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

  // Whether an accepted change to new_level is an event under edge_sel
  function automatic logic edge_selected(input icap_edge_e edge_sel, input logic new_level);
    unique case (edge_sel)
      EdgeRising:  return new_level;
      EdgeFalling: return !new_level;
      EdgeBoth:    return 1'b1;
      default:     return 1'b0;
    endcase
  endfunction

endpackage
