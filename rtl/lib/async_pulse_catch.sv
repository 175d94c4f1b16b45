// async_pulse_catch: catches an asynchronous active-low pulse of any width.
// A capture flop set asynchronously by the pin holds the request until the
// user holds it and the synchronizer has passed it on; a sync_2ff brings it
// into the clock domain. The only asynchronous set in the design.
module async_pulse_catch (
    input  logic clk,
    input  logic rst,
    input  logic pulse_n,  // asynchronous, active low
    input  logic held,     // the user holds the request: the capture may clear
    output logic caught    // the capture, synchronized
);

  logic capture_q;
  logic clear;

  // Cleared only once the synchronized copy shows the request and the user
  // holds it, so that no pulse is dropped before it reaches the user.
  assign clear = held && caught;

  // The set needs no clock; the reset and the clear are synchronous, so the
  // release of the block reset has no recovery timing on this flop. Only the
  // synchronizer's first stage reads it.
  always_ff @(posedge clk or negedge pulse_n) begin
    if (!pulse_n) begin
      capture_q <= 1'b1;
    end else if (rst || clear) begin
      capture_q <= 1'b0;
    end
  end

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_capture_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(capture_q),
      .sync_out(caught)
  );

endmodule
