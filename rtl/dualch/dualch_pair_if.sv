// dualch_pair_if: one channel pair. The register file drives its
// configuration and the configuration-write and clear strobes; the three
// filters drive the filtered levels; the pair state machine drives its state,
// its status terms, its outputs and the events that set PENDING.
interface dualch_pair_if;
  import dualch_pkg::*;

  // register file to the filters and the state machine
  dualch_config_t                     pair_config;
  logic           [DebounceWidth-1:0] debounce_ticks;
  logic           [   TimerWidth-1:0] disc_time;
  logic           [   TimerWidth-1:0] rst_min;
  logic           [   TimerWidth-1:0] rst_max;
  logic                               config_write;  // a write LOCK let through, this pair
  logic                               clear;  // a CLEAR write with this pair's bit set
  // filters to the state machine and the register file
  logic                               level_a;
  logic                               level_b;
  logic                               level_btn;
  // state machine to the register file and the top
  dualch_state_e                      state;
  logic                               demand_seen;
  logic                               ok;
  logic                               demand;
  logic                               discrepant;
  logic           [   CauseWidth-1:0] cause;
  logic                               state_change;  // STATE changes at this edge
  logic                               short_press;  // a short press ends in this clock
  logic                               release_out;
  logic                               fault_out;

  modport regs(
      output pair_config,
      output debounce_ticks,
      output disc_time,
      output rst_min,
      output rst_max,
      output config_write,
      output clear,
      input level_a,
      input level_b,
      input level_btn,
      input state,
      input demand_seen,
      input ok,
      input demand,
      input discrepant,
      input cause,
      input state_change,
      input short_press,
      input release_out,
      input fault_out
  );
  modport filter(input pair_config, input debounce_ticks);
  modport pair(
      input pair_config,
      input disc_time,
      input rst_min,
      input rst_max,
      input config_write,
      input clear,
      input level_a,
      input level_b,
      input level_btn,
      output state,
      output demand_seen,
      output ok,
      output demand,
      output discrepant,
      output cause,
      output state_change,
      output short_press,
      output release_out,
      output fault_out
  );
  modport monitor(
      input pair_config,
      input debounce_ticks,
      input disc_time,
      input rst_min,
      input rst_max,
      input config_write,
      input clear,
      input level_a,
      input level_b,
      input level_btn,
      input state,
      input demand_seen,
      input ok,
      input demand,
      input discrepant,
      input cause,
      input state_change,
      input short_press,
      input release_out,
      input fault_out
  );
endinterface
