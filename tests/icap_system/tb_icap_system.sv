// tb_icap_system: system test harness, not a product top. The sequencer and
// mmio_bridge (tb_seq_bridge) with overseer_icap on the bridge's target 0, its irq
// outputs on the sequencer's irq pins; event_irq_on_pin3 puts event_irq on irq pin 3
// instead of channel 3's irq, so that both wirings run on one build.
module tb_icap_system #(
    parameter int unsigned RAM_BANKS   = 2,
    parameter int unsigned BAUD_DIV    = 20,
    parameter int unsigned CHANNELS    = 4,
    parameter int unsigned EVENT_DEPTH = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                boot_halt,
    input  logic                host_txd,
    output logic                uart_txd,
    input  logic [CHANNELS-1:0] cap_in,
    input  logic                event_irq_on_pin3,
    output logic [CHANNELS-1:0] irq,
    output logic                event_irq,
    output logic [         5:0] icap_reg_addr,
    output logic [         7:0] icap_reg_wdata,
    output logic                icap_reg_write,
    output logic                icap_reg_read,
    output logic [         7:0] icap_reg_rdata,
    output logic                core_halted,
    output logic                core_faulted
);

  localparam int unsigned IrqPins = 4;

  logic [IrqPins-1:0] channel_irq_pins;
  logic [IrqPins-1:0] irq_pins;

  assign channel_irq_pins = IrqPins'(irq);
  assign irq_pins = event_irq_on_pin3 ? {event_irq, channel_irq_pins[IrqPins-2:0]}
                                      : channel_irq_pins;

  tb_seq_bridge #(
      .RAM_BANKS(RAM_BANKS),
      .BAUD_DIV (BAUD_DIV),
      .TARGETS  (1)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .boot_halt   (boot_halt),
      .host_txd    (host_txd),
      .uart_txd    (uart_txd),
      .irq         (irq_pins),
      .mmio_value  (),
      .core_halted (core_halted),
      .core_faulted(core_faulted),
      .tgt_addr    (icap_reg_addr),
      .tgt_wdata   (icap_reg_wdata),
      .tgt_write   (icap_reg_write),
      .tgt_read    (icap_reg_read),
      .tgt_rdata   (icap_reg_rdata)
  );

  overseer_icap #(
      .CHANNELS   (CHANNELS),
      .EVENT_DEPTH(EVENT_DEPTH)
  ) u_icap (
      .clk      (clk),
      .rst_n    (rst_n),
      .reg_addr (icap_reg_addr),
      .reg_wdata(icap_reg_wdata),
      .reg_write(icap_reg_write),
      .reg_read (icap_reg_read),
      .reg_rdata(icap_reg_rdata),
      .cap_in   (cap_in),
      .irq      (irq),
      .event_irq(event_irq)
  );

endmodule
