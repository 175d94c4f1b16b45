// wdt_core_top: wdt_core with every input of its interface a free input.
module wdt_core_top
  import wdt_pkg::*;
(
    input  logic          clk,
    input  logic          rst,
    input  logic          event_valid,
    input  wdt_event_t    event_word,
    input  logic          bad_key,
    input  logic          strap,
    input  logic          halted,
    output wdt_snapshot_t snapshot,
    output logic          trip,
    output logic          reset_req,
    output logic          warn
);

  wdt_core_if link ();

  assign link.event_valid = event_valid;
  assign link.event_word  = event_word;
  assign link.bad_key     = bad_key;
  assign link.strap       = strap;
  assign link.halted      = halted;
  assign snapshot         = link.snapshot;
  assign trip             = link.trip;
  assign reset_req        = link.reset_req;
  assign warn             = link.warn;

  wdt_core u_core (
      .clk (clk),
      .rst (rst),
      .link(link)
  );

endmodule
