// phase_gen_checker: the ring is one-hot, steps Q1->Q2->Q3->Q4->Q1 only when
// told to, holds otherwise, restarts at Q1, and enables the fetch in Q1 only.
module phase_gen_checker
  import overseer_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic [3:0] phase,
    input logic       advance,
    input logic       restart,
    input logic       fetch_enable
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops, so checking starts once the reset has been seen at a clock edge.
  bit   armed;
  logic checks_off;

  initial armed = 1'b0;
  always @(posedge clk) begin
    if (rst) armed <= 1'b1;
  end
  assign checks_off = rst || !armed;

  a_one_hot :
  assert property (@(posedge clk) disable iff (checks_off) $onehot(phase))
  else $error("phase_gen: phase is not one-hot");

  a_q1_to_q2 :
  assert property (@(posedge clk) disable iff (checks_off)
      advance && !restart && (phase == PHASE_Q1) |=> (phase == PHASE_Q2))
  else $error("phase_gen: Q1 not followed by Q2");

  a_q2_to_q3 :
  assert property (@(posedge clk) disable iff (checks_off)
      advance && !restart && (phase == PHASE_Q2) |=> (phase == PHASE_Q3))
  else $error("phase_gen: Q2 not followed by Q3");

  a_q3_to_q4 :
  assert property (@(posedge clk) disable iff (checks_off)
      advance && !restart && (phase == PHASE_Q3) |=> (phase == PHASE_Q4))
  else $error("phase_gen: Q3 not followed by Q4");

  a_q4_to_q1 :
  assert property (@(posedge clk) disable iff (checks_off)
      advance && !restart && (phase == PHASE_Q4) |=> (phase == PHASE_Q1))
  else $error("phase_gen: Q4 not followed by Q1");

  a_hold :
  assert property (@(posedge clk) disable iff (checks_off) !advance && !restart |=> $stable(phase))
  else $error("phase_gen: phase moved without advance");

  a_restart :
  assert property (@(posedge clk) disable iff (checks_off) restart |=> (phase == PHASE_Q1))
  else $error("phase_gen: restart did not return to Q1");

  a_fetch_in_q1 :
  assert property (@(posedge clk) disable iff (checks_off) fetch_enable |-> (phase == PHASE_Q1))
  else $error("phase_gen: read enable outside Q1");

endmodule
