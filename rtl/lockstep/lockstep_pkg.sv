// lockstep_pkg: register map, limits and group arithmetic of lockstep_cmp,
// the generic comparator of two copies of a block with time diversity.
package lockstep_pkg;

  localparam int unsigned LockstepAddrWidth = 4;
  localparam int unsigned GroupsMax = 8;
  localparam int unsigned GroupWidthBits = 8;  // a group is 1..255 bits wide
  localparam int unsigned GroupIndexBits = $clog2(GroupsMax);
  localparam int unsigned DelayMax = 15;
  localparam int unsigned TotalWidthMax = 1024;

  // Entry g (bits [8g+7:8g]) is the width of compare group g; unused entries are 0.
  typedef logic [GroupsMax-1:0][GroupWidthBits-1:0] group_widths_t;

  localparam group_widths_t DefaultGroupWidths = {8'd0, 8'd0, 8'd0, 8'd0, 8'd8, 8'd8, 8'd8, 8'd8};

  // Register addresses
  localparam logic [LockstepAddrWidth-1:0] RegId = 4'h0;
  localparam logic [LockstepAddrWidth-1:0] RegCtrl = 4'h1;
  localparam logic [LockstepAddrWidth-1:0] RegStatus = 4'h2;
  localparam logic [LockstepAddrWidth-1:0] RegSyndrome = 4'h3;
  localparam logic [LockstepAddrWidth-1:0] RegStSyndrome = 4'h4;
  localparam logic [LockstepAddrWidth-1:0] RegConfig = 4'h5;

  localparam logic [7:0] LockstepId = 8'h4C;

  // Bit positions
  localparam int unsigned CtrlStStartBit = 0;
  localparam int unsigned StatusComparingBit = 0;
  localparam int unsigned StatusErrorBit = 1;
  localparam int unsigned StatusStBusyBit = 2;
  localparam int unsigned StatusStDoneBit = 3;
  localparam int unsigned StatusStLastFailBit = 4;
  localparam int unsigned StatusStAbortBit = 5;
  localparam int unsigned StatusStErrorBit = 6;

  // First bit of a group in the compared word: the widths of the groups below it.
  function automatic int unsigned group_offset(group_widths_t widths, int unsigned group);
    int unsigned offset = 0;
    for (int unsigned g = 0; g < GroupsMax; g++) begin
      if (g < group) begin
        offset += int'(widths[g]);
      end
    end
    return offset;
  endfunction

  function automatic int unsigned total_width(group_widths_t widths, int unsigned groups);
    return group_offset(widths, groups);
  endfunction

  // Every used group 1..255 bits wide, every unused entry 0.
  function automatic bit widths_legal(group_widths_t widths, int unsigned groups);
    bit legal = 1'b1;
    for (int unsigned g = 0; g < GroupsMax; g++) begin
      if ((g < groups) == (widths[g] == '0)) begin
        legal = 1'b0;
      end
    end
    return legal;
  endfunction

endpackage
