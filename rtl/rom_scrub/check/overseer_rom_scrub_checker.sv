// overseer_rom_scrub_checker: the pins of the bus shim: the select rule, the
// sequencer's values on every memory pin in and after a fetch clock and after
// an edge in reset, memory pins that move only at an edge or with the
// sequencer, the wires, and the cut-word rule. Nothing before reset is checked.
module overseer_rom_scrub_checker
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
    input logic                    pass_done,
    input logic                    select,
    input logic                    word_enter,
    input logic [RomWordWidth-1:0] word,
    input logic                    pass_abort
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops, so checking starts only once the reset has been seen at an edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_write_wires :
  assert property (@(posedge clk) disable iff (!reset_seen)
    mem_we == rom_we && mem_wdata == rom_wdata)
  else $error("overseer_rom_scrub: write strobe or data not passed through");

  a_data_wire :
  assert property (@(posedge clk) disable iff (!reset_seen) rom_data == mem_data)
  else $error("overseer_rom_scrub: rom_data is not mem_data");

  a_select_rule :
  assert property (@(posedge clk) disable iff (!reset_seen)
    select |-> core_running && !rom_re && !rom_we)
  else $error("overseer_rom_scrub: select high against the sequencer");

  // The reset is no term of the select: the first edge in reset clears the
  // tracker, so the select is 0 in every clock after an edge in reset, while
  // the clock in which rst_n falls keeps what the select rule gave it.
  a_select_after_reset_edge :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(rst) |-> !select)
  else $error("overseer_rom_scrub: select high in a clock after an edge in reset");

  a_select_after_fetch :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(rom_re) |-> !select)
  else $error("overseer_rom_scrub: select high in the clock after rom_re");

  a_fetch_pins :
  assert property (@(posedge clk) disable iff (!reset_seen)
    (rom_re || rom_we || !core_running || $past(
      rst
  )) |-> mem_addr == rom_addr && mem_re == rom_re)
  else $error("overseer_rom_scrub: a memory pin left the sequencer's value");

  a_after_fetch_pins :
  assert property (@(posedge clk) disable iff (!reset_seen) $past(
      rom_re
  ) |-> mem_addr == rom_addr && mem_re == rom_re)
  else $error("overseer_rom_scrub: scrubber address in the clock after a fetch");

  // The memory's input flops are not reset with the shim: its address and read
  // enable may change only at a clk edge or with a sequencer-side input, never
  // between two edges on their own (an asynchronous fall of rst_n included).
  // An event control on every input of the mux and on the pins, with the last
  // values kept here, so that the order in which the simulator wakes this
  // block within one time step does not matter: a pin change must come in the
  // time step of a clk rise or of a sequencer-side change.
  logic    [RomAddrWidth-1:0] seen_rom_addr;
  logic                       seen_rom_re;
  logic                       seen_rom_we;
  logic                       seen_core_running;
  logic                       seen_clk;
  logic    [RomAddrWidth-1:0] seen_mem_addr;
  logic                       seen_mem_re;
  realtime                    cause_time;
  logic                       cause_now;
  logic                       pins_moved;

  always @(clk or rom_addr or rom_re or rom_we or core_running or mem_addr or mem_re) begin
    cause_now = (clk && !seen_clk) || (rom_addr != seen_rom_addr) || (rom_re != seen_rom_re)
        || (rom_we != seen_rom_we) || (core_running != seen_core_running);
    if (cause_now) begin
      cause_time = $realtime;
    end
    pins_moved = (mem_addr != seen_mem_addr) || (mem_re != seen_mem_re);
    if (reset_seen && pins_moved) begin
      a_pins_move_at_edges :
      assert (cause_time == $realtime)
      else
        $error(
            "overseer_rom_scrub: mem_addr %h mem_re %b moved at %0t; last edge or input %0t",
            mem_addr,
            mem_re,
            $realtime,
            cause_time
        );
    end
    seen_clk          = clk;
    seen_rom_addr     = rom_addr;
    seen_rom_re       = rom_re;
    seen_rom_we       = rom_we;
    seen_core_running = core_running;
    seen_mem_addr     = mem_addr;
    seen_mem_re       = mem_re;
  end

  // A word enters the CRC only after a clean read: the shim's read enable in
  // the first clock, its address held in the second, both selected, and the
  // word is the memory data of the second clock.
  a_cut_word :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) word_enter |-> $past(
      select && !mem_re, 1
  ) && $past(
      select && mem_re, 2
  ) && $past(
      mem_addr, 1
  ) == $past(
      mem_addr, 2
  ) && word == $past(
      mem_data, 1
  ))
  else $error("overseer_rom_scrub: a word entered the CRC without a clean read");

  a_no_word_at_abort :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(word_enter && pass_abort))
  else $error("overseer_rom_scrub: a word entered the CRC at an abort");

  a_pass_done_pulse :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) pass_done |=> !pass_done)
  else $error("overseer_rom_scrub: pass_done longer than one clock");

  c_read_clean :
  cover property (@(posedge clk) disable iff (rst) word_enter);
  c_read_cut :
  cover property (@(posedge clk) disable iff (rst) select && mem_re ##1 !select);
  c_abort :
  cover property (@(posedge clk) disable iff (rst) pass_abort);
  c_pass_done :
  cover property (@(posedge clk) disable iff (rst) pass_done);

endmodule
