// icap_regs: register file of overseer_icap: configuration, captures with
// FULL and OVERRUN, PENDING and MASK, the interrupt flops and the high-byte
// latches that make 16-bit reads atomic.
module icap_regs
  import reg_port_pkg::*;
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input  logic                                clk,
    input  logic                                rst,
           reg_port_if.slave                    port,
           icap_timebase_if.regs                timebase,
           icap_chan_if.regs                    chan,
    output logic                 [CHANNELS-1:0] irq
);

  logic         [PrescaleWidth-1:0]                    prescale_q;
  icap_config_t [     CHANNELS-1:0]                    config_q;
  logic         [     CHANNELS-1:0][DebounceWidth-1:0] debounce_q;
  logic         [     CHANNELS-1:0]                    mask_q;
  logic         [     CHANNELS-1:0]                    pending_q;
  logic         [     CHANNELS-1:0]                    full_q;
  logic         [     CHANNELS-1:0]                    overrun_q;
  logic         [     CHANNELS-1:0]                    cap_level_q;
  logic         [     CHANNELS-1:0][    TimeWidth-1:0] cap_q;
  logic         [     CHANNELS-1:0][ RegDataWidth-1:0] cap_hi_q;
  logic         [ RegDataWidth-1:0]                    time_hi_q;
  logic         [     CHANNELS-1:0]                    irq_q;

  logic         [     CHANNELS-1:0]                    write_config;
  logic         [     CHANNELS-1:0]                    write_debounce;
  logic         [     CHANNELS-1:0]                    cap_lo_read;
  logic         [     CHANNELS-1:0]                    ack_bits;
  logic         [     CHANNELS-1:0]                    overrun_clear;
  logic         [     CHANNELS-1:0]                    full_unread;
  logic         [     CHANNELS-1:0]                    capture_load;
  logic         [     CHANNELS-1:0]                    overrun_set;
  logic         [     CHANNELS-1:0]                    mask_next;
  logic         [     CHANNELS-1:0]                    pending_next;
  logic         [ RegDataWidth-1:0]                    read_mux;

  always_comb begin
    for (int n = 0; n < CHANNELS; n++) begin
      write_config[n]   = port.write && (port.addr == config_addr(ChannelIndexWidth'(n)));
      write_debounce[n] = port.write && (port.addr == debounce_addr(ChannelIndexWidth'(n)));
      cap_lo_read[n]    = port.read && (port.addr == cap_lo_addr(ChannelIndexWidth'(n)));
    end
  end

  assign ack_bits = (port.write && (port.addr == RegPending)) ? port.wdata[CHANNELS-1:0] : '0;
  assign overrun_clear = (port.write && (port.addr == RegOverrun)) ? port.wdata[CHANNELS-1:0] : '0;

  // A capture read in the event's clock has already taken the old value, so
  // the event loads instead of overrunning. Overrun keeps the old capture.
  assign full_unread = full_q & ~cap_lo_read;
  assign capture_load = chan.event_valid & ~full_unread;
  assign overrun_set = chan.event_valid & full_unread;

  assign mask_next = (port.write && (port.addr == RegMask)) ? port.wdata[CHANNELS-1:0] : mask_q;
  assign pending_next = (pending_q & ~ack_bits) | capture_load;

  always_ff @(posedge clk) begin
    if (rst) begin
      prescale_q  <= '0;
      config_q    <= '0;
      debounce_q  <= '0;
      mask_q      <= '0;
      pending_q   <= '0;
      full_q      <= '0;
      overrun_q   <= '0;
      cap_level_q <= '0;
      cap_q       <= '0;
      cap_hi_q    <= '0;
      time_hi_q   <= '0;
      irq_q       <= '0;
    end else begin
      if (port.write && (port.addr == RegPrescaleLo)) begin
        prescale_q[7:0] <= port.wdata;
      end
      if (port.write && (port.addr == RegPrescaleHi)) begin
        prescale_q[15:8] <= port.wdata;
      end
      if (port.read && (port.addr == RegTimeLo)) begin
        time_hi_q <= timebase.time_value[15:8];
      end
      mask_q    <= mask_next;
      pending_q <= pending_next;
      full_q    <= full_unread | capture_load;
      overrun_q <= (overrun_q & ~overrun_clear) | overrun_set;
      // Low for the clock after an acknowledge, so a capture at the
      // acknowledge's edge still gives the sequencer a new rising edge.
      irq_q     <= pending_next & mask_next & ~ack_bits;
      for (int n = 0; n < CHANNELS; n++) begin
        if (write_config[n]) begin
          config_q[n] <= icap_config_t'(port.wdata[$bits(icap_config_t)-1:0]);
        end
        if (write_debounce[n]) begin
          debounce_q[n] <= port.wdata;
        end
        if (cap_lo_read[n]) begin
          cap_hi_q[n] <= cap_q[n][15:8];
        end
        if (capture_load[n]) begin
          cap_q[n]       <= timebase.time_value;
          cap_level_q[n] <= chan.event_level[n];
        end
      end
    end
  end

  always_comb begin
    read_mux = '0;
    unique case (port.addr)
      RegId:         read_mux = IcapId;
      RegChannels:   read_mux = RegDataWidth'(CHANNELS);
      RegPrescaleLo: read_mux = prescale_q[7:0];
      RegPrescaleHi: read_mux = prescale_q[15:8];
      RegTimeLo:     read_mux = timebase.time_value[7:0];
      RegTimeHi:     read_mux = time_hi_q;
      RegPending:    read_mux = RegDataWidth'(pending_q);
      RegMask:       read_mux = RegDataWidth'(mask_q);
      RegFull:       read_mux = RegDataWidth'(full_q);
      RegOverrun:    read_mux = RegDataWidth'(overrun_q);
      RegCapLevel:   read_mux = RegDataWidth'(cap_level_q);
      RegLevel:      read_mux = RegDataWidth'(chan.level);
      default:       read_mux = '0;
    endcase
    for (int n = 0; n < CHANNELS; n++) begin
      if (port.addr == config_addr(ChannelIndexWidth'(n))) begin
        read_mux = RegDataWidth'(config_q[n]);
      end
      if (port.addr == debounce_addr(ChannelIndexWidth'(n))) begin
        read_mux = debounce_q[n];
      end
      if (port.addr == cap_lo_addr(ChannelIndexWidth'(n))) begin
        read_mux = cap_q[n][7:0];
      end
      if (port.addr == cap_hi_addr(ChannelIndexWidth'(n))) begin
        read_mux = cap_hi_q[n];
      end
    end
  end

  assign port.rdata          = port.read ? read_mux : '0;

  assign timebase.prescale   = prescale_q;
  assign chan.chan_config    = config_q;
  assign chan.debounce_ticks = debounce_q;
  assign irq                 = irq_q;

endmodule
