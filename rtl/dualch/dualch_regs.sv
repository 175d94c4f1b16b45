// dualch_regs: register file of overseer_dualch: identity, LOCK, the
// prescaler and per-pair configuration (frozen by LOCK), PENDING and MASK
// with the interrupt outputs, CLEAR, the short-press counts and the status
// read-back of every pair.
module dualch_regs
  import reg_port_pkg::*;
  import dualch_pkg::*;
#(
    parameter int unsigned PAIRS = 2
) (
    input  logic                               clk,
    input  logic                               rst,
           reg_port_if.slave                   port,
           dualch_timebase_if.regs             timebase,
           dualch_pair_if.regs                 pair_link[PAIRS],
    output logic                   [PAIRS-1:0] pair_irq
);

  logic                                                    lock_q;
  logic           [PrescaleWidth-1:0]                      prescale_q;
  dualch_config_t [        PAIRS-1:0]                      config_q;
  logic           [        PAIRS-1:0][  DebounceWidth-1:0] debounce_q;
  logic           [        PAIRS-1:0][     TimerWidth-1:0] disc_time_q;
  logic           [        PAIRS-1:0][     TimerWidth-1:0] rst_min_q;
  logic           [        PAIRS-1:0][     TimerWidth-1:0] rst_max_q;
  logic           [        PAIRS-1:0]                      pending_q;
  logic           [        PAIRS-1:0]                      mask_q;
  logic           [        PAIRS-1:0]                      ack_q;
  logic           [        PAIRS-1:0][ShortCountWidth-1:0] short_count_q;

  // Per-pair terms gathered from the pair interfaces
  dualch_state_e  [        PAIRS-1:0]                      pair_state;
  logic           [        PAIRS-1:0][   RegDataWidth-1:0] state_byte;
  logic           [        PAIRS-1:0][   RegDataWidth-1:0] cause_byte;
  logic           [        PAIRS-1:0]                      state_change;
  logic           [        PAIRS-1:0]                      short_press;
  logic           [        PAIRS-1:0]                      release_vec;
  logic           [        PAIRS-1:0]                      fault_vec;
  logic           [        PAIRS-1:0]                      level_a_vec;
  logic           [        PAIRS-1:0]                      level_b_vec;
  logic           [        PAIRS-1:0]                      level_btn_vec;

  logic                                                    config_open;
  logic           [        PAIRS-1:0]                      config_hit;
  logic           [        PAIRS-1:0]                      status_hit;
  logic           [        PAIRS-1:0]                      config_write;
  logic           [        PAIRS-1:0]                      ack_bits;
  logic           [        PAIRS-1:0]                      clear_bits;
  logic           [        PAIRS-1:0]                      pending_next;
  logic           [ RegDataWidth-1:0]                      read_mux;

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    assign pair_link[p].pair_config    = config_q[p];
    assign pair_link[p].debounce_ticks = debounce_q[p];
    assign pair_link[p].disc_time      = disc_time_q[p];
    assign pair_link[p].rst_min        = rst_min_q[p];
    assign pair_link[p].rst_max        = rst_max_q[p];
    assign pair_link[p].config_write   = config_write[p];
    assign pair_link[p].clear          = clear_bits[p];

    assign pair_state[p]               = pair_link[p].state;
    assign state_change[p]             = pair_link[p].state_change;
    assign short_press[p]              = pair_link[p].short_press;
    assign release_vec[p]              = pair_link[p].release_out;
    assign fault_vec[p]                = pair_link[p].fault_out;
    assign level_a_vec[p]              = pair_link[p].level_a;
    assign level_b_vec[p]              = pair_link[p].level_b;
    assign level_btn_vec[p]            = pair_link[p].level_btn;
    always_comb begin
      state_byte[p]                     = '0;
      state_byte[p][1:0]                = pair_link[p].state;
      state_byte[p][StateDemandSeenBit] = pair_link[p].demand_seen;
      state_byte[p][StateOkBit]         = pair_link[p].ok;
      state_byte[p][StateDemandBit]     = pair_link[p].demand;
      state_byte[p][StateDiscrepantBit] = pair_link[p].discrepant;
    end
    assign cause_byte[p] = RegDataWidth'(pair_link[p].cause);
  end

  // The configuration registers ignore writes while LOCK = 1.
  assign config_open = !lock_q;

  always_comb begin
    for (int n = 0; n < PAIRS; n++) begin
      config_hit[n] = port.addr[DualchAddrWidth-1:3] ==
          config_addr(PairIndexWidth'(n), 3'd0) [DualchAddrWidth-1:3];
      status_hit[n] = port.addr[DualchAddrWidth-1:2] ==
          status_addr(PairIndexWidth'(n), 2'd0) [DualchAddrWidth-1:2];
      config_write[n] = port.write && config_open && config_hit[n];
    end
  end

  assign ack_bits = (port.write && (port.addr == RegPending)) ? port.wdata[PAIRS-1:0] : '0;
  assign clear_bits = (port.write && (port.addr == RegClear)) ? port.wdata[PAIRS-1:0] : '0;
  // A change at the acknowledge's edge wins, so no change is lost.
  assign pending_next = (pending_q & ~ack_bits) | state_change | short_press;

  always_ff @(posedge clk) begin
    if (rst) begin
      lock_q     <= 1'b0;
      prescale_q <= '0;
      pending_q  <= '0;
      mask_q     <= '0;
      ack_q      <= '0;
    end else begin
      if (port.write && (port.addr == RegLock) && port.wdata[LockBit]) begin
        lock_q <= 1'b1;
      end
      if (port.write && config_open && (port.addr == RegPrescaleLo)) begin
        prescale_q[7:0] <= port.wdata;
      end
      if (port.write && config_open && (port.addr == RegPrescaleHi)) begin
        prescale_q[15:8] <= port.wdata;
      end
      if (port.write && (port.addr == RegMask)) begin
        mask_q <= port.wdata[PAIRS-1:0];
      end
      pending_q <= pending_next;
      ack_q     <= ack_bits;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      config_q      <= '0;
      debounce_q    <= '0;
      disc_time_q   <= '0;
      rst_min_q     <= '0;
      rst_max_q     <= '0;
      short_count_q <= '0;
    end else begin
      for (int n = 0; n < PAIRS; n++) begin
        if (config_write[n]) begin
          unique case (port.addr[2:0])
            OffConfig:   config_q[n] <= dualch_config_t'(port.wdata[$bits(dualch_config_t)-1:0]);
            OffDebounce: debounce_q[n] <= port.wdata;
            OffDiscLo:   disc_time_q[n][7:0] <= port.wdata;
            OffDiscHi:   disc_time_q[n][15:8] <= port.wdata;
            OffRstMinLo: rst_min_q[n][7:0] <= port.wdata;
            OffRstMinHi: rst_min_q[n][15:8] <= port.wdata;
            OffRstMaxLo: rst_max_q[n][7:0] <= port.wdata;
            OffRstMaxHi: rst_max_q[n][15:8] <= port.wdata;
          endcase
        end
        // CLEAR outside FAULT clears the count; a short press of the same
        // clock still counts.
        if (clear_bits[n] && (pair_state[n] != StateFault)) begin
          short_count_q[n] <= short_press[n] ? ShortCountWidth'(1) : '0;
        end else if (short_press[n] && (short_count_q[n] != ShortCountMax)) begin
          short_count_q[n] <= short_count_q[n] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    read_mux = '0;
    unique case (port.addr)
      RegId:         read_mux = DualchId;
      RegVersion:    read_mux = DualchVersion;
      RegPairs:      read_mux = RegDataWidth'(PAIRS);
      RegLock:       read_mux = RegDataWidth'(lock_q);
      RegPrescaleLo: read_mux = prescale_q[7:0];
      RegPrescaleHi: read_mux = prescale_q[15:8];
      RegPending:    read_mux = RegDataWidth'(pending_q);
      RegMask:       read_mux = RegDataWidth'(mask_q);
      RegRelease:    read_mux = RegDataWidth'(release_vec);
      RegFault:      read_mux = RegDataWidth'(fault_vec);
      RegLevelA:     read_mux = RegDataWidth'(level_a_vec);
      RegLevelB:     read_mux = RegDataWidth'(level_b_vec);
      RegLevelBtn:   read_mux = RegDataWidth'(level_btn_vec);
      default:       read_mux = '0;
    endcase
    for (int n = 0; n < PAIRS; n++) begin
      if (config_hit[n]) begin
        unique case (port.addr[2:0])
          OffConfig:   read_mux = RegDataWidth'(config_q[n]);
          OffDebounce: read_mux = debounce_q[n];
          OffDiscLo:   read_mux = disc_time_q[n][7:0];
          OffDiscHi:   read_mux = disc_time_q[n][15:8];
          OffRstMinLo: read_mux = rst_min_q[n][7:0];
          OffRstMinHi: read_mux = rst_min_q[n][15:8];
          OffRstMaxLo: read_mux = rst_max_q[n][7:0];
          OffRstMaxHi: read_mux = rst_max_q[n][15:8];
        endcase
      end
      if (status_hit[n]) begin
        unique case (port.addr[1:0])
          OffState:      read_mux = state_byte[n];
          OffCause:      read_mux = cause_byte[n];
          OffShortCount: read_mux = short_count_q[n];
          default:       read_mux = '0;
        endcase
      end
    end
  end

  assign port.rdata        = port.read ? read_mux : '0;
  assign timebase.prescale = prescale_q;
  assign pair_irq          = pending_q & mask_q & ~ack_q;

endmodule
