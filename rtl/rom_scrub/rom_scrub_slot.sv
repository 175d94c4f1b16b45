// rom_scrub_slot: finds the sequencer's instruction slots from rom_re and
// core_running, steals Q3 and Q4 for one read with a fetch's two-clock
// timing, and drives the memory's address and read enable through one
// multiplexer. The sequencer always wins: the select falls combinationally;
// it depends on flops and the sequencer's outputs only, never on the reset.
module rom_scrub_slot
  import rom_scrub_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst,
    input  logic                  [RomAddrWidth-1:0] rom_addr,
    input  logic                                     rom_re,
    input  logic                                     rom_we,
    input  logic                                     core_running,
    input  logic                  [RomWordWidth-1:0] mem_data,
    output logic                  [RomAddrWidth-1:0] mem_addr,
    output logic                                     mem_re,
           rom_scrub_read_if.slot                    link
);

  slot_phase_e                    phase_q;
  slot_phase_e                    phase_next;
  logic                           rom_re_q;
  logic                           first_ok_q;
  logic                           word_valid_q;
  logic        [RomWordWidth-1:0] word_q;
  logic                           want;
  logic                           scrub_re;
  logic                           capture;
  logic                           select;

  // Q1 is a running clock with rom_re; Q2..Q4 follow only while the core
  // keeps running, so a halt or core reset drops the tracker at once.
  always_comb begin
    phase_next = SlotNone;
    if (core_running) begin
      if (rom_re) begin
        phase_next = SlotQ2;
      end else if (phase_q == SlotQ2) begin
        phase_next = SlotQ3;
      end else if (phase_q == SlotQ3) begin
        phase_next = SlotQ4;
      end
    end
  end

  // A read starts in Q3 only for a pass in RUN; its second clock only when
  // its first was selected, so a second clock never reads on its own. The
  // first edge in reset clears phase_q and first_ok_q, and with them want.
  assign want = ((phase_q == SlotQ3) && link.read_want) || ((phase_q == SlotQ4) && first_ok_q);
  assign select = want && core_running && !rom_re && !rom_we && !rom_re_q;
  // Read enable in the first clock only, as a fetch has it.
  assign scrub_re = (phase_q == SlotQ3);
  assign capture = select && (phase_q == SlotQ4);

  assign mem_addr = select ? link.read_addr : rom_addr;
  assign mem_re = select ? scrub_re : rom_re;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase_q      <= SlotNone;
      rom_re_q     <= 1'b0;
      first_ok_q   <= 1'b0;
      word_valid_q <= 1'b0;
      word_q       <= '0;
    end else begin
      phase_q      <= phase_next;
      rom_re_q     <= rom_re;
      first_ok_q   <= select && (phase_q == SlotQ3);
      word_valid_q <= capture;
      if (capture) begin
        word_q <= mem_data;
      end
    end
  end

  assign link.word_valid = word_valid_q;
  assign link.word       = word_q;
  assign link.slot_end   = (phase_q == SlotQ4) && core_running;

endmodule
