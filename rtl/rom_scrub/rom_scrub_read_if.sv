// rom_scrub_read_if: the pass logic asks the slot unit for stolen reads of
// one address; the slot unit returns each clean word for one clock and the
// slot ends that count the gap.
interface rom_scrub_read_if;
  import rom_scrub_pkg::*;

  logic                    read_want;  // pass state RUN: read ADDR in the next T = Q3
  logic [RomAddrWidth-1:0] read_addr;  // ADDR
  logic                    word_valid;  // WV: a clean word is in the word register
  logic [RomWordWidth-1:0] word;  // the word register
  logic                    slot_end;  // the clock is a Q4 of a running core

  modport slot(input read_want, input read_addr, output word_valid, output word, output slot_end);
  modport pass(output read_want, output read_addr, input word_valid, input word, input slot_end);
  modport monitor(input read_want, input read_addr, input word_valid, input word, input slot_end);
endinterface
