// lockstep_status_if: state of the comparator and the self-test shown in the
// registers, and the self-test start command from the register port.
interface lockstep_status_if #(
    parameter int unsigned GROUPS = 4
);
  logic              comparing;
  logic              error;
  logic [GROUPS-1:0] syndrome;
  logic              st_start;  // CTRL write with ST_START = 1, one clock
  logic              st_busy;
  logic              st_done;
  logic              st_last_fail;
  logic              st_abort;
  logic              st_error;
  logic [GROUPS-1:0] st_syndrome;

  modport compare(output comparing, output error, output syndrome);
  modport selftest(
      input st_start,
      output st_busy,
      output st_done,
      output st_last_fail,
      output st_abort,
      output st_error,
      output st_syndrome
  );
  modport regs(
      input comparing,
      input error,
      input syndrome,
      output st_start,
      input st_busy,
      input st_done,
      input st_last_fail,
      input st_abort,
      input st_error,
      input st_syndrome
  );
endinterface
