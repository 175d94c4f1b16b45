// wdt_core_if: the watchdog domain's side, in wdt_clk: synchronized events
// and inputs in, the state snapshot, the outputs and the clock toggle out.
interface wdt_core_if;
  import wdt_pkg::*;

  logic          event_valid;
  wdt_event_t    event_word;
  logic          bad_key;  // synchronized bad-key flag
  logic          strap;  // synchronized enable_strap
  logic          halted;  // synchronized core_halted
  wdt_snapshot_t snapshot;
  logic          trip;
  logic          reset_req;
  logic          warn;
  logic          clock_toggle;  // flips at every wdt_clk edge, for the clock monitor

  modport core(
      input event_valid,
      input event_word,
      input bad_key,
      input strap,
      input halted,
      output snapshot,
      output trip,
      output reset_req,
      output warn,
      output clock_toggle
  );
  modport monitor(
      input event_valid,
      input event_word,
      input bad_key,
      input strap,
      input halted,
      input snapshot,
      input trip,
      input reset_req,
      input warn,
      input clock_toggle
  );
endinterface
