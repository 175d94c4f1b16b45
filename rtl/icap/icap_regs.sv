// icap_regs: register file of overseer_icap: configuration, captures with
// FULL and OVERRUN, PENDING and MASK, the interrupt flops, the latches that
// make multi-byte reads atomic, and the event FIFO's registers and commands.
module icap_regs
  import reg_port_pkg::*;
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned EVENT_DEPTH = 16
) (
    input  logic                                clk,
    input  logic                                rst,
           reg_port_if.slave                    port,
           icap_timebase_if.regs                timebase,
           icap_chan_if.regs                    chan,
           icap_fifo_if.regs                    fifo,
    output logic                 [CHANNELS-1:0] irq,
    output logic                                event_irq
);

  logic         [PrescaleWidth-1:0]                    prescale_q;
  icap_config_t [     CHANNELS-1:0]                    config_q;
  logic         [     CHANNELS-1:0][DebounceWidth-1:0] debounce_q;
  logic         [     CHANNELS-1:0]                    mask_q;
  logic         [     CHANNELS-1:0]                    pending_q;
  logic         [     CHANNELS-1:0]                    full_q;
  logic         [     CHANNELS-1:0]                    overrun_q;
  logic         [     CHANNELS-1:0]                    cap_level_q;
  logic         [     CHANNELS-1:0][ CaptureWidth-1:0] cap_q;
  logic         [     CHANNELS-1:0][ RegDataWidth-1:0] cap_hi_q;
  logic         [    TimeWidth-1:8]                    time_high_q;
  logic         [     CHANNELS-1:0]                    irq_q;
  logic                                                event_mask_q;
  logic         [    TimeWidth-1:0]                    time_set_q;
  logic         [    TimeWidth-1:0]                    entry_latch_q;
  logic                                                event_irq_q;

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
  logic                                                event0_read;
  logic                                                command_write;
  logic                                                event_mask_next;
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

  // Event FIFO: an EVENT_0 read pops the oldest entry; COMMAND bits act once.
  assign event0_read = port.read && (port.addr == RegEvent0);
  assign command_write = port.write && (port.addr == RegCommand);
  assign fifo.pop_request = event0_read;
  assign fifo.clear = command_write && port.wdata[CmdFifoClearBit];
  assign fifo.lost_clear = command_write && port.wdata[CmdLostClearBit];
  assign timebase.time_load = command_write && port.wdata[CmdTimeLoadBit];
  assign event_mask_next = (port.write && (port.addr == RegEventMask)) ? port.wdata[0] : event_mask_q;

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
      time_high_q <= '0;
      irq_q       <= '0;
    end else begin
      if (port.write && (port.addr == RegPrescaleLo)) begin
        prescale_q[7:0] <= port.wdata;
      end
      if (port.write && (port.addr == RegPrescaleHi)) begin
        prescale_q[15:8] <= port.wdata;
      end
      // TIME_LO latches the other three bytes, so TIME reads as one value.
      if (port.read && (port.addr == RegTimeLo)) begin
        time_high_q <= timebase.time_value[TimeWidth-1:8];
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
          cap_q[n]       <= timebase.time_value[CaptureWidth-1:0];
          cap_level_q[n] <= chan.event_level[n];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      event_mask_q  <= 1'b0;
      time_set_q    <= '0;
      entry_latch_q <= '0;
      event_irq_q   <= 1'b0;
    end else begin
      event_mask_q <= event_mask_next;
      if (port.write && (port.addr == RegTimeSet0)) begin
        time_set_q[7:0] <= port.wdata;
      end
      if (port.write && (port.addr == RegTimeSet1)) begin
        time_set_q[15:8] <= port.wdata;
      end
      if (port.write && (port.addr == RegTimeSet2)) begin
        time_set_q[23:16] <= port.wdata;
      end
      if (port.write && (port.addr == RegTimeSet3)) begin
        time_set_q[31:24] <= port.wdata;
      end
      // The popped entry's timestamp, so its four bytes come from one event;
      // the head is all zero when the FIFO is empty.
      if (event0_read) begin
        entry_latch_q <= fifo.head.timestamp;
      end
      event_irq_q <= fifo.not_empty_next && event_mask_next;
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
      RegTimeHi:     read_mux = time_high_q[15:8];
      RegTime2:      read_mux = time_high_q[23:16];
      RegTime3:      read_mux = time_high_q[31:24];
      RegPending:    read_mux = RegDataWidth'(pending_q);
      RegMask:       read_mux = RegDataWidth'(mask_q);
      RegFull:       read_mux = RegDataWidth'(full_q);
      RegOverrun:    read_mux = RegDataWidth'(overrun_q);
      RegCapLevel:   read_mux = RegDataWidth'(cap_level_q);
      RegLevel:      read_mux = RegDataWidth'(chan.level);
      RegEvent0:     read_mux = event0_byte(fifo.not_empty, fifo.head.level, fifo.head.channel);
      RegEvent1:     read_mux = entry_latch_q[7:0];
      RegEvent2:     read_mux = entry_latch_q[15:8];
      RegEvent3:     read_mux = entry_latch_q[23:16];
      RegEvent4:     read_mux = entry_latch_q[31:24];
      RegEventCount: read_mux = RegDataWidth'(fifo.count);
      RegEventLost:  read_mux = fifo.lost;
      RegEventDepth: read_mux = RegDataWidth'(EVENT_DEPTH);
      RegEventMask:  read_mux = RegDataWidth'(event_mask_q);
      RegTimeSet0:   read_mux = time_set_q[7:0];
      RegTimeSet1:   read_mux = time_set_q[15:8];
      RegTimeSet2:   read_mux = time_set_q[23:16];
      RegTimeSet3:   read_mux = time_set_q[31:24];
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
  assign timebase.time_set   = time_set_q;
  assign chan.chan_config    = config_q;
  assign chan.debounce_ticks = debounce_q;
  assign irq                 = irq_q;
  assign event_irq           = event_irq_q;

endmodule
