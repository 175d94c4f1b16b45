// core_phase_if: the four-phase ring of the core. run_ctrl lets it advance
// (running) or restarts it at Q1 (core reset) and decodes the phase into the
// strobes of the cycle; the fetch read enable goes out to the program memory.
interface core_phase_if;
  import overseer_pkg::*;

  phase_e phase;
  logic   fetch_enable;  // registered: Q1 of a running core (program-memory read enable)
  logic   advance;  // the ring steps at the end of this clock
  logic   restart;  // the ring returns to Q1 at the end of this clock
  logic   run_next;  // the core runs in the next clock

  modport gen(  // phase_gen
      input advance,
      input restart,
      input run_next,
      output phase,
      output fetch_enable
  );
  modport ctrl(  // run_ctrl
      output advance,
      output restart,
      output run_next,
      input phase
  );
  modport fetch(  // core_ports
      input fetch_enable
  );
endinterface
