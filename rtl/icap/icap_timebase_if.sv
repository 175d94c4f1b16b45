// icap_timebase_if: the shared prescaler period and the debug TIME load in,
// the tick and the free-running timestamp out.
interface icap_timebase_if;
  import icap_pkg::*;

  logic [PrescaleWidth-1:0] prescale;
  logic                     time_load;
  logic [    TimeWidth-1:0] time_set;
  logic                     tick;
  logic [    TimeWidth-1:0] time_value;

  modport timebase(input prescale, input time_load, input time_set, output tick, output time_value);
  modport regs(output prescale, output time_load, output time_set, input tick, input time_value);
  modport filter(input tick);
  modport fifo(input time_value);
  modport monitor(input prescale, input time_load, input time_set, input tick, input time_value);
endinterface
