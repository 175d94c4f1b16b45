// ram_init_checker: the RAM initialization after a block reset writes zero to
// every word, address 0 up, one a clock, for exactly RAM_BANKS x 128 clocks
// from the reset release; meanwhile it is the only writer, the host is not
// granted and the core stays halted; at its end the RAM is all zero and the
// strap decides the start and the halt cause.
module ram_init_checker
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 2
) (
    input logic                                               clk,
    input logic                                               rst,
    input logic                                               init_busy,
    input logic [         RamAddrWidth-1:0]                   init_addr,
    input logic                                               write_enable,
    input logic                                               core_write,
    input logic                                               host_write,
    input logic [         RamAddrWidth-1:0]                   write_addr,
    input logic [         RamWordWidth-1:0]                   write_data,
    input logic [RAM_BANKS*RamBankRows-1:0][RamWordWidth-1:0] storage,
    input logic                                               host_grant,
    input logic                                               halted,
    input logic                                               running,
    input logic                                               boot_halt,
    input logic                                               halt_req,
    input logic                                               reset_req,
    input logic                                               fetch_read_enable,
    input logic [              PcWidth-1:0]                   fetch_addr,
    input logic [       HaltCauseWidth-1:0]                   halt_cause
);

  // Random initial state: the first clock edge can come before the
  // asynchronous reset has reached the flops, so checking starts one edge later.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;
  assign checks_off = rst || !armed;

  localparam int unsigned InitClocks = RAM_BANKS * RamBankRows;

  // Clocks since the reset release, counted here apart from the unit, and
  // whether a host request that keeps the core halted came meanwhile.
  int unsigned clocks_q;
  logic        request_seen_q;
  logic        strap_q;  // the synchronized strap when it has settled

  always_ff @(posedge clk) begin
    if (rst) begin
      clocks_q       <= 0;
      request_seen_q <= 1'b0;
      strap_q        <= 1'b1;
    end else begin
      if (clocks_q == BootSettleClocks) begin
        strap_q <= boot_halt;
      end
      if (clocks_q <= InitClocks) begin
        clocks_q <= clocks_q + 1;
      end
      if (init_busy && (halt_req || reset_req)) begin
        request_seen_q <= 1'b1;
      end
    end
  end

  a_init_length :
  assert property (@(posedge clk) disable iff (checks_off) init_busy == (clocks_q < InitClocks))
  else $error("ram_init: initialization not exactly RAM_BANKS x 128 clocks from the reset release");

  a_init_address :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> (32'(init_addr) == clocks_q))
  else $error("ram_init: clock %0d writes address %0h", clocks_q, init_addr);

  a_init_sole_writer :
  assert property (@(posedge clk) disable iff (checks_off)
      init_busy |-> write_enable && (write_addr == init_addr) && (write_data == '0))
  else $error("ram_init: the write port is not the initialization's zero write");

  a_init_no_other_writer :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> !core_write && !host_write)
  else $error("ram_init: the core or the host wrote the RAM during the initialization");

  a_init_no_grant :
  assert property (@(posedge clk) disable iff (checks_off) init_busy |-> !host_grant)
  else $error("ram_init: host RAM access granted during the initialization");

  a_init_halted :
  assert property (@(posedge clk) disable iff (checks_off)
      init_busy |-> halted && !running && !fetch_read_enable)
  else $error("ram_init: the core left halted during the initialization");

  a_init_all_zero :
  assert property (@(posedge clk) disable iff (checks_off) $fell(init_busy) |-> !(|storage))
  else $error("ram_init: a RAM word is not zero after the initialization");

  // Strap 0: the first fetch, at 0x000, in the clock after the last write.
  // The strap counts as it was when it settled; later pin changes do not.
  a_boot_start :
  assert property (@(posedge clk) disable iff (checks_off) $fell(
      init_busy
  ) && !request_seen_q && !strap_q |-> running && fetch_read_enable &&
      (fetch_addr == ResetVector) && (halt_cause == HALT_CAUSE_NONE))
  else $error("ram_init: strap 0 did not start the core at 0x000 after the initialization");

  a_boot_halt :
  assert property (@(posedge clk) disable iff (checks_off) $fell(
      init_busy
  ) && !request_seen_q && strap_q |-> halted && (halt_cause == HALT_CAUSE_BOOT))
  else $error("ram_init: strap 1 did not leave the core halted with cause BOOT");

endmodule
