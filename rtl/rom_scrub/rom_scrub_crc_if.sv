// rom_scrub_crc_if: the pass logic feeds words to the CRC unit and ends or
// aborts passes; the register unit arms the self-test and takes each result.
interface rom_scrub_crc_if;
  import rom_scrub_pkg::*;

  logic                    word_enter;  // the word enters C at the edge
  logic [RomWordWidth-1:0] word;  // the word that enters
  logic                    pass_last;  // it is the pass's last word (pass end)
  logic                    pass_abort;  // a program load abandons the pass
  logic                    selftest_arm;  // CTRL write with SELFTEST = 1
  logic                    selftest_armed;  // the inversion waits for the next word
  logic                    end_stage;  // END_STAGE: results land at the edge
  logic [    CrcWidth-1:0] final_crc;  // F = C XOR final value

  modport pass(output word_enter, output word, output pass_last, output pass_abort);
  modport crc(
      input word_enter,
      input word,
      input pass_last,
      input pass_abort,
      input selftest_arm,
      output selftest_armed,
      output end_stage,
      output final_crc
  );
  modport regs(output selftest_arm, input selftest_armed, input end_stage, input final_crc);
  modport monitor(
      input word_enter,
      input word,
      input pass_last,
      input pass_abort,
      input selftest_arm,
      input selftest_armed,
      input end_stage,
      input final_crc
  );
endinterface
