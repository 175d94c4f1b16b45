// tb_rom_scrub: overseer_rom_scrub between a bench-driven sequencer side and a
// behavioural 2048 x 14 program memory, asynchronous or synchronous (one clock of
// latency, address taken at the edge that ends a clock with mem_re high). With
// bench_fetch = 1 the harness plays a running core itself, so that long runs need no
// Python in every clock; pass_done_count counts the pulses meanwhile.
module tb_rom_scrub #(
    parameter bit MEM_SYNC = 1'b0  // 1: mem_data one clock after a read enable
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [rom_scrub_pkg::ScrubAddrWidth-1:0] reg_addr,
    input  logic [                              7:0] reg_wdata,
    input  logic                                     reg_write,
    input  logic                                     reg_read,
    output logic [                              7:0] reg_rdata,
    input  logic [                             10:0] rom_addr,
    input  logic                                     rom_re,
    input  logic                                     rom_we,
    input  logic [                             13:0] rom_wdata,
    output logic [                             13:0] rom_data,
    input  logic                                     core_running,
    input  logic                                     bench_fetch,
    output logic [                             10:0] mem_addr,
    output logic                                     mem_re,
    output logic                                     mem_we,
    output logic [                             13:0] mem_wdata,
    output logic [                             13:0] mem_data,
    output logic                                     crc_error,
    output logic                                     pass_done,
    // Every output above in one word, so that the bench reads one value a clock.
    output logic [                             64:0] observed,
    output logic [                             31:0] pass_done_count
);

  // Program memory, preloaded by cocotb; written by mem_we at the edge ending its clock.
  logic [13:0] prog_mem[2048];
  logic [13:0] sync_read_data;

  always_ff @(posedge clk) begin
    if (mem_we) begin
      prog_mem[mem_addr] <= mem_wdata;
    end
    // A synchronous memory with a read enable: the output holds between reads, and a
    // read in the clock of a write to the same word returns the old word.
    if (mem_re) begin
      sync_read_data <= prog_mem[mem_addr];
    end
  end

  assign mem_data = MEM_SYNC ? sync_read_data : prog_mem[mem_addr];

  // A running core's fetch pattern: four-clock slots, rom_re in Q1, straight-line PC.
  logic [ 1:0] fetch_phase;
  logic [10:0] fetch_pc;
  logic [10:0] scrub_rom_addr;
  logic        scrub_rom_re;
  logic        scrub_rom_we;
  logic        scrub_core_running;

  always_ff @(posedge clk) begin
    if (!bench_fetch) begin
      fetch_phase     <= 2'd0;
      fetch_pc        <= rom_addr;
      pass_done_count <= '0;
    end else begin
      fetch_phase <= fetch_phase + 2'd1;
      if (fetch_phase == 2'd3) begin
        fetch_pc <= fetch_pc + 11'd1;
      end
      if (pass_done) begin
        pass_done_count <= pass_done_count + 32'd1;
      end
    end
  end

  assign scrub_rom_addr = bench_fetch ? fetch_pc : rom_addr;
  assign scrub_rom_re = bench_fetch ? fetch_phase == 2'd0 : rom_re;
  assign scrub_rom_we = bench_fetch ? 1'b0 : rom_we;
  assign scrub_core_running = bench_fetch ? 1'b1 : core_running;

  assign observed = {
    mem_addr, mem_re, mem_we, mem_wdata, mem_data, rom_data, crc_error, pass_done, reg_rdata
  };

  overseer_rom_scrub u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_addr    (reg_addr),
      .reg_wdata   (reg_wdata),
      .reg_write   (reg_write),
      .reg_read    (reg_read),
      .reg_rdata   (reg_rdata),
      .rom_addr    (scrub_rom_addr),
      .rom_re      (scrub_rom_re),
      .rom_we      (scrub_rom_we),
      .rom_wdata   (rom_wdata),
      .rom_data    (rom_data),
      .core_running(scrub_core_running),
      .mem_addr    (mem_addr),
      .mem_re      (mem_re),
      .mem_we      (mem_we),
      .mem_wdata   (mem_wdata),
      .mem_data    (mem_data),
      .crc_error   (crc_error),
      .pass_done   (pass_done)
  );

endmodule
