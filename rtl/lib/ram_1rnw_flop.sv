// ram_1rnw_flop: RAM in flops with one combinational read port and
// WRITE_PORTS synchronous write ports, for a FIFO that stores several words
// in one clock. DEPTH is a power of two, so every address is a word. Ports
// enabled in one clock address distinct words (the checker asserts it).
// Words are separate registers, kept as flops. Not reset.
module ram_1rnw_flop #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WRITE_PORTS = 2,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                                   clk,
    input  logic [ ADDR_WIDTH-1:0]                 read_addr,
    output logic [      WIDTH-1:0]                 read_data,
    input  logic [WRITE_PORTS-1:0]                 write_enable,
    input  logic [WRITE_PORTS-1:0][ADDR_WIDTH-1:0] write_addr,
    input  logic [WRITE_PORTS-1:0][     WIDTH-1:0] write_data
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0 || ADDR_WIDTH != $clog2(DEPTH)) begin : g_bad_depth
    $error("ram_1rnw_flop: DEPTH must be a power of two of at least 2, ADDR_WIDTH its log2");
  end

  logic [DEPTH-1:0][WIDTH-1:0] storage;

  for (genvar word = 0; word < DEPTH; word++) begin : g_word
    logic [WRITE_PORTS-1:0] port_hit;
    logic [      WIDTH-1:0] word_data;

    // With distinct addresses at most one port hits a word, so an OR of the
    // hitting ports' data is a one-hot select with no priority chain.
    always_comb begin
      word_data = '0;
      for (int port = 0; port < WRITE_PORTS; port++) begin
        port_hit[port] = write_enable[port] && (write_addr[port] == ADDR_WIDTH'(word));
        word_data = word_data | ({WIDTH{port_hit[port]}} & write_data[port]);
      end
    end

    always_ff @(posedge clk) begin
      if (|port_hit) begin
        storage[word] <= word_data;
      end
    end
  end

  assign read_data = storage[read_addr];

endmodule
