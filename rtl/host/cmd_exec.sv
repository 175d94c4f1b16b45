// cmd_exec: executes the validated frames of the maintenance port on the core,
// its data RAM, the program memory and the MMIO registers, and answers each one
// on the response port. Every check (argument, then core state) is made before
// any effect, so a NAK leaves the block unchanged.
module cmd_exec
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 2  // data RAM banks of 128 bytes, 1..16
) (
    input logic              clk,
    input logic              rst,
          cmd_if.sink        cmd_in,
          rsp_if.source      rsp_out,
          dbg_if.host        dbg,
          prog_mem_if.master prog,
          mmio_host_if.host  mmio
);

  // ---------------------------------------------------------------------------
  // Sizes derived from the package
  // ---------------------------------------------------------------------------
  localparam int unsigned RamDepth = RAM_BANKS * RamBankRows;
  localparam int unsigned ProgDepth = 2 ** PcWidth;
  localparam int unsigned BufIndexWidth = $clog2(MaxResponsePayload);
  localparam int unsigned WordIndexWidth = $clog2(ProgMaxWords);
  // Bytes that BUF_LOAD fills at once: the longest fixed response (STATUS)
  localparam int unsigned LoadBytes = (LenStatusResponse > LenInfoResponse) ? LenStatusResponse :
      LenInfoResponse;
  localparam int unsigned AddrSumWidth = 17;  // a 16-bit address plus a count, no wrap
  localparam logic [AddrSumWidth-1:0] RegFirst = AddrSumWidth'(DbgRegBase);
  localparam logic [AddrSumWidth-1:0] RegLast = RegFirst + AddrSumWidth'(DbgRegLast);
  // Register value limits of REG_WRITE: BANK is 5 bits, PC and IntReg 11 bits,
  // SP counts 0..StackDepth entries, INT_EN and the parity arm are one bit,
  // the breakpoint enables one bit per breakpoint.
  localparam logic [7:0] BankMax = 8'h1F;
  localparam logic [7:0] PcHighMax = 8'((1 << (PcWidth - 8)) - 1);
  localparam logic [7:0] SpMax = 8'(StackDepth);
  localparam logic [7:0] IntEnMax = 8'h01;
  localparam logic [7:0] ParityArmMax = 8'h01;
  localparam logic [7:0] BpEnableMax = 8'((1 << BreakpointCount) - 1);
  localparam logic [7:0] MmioFirstByte = 8'(SfrMmioFirst);
  localparam logic [7:0] MmioLastByte = 8'(SfrMmioLast);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    S_IDLE,
    S_CHECK,           // argument checks on the captured descriptor, registered
    S_EXECUTE,         // frame error, retransmission, argument, core state; then start
    S_HALT_WAIT,       // halt_req given; wait for the core to stop
    S_STEP_PULSE,      // step_req high in this clock
    S_STEP_WAIT,       // wait for the step's boundary
    S_REG_READ_RAM,    // RAM bytes as they are granted
    S_REG_WRITE_RAM,   // RAM write held until granted
    S_PROG_WRITE,      // write strobe high, one word a clock
    S_PROG_READ_ADDR,  // address with read enable, as a fetch's Q1
    S_PROG_READ_DATA,  // data sampled at the end of this clock, as Q2
    S_MMIO_READ,       // read strobe; data sampled in this clock
    S_MMIO_WRITE,      // write strobe; write_lost decides ACK or NAK
    S_HEADER,          // response header offered to frame_tx
    S_PAYLOAD          // response payload bytes offered to frame_tx
  } state_e;

  // Response buffer operations
  typedef enum logic [2:0] {
    BUF_HOLD,
    BUF_LOAD,  // bytes 0..LoadBytes-1 at once
    BUF_VIEW,  // core registers from reg_view, all in one clock
    BUF_BYTE,  // one byte at an index
    BUF_WORD,  // one program word at a word index, high byte first
    BUF_SHIFT  // every byte moves down one as frame_tx takes byte 0
  } buf_op_e;

  state_e state_q;
  state_e state_d;

  // Captured descriptor
  logic [7:0] req_error_q;
  logic [7:0] req_error_d;
  logic [7:0] req_command_q;
  logic [7:0] req_command_d;
  logic [7:0] req_seq_q;
  logic [7:0] req_seq_d;
  logic [LengthWidth-1:0] req_length_q;
  logic [LengthWidth-1:0] req_length_d;
  logic [15:0] req_crc_q;
  logic [15:0] req_crc_d;
  logic [7:0] req_arg0_q;
  logic [7:0] req_arg0_d;
  logic [7:0] req_arg1_q;
  logic [7:0] req_arg1_d;
  logic [7:0] req_arg2_q;
  logic [7:0] req_arg2_d;
  logic req_retransmit_q;
  logic req_retransmit_d;

  // Argument checks, registered in S_CHECK so that the address adders and the
  // payload scan do not share a clock with the dispatch.
  logic arg_ok_q;
  logic arg_ok_d;
  logic arg_ram_q;  // REG_READ / REG_WRITE address the data RAM
  logic arg_ram_d;

  // The last frame executed with ACK, for retransmission
  logic last_valid_q;
  logic last_valid_d;
  logic [7:0] last_seq_q;
  logic [7:0] last_seq_d;
  logic [15:0] last_crc_q;
  logic [15:0] last_crc_d;
  logic last_changes_state_q;
  logic last_changes_state_d;
  logic last_has_pc_q;
  logic last_has_pc_d;
  logic [PcWidth-1:0] last_pc_q;
  logic [PcWidth-1:0] last_pc_d;

  // Busy slot: a descriptor taken while a response was owed waits here for
  // its NAK; rsp_is_busy marks the response in flight as that NAK.
  logic busy_pending_q;
  logic busy_pending_d;
  logic [7:0] busy_seq_q;
  logic [7:0] busy_seq_d;
  logic rsp_is_busy_q;
  logic rsp_is_busy_d;
  logic tx_settle_q;
  logic tx_settle_d;

  // Response port
  logic hdr_valid_q;
  logic hdr_valid_d;
  logic [7:0] rsp_status_q;
  logic [7:0] rsp_status_d;
  logic [7:0] rsp_seq_q;
  logic [7:0] rsp_seq_d;
  logic [LengthWidth-1:0] rsp_length_q;
  logic [LengthWidth-1:0] rsp_length_d;
  logic byte_valid_q;
  logic byte_valid_d;
  logic [LengthWidth-1:0] bytes_left_q;
  logic [LengthWidth-1:0] bytes_left_d;
  logic [MaxResponsePayload-1:0][7:0] rsp_buf_q;

  // Debug port
  logic halt_pulse_q;
  logic halt_pulse_d;
  logic halt_request;  // drives dbg.halt_req; the bound checker reads it here
  logic run_req_q;
  logic run_req_d;
  logic step_req_q;
  logic step_req_d;
  logic reset_req_q;
  logic reset_req_d;
  logic [DbgRegIndexWidth-1:0] reg_index_q;
  logic [DbgRegIndexWidth-1:0] reg_index_d;
  logic reg_write_q;
  logic reg_write_d;
  logic [7:0] reg_wdata_q;
  logic [7:0] reg_wdata_d;
  logic ram_read_q;
  logic ram_read_d;
  logic ram_write_q;
  logic ram_write_d;
  logic [RamAddrWidth-1:0] ram_addr_q;
  logic [RamAddrWidth-1:0] ram_addr_d;
  logic [7:0] ram_wdata_q;
  logic [7:0] ram_wdata_d;

  // Program-memory port
  logic [PcWidth-1:0] prog_addr_q;
  logic [PcWidth-1:0] prog_addr_d;
  logic prog_read_enable_q;
  logic prog_read_enable_d;
  logic prog_write_strobe_q;
  logic prog_write_strobe_d;
  logic [InsnWidth-1:0] prog_wdata_q;
  logic [InsnWidth-1:0] prog_wdata_d;

  // MMIO port
  logic [MmioIndexWidth-1:0] mmio_index_q;
  logic [MmioIndexWidth-1:0] mmio_index_d;
  logic mmio_read_strobe_q;
  logic mmio_read_strobe_d;
  logic mmio_write_strobe_q;
  logic mmio_write_strobe_d;
  logic [7:0] mmio_wdata_q;
  logic [7:0] mmio_wdata_d;

  // Transfer counters: items still to move, and the next buffer or payload index
  logic [LengthWidth-1:0] xfer_left_q;
  logic [LengthWidth-1:0] xfer_left_d;
  logic [BufIndexWidth-1:0] fill_index_q;
  logic [BufIndexWidth-1:0] fill_index_d;

  // ---------------------------------------------------------------------------
  // Descriptor acceptance
  // ---------------------------------------------------------------------------
  // A response is owed while this unit works on a frame or frame_tx sends one.
  // tx_settle covers the clock right after a final beat, before frame_tx's
  // idle flag has had a clock to fall.
  logic response_owed;
  logic busy_slot_full;
  logic accept_exec;
  logic accept_busy;
  logic retransmit_now;
  logic halt_now;

  assign response_owed = (state_q != S_IDLE) || !rsp_out.idle || tx_settle_q;
  // One busy NAK can be owed, from the descriptor that caused it until its last
  // CRC byte is sent; a descriptor arriving meanwhile is dropped.
  assign busy_slot_full = busy_pending_q || (rsp_is_busy_q && response_owed);
  assign cmd_in.ready = !busy_slot_full;
  assign accept_exec = cmd_in.valid && !busy_slot_full && !response_owed;
  assign accept_busy = cmd_in.valid && !busy_slot_full && response_owed;

  assign retransmit_now = last_valid_q && last_changes_state_q &&
      (cmd_in.sequence_number == last_seq_q) && (cmd_in.crc == last_crc_q);

  // HALT is decoded in the clock of cmd_in.valid so that halt_req follows in
  // the next clock; it has no argument and no state check that could NAK it.
  assign halt_now = accept_exec && (cmd_in.error == StatusAck) && (cmd_in.command == CmdHalt) &&
      !retransmit_now && !dbg.halted;

  // ---------------------------------------------------------------------------
  // Argument checks, on the captured descriptor (valid in S_CHECK)
  // ---------------------------------------------------------------------------
  logic [15:0] arg_addr;
  logic [AddrSumWidth-1:0] arg_first;
  logic [AddrSumWidth-1:0] arg_end;  // one past the last address
  logic [AddrSumWidth-1:0] arg_last;
  logic [DbgRegIndexWidth-1:0] arg_reg_index;
  logic arg_is_reg_window;
  logic reg_read_is_ram;
  logic reg_read_ok;
  logic reg_write_is_ram;
  logic reg_write_value_ok;
  logic reg_write_ok;
  logic [7:0] reg_write_value;
  logic [LengthWidth-1:0] prog_write_words;
  logic [ProgMaxWords-1:0][15:0] prog_words;
  logic prog_write_word_over;
  logic prog_write_ok;
  logic prog_read_ok;
  logic mmio_index_ok;
  logic [MmioIndexWidth-1:0] mmio_index_arg;
  logic command_changes_state;
  logic command_has_pc;

  assign arg_addr = {req_arg0_q, req_arg1_q};
  assign arg_first = AddrSumWidth'(arg_addr);
  assign arg_end = arg_first + AddrSumWidth'(req_arg2_q);
  assign arg_last = arg_end - AddrSumWidth'(1);
  assign arg_reg_index = arg_addr[DbgRegIndexWidth-1:0];
  assign arg_is_reg_window = (arg_first >= RegFirst) && (arg_first <= RegLast);

  // Core registers of a REG_READ: reg_view moved down to the first index in
  // one clock; bytes past the count are not sent.
  // The registers past the window's end only move down into it.
  logic [DbgRegCount-1:0][DataWidth-1:0] view_shifted;
  logic [MaxResponsePayload-1:0][7:0] view_window;
  logic [DbgRegCount-MaxResponsePayload-1:0][DataWidth-1:0] unused_view_tail;

  assign view_shifted = dbg.reg_view >> (int'(arg_reg_index) * DataWidth);
  assign {unused_view_tail, view_window} = view_shifted;

  // REG_READ: the whole range in RAM, or in the core registers
  // 0x1000 .. 0x1000 + DbgRegLast.
  assign reg_read_is_ram = arg_end <= AddrSumWidth'(RamDepth);
  assign reg_read_ok = (req_arg2_q >= 8'd1) && (req_arg2_q <= 8'(RegReadMaxCount)) &&
      (reg_read_is_ram || ((arg_first >= RegFirst) && (arg_last <= RegLast)));

  // REG_WRITE: a RAM byte, or a writable register with its value in range
  assign reg_write_is_ram = arg_first < AddrSumWidth'(RamDepth);
  always_comb begin
    unique case (arg_reg_index) inside
      DbgRegBank: reg_write_value_ok = req_arg2_q <= BankMax;
      DbgRegPch, DbgRegIntRegH, DbgRegBp0H, DbgRegBp1H:
      reg_write_value_ok = req_arg2_q <= PcHighMax;
      DbgRegSp: reg_write_value_ok = req_arg2_q <= SpMax;
      DbgRegIntEn: reg_write_value_ok = req_arg2_q <= IntEnMax;
      DbgRegParityInject: reg_write_value_ok = req_arg2_q <= ParityArmMax;
      DbgRegBpEnable: reg_write_value_ok = req_arg2_q <= BpEnableMax;
      DbgRegFaultCode, DbgRegFaultPcL, DbgRegFaultPcH, DbgRegHaltCause: begin
        reg_write_value_ok = 1'b0;  // read only
      end
      // odd stack entries hold the high three bits of a return address
      [DbgRegStackFirst : DbgRegStackLast]: begin
        reg_write_value_ok = !arg_reg_index[0] || (req_arg2_q <= PcHighMax);
      end
      // W, STATUS, FSR, INTCON, PCL, IntReg low, breakpoint low bytes; an
      // index past DbgRegLast is outside the window and refused there
      default: reg_write_value_ok = 1'b1;
    endcase
  end
  assign reg_write_ok = reg_write_is_ram || (arg_is_reg_window && reg_write_value_ok);
  // STATUS bit 6 reads 0 and ignores writes, so a set bit 6 is not an error.
  assign reg_write_value = (arg_reg_index == DbgRegStatus) ? (req_arg2_q & StatusWriteMask) :
      req_arg2_q;

  // PROG_WRITE: payload is addr_hi, addr_lo, then N words high byte first.
  // The words are read from frame_rx's payload buffer here and while they
  // are written; payload_hold keeps the buffer unchanged meanwhile.
  for (genvar word = 0; word < ProgMaxWords; word++) begin : g_prog_word
    assign prog_words[word] = {cmd_in.payload[2+2*word], cmd_in.payload[3+2*word]};
  end
  assign prog_write_words = LengthWidth'(req_length_q[LengthWidth-1:1] - 1'b1);
  always_comb begin
    prog_write_word_over = 1'b0;
    for (int word = 0; word < ProgMaxWords; word++) begin
      if ((LengthWidth'(word) < prog_write_words) && (prog_words[word][15:InsnWidth] != '0)) begin
        prog_write_word_over = 1'b1;
      end
    end
  end
  assign prog_write_ok = !prog_write_word_over &&
      ((arg_first + AddrSumWidth'(prog_write_words)) <= AddrSumWidth'(ProgDepth));

  // PROG_READ: 1..16 words inside the program memory
  assign prog_read_ok = (req_arg2_q >= 8'd1) && (req_arg2_q <= 8'(ProgMaxWords)) &&
      (arg_end <= AddrSumWidth'(ProgDepth));

  // MMIO: register number 22..31 maps to index 0..9
  assign mmio_index_ok = (req_arg0_q >= MmioFirstByte) && (req_arg0_q <= MmioLastByte);
  assign mmio_index_arg = MmioIndexWidth'(req_arg0_q - MmioFirstByte);

  always_comb begin
    unique case (req_command_q)
      CmdRegRead: arg_ok_d = reg_read_ok;
      CmdRegWrite: arg_ok_d = reg_write_ok;
      CmdProgWrite: arg_ok_d = prog_write_ok;
      CmdProgRead: arg_ok_d = prog_read_ok;
      CmdMmioRead, CmdMmioWrite: arg_ok_d = mmio_index_ok;
      default: arg_ok_d = 1'b1;  // no argument
    endcase
  end
  assign arg_ram_d = (req_command_q == CmdRegRead) ? reg_read_is_ram : reg_write_is_ram;

  always_comb begin
    unique case (req_command_q)
      CmdHalt, CmdRun, CmdStep, CmdResetCore, CmdRegWrite, CmdProgWrite, CmdMmioWrite:
      command_changes_state = 1'b1;
      default: command_changes_state = 1'b0;
    endcase
  end
  assign command_has_pc = (req_command_q == CmdHalt) || (req_command_q == CmdStep);

  // ---------------------------------------------------------------------------
  // Core state as the INFO and STATUS responses report it
  // ---------------------------------------------------------------------------
  logic [7:0] state_byte;
  logic [7:0] pc_high_byte;
  logic [7:0] pc_low_byte;
  logic [7:0] last_pc_high_byte;
  logic [7:0] last_pc_low_byte;

  always_comb begin
    state_byte = '0;
    state_byte[StateRunning] = dbg.running;
    state_byte[StateHalted] = dbg.halted;
    state_byte[StateFaulted] = dbg.faulted;
    state_byte[StateInInterrupt] = dbg.in_interrupt;
  end
  assign pc_high_byte = 8'(dbg.pc[PcWidth-1:8]);
  assign pc_low_byte = dbg.pc[7:0];
  assign last_pc_high_byte = 8'(last_pc_q[PcWidth-1:8]);
  assign last_pc_low_byte = last_pc_q[7:0];

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  buf_op_e buf_op;
  logic [LoadBytes-1:0][7:0] buf_load_bytes;
  logic [7:0] buf_byte;
  logic [BufIndexWidth-1:0] buf_byte_index;
  logic [WordIndexWidth-1:0] buf_word_index;

  // Response request from the execute states, applied after the case
  logic respond;
  logic [7:0] respond_status;
  logic [LengthWidth-1:0] respond_length;
  logic respond_record;  // an executed ACK: becomes the last frame

  always_comb begin
    state_d = state_q;
    req_error_d = req_error_q;
    req_command_d = req_command_q;
    req_seq_d = req_seq_q;
    req_length_d = req_length_q;
    req_crc_d = req_crc_q;
    req_arg0_d = req_arg0_q;
    req_arg1_d = req_arg1_q;
    req_arg2_d = req_arg2_q;
    req_retransmit_d = req_retransmit_q;
    last_valid_d = last_valid_q;
    last_seq_d = last_seq_q;
    last_crc_d = last_crc_q;
    last_changes_state_d = last_changes_state_q;
    last_has_pc_d = last_has_pc_q;
    last_pc_d = last_pc_q;
    busy_pending_d = busy_pending_q;
    busy_seq_d = busy_seq_q;
    rsp_is_busy_d = rsp_is_busy_q;
    tx_settle_d = 1'b0;
    hdr_valid_d = hdr_valid_q;
    rsp_status_d = rsp_status_q;
    rsp_seq_d = rsp_seq_q;
    rsp_length_d = rsp_length_q;
    byte_valid_d = byte_valid_q;
    bytes_left_d = bytes_left_q;
    halt_pulse_d = 1'b0;
    run_req_d = 1'b0;
    step_req_d = 1'b0;
    reset_req_d = 1'b0;
    reg_index_d = reg_index_q;
    reg_write_d = 1'b0;
    reg_wdata_d = reg_wdata_q;
    ram_read_d = ram_read_q;
    ram_write_d = ram_write_q;
    ram_addr_d = ram_addr_q;
    ram_wdata_d = ram_wdata_q;
    prog_addr_d = prog_addr_q;
    prog_read_enable_d = 1'b0;
    prog_write_strobe_d = 1'b0;
    prog_wdata_d = prog_wdata_q;
    mmio_index_d = mmio_index_q;
    mmio_read_strobe_d = 1'b0;
    mmio_write_strobe_d = 1'b0;
    mmio_wdata_d = mmio_wdata_q;
    xfer_left_d = xfer_left_q;
    fill_index_d = fill_index_q;
    buf_op = BUF_HOLD;
    buf_load_bytes = '0;
    buf_byte = '0;
    buf_byte_index = fill_index_q;
    buf_word_index = fill_index_q[WordIndexWidth-1:0];
    respond = 1'b0;
    respond_status = StatusAck;
    respond_length = '0;
    respond_record = 1'b0;

    // A frame handed over while a response is owed takes the busy slot.
    if (accept_busy) begin
      busy_pending_d = 1'b1;
      busy_seq_d = cmd_in.sequence_number;
    end

    unique case (state_q)
      S_IDLE: begin
        if (busy_pending_q) begin
          // The busy NAK follows the response that was owed when it arrived.
          state_d = S_HEADER;
          hdr_valid_d = 1'b1;
          rsp_status_d = NakBusy;
          rsp_seq_d = busy_seq_q;
          rsp_length_d = '0;
          rsp_is_busy_d = 1'b1;
          busy_pending_d = 1'b0;
        end else if (accept_exec) begin
          state_d = S_CHECK;
          rsp_is_busy_d = 1'b0;
          req_error_d = cmd_in.error;
          req_command_d = cmd_in.command;
          req_seq_d = cmd_in.sequence_number;
          req_length_d = cmd_in.length;
          req_crc_d = cmd_in.crc;
          req_arg0_d = cmd_in.payload[0];
          req_arg1_d = cmd_in.payload[1];
          req_arg2_d = cmd_in.payload[2];
          req_retransmit_d = retransmit_now;
          halt_pulse_d = halt_now;
        end
      end

      S_CHECK: state_d = S_EXECUTE;

      S_EXECUTE: begin
        if (req_error_q != StatusAck) begin
          respond = 1'b1;
          respond_status = req_error_q;
        end else if (req_retransmit_q) begin
          // The response to this frame was lost: send it again, do not repeat it.
          respond = 1'b1;
          respond_length = last_has_pc_q ? LengthWidth'(LenPcResponse) : '0;
          buf_op = BUF_LOAD;
          buf_load_bytes[0] = last_pc_high_byte;
          buf_load_bytes[1] = last_pc_low_byte;
        end else begin
          unique case (req_command_q)
            CmdInfo: begin
              respond = 1'b1;
              respond_length = LengthWidth'(LenInfoResponse);
              respond_record = 1'b1;
              buf_op = BUF_LOAD;
              buf_load_bytes[LenInfoResponse-1:0] = {
                state_byte, 8'(RAM_BANKS), VersionMinor, VersionMajor, InfoId1, InfoId0
              };
            end
            CmdHalt: state_d = S_HALT_WAIT;
            CmdRun: begin
              respond = 1'b1;
              if (dbg.faulted) begin
                respond_status = NakCoreFaulted;
              end else begin
                // Already running: nothing to do, still ACK.
                run_req_d = dbg.halted;
                respond_record = 1'b1;
              end
            end
            CmdStep: begin
              if (dbg.faulted) begin
                respond = 1'b1;
                respond_status = NakCoreFaulted;
              end else if (!dbg.halted) begin
                respond = 1'b1;
                respond_status = NakCoreRunning;
              end else begin
                step_req_d = 1'b1;
                state_d = S_STEP_PULSE;
              end
            end
            CmdResetCore: begin
              reset_req_d = 1'b1;
              respond = 1'b1;
              respond_record = 1'b1;
            end
            CmdStatus: begin
              respond = 1'b1;
              respond_length = LengthWidth'(LenStatusResponse);
              respond_record = 1'b1;
              buf_op = BUF_LOAD;
              buf_load_bytes = {
                8'(dbg.halt_cause),
                pc_low_byte,
                pc_high_byte,
                dbg.fault_pc[7:0],
                8'(dbg.fault_pc[PcWidth-1:8]),
                8'(dbg.fault_code),
                state_byte
              };
            end
            CmdRegRead: begin
              if (!arg_ok_q) begin
                respond = 1'b1;
                respond_status = NakBadArgument;
              end else begin
                xfer_left_d  = LengthWidth'(req_arg2_q);
                fill_index_d = '0;
                if (arg_ram_q) begin
                  ram_read_d = 1'b1;
                  ram_addr_d = arg_addr[RamAddrWidth-1:0];
                  state_d = S_REG_READ_RAM;
                end else begin
                  // Every byte from one clock of reg_view: one state between
                  // two instructions, so related registers never tear.
                  buf_op = BUF_VIEW;
                  respond = 1'b1;
                  respond_length = LengthWidth'(req_arg2_q);
                  respond_record = 1'b1;
                end
              end
            end
            CmdRegWrite: begin
              if (!arg_ok_q) begin
                respond = 1'b1;
                respond_status = NakBadArgument;
              end else if (!dbg.halted) begin
                respond = 1'b1;
                respond_status = NakCoreRunning;
              end else if (arg_ram_q) begin
                ram_write_d = 1'b1;
                ram_addr_d = arg_addr[RamAddrWidth-1:0];
                ram_wdata_d = req_arg2_q;
                state_d = S_REG_WRITE_RAM;
              end else begin
                // The write pulse falls in the first header clock.
                reg_index_d = arg_reg_index;
                reg_wdata_d = reg_write_value;
                reg_write_d = 1'b1;
                respond = 1'b1;
                respond_record = 1'b1;
              end
            end
            CmdProgWrite: begin
              if (!arg_ok_q) begin
                respond = 1'b1;
                respond_status = NakBadArgument;
              end else if (!dbg.halted) begin
                respond = 1'b1;
                respond_status = NakCoreRunning;
              end else begin
                prog_addr_d = arg_addr[PcWidth-1:0];
                prog_wdata_d = prog_words[0][InsnWidth-1:0];
                prog_write_strobe_d = 1'b1;
                xfer_left_d = prog_write_words;
                fill_index_d = BufIndexWidth'(1);
                state_d = S_PROG_WRITE;
              end
            end
            CmdProgRead: begin
              if (!arg_ok_q) begin
                respond = 1'b1;
                respond_status = NakBadArgument;
              end else if (!dbg.halted) begin
                respond = 1'b1;
                respond_status = NakCoreRunning;
              end else begin
                prog_addr_d = arg_addr[PcWidth-1:0];
                prog_read_enable_d = 1'b1;
                xfer_left_d = LengthWidth'(req_arg2_q);
                fill_index_d = '0;
                state_d = S_PROG_READ_ADDR;
              end
            end
            CmdMmioRead: begin
              if (!arg_ok_q) begin
                respond = 1'b1;
                respond_status = NakBadArgument;
              end else begin
                mmio_index_d = mmio_index_arg;
                mmio_read_strobe_d = 1'b1;
                state_d = S_MMIO_READ;
              end
            end
            CmdMmioWrite: begin
              if (!arg_ok_q) begin
                respond = 1'b1;
                respond_status = NakBadArgument;
              end else begin
                mmio_index_d = mmio_index_arg;
                mmio_wdata_d = req_arg1_q;
                mmio_write_strobe_d = 1'b1;
                state_d = S_MMIO_WRITE;
              end
            end
            default: begin
              // frame_rx has NAKed every other code; kept so no code can hang here.
              respond = 1'b1;
              respond_status = NakUnknownCommand;
            end
          endcase
        end
      end

      S_HALT_WAIT: begin
        if (dbg.halted) begin
          respond = 1'b1;
          respond_length = LengthWidth'(LenPcResponse);
          respond_record = 1'b1;
          buf_op = BUF_LOAD;
          buf_load_bytes[0] = pc_high_byte;
          buf_load_bytes[1] = pc_low_byte;
        end
      end

      S_STEP_PULSE: state_d = S_STEP_WAIT;

      // halted is low from the clock after step_req until the step's boundary;
      // had the core refused the step, it would still be halted and the
      // answer would come at once rather than never.
      S_STEP_WAIT: begin
        if (dbg.halted) begin
          respond = 1'b1;
          respond_length = LengthWidth'(LenPcResponse);
          respond_record = 1'b1;
          buf_op = BUF_LOAD;
          buf_load_bytes[0] = pc_high_byte;
          buf_load_bytes[1] = pc_low_byte;
        end
      end

      S_REG_READ_RAM: begin
        if (dbg.ram_grant && dbg.ram_parity_error) begin
          // The whole read is refused; the rest of the range is not read and
          // the NAK is not remembered for retransmission.
          ram_read_d = 1'b0;
          respond = 1'b1;
          respond_status = NakRamParity;
        end else if (dbg.ram_grant) begin
          buf_op = BUF_BYTE;
          buf_byte = dbg.ram_rdata;
          fill_index_d = fill_index_q + 1'b1;
          xfer_left_d = xfer_left_q - 1'b1;
          ram_addr_d = ram_addr_q + 1'b1;
          if (xfer_left_q == LengthWidth'(1)) begin
            ram_read_d = 1'b0;
            respond = 1'b1;
            respond_length = LengthWidth'(req_arg2_q);
            respond_record = 1'b1;
          end
        end
      end

      S_REG_WRITE_RAM: begin
        if (dbg.ram_grant) begin
          ram_write_d = 1'b0;
          respond = 1'b1;
          respond_record = 1'b1;
        end
      end

      // One word a clock: address, data and strobe change together at the
      // edge, and the memory writes at the edge that ends the strobe clock.
      S_PROG_WRITE: begin
        if (xfer_left_q == LengthWidth'(1)) begin
          respond = 1'b1;
          respond_record = 1'b1;
        end else begin
          prog_addr_d = prog_addr_q + 1'b1;
          prog_wdata_d = prog_words[fill_index_q[WordIndexWidth-1:0]][InsnWidth-1:0];
          prog_write_strobe_d = 1'b1;
          fill_index_d = fill_index_q + 1'b1;
          xfer_left_d = xfer_left_q - 1'b1;
        end
      end

      S_PROG_READ_ADDR: state_d = S_PROG_READ_DATA;

      S_PROG_READ_DATA: begin
        buf_op = BUF_WORD;
        fill_index_d = fill_index_q + 1'b1;
        xfer_left_d = xfer_left_q - 1'b1;
        if (xfer_left_q == LengthWidth'(1)) begin
          respond = 1'b1;
          respond_length = LengthWidth'(ProgWordBytes * req_arg2_q);
          respond_record = 1'b1;
        end else begin
          prog_addr_d = prog_addr_q + 1'b1;
          prog_read_enable_d = 1'b1;
          state_d = S_PROG_READ_ADDR;
        end
      end

      S_MMIO_READ: begin
        buf_op = BUF_BYTE;
        buf_byte = mmio.read_data;
        buf_byte_index = '0;
        respond = 1'b1;
        respond_length = LengthWidth'(LenMmioRead);
        respond_record = 1'b1;
      end

      S_MMIO_WRITE: begin
        respond = 1'b1;
        if (mmio.write_lost) begin
          respond_status = NakMmioLost;
        end else begin
          respond_record = 1'b1;
        end
      end

      S_HEADER: begin
        if (rsp_out.hdr_ready) begin
          hdr_valid_d = 1'b0;
          if (rsp_length_q != '0) begin
            byte_valid_d = 1'b1;
            bytes_left_d = rsp_length_q;
            state_d = S_PAYLOAD;
          end else begin
            tx_settle_d = 1'b1;
            state_d = S_IDLE;
          end
        end
      end

      S_PAYLOAD: begin
        if (rsp_out.byte_ready) begin
          buf_op = BUF_SHIFT;
          bytes_left_d = bytes_left_q - 1'b1;
          if (bytes_left_q == LengthWidth'(1)) begin
            byte_valid_d = 1'b0;
            tx_settle_d = 1'b1;
            state_d = S_IDLE;
          end
        end
      end

      default: state_d = S_IDLE;
    endcase

    if (respond) begin
      state_d = S_HEADER;
      hdr_valid_d = 1'b1;
      rsp_status_d = respond_status;
      rsp_seq_d = req_seq_q;
      rsp_length_d = respond_length;
      rsp_is_busy_d = 1'b0;
      if (respond_record) begin
        last_valid_d = 1'b1;
        last_seq_d = req_seq_q;
        last_crc_d = req_crc_q;
        last_changes_state_d = command_changes_state;
        last_has_pc_d = command_has_pc;
        last_pc_d = dbg.pc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      state_q <= S_IDLE;
      req_error_q <= StatusAck;
      req_command_q <= '0;
      req_seq_q <= '0;
      req_length_q <= '0;
      req_crc_q <= '0;
      req_arg0_q <= '0;
      req_arg1_q <= '0;
      req_arg2_q <= '0;
      req_retransmit_q <= 1'b0;
      arg_ok_q <= 1'b0;
      arg_ram_q <= 1'b0;
      last_valid_q <= 1'b0;
      last_seq_q <= '0;
      last_crc_q <= '0;
      last_changes_state_q <= 1'b0;
      last_has_pc_q <= 1'b0;
      last_pc_q <= '0;
      busy_pending_q <= 1'b0;
      busy_seq_q <= '0;
      rsp_is_busy_q <= 1'b0;
      tx_settle_q <= 1'b0;
      hdr_valid_q <= 1'b0;
      rsp_status_q <= StatusAck;
      rsp_seq_q <= '0;
      rsp_length_q <= '0;
      byte_valid_q <= 1'b0;
      bytes_left_q <= '0;
      halt_pulse_q <= 1'b0;
      run_req_q <= 1'b0;
      step_req_q <= 1'b0;
      reset_req_q <= 1'b0;
      reg_index_q <= '0;
      reg_write_q <= 1'b0;
      reg_wdata_q <= '0;
      ram_read_q <= 1'b0;
      ram_write_q <= 1'b0;
      ram_addr_q <= '0;
      ram_wdata_q <= '0;
      prog_addr_q <= '0;
      prog_read_enable_q <= 1'b0;
      prog_write_strobe_q <= 1'b0;
      prog_wdata_q <= '0;
      mmio_index_q <= '0;
      mmio_read_strobe_q <= 1'b0;
      mmio_write_strobe_q <= 1'b0;
      mmio_wdata_q <= '0;
      xfer_left_q <= '0;
      fill_index_q <= '0;
    end else begin
      state_q <= state_d;
      req_error_q <= req_error_d;
      req_command_q <= req_command_d;
      req_seq_q <= req_seq_d;
      req_length_q <= req_length_d;
      req_crc_q <= req_crc_d;
      req_arg0_q <= req_arg0_d;
      req_arg1_q <= req_arg1_d;
      req_arg2_q <= req_arg2_d;
      req_retransmit_q <= req_retransmit_d;
      arg_ok_q <= arg_ok_d;
      arg_ram_q <= arg_ram_d;
      last_valid_q <= last_valid_d;
      last_seq_q <= last_seq_d;
      last_crc_q <= last_crc_d;
      last_changes_state_q <= last_changes_state_d;
      last_has_pc_q <= last_has_pc_d;
      last_pc_q <= last_pc_d;
      busy_pending_q <= busy_pending_d;
      busy_seq_q <= busy_seq_d;
      rsp_is_busy_q <= rsp_is_busy_d;
      tx_settle_q <= tx_settle_d;
      hdr_valid_q <= hdr_valid_d;
      rsp_status_q <= rsp_status_d;
      rsp_seq_q <= rsp_seq_d;
      rsp_length_q <= rsp_length_d;
      byte_valid_q <= byte_valid_d;
      bytes_left_q <= bytes_left_d;
      halt_pulse_q <= halt_pulse_d;
      run_req_q <= run_req_d;
      step_req_q <= step_req_d;
      reset_req_q <= reset_req_d;
      reg_index_q <= reg_index_d;
      reg_write_q <= reg_write_d;
      reg_wdata_q <= reg_wdata_d;
      ram_read_q <= ram_read_d;
      ram_write_q <= ram_write_d;
      ram_addr_q <= ram_addr_d;
      ram_wdata_q <= ram_wdata_d;
      prog_addr_q <= prog_addr_d;
      prog_read_enable_q <= prog_read_enable_d;
      prog_write_strobe_q <= prog_write_strobe_d;
      prog_wdata_q <= prog_wdata_d;
      mmio_index_q <= mmio_index_d;
      mmio_read_strobe_q <= mmio_read_strobe_d;
      mmio_write_strobe_q <= mmio_write_strobe_d;
      mmio_wdata_q <= mmio_wdata_d;
      xfer_left_q <= xfer_left_d;
      fill_index_q <= fill_index_d;
    end
  end

  // Response payload buffer: data only, written before the header is offered
  // and shifted out byte by byte, so byte_data is a register.
  always_ff @(posedge clk) begin
    unique case (buf_op)
      BUF_LOAD:  rsp_buf_q[LoadBytes-1:0] <= buf_load_bytes;
      BUF_VIEW:  rsp_buf_q <= view_window;
      BUF_BYTE:  rsp_buf_q[buf_byte_index] <= buf_byte;
      BUF_WORD: begin
        rsp_buf_q[{buf_word_index, 1'b0}] <= 8'(prog.read_data[InsnWidth-1:8]);
        rsp_buf_q[{buf_word_index, 1'b1}] <= prog.read_data[7:0];
      end
      BUF_SHIFT: rsp_buf_q <= {8'h00, rsp_buf_q[MaxResponsePayload-1:1]};
      default:   rsp_buf_q <= rsp_buf_q;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign rsp_out.hdr_valid = hdr_valid_q;
  assign rsp_out.status = rsp_status_q;
  assign rsp_out.sequence_number = rsp_seq_q;
  assign rsp_out.length = rsp_length_q;
  assign rsp_out.byte_valid = byte_valid_q;
  assign rsp_out.byte_data = rsp_buf_q[0];

  // A halt request is pointless once the core has stopped on its own (a fault
  // at the same boundary); masking it keeps a stale request out of the core.
  assign halt_request = halt_pulse_q && !dbg.halted;
  assign dbg.halt_req = halt_request;
  assign dbg.run_req = run_req_q;
  assign dbg.step_req = step_req_q;
  assign dbg.reset_req = reset_req_q;
  assign dbg.reg_index = reg_index_q;
  assign dbg.reg_write = reg_write_q;
  assign dbg.reg_wdata = reg_wdata_q;
  assign dbg.ram_read = ram_read_q;
  assign dbg.ram_write = ram_write_q;
  assign dbg.ram_addr = ram_addr_q;
  assign dbg.ram_wdata = ram_wdata_q;

  assign prog.addr = prog_addr_q;
  assign prog.read_enable = prog_read_enable_q;
  assign prog.write_strobe = prog_write_strobe_q;
  assign prog.write_data = prog_wdata_q;

  // This unit owns frame_rx's payload buffer from the valid clock of a
  // descriptor it executes. The arguments are registered in that clock; after
  // it the argument checks (S_CHECK), the first PROG_WRITE word (S_EXECUTE)
  // and the other words (S_PROG_WRITE) still read the buffer.
  assign cmd_in.payload_hold = ((state_q == S_CHECK) || (state_q == S_EXECUTE) ||
                                (state_q == S_PROG_WRITE)) && (req_length_q != '0);

  assign mmio.index = mmio_index_q;
  assign mmio.read_strobe = mmio_read_strobe_q;
  assign mmio.write_strobe = mmio_write_strobe_q;
  assign mmio.write_data = mmio_wdata_q;

endmodule
