// seq_core_checker: the core-level timing of the four-phase cycle: four clocks
// an instruction, phase held at Q1 while halted, the fetch address stable
// through the instruction, RAM and MMIO strobes in their phases, and no
// architectural change before the edge ending Q4.
module seq_core_checker
  import overseer_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
    input logic [              3:0] phase,
    input logic                     running,
    input logic                     halted,
    input logic                     reset_req,
    input logic                     squash,
    input logic                     boundary,
    input logic                     commit,
    input logic                     irq_take,
    input logic [  RamRowWidth-1:0] ir_file_addr,
    input logic [ RamAddrWidth-1:0] core_ram_addr,
    input logic [      PcWidth-1:0] fetch_addr,
    input logic                     fetch_read_enable,
    input logic                     fetch_write_strobe,
    input logic                     ram_write_enable,
    input logic                     mmio_read_strobe,
    input logic                     mmio_write_strobe,
    input logic                     obs_retire,
    input logic [      PcWidth-1:0] obs_pc,
    input logic [    DataWidth-1:0] obs_w,
    input logic [    DataWidth-1:0] obs_status,
    input logic [    BankWidth-1:0] obs_bank,
    input logic [    DataWidth-1:0] obs_fsr,
    input logic [    DataWidth-1:0] obs_intcon,
    input logic [StackPtrWidth-1:0] obs_sp,
    input logic                     obs_int_en,
    input logic [      PcWidth-1:0] obs_intreg
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops, so checking starts once the reset has been seen at a clock edge.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) begin
    if (rst) armed <= 1'b1;
  end
  assign checks_off = rst || !armed;

  logic in_q1;
  logic in_q2;
  logic in_q3;
  logic in_q4;

  assign in_q1 = (phase == PHASE_Q1);
  assign in_q2 = (phase == PHASE_Q2);
  assign in_q3 = (phase == PHASE_Q3);
  assign in_q4 = (phase == PHASE_Q4);

  a_four_clocks :
  assert property (@(posedge clk) disable iff (checks_off || reset_req)
      running && in_q1 |=> running && in_q2 ##1 running && in_q3 ##1 running && in_q4 ##1 in_q1)
  else $error("seq_core: an instruction did not take Q1..Q4");

  a_halted_at_q1 :
  assert property (@(posedge clk) disable iff (checks_off) halted |-> in_q1)
  else $error("seq_core: halted outside Q1");

  a_no_advance_halted :
  assert property (@(posedge clk) disable iff (checks_off) halted && !reset_req |=> $stable(phase))
  else $error("seq_core: phase advanced while halted");

  a_fetch_addr_stable :
  assert property (@(posedge clk) disable iff (checks_off) running && !in_q1 |-> $stable(
      fetch_addr
  ))
  else $error("seq_core: fetch address changed inside an instruction");

  a_read_enable_q1 :
  assert property (@(posedge clk) disable iff (checks_off) fetch_read_enable == (running && in_q1))
  else $error("seq_core: read enable not exactly Q1 of a running core");

  a_no_core_rom_write :
  assert property (@(posedge clk) disable iff (checks_off) !fetch_write_strobe)
  else $error("seq_core: core drove the program-memory write strobe");

  a_ram_write_q4_or_halted :
  assert property (@(posedge clk) disable iff (checks_off)
      ram_write_enable |-> (running && in_q4) || halted)
  else $error("seq_core: RAM write outside Q4 while running");

  a_mmio_read_q3 :
  assert property (@(posedge clk) disable iff (checks_off) mmio_read_strobe |-> running && in_q3)
  else $error("seq_core: MMIO read strobe outside Q3");

  a_mmio_write_q4 :
  assert property (@(posedge clk) disable iff (checks_off) mmio_write_strobe |-> running && in_q4)
  else $error("seq_core: MMIO write strobe outside Q4");

  a_retire_q4 :
  assert property (@(posedge clk) disable iff (checks_off) obs_retire |-> running && in_q4 && !squash)
  else $error("seq_core: retire outside Q4 or in a squashed slot");

  a_no_squash_halted :
  assert property (@(posedge clk) disable iff (checks_off) halted |-> !squash)
  else $error("seq_core: a squashed slot is pending while halted");

  // The RAM address registered at the end of Q2 is the one the instruction
  // register, BANK and FSR decode to through Q3 and Q4.
  logic expected_indf;
  logic [RamAddrWidth-1:0] expected_ram_addr;

  assign expected_indf = obs_bank[BankWidth-1] && (ir_file_addr[SfrSelectWidth-1:0] == SfrIndf[SfrSelectWidth-1:0]);
  assign expected_ram_addr = expected_indf ?
      {obs_bank[RamBankWidth-1:1], obs_fsr} : {obs_bank[RamBankWidth-1:0], ir_file_addr};

  a_ram_addr_of_insn :
  assert property (@(posedge clk) disable iff (checks_off)
      running && (in_q3 || in_q4) |-> (core_ram_addr == expected_ram_addr))
  else $error("seq_core: registered RAM address does not match the instruction");

  // A halted core neither commits nor writes MMIO (RAM: regfile_checker;
  // stack: pc_stack_checker).
  a_halted_no_commit :
  assert property (@(posedge clk) disable iff (checks_off) halted |-> !commit && !mmio_write_strobe)
  else $error("seq_core: a halted core committed or wrote MMIO");

  a_retire_commits :
  assert property (@(posedge clk) disable iff (checks_off) obs_retire |-> commit)
  else $error("seq_core: retire without a commit");

  // A faulting instruction has no effect: no RAM or MMIO write, no register
  // change (IF bits may still be set by hardware), and the core halts.
  a_fault_no_write :
  assert property (@(posedge clk) disable iff (checks_off)
      boundary && !commit |-> !ram_write_enable && !mmio_write_strobe)
  else $error("seq_core: a faulting instruction wrote RAM or MMIO");

  a_fault_no_change :
  assert property (@(posedge clk) disable iff (checks_off) boundary && !commit |=> halted && $stable(
      {obs_pc, obs_w, obs_status, obs_bank, obs_fsr,
      obs_intcon[7:4], obs_sp, obs_int_en, obs_intreg}
  ))
  else $error("seq_core: a faulting instruction changed architectural state");

  a_entry_at_vector :
  assert property (@(posedge clk) disable iff (checks_off || reset_req)
      irq_take |=> (obs_pc == IrqVector) && !obs_int_en)
  else $error("seq_core: interrupt entry did not go to the vector with INT_EN = 0");

  a_sp_range :
  assert property (@(posedge clk) disable iff (checks_off) 32'(obs_sp) <= StackDepth)
  else $error("seq_core: SP above 8");

  // IF bits may be set by hardware at any edge; everything else waits for Q4.
  a_no_change_before_q4 :
  assert property (@(posedge clk) disable iff (checks_off) running && !in_q4 && !reset_req |=> $stable(
      {obs_pc, obs_w, obs_status, obs_bank, obs_fsr,
      obs_intcon[7:4], obs_sp, obs_int_en, obs_intreg}
  ) && (($past(
      obs_intcon[3:0]
  ) & ~obs_intcon[3:0]) == '0))
  else $error("seq_core: architectural state changed before Q4");

endmodule
