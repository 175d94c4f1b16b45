// overseer_pkg: every named constant shared by the overseer-seq units.
// Values follow the overseer-seq specification; instruction encodings follow the
// instruction table of "PIC16FCORE Extended - a PIC16F microcontroller core in VHDL".
package overseer_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned PcWidth = 11;
  localparam int unsigned InsnWidth = 14;
  localparam int unsigned DataWidth = 8;
  localparam int unsigned RamRowWidth = 7;  // 128 bytes a bank
  localparam int unsigned RamBankRows = 128;
  localparam int unsigned RamAddrWidth = 11;  // {bank[3:0], row[6:0]}
  localparam int unsigned RamBanksMax = 16;
  localparam int unsigned RamBankWidth = RamAddrWidth - RamRowWidth;  // bank 0..15 of an address
  localparam int unsigned BankWidth = 5;  // BANK, the MOVLB target: RAM bank or SFR file
  localparam int unsigned SfrNumberWidth = 5;  // S_F = {1, f[3:0]}, 16..31
  localparam int unsigned SfrSelectWidth = SfrNumberWidth - 1;  // f[3:0] selects in the SFR file
  localparam int unsigned PcLowWidth = DataWidth;  // PC bits read and written through PCL
  localparam int unsigned PcHighWidth = PcWidth - PcLowWidth;  // through PCH
  localparam int unsigned StackDepth = 8;
  localparam int unsigned StackPtrWidth = 4;  // 0..8 entries
  localparam int unsigned IrqCount = 4;
  localparam int unsigned FaultCodeWidth = 3;

  // Clocks after reset until the boot strap has crossed the two-flop
  // synchronizer of the top (its output is forced to "halt" in reset).
  localparam int unsigned BootSettleClocks = 2;
  localparam int unsigned BootCountWidth = $clog2(BootSettleClocks + 1);

  localparam logic [PcWidth-1:0] ResetVector = 11'h000;
  localparam logic [PcWidth-1:0] IrqVector = 11'h008;
  localparam logic [PcWidth-1:0] PcMax = 11'h7FF;

  // ---------------------------------------------------------------------------
  // Four-phase cycle, one-hot
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    PHASE_Q1 = 4'b0001,  // fetch: ROM_ADDR holds PC, read enable
    PHASE_Q2 = 4'b0010,  // decode: ROM_DATA captured at the end
    PHASE_Q3 = 4'b0100,  // execute: operand read, ALU
    PHASE_Q4 = 4'b1000   // writeback, then the boundary decision
  } phase_e;

  // ---------------------------------------------------------------------------
  // Instruction encodings (14 bits). Byte-oriented ops: 00 oooo d fffffff
  // ---------------------------------------------------------------------------
  localparam logic [1:0] ClassByte = 2'b00;
  localparam logic [1:0] ClassBit = 2'b01;
  localparam logic [1:0] ClassJump = 2'b10;
  localparam logic [1:0] ClassLiteral = 2'b11;

  // insn[11:8] of the byte-oriented class
  localparam logic [3:0] ByteOpMisc = 4'b0000;  // NOP, RETURN, RETFIE, MOVLB, MOVWF
  localparam logic [3:0] ByteOpClr = 4'b0001;  // CLRW (d=0), CLRF (d=1)
  localparam logic [3:0] ByteOpSubwf = 4'b0010;
  localparam logic [3:0] ByteOpDecf = 4'b0011;
  localparam logic [3:0] ByteOpIorwf = 4'b0100;
  localparam logic [3:0] ByteOpAndwf = 4'b0101;
  localparam logic [3:0] ByteOpXorwf = 4'b0110;
  localparam logic [3:0] ByteOpAddwf = 4'b0111;
  localparam logic [3:0] ByteOpMovf = 4'b1000;
  localparam logic [3:0] ByteOpComf = 4'b1001;
  localparam logic [3:0] ByteOpIncf = 4'b1010;
  localparam logic [3:0] ByteOpDecfsz = 4'b1011;
  localparam logic [3:0] ByteOpRrf = 4'b1100;
  localparam logic [3:0] ByteOpRlf = 4'b1101;
  localparam logic [3:0] ByteOpSwapf = 4'b1110;
  localparam logic [3:0] ByteOpIncfsz = 4'b1111;

  // Exact codes inside 0x0000..0x00FF
  localparam logic [13:0] InsnNop = 14'h0000;
  localparam logic [13:0] InsnReturn = 14'h0008;
  localparam logic [13:0] InsnRetfie = 14'h0009;
  localparam logic [13:0] InsnMovlbBase = 14'h0040;  // 0x0040..0x005F, k = insn[4:0]
  localparam logic [13:0] InsnMovlbMask = 14'h3FE0;
  localparam logic [13:0] InsnMovwfBase = 14'h0080;  // 0x0080..0x00FF, f = insn[6:0]
  localparam logic [13:0] InsnMovwfMask = 14'h3F80;

  // insn[11:10] of the bit-oriented class: 01 oo bbb fffffff
  localparam logic [1:0] BitOpBcf = 2'b00;
  localparam logic [1:0] BitOpBsf = 2'b01;
  localparam logic [1:0] BitOpBtfsc = 2'b10;
  localparam logic [1:0] BitOpBtfss = 2'b11;

  // insn[11] of the jump class: 10 o kkkkkkkkkkk
  localparam logic JumpOpCall = 1'b0;
  localparam logic JumpOpGoto = 1'b1;

  // insn[11:8] of the literal class: 11 oooo kkkkkkkk (x = don't care)
  localparam logic [1:0] LitOpMovlw = 2'b00;  // insn[11:10] = 00: MOVLW
  localparam logic [1:0] LitOpRetlw = 2'b01;  // insn[11:10] = 01: RETLW
  localparam logic [3:0] LitOpIorlw = 4'b1000;
  localparam logic [3:0] LitOpAndlw = 4'b1001;
  localparam logic [3:0] LitOpXorlw = 4'b1010;
  localparam logic [3:0] LitOpUndefined = 4'b1011;  // 0x3B00..0x3BFF is undefined
  localparam logic [2:0] LitOpSublw = 3'b110;  // insn[11:9] = 110
  localparam logic [2:0] LitOpAddlw = 3'b111;  // insn[11:9] = 111

  // ---------------------------------------------------------------------------
  // Data memory map: SFR file S_F = {1, R[3:0]} when BANK[4] = 1
  // ---------------------------------------------------------------------------
  localparam logic [SfrNumberWidth-1:0] SfrIndf = 5'd16;
  localparam logic [SfrNumberWidth-1:0] SfrStatus = 5'd17;
  localparam logic [SfrNumberWidth-1:0] SfrIntcon = 5'd18;
  localparam logic [SfrNumberWidth-1:0] SfrPcl = 5'd19;
  localparam logic [SfrNumberWidth-1:0] SfrPch = 5'd20;
  localparam logic [SfrNumberWidth-1:0] SfrFsr = 5'd21;
  localparam logic [SfrNumberWidth-1:0] SfrMmioFirst = 5'd22;
  localparam logic [SfrNumberWidth-1:0] SfrMmioLast = 5'd31;
  localparam int unsigned MmioCount = 10;
  localparam int unsigned MmioIndexWidth = 4;  // 0..9 = register 22..31

  // STATUS bit positions
  localparam int unsigned StatusC = 0;
  localparam int unsigned StatusDc = 1;
  localparam int unsigned StatusZ = 2;
  localparam int unsigned StatusN = 3;
  localparam int unsigned StatusOv = 4;
  localparam int unsigned StatusDe = 5;
  localparam int unsigned StatusZero = 6;  // reads 0, writes ignored
  localparam int unsigned StatusGie = 7;
  localparam logic [7:0] StatusWriteMask = 8'hBF;

  // INTCON: [7:4] IE3..IE0, [3:0] IF3..IF0
  localparam int unsigned IntconIfLsb = 0;
  localparam int unsigned IntconIeLsb = 4;

  // PCH reads the three high bits of PC+1; bits 7:3 read 0
  localparam logic [7:0] PchReadMask = 8'h07;

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------
  typedef enum logic [FaultCodeWidth-1:0] {
    FAULT_NONE             = 3'd0,
    FAULT_UNDEFINED_OPCODE = 3'd1,
    FAULT_STACK_OVERFLOW   = 3'd2,
    FAULT_STACK_UNDERFLOW  = 3'd3,
    FAULT_RETFIE_OUTSIDE   = 3'd4,
    FAULT_RAM_RANGE        = 3'd5,
    FAULT_RAM_PARITY       = 3'd6
  } fault_e;

  // ---------------------------------------------------------------------------
  // Why the core last stopped (halt-cause register, STATUS response byte 6)
  // ---------------------------------------------------------------------------
  localparam int unsigned HaltCauseWidth = 3;
  typedef enum logic [HaltCauseWidth-1:0] {
    HALT_CAUSE_NONE   = 3'd0,  // not stopped since the block reset (strap 0)
    HALT_CAUSE_BOOT   = 3'd1,  // boot strap 1 at the block reset
    HALT_CAUSE_HALT   = 3'd2,  // HALT request
    HALT_CAUSE_STEP   = 3'd3,  // STEP complete
    HALT_CAUSE_BREAK0 = 3'd4,  // hardware breakpoint 0
    HALT_CAUSE_BREAK1 = 3'd5,  // hardware breakpoint 1
    HALT_CAUSE_FAULT  = 3'd6,  // a fault latched
    HALT_CAUSE_RESET  = 3'd7   // RESET_CORE
  } halt_cause_e;

  // ---------------------------------------------------------------------------
  // Data RAM: one even-parity bit stored beside each byte
  // ---------------------------------------------------------------------------
  localparam int unsigned RamWordWidth = DataWidth + 1;  // {parity, byte}
  localparam int unsigned BreakpointCount = 2;

  // ---------------------------------------------------------------------------
  // UART and timing of the host port
  // ---------------------------------------------------------------------------
  localparam int unsigned OversampleRate = 16;
  localparam int unsigned BaudDivMin = 4;
  localparam int unsigned BaudDivMax = 1023;
  localparam int unsigned BaudDivWidth = 10;
  localparam int unsigned VoteWindow = 7;  // samples 5..11 of 0..15, centred on mid-bit
  localparam int unsigned VoteFirstSample = 5;
  localparam int unsigned VoteLastSample = 11;
  localparam int unsigned VoteThreshold = 4;  // 4 of 7 decide the bit
  // More than this many bit times between two bytes of a frame: timeout
  localparam int unsigned InterByteTimeoutBits = 30;
  // After an error, the NAK goes out once the line has been idle this long
  localparam int unsigned IdleGapBits = 20;

  // ---------------------------------------------------------------------------
  // Frame protocol
  // ---------------------------------------------------------------------------
  localparam logic [7:0] SofRequest = 8'hA5;
  localparam logic [7:0] SofResponse = 8'h5A;
  localparam int unsigned MaxPayload = 34;
  localparam int unsigned MaxResponsePayload = 32;
  localparam int unsigned LengthWidth = 6;  // 0..63 fits every legal LEN
  localparam logic [15:0] CrcInit = 16'hFFFF;
  localparam logic [15:0] CrcPoly = 16'h1021;

  // Command codes
  localparam logic [7:0] CmdInfo = 8'h01;
  localparam logic [7:0] CmdHalt = 8'h02;
  localparam logic [7:0] CmdRun = 8'h03;
  localparam logic [7:0] CmdStep = 8'h04;
  localparam logic [7:0] CmdResetCore = 8'h05;
  localparam logic [7:0] CmdStatus = 8'h06;
  localparam logic [7:0] CmdRegRead = 8'h10;
  localparam logic [7:0] CmdRegWrite = 8'h11;
  localparam logic [7:0] CmdProgWrite = 8'h20;
  localparam logic [7:0] CmdProgRead = 8'h21;
  localparam logic [7:0] CmdMmioRead = 8'h30;
  localparam logic [7:0] CmdMmioWrite = 8'h31;

  // Payload lengths
  localparam int unsigned LenNone = 0;
  localparam int unsigned LenRegRead = 3;  // addr_hi, addr_lo, count
  localparam int unsigned LenRegWrite = 3;  // addr_hi, addr_lo, data
  localparam int unsigned LenProgWriteMin = 4;  // addr + 1 word
  localparam int unsigned LenProgWriteMax = 34;  // addr + 16 words, even lengths only
  localparam int unsigned LenProgRead = 3;  // addr_hi, addr_lo, word count
  localparam int unsigned LenMmioRead = 1;  // index
  localparam int unsigned LenMmioWrite = 2;  // index, data
  localparam int unsigned RegReadMaxCount = 32;
  localparam int unsigned ProgMaxWords = 16;
  localparam int unsigned ProgWordBytes = 2;  // a 14-bit word travels as two bytes, big-endian

  // Response status: ACK or a NAK code
  localparam logic [7:0] StatusAck = 8'h00;
  localparam logic [7:0] NakBadCrc = 8'h01;
  localparam logic [7:0] NakFramingError = 8'h02;
  localparam logic [7:0] NakBreak = 8'h03;
  localparam logic [7:0] NakUnknownCommand = 8'h04;
  localparam logic [7:0] NakBadLength = 8'h05;
  localparam logic [7:0] NakBadArgument = 8'h06;
  localparam logic [7:0] NakCoreRunning = 8'h07;
  localparam logic [7:0] NakCoreFaulted = 8'h08;
  localparam logic [7:0] NakTimeout = 8'h09;
  localparam logic [7:0] NakBusy = 8'h0A;
  localparam logic [7:0] NakMmioLost = 8'h0B;
  localparam logic [7:0] NakRamParity = 8'h0C;

  // INFO response: identity, version, RAM_BANKS, state
  localparam logic [7:0] InfoId0 = 8'h4F;  // 'O'
  localparam logic [7:0] InfoId1 = 8'h53;  // 'S'
  localparam logic [7:0] VersionMajor = 8'h01;
  localparam logic [7:0] VersionMinor = 8'h00;
  localparam int unsigned LenInfoResponse = 6;
  localparam int unsigned LenStatusResponse = 7;  // state, fault code, fault PC, PC, halt cause
  localparam int unsigned LenPcResponse = 2;  // HALT and STEP: PC hi, lo

  // State byte of INFO and STATUS
  localparam int unsigned StateRunning = 0;
  localparam int unsigned StateHalted = 1;
  localparam int unsigned StateFaulted = 2;
  localparam int unsigned StateInInterrupt = 3;

  // ---------------------------------------------------------------------------
  // Debug address space of REG_READ / REG_WRITE
  // ---------------------------------------------------------------------------
  // 0x0000 .. RAM_BANKS*128-1: data RAM, physical address {bank, row}
  localparam logic [15:0] DbgRamBase = 16'h0000;
  localparam logic [15:0] DbgRegBase = 16'h1000;
  localparam int unsigned DbgRegIndexWidth = 6;
  // Core registers at DbgRegBase + index
  localparam logic [DbgRegIndexWidth-1:0] DbgRegW = 6'h00;
  localparam logic [DbgRegIndexWidth-1:0] DbgRegStatus = 6'h01;
  localparam logic [DbgRegIndexWidth-1:0] DbgRegBank = 6'h02;
  localparam logic [DbgRegIndexWidth-1:0] DbgRegFsr = 6'h03;
  localparam logic [DbgRegIndexWidth-1:0] DbgRegIntcon = 6'h04;
  localparam logic [DbgRegIndexWidth-1:0] DbgRegPcl = 6'h05;  // PC of the next instruction, low
  localparam logic [DbgRegIndexWidth-1:0] DbgRegPch = 6'h06;  // high, 0..7
  localparam logic [DbgRegIndexWidth-1:0] DbgRegSp = 6'h07;  // stack entries in use, 0..8
  localparam logic [DbgRegIndexWidth-1:0] DbgRegIntRegL = 6'h08;
  localparam logic [DbgRegIndexWidth-1:0] DbgRegIntRegH = 6'h09;
  localparam logic [DbgRegIndexWidth-1:0] DbgRegIntEn = 6'h0A;
  localparam logic [DbgRegIndexWidth-1:0] DbgRegFaultCode = 6'h0B;  // read only
  localparam logic [DbgRegIndexWidth-1:0] DbgRegFaultPcL = 6'h0C;  // read only
  localparam logic [DbgRegIndexWidth-1:0] DbgRegFaultPcH = 6'h0D;  // read only
  localparam logic [DbgRegIndexWidth-1:0] DbgRegHaltCause = 6'h0E;  // read only
  localparam logic [DbgRegIndexWidth-1:0] DbgRegParityInject = 6'h0F;  // 0, 1: one-shot arm
  localparam logic [DbgRegIndexWidth-1:0] DbgRegStackFirst = 6'h10;  // entry i: 0x10+2i low, 0x11+2i high
  localparam logic [DbgRegIndexWidth-1:0] DbgRegStackLast = 6'h1F;
  localparam logic [DbgRegIndexWidth-1:0] DbgRegBp0L = 6'h20;  // breakpoint 0 address[7:0]
  localparam logic [DbgRegIndexWidth-1:0] DbgRegBp0H = 6'h21;  // breakpoint 0 address[10:8]
  localparam logic [DbgRegIndexWidth-1:0] DbgRegBp1L = 6'h22;  // breakpoint 1 address[7:0]
  localparam logic [DbgRegIndexWidth-1:0] DbgRegBp1H = 6'h23;  // breakpoint 1 address[10:8]
  localparam logic [DbgRegIndexWidth-1:0] DbgRegBpEnable = 6'h24;  // bit i enables breakpoint i
  localparam logic [DbgRegIndexWidth-1:0] DbgRegLast = DbgRegBpEnable;
  localparam int unsigned DbgRegCount = int'(DbgRegLast) + 1;  // indices 0x00 .. DbgRegLast

endpackage
