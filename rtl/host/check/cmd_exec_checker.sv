// cmd_exec_checker: assertions of cmd_exec, bound to every instance. From its
// own count of owed responses, busy slot and last frame it checks the
// handshakes, one response per descriptor, busy and retransmission, payload
// ownership, no effect of a frame-level NAK, run-control pulses, halt timing,
// and writes and program-memory accesses only while the core is halted.
module cmd_exec_checker
  import overseer_pkg::*;
(
    input logic clk,
    input logic rst,
    // Command descriptor
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [7:0] cmd_error,
    input logic [7:0] cmd_command,
    input logic [7:0] cmd_seq,
    input logic [15:0] cmd_crc,
    input logic [LengthWidth-1:0] cmd_length,
    input logic [MaxPayload-1:0][7:0] cmd_payload,
    input logic payload_hold,
    input logic payload_in_use,  // cmd_exec reads the payload in this clock
    // Response port
    input logic hdr_valid,
    input logic hdr_ready,
    input logic [7:0] rsp_status,
    input logic [7:0] rsp_seq,
    input logic [LengthWidth-1:0] rsp_length,
    input logic byte_valid,
    input logic byte_ready,
    input logic [7:0] byte_data,
    input logic rsp_idle,
    // Debug port
    input logic halt_req,
    input logic run_req,
    input logic step_req,
    input logic reset_req,
    input logic halted,
    input logic faulted,
    input logic reg_write,
    input logic ram_read,
    input logic ram_write,
    input logic [RamAddrWidth-1:0] ram_addr,
    input logic [7:0] ram_wdata,
    input logic ram_grant,
    // Program-memory port
    input logic [PcWidth-1:0] prog_addr,
    input logic prog_read_enable,
    input logic prog_write_strobe,
    // MMIO port
    input logic [MmioIndexWidth-1:0] mmio_index,
    input logic mmio_read_strobe,
    input logic mmio_write_strobe
);

  // Longest time from a descriptor to its header with frame_tx idle: a
  // 32-byte RAM read while running (a grant in three clocks of every four).
  localparam int unsigned AnswerClocksMax = 128;

  function automatic logic changes_state(input logic [7:0] command);
    return command inside {CmdHalt, CmdRun, CmdStep, CmdResetCore, CmdRegWrite, CmdProgWrite,
                           CmdMmioWrite};
  endfunction

  logic                        cmd_take;
  logic                        hdr_take;
  logic                        byte_take;
  logic                        owed_any;
  logic                        halt_frame;
  logic                        retransmission;
  logic [            1:0]      owed_count;  // descriptors taken, header not yet taken
  logic                        busy_owed;  // a busy NAK owed, header not yet taken
  logic [            7:0]      busy_seq;
  logic                        busy_on_line;  // the NakBusy header taken, frame_tx not done
  logic                        exec_owed;  // the executed descriptor's header not yet taken
  logic [            7:0]      exec_seq;
  logic [            7:0]      exec_error;  // the executed descriptor's frame-level code
  logic [LengthWidth-1:0]      exec_length;
  logic [ MaxPayload-1:0][7:0] exec_payload;  // its payload as handed over
  logic [            7:0]      exec_command;
  logic [           15:0]      exec_crc;
  logic                        exec_repeat;  // the executed descriptor is a retransmission
  logic                        last_valid;
  logic                        last_changes_state;
  logic [            7:0]      last_seq;
  logic [           15:0]      last_crc;
  logic [LengthWidth-1:0]      bytes_owed;
  logic [            7:0]      wait_clocks;

  assign cmd_take = cmd_valid && cmd_ready;
  assign hdr_take = hdr_valid && hdr_ready;
  assign byte_take = byte_valid && byte_ready;
  // A response is owed from the taking of a descriptor until frame_tx is idle.
  assign owed_any = (owed_count != '0) || !rsp_idle;
  assign halt_frame = cmd_take && (cmd_error == StatusAck) && (cmd_command == CmdHalt);
  assign retransmission = last_valid && last_changes_state && (cmd_seq == last_seq) &&
      (cmd_crc == last_crc);

  // ---------------------------------------------------------------------------
  // The checker's own bookkeeping, from the interface signals only
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      owed_count <= '0;
      busy_owed <= 1'b0;
      busy_seq <= '0;
      busy_on_line <= 1'b0;
      exec_owed <= 1'b0;
      exec_seq <= '0;
      exec_error <= StatusAck;
      exec_length <= '0;
      exec_command <= '0;
      exec_crc <= '0;
      exec_repeat <= 1'b0;
      last_valid <= 1'b0;
      last_changes_state <= 1'b0;
      last_seq <= '0;
      last_crc <= '0;
    end else begin
      owed_count <= owed_count + 2'(cmd_take) - 2'(hdr_take);
      if (cmd_take && owed_any) begin
        busy_owed <= 1'b1;
        busy_seq  <= cmd_seq;
      end else if (cmd_take) begin
        exec_owed <= 1'b1;
        exec_seq <= cmd_seq;
        exec_error <= cmd_error;
        exec_length <= cmd_length;
        exec_command <= cmd_error == StatusAck ? cmd_command : 8'h00;
        exec_crc <= cmd_crc;
        exec_repeat <= (cmd_error == StatusAck) && retransmission;
      end
      if (hdr_take && exec_owed) begin
        exec_owed <= 1'b0;
        if ((rsp_status == StatusAck) && !exec_repeat) begin
          last_valid <= 1'b1;
          last_changes_state <= changes_state(exec_command);
          last_seq <= exec_seq;
          last_crc <= exec_crc;
        end
      end else if (hdr_take) begin
        busy_owed <= 1'b0;
      end
      if (hdr_take) begin
        busy_on_line <= !exec_owed;
      end else if (rsp_idle) begin
        busy_on_line <= 1'b0;
      end
    end
  end

  // The executed descriptor's payload, data only
  always_ff @(posedge clk) begin
    if (cmd_take && !owed_any) begin
      exec_payload <= cmd_payload;
    end
  end

  function automatic logic payload_unchanged(input logic [MaxPayload-1:0][7:0] now,
                                             input logic [MaxPayload-1:0][7:0] taken,
                                             input logic [LengthWidth-1:0] length);
    for (int index = 0; index < MaxPayload; index++) begin
      if ((LengthWidth'(index) < length) && (now[index] != taken[index])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Payload bytes still owed for the last header taken by frame_tx
  always_ff @(posedge clk) begin
    if (rst) begin
      bytes_owed <= '0;
    end else if (hdr_take) begin
      bytes_owed <= rsp_length;
    end else if (byte_take) begin
      bytes_owed <= bytes_owed - 1'b1;
    end
  end

  // Clocks an owed response has waited for its header while frame_tx was idle
  always_ff @(posedge clk) begin
    if (rst || (owed_count == '0) || hdr_valid || !rsp_idle) begin
      wait_clocks <= '0;
    end else if (wait_clocks != '1) begin
      wait_clocks <= wait_clocks + 1'b1;
    end
  end

  // A top-level clock gets a random start value in simulation, which can look
  // like a rising edge at time 0, before reset has reached any flop.
  default clocking checker_clock @(posedge clk);
  endclocking
  default disable iff (rst || $time == 0);

  // ---------------------------------------------------------------------------
  // Response port handshakes
  // ---------------------------------------------------------------------------
  a_hdr_held :
  assert property (hdr_valid && !hdr_ready |=> hdr_valid && $stable(
      rsp_status
  ) && $stable(
      rsp_seq
  ) && $stable(
      rsp_length
  ))
  else $error("response header dropped or changed before hdr_ready");

  a_byte_held :
  assert property (byte_valid && !byte_ready |=> byte_valid && $stable(byte_data))
  else $error("payload byte dropped or changed before byte_ready");

  // Together these give exactly LEN byte beats between two headers.
  a_hdr_after_payload :
  assert property (hdr_valid |-> bytes_owed == '0 && !byte_valid)
  else $error("header offered before the previous payload was complete");

  a_byte_only_owed :
  assert property (byte_valid |-> bytes_owed != '0)
  else $error("payload byte offered beyond the header's LEN");

  a_nak_empty :
  assert property (hdr_valid && (rsp_status != StatusAck) |-> rsp_length == '0)
  else $error("NAK response with a payload");

  a_length_max :
  assert property (hdr_valid |-> rsp_length <= LengthWidth'(MaxResponsePayload))
  else $error("response LEN above the largest response payload");

  // ---------------------------------------------------------------------------
  // One response per descriptor, busy slot, retransmission
  // ---------------------------------------------------------------------------
  a_response_has_descriptor :
  assert property (hdr_valid |-> owed_count != '0)
  else $error("response header without a descriptor to answer");

  a_owed_at_most_two :
  assert property (owed_count <= 2'd2)
  else $error("more than one executed and one busy descriptor owed");

  a_response_in_time :
  assert property (32'(wait_clocks) < AnswerClocksMax)
  else $error("owed response not offered in time");

  // Ready is low exactly while a busy NAK is owed or still on the line.
  a_cmd_ready :
  assert property (cmd_ready == !(busy_owed || (busy_on_line && !rsp_idle)))
  else $error("cmd_ready does not follow the busy slot");

  a_busy_after_exec :
  assert property (hdr_valid && busy_owed && !exec_owed |-> rsp_status == NakBusy && rsp_seq == busy_seq)
  else $error("owed busy NAK answered with another status or SEQ");

  // NakBusy answers an executed descriptor only when frame_rx marked it so
  // (a payload byte dropped under the hold).
  a_exec_answer_first :
  assert property (hdr_valid && exec_owed |-> rsp_seq == exec_seq &&
      ((rsp_status != NakBusy) || (exec_error == NakBusy)))
  else $error("executed descriptor not answered first, or answered NakBusy");

  a_frame_nak_kept :
  assert property (hdr_valid && exec_owed && (exec_error != StatusAck) |-> rsp_status == exec_error)
  else $error("a frame-level NAK descriptor answered with another status");

  // A descriptor with an error status has no effect at all.
  a_frame_nak_no_effect :
  assert property (exec_owed && (exec_error != StatusAck) |-> !(halt_req || run_req || step_req ||
          reset_req || reg_write || ram_write || prog_write_strobe || mmio_write_strobe))
  else $error("a frame-level NAK descriptor changed the block");

  a_frame_nak_passed :
  assert property (hdr_valid && exec_owed && (exec_command == 8'h00) |-> rsp_status != StatusAck)
  else $error("a frame-level NAK descriptor answered with ACK");

  // A retransmitted state-changing frame is answered without a second effect.
  a_retransmit_no_effect :
  assert property (exec_owed && exec_repeat |-> !(halt_req || run_req || step_req || reset_req || reg_write ||
          ram_write || prog_write_strobe || mmio_write_strobe))
  else $error("retransmitted frame executed again");

  a_retransmit_ack :
  assert property (hdr_valid && exec_owed && exec_repeat |-> rsp_status == StatusAck)
  else $error("retransmission not answered with the stored ACK");

  // ---------------------------------------------------------------------------
  // Payload ownership: the payload that cmd_exec still reads is held and is
  // the one handed over with the descriptor
  // ---------------------------------------------------------------------------
  a_payload_held_in_use :
  assert property (exec_owed && payload_in_use && (exec_length != '0) |-> payload_hold)
  else $error("payload read by cmd_exec without payload_hold");

  a_payload_in_use_unchanged :
  assert property (exec_owed && payload_in_use |-> payload_unchanged(
      cmd_payload, exec_payload, exec_length
  ))
  else $error("payload byte changed while cmd_exec still reads it");

  a_hold_only_owed :
  assert property (payload_hold |-> exec_owed)
  else $error("payload_hold without a descriptor in execution");

  // ---------------------------------------------------------------------------
  // Run control: one-clock pulses, one at a time, only where the core acts
  // ---------------------------------------------------------------------------
  a_halt_pulse :
  assert property (halt_req |=> !halt_req)
  else $error("halt_req longer than one clock");

  a_run_pulse :
  assert property (run_req |=> !run_req)
  else $error("run_req longer than one clock");

  a_step_pulse :
  assert property (step_req |=> !step_req)
  else $error("step_req longer than one clock");

  a_reset_pulse :
  assert property (reset_req |=> !reset_req)
  else $error("reset_req longer than one clock");

  a_reg_write_pulse :
  assert property (reg_write |=> !reg_write)
  else $error("reg_write longer than one clock");

  a_one_request :
  assert property ($onehot0(
      {
        halt_req,
        run_req,
        step_req,
        reset_req,
        reg_write,
        ram_read,
        ram_write,
        prog_read_enable,
        prog_write_strobe,
        mmio_read_strobe,
        mmio_write_strobe
      }
  ))
  else $error("more than one request to the core, program memory or MMIO at a time");

  // The HALT path: cmd_if.valid one clock after the last byte's beat (frame_rx),
  // halt_req one clock after that, so the request is within 2 clocks.
  a_halt_timing :
  assert property (halt_frame && !owed_any && !retransmission && !halted |=> halt_req || halted)
  else $error("halt_req not in the clock after an executed HALT descriptor");

  a_halt_from_frame :
  assert property (halt_req |-> $past(halt_frame && !owed_any))
  else $error("halt_req without a HALT frame in the clock before");

  a_halt_only_running :
  assert property (halt_req |-> !halted)
  else $error("halt_req while halted");

  a_halt_ack_halted :
  assert property (hdr_valid && exec_owed && !exec_repeat && (exec_command == CmdHalt) |-> halted)
  else $error("HALT answered before the core halted");

  a_run_only_halted :
  assert property (run_req |-> halted && !faulted)
  else $error("run_req while running or faulted");

  a_step_only_halted :
  assert property (step_req |-> halted && !faulted)
  else $error("step_req while running or faulted");

  a_step_ack_halted :
  assert property (hdr_valid && exec_owed && !exec_repeat && (exec_command == CmdStep) &&
      (rsp_status == StatusAck) |-> halted)
  else $error("STEP answered before the core halted again");

  // ---------------------------------------------------------------------------
  // Data RAM and core registers: pokes only while halted
  // ---------------------------------------------------------------------------
  a_reg_write_halted :
  assert property (reg_write |-> halted)
  else $error("reg_write while the core is not halted");

  a_ram_write_halted :
  assert property (ram_write |-> halted)
  else $error("ram_write while the core is not halted");

  a_ram_read_held :
  assert property (ram_read && !ram_grant |=> ram_read && $stable(ram_addr))
  else $error("RAM read request dropped or moved before ram_grant");

  a_ram_write_held :
  assert property (ram_write && !ram_grant |=> ram_write && $stable(ram_addr) && $stable(ram_wdata))
  else $error("RAM write request dropped or changed before ram_grant");

  // ---------------------------------------------------------------------------
  // Program memory: only while halted (the bus is the core's otherwise)
  // ---------------------------------------------------------------------------
  a_prog_write_halted :
  assert property (prog_write_strobe |-> halted)
  else $error("program write strobe while the core owns the bus");

  // A read holds its address through the clock in which the data is sampled,
  // as a fetch does; the core cannot take the bus back in that clock.
  a_prog_read_held :
  assert property (prog_read_enable |-> halted ##1 (halted && !prog_read_enable && $stable(
      prog_addr
  )))
  else $error("program read address not held for the sampling clock, or core owns the bus");

  // ---------------------------------------------------------------------------
  // MMIO
  // ---------------------------------------------------------------------------
  a_mmio_read_pulse :
  assert property (mmio_read_strobe |=> !mmio_read_strobe)
  else $error("MMIO read strobe longer than one clock");

  a_mmio_write_pulse :
  assert property (mmio_write_strobe |=> !mmio_write_strobe)
  else $error("MMIO write strobe longer than one clock");

  a_mmio_index :
  assert property (mmio_read_strobe || mmio_write_strobe |-> mmio_index < MmioIndexWidth'(MmioCount))
  else $error("MMIO strobe with an index outside 0..9");

endmodule
