// bridge_seq: one command per CMD write event: latch the command, do one
// register-port access, write the read data and the status byte back
// through the field port, and repeat a field write that lost.
module bridge_seq
  import mmio_bridge_pkg::*;
#(
    parameter int unsigned CMD_INDEX   = 8,
    parameter int unsigned RDATA_INDEX = 9,
    parameter int unsigned TARGETS     = 4,
    parameter int unsigned RETRY_LIMIT = 3
) (
    input  logic              clk,
    input  logic              rst,
           bridge_mmio_if.seq mmio,
           bridge_bus_if.seq  bus,
    output logic              busy,
    output logic              status_lost
);

  bridge_state_e                       state_q;
  logic          [                7:0] cmd_q;
  logic          [                7:0] addr_q;
  logic          [                7:0] wdata_q;
  logic          [                7:0] rdata_q;
  logic                                overrun_q;
  logic                                lost_q;
  logic          [RetryCountWidth-1:0] retry_q;
  logic                                status_lost_q;

  logic                                target_ok;
  logic                                cmd_ok;
  logic                                retry_left;
  logic          [                7:0] status_byte;

  assign target_ok = 32'(addr_q[7:6]) < TARGETS;
  assign cmd_ok = ((cmd_q == CmdWrite) || (cmd_q == CmdRead)) && target_ok;
  assign retry_left = (retry_q != RetryCountWidth'(RETRY_LIMIT));

  // A CMD write event in the clock of the status strobe counts as well.
  always_comb begin
    status_byte                   = '0;
    status_byte[StatusDoneBit]    = 1'b1;
    status_byte[StatusLostBit]    = lost_q;
    status_byte[StatusBadCmdBit]  = !cmd_ok;
    status_byte[StatusOverrunBit] = overrun_q || mmio.cmd_event;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q       <= StateIdle;
      cmd_q         <= '0;
      addr_q        <= '0;
      wdata_q       <= '0;
      rdata_q       <= '0;
      overrun_q     <= 1'b0;
      lost_q        <= 1'b0;
      retry_q       <= '0;
      status_lost_q <= 1'b0;
    end else begin
      status_lost_q <= 1'b0;
      if ((state_q != StateIdle) && mmio.cmd_event) begin
        overrun_q <= 1'b1;
      end
      unique case (state_q)
        StateIdle: begin
          if (mmio.cmd_event) begin
            cmd_q     <= mmio.cmd_value;
            addr_q    <= mmio.addr_value;
            wdata_q   <= mmio.wdata_value;
            overrun_q <= 1'b0;
            lost_q    <= 1'b0;
            state_q   <= StateIssue;
          end
        end
        StateIssue: begin
          retry_q <= '0;
          if (bus.read) begin
            rdata_q <= bus.rdata;
            state_q <= StateDataStrobe;
          end else begin
            state_q <= StateStatusStrobe;
          end
        end
        StateDataStrobe:   state_q <= StateDataWait;
        StateDataWait: begin
          if (mmio.field_lost && retry_left) begin
            retry_q <= retry_q + 1'b1;
            state_q <= StateDataStrobe;
          end else begin
            lost_q  <= mmio.field_lost;
            retry_q <= '0;
            state_q <= StateStatusStrobe;
          end
        end
        StateStatusStrobe: state_q <= StateStatusWait;
        StateStatusWait: begin
          if (mmio.field_lost && retry_left) begin
            retry_q <= retry_q + 1'b1;
            state_q <= StateStatusStrobe;
          end else begin
            status_lost_q <= mmio.field_lost;
            state_q       <= StateIdle;
          end
        end
        default:           state_q <= StateIdle;
      endcase
    end
  end

  assign bus.target = addr_q[7:6];
  assign bus.addr = addr_q[5:0];
  assign bus.wdata = wdata_q;
  assign bus.write = (state_q == StateIssue) && cmd_ok && (cmd_q == CmdWrite);
  assign bus.read = (state_q == StateIssue) && cmd_ok && (cmd_q == CmdRead);

  assign mmio.field_strobe = (state_q == StateDataStrobe) || (state_q == StateStatusStrobe);
  assign mmio.field_addr = (state_q == StateDataStrobe) ? (MmioFirst + 5'(RDATA_INDEX))
      : (MmioFirst + 5'(CMD_INDEX));
  assign mmio.field_data = (state_q == StateDataStrobe) ? rdata_q : status_byte;

  assign busy = (state_q != StateIdle);
  assign status_lost = status_lost_q;

endmodule
