// ram_1r1w_flop: 1R1W RAM in flops, combinational read, synchronous write.
// Words are separate registers in a packed array, so synthesis keeps them as
// flops at any depth instead of inferring a memory macro. Not reset.
module ram_1r1w_flop #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic [ADDR_WIDTH-1:0] read_addr,
    output logic [     WIDTH-1:0] read_data,
    input  logic                  write_enable,
    input  logic [ADDR_WIDTH-1:0] write_addr,
    input  logic [     WIDTH-1:0] write_data
);

  logic [DEPTH-1:0][WIDTH-1:0] storage;

  for (genvar word = 0; word < DEPTH; word++) begin : g_word
    always_ff @(posedge clk) begin
      if (write_enable && (write_addr == ADDR_WIDTH'(word))) begin
        storage[word] <= write_data;
      end
    end
  end

  // Addresses at or above DEPTH read as zero; callers flag them as faults.
  always_comb begin
    read_data = '0;
    if (32'(read_addr) < DEPTH) begin
      read_data = storage[read_addr];
    end
  end

endmodule
