// overseer_safe_out: safe-state output driver with readback, staggered test
// pulses, an asynchronous safe request latched however short, a software
// request, external fault inputs and keyed recovery. Flat pins; every
// asynchronous input enters through an rtl/lib synchronizer.
module overseer_safe_out
  import reg_port_pkg::*;
  import safe_out_pkg::*;
#(
    parameter int unsigned OUTPUTS = 8,
    parameter logic [OUTPUTS-1:0] SAFE_VALUE = '0,
    parameter int unsigned FAULT_INPUTS = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,           // asynchronous, active low
    input  logic [SafeOutAddrWidth-1:0] reg_addr,
    input  logic [    RegDataWidth-1:0] reg_wdata,
    input  logic                        reg_write,
    input  logic                        reg_read,
    output logic [    RegDataWidth-1:0] reg_rdata,
    output logic [         OUTPUTS-1:0] out_drive,
    input  logic [         OUTPUTS-1:0] readback,        // asynchronous
    input  logic                        wdt_trip,        // asynchronous level
    input  logic                        lockstep_error,  // asynchronous level
    input  logic                        safe_req_n,      // asynchronous, active low
    input  logic [    FAULT_INPUTS-1:0] fault_in,        // asynchronous levels
    output logic                        safe_state
);

  if (OUTPUTS < 1 || OUTPUTS > MaxOutputs) begin : g_bad_outputs
    $error("overseer_safe_out OUTPUTS must be 1..%0d", MaxOutputs);
  end
  if (FAULT_INPUTS < 1 || FAULT_INPUTS > MaxFaultInputs) begin : g_bad_fault_inputs
    $error("overseer_safe_out FAULT_INPUTS must be 1..%0d", MaxFaultInputs);
  end

  logic                    rst;
  logic                    gate_rst;
  logic [     OUTPUTS-1:0] readback_sync;
  logic                    wdt_trip_sync;
  logic                    lockstep_sync;
  logic                    safe_req_caught;
  logic                    safe_req_held;
  logic [FAULT_INPUTS-1:0] fault_sync;
  logic [     OUTPUTS-1:0] out_q;

  reset_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (rst)
  );

  // The gates force the safe values in reset before any clock edge; they
  // feed only the pins, so the reset may reach them without a clock.
  reset_sync #(
      .ASSERT_AT_ONCE(1'b1)
  ) u_gate_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (gate_rst)
  );

  // The readback resets to the safe values, which out_q holds in reset.
  sync_2ff #(
      .WIDTH      (OUTPUTS),
      .RESET_VALUE(SAFE_VALUE)
  ) u_readback_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(readback),
      .sync_out(readback_sync)
  );

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_wdt_trip_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(wdt_trip),
      .sync_out(wdt_trip_sync)
  );

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_lockstep_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(lockstep_error),
      .sync_out(lockstep_sync)
  );

  // A safe request of any width is held by the capture flop until the safe
  // state holds it, so a pulse between two samples is not lost.
  async_pulse_catch u_safe_req_catch (
      .clk    (clk),
      .rst    (rst),
      .pulse_n(safe_req_n),
      .held   (safe_req_held),
      .caught (safe_req_caught)
  );

  sync_2ff #(
      .WIDTH      (FAULT_INPUTS),
      .RESET_VALUE('0)
  ) u_fault_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(fault_in),
      .sync_out(fault_sync)
  );

  reg_port_if #(.ADDR_WIDTH(SafeOutAddrWidth)) port ();
  safe_out_if #(
      .OUTPUTS     (OUTPUTS),
      .FAULT_INPUTS(FAULT_INPUTS)
  ) link ();

  assign port.addr  = reg_addr;
  assign port.wdata = reg_wdata;
  assign port.write = reg_write;
  assign port.read  = reg_read;
  assign reg_rdata  = port.rdata;

  safe_out_regs #(
      .OUTPUTS   (OUTPUTS),
      .SAFE_VALUE(SAFE_VALUE)
  ) u_regs (
      .clk (clk),
      .rst (rst),
      .port(port),
      .link(link)
  );

  safe_out_ctrl #(
      .OUTPUTS     (OUTPUTS),
      .SAFE_VALUE  (SAFE_VALUE),
      .FAULT_INPUTS(FAULT_INPUTS)
  ) u_ctrl (
      .clk          (clk),
      .rst          (rst),
      .readback_sync(readback_sync),
      .wdt_trip_sync(wdt_trip_sync),
      .lockstep_sync(lockstep_sync),
      .safe_req_sync(safe_req_caught),
      .fault_sync   (fault_sync),
      .safe_req_held(safe_req_held),
      .link         (link),
      .out_q        (out_q)
  );

  safe_out_gate #(
      .OUTPUTS   (OUTPUTS),
      .SAFE_VALUE(SAFE_VALUE)
  ) u_gate (
      .out_q     (out_q),
      .safe_req_n(safe_req_n),
      .rst       (gate_rst),
      .out_drive (out_drive)
  );

  assign safe_state = link.safe;

endmodule
