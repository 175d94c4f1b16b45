"""Top-level core benches: directed ISA tests, random streams, run control, interrupt corner
cases. They use no UART: each takes the BAUD_DIV of top-level benches of its RAM size, so
that they run on the same build."""

HARNESS = ["tests/tb/tb_overseer_seq.sv"]
BAUD_DIV_OF = {1: 4, 2: 20, 16: 5}  # release_init_banks1; top_glitch_*; top_commands_banks16_sync


def core_parameters(ram_banks, rom_sync_read=0):
    return {"RAM_BANKS": ram_banks, "BAUD_DIV": BAUD_DIV_OF[ram_banks],
            "ROM_SYNC_READ": rom_sync_read}


BENCHES = [
    dict(name="core_isa_banks2", toplevel="tb_overseer_seq", test_module="test_core_isa",
         sources=HARNESS, parameters=core_parameters(2), seed=201, timeout_s=600),
    dict(name="core_isa_banks1", toplevel="tb_overseer_seq", test_module="test_core_isa",
         sources=HARNESS, parameters=core_parameters(1), seed=206, timeout_s=600),
    # Sixteen banks reach every INDF bank pair; synchronous program memory as well.
    dict(name="core_isa_banks16", toplevel="tb_overseer_seq", test_module="test_core_isa",
         sources=HARNESS, parameters=core_parameters(16, rom_sync_read=1), seed=202,
         timeout_s=600),
    dict(name="core_random_banks2", toplevel="tb_overseer_seq", test_module="test_core_random",
         sources=HARNESS, parameters=core_parameters(2), seed=203, timeout_s=600),
    dict(name="core_random_banks16", toplevel="tb_overseer_seq", test_module="test_core_random",
         sources=HARNESS, parameters=core_parameters(16, rom_sync_read=1), seed=207,
         timeout_s=600),
    # Requests driven on dbg_if inside the top in exact clocks.
    dict(name="core_control_banks2", toplevel="tb_overseer_seq", test_module="test_core_control",
         sources=HARNESS, parameters=core_parameters(2), seed=205, timeout_s=600),
    dict(name="core_irq_banks1", toplevel="tb_overseer_seq", test_module="test_core_irq",
         sources=HARNESS, parameters=core_parameters(1), seed=204, timeout_s=600),
    # IF sets while halted (the RAM initialization with the strap at 0 included) against the
    # first slot's INTCON write and host INTCON writes, both program-memory timings (a
    # run-time parameter: the same build).
    dict(name="core_irq_halted_banks1", toplevel="tb_overseer_seq",
         test_module="test_core_irq_halted", sources=HARNESS, parameters=core_parameters(1),
         seed=208, timeout_s=600),
    dict(name="core_irq_halted_banks1_sync", toplevel="tb_overseer_seq",
         test_module="test_core_irq_halted", sources=HARNESS,
         parameters=core_parameters(1, rom_sync_read=1), seed=209, timeout_s=600),
]
