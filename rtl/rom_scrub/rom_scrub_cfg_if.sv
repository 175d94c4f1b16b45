// rom_scrub_cfg_if: range, mode and start command from the register unit to
// the pass logic, and the pass state back for STATUS.
interface rom_scrub_cfg_if;
  import rom_scrub_pkg::*;

  logic                    cont;  // CONT
  logic                    single_cmd;  // CTRL write with SINGLE = 1 in this clock
  logic [    GapWidth-1:0] gap;  // G
  logic [RomAddrWidth-1:0] start_addr;  // START
  logic [RomAddrWidth-1:0] end_addr;  // END
  logic                    range_err;  // START > END
  logic                    busy_run;  // S = RUN
  logic                    in_gap;  // S = GAP

  modport regs(
      output cont,
      output single_cmd,
      output gap,
      output start_addr,
      output end_addr,
      output range_err,
      input busy_run,
      input in_gap
  );
  modport pass(
      input cont,
      input single_cmd,
      input gap,
      input start_addr,
      input end_addr,
      input range_err,
      output busy_run,
      output in_gap
  );
  modport monitor(
      input cont,
      input single_cmd,
      input gap,
      input start_addr,
      input end_addr,
      input range_err,
      input busy_run,
      input in_gap
  );
endinterface
