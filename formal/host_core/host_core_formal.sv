// host_core_formal: proof harness of cmd_exec, seq_core and prog_mem_port
// together, with free descriptors, program-memory data, interrupts and strap:
// the program-memory write strobe reaches the pins only while the core is
// halted, and every write and read cmd_exec makes finds the core halted.
module host_core_formal
  import overseer_pkg::*;
(
    input logic                        clk,
    input logic                        rst,
    input logic                        boot_halt,
    input logic [   IrqCount-1:0]      irq,
    input logic [  InsnWidth-1:0]      rom_data,
    input logic [  DataWidth-1:0]      mmio_cpu_read_data,
    input logic [  DataWidth-1:0]      mmio_host_read_data,
    input logic                        mmio_write_lost,
    // Descriptors
    input logic                        cmd_valid,
    input logic [            7:0]      cmd_error,
    input logic [            7:0]      cmd_command,
    input logic [            7:0]      cmd_sequence_number,
    input logic [LengthWidth-1:0]      cmd_length,
    input logic [ MaxPayload-1:0][7:0] cmd_payload,
    input logic [           15:0]      cmd_crc,
    // Response port
    input logic                        hdr_ready,
    input logic                        byte_ready,
    input logic                        rsp_idle
);

  cmd_if cmd_in ();
  rsp_if response ();
  dbg_if dbg ();
  prog_mem_if core_fetch ();
  prog_mem_if host_prog ();
  mmio_cpu_if mmio_cpu ();
  mmio_host_if mmio_host ();

  assign cmd_in.valid           = cmd_valid;
  assign cmd_in.error           = cmd_error;
  assign cmd_in.command         = cmd_command;
  assign cmd_in.sequence_number = cmd_sequence_number;
  assign cmd_in.length          = cmd_length;
  assign cmd_in.payload         = cmd_payload;
  assign cmd_in.crc             = cmd_crc;
  assign response.hdr_ready     = hdr_ready;
  assign response.byte_ready    = byte_ready;
  assign response.idle          = rsp_idle;
  assign mmio_cpu.read_data     = mmio_cpu_read_data;
  assign mmio_host.read_data    = mmio_host_read_data;
  assign mmio_host.write_lost   = mmio_write_lost;

  logic [  PcWidth-1:0] rom_addr;
  logic                 rom_re;
  logic                 rom_we;
  logic [InsnWidth-1:0] rom_wdata;

  localparam int unsigned RamBanks = 1;

  cmd_exec #(
      .RAM_BANKS(RamBanks)
  ) u_cmd_exec (
      .clk    (clk),
      .rst    (rst),
      .cmd_in (cmd_in),
      .rsp_out(response),
      .dbg    (dbg),
      .prog   (host_prog),
      .mmio   (mmio_host)
  );

  seq_core #(
      .RAM_BANKS(RamBanks)
  ) u_core (
      .clk      (clk),
      .rst      (rst),
      .boot_halt(boot_halt),
      .irq      (irq),
      .fetch    (core_fetch),
      .mmio     (mmio_cpu),
      .dbg      (dbg)
  );

  prog_mem_port u_prog_mem_port (
      .host_owns(dbg.halted),
      .core_bus (core_fetch),
      .host_bus (host_prog),
      .rom_addr (rom_addr),
      .rom_data (rom_data),
      .rom_re   (rom_re),
      .rom_we   (rom_we),
      .rom_wdata(rom_wdata)
  );

  // The first clock is a reset clock; every clock after it is checked.
  logic first;
  logic checks_on;

  formal_reset u_formal_reset (
      .clk      (clk),
      .rst      (rst),
      .first    (first),
      .checks_on(checks_on)
  );

  // No descriptor during the first FrameClocksMin clocks after a block
  // reset: the shortest request frame is 6 characters of 10 bits of 16 ticks,
  // at BAUD_DIV >= BaudDivMin (the specification's bound, longer than the
  // RAM initialization of at most 2,048 clocks).
  localparam int unsigned FrameClocksMin = 6 * 10 * OversampleRate * BaudDivMin;
  logic [11:0] since_reset_q;
  always_ff @(posedge clk) begin
    if (rst) since_reset_q <= '0;
    else if (32'(since_reset_q) < FrameClocksMin) since_reset_q <= since_reset_q + 1'b1;
  end
  always_comb if (32'(since_reset_q) < FrameClocksMin) assume (!cmd_valid);

  logic halted;
  assign halted = u_core.u_run_ctrl.halted_q;

  always_ff @(posedge clk) begin
    if (checks_on) begin
      a_rom_we_halted : assert (!rom_we || halted);
      a_host_write_halted : assert (!host_prog.write_strobe || halted);
      a_host_read_halted : assert (!host_prog.read_enable || halted);
      // Lemmas: the initialization writes one word a clock from the first
      // clock after the reset, and the strap waits for its end.
      l_init_length :
      assert (u_core.ctrl_bus.ram_init_busy == (32'(since_reset_q) < RamBanks * RamBankRows));
      l_init_address :
      assert (!u_core.ctrl_bus.ram_init_busy ||
          (32'(u_core.u_ram_init.addr_q) == 32'(since_reset_q)));
      l_host_quiet_after_reset :
      assert (!(32'(since_reset_q) < FrameClocksMin) || (u_cmd_exec.u_state_probe.idle &&
          !u_cmd_exec.prog_read_enable_q && !u_cmd_exec.prog_write_strobe_q &&
          !u_cmd_exec.run_req_q && !u_cmd_exec.step_req_q));
      l_boot_waits_for_init :
      assert (!u_core.u_run_ctrl.boot_wait_q || u_core.ctrl_bus.ram_init_busy);
    end
  end

endmodule
