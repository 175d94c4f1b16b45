// core_ports_checker: every byte of the debug register view is the register
// that the debug address map names (unused indices read 0), and the run
// state, PC, halt cause and in-interrupt flag reach the debug port unchanged.
module core_ports_checker
  import overseer_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst,
    input logic [    DbgRegCount-1:0][DataWidth-1:0] reg_view,
    input logic [      DataWidth-1:0]                w,
    input logic [      DataWidth-1:0]                status,
    input logic [      BankWidth-1:0]                bank,
    input logic [      DataWidth-1:0]                fsr,
    input logic [      DataWidth-1:0]                intcon,
    input logic [        PcWidth-1:0]                pc,
    input logic [  StackPtrWidth-1:0]                sp,
    input logic [        PcWidth-1:0]                intreg,
    input logic                                      int_en,
    input logic [     StackDepth-1:0][  PcWidth-1:0] stack,
    input logic [ FaultCodeWidth-1:0]                fault_code,
    input logic [        PcWidth-1:0]                fault_pc,
    input logic [ HaltCauseWidth-1:0]                halt_cause,
    input logic                                      parity_inject,
    input logic [BreakpointCount-1:0][  PcWidth-1:0] bp_addr,
    input logic [BreakpointCount-1:0]                bp_enable,
    input logic [ HaltCauseWidth-1:0]                port_halt_cause,
    input logic                                      core_running,
    input logic                                      core_halted,
    input logic                                      core_faulted,
    input logic                                      port_running,
    input logic                                      port_halted,
    input logic                                      port_faulted,
    input logic [        PcWidth-1:0]                port_pc,
    input logic                                      port_in_interrupt
);

  // Random initial state: the first clock edge can come before the
  // asynchronous reset has reached the flops, so checking starts one edge later.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;
  assign checks_off = rst || !armed;

  // Each value zero-extended to the byte of the debug map, by index.
  function automatic logic [DataWidth-1:0] expected_byte(int unsigned index);
    logic [PcWidth-1:0] entry;
    entry = stack[(index-32'(DbgRegStackFirst))/2];
    if (index >= 32'(DbgRegStackFirst) && index <= 32'(DbgRegStackLast)) begin
      return (index % 2 == 0) ? entry[PcLowWidth-1:0] : DataWidth'(entry >> PcLowWidth);
    end
    case (index)
      32'(DbgRegW):            return w;
      32'(DbgRegStatus):       return status;
      32'(DbgRegBank):         return DataWidth'(bank);
      32'(DbgRegFsr):          return fsr;
      32'(DbgRegIntcon):       return intcon;
      32'(DbgRegPcl):          return pc[PcLowWidth-1:0];
      32'(DbgRegPch):          return DataWidth'(pc >> PcLowWidth);
      32'(DbgRegSp):           return DataWidth'(sp);
      32'(DbgRegIntRegL):      return intreg[PcLowWidth-1:0];
      32'(DbgRegIntRegH):      return DataWidth'(intreg >> PcLowWidth);
      32'(DbgRegIntEn):        return DataWidth'(int_en);
      32'(DbgRegFaultCode):    return DataWidth'(fault_code);
      32'(DbgRegFaultPcL):     return fault_pc[PcLowWidth-1:0];
      32'(DbgRegFaultPcH):     return DataWidth'(fault_pc >> PcLowWidth);
      32'(DbgRegHaltCause):    return DataWidth'(halt_cause);
      32'(DbgRegParityInject): return DataWidth'(parity_inject);
      32'(DbgRegBp0L):         return bp_addr[0][PcLowWidth-1:0];
      32'(DbgRegBp0H):         return DataWidth'(bp_addr[0] >> PcLowWidth);
      32'(DbgRegBp1L):         return bp_addr[1][PcLowWidth-1:0];
      32'(DbgRegBp1H):         return DataWidth'(bp_addr[1] >> PcLowWidth);
      32'(DbgRegBpEnable):     return DataWidth'(bp_enable);
      default:                 return '0;
    endcase
  endfunction

  for (genvar index = 0; index < DbgRegCount; index++) begin : g_view
    a_register_view :
    assert property (@(posedge clk) disable iff (checks_off) reg_view[index] == expected_byte(
        index
    ))
    else
      $error(
          "core_ports: debug register %0d reads %0h, not %0h",
          index,
          reg_view[index],
          expected_byte(
              index
          )
      );
  end

  a_halt_cause_out :
  assert property (@(posedge clk) disable iff (checks_off) port_halt_cause == halt_cause)
  else $error("core_ports: halt cause on the debug port differs from the core's");

  a_run_state_out :
  assert property (@(posedge clk) disable iff (checks_off)
      {port_running, port_halted, port_faulted} == {core_running, core_halted, core_faulted})
  else $error("core_ports: run state on the debug port differs from the core's");

  a_pc_out :
  assert property (@(posedge clk) disable iff (checks_off)
      (port_pc == pc) && (port_in_interrupt == !int_en))
  else $error("core_ports: PC or in-interrupt on the debug port differs from the core's");

endmodule
