// core_formal: proof harness of seq_core with every input free: the phase
// ring, a halted core's lack of effect, the halt latency and the stack pointer.
module core_formal
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 1
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        boot_halt,
    input logic [        IrqCount-1:0] irq,
    input logic [       InsnWidth-1:0] rom_data,
    input logic [       DataWidth-1:0] mmio_read_data,
    input logic                        halt_req,
    input logic                        run_req,
    input logic                        step_req,
    input logic                        reset_req,
    input logic [DbgRegIndexWidth-1:0] reg_index,
    input logic                        reg_write,
    input logic [       DataWidth-1:0] reg_wdata,
    input logic                        ram_read,
    input logic                        ram_write,
    input logic [    RamAddrWidth-1:0] ram_addr,
    input logic [       DataWidth-1:0] ram_wdata
);

  prog_mem_if fetch ();
  mmio_cpu_if mmio ();
  dbg_if dbg ();

  assign fetch.read_data = rom_data;
  assign mmio.read_data  = mmio_read_data;
  assign dbg.halt_req    = halt_req;
  assign dbg.run_req     = run_req;
  assign dbg.step_req    = step_req;
  assign dbg.reset_req   = reset_req;
  assign dbg.reg_index   = reg_index;
  assign dbg.reg_write   = reg_write;
  assign dbg.reg_wdata   = reg_wdata;
  assign dbg.ram_read    = ram_read;
  assign dbg.ram_write   = ram_write;
  assign dbg.ram_addr    = ram_addr;
  assign dbg.ram_wdata   = ram_wdata;

  seq_core #(
      .RAM_BANKS(RAM_BANKS)
  ) u_core (
      .clk      (clk),
      .rst      (rst),
      .boot_halt(boot_halt),
      .irq      (irq),
      .fetch    (fetch),
      .mmio     (mmio),
      .dbg      (dbg)
  );

  // cmd_exec raises at most one run-control request in a clock (its checker
  // asserts it); a halt request together with a start is not a legal input.
  logic [3:0] requests;
  assign requests = {halt_req, run_req, step_req, reset_req};
  always_comb assume ((requests & (requests - 1'b1)) == '0);

  // The first clock is a reset clock; every clock after it is checked.
  logic first;
  logic checks_on;

  formal_reset u_formal_reset (
      .clk      (clk),
      .rst      (rst),
      .first    (first),
      .checks_on(checks_on)
  );

  // Names of the core's run state and phase.
  logic [3:0] phase;
  logic running;
  logic halted;
  logic commit;
  assign phase   = u_core.u_phase_gen.phase_q;
  assign running = u_core.u_run_ctrl.running_q;
  assign halted  = u_core.u_run_ctrl.halted_q;
  assign commit  = u_core.u_run_ctrl.commit;

  // ---------------------------------------------------------------------------
  // Values of the previous clock
  // ---------------------------------------------------------------------------
  logic                                  prev_valid_q;
  logic [              3:0]              prev_phase_q;
  logic                                  prev_running_q;
  logic                                  prev_halted_q;
  logic                                  prev_reset_req_q;
  logic                                  prev_debug_write_q;
  logic [   StackDepth-1:0][PcWidth-1:0] prev_stack_q;
  logic [StackPtrWidth-1:0]              prev_sp_q;

  always_ff @(posedge clk) begin
    prev_valid_q       <= checks_on;
    prev_phase_q       <= phase;
    prev_running_q     <= running;
    prev_halted_q      <= halted;
    prev_reset_req_q   <= reset_req;
    prev_debug_write_q <= u_core.u_run_ctrl.ctrl.reg_write_en;
    prev_stack_q       <= u_core.u_pc_stack.stack_q;
    prev_sp_q          <= u_core.u_pc_stack.sp_q;
  end

  function automatic logic [3:0] phase_after(input logic [3:0] current);
    unique case (current)
      PHASE_Q1: return PHASE_Q2;
      PHASE_Q2: return PHASE_Q3;
      PHASE_Q3: return PHASE_Q4;
      default:  return PHASE_Q1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Halt latency: clocks since a halt request reached a running core
  // ---------------------------------------------------------------------------
  localparam int unsigned HaltLatencyMax = 4;
  logic       halt_waiting_q;
  logic [2:0] halt_wait_q;

  always_ff @(posedge clk) begin
    if (rst || reset_req || halted) begin
      halt_waiting_q <= 1'b0;
      halt_wait_q    <= '0;
    end else if (halt_req || halt_waiting_q) begin
      halt_waiting_q <= 1'b1;
      halt_wait_q    <= halt_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (checks_on) begin
      // Phase ring: one-hot; steps Q1..Q4 while running, holds while halted,
      // returns to Q1 on a core reset.
      a_phase_one_hot : assert ((phase != '0) && ((phase & (phase - 1'b1)) == '0));
      if (prev_valid_q) begin
        a_phase_steps :
        assert (!(prev_running_q && !prev_reset_req_q) || (phase == phase_after(prev_phase_q)));
        a_phase_holds : assert (prev_running_q || prev_reset_req_q || (phase == prev_phase_q));
        a_phase_restart : assert (!prev_reset_req_q || (phase == PHASE_Q1));
      end
      // A halted core neither commits nor writes RAM, MMIO or the stack.
      a_halted_no_commit : assert (!(halted && commit));
      a_halted_no_core_ram_write : assert (!(halted && u_core.u_regfile.core_ram_write));
      a_halted_no_mmio_write : assert (!(halted && mmio.write_strobe));
      if (prev_valid_q) begin
        a_halted_stack_kept :
        assert (!(prev_halted_q && !prev_debug_write_q && !prev_reset_req_q) ||
            ((u_core.u_pc_stack.stack_q == prev_stack_q) && (u_core.u_pc_stack.sp_q == prev_sp_q)));
      end
      // Halt request to halted within 4 clocks.
      a_halt_latency : assert (!(halt_waiting_q && (32'(halt_wait_q) >= HaltLatencyMax)) || halted);
      // The stack pointer stays within 0..8.
      a_sp_range : assert (32'(u_core.u_pc_stack.sp_q) <= StackDepth);
    end
  end

endmodule
