// rom_scrub_regs_checker: crc_error is ERROR /= 0; LOCK never falls and
// freezes REF, the range, the gap and the mode; a locked ERROR is never
// cleared; causes only from their events; results only at a result edge.
module rom_scrub_regs_checker
  import rom_scrub_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic                      lock_q,
    input logic                      learn_q,
    input logic                      cont_q,
    input logic [    ErrorWidth-1:0] error_q,
    input logic                      crc_error_q,
    input logic                      pass_done_q,
    input logic [      GapWidth-1:0] gap_q,
    input logic [  RomAddrWidth-1:0] start_q,
    input logic [  RomAddrWidth-1:0] end_q,
    input logic [      CrcWidth-1:0] ref_q,
    input logic [      CrcWidth-1:0] result_q,
    input logic [PassCountWidth-1:0] count_q,
    input logic                      end_stage,
    input logic [      CrcWidth-1:0] final_crc,
    input logic                      mismatch,
    input logic                      write_locked
);

  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_crc_error :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) crc_error_q == (error_q != '0))
  else $error("rom_scrub_regs: crc_error differs from ERROR");

  a_lock_sticky :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(!rst && lock_q) |-> lock_q)
  else $error("rom_scrub_regs: LOCK fell without a reset");

  a_no_learn_locked :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) lock_q |-> !learn_q)
  else $error("rom_scrub_regs: LEARN armed while locked");

  a_locked_frozen :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && lock_q
  ) |-> ref_q == $past(
      ref_q
  ) && start_q == $past(
      start_q
  ) && end_q == $past(
      end_q
  ) && gap_q == $past(
      gap_q
  ) && cont_q == $past(
      cont_q
  ))
  else $error("rom_scrub_regs: locked configuration changed");

  a_locked_error_kept :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst && lock_q
  ) |-> (error_q & $past(
      error_q
  )) == $past(
      error_q
  ))
  else $error("rom_scrub_regs: ERROR cleared while locked");

  a_mismatch_source :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && error_q[ErrorMismatchBit] && !$past(
      error_q[ErrorMismatchBit]
  ) |-> $past(
      mismatch
  ))
  else $error("rom_scrub_regs: MISMATCH set without a mismatching pass");

  a_write_locked_source :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && error_q[ErrorWriteLockedBit] && !$past(
      error_q[ErrorWriteLockedBit]
  ) |-> $past(
      write_locked
  ))
  else $error("rom_scrub_regs: WRITE_LOCKED set without a write while locked");

  a_cause_latched :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && $past(
      mismatch
  ) |-> error_q[ErrorMismatchBit])
  else $error("rom_scrub_regs: mismatch not latched");

  a_result_edge :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) |-> pass_done_q == $past(
      end_stage
  ) && count_q == $past(
      count_q
  ) + $past(
      end_stage
  ) && ($past(
      end_stage
  ) ? result_q == $past(
      final_crc
  ) : result_q == $past(
      result_q
  )))
  else $error("rom_scrub_regs: results changed outside a result edge");

  c_mismatch :
  cover property (@(posedge clk) disable iff (rst) mismatch);
  c_write_locked :
  cover property (@(posedge clk) disable iff (rst) write_locked);
  c_learn :
  cover property (@(posedge clk) disable iff (rst) end_stage && learn_q);

endmodule
