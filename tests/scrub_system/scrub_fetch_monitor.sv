// scrub_fetch_monitor: bound to tb_scrub_system. In every fetch clock (rom_re = 1, or the
// clock after it) the memory must have the sequencer's address and read enable, and the
// write pins and rom_data are wires in every clock; the counters let the bench see that
// the checks ran and never failed.
module scrub_fetch_monitor (
    input logic        clk,
    input logic        clear,
    input logic [10:0] rom_addr,
    input logic        rom_re,
    input logic        rom_we,
    input logic [13:0] rom_wdata,
    input logic [13:0] rom_data,
    input logic        core_running,
    input logic [10:0] mem_addr,
    input logic        mem_re,
    input logic        mem_we,
    input logic [13:0] mem_wdata,
    input logic [13:0] mem_data
);

  // Read by the bench through the hierarchy.
  logic [31:0] fetch_clocks;  // running fetch clocks checked (Q1 and Q2)
  logic [31:0] host_clocks;  // halted rom_re clocks and the clocks after them
  logic [31:0] violations;

  logic after_read;  // rom_re was 1 in the previous clock
  logic fetch_clock;
  logic sequencer_value;
  logic wires_hold;

  assign fetch_clock = rom_re || after_read;
  assign sequencer_value = (mem_addr == rom_addr) && (mem_re == rom_re);
  assign wires_hold = (mem_we == rom_we) && (mem_wdata == rom_wdata) && (rom_data == mem_data);

  always_ff @(posedge clk) begin
    if (clear) begin
      after_read   <= 1'b0;
      fetch_clocks <= '0;
      host_clocks  <= '0;
      violations   <= '0;
    end else begin
      after_read <= rom_re;
      if (fetch_clock && core_running) begin
        fetch_clocks <= fetch_clocks + 1;
      end
      if (fetch_clock && !core_running) begin
        host_clocks <= host_clocks + 1;
      end
      if ((fetch_clock && !sequencer_value) || !wires_hold) begin
        violations <= violations + 1;
      end
    end
  end

  // A fetch or a host read never sees a scrubber address.
  fetch_owns_memory :
  assert property (@(posedge clk) disable iff (clear) fetch_clock |-> sequencer_value)
  else
    $error(
        "fetch clock: mem_addr %h / mem_re %b, rom_addr %h / rom_re %b",
        mem_addr,
        mem_re,
        rom_addr,
        rom_re
    );

  write_pins_are_wires :
  assert property (@(posedge clk) disable iff (clear) wires_hold)
  else $error("mem_we, mem_wdata or rom_data differ from the sequencer's side");

endmodule
