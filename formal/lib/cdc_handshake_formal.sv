// cdc_handshake_formal: cdc_handshake between two free clocks, each side reset by
// its own reset_sync from one pin that may fall and rise at any time, any number
// of times: the word loads at every load, in reset too; each request (a load out
// of reset) is decided at most once, whole, never after a later reset, not
// overtaken; a load in reset never; outputs change only at dst_clk edges.
module cdc_handshake_formal (
    input logic       src_clk,
    input logic       dst_clk,
    input logic       rst_n,
    input logic       src_valid,
    input logic [3:0] src_data
);

  logic       src_rst;
  logic       dst_rst;
  logic       src_busy;
  logic       dst_valid;
  logic [3:0] dst_data;
  logic       load;
  logic       request;
  logic [2:0] requests;
  logic [3:0] load_data;
  logic       load_requested;
  logic       reset_seen = 1'b0;
  logic       dst_edge_seen = 1'b0;
  logic [3:0] load_data_at_dst_edge;
  logic       load_requested_at_dst_edge;
  logic       step_seen;
  logic       dst_clk_before;
  logic       dst_rst_before;
  logic       dst_valid_before;
  logic [3:0] dst_data_before;
  logic [2:0] requests_before;
  logic [2:0] decisions_before;
  logic       dst_clk_rose;
  logic       decision;
  logic [2:0] decisions;
  logic       src_edge_seen = 1'b0;
  logic [3:0] word_before_src_edge;
  logic [3:0] src_data_before_src_edge;
  logic       load_before_src_edge;
  logic       request_before_src_edge;
  logic       req_before_src_edge;
  logic       sampled_before_src_edge;

  // One pin term resets both sides, each through its own reset_sync with
  // ASSERT_AT_ONCE, as in the watchdog's wiring: asserted at once, released at
  // the 2nd edge of each clock.
  reset_sync #(
      .ASSERT_AT_ONCE(1'b1)
  ) u_src_reset_sync (
      .clk        (src_clk),
      .rst_n_async(rst_n),
      .rst        (src_rst)
  );
  reset_sync #(
      .ASSERT_AT_ONCE(1'b1)
  ) u_dst_reset_sync (
      .clk        (dst_clk),
      .rst_n_async(rst_n),
      .rst        (dst_rst)
  );

  cdc_handshake #(
      .WIDTH(4)
  ) u_cdc (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_valid(src_valid),
      .src_data (src_data),
      .src_busy (src_busy),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // The pin is low at the first step (nothing is known before a reset); after
  // that it is free unless ONE_RESET keeps it high once it has risen.
  always_ff @(posedge src_clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end else begin
      reset_seen <= reset_seen;
    end
  end
  always_comb begin
    assume (reset_seen);
  end
`ifdef ONE_RESET
  logic released = 1'b0;
  always_ff @(posedge src_clk or posedge rst_n) begin
    if (rst_n) begin
      released <= 1'b1;
    end else begin
      released <= released;
    end
  end
  always_comb begin
    if (released) begin
      assume (rst_n);
    end
  end
`endif

  // A load is src_valid with src_busy = 0 in a source clock, whatever src_rst:
  // the word register takes src_data there. A load out of reset is a request;
  // a load in reset raises none and is dropped. requests and decisions count
  // since the last fall of the pin (cleared at once, as both resets assert),
  // so a decision on a request from before a reset counts against none; the
  // counters wrap together. load_data and load_requested are of the latest
  // load of either kind.
  assign load    = src_valid && !src_busy;
  assign request = load && !src_rst;
  always_ff @(posedge src_clk or negedge rst_n) begin
    if (!rst_n) begin
      requests <= '0;
    end else if (request) begin
      requests <= requests + 1'b1;
    end
  end
  always_ff @(posedge src_clk) begin
    if (load) begin
      load_data      <= src_data;
      load_requested <= !src_rst;
    end
  end

  // The destination outputs are flops of dst_clk with a synchronous reset, so
  // their values are claimed only from the first destination edge, which comes
  // in reset. The word of the latest load just before the last destination
  // edge is what a delivery decided at that edge must carry, and that load
  // must have been a request.
  always_ff @(posedge dst_clk) begin
    dst_edge_seen              <= 1'b1;
    load_data_at_dst_edge      <= load_data;
    load_requested_at_dst_edge <= load_requested;
  end

  // The solver's steps: a flop takes what held at the step before its edge,
  // and an asynchronous reset acts within the step at which the pin falls.
  cdc_handshake_formal_step u_step (
      .dst_clk         (dst_clk),
      .dst_rst         (dst_rst),
      .dst_valid       (dst_valid),
      .dst_data        (dst_data),
      .requests        (requests),
      .decisions       (decisions),
      .step_seen       (step_seen),
      .dst_clk_before  (dst_clk_before),
      .dst_rst_before  (dst_rst_before),
      .dst_valid_before(dst_valid_before),
      .dst_data_before (dst_data_before),
      .requests_before (requests_before),
      .decisions_before(decisions_before)
  );

  // A delivery is decided at the destination edge that sets dst_valid (a take
  // out of reset); the user acts on it at the next destination edge. A pin
  // fall at the very step of that edge comes after what the edge took, so the
  // decision counts in the epoch the fall ends; the new one starts at 0.
  assign dst_clk_rose = step_seen && dst_clk && !dst_clk_before;
  assign decision     = dst_clk_rose && dst_valid;
  assign decisions    = !rst_n ? 3'd0 : (decisions_before + {2'd0, decision});

  // The word the destination samples at a take, src_data, the load and
  // request conditions, req_q and the synchronized request just before each
  // source edge, so that the word and req_q after that edge are judged on what
  // held then. A request seen in destination reset is flushed before the
  // destination leaves reset, and a take in reset decides nothing, so only one
  // out of reset may be sampled.
  always_ff @(posedge src_clk) begin
    src_edge_seen            <= 1'b1;
    word_before_src_edge     <= u_cdc.data_q;
    src_data_before_src_edge <= src_data;
    load_before_src_edge     <= load;
    request_before_src_edge  <= request;
    req_before_src_edge      <= u_cdc.req_q;
    sampled_before_src_edge  <= u_cdc.req_sync && !dst_rst;
  end

  always_comb begin
    // Reset rules, from the moment the pin falls, before any clock edge.
    a_no_request_seen_in_src_reset : assert (!(src_rst && u_cdc.u_req_sync.async_in));
    a_no_ack_seen_in_dst_reset : assert (!(dst_rst && u_cdc.u_ack_sync.async_in));
    // Since the last reset: decisions = requests or one fewer (none twice,
    // none on a request from before the reset, none overtaken by a later one).
    a_once : assert ((requests == decisions) || (requests == decisions + 3'd1));
    // A decision needs a request of its epoch pending just before its edge, the
    // latest load before that edge must be that request (a load in reset is
    // never decided), and an edge in destination reset decides nothing.
    if (decision) begin
      a_decided_only_pending : assert (requests_before == decisions_before + 3'd1);
      a_decided_only_requested : assert (load_requested_at_dst_edge);
      a_no_decision_in_dst_reset : assert (!dst_rst_before);
    end
    // Whenever dst_valid = 1 (until the user's edge, reset or not), dst_data
    // is the word of the load decided at the edge that set dst_valid, whole.
    if (dst_edge_seen) begin
      a_valid_decided_data : assert (!dst_valid || (dst_data == load_data_at_dst_edge));
    end
    // A pending load keeps the source busy until it is decided.
    a_pending_means_busy : assert ((requests == decisions) || src_busy);
    // Outside resets, no load while the destination may still sample.
    if (!src_rst && !dst_rst) begin
      a_no_load_while_sampled : assert (!(u_cdc.req_sync || u_cdc.ack_q) || src_busy);
    end
    // The source word has no reset and no reset is a term of its load: it
    // takes src_data at every load, in reset too, changes at no other source
    // edge, and never under a request that the destination may still take.
    // req_q rises only at a request.
    if (src_edge_seen) begin
      if (load_before_src_edge) begin
        a_word_at_every_load : assert (u_cdc.data_q == src_data_before_src_edge);
      end
      if (u_cdc.data_q != word_before_src_edge) begin
        a_word_only_at_load : assert (load_before_src_edge);
        a_word_stable_under_request : assert (!sampled_before_src_edge);
      end
      if (u_cdc.req_q && !req_before_src_edge) begin
        a_request_only_out_of_reset : assert (request_before_src_edge);
      end
    end
    // What a destination user takes changes only at a dst_clk rising edge,
    // whatever the reset pin does between two edges.
    if (step_seen) begin
      a_valid_only_at_dst_edge : assert ((dst_valid == dst_valid_before) || dst_clk_rose);
      a_data_only_at_dst_edge : assert ((dst_data == dst_data_before) || dst_clk_rose);
    end
  end

`ifdef COVER
  // Reachability of the cases the proof is about: a delivery after a reset
  // that came in operation (after a delivery), a delivery after a reset that
  // dropped a pending request, either side leaving reset first, a reset that
  // asserts while a decided word is held for its user (and one whose pin
  // falls at the deciding edge), a new request after such a reset while the
  // destination still holds the old word, and after a reset in operation a
  // delivery that follows a load in reset, and a take in destination reset
  // that loads the destination word with a word loaded in reset.
  logic delivered = 1'b0;
  logic reset_after_delivery = 1'b0;
  logic reset_with_request_pending = 1'b0;
  logic load_in_reset_seen = 1'b0;
  always_ff @(posedge dst_clk) begin
    if (dst_edge_seen && dst_valid) begin
      delivered <= 1'b1;
    end
  end
  always_ff @(negedge rst_n) begin
    reset_after_delivery       <= reset_after_delivery || delivered;
    reset_with_request_pending <= reset_with_request_pending || (requests != decisions);
  end
  always_ff @(posedge src_clk or negedge rst_n) begin
    if (!rst_n) begin
      load_in_reset_seen <= 1'b0;
    end else if (load && src_rst) begin
      load_in_reset_seen <= 1'b1;
    end
  end
  always_comb begin
    c_delivery_after_reset_in_operation : cover (decision && rst_n && reset_after_delivery);
    c_delivery_after_dropped_request : cover (decision && rst_n && reset_with_request_pending);
    c_src_released_first : cover (reset_after_delivery && !src_rst && dst_rst && src_busy);
    c_dst_released_first : cover (reset_after_delivery && src_rst && !dst_rst);
    c_reset_while_valid : cover (dst_edge_seen && dst_valid && dst_rst && !dst_clk_rose);
    c_decision_at_pin_fall : cover (decision && !rst_n);
    c_new_load_under_held_word :
    cover (dst_edge_seen && dst_valid && !src_rst && src_busy && (load_data != dst_data));
    c_delivery_after_load_in_reset :
    cover (decision && rst_n && reset_after_delivery && load_in_reset_seen);
    c_reset_word_taken_in_dst_reset :
    cover (dst_clk_rose && dst_rst_before && reset_after_delivery && load_in_reset_seen &&
           !load_requested && (dst_data == load_data) && (dst_data != dst_data_before));
  end
`endif

endmodule
