// rom_scrub_pass: the pass state (IDLE, RUN, GAP), the present and last
// address, the gap counter, and the abort of a pass by a program load.
module rom_scrub_pass
  import rom_scrub_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
    input logic                  rom_we,
          rom_scrub_read_if.pass read_link,
          rom_scrub_cfg_if.pass  cfg,
          rom_scrub_crc_if.pass  crc
);

  pass_state_e                    state_q;
  pass_state_e                    state_next;
  logic        [RomAddrWidth-1:0] addr_q;
  logic        [RomAddrWidth-1:0] addr_next;
  logic        [RomAddrWidth-1:0] last_q;
  logic        [RomAddrWidth-1:0] last_next;
  logic        [    GapWidth-1:0] gap_count_q;
  logic        [    GapWidth-1:0] gap_count_next;
  logic                           start;
  logic                           running_pass;
  logic                           at_last;

  assign running_pass = (state_q == PassRun);
  assign at_last = (addr_q == last_q);

  // Rows of the pass table in priority order; start is the shared action.
  always_comb begin
    state_next     = state_q;
    addr_next      = addr_q;
    last_next      = last_q;
    gap_count_next = gap_count_q;
    start          = 1'b0;
    unique case (state_q)
      PassRun: begin
        if (rom_we) begin
          start = 1'b1;
        end else if (read_link.word_valid) begin
          if (!at_last) begin
            addr_next = addr_q + 1'b1;
          end else if (!cfg.cont) begin
            state_next = PassIdle;
          end else if (cfg.gap == '0) begin
            start = 1'b1;
          end else begin
            state_next     = PassGap;
            gap_count_next = cfg.gap;
          end
        end
      end
      PassGap: begin
        if (!cfg.cont) begin
          state_next = PassIdle;
        end else if (read_link.slot_end) begin
          // GC >= 1 in GAP; a count of 1 ends the gap at this slot end.
          if (gap_count_q <= GapWidth'(1)) begin
            start = 1'b1;
          end else begin
            gap_count_next = gap_count_q - 1'b1;
          end
        end
      end
      PassIdle: begin
        start = cfg.cont || cfg.single_cmd;
      end
      default: begin
        state_next = PassIdle;
      end
    endcase
    if (start) begin
      if (cfg.range_err) begin
        state_next = PassIdle;
      end else begin
        state_next = PassRun;
        addr_next  = cfg.start_addr;
        last_next  = cfg.end_addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q     <= PassIdle;
      addr_q      <= '0;
      last_q      <= '0;
      gap_count_q <= '0;
    end else begin
      state_q     <= state_next;
      addr_q      <= addr_next;
      last_q      <= last_next;
      gap_count_q <= gap_count_next;
    end
  end

  assign read_link.read_want = running_pass;
  assign read_link.read_addr = addr_q;

  assign cfg.busy_run        = running_pass;
  assign cfg.in_gap          = (state_q == PassGap);

  // A load wins over a word in the same clock: the word is dropped.
  assign crc.pass_abort      = running_pass && rom_we;
  assign crc.word_enter      = running_pass && read_link.word_valid && !rom_we;
  assign crc.pass_last       = crc.word_enter && at_last;
  assign crc.word            = read_link.word;

endmodule
