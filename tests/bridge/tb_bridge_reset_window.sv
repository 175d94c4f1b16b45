// tb_bridge_reset_window: mmio_bridge on the sequencer's mmio_regs, each on a
// reset pin of its own, so that a reset of the bridge reaches neither the
// MMIO registers (the field-port consumer) nor the bench's target models.
module tb_bridge_reset_window #(
    parameter int unsigned TARGETS     = 4,
    parameter int unsigned RETRY_LIMIT = 3
) (
    input  logic                 clk,
    input  logic                 seq_rst_n,
    input  logic                 bridge_rst_n,
    input  logic [          3:0] cpu_index,
    input  logic                 cpu_write_strobe,
    input  logic [          7:0] cpu_write_data,
    output logic [         79:0] mmio_value,
    output logic [          9:0] mmio_write_event,
    output logic [          4:0] field_wr_addr,
    output logic [          7:0] field_wr_data,
    output logic                 field_wr_strobe,
    output logic                 field_wr_lost,
    output logic [          5:0] tgt_addr,
    output logic [          7:0] tgt_wdata,
    output logic [  TARGETS-1:0] tgt_write,
    output logic [  TARGETS-1:0] tgt_read,
    input  logic [8*TARGETS-1:0] tgt_rdata,
    output logic                 bridge_busy,
    output logic                 status_lost
);

  logic seq_rst;
  mmio_cpu_if mmio_cpu ();
  mmio_host_if mmio_host ();
  mmio_field_if mmio_field ();

  reset_sync u_seq_reset_sync (
      .clk        (clk),
      .rst_n_async(seq_rst_n),
      .rst        (seq_rst)
  );

  mmio_regs u_mmio_regs (
      .clk  (clk),
      .rst  (seq_rst),
      .cpu  (mmio_cpu),
      .host (mmio_host),
      .field(mmio_field)
  );

  mmio_bridge #(
      .TARGETS    (TARGETS),
      .RETRY_LIMIT(RETRY_LIMIT)
  ) u_bridge (
      .clk             (clk),
      .rst_n           (bridge_rst_n),
      .mmio_value      (mmio_value),
      .mmio_write_event(mmio_write_event),
      .field_wr_addr   (field_wr_addr),
      .field_wr_data   (field_wr_data),
      .field_wr_strobe (field_wr_strobe),
      .field_wr_lost   (field_wr_lost),
      .tgt_addr        (tgt_addr),
      .tgt_wdata       (tgt_wdata),
      .tgt_write       (tgt_write),
      .tgt_read        (tgt_read),
      .tgt_rdata       (tgt_rdata),
      .bridge_busy     (bridge_busy),
      .status_lost     (status_lost)
  );

  assign mmio_cpu.index          = cpu_index;
  assign mmio_cpu.read_strobe    = 1'b0;
  assign mmio_cpu.write_strobe   = cpu_write_strobe;
  assign mmio_cpu.write_data     = cpu_write_data;
  assign mmio_host.index         = '0;
  assign mmio_host.read_strobe   = 1'b0;
  assign mmio_host.write_strobe  = 1'b0;
  assign mmio_host.write_data    = '0;
  assign mmio_value              = mmio_field.value;
  assign mmio_write_event        = mmio_field.write_event;
  assign mmio_field.field_addr   = field_wr_addr;
  assign mmio_field.field_data   = field_wr_data;
  assign mmio_field.field_strobe = field_wr_strobe;
  assign field_wr_lost           = mmio_field.field_lost;

endmodule
