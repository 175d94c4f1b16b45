// rom_scrub_lock_props: LOCK and ERROR of overseer_rom_scrub as clocked
// immediate assertions for SymbiYosys, bound into rom_scrub_regs: LOCK never
// falls; while locked REF, START, END, GAP and CONT never change and no LEARN
// is armed; a locked ERROR is never cleared; crc_error is ERROR /= 0.
module rom_scrub_lock_props
  import rom_scrub_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic                    lock_q,
    input logic                    learn_q,
    input logic                    cont_q,
    input logic [  ErrorWidth-1:0] error_q,
    input logic                    crc_error_q,
    input logic [    GapWidth-1:0] gap_q,
    input logic [RomAddrWidth-1:0] start_q,
    input logic [RomAddrWidth-1:0] end_q,
    input logic [    CrcWidth-1:0] ref_q
);

  logic                    past_valid = 1'b0;
  logic                    past_rst;
  logic                    past_lock;
  logic                    past_cont;
  logic [  ErrorWidth-1:0] past_error;
  logic [    GapWidth-1:0] past_gap;
  logic [RomAddrWidth-1:0] past_start;
  logic [RomAddrWidth-1:0] past_end;
  logic [    CrcWidth-1:0] past_ref;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst   <= rst;
    past_lock  <= lock_q;
    past_cont  <= cont_q;
    past_error <= error_q;
    past_gap   <= gap_q;
    past_start <= start_q;
    past_end   <= end_q;
    past_ref   <= ref_q;
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst && !rst) begin
      a_lock_sticky : assert (!past_lock || lock_q);
      a_locked_frozen :
      assert (!past_lock || (ref_q == past_ref && start_q == past_start && end_q == past_end
                             && gap_q == past_gap && cont_q == past_cont));
      a_locked_error_kept : assert (!past_lock || ((error_q & past_error) == past_error));
    end
    if (past_valid && !rst) begin
      a_no_learn_locked : assert (!lock_q || !learn_q);
      a_crc_error : assert (crc_error_q == (error_q != '0));
    end
  end

endmodule
