// tb_system: test harness, not a product top. The sequencer with a program memory
// model, mmio_bridge on its MMIO pins and field port, and overseer_wdt as target 0
// of the bridge, its core_halted from the sequencer.
module tb_system (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        wdt_clk,
    input  logic        wdt_rst_n,
    input  logic        enable_strap,
    output logic        trip,
    output logic        wdt_trip,
    output logic        wdt_reset_req,
    output logic        wdt_warn,
    output logic [79:0] mmio_value,
    output logic        core_halted,
    output logic        core_faulted,
    output logic [ 3:0] wdt_reg_addr,
    output logic [ 7:0] wdt_reg_wdata,
    output logic        wdt_reg_write,
    output logic        wdt_reg_read,
    output logic [ 7:0] wdt_reg_rdata
);

  // Program memory: 2048 x 14, preloaded by cocotb, read asynchronously.
  logic [13:0] prog_mem         [2048];
  logic [10:0] rom_addr;
  logic [13:0] rom_wdata;
  logic        rom_we;
  logic [ 9:0] mmio_write_event;
  logic [ 4:0] field_wr_addr;
  logic [ 7:0] field_wr_data;
  logic        field_wr_strobe;
  logic        field_wr_lost;
  logic [ 5:0] tgt_addr;

  always_ff @(posedge clk) begin
    if (rom_we) begin
      prog_mem[rom_addr] <= rom_wdata;
    end
  end

  overseer_seq_top u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .boot_halt       (1'b0),
      .rom_addr        (rom_addr),
      .rom_data        (prog_mem[rom_addr]),
      .rom_re          (),
      .rom_we          (rom_we),
      .rom_wdata       (rom_wdata),
      .uart_rxd        (1'b1),
      .uart_txd        (),
      .irq             (4'b0000),
      .mmio_value      (mmio_value),
      .mmio_write_event(mmio_write_event),
      .mmio_read_event (),
      .field_wr_addr   (field_wr_addr),
      .field_wr_data   (field_wr_data),
      .field_wr_strobe (field_wr_strobe),
      .field_wr_lost   (field_wr_lost),
      .core_running    (),
      .core_halted     (core_halted),
      .core_faulted    (core_faulted),
      .fault_code      ()
  );

  mmio_bridge #(
      .TARGETS(1)
  ) u_bridge (
      .clk             (clk),
      .rst_n           (rst_n),
      .mmio_value      (mmio_value),
      .mmio_write_event(mmio_write_event),
      .field_wr_addr   (field_wr_addr),
      .field_wr_data   (field_wr_data),
      .field_wr_strobe (field_wr_strobe),
      .field_wr_lost   (field_wr_lost),
      .tgt_addr        (tgt_addr),
      .tgt_wdata       (wdt_reg_wdata),
      .tgt_write       (wdt_reg_write),
      .tgt_read        (wdt_reg_read),
      .tgt_rdata       (wdt_reg_rdata),
      .bridge_busy     (),
      .status_lost     ()
  );

  // The watchdog's port is 4 bits wide: it takes the low bits of the bridge's address.
  assign wdt_reg_addr = tgt_addr[3:0];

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

endmodule
