// lockstep_inject_if: self-test injection between lockstep_selftest and
// lockstep_compare: the forced bit, the group it belongs to, and what the
// comparator saw.
interface lockstep_inject_if #(
    parameter int unsigned GROUPS      = 4,
    parameter int unsigned TOTAL_WIDTH = 32
);
  logic [TOTAL_WIDTH-1:0] mask;  // one bit while a self-test runs, else 0
  logic [     GROUPS-1:0] expected;  // the group of the injected bit, from the group counter
  logic [     GROUPS-1:0] detected;  // per-group mismatch, gated by the enable
  logic                   comparing;

  modport selftest(output mask, output expected, input detected, input comparing);
  modport compare(input mask, input expected, output detected, output comparing);
  modport monitor(input mask, input expected, input detected, input comparing);
endinterface
