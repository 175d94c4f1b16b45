// core_formal: proof harness of seq_core with every input free. Control
// properties: the phase ring, a halted core's lack of effect, the halt
// latency and the stack pointer. Debug properties (PROVE_DEBUG): an
// instruction at an enabled breakpoint never reaches its boundary after a
// start unless it is the start's first, and a RAM word written without the
// parity-inversion arm reads back as written, with good parity.
module core_formal
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS   = 1,
    parameter bit          PROVE_DEBUG = 1'b0  // 0: control properties, 1: debug properties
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
    input logic [       DataWidth-1:0] ram_wdata,
    input logic [    RamAddrWidth-1:0] watch_addr       // the RAM word the parity proof follows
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

  if (!PROVE_DEBUG) begin : g_control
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
        a_halt_latency :
        assert (!(halt_waiting_q && (32'(halt_wait_q) >= HaltLatencyMax)) || halted);
        // The stack pointer stays within 0..8.
        a_sp_range : assert (32'(u_core.u_pc_stack.sp_q) <= StackDepth);
      end
    end

  end

  if (PROVE_DEBUG) begin : g_debug
    // The watched word is one fixed address of the RAM, chosen freely.
    logic [RamAddrWidth-1:0] watch_addr_q;
    always_ff @(posedge clk) watch_addr_q <= watch_addr;
    always_comb if (!first) assume (watch_addr == watch_addr_q);
    always_comb assume (32'(watch_addr) < RAM_BANKS * RamBankRows);

    // ---------------------------------------------------------------------------
    // Breakpoints: the slot a start begins, and its PC
    // ---------------------------------------------------------------------------
    logic                                    halted;
    logic                                    boundary;
    logic                                    squash;
    logic [        PcWidth-1:0]              pc;
    logic [BreakpointCount-1:0][PcWidth-1:0] bp_addr;
    logic [BreakpointCount-1:0]              bp_enable;
    logic                                    at_breakpoint;
    logic                                    first_slot_q;
    logic [        PcWidth-1:0]              start_pc_q;

    assign halted    = u_core.u_run_ctrl.halted_q;
    assign boundary  = u_core.u_run_ctrl.boundary;
    assign squash    = u_core.u_pc_stack.skip_pending_q;
    assign pc        = u_core.u_pc_stack.pc_q;
    assign bp_addr   = u_core.u_pc_stack.bp_addr_q;
    assign bp_enable = u_core.u_pc_stack.bp_enable_q;

    logic after_at_breakpoint;  // the word after PC is at an enabled breakpoint
    always_comb begin
      at_breakpoint = 1'b0;
      after_at_breakpoint = 1'b0;
      for (int bp = 0; bp < BreakpointCount; bp++) begin
        if (bp_enable[bp] && (bp_addr[bp] == pc)) at_breakpoint = 1'b1;
        if (bp_enable[bp] && (bp_addr[bp] == PcWidth'(pc + 1'b1))) after_at_breakpoint = 1'b1;
      end
    end

    // While halted the next slot is the first of a start; its boundary ends
    // it. The start PC is the PC in the first running clock (a debug write in
    // the last halted clock may have moved it).
    logic start_pending_q;
    always_ff @(posedge clk) begin
      if (rst || reset_req) begin
        first_slot_q <= 1'b0;
      end else if (halted) begin
        first_slot_q <= 1'b1;
      end else if (boundary) begin
        first_slot_q <= 1'b0;
      end
      start_pending_q <= halted;
      if (start_pending_q && !halted) start_pc_q <= pc;
    end

    // ---------------------------------------------------------------------------
    // Parity: the last word written to the watched address
    // ---------------------------------------------------------------------------
    logic                    write_enable;
    logic [RamAddrWidth-1:0] write_addr;
    logic [RamWordWidth-1:0] write_word;
    logic                    inversion_armed;
    logic [RamAddrWidth-1:0] read_addr;
    logic [RamWordWidth-1:0] read_word;
    logic                    written_good_q;  // last write to the word was unarmed
    logic [RamWordWidth-1:0] written_word_q;

    assign write_enable    = u_core.ram_bus.write_enable;
    assign write_addr      = u_core.ram_bus.write_addr;
    assign write_word      = u_core.ram_bus.write_data;
    assign inversion_armed = u_core.ram_bus.parity_inject && !u_core.ctrl_bus.ram_init_busy;
    assign read_addr       = u_core.ram_bus.read_addr;
    assign read_word       = u_core.ram_bus.read_data;

    always_ff @(posedge clk) begin
      if (write_enable && (write_addr == watch_addr)) begin
        written_good_q <= !inversion_armed;
        written_word_q <= write_word;
      end
    end

    // The initialization writes every word once after a block reset; until it
    // has written the watched one, that word holds whatever it held before.
    logic watch_written_q;
    always_ff @(posedge clk) begin
      if (rst) watch_written_q <= 1'b0;
      else if (write_enable && (write_addr == watch_addr)) watch_written_q <= 1'b1;
    end

    logic good_word_held;
    assign good_word_held = watch_written_q && written_good_q;

    always_ff @(posedge clk) begin
      if (checks_on) begin
        a_breakpoint_not_executed :
        assert (!(boundary && !squash && at_breakpoint) || (first_slot_q && (pc == start_pc_q)));
        // Lemmas: after the first slot of a start, a slot that is not squashed
        // is never at a breakpoint, and a squashed slot is never followed by
        // one (the boundary checked both).
        l_halted_at_q1 : assert (!halted || (u_core.u_phase_gen.phase_q == PHASE_Q1));
        l_halted_no_squash : assert (!halted || !squash);
        l_start_pc_kept : assert (halted || !first_slot_q || start_pending_q || (pc == start_pc_q));
        l_slot_off_breakpoint : assert (halted || first_slot_q || squash || !at_breakpoint);
        l_squashed_slot_off_breakpoint :
        assert (halted || first_slot_q || !squash || !after_at_breakpoint);
        // Every writer (initialization, core, host) stores good parity unless
        // the one-shot inversion is armed.
        a_write_good_parity : assert (!write_enable || inversion_armed || !(^write_word));
        // A word written without the arm reads back as written, good parity.
        a_read_back_as_written :
        assert (!(good_word_held && (read_addr == watch_addr)) || (read_word == written_word_q));
        a_read_back_good_parity :
        assert (!(good_word_held && (read_addr == watch_addr)) || !(^read_word));
        l_stored_as_written :
        assert (!good_word_held || (u_core.u_data_ram.storage[watch_addr] == written_word_q));
        l_written_good : assert (!good_word_held || !(^written_word_q));
      end
    end

  end

endmodule
