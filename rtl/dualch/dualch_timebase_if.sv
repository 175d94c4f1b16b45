// dualch_timebase_if: the prescaler period from the register file, and the
// shared tick to every filter and pair timer.
interface dualch_timebase_if;
  import dualch_pkg::*;

  logic [PrescaleWidth-1:0] prescale;
  logic                     tick;

  modport timebase(input prescale, output tick);
  modport regs(output prescale, input tick);
  modport user(input tick);
  modport monitor(input prescale, input tick);
endinterface
