// rom_scrub_edges_formal: overseer_rom_scrub with every input free in every
// formal step, clk and rst_n included: mem_addr and mem_re change only in a
// step with a clk rise or a change of rom_addr, rom_re, rom_we or core_running,
// never on a fall of rst_n alone. Read with read_verilog for $global_clock.
module rom_scrub_edges_formal #(
    // rom_scrub_pkg's and reg_port_pkg's widths, which read_verilog cannot
    // import; the script stops on a port resized at hierarchy.
    parameter int unsigned ScrubAddrWidth = 5,
    parameter int unsigned RegDataWidth   = 8,
    parameter int unsigned RomAddrWidth   = 11,
    parameter int unsigned RomWordWidth   = 14
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [ScrubAddrWidth-1:0] reg_addr,
    input logic [  RegDataWidth-1:0] reg_wdata,
    input logic                      reg_write,
    input logic                      reg_read,
    input logic [  RomAddrWidth-1:0] rom_addr,
    input logic                      rom_re,
    input logic                      rom_we,
    input logic [  RomWordWidth-1:0] rom_wdata,
    input logic                      core_running,
    input logic [  RomWordWidth-1:0] mem_data
);

  logic [RegDataWidth-1:0] reg_rdata;
  logic [RomWordWidth-1:0] rom_data;
  logic [RomAddrWidth-1:0] mem_addr;
  logic                    mem_re;
  logic                    mem_we;
  logic [RomWordWidth-1:0] mem_wdata;
  logic                    crc_error;
  logic                    pass_done;

  overseer_rom_scrub u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_addr    (reg_addr),
      .reg_wdata   (reg_wdata),
      .reg_write   (reg_write),
      .reg_read    (reg_read),
      .reg_rdata   (reg_rdata),
      .rom_addr    (rom_addr),
      .rom_re      (rom_re),
      .rom_we      (rom_we),
      .rom_wdata   (rom_wdata),
      .rom_data    (rom_data),
      .core_running(core_running),
      .mem_addr    (mem_addr),
      .mem_re      (mem_re),
      .mem_we      (mem_we),
      .mem_wdata   (mem_wdata),
      .mem_data    (mem_data),
      .crc_error   (crc_error),
      .pass_done   (pass_done)
  );

  // Every value of the previous formal step (the global clock).
  logic                    past_valid = 1'b0;
  logic                    past_clk;
  logic                    past_rst_n;
  logic [RomAddrWidth-1:0] past_rom_addr;
  logic                    past_rom_re;
  logic                    past_rom_we;
  logic                    past_core_running;
  logic [RomAddrWidth-1:0] past_mem_addr;
  logic                    past_mem_re;
  logic                    clk_rise;
  logic                    sequencer_moved;
  logic                    shim_owns;

  always @($global_clock) begin
    past_valid        <= 1'b1;
    past_clk          <= clk;
    past_rst_n        <= rst_n;
    past_rom_addr     <= rom_addr;
    past_rom_re       <= rom_re;
    past_rom_we       <= rom_we;
    past_core_running <= core_running;
    past_mem_addr     <= mem_addr;
    past_mem_re       <= mem_re;
  end

  assign clk_rise = clk && !past_clk;
  assign sequencer_moved = (rom_addr != past_rom_addr) || (rom_re != past_rom_re)
      || (rom_we != past_rom_we) || (core_running != past_core_running);
  // The memory pins are the shim's (its select is 1).
  assign shim_owns = (mem_addr != rom_addr) || (mem_re != rom_re);

`ifdef COVER
  // The block's reset from the pin (Reset conditioning): rst_n low clears the
  // release flop at once; the next clk rise sets the reset flop; every flop of
  // the block takes the reset at the rise after that (a flop takes the values
  // of the step before its edge). The cover counts only after such an edge, so
  // that it comes from a stolen read that the shim reached on its own, not from
  // a free initial state.
  logic low_since_rise = 1'b0;  // rst_n low in a step from the last clk rise on
  logic reset_flop_set = 1'b0;  // the last clk rise set the reset flop
  logic reset_edge_seen = 1'b0;
  always @($global_clock) begin
    low_since_rise <= !rst_n || (low_since_rise && !clk_rise);
    if (past_valid && clk_rise) begin
      reset_flop_set  <= low_since_rise;
      reset_edge_seen <= reset_edge_seen || reset_flop_set;
    end
  end
`endif

  always_comb begin
    if (past_valid && !clk_rise && !sequencer_moved) begin
      a_pins_move_at_edges : assert (mem_addr == past_mem_addr && mem_re == past_mem_re);
    end
`ifdef COVER
    // rst_n falls between two edges while the shim has the memory pins.
    c_reset_fall_in_stolen_read :
    cover (reset_edge_seen && past_rst_n && !rst_n && !clk_rise && !sequencer_moved && shim_owns);
`endif
  end

endmodule
