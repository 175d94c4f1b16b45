// rom_scrub_cut_props: the cut-word rule of overseer_rom_scrub as clocked
// immediate assertions for SymbiYosys, bound into the top. A clean read is
// seen on the memory pins: a selected clock with the read enable, then a
// selected clock without it at the same address. A word enters the CRC only
// in the clock after such a read, with the memory data of its second clock,
// never at an abort, and the CRC input differs from it only by the armed
// self-test bit.
module rom_scrub_cut_props
  import rom_scrub_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic [RomAddrWidth-1:0] mem_addr,
    input logic                    mem_re,
    input logic [RomWordWidth-1:0] mem_data,
    input logic                    select,
    input logic                    word_enter,
    input logic [RomWordWidth-1:0] word,
    input logic                    pass_abort,
    input logic                    selftest_armed,
    input logic [RomWordWidth-1:0] crc_input
);

  logic                    past_valid = 1'b0;
  logic                    past_first;
  logic                    past_clean;
  logic [RomAddrWidth-1:0] past_addr;
  logic [RomWordWidth-1:0] past_data;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_first <= select && mem_re;
    past_addr  <= mem_addr;
    past_clean <= past_first && select && !mem_re && (mem_addr == past_addr);
    past_data  <= mem_data;
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !rst) begin
      a_cut_word_unused : assert (!word_enter || (past_clean && word == past_data));
      a_no_word_at_abort : assert (!(word_enter && pass_abort));
      a_crc_input : assert (crc_input == (selftest_armed ? (word ^ SelftestMask) : word));
    end
  end

endmodule
