// ram_parity_checker: every RAM word is written with good parity unless the
// one-shot inversion was armed (never for the initialization), the arm clears
// at the write it inverts and at a core reset; a shadow of the parity stored
// in each word shows that a read returns what was written; a core parity
// fault comes only from an instruction that uses a RAM byte read with bad
// parity in Q3, and always from one; a host read reports bad parity exactly.
module ram_parity_checker
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 2
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        init_busy,
    input logic                        write_enable,
    input logic [    RamAddrWidth-1:0] write_addr,
    input logic [    RamWordWidth-1:0] write_data,
    input logic [    RamAddrWidth-1:0] read_addr,
    input logic [    RamWordWidth-1:0] read_data,
    input logic                        parity_inject,
    input logic                        reg_write_en,
    input logic [DbgRegIndexWidth-1:0] reg_index,
    input logic                        core_reset,
    input logic                        ram_read_phase,
    input logic                        boundary,
    input logic                        fault_ram_parity,
    input logic [                 5:0] insn_op,           // insn[13:8]: class and op
    input logic [  SfrSelectWidth-1:0] insn_select,       // insn[3:0]: the SFR of f
    input logic [       BankWidth-1:0] bank,
    input logic [    RamBankWidth-1:0] core_ram_bank,     // bank of the registered RAM address

    input logic host_read,
    input logic host_grant,
    input logic host_parity_error
);

  // Random initial state: the first clock edge can come before the
  // asynchronous reset has reached the flops, so checking starts one edge later.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;
  assign checks_off = rst || !armed;

  localparam int unsigned Depth = RAM_BANKS * RamBankRows;
  localparam int unsigned IndexWidth = $clog2(Depth);


  logic             inject_write;
  logic             write_bad;
  logic             read_bad;
  logic [Depth-1:0] stored_bad_q;  // parity stored wrong, per word
  logic             initialized_q;  // every word written since the reset
  logic             q3_read_bad_q;  // the RAM word read in Q3 had bad parity

  assign inject_write = reg_write_en && (reg_index == DbgRegParityInject);
  assign write_bad    = ^write_data;
  assign read_bad     = ^read_data;

  always_ff @(posedge clk) begin
    if (write_enable && (32'(write_addr) < Depth)) begin
      stored_bad_q[write_addr[IndexWidth-1:0]] <= write_bad;
    end
    if (ram_read_phase) begin
      q3_read_bad_q <= read_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      initialized_q <= 1'b0;
    end else if (!init_busy) begin
      initialized_q <= 1'b1;
    end
  end

  a_write_parity :
  assert property (@(posedge clk) disable iff (checks_off)
      write_enable |-> (write_bad == (parity_inject && !init_busy)))
  else $error("ram_parity: word written with bad parity without the arm");

  a_inject_one_shot :
  assert property (@(posedge clk) disable iff (checks_off)
      write_enable && !init_busy && !inject_write && !core_reset |=> !parity_inject)
  else $error("ram_parity: the inversion arm survived the write it inverted");

  a_inject_set_by_register :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      parity_inject
  ) |-> $past(
      inject_write
  ))
  else $error("ram_parity: the inversion arm set without its debug register write");

  // The arm falls only at a RAM write (the one it inverts), a core reset or
  // its own register write: a faulting instruction, which writes nothing,
  // keeps it.
  a_inject_kept :
  assert property (@(posedge clk) disable iff (checks_off) $fell(
      parity_inject
  ) |-> $past(
      write_enable || core_reset || inject_write
  ))
  else $error("ram_parity: the inversion arm fell without a RAM write, core reset or its write");

  a_inject_core_reset :
  assert property (@(posedge clk) disable iff (checks_off) core_reset |=> !parity_inject)
  else $error("ram_parity: a core reset left the inversion arm set");

  // The word read back carries the parity it was written with.
  a_read_as_written :
  assert property (@(posedge clk) disable iff (checks_off || !initialized_q)
      (32'(read_addr) < Depth) |-> (read_bad == stored_bad_q[read_addr[IndexWidth-1:0]]))
  else $error("ram_parity: word %0h reads parity other than written", read_addr);

  // The instructions that use the byte: byte-oriented ones with f except
  // MOVWF and CLRF (and the NOP/control codes of op 0000), every bit-oriented
  // one. A RAM target: BANK[4] = 0, or INDF in the SFR file.
  logic uses_byte;
  logic targets_ram;
  logic bank_exists;
  logic expected_fault;

  assign uses_byte = (insn_op[5:4] == ClassBit)
      || ((insn_op[5:4] == ClassByte) && (insn_op[3:0] != ByteOpMisc) && (insn_op[3:0] != ByteOpClr));
  assign targets_ram = !bank[BankWidth-1] || (insn_select == SfrIndf[SfrSelectWidth-1:0]);
  assign bank_exists = (32'(core_ram_bank) < RAM_BANKS);
  assign expected_fault = uses_byte && targets_ram && bank_exists && q3_read_bad_q;

  a_parity_fault_only_on_bad_use :
  assert property (@(posedge clk) disable iff (checks_off)
      boundary && fault_ram_parity |-> expected_fault)
  else $error("ram_parity: parity fault without a used RAM byte of bad parity");

  a_parity_fault_on_bad_use :
  assert property (@(posedge clk) disable iff (checks_off) boundary && expected_fault |-> fault_ram_parity)
  else $error("ram_parity: a used RAM byte of bad parity did not fault");

  a_host_parity_error :
  assert property (@(posedge clk) disable iff (checks_off)
      host_parity_error == (host_read && host_grant && read_bad))
  else $error("ram_parity: host parity error does not match the word granted");

endmodule
