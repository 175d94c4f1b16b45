// run_ctrl: boot strap, halt/run/step/reset from the debug port, the fault
// latch, the halt cause, and the boundary decision at the edge ending Q4, in
// order: fault, next PC, interrupt entry, halt (request, step, breakpoint).
// Nothing starts before the RAM initialization after a block reset has ended.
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

  logic                             halted_q;
  logic                             running_q;
  logic                             halt_pending_q;
  logic                             step_q;
  logic                             boot_wait_q;
  logic                             strap_taken_q;
  logic                             strap_halt_q;
  logic        [BootCountWidth-1:0] boot_count_q;
  logic                             strap_settled;
  halt_cause_e                      halt_cause_q;
  halt_cause_e                      stop_cause;
  fault_e                           fault_code_q;
  logic                             faulted_q;
  logic        [       PcWidth-1:0] fault_pc_q;

  logic                             phase_q2;
  logic                             phase_q3;
  logic                             phase_q4;
  logic                             boundary;
  logic                             fault_any;
  fault_e                           fault_found;
  logic                             commit;
  logic                             halt_at_boundary;
  logic                             host_start;
  logic                             boot_start;
  logic                             fault_stop;
  logic                             run_next;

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
                   | ctrl.fault_ram_range
                   | ctrl.fault_ram_parity;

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
    end else if (ctrl.fault_ram_parity) begin
      fault_found = FAULT_RAM_PARITY;
    end
  end

  assign commit = boundary & !fault_any;
  assign halt_at_boundary = commit & (ctrl.halt_req | halt_pending_q | step_q
                                     | (|ctrl.breakpoint_hit));

  // RUN and STEP are refused while faulted and ignored during the RAM
  // initialization. The strap is taken once, as soon as the synchronizer
  // carries the pin's value, so later pin changes have no effect; a strap of
  // 0 starts the core in the clock of the last initialization write, so that
  // the first fetch is in the clock after it.
  assign host_start = !faulted_q & !ctrl.ram_init_busy & (ctrl.run_req | ctrl.step_req);
  assign strap_settled = !strap_taken_q & (boot_count_q == BootCountWidth'(BootSettleClocks));
  assign boot_start = boot_wait_q & ctrl.ram_init_last & !strap_halt_q & !ctrl.halt_req;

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

  // The boot wait ends at the end of the initialization, or earlier at a
  // core reset or a halt request (both keep the core halted).
  always_ff @(posedge clk) begin
    if (rst) begin
      boot_wait_q <= 1'b1;
    end else if (ctrl.reset_req || ctrl.halt_req || ctrl.ram_init_last) begin
      boot_wait_q <= 1'b0;
    end
  end

  // The strap register: "halt" until the settled synchronizer output is taken.
  always_ff @(posedge clk) begin
    if (rst) begin
      boot_count_q  <= '0;
      strap_taken_q <= 1'b0;
      strap_halt_q  <= 1'b1;
    end else if (strap_settled) begin
      strap_taken_q <= 1'b1;
      strap_halt_q  <= boot_halt;
    end else if (!strap_taken_q) begin
      boot_count_q <= boot_count_q + 1'b1;
    end
  end

  // Why the core stops at a boundary that commits, in the order of the
  // specification: breakpoint 0, breakpoint 1, HALT request, step complete.
  always_comb begin
    if (ctrl.breakpoint_hit[0]) begin
      stop_cause = HALT_CAUSE_BREAK0;
    end else if (ctrl.breakpoint_hit[1]) begin
      stop_cause = HALT_CAUSE_BREAK1;
    end else if (ctrl.halt_req || halt_pending_q) begin
      stop_cause = HALT_CAUSE_HALT;
    end else begin
      stop_cause = HALT_CAUSE_STEP;
    end
  end

  // During the boot wait the cause follows the strap register, so it is BOOT
  // or NONE when the initialization ends. It changes only when the core stops.
  always_ff @(posedge clk) begin
    if (rst) begin
      halt_cause_q <= HALT_CAUSE_BOOT;
    end else if (ctrl.reset_req) begin
      halt_cause_q <= HALT_CAUSE_RESET;
    end else if (fault_stop) begin
      halt_cause_q <= HALT_CAUSE_FAULT;
    end else if (halt_at_boundary) begin
      halt_cause_q <= stop_cause;
    end else if (boot_wait_q) begin
      halt_cause_q <= strap_halt_q ? HALT_CAUSE_BOOT : HALT_CAUSE_NONE;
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
  assign ctrl.halt_cause       = halt_cause_q;
  assign ctrl.fetch_capture    = running_q & phase_q2 & !ctrl.reset_req;
  assign ctrl.exec_capture     = running_q & phase_q3 & !ctrl.reset_req;
  assign ctrl.ram_read_phase   = running_q & phase_q3;
  assign ctrl.boundary         = boundary;
  assign ctrl.commit           = commit;
  assign ctrl.halt_at_boundary = halt_at_boundary;
  assign ctrl.irq_take         = commit & ctrl.irq_due;
  assign ctrl.reg_write_en     = halted_q & ctrl.reg_write;
  assign ctrl.core_reset       = ctrl.reset_req;

endmodule
