// icap_timebase_if: the shared prescaler period in, the tick and the
// free-running timestamp out.
interface icap_timebase_if;
  import icap_pkg::*;

  logic [PrescaleWidth-1:0] prescale;
  logic                     tick;
  logic [    TimeWidth-1:0] time_value;

  modport timebase(input prescale, output tick, output time_value);
  modport regs(output prescale, input tick, input time_value);
  modport filter(input tick);
  modport monitor(input prescale, input tick, input time_value);
endinterface
