// safe_out_regs: register file of overseer_safe_out: COMMAND, the
// configuration (written only in the safe state), the unlock key check, the
// software safe request and the read multiplexer.
module safe_out_regs
  import reg_port_pkg::*;
  import safe_out_pkg::*;
#(
    parameter int unsigned OUTPUTS = 8,
    parameter logic [OUTPUTS-1:0] SAFE_VALUE = '0
) (
    input logic             clk,
    input logic             rst,
          reg_port_if.slave port,
          safe_out_if.regs  link
);

  safe_out_timing_t                    timing_q;
  logic             [     OUTPUTS-1:0] tp_enable_q;
  logic                                armed_q;

  logic                                config_write;
  logic                                key_write;
  logic                                key_refused;
  logic             [RegDataWidth-1:0] status_byte;
  logic             [RegDataWidth-1:0] read_mux;

  assign config_write = port.write && link.safe;
  assign key_write = port.write && (port.addr == RegKey) && link.safe;
  // Any active cause refuses a key byte and disarms.
  assign key_refused = link.active != '0;

  assign link.unlock = key_write && !key_refused && armed_q && link.settled
      && (port.wdata == UnlockSecond);
  assign link.command_write = port.write && (port.addr == RegCommand) && !link.safe;
  assign link.command_data = port.wdata[OUTPUTS-1:0];
  // Entering the safe state is always allowed: no state gates the request.
  assign link.sw_request = port.write && (port.addr == RegSafeRequest)
      && port.wdata[SafeRequestBit];

  always_ff @(posedge clk) begin
    if (rst) begin
      timing_q    <= DefaultTiming;
      tp_enable_q <= '0;
      armed_q     <= 1'b0;
    end else begin
      if (config_write) begin
        unique case (port.addr)
          RegTpEnable:   tp_enable_q <= port.wdata[OUTPUTS-1:0];
          RegSettleLo:   timing_q.settle[7:0] <= port.wdata;
          RegSettleHi:   timing_q.settle[15:8] <= port.wdata;
          RegWidthLo:    timing_q.width[7:0] <= port.wdata;
          RegWidthHi:    timing_q.width[15:8] <= port.wdata;
          RegPeriodLo:   timing_q.period[7:0] <= port.wdata;
          RegPeriodHi:   timing_q.period[15:8] <= port.wdata;
          RegPrescaleLo: timing_q.prescale[7:0] <= port.wdata;
          RegPrescaleHi: timing_q.prescale[15:8] <= port.wdata;
          default:       ;
        endcase
      end
      // Armed only in the safe state and only while no cause is active; the
      // second byte, right or wrong, always disarms.
      if (!link.safe || key_refused) begin
        armed_q <= 1'b0;
      end else if (key_write) begin
        armed_q <= !armed_q && (port.wdata == UnlockFirst);
      end
    end
  end

  always_comb begin
    status_byte                   = '0;
    status_byte[StatusSafeBit]    = link.safe;
    status_byte[StatusArmedBit]   = armed_q;
    status_byte[StatusSettledBit] = link.settled;
    status_byte[StatusPulseBit]   = link.pulse;
  end

  always_comb begin
    read_mux = '0;
    unique case (port.addr)
      RegId:          read_mux = SafeOutId;
      RegStatus:      read_mux = status_byte;
      RegCause:       read_mux = RegDataWidth'(link.cause);
      RegActive:      read_mux = RegDataWidth'(link.active);
      RegCommand:     read_mux = RegDataWidth'(link.command);
      RegDrive:       read_mux = RegDataWidth'(link.drive);
      RegReadback:    read_mux = RegDataWidth'(link.readback);
      RegSafeValue:   read_mux = RegDataWidth'(SAFE_VALUE);
      RegRbFault:     read_mux = RegDataWidth'(link.rb_fault);
      RegTpFault:     read_mux = RegDataWidth'(link.tp_fault);
      RegTpEnable:    read_mux = RegDataWidth'(tp_enable_q);
      RegSettleLo:    read_mux = timing_q.settle[7:0];
      RegSettleHi:    read_mux = timing_q.settle[15:8];
      RegWidthLo:     read_mux = timing_q.width[7:0];
      RegWidthHi:     read_mux = timing_q.width[15:8];
      RegPeriodLo:    read_mux = timing_q.period[7:0];
      RegPeriodHi:    read_mux = timing_q.period[15:8];
      RegPrescaleLo:  read_mux = timing_q.prescale[7:0];
      RegPrescaleHi:  read_mux = timing_q.prescale[15:8];
      RegFaultCause:  read_mux = RegDataWidth'(link.fault_cause);
      RegFaultActive: read_mux = RegDataWidth'(link.fault_active);
      default:        read_mux = '0;
    endcase
  end

  assign port.rdata = port.read ? read_mux : '0;

  assign link.timing = timing_q;
  assign link.tp_enable = tp_enable_q;

endmodule
