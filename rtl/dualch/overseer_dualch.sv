// overseer_dualch: dual-channel safety input monitor. Each pair's two contact
// inputs and its reset button pass a two-flop synchronizer and a debounce
// filter on the shared prescaled tick; the pair state machine checks
// discrepancy, demand and the button and drives pair_release and pair_fault.
module overseer_dualch
  import reg_port_pkg::*;
  import dualch_pkg::*;
#(
    parameter int unsigned PAIRS = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,         // asynchronous, active low
    input  logic [DualchAddrWidth-1:0] reg_addr,
    input  logic [   RegDataWidth-1:0] reg_wdata,
    input  logic                       reg_write,
    input  logic                       reg_read,
    output logic [   RegDataWidth-1:0] reg_rdata,
    input  logic [          PAIRS-1:0] ch_a,          // asynchronous, 1 = contact closed
    input  logic [          PAIRS-1:0] ch_b,          // asynchronous, 1 = contact closed
    input  logic [          PAIRS-1:0] reset_btn,     // asynchronous, 1 = pressed
    output logic [          PAIRS-1:0] pair_release,
    output logic [          PAIRS-1:0] pair_fault,
    output logic [          PAIRS-1:0] pair_irq
);

  if (PAIRS < 1 || PAIRS > MaxPairs) begin : g_bad_pairs
    $error("overseer_dualch: PAIRS must be 1..%0d", MaxPairs);
  end

  logic             rst;
  logic [PAIRS-1:0] ch_a_sync;
  logic [PAIRS-1:0] ch_b_sync;
  logic [PAIRS-1:0] reset_btn_sync;
  logic [PAIRS-1:0] level_a;
  logic [PAIRS-1:0] level_b;
  logic [PAIRS-1:0] level_btn;

  reset_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (rst)
  );

  reg_port_if #(.ADDR_WIDTH(DualchAddrWidth)) port ();
  dualch_timebase_if timebase_link ();
  dualch_pair_if pair_link[PAIRS] ();

  assign port.addr  = reg_addr;
  assign port.wdata = reg_wdata;
  assign port.write = reg_write;
  assign port.read  = reg_read;
  assign reg_rdata  = port.rdata;

  dualch_timebase u_timebase (
      .clk (clk),
      .rst (rst),
      .link(timebase_link)
  );

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    // Each input its own synchronizer and its own filter.
    sync_2ff #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_ch_a_sync (
        .clk     (clk),
        .rst     (rst),
        .async_in(ch_a[p]),
        .sync_out(ch_a_sync[p])
    );

    sync_2ff #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_ch_b_sync (
        .clk     (clk),
        .rst     (rst),
        .async_in(ch_b[p]),
        .sync_out(ch_b_sync[p])
    );

    sync_2ff #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_btn_sync (
        .clk     (clk),
        .rst     (rst),
        .async_in(reset_btn[p]),
        .sync_out(reset_btn_sync[p])
    );

    dualch_debounce u_ch_a_filter (
        .clk     (clk),
        .rst     (rst),
        .sync_in (ch_a_sync[p]),
        .timebase(timebase_link),
        .pair    (pair_link[p]),
        .level   (level_a[p])
    );

    dualch_debounce u_ch_b_filter (
        .clk     (clk),
        .rst     (rst),
        .sync_in (ch_b_sync[p]),
        .timebase(timebase_link),
        .pair    (pair_link[p]),
        .level   (level_b[p])
    );

    dualch_debounce u_btn_filter (
        .clk     (clk),
        .rst     (rst),
        .sync_in (reset_btn_sync[p]),
        .timebase(timebase_link),
        .pair    (pair_link[p]),
        .level   (level_btn[p])
    );

    assign pair_link[p].level_a   = level_a[p];
    assign pair_link[p].level_b   = level_b[p];
    assign pair_link[p].level_btn = level_btn[p];

    dualch_pair u_pair (
        .clk     (clk),
        .rst     (rst),
        .timebase(timebase_link),
        .link    (pair_link[p])
    );

    assign pair_release[p] = pair_link[p].release_out;
    assign pair_fault[p]   = pair_link[p].fault_out;
  end

  dualch_regs #(
      .PAIRS(PAIRS)
  ) u_regs (
      .clk      (clk),
      .rst      (rst),
      .port     (port),
      .timebase (timebase_link),
      .pair_link(pair_link),
      .pair_irq (pair_irq)
  );

endmodule
