// icap_fifo_if: the event FIFO's pop, clear and LOST clear from the register
// file, and its oldest entry, fill count and LOST count back.
interface icap_fifo_if;
  import icap_pkg::*;

  logic                              pop_request;
  logic                              clear;
  logic                              lost_clear;
  icap_event_t                       head;
  logic                              not_empty;
  logic                              not_empty_next;
  logic        [EventCountWidth-1:0] count;
  logic        [      LostWidth-1:0] lost;

  modport regs(
      output pop_request,
      output clear,
      output lost_clear,
      input head,
      input not_empty,
      input not_empty_next,
      input count,
      input lost
  );
  modport fifo(
      input pop_request,
      input clear,
      input lost_clear,
      output head,
      output not_empty,
      output not_empty_next,
      output count,
      output lost
  );
  modport monitor(
      input pop_request,
      input clear,
      input lost_clear,
      input head,
      input not_empty,
      input not_empty_next,
      input count,
      input lost
  );
endinterface
