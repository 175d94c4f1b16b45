// rom_scrub_select_props: the select rule of overseer_rom_scrub as clocked
// immediate assertions for SymbiYosys, bound into the top: the select is
// never 1 in a clock with rom_re, rom_we or core_running = 0, in the clock
// after rom_re, or in a clock after an edge in reset; every memory pin then
// carries the sequencer's value; the write side and read data are wires.
module rom_scrub_select_props
  import rom_scrub_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic [RomAddrWidth-1:0] rom_addr,
    input logic                    rom_re,
    input logic                    rom_we,
    input logic [RomWordWidth-1:0] rom_wdata,
    input logic [RomWordWidth-1:0] rom_data,
    input logic                    core_running,
    input logic [RomAddrWidth-1:0] mem_addr,
    input logic                    mem_re,
    input logic                    mem_we,
    input logic [RomWordWidth-1:0] mem_wdata,
    input logic [RomWordWidth-1:0] mem_data,
    input logic                    select
);

  logic past_valid = 1'b0;
  logic past_rom_re;
  logic past_rst;
  logic sequencer_owns;

  always_ff @(posedge clk) begin
    past_valid  <= 1'b1;
    past_rom_re <= rom_re;
    past_rst    <= rst;
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  // A fetch or host clock, the clock after a read enable, a write, a halted
  // core or a clock after an edge in reset: the memory belongs to the
  // sequencer. The clock in which rst_n falls is not one of them: the reset is
  // no term of the select, and it keeps what the select rule gave it.
  assign sequencer_owns = rom_re || past_rom_re || rom_we || !core_running || past_rst;

  always_ff @(posedge clk) begin
    if (past_valid) begin
      a_select_rule : assert (!(select && sequencer_owns));
      a_fetch_pins : assert (!sequencer_owns || (mem_addr == rom_addr && mem_re == rom_re));
      a_write_wires : assert (mem_we == rom_we && mem_wdata == rom_wdata);
      a_data_wire : assert (rom_data == mem_data);
    end
  end

endmodule
