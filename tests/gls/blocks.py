"""The gate-level test of each block of make gls: harness, test module, and the flop probe's
settings (gls.py). root: the block's instance path in the simulation; released: the
condition whose clocks the probe counts; flop_clocks: clocks after which every flop must be
known; late: flops (by name) known only later; unreset: the data registers that the RTL
leaves without reset, which the probe skips."""

# The sequencer's request payload and response buffer are data without reset.
SEQ_UNRESET = r"u_frame_rx\.cmd_out\.payload|u_cmd_exec\.(rsp_buf_q|rsp_out\.byte_data)"
# The data RAM is cleared by the initialization after reset: 256 words at RAM_BANKS 2.
SEQ_RAM = r"\.u_core\.u_data_ram\."
SEQ_RAM_CLOCKS = 2 * 128 + 10

BLOCKS = {
    "seq": dict(
        top="overseer_seq_top", toplevel="tb_overseer_seq", root="tb_overseer_seq.u_top",
        harness=["tests/tb/tb_overseer_seq.sv"], test="test_gls",
        parameters="parameter RAM_BANKS = 2, parameter BAUD_DIV = 20",
        clock="tb_overseer_seq.clk", released="tb_overseer_seq.rst_n === 1'b1",
        flop_clocks=8, late={SEQ_RAM: SEQ_RAM_CLOCKS}, unreset=SEQ_UNRESET),
    "seq_lockstep": dict(
        top="overseer_seq_lockstep", toplevel="tb_overseer_seq_lockstep",
        root="tb_overseer_seq_lockstep.u_pair",
        harness=["tests/lockstep/tb_overseer_seq_lockstep.sv"], test="test_gls_pair",
        parameters="parameter RAM_BANKS = 2, parameter BAUD_DIV = 20, parameter DELAY = 2",
        environment={"TOP_RAM_BANKS": "2", "TOP_BAUD_DIV": "20", "LOCKSTEP_DELAY": "2"},
        clock="tb_overseer_seq_lockstep.clk", released="tb_overseer_seq_lockstep.rst_n === 1'b1",
        # The shadow leaves reset DELAY clocks after the master.
        flop_clocks=10, late={SEQ_RAM: SEQ_RAM_CLOCKS + 2},
        # Besides the copies' data registers: the rom_data bits (the struct's low 14) of
        # the shadow's input delay line, which loads the harness's program memory, unknown
        # until PROG_WRITE, in every clock and has no reset.
        unreset=SEQ_UNRESET + r"|u_shadow_input_delay\.(stage_q|data_out)\[([0-9]|1[0-3])\]"),
    "mmio_bridge": dict(
        top="mmio_bridge", toplevel="mmio_bridge", root="mmio_bridge", test="test_gls_bridge",
        clock="mmio_bridge.clk", released="mmio_bridge.rst_n === 1'b1", flop_clocks=8),
    "lockstep": dict(
        top="lockstep_cmp", toplevel="lockstep_cmp", root="lockstep_cmp",
        test="test_gls_lockstep",
        environment={"LOCKSTEP_WIDTHS": "8,8,8,8", "LOCKSTEP_DELAY": "2"},
        clock="lockstep_cmp.clk",
        released="lockstep_cmp.rst_n === 1'b1 && lockstep_cmp.master_rst_n === 1'b1"
                 " && lockstep_cmp.shadow_rst_n === 1'b1",
        flop_clocks=8),
    "wdt": dict(
        top="overseer_wdt", toplevel="overseer_wdt", root="overseer_wdt", test="test_gls_wdt",
        python_paths=["tests/wdt"], clock="overseer_wdt.clk",
        released="overseer_wdt.rst_n === 1'b1 && overseer_wdt.wdt_rst_n === 1'b1",
        # wdt_clk runs at about 1.3 clk periods: 12 clk clocks cover its reset release.
        flop_clocks=12,
        # The crossings' word registers (data_q at the source, word_q at the destination)
        # have no reset and are read only with their valid. The snapshot's load at the 3rd
        # wdt_clk edge after the release and its take in clk a few clocks later fall within
        # the probe's clocks; the event crossing's data_q loads only at the first start or
        # service and its word_q at that event's take. Synthesis names word_q after the
        # output it drives (dst_data).
        unreset=r"\.u_event_cdc\.(data_q|word_q|dst_data)"),
    "safe_out": dict(
        top="overseer_safe_out", toplevel="overseer_safe_out", root="overseer_safe_out",
        test="test_gls_safe_out", python_paths=["tests/safe_out"],
        # The unit bench's environment reads the parameters, at which the netlist was built.
        parameters="parameter OUTPUTS = 8, parameter [7:0] SAFE_VALUE = 8'h00,"
                   " parameter FAULT_INPUTS = 2",
        clock="overseer_safe_out.clk", released="overseer_safe_out.rst_n === 1'b1",
        flop_clocks=8),
    "icap": dict(
        top="overseer_icap", toplevel="overseer_icap", root="overseer_icap",
        test="test_gls_icap", python_paths=["tests/icap"], clock="overseer_icap.clk",
        released="overseer_icap.rst_n === 1'b1", flop_clocks=8,
        # The event FIFO's storage, a RAM in flops behind its wrapper, is not reset; an
        # entry is read only after it was written (the fill count says which).
        unreset=r"\.u_fifo\.u_storage\.storage\["),
    "rom_scrub": dict(
        top="overseer_rom_scrub", toplevel="tb_rom_scrub", root="tb_rom_scrub.u_scrub",
        harness=["rtl/rom_scrub/rom_scrub_pkg.sv", "tests/rom_scrub/tb_rom_scrub.sv"],
        test="test_gls_rom_scrub", python_paths=["tests/rom_scrub"], clock="tb_rom_scrub.clk",
        released="tb_rom_scrub.rst_n === 1'b1", flop_clocks=8),
    "dualch": dict(
        top="overseer_dualch", toplevel="overseer_dualch", root="overseer_dualch",
        test="test_gls_dualch", python_paths=["tests/dualch"], clock="overseer_dualch.clk",
        released="overseer_dualch.rst_n === 1'b1", flop_clocks=8),
}
