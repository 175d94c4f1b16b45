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
  assign fetch.addr         = state.pc;
  assign fetch.read_enable  = phase_bus.fetch_enable;
  assign fetch.write_strobe = 1'b0;
  assign fetch.write_data   = '0;

  // ---------------------------------------------------------------------------
  // Debug port
  // ---------------------------------------------------------------------------
  assign ctrl.halt_req      = dbg.halt_req;
  assign ctrl.run_req       = dbg.run_req;
  assign ctrl.step_req      = dbg.step_req;
  assign ctrl.reset_req     = dbg.reset_req;
  assign ctrl.reg_write     = dbg.reg_write;
  assign ctrl.reg_index     = dbg.reg_index;
  assign ctrl.reg_wdata     = dbg.reg_wdata;
  assign ram.host_read      = dbg.ram_read;
  assign ram.host_write     = dbg.ram_write;
  assign ram.host_addr      = dbg.ram_addr;
  assign ram.host_wdata     = dbg.ram_wdata;

  assign dbg.running        = ctrl.running;
  assign dbg.halted         = ctrl.halted;
  assign dbg.faulted        = ctrl.faulted;
  assign dbg.fault_code     = ctrl.fault_code;
  assign dbg.fault_pc       = ctrl.fault_pc;
  assign dbg.pc             = state.pc;
  assign dbg.in_interrupt   = !state.int_en;
  assign dbg.ram_rdata      = ram.host_rdata;
  assign dbg.ram_grant      = ram.host_grant;

  // Registers change only at the edge ending Q4, so the mux output is a value
  // between two instructions in any clock.
  always_comb begin
    unique case (dbg.reg_index)
      DbgRegW:         dbg.reg_rdata = state.w;
      DbgRegStatus:    dbg.reg_rdata = state.status;
      DbgRegBank:      dbg.reg_rdata = DataWidth'(state.bank);
      DbgRegFsr:       dbg.reg_rdata = state.fsr;
      DbgRegIntcon:    dbg.reg_rdata = state.intcon;
      DbgRegPcl:       dbg.reg_rdata = state.pc[PcLowWidth-1:0];
      DbgRegPch:       dbg.reg_rdata = DataWidth'(state.pc[PcWidth-1-:PcHighWidth]);
      DbgRegSp:        dbg.reg_rdata = DataWidth'(state.sp);
      DbgRegIntRegL:   dbg.reg_rdata = state.intreg[PcLowWidth-1:0];
      DbgRegIntRegH:   dbg.reg_rdata = DataWidth'(state.intreg[PcWidth-1-:PcHighWidth]);
      DbgRegIntEn:     dbg.reg_rdata = DataWidth'(state.int_en);
      DbgRegFaultCode: dbg.reg_rdata = DataWidth'(ctrl.fault_code);
      DbgRegFaultPcL:  dbg.reg_rdata = ctrl.fault_pc[PcLowWidth-1:0];
      DbgRegFaultPcH:  dbg.reg_rdata = DataWidth'(ctrl.fault_pc[PcWidth-1-:PcHighWidth]);
      default: begin
        dbg.reg_rdata = (dbg.reg_index >= DbgRegStackFirst) ? state.stack_rdata : '0;
      end
    endcase
  end

endmodule
