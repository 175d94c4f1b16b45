// ram_init: the data RAM initialization after a block reset. Writes zero to
// every word, address 0 upwards, one a clock from the first clock after the
// reset; the core cannot start and the host is not granted until it ends.
module ram_init
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 2
) (
    input logic             clk,
    input logic             rst,
          core_ctrl_if.init ctrl
);

  localparam logic [RamAddrWidth-1:0] LastAddr = RamAddrWidth'(RAM_BANKS * RamBankRows - 1);

  logic                    busy_q;
  logic [RamAddrWidth-1:0] addr_q;

  // Only the block reset starts it; a core reset leaves the RAM as it is.
  always_ff @(posedge clk) begin
    if (rst) begin
      busy_q <= 1'b1;
      addr_q <= '0;
    end else if (busy_q) begin
      addr_q <= addr_q + 1'b1;
      if (addr_q == LastAddr) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign ctrl.ram_init_busy = busy_q;
  assign ctrl.ram_init_last = busy_q & (addr_q == LastAddr);
  assign ctrl.ram_init_addr = addr_q;

endmodule
