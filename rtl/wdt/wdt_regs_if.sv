// wdt_regs_if: the register domain's side of the crossings, in clk: events
// out, bad-key flag out, snapshots and the synchronized strap in, and the clk
// copy of the trip flag.
interface wdt_regs_if;
  import wdt_pkg::*;

  logic          event_valid;
  wdt_event_t    event_word;
  logic          event_busy;
  logic          bad_key;
  logic          snapshot_valid;
  wdt_snapshot_t snapshot;
  logic          trip;
  logic          strap;  // enable_strap synchronized into clk

  modport regs(
      output event_valid,
      output event_word,
      input event_busy,
      output bad_key,
      input snapshot_valid,
      input snapshot,
      output trip,
      input strap
  );
  modport monitor(
      input event_valid,
      input event_word,
      input event_busy,
      input bad_key,
      input snapshot_valid,
      input snapshot,
      input trip,
      input strap
  );
endinterface
