// rom_scrub_pkg: widths, register map, field positions, states and the CRC-32
// step of overseer_rom_scrub, the program-memory CRC scrubber.
package rom_scrub_pkg;

  localparam int unsigned ScrubAddrWidth = 5;
  localparam int unsigned RomAddrWidth = 11;
  localparam int unsigned RomWordWidth = 14;
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned CrcInputWidth = 16;  // a word as two bytes, low byte first
  localparam int unsigned GapWidth = 16;
  localparam int unsigned PassCountWidth = 16;
  localparam int unsigned ErrorWidth = 2;

  localparam logic [7:0] RomScrubId = 8'h52;  // "R"
  localparam logic [7:0] RomScrubVersion = 8'h11;  // release 1.1

  // CRC-32 of IEEE 802.3 in reflected form, as binascii.crc32 computes it
  localparam logic [CrcWidth-1:0] CrcPolyReflected = 32'hEDB88320;
  localparam logic [CrcWidth-1:0] CrcInit = 32'hFFFFFFFF;
  localparam logic [CrcWidth-1:0] CrcFinalXor = 32'hFFFFFFFF;
  // Self-test: bit 0 of the next word entering the CRC is inverted
  localparam logic [RomWordWidth-1:0] SelftestMask = 14'h0001;

  // Reset range: the whole 2048-word memory
  localparam logic [RomAddrWidth-1:0] DefaultStart = 11'h000;
  localparam logic [RomAddrWidth-1:0] DefaultEnd = 11'h7FF;

  // Register map
  localparam logic [ScrubAddrWidth-1:0] RegId = 5'h00;
  localparam logic [ScrubAddrWidth-1:0] RegVersion = 5'h01;
  localparam logic [ScrubAddrWidth-1:0] RegCtrl = 5'h02;
  localparam logic [ScrubAddrWidth-1:0] RegStatus = 5'h03;
  localparam logic [ScrubAddrWidth-1:0] RegError = 5'h04;
  localparam logic [ScrubAddrWidth-1:0] RegGapLo = 5'h06;
  localparam logic [ScrubAddrWidth-1:0] RegGapHi = 5'h07;
  localparam logic [ScrubAddrWidth-1:0] RegStartLo = 5'h08;
  localparam logic [ScrubAddrWidth-1:0] RegStartHi = 5'h09;
  localparam logic [ScrubAddrWidth-1:0] RegEndLo = 5'h0A;
  localparam logic [ScrubAddrWidth-1:0] RegEndHi = 5'h0B;
  localparam logic [ScrubAddrWidth-1:0] RegRef0 = 5'h0C;
  localparam logic [ScrubAddrWidth-1:0] RegRef1 = 5'h0D;
  localparam logic [ScrubAddrWidth-1:0] RegRef2 = 5'h0E;
  localparam logic [ScrubAddrWidth-1:0] RegRef3 = 5'h0F;
  localparam logic [ScrubAddrWidth-1:0] RegResult0 = 5'h10;
  localparam logic [ScrubAddrWidth-1:0] RegResult1 = 5'h11;
  localparam logic [ScrubAddrWidth-1:0] RegResult2 = 5'h12;
  localparam logic [ScrubAddrWidth-1:0] RegResult3 = 5'h13;
  localparam logic [ScrubAddrWidth-1:0] RegCountLo = 5'h14;
  localparam logic [ScrubAddrWidth-1:0] RegCountHi = 5'h15;

  // CTRL bits
  localparam int unsigned CtrlContBit = 0;
  localparam int unsigned CtrlSingleBit = 1;
  localparam int unsigned CtrlLearnBit = 2;
  localparam int unsigned CtrlSelftestBit = 3;
  localparam int unsigned CtrlLockBit = 7;

  // STATUS bits
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusPausedBit = 1;
  localparam int unsigned StatusGapBit = 2;
  localparam int unsigned StatusDoneBit = 3;
  localparam int unsigned StatusModifiedBit = 4;
  localparam int unsigned StatusRangeErrBit = 5;

  // ERROR causes
  localparam int unsigned ErrorMismatchBit = 0;
  localparam int unsigned ErrorWriteLockedBit = 1;

  // Pass state S
  typedef enum logic [1:0] {
    PassIdle = 2'd0,
    PassRun  = 2'd1,
    PassGap  = 2'd2
  } pass_state_e;

  // Slot tracker T: the phase of the present clock (Q1 is seen from rom_re)
  typedef enum logic [1:0] {
    SlotNone = 2'd0,
    SlotQ2   = 2'd1,
    SlotQ3   = 2'd2,
    SlotQ4   = 2'd3
  } slot_phase_e;

  // One step of the reflected CRC register over 16 input bits, least
  // significant first: two bytes, low byte first.
  function automatic logic [CrcWidth-1:0] crc32_step(input logic [CrcWidth-1:0] crc_in,
                                                     input logic [CrcInputWidth-1:0] data);
    logic [CrcWidth-1:0] value;
    value = crc_in;
    for (int i = 0; i < CrcInputWidth; i++) begin
      if (value[0] ^ data[i]) begin
        value = (value >> 1) ^ CrcPolyReflected;
      end else begin
        value = value >> 1;
      end
    end
    return value;
  endfunction

endpackage
