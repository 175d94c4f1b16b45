// core_ports: the core's side of the debug port and of the fetch bus. Passes
// the run-control requests and the host's RAM requests in, the run state out,
// reads the core registers by debug index, and drives the fetch address and
// read enable from the PC and phase registers.
module core_ports
  import overseer_pkg::*;
(
    dbg_if.core         dbg,
    prog_mem_if.master  fetch,
    core_phase_if.fetch phase_bus,
    core_ctrl_if.debug  ctrl,
    core_state_if.debug state,
    core_ram_if.host    ram
);

  // ---------------------------------------------------------------------------
  // Program memory: the PC register and the registered read enable (Q1 only)
  // ---------------------------------------------------------------------------
  assign fetch.addr           = state.pc;
  assign fetch.read_enable    = phase_bus.fetch_enable;
  assign fetch.write_strobe   = 1'b0;
  assign fetch.write_data     = '0;

  // ---------------------------------------------------------------------------
  // Debug port
  // ---------------------------------------------------------------------------
  assign ctrl.halt_req        = dbg.halt_req;
  assign ctrl.run_req         = dbg.run_req;
  assign ctrl.step_req        = dbg.step_req;
  assign ctrl.reset_req       = dbg.reset_req;
  assign ctrl.reg_write       = dbg.reg_write;
  assign ctrl.reg_index       = dbg.reg_index;
  assign ctrl.reg_wdata       = dbg.reg_wdata;
  assign ram.host_read        = dbg.ram_read;
  assign ram.host_write       = dbg.ram_write;
  assign ram.host_addr        = dbg.ram_addr;
  assign ram.host_wdata       = dbg.ram_wdata;

  assign dbg.running          = ctrl.running;
  assign dbg.halted           = ctrl.halted;
  assign dbg.faulted          = ctrl.faulted;
  assign dbg.fault_code       = ctrl.fault_code;
  assign dbg.fault_pc         = ctrl.fault_pc;
  assign dbg.pc               = state.pc;
  assign dbg.in_interrupt     = !state.int_en;
  assign dbg.halt_cause       = ctrl.halt_cause;
  assign dbg.ram_rdata        = ram.host_rdata;
  assign dbg.ram_grant        = ram.host_grant;
  assign dbg.ram_parity_error = ram.host_parity_error;

  // Every debug register at its index, zero-extended; unused indices read 0.
  // Registers change only at the edge ending Q4 (or while halted), so the
  // view in any clock is one state between two instructions.
  always_comb begin
    dbg.reg_view = '0;
    dbg.reg_view[DbgRegW] = state.w;
    dbg.reg_view[DbgRegStatus] = state.status;
    dbg.reg_view[DbgRegBank] = DataWidth'(state.bank);
    dbg.reg_view[DbgRegFsr] = state.fsr;
    dbg.reg_view[DbgRegIntcon] = state.intcon;
    dbg.reg_view[DbgRegPcl] = state.pc[PcLowWidth-1:0];
    dbg.reg_view[DbgRegPch] = DataWidth'(state.pc[PcWidth-1-:PcHighWidth]);
    dbg.reg_view[DbgRegSp] = DataWidth'(state.sp);
    dbg.reg_view[DbgRegIntRegL] = state.intreg[PcLowWidth-1:0];
    dbg.reg_view[DbgRegIntRegH] = DataWidth'(state.intreg[PcWidth-1-:PcHighWidth]);
    dbg.reg_view[DbgRegIntEn] = DataWidth'(state.int_en);
    dbg.reg_view[DbgRegFaultCode] = DataWidth'(ctrl.fault_code);
    dbg.reg_view[DbgRegFaultPcL] = ctrl.fault_pc[PcLowWidth-1:0];
    dbg.reg_view[DbgRegFaultPcH] = DataWidth'(ctrl.fault_pc[PcWidth-1-:PcHighWidth]);
    dbg.reg_view[DbgRegHaltCause] = DataWidth'(ctrl.halt_cause);
    dbg.reg_view[DbgRegParityInject] = DataWidth'(ram.parity_inject);
    dbg.reg_view[DbgRegBp0L] = state.bp_addr[0][PcLowWidth-1:0];
    dbg.reg_view[DbgRegBp0H] = DataWidth'(state.bp_addr[0][PcWidth-1-:PcHighWidth]);
    dbg.reg_view[DbgRegBp1L] = state.bp_addr[1][PcLowWidth-1:0];
    dbg.reg_view[DbgRegBp1H] = DataWidth'(state.bp_addr[1][PcWidth-1-:PcHighWidth]);
    dbg.reg_view[DbgRegBpEnable] = DataWidth'(state.bp_enable);
    for (int entry = 0; entry < StackDepth; entry++) begin
      dbg.reg_view[32'(DbgRegStackFirst)+2*entry] = state.stack_entries[entry][PcLowWidth-1:0];
      dbg.reg_view[32'(DbgRegStackFirst)+2*entry+1] =
          DataWidth'(state.stack_entries[entry][PcWidth-1-:PcHighWidth]);
    end
  end

endmodule
