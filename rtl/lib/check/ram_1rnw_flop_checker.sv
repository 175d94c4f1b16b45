// ram_1rnw_flop_checker: the write ports enabled in one clock address
// distinct words, so no write is lost or merged with another (DEPTH is a
// power of two, so every address is a word).
// A clock edge at time 0, before reset is applied, is never checked.
module ram_1rnw_flop_checker #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WRITE_PORTS = 2,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic [WRITE_PORTS-1:0]                 write_enable,
    input logic [WRITE_PORTS-1:0][ADDR_WIDTH-1:0] write_addr
);

  // Random initial state: checking starts once the reset has been seen at a
  // clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  for (genvar port = 0; port < WRITE_PORTS; port++) begin : g_port
    // Each port reaches the last word, so the user's addresses wrap.
    c_write_last_word :
    cover property (@(posedge clk) disable iff (rst || !reset_seen)
      write_enable[port] && (write_addr[port] == ADDR_WIDTH'(DEPTH - 1)));

    for (genvar other = port + 1; other < WRITE_PORTS; other++) begin : g_other
      a_distinct_addresses :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
        write_enable[port] && write_enable[other] |-> write_addr[port] != write_addr[other])
      else $error("ram_1rnw_flop: ports %0d and %0d write one word", port, other);
    end
  end

endmodule
