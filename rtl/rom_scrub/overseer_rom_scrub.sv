// overseer_rom_scrub: program-memory CRC scrubber. A bus shim between the
// sequencer's program-memory pins and the memory that passes every sequencer
// access through and, while the core runs, reads one word per instruction
// slot in Q3 and Q4 into a CRC-32 compared with a reference at each pass end.
module overseer_rom_scrub
  import reg_port_pkg::*;
  import rom_scrub_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,         // asynchronous, active low
    input  logic [ScrubAddrWidth-1:0] reg_addr,
    input  logic [  RegDataWidth-1:0] reg_wdata,
    input  logic                      reg_write,
    input  logic                      reg_read,
    output logic [  RegDataWidth-1:0] reg_rdata,
    input  logic [  RomAddrWidth-1:0] rom_addr,
    input  logic                      rom_re,
    input  logic                      rom_we,
    input  logic [  RomWordWidth-1:0] rom_wdata,
    output logic [  RomWordWidth-1:0] rom_data,
    input  logic                      core_running,
    output logic [  RomAddrWidth-1:0] mem_addr,
    output logic                      mem_re,
    output logic                      mem_we,
    output logic [  RomWordWidth-1:0] mem_wdata,
    input  logic [  RomWordWidth-1:0] mem_data,
    output logic                      crc_error,
    output logic                      pass_done
);

  logic rst;

  reset_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (rst)
  );

  reg_port_if #(.ADDR_WIDTH(ScrubAddrWidth)) port ();
  rom_scrub_read_if read_link ();
  rom_scrub_cfg_if cfg_link ();
  rom_scrub_crc_if crc_link ();

  assign port.addr  = reg_addr;
  assign port.wdata = reg_wdata;
  assign port.write = reg_write;
  assign port.read  = reg_read;
  assign reg_rdata  = port.rdata;

  // The shim never writes: its select is 0 whenever rom_we is 1, so the
  // write side and the read data are plain wires.
  assign mem_we     = rom_we;
  assign mem_wdata  = rom_wdata;
  assign rom_data   = mem_data;

  rom_scrub_slot u_slot (
      .clk         (clk),
      .rst         (rst),
      .rom_addr    (rom_addr),
      .rom_re      (rom_re),
      .rom_we      (rom_we),
      .core_running(core_running),
      .mem_data    (mem_data),
      .mem_addr    (mem_addr),
      .mem_re      (mem_re),
      .link        (read_link)
  );

  rom_scrub_pass u_pass (
      .clk      (clk),
      .rst      (rst),
      .rom_we   (rom_we),
      .read_link(read_link),
      .cfg      (cfg_link),
      .crc      (crc_link)
  );

  rom_scrub_crc u_crc (
      .clk (clk),
      .rst (rst),
      .link(crc_link)
  );

  rom_scrub_regs u_regs (
      .clk         (clk),
      .rst         (rst),
      .port        (port),
      .cfg         (cfg_link),
      .crc         (crc_link),
      .rom_we      (rom_we),
      .core_running(core_running),
      .crc_error   (crc_error),
      .pass_done   (pass_done)
  );

endmodule
