// phase_gen: the one-hot Q1..Q4 ring of the four-phase cycle. It steps while
// the core runs and waits at Q1 (the next instruction's fetch) while halted;
// the program-memory read enable is high in Q1 of a running core.
module phase_gen
  import overseer_pkg::*;
(
    input logic             clk,
    input logic             rst,
          core_phase_if.gen phase_bus
);

  phase_e phase_q;
  phase_e phase_next;
  logic   fetch_enable_q;

  always_comb begin
    phase_next = phase_q;
    if (phase_bus.restart) begin
      phase_next = PHASE_Q1;
    end else if (phase_bus.advance) begin
      unique case (phase_q)
        PHASE_Q1: phase_next = PHASE_Q2;
        PHASE_Q2: phase_next = PHASE_Q3;
        PHASE_Q3: phase_next = PHASE_Q4;
        PHASE_Q4: phase_next = PHASE_Q1;
        default:  phase_next = PHASE_Q1;
      endcase
    end
  end

  // The read enable is a flop of its own so that the program-memory bus is
  // driven from registers only; while halted the host owns the bus.
  always_ff @(posedge clk) begin
    if (rst) begin
      phase_q        <= PHASE_Q1;
      fetch_enable_q <= 1'b0;
    end else begin
      phase_q        <= phase_next;
      fetch_enable_q <= phase_bus.run_next && (phase_next == PHASE_Q1);
    end
  end

  assign phase_bus.phase        = phase_q;
  assign phase_bus.fetch_enable = fetch_enable_q;

endmodule
