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
    input logic [HaltCauseWidth-1:0]      halt_cause,
    input logic [   DbgRegCount-1:0][7:0] reg_view,
    input logic                           ram_parity_error,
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
  assign dbg.halt_cause         = halt_cause;
  assign dbg.reg_view           = reg_view;
  assign dbg.ram_rdata          = ram_rdata;
  assign dbg.ram_parity_error   = ram_parity_error;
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
  logic first;
  logic checks_on;

  formal_reset u_formal_reset (
      .clk      (clk),
      .rst      (rst),
      .first    (first),
      .checks_on(checks_on)
  );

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
  // States by name, from the probes bound into the units
  // (cmd_exec_state_probe.sv).
  logic [7:0] tx_unloaded;  // bytes frame_tx has still to load, by its state
  logic       tx_header_to_length;  // SOF..LENGTH: the payload not yet begun

  assign tx_header_to_length = u_frame_tx.u_state_probe.sof || u_frame_tx.u_state_probe.status ||
      u_frame_tx.u_state_probe.sequence_number || u_frame_tx.u_state_probe.length;

  always_comb begin
    tx_unloaded = 8'd0;
    if (u_frame_tx.u_state_probe.sof) tx_unloaded = 8'd6 + 8'(u_frame_tx.length_q);
    if (u_frame_tx.u_state_probe.status) tx_unloaded = 8'd5 + 8'(u_frame_tx.length_q);
    if (u_frame_tx.u_state_probe.sequence_number) tx_unloaded = 8'd4 + 8'(u_frame_tx.length_q);
    if (u_frame_tx.u_state_probe.length) tx_unloaded = 8'd3 + 8'(u_frame_tx.length_q);
    if (u_frame_tx.u_state_probe.payload) tx_unloaded = 8'd2 + 8'(u_frame_tx.remaining);
    if (u_frame_tx.u_state_probe.crc_hi) tx_unloaded = 8'd2;
    if (u_frame_tx.u_state_probe.crc_lo) tx_unloaded = 8'd1;
  end

  always_ff @(posedge clk) begin
    if (checks_on) begin
      l_owed_count :
      assert (owed_q == (2'(!u_cmd_exec.u_state_probe.idle && !u_cmd_exec.u_state_probe.payload) +
          2'(u_cmd_exec.busy_pending_q)));
      l_tx_bytes : assert (tx_bytes_left_q == (tx_unloaded + 8'(u_frame_tx.out_valid)));
      l_tx_payload_left :
      assert (!u_frame_tx.u_state_probe.payload || (u_frame_tx.remaining != '0));
      l_tx_remaining_whole :
      assert (!tx_header_to_length || (u_frame_tx.remaining == u_frame_tx.length_q));
      l_payload_together :
      assert (!u_cmd_exec.u_state_probe.payload ||
          ((tx_header_to_length || u_frame_tx.u_state_probe.payload) &&
           (u_cmd_exec.bytes_left_q == u_frame_tx.remaining) && (u_cmd_exec.bytes_left_q != '0)));
      l_header_state : assert (u_cmd_exec.hdr_valid_q == u_cmd_exec.u_state_probe.header);
      l_byte_state : assert (u_cmd_exec.byte_valid_q == u_cmd_exec.u_state_probe.payload);
      l_tx_drain_full : assert (!u_frame_tx.u_state_probe.drain || u_frame_tx.out_valid);
      l_tx_idle_empty : assert (!u_frame_tx.u_state_probe.idle || !u_frame_tx.out_valid);
      l_settle_busy : assert (!u_cmd_exec.tx_settle_q || tx_busy);
      l_halt_pulse_state : assert (!u_cmd_exec.halt_pulse_q || u_cmd_exec.u_state_probe.check);
      l_run_state : assert (!u_cmd_exec.run_req_q || u_cmd_exec.u_state_probe.header);
      l_reset_state : assert (!u_cmd_exec.reset_req_q || u_cmd_exec.u_state_probe.header);
      l_reg_write_state : assert (!u_cmd_exec.reg_write_q || u_cmd_exec.u_state_probe.header);
      l_step_state : assert (!u_cmd_exec.step_req_q || u_cmd_exec.u_state_probe.step_pulse);
      l_ram_write_state :
      assert (!u_cmd_exec.ram_write_q || u_cmd_exec.u_state_probe.reg_write_ram);
      l_prog_write_state :
      assert (!u_cmd_exec.prog_write_strobe_q || u_cmd_exec.u_state_probe.prog_write);
      l_mmio_write_state :
      assert (!u_cmd_exec.mmio_write_strobe_q || u_cmd_exec.u_state_probe.mmio_write);
      l_error_path :
      assert (!error_owed_q || ((u_cmd_exec.req_error_q != StatusAck) &&
          ((error_age_q == 2'd0) ? u_cmd_exec.u_state_probe.check :
           (error_age_q == 2'd1) ? u_cmd_exec.u_state_probe.execute :
                                   u_cmd_exec.u_state_probe.header)));
      l_error_header_quiet :
      assert (!(error_owed_q && (error_age_q != 2'd0)) ||
          !(u_cmd_exec.run_req_q || u_cmd_exec.reset_req_q || u_cmd_exec.reg_write_q));
    end
  end

endmodule
