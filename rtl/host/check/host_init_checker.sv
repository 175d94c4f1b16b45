// host_init_checker: the host port against the data RAM initialization after
// reset. No request frame completes during it at any legal BAUD_DIV (shown
// at elaboration), no descriptor at all where a line-error NAK cannot either,
// and no run, step, register write or RAM write request reaches the core.
module host_init_checker
  import overseer_pkg::*;
#(
    parameter int unsigned RAM_BANKS = 2,
    parameter int unsigned BAUD_DIV  = 20
) (
    input logic       clk,
    input logic       rst,
    input logic       ram_init_busy,  // the core's initialization is writing
    input logic       cmd_valid,
    input logic [7:0] cmd_error,
    input logic       run_req,
    input logic       step_req,
    input logic       reg_write,
    input logic       ram_write
);

  // Ticks from the start of a frame's first character to the beat of its
  // last one (stop sample 11), and from the start of a character with a line
  // error to its NAK (the stop sample 11 beat, then the idle gap).
  localparam int unsigned CharTicks = 10 * OversampleRate;
  localparam int unsigned StopBeatTicks = 9 * OversampleRate + VoteLastSample;
  localparam int unsigned FrameCharsMin = 6;  // SOF CMD SEQ LEN CRC_HI CRC_LO
  localparam int unsigned FrameTicksMin = (FrameCharsMin - 1) * CharTicks + StopBeatTicks;
  localparam int unsigned LineNakTicksMin = StopBeatTicks + IdleGapBits * OversampleRate;
  localparam int unsigned InitClocksMax = RamBanksMax * RamBankRows;
  localparam int unsigned InitClocks = RAM_BANKS * RamBankRows;

  if (FrameTicksMin * BaudDivMin <= InitClocksMax) begin : g_frame_bound_broken
    $error("host_init_checker: a request frame can complete within the RAM initialization");
  end

  logic line_nak;
  assign line_nak = (cmd_error == NakFramingError) || (cmd_error == NakBreak);

  default clocking checker_clock @(posedge clk);
  endclocking
  default disable iff (rst || $time == 0);

  // Request frames are too long to complete within the initialization.
  a_no_frame_during_init :
  assert property (cmd_valid && !line_nak |-> !ram_init_busy)
  else $error("a frame descriptor completed during the RAM initialization");

  if (LineNakTicksMin * BAUD_DIV > InitClocks) begin : g_no_descriptor
    a_no_descriptor_during_init :
    assert property (cmd_valid |-> !ram_init_busy)
    else $error("a descriptor completed during the RAM initialization");
  end

  a_no_request_during_init :
  assert property (ram_init_busy |-> !(run_req || step_req || reg_write || ram_write))
  else $error("run, step, register write or RAM write request during the RAM initialization");

endmodule
