// wdt_mon_if: between the register domain's registers and the clock monitor
// of overseer_wdt, both in clk: switch and settings one way, the window's
// verdict and count back.
interface wdt_mon_if;
  import wdt_pkg::*;

  logic                           on;
  wdt_mon_config_t                settings;
  logic                           clock_fault;  // this clock ends a window outside the band
  logic            [MonWidth-1:0] last_count;  // the count of the last completed window

  modport regs(output on, output settings, input clock_fault, input last_count);
  modport mon(input on, input settings, output clock_fault, output last_count);
  modport monitor(input on, input settings, input clock_fault, input last_count);
endinterface
