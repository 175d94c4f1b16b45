// baud_tick_if: the 16x oversampling tick from baud_gen, shared by the
// receiver, the transmitter and the frame receiver's timers.
interface baud_tick_if;
  logic tick;  // one clock every BAUD_DIV clocks

  modport source(output tick);
  modport sink(input tick);
endinterface
