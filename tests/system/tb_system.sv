// tb_system: test harness, not a product top. The sequencer and mmio_bridge
// (tb_seq_bridge) with overseer_wdt as target 0, its core_halted from the sequencer;
// with SAFE_OUT, overseer_safe_out as target 1, its wdt_trip from the watchdog and its
// fault inputs from the bench.
module tb_system #(
    parameter bit SAFE_OUT = 1'b0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        wdt_clk,
    input  logic        wdt_rst_n,
    input  logic        enable_strap,
    input  logic [ 7:0] readback,
    input  logic        lockstep_error,
    input  logic        safe_req_n,
    input  logic [ 1:0] fault_in,
    output logic        trip,
    output logic        wdt_trip,
    output logic        wdt_reset_req,
    output logic        wdt_warn,
    output logic [79:0] mmio_value,
    output logic        core_halted,
    output logic        core_faulted,
    output logic [ 4:0] wdt_reg_addr,
    output logic [ 7:0] wdt_reg_wdata,
    output logic        wdt_reg_write,
    output logic        wdt_reg_read,
    output logic [ 7:0] wdt_reg_rdata,
    output logic [ 4:0] safe_reg_addr,
    output logic [ 7:0] safe_reg_wdata,
    output logic        safe_reg_write,
    output logic        safe_reg_read,
    output logic [ 7:0] safe_reg_rdata,
    output logic [ 7:0] out_drive,
    output logic        safe_state
);

  localparam int unsigned Targets = SAFE_OUT ? 2 : 1;

  logic [        5:0] tgt_addr;
  logic [        7:0] tgt_wdata;
  logic [Targets-1:0] tgt_write;
  logic [Targets-1:0] tgt_read;
  logic [       15:0] tgt_rdata;  // target 1 above target 0

  assign tgt_rdata = {safe_reg_rdata, wdt_reg_rdata};

  tb_seq_bridge #(
      .TARGETS(Targets)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .boot_halt   (1'b0),
      .host_txd    (1'b1),
      .uart_txd    (),
      .irq         (4'b0000),
      .mmio_value  (mmio_value),
      .core_halted (core_halted),
      .core_faulted(core_faulted),
      .tgt_addr    (tgt_addr),
      .tgt_wdata   (tgt_wdata),
      .tgt_write   (tgt_write),
      .tgt_read    (tgt_read),
      .tgt_rdata   (tgt_rdata[8*Targets-1:0])
  );

  // Each target takes the low bits of the bridge's address; the write data is shared.
  assign wdt_reg_addr  = tgt_addr[4:0];
  assign wdt_reg_wdata = tgt_wdata;
  assign wdt_reg_write = tgt_write[0];
  assign wdt_reg_read  = tgt_read[0];

  overseer_wdt u_wdt (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_addr     (wdt_reg_addr),
      .reg_wdata    (wdt_reg_wdata),
      .reg_write    (wdt_reg_write),
      .reg_read     (wdt_reg_read),
      .reg_rdata    (wdt_reg_rdata),
      .trip         (trip),
      .wdt_clk      (wdt_clk),
      .wdt_rst_n    (wdt_rst_n),
      .enable_strap (enable_strap),
      .core_halted  (core_halted),
      .wdt_trip     (wdt_trip),
      .wdt_reset_req(wdt_reset_req),
      .wdt_warn     (wdt_warn)
  );

  if (SAFE_OUT) begin : g_safe_out
    assign safe_reg_addr  = tgt_addr[4:0];
    assign safe_reg_wdata = tgt_wdata;
    assign safe_reg_write = tgt_write[Targets-1];
    assign safe_reg_read  = tgt_read[Targets-1];

    overseer_safe_out u_safe_out (
        .clk           (clk),
        .rst_n         (rst_n),
        .reg_addr      (safe_reg_addr),
        .reg_wdata     (safe_reg_wdata),
        .reg_write     (safe_reg_write),
        .reg_read      (safe_reg_read),
        .reg_rdata     (safe_reg_rdata),
        .out_drive     (out_drive),
        .readback      (readback),
        .wdt_trip      (wdt_trip),
        .lockstep_error(lockstep_error),
        .safe_req_n    (safe_req_n),
        .fault_in      (fault_in),
        .safe_state    (safe_state)
    );
  end else begin : g_no_safe_out
    // No second target: its port and outputs stay quiet.
    assign safe_reg_addr  = '0;
    assign safe_reg_wdata = '0;
    assign safe_reg_write = 1'b0;
    assign safe_reg_read  = 1'b0;
    assign safe_reg_rdata = '0;
    assign out_drive      = '0;
    assign safe_state     = 1'b0;
  end

endmodule
