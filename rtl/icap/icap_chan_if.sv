// icap_chan_if: per-channel configuration from the register file to the
// debouncers, and the accepted levels and edge events back (the events also
// to the FIFO).
interface icap_chan_if #(
    parameter int unsigned CHANNELS = 4
);
  import icap_pkg::*;

  icap_config_t [CHANNELS-1:0]                    chan_config;
  logic         [CHANNELS-1:0][DebounceWidth-1:0] debounce_ticks;
  logic         [CHANNELS-1:0]                    level;
  logic         [CHANNELS-1:0]                    event_valid;
  logic         [CHANNELS-1:0]                    event_level;

  modport regs(
      output chan_config,
      output debounce_ticks,
      input level,
      input event_valid,
      input event_level
  );
  modport filter(
      input chan_config,
      input debounce_ticks,
      output level,
      output event_valid,
      output event_level
  );
  modport fifo(input event_valid, input event_level);
  modport monitor(
      input chan_config,
      input debounce_ticks,
      input level,
      input event_valid,
      input event_level
  );
endinterface
