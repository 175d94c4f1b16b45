// core_ports_checker: the debug register read returns the register that the
// debug address map names (reserved indices read 0), and the run state, PC
// and in-interrupt flag reach the debug port unchanged.
module core_ports_checker
  import overseer_pkg::*;
(
    input logic                        clk,
    input logic                        rst,
    input logic [DbgRegIndexWidth-1:0] reg_index,
    input logic [       DataWidth-1:0] reg_rdata,
    input logic [       DataWidth-1:0] w,
    input logic [       DataWidth-1:0] status,
    input logic [       BankWidth-1:0] bank,
    input logic [       DataWidth-1:0] fsr,
    input logic [       DataWidth-1:0] intcon,
    input logic [         PcWidth-1:0] pc,
    input logic [   StackPtrWidth-1:0] sp,
    input logic [         PcWidth-1:0] intreg,
    input logic                        int_en,
    input logic [       DataWidth-1:0] stack_rdata,
    input logic [  FaultCodeWidth-1:0] fault_code,
    input logic [         PcWidth-1:0] fault_pc,
    input logic                        core_running,
    input logic                        core_halted,
    input logic                        core_faulted,
    input logic                        port_running,
    input logic                        port_halted,
    input logic                        port_faulted,
    input logic [         PcWidth-1:0] port_pc,
    input logic                        port_in_interrupt
);

  // Random initial state: the first clock edge can come before the
  // asynchronous reset has reached the flops, so checking starts one edge later.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;
  assign checks_off = rst || !armed;

  // Each value zero-extended to the byte of the debug map.
  logic [DataWidth-1:0] expected_rdata;

  always_comb begin
    expected_rdata = '0;
    if (reg_index >= DbgRegStackFirst) begin
      expected_rdata = stack_rdata;
    end else begin
      case (reg_index)
        DbgRegW:         expected_rdata = w;
        DbgRegStatus:    expected_rdata = status;
        DbgRegBank:      expected_rdata = DataWidth'(bank);
        DbgRegFsr:       expected_rdata = fsr;
        DbgRegIntcon:    expected_rdata = intcon;
        DbgRegPcl:       expected_rdata = pc[PcLowWidth-1:0];
        DbgRegPch:       expected_rdata = DataWidth'(pc >> PcLowWidth);
        DbgRegSp:        expected_rdata = DataWidth'(sp);
        DbgRegIntRegL:   expected_rdata = intreg[PcLowWidth-1:0];
        DbgRegIntRegH:   expected_rdata = DataWidth'(intreg >> PcLowWidth);
        DbgRegIntEn:     expected_rdata = DataWidth'(int_en);
        DbgRegFaultCode: expected_rdata = DataWidth'(fault_code);
        DbgRegFaultPcL:  expected_rdata = fault_pc[PcLowWidth-1:0];
        DbgRegFaultPcH:  expected_rdata = DataWidth'(fault_pc >> PcLowWidth);
        default:         expected_rdata = '0;
      endcase
    end
  end

  a_register_read :
  assert property (@(posedge clk) disable iff (checks_off) reg_rdata == expected_rdata)
  else
    $error(
        "core_ports: debug register %0d reads %0h, not %0h", reg_index, reg_rdata, expected_rdata
    );

  a_run_state_out :
  assert property (@(posedge clk) disable iff (checks_off)
      {port_running, port_halted, port_faulted} == {core_running, core_halted, core_faulted})
  else $error("core_ports: run state on the debug port differs from the core's");

  a_pc_out :
  assert property (@(posedge clk) disable iff (checks_off)
      (port_pc == pc) && (port_in_interrupt == !int_en))
  else $error("core_ports: PC or in-interrupt on the debug port differs from the core's");

endmodule
