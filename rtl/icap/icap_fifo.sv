// icap_fifo: the sequence-of-events FIFO. All events of a clock are written
// in that clock, one RAM write port per channel, at consecutive places in
// channel order, as far as there is room; the rest are counted as lost.
module icap_fifo
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned EVENT_DEPTH = 16
) (
    input logic                 clk,
    input logic                 rst,
          icap_timebase_if.fifo timebase,
          icap_chan_if.fifo     chan,
          icap_fifo_if.fifo     link
);

  localparam int unsigned PtrWidth = $clog2(EVENT_DEPTH);
  localparam int unsigned CountWidth = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned RankWidth = $clog2(ChannelsMax + 1);
  localparam logic [CountWidth-1:0] Depth = CountWidth'(EVENT_DEPTH);

  logic        [  PtrWidth-1:0]                read_ptr_q;
  logic        [  PtrWidth-1:0]                write_ptr_q;
  logic        [CountWidth-1:0]                count_q;
  logic        [ LostWidth-1:0]                lost_q;

  logic                                        pop;
  logic        [CountWidth-1:0]                kept;
  logic        [CountWidth-1:0]                room;
  logic        [  CHANNELS-1:0][RankWidth-1:0] rank;
  logic        [  CHANNELS-1:0]                push;
  logic        [  CHANNELS-1:0][ PtrWidth-1:0] push_addr;
  icap_event_t [  CHANNELS-1:0]                push_entry;
  logic        [ RankWidth-1:0]                event_total;
  logic        [ RankWidth-1:0]                push_total;
  logic        [ RankWidth-1:0]                drop_total;
  logic        [CountWidth-1:0]                count_next;
  logic        [ LostWidth-1:0]                lost_base;
  logic        [   LostWidth:0]                lost_sum;
  icap_event_t                                 head_raw;

  assign pop  = link.pop_request && (count_q != '0);
  // Entries that stay past this edge; a clear empties the FIFO before this
  // clock's events are written, so those are kept.
  assign kept = link.clear ? '0 : count_q - CountWidth'(pop);
  assign room = Depth - kept;

  // Each event's rank among this clock's events is its place behind the
  // entries that stay; the events whose rank reaches the room are dropped,
  // so only the highest channels lose and nothing in the FIFO is displaced.
  always_comb begin
    event_total = '0;
    push_total  = '0;
    for (int n = 0; n < CHANNELS; n++) begin
      rank[n]                 = event_total;
      push[n]                 = chan.event_valid[n] && (32'(rank[n]) < 32'(room));
      push_addr[n]            = write_ptr_q + PtrWidth'(rank[n]);
      push_entry[n].channel   = ChannelIndexWidth'(n);
      push_entry[n].level     = chan.event_level[n];
      push_entry[n].timestamp = timebase.time_value;
      event_total             = event_total + RankWidth'(chan.event_valid[n]);
      push_total              = push_total + RankWidth'(push[n]);
    end
  end

  assign drop_total = event_total - push_total;
  assign count_next = kept + CountWidth'(push_total);
  assign lost_base  = link.lost_clear ? '0 : lost_q;
  assign lost_sum   = {1'b0, lost_base} + (LostWidth + 1)'(drop_total);

  always_ff @(posedge clk) begin
    if (rst) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      lost_q      <= '0;
    end else begin
      // A clear moves the read place to the write place: the FIFO is empty
      // there, and this clock's events follow from it.
      if (link.clear) begin
        read_ptr_q <= write_ptr_q;
      end else if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      write_ptr_q <= write_ptr_q + PtrWidth'(push_total);
      count_q     <= count_next;
      lost_q      <= lost_sum[LostWidth] ? LostMax : lost_sum[LostWidth-1:0];
    end
  end

  ram_1rnw_flop #(
      .WIDTH      ($bits(icap_event_t)),
      .DEPTH      (EVENT_DEPTH),
      .WRITE_PORTS(CHANNELS)
  ) u_storage (
      .clk         (clk),
      .read_addr   (read_ptr_q),
      .read_data   (head_raw),
      .write_enable(push),
      .write_addr  (push_addr),
      .write_data  (push_entry)
  );

  // The storage is not reset: an empty FIFO shows an all-zero head.
  assign link.head           = (count_q != '0) ? head_raw : '0;
  assign link.not_empty      = (count_q != '0);
  assign link.not_empty_next = (count_next != '0);
  assign link.count          = EventCountWidth'(count_q);
  assign link.lost           = lost_q;

endmodule
