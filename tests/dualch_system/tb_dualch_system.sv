// tb_dualch_system: system test harness, not a product top. The sequencer and
// mmio_bridge (tb_seq_bridge) with overseer_dualch on target 0 and overseer_safe_out on
// target 1; each pair's pair_irq on the sequencer's irq pin of its number, and each
// pair's pair_fault on the driver's fault input of its number.
module tb_dualch_system #(
    parameter int unsigned PAIRS = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [PAIRS-1:0] ch_a,
    input  logic [PAIRS-1:0] ch_b,
    input  logic [PAIRS-1:0] reset_btn,
    output logic [PAIRS-1:0] pair_release,
    output logic [PAIRS-1:0] pair_fault,
    output logic [PAIRS-1:0] pair_irq,
    input  logic [      7:0] readback,
    output logic [      7:0] out_drive,
    output logic             safe_state,
    output logic [     79:0] mmio_value,
    output logic             core_halted,
    output logic             core_faulted,
    output logic [      5:0] dualch_reg_addr,
    output logic [      7:0] dualch_reg_wdata,
    output logic             dualch_reg_write,
    output logic             dualch_reg_read,
    output logic [      7:0] dualch_reg_rdata,
    output logic [      4:0] safe_reg_addr,
    output logic [      7:0] safe_reg_wdata,
    output logic             safe_reg_write,
    output logic             safe_reg_read,
    output logic [      7:0] safe_reg_rdata
);

  localparam int unsigned Targets = 2;
  localparam int unsigned IrqPins = 4;
  localparam int unsigned FaultInputs = 2;

  logic [            5:0] tgt_addr;
  logic [            7:0] tgt_wdata;
  logic [    Targets-1:0] tgt_write;
  logic [    Targets-1:0] tgt_read;
  logic [           15:0] tgt_rdata;  // target 1 above target 0
  logic [    IrqPins-1:0] irq_pins;
  logic [FaultInputs-1:0] fault_pins;

  assign tgt_rdata  = {safe_reg_rdata, dualch_reg_rdata};
  assign irq_pins   = IrqPins'(pair_irq);
  assign fault_pins = FaultInputs'(pair_fault);

  tb_seq_bridge #(
      .TARGETS(Targets)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .boot_halt   (1'b0),
      .host_txd    (1'b1),
      .uart_txd    (),
      .irq         (irq_pins),
      .mmio_value  (mmio_value),
      .core_halted (core_halted),
      .core_faulted(core_faulted),
      .tgt_addr    (tgt_addr),
      .tgt_wdata   (tgt_wdata),
      .tgt_write   (tgt_write),
      .tgt_read    (tgt_read),
      .tgt_rdata   (tgt_rdata)
  );

  // Each target takes the low bits of the bridge's address; the write data is shared.
  assign dualch_reg_addr  = tgt_addr;
  assign dualch_reg_wdata = tgt_wdata;
  assign dualch_reg_write = tgt_write[0];
  assign dualch_reg_read  = tgt_read[0];
  assign safe_reg_addr    = tgt_addr[4:0];
  assign safe_reg_wdata   = tgt_wdata;
  assign safe_reg_write   = tgt_write[1];
  assign safe_reg_read    = tgt_read[1];

  overseer_dualch #(
      .PAIRS(PAIRS)
  ) u_dualch (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_addr    (dualch_reg_addr),
      .reg_wdata   (dualch_reg_wdata),
      .reg_write   (dualch_reg_write),
      .reg_read    (dualch_reg_read),
      .reg_rdata   (dualch_reg_rdata),
      .ch_a        (ch_a),
      .ch_b        (ch_b),
      .reset_btn   (reset_btn),
      .pair_release(pair_release),
      .pair_fault  (pair_fault),
      .pair_irq    (pair_irq)
  );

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
      .wdt_trip      (1'b0),
      .lockstep_error(1'b0),
      .safe_req_n    (1'b1),
      .fault_in      (fault_pins),
      .safe_state    (safe_state)
  );

endmodule
