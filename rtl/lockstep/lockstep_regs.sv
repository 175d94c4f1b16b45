// lockstep_regs: register port of lockstep_cmp. Read-only state, and the
// self-test start command; no read has a side effect.
module lockstep_regs
  import reg_port_pkg::*;
  import lockstep_pkg::*;
#(
    parameter int unsigned GROUPS = 4,
    parameter int unsigned DELAY  = 2
) (
    reg_port_if.slave       port,
    lockstep_status_if.regs status
);

  logic [RegDataWidth-1:0] status_byte;
  logic [RegDataWidth-1:0] read_mux;

  assign status.st_start = port.write && (port.addr == RegCtrl) && port.wdata[CtrlStStartBit];

  always_comb begin
    status_byte                      = '0;
    status_byte[StatusComparingBit]  = status.comparing;
    status_byte[StatusErrorBit]      = status.error;
    status_byte[StatusStBusyBit]     = status.st_busy;
    status_byte[StatusStDoneBit]     = status.st_done;
    status_byte[StatusStLastFailBit] = status.st_last_fail;
    status_byte[StatusStAbortBit]    = status.st_abort;
    status_byte[StatusStErrorBit]    = status.st_error;
  end

  always_comb begin
    read_mux = '0;
    unique case (port.addr)
      RegId:         read_mux = LockstepId;
      RegStatus:     read_mux = status_byte;
      RegSyndrome:   read_mux = RegDataWidth'(status.syndrome);
      RegStSyndrome: read_mux = RegDataWidth'(status.st_syndrome);
      RegConfig:     read_mux = {4'(DELAY), 4'(GROUPS)};
      default:       read_mux = '0;
    endcase
  end

  assign port.rdata = port.read ? read_mux : '0;

endmodule
