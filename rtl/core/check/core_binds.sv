// core_binds: attaches the core checkers to every instance of their units.
bind phase_gen phase_gen_checker u_phase_gen_checker (
    .clk         (clk),
    .rst         (rst),
    .phase       (phase_q),
    .advance     (phase_bus.advance),
    .restart     (phase_bus.restart),
    .fetch_enable(fetch_enable_q)
);

bind decoder decoder_checker u_decoder_checker (
    .clk(clk),
    .rst(rst),
    .insn(insn_q),
    .fetch_capture(ctrl.fetch_capture),
    .squash(ctrl.squash),
    .alu_ops({
      dec.alu_add,
      dec.alu_sub,
      dec.alu_inc,
      dec.alu_dec,
      dec.alu_and,
      dec.alu_ior,
      dec.alu_xor,
      dec.alu_com,
      dec.alu_rrf,
      dec.alu_rlf,
      dec.alu_swap,
      dec.alu_bcf,
      dec.alu_bsf,
      dec.alu_pass_a,
      dec.alu_pass_w
    }),
    .control_kinds({
      dec.is_call, dec.is_goto, dec.is_return, dec.is_retlw, dec.is_retfie, dec.is_movlb
    }),
    .undefined(dec.undefined),
    .reads_file(dec.reads_file),
    .dest_w(dec.dest_w),
    .dest_file(dec.dest_file),
    .flag_groups({dec.flags_arith, dec.flags_zero, dec.flags_carry})
);

// The ALU is combinational: its checker samples it from the core's clock.
bind seq_core alu_checker u_alu_checker (
    .clk          (clk),
    .rst          (rst),
    .writeback    (ctrl_bus.boundary),
    .alu_add      (decode_bus.alu_add),
    .alu_sub      (decode_bus.alu_sub),
    .alu_inc      (decode_bus.alu_inc),
    .alu_dec      (decode_bus.alu_dec),
    .operand_a    (alu_bus.operand_a),
    .w            (alu_bus.w),
    .result       (alu_bus.result),
    .carry        (alu_bus.carry),
    .digit_carry  (alu_bus.digit_carry),
    .zero         (alu_bus.zero),
    .negative     (alu_bus.negative),
    .overflow     (alu_bus.overflow),
    .decimal_error(alu_bus.decimal_error)
);

bind regfile regfile_checker u_regfile_checker (
    .clk              (clk),
    .rst              (rst),
    .halted           (ctrl.halted),
    .exec_capture     (ctrl.exec_capture),
    .ram_read_phase   (ctrl.ram_read_phase),
    .commit           (ctrl.commit),
    .core_reset       (ctrl.core_reset),
    .reg_write_en     (ctrl.reg_write_en),
    .core_ram_addr    (core_ram_addr),
    .read_addr        (ram.read_addr),
    .write_enable     (ram.write_enable),
    .host_read        (ram.host_read),
    .host_write       (ram.host_write),
    .host_grant       (ram.host_grant),
    .mmio_read_strobe (mmio.read_strobe),
    .mmio_write_strobe(mmio.write_strobe),
    .w                (w_q),
    .status           (status_q),
    .bank             (bank_q),
    .fsr              (fsr_q),
    .core_ram_write   (core_ram_write)
);

bind pc_stack pc_stack_checker u_pc_stack_checker (
    .clk             (clk),
    .rst             (rst),
    .commit          (ctrl.commit),
    .core_reset      (ctrl.core_reset),
    .reg_write_en    (ctrl.reg_write_en),
    .irq_take        (ctrl.irq_take),
    .halt_at_boundary(ctrl.halt_at_boundary),
    .push            (push),
    .pop             (pop),
    .is_goto         (dec.is_goto),
    .is_retfie       (dec.is_retfie),
    .jump_target     (dec.jump_target),
    .skip            (wb.skip),
    .write_pcl       (wb.write_pcl),
    .write_pch       (wb.write_pch),
    .write_data      (wb.data),
    .sp              (sp_q),
    .pc              (pc_q),
    .intreg          (intreg_q),
    .stack           (stack_q)
);

bind irq_ctrl irq_ctrl_checker u_irq_ctrl_checker (
    .clk               (clk),
    .rst               (rst),
    .irq               (irq),
    .core_reset        (ctrl.core_reset),
    .boundary          (ctrl.boundary),
    .commit            (ctrl.commit),
    .irq_take          (ctrl.irq_take),
    .irq_due           (ctrl.irq_due),
    .write_intcon      (write_intcon),
    .write_flags       (wb.data[overseer_pkg::IntconIfLsb+:overseer_pkg::IrqCount]),
    .debug_write_intcon(debug_write_intcon),
    .debug_write_flags (ctrl.reg_wdata[overseer_pkg::IntconIfLsb+:overseer_pkg::IrqCount]),
    .debug_write_int_en(ctrl.reg_write_en && (ctrl.reg_index == overseer_pkg::DbgRegIntEn)),
    .flag              (flag_q),
    .int_en            (int_en_q)
);

bind run_ctrl run_ctrl_checker u_run_ctrl_checker (
    .clk          (clk),
    .rst          (rst),
    .halt_req     (ctrl.halt_req),
    .run_req      (ctrl.run_req),
    .step_req     (ctrl.step_req),
    .reset_req    (ctrl.reset_req),
    .running      (running_q),
    .halted       (halted_q),
    .faulted      (faulted_q),
    .fault_code   (fault_code_q),
    .fault_pc     (fault_pc_q),
    .boundary     (boundary),
    .boot_wait    (boot_wait_q),
    .ram_init_busy(ctrl.ram_init_busy)
);

// core_ports is combinational: its checker samples it from the core's clock.
bind seq_core core_ports_checker u_core_ports_checker (
    .clk              (clk),
    .rst              (rst),
    .reg_view         (dbg.reg_view),
    .w                (state_bus.w),
    .status           (state_bus.status),
    .bank             (state_bus.bank),
    .fsr              (state_bus.fsr),
    .intcon           (state_bus.intcon),
    .pc               (state_bus.pc),
    .sp               (state_bus.sp),
    .intreg           (state_bus.intreg),
    .int_en           (state_bus.int_en),
    .stack            (state_bus.stack_entries),
    .fault_code       (ctrl_bus.fault_code),
    .fault_pc         (ctrl_bus.fault_pc),
    .halt_cause       (ctrl_bus.halt_cause),
    .parity_inject    (ram_bus.parity_inject),
    .bp_addr          (state_bus.bp_addr),
    .bp_enable        (state_bus.bp_enable),
    .port_halt_cause  (dbg.halt_cause),
    .core_running     (ctrl_bus.running),
    .core_halted      (ctrl_bus.halted),
    .core_faulted     (ctrl_bus.faulted),
    .port_running     (dbg.running),
    .port_halted      (dbg.halted),
    .port_faulted     (dbg.faulted),
    .port_pc          (dbg.pc),
    .port_in_interrupt(dbg.in_interrupt)
);

bind seq_core seq_core_checker u_seq_core_checker (
    .clk               (clk),
    .rst               (rst),
    .phase             (phase_bus.phase),
    .running           (ctrl_bus.running),
    .halted            (ctrl_bus.halted),
    .reset_req         (ctrl_bus.reset_req),
    .squash            (ctrl_bus.squash),
    .boundary          (ctrl_bus.boundary),
    .commit            (ctrl_bus.commit),
    .irq_take          (ctrl_bus.irq_take),
    .ir_file_addr      (u_decoder.insn_q[6:0]),
    .core_ram_addr     (u_regfile.core_ram_addr),
    .fetch_addr        (fetch.addr),
    .fetch_read_enable (fetch.read_enable),
    .fetch_write_strobe(fetch.write_strobe),
    .ram_write_enable  (ram_bus.write_enable),
    .mmio_read_strobe  (mmio.read_strobe),
    .mmio_write_strobe (mmio.write_strobe),
    .obs_retire        (obs_retire),
    .obs_pc            (obs_pc),
    .obs_w             (obs_w),
    .obs_status        (obs_status),
    .obs_bank          (obs_bank),
    .obs_fsr           (obs_fsr),
    .obs_intcon        (obs_intcon),
    .obs_sp            (obs_sp),
    .obs_int_en        (obs_int_en),
    .obs_intreg        (obs_intreg)
);

bind seq_core ram_init_checker #(
    .RAM_BANKS(RAM_BANKS)
) u_ram_init_checker (
    .clk              (clk),
    .rst              (rst),
    .init_busy        (ctrl_bus.ram_init_busy),
    .init_addr        (ctrl_bus.ram_init_addr),
    .write_enable     (ram_bus.write_enable),
    .core_write       (u_regfile.core_ram_write),
    .host_write       (u_regfile.host_ram_write),
    .write_addr       (ram_bus.write_addr),
    .write_data       (ram_bus.write_data),
    .storage          (u_data_ram.storage),
    .host_grant       (ram_bus.host_grant),
    .halted           (ctrl_bus.halted),
    .running          (ctrl_bus.running),
    .boot_halt        (boot_halt),
    .halt_req         (ctrl_bus.halt_req),
    .reset_req        (ctrl_bus.reset_req),
    .fetch_read_enable(fetch.read_enable),
    .fetch_addr       (fetch.addr),
    .halt_cause       (ctrl_bus.halt_cause)
);

bind seq_core ram_parity_checker #(
    .RAM_BANKS(RAM_BANKS)
) u_ram_parity_checker (
    .clk              (clk),
    .rst              (rst),
    .init_busy        (ctrl_bus.ram_init_busy),
    .write_enable     (ram_bus.write_enable),
    .write_addr       (ram_bus.write_addr),
    .write_data       (ram_bus.write_data),
    .read_addr        (ram_bus.read_addr),
    .read_data        (ram_bus.read_data),
    .parity_inject    (ram_bus.parity_inject),
    .reg_write_en     (ctrl_bus.reg_write_en),
    .reg_index        (ctrl_bus.reg_index),
    .core_reset       (ctrl_bus.core_reset),
    .ram_read_phase   (ctrl_bus.ram_read_phase),
    .boundary         (ctrl_bus.boundary),
    .fault_ram_parity (ctrl_bus.fault_ram_parity),
    .insn_op          (u_decoder.insn_q[13:8]),
    .insn_select      (u_decoder.insn_q[3:0]),
    .bank             (state_bus.bank),
    .core_ram_bank    (u_regfile.core_ram_addr[10:7]),
    .host_read        (ram_bus.host_read),
    .host_grant       (ram_bus.host_grant),
    .host_parity_error(ram_bus.host_parity_error)
);

bind seq_core breakpoint_checker u_breakpoint_checker (
    .clk       (clk),
    .rst       (rst),
    .init_busy (ctrl_bus.ram_init_busy),
    .running   (ctrl_bus.running),
    .halted    (ctrl_bus.halted),
    .faulted   (ctrl_bus.faulted),
    .boundary  (ctrl_bus.boundary),
    .squash    (ctrl_bus.squash),
    .halt_req  (ctrl_bus.halt_req),
    .step_req  (ctrl_bus.step_req),
    .reset_req (ctrl_bus.reset_req),
    .pc        (state_bus.pc),
    .bp_addr   (state_bus.bp_addr),
    .bp_enable (state_bus.bp_enable),
    .halt_cause(ctrl_bus.halt_cause)
);
