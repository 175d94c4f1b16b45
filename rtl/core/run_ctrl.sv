// run_ctrl: boot strap, halt/run/step/reset from the debug port, the fault
// latch, and the boundary decision at the edge ending Q4, in order: fault,
// next PC, interrupt entry, halt.
module run_ctrl
  import overseer_pkg::*;
(
    input logic              clk,
    input logic              rst,
    input logic              boot_halt,  // synchronized strap
          core_phase_if.ctrl phase_bus,
          core_ctrl_if.ctrl  ctrl,
          core_state_if.ctrl state
);

  // Clocks after reset until the strap has crossed the two-flop synchronizer
  // of the top (its output is forced to "halt" while reset is asserted).
  localparam int unsigned BootSettleClocks = 2;
  localparam int unsigned BootCountWidth = $clog2(BootSettleClocks + 1);

  logic                        halted_q;
  logic                        running_q;
  logic                        halt_pending_q;
  logic                        step_q;
  logic                        boot_wait_q;
  logic   [BootCountWidth-1:0] boot_count_q;
  fault_e                      fault_code_q;
  logic                        faulted_q;
  logic   [       PcWidth-1:0] fault_pc_q;

  logic                        phase_q2;
  logic                        phase_q3;
  logic                        phase_q4;
  logic                        boundary;
  logic                        fault_any;
  fault_e                      fault_found;
  logic                        commit;
  logic                        halt_at_boundary;
  logic                        host_start;
  logic                        boot_settled;
  logic                        boot_start;
  logic                        fault_stop;
  logic                        run_next;

  assign phase_q2 = (phase_bus.phase == PHASE_Q2);
  assign phase_q3 = (phase_bus.phase == PHASE_Q3);
  assign phase_q4 = (phase_bus.phase == PHASE_Q4);
  // A core reset abandons the instruction in flight: no capture, no strobe,
  // no commit in the request clock.
  assign boundary = running_q & phase_q4 & !ctrl.reset_req;

  assign fault_any = ctrl.fault_undefined
                   | ctrl.fault_stack_overflow
                   | ctrl.fault_stack_underflow
                   | ctrl.fault_retfie_outside
                   | ctrl.fault_ram_range;

  always_comb begin
    fault_found = FAULT_NONE;
    if (ctrl.fault_undefined) begin
      fault_found = FAULT_UNDEFINED_OPCODE;
    end else if (ctrl.fault_stack_overflow) begin
      fault_found = FAULT_STACK_OVERFLOW;
    end else if (ctrl.fault_stack_underflow) begin
      fault_found = FAULT_STACK_UNDERFLOW;
    end else if (ctrl.fault_retfie_outside) begin
      fault_found = FAULT_RETFIE_OUTSIDE;
    end else if (ctrl.fault_ram_range) begin
      fault_found = FAULT_RAM_RANGE;
    end
  end

  assign commit = boundary & !fault_any;
  assign halt_at_boundary = commit & (ctrl.halt_req | halt_pending_q | step_q);

  // RUN and STEP are refused while faulted; the strap starts the core once.
  assign host_start = !faulted_q & (ctrl.run_req | ctrl.step_req);
  assign boot_settled = boot_wait_q & (boot_count_q == BootCountWidth'(BootSettleClocks));
  assign boot_start = boot_settled & !boot_halt & !ctrl.halt_req;

  // The core stops at a boundary on a fault, a halt request or a completed
  // step; it starts on RUN, STEP or the settled strap. running = !halted.
  assign fault_stop = boundary & fault_any;
  always_comb begin
    if (ctrl.reset_req) begin
      run_next = 1'b0;
    end else if (halted_q) begin
      run_next = host_start | boot_start;
    end else begin
      run_next = !(fault_stop | halt_at_boundary);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      halted_q  <= 1'b1;
      running_q <= 1'b0;
    end else begin
      halted_q  <= !run_next;
      running_q <= run_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || ctrl.reset_req) begin
      halt_pending_q <= 1'b0;
      step_q         <= 1'b0;
    end else if (halted_q) begin
      halt_pending_q <= 1'b0;
      step_q         <= ctrl.step_req & host_start;
    end else if (fault_stop || halt_at_boundary) begin
      halt_pending_q <= 1'b0;
      step_q         <= 1'b0;
    end else if (ctrl.halt_req) begin
      halt_pending_q <= 1'b1;
    end
  end

  // The boot wait ends at the settled strap or at any host request.
  always_ff @(posedge clk) begin
    if (rst) begin
      boot_wait_q  <= 1'b1;
      boot_count_q <= '0;
    end else if (ctrl.reset_req || ctrl.halt_req || ctrl.run_req || ctrl.step_req || boot_settled)
    begin
      boot_wait_q <= 1'b0;
    end else if (boot_wait_q) begin
      boot_count_q <= boot_count_q + 1'b1;
    end
  end

  // Only the first fault is latched; only a core reset clears it.
  always_ff @(posedge clk) begin
    if (rst || ctrl.reset_req) begin
      fault_code_q <= FAULT_NONE;
      faulted_q    <= 1'b0;
      fault_pc_q   <= '0;
    end else if (fault_stop) begin
      fault_code_q <= fault_found;
      faulted_q    <= 1'b1;
      fault_pc_q   <= state.pc;
    end
  end

  assign phase_bus.advance     = running_q;
  assign phase_bus.restart     = ctrl.reset_req;
  assign phase_bus.run_next    = run_next;

  assign ctrl.running          = running_q;
  assign ctrl.halted           = halted_q;
  assign ctrl.faulted          = faulted_q;
  assign ctrl.fault_code       = fault_code_q;
  assign ctrl.fault_pc         = fault_pc_q;
  // Placeholder until the halt-cause register lands.
  assign ctrl.halt_cause       = HALT_CAUSE_NONE;
  assign ctrl.fetch_capture    = running_q & phase_q2 & !ctrl.reset_req;
  assign ctrl.exec_capture     = running_q & phase_q3 & !ctrl.reset_req;
  assign ctrl.ram_read_phase   = running_q & phase_q3;
  assign ctrl.slot_active      = running_q & !phase_q4 & !ctrl.reset_req;
  assign ctrl.boundary         = boundary;
  assign ctrl.commit           = commit;
  assign ctrl.halt_at_boundary = halt_at_boundary;
  assign ctrl.irq_take         = commit & ctrl.irq_due;
  assign ctrl.reg_write_en     = halted_q & ctrl.reg_write;
  assign ctrl.core_reset       = ctrl.reset_req;

endmodule
