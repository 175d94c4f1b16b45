// cmd_exec_formal: proof harness of cmd_exec and frame_tx together, with free
// descriptors, a free core and memory side and a free UART transmitter: one
// response header per descriptor, none while frame_tx sends a response, and
// no effect of a descriptor that carries an error status.
module cmd_exec_formal
  import overseer_pkg::*;
(
    input logic                           clk,
    input logic                           rst,
    // Descriptors
    input logic                           cmd_valid,
    input logic [               7:0]      cmd_error,
    input logic [               7:0]      cmd_command,
    input logic [               7:0]      cmd_sequence_number,
    input logic [   LengthWidth-1:0]      cmd_length,
    input logic [    MaxPayload-1:0][7:0] cmd_payload,
    input logic [              15:0]      cmd_crc,
    // Core side
    input logic                           running,
    input logic                           faulted,
    input logic [FaultCodeWidth-1:0]      fault_code,
    input logic [       PcWidth-1:0]      fault_pc,
    input logic [       PcWidth-1:0]      pc,
    input logic                           in_interrupt,
    input logic [     DataWidth-1:0]      reg_rdata,
    input logic [     DataWidth-1:0]      ram_rdata,
    input logic                           ram_grant,
    input logic [     InsnWidth-1:0]      prog_read_data,
    input logic [     DataWidth-1:0]      mmio_read_data,
    input logic                           mmio_write_lost,
    // UART transmitter
    input logic                           tx_ready
);

  cmd_if cmd_in ();
  rsp_if response ();
  dbg_if dbg ();
  prog_mem_if prog ();
  mmio_host_if mmio ();
  byte_stream_if tx_out ();

  assign cmd_in.valid           = cmd_valid;
  assign cmd_in.error           = cmd_error;
  assign cmd_in.command         = cmd_command;
  assign cmd_in.sequence_number = cmd_sequence_number;
  assign cmd_in.length          = cmd_length;
  assign cmd_in.payload         = cmd_payload;
  assign cmd_in.crc             = cmd_crc;
  assign dbg.running            = running;
  assign dbg.halted             = !running;
  assign dbg.faulted            = faulted;
  assign dbg.fault_code         = fault_code;
  assign dbg.fault_pc           = fault_pc;
  assign dbg.pc                 = pc;
  assign dbg.in_interrupt       = in_interrupt;
  assign dbg.reg_rdata          = reg_rdata;
  assign dbg.ram_rdata          = ram_rdata;
  assign dbg.ram_grant          = ram_grant;
  assign prog.read_data         = prog_read_data;
  assign mmio.read_data         = mmio_read_data;
  assign mmio.write_lost        = mmio_write_lost;
  assign tx_out.ready           = tx_ready;

  cmd_exec #(
      .RAM_BANKS(2)
  ) u_cmd_exec (
      .clk    (clk),
      .rst    (rst),
      .cmd_in (cmd_in),
      .rsp_out(response),
      .dbg    (dbg),
      .prog   (prog),
      .mmio   (mmio)
  );

  frame_tx u_frame_tx (
      .clk   (clk),
      .rst   (rst),
      .rsp_in(response),
      .tx_out(tx_out)
  );

  // The core's halted flag is the complement of running (the core drives
  // them from one register); every other core and memory input is free.

  // The first clock is a reset clock; every clock after it is checked.
  logic first_q = 1'b1;
  logic reset_seen_q = 1'b0;
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (rst) reset_seen_q <= 1'b1;
  end
  always_comb if (first_q) assume (rst);

  logic checks_on;
  assign checks_on = reset_seen_q && !rst;

  // ---------------------------------------------------------------------------
  // Bookkeeping from the interface signals only
  // ---------------------------------------------------------------------------
  localparam int unsigned FrameOverhead = 6;  // SOF, STATUS, SEQ, LEN, CRC_HI, CRC_LO

  logic       cmd_take;
  logic       hdr_take;
  logic       tx_take;
  logic [1:0] owed_q;  // descriptors taken whose header has not been taken
  logic [7:0] tx_bytes_left_q;  // bytes of the response on the line still to go
  logic       tx_busy;
  logic       nothing_owed;

  assign cmd_take     = cmd_valid && cmd_in.ready;
  assign hdr_take     = response.hdr_valid && response.hdr_ready;
  assign tx_take      = tx_out.valid && tx_ready;
  assign tx_busy      = (tx_bytes_left_q != '0);
  assign nothing_owed = (owed_q == '0) && !tx_busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      owed_q          <= '0;
      tx_bytes_left_q <= '0;
    end else begin
      owed_q <= owed_q + 2'(cmd_take) - 2'(hdr_take);
      if (hdr_take) begin
        tx_bytes_left_q <= 8'(FrameOverhead) + 8'(response.length);
      end else if (tx_take) begin
        tx_bytes_left_q <= tx_bytes_left_q - 1'b1;
      end
    end
  end

  // A descriptor with an error status, taken for execution, until its header.
  logic error_owed_q;
  logic [1:0] error_age_q;  // clocks since it was taken, saturating

  always_ff @(posedge clk) begin
    if (rst || hdr_take) begin
      error_owed_q <= 1'b0;
      error_age_q  <= '0;
    end else if (cmd_take && nothing_owed && (cmd_error != StatusAck)) begin
      error_owed_q <= 1'b1;
      error_age_q  <= '0;
    end else if (error_owed_q && (error_age_q != '1)) begin
      error_age_q <= error_age_q + 1'b1;
    end
  end

  logic effect;
  assign effect = dbg.halt_req || dbg.run_req || dbg.step_req || dbg.reset_req ||
      dbg.reg_write || dbg.ram_write || prog.write_strobe || mmio.write_strobe;

  always_ff @(posedge clk) begin
    if (checks_on) begin
      // One header per descriptor: never a header without a descriptor to
      // answer, and at most the executed one and one busy NAK owed.
      a_header_has_descriptor : assert (!hdr_take || (owed_q != '0));
      a_owed_at_most_two : assert (owed_q <= 2'd2);
      // No header while frame_tx is still sending a response, and no byte on
      // the line outside a response.
      a_no_header_while_busy : assert (!(hdr_take && tx_busy));
      a_no_byte_outside_response : assert (!(tx_take && !tx_busy));
      // An error descriptor: no effect, and its NAK header offered in the
      // third clock after it was taken.
      a_error_no_effect : assert (!(error_owed_q && effect));
      a_error_answered : assert (!(error_owed_q && (error_age_q == 2'd2)) || response.hdr_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas that make the proof inductive: the harness's counts against the
  // states of cmd_exec and frame_tx, where each request register of cmd_exec
  // can be high, and the path of an error descriptor through it.
  // ---------------------------------------------------------------------------
  // cmd_exec's state_e in declaration order (enum constants are not reachable
  // by hierarchical name here).
  localparam logic [3:0] SIdle = 4'd0;
  localparam logic [3:0] SCheck = 4'd1;
  localparam logic [3:0] SExecute = 4'd2;
  localparam logic [3:0] SStepPulse = 4'd4;
  localparam logic [3:0] SRegWriteRam = 4'd8;
  localparam logic [3:0] SProgWrite = 4'd9;
  localparam logic [3:0] SMmioWrite = 4'd13;
  localparam logic [3:0] SHeader = 4'd14;

  localparam logic [3:0] SPayload = 4'd15;
  // frame_tx's tx_state_e in declaration order
  localparam logic [3:0] TxIdle = 4'd0;
  localparam logic [3:0] TxSof = 4'd1;
  localparam logic [3:0] TxStatus = 4'd2;
  localparam logic [3:0] TxSequence = 4'd3;
  localparam logic [3:0] TxLength = 4'd4;
  localparam logic [3:0] TxPayload = 4'd5;
  localparam logic [3:0] TxCrcHi = 4'd6;
  localparam logic [3:0] TxCrcLo = 4'd7;
  localparam logic [3:0] TxDrain = 4'd8;

  logic [3:0] exec_state;
  logic [3:0] tx_state;
  logic [7:0] tx_unloaded;  // bytes frame_tx has still to load, by its state
  assign exec_state = u_cmd_exec.state_q;
  assign tx_state   = u_frame_tx.state;

  always_comb begin
    unique case (tx_state)
      TxIdle:     tx_unloaded = 8'd0;
      TxSof:      tx_unloaded = 8'd6 + 8'(u_frame_tx.length_q);
      TxStatus:   tx_unloaded = 8'd5 + 8'(u_frame_tx.length_q);
      TxSequence: tx_unloaded = 8'd4 + 8'(u_frame_tx.length_q);
      TxLength:   tx_unloaded = 8'd3 + 8'(u_frame_tx.length_q);
      TxPayload:  tx_unloaded = 8'd2 + 8'(u_frame_tx.remaining);
      TxCrcHi:    tx_unloaded = 8'd2;
      TxCrcLo:    tx_unloaded = 8'd1;
      default:    tx_unloaded = 8'd0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (checks_on) begin
      l_owed_count :
      assert (owed_q == (2'((exec_state != SIdle) && (exec_state != SPayload)) +
          2'(u_cmd_exec.busy_pending_q)));
      l_tx_bytes : assert (tx_bytes_left_q == (tx_unloaded + 8'(u_frame_tx.out_valid)));
      l_tx_payload_left : assert (!(tx_state == TxPayload) || (u_frame_tx.remaining != '0));
      l_tx_remaining_whole :
      assert (!((tx_state >= TxSof) && (tx_state <= TxLength)) ||
          (u_frame_tx.remaining == u_frame_tx.length_q));
      l_payload_together :
      assert (!(exec_state == SPayload) || ((tx_state >= TxSof) &&
          (tx_state <= TxPayload) && (u_cmd_exec.bytes_left_q == u_frame_tx.remaining) && (u_cmd_exec.bytes_left_q != 0)));
      l_header_state : assert (u_cmd_exec.hdr_valid_q == (exec_state == SHeader));
      l_byte_state : assert (u_cmd_exec.byte_valid_q == (exec_state == SPayload));
      l_tx_drain_full : assert (!(tx_state == TxDrain) || u_frame_tx.out_valid);
      l_tx_idle_empty : assert (!(tx_state == TxIdle) || !u_frame_tx.out_valid);
      l_settle_busy : assert (!u_cmd_exec.tx_settle_q || tx_busy);
    end
  end

  always_ff @(posedge clk) begin
    if (checks_on) begin
      l_halt_pulse_state : assert (!u_cmd_exec.halt_pulse_q || (exec_state == SCheck));
      l_run_state : assert (!u_cmd_exec.run_req_q || (exec_state == SHeader));
      l_reset_state : assert (!u_cmd_exec.reset_req_q || (exec_state == SHeader));
      l_reg_write_state : assert (!u_cmd_exec.reg_write_q || (exec_state == SHeader));
      l_step_state : assert (!u_cmd_exec.step_req_q || (exec_state == SStepPulse));
      l_ram_write_state : assert (!u_cmd_exec.ram_write_q || (exec_state == SRegWriteRam));
      l_prog_write_state : assert (!u_cmd_exec.prog_write_strobe_q || (exec_state == SProgWrite));
      l_mmio_write_state : assert (!u_cmd_exec.mmio_write_strobe_q || (exec_state == SMmioWrite));
      l_error_path :
      assert (!error_owed_q || ((u_cmd_exec.req_error_q != StatusAck) &&
          (exec_state == ((error_age_q == 2'd0) ? SCheck :
                          (error_age_q == 2'd1) ? SExecute : SHeader))));
      l_error_header_quiet :
      assert (!(error_owed_q && (error_age_q != 2'd0)) ||
          !(u_cmd_exec.run_req_q || u_cmd_exec.reset_req_q || u_cmd_exec.reg_write_q));
    end
  end

endmodule
