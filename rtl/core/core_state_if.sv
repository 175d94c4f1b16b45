// core_state_if: the architectural registers, each driven by the unit that
// owns it; read by the other units, the debug register mux and the
// observation points. They change only at the edge ending Q4 or while halted.
interface core_state_if;
  import overseer_pkg::*;

  logic [DataWidth-1:0] w;
  logic [DataWidth-1:0] status;
  logic [BankWidth-1:0] bank;
  logic [DataWidth-1:0] fsr;
  logic [DataWidth-1:0] intcon;
  logic int_en;
  logic [PcWidth-1:0] pc;  // address of the instruction in execution, or the next one
  logic [PcWidth-1:0] pc_plus1;
  logic [StackPtrWidth-1:0] sp;
  logic [PcWidth-1:0] intreg;
  logic [StackDepth-1:0][PcWidth-1:0] stack_entries;  // every return-address entry
  logic [BreakpointCount-1:0][PcWidth-1:0] bp_addr;  // hardware breakpoint addresses
  logic [BreakpointCount-1:0] bp_enable;

  modport regfile(  // regfile
      output w,
      output status,
      output bank,
      output fsr,
      input intcon,
      input pc_plus1
  );
  modport irq(  // irq_ctrl
      output intcon,
      output int_en
  );
  modport pcstack(  // pc_stack
      output pc,
      output pc_plus1,
      output sp,
      output intreg,
      output stack_entries,
      output bp_addr,
      output bp_enable
  );
  modport ctrl(  // run_ctrl
      input pc
  );
  modport debug(  // core_ports: debug register read mux and fetch address
      input w,
      input status,
      input bank,
      input fsr,
      input intcon,
      input int_en,
      input pc,
      input sp,
      input intreg,
      input stack_entries,
      input bp_addr,
      input bp_enable
  );
endinterface
