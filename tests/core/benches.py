"""Top-level core benches: directed ISA tests, random streams, run control, interrupt corner
cases."""

HARNESS = ["tests/tb/tb_overseer_seq.sv"]

BENCHES = [
    dict(name="core_isa_banks2", toplevel="tb_overseer_seq", test_module="test_core_isa",
         sources=HARNESS, parameters={"RAM_BANKS": 2}, seed=201, timeout_s=600),
    dict(name="core_isa_banks1", toplevel="tb_overseer_seq", test_module="test_core_isa",
         sources=HARNESS, parameters={"RAM_BANKS": 1}, seed=206, timeout_s=600),
    # Sixteen banks reach every INDF bank pair; synchronous program memory as well.
    dict(name="core_isa_banks16", toplevel="tb_overseer_seq", test_module="test_core_isa",
         sources=HARNESS, parameters={"RAM_BANKS": 16, "ROM_SYNC_READ": 1}, seed=202,
         timeout_s=600),
    dict(name="core_random_banks2", toplevel="tb_overseer_seq", test_module="test_core_random",
         sources=HARNESS, parameters={"RAM_BANKS": 2}, seed=203, timeout_s=600),
    dict(name="core_random_banks16", toplevel="tb_overseer_seq", test_module="test_core_random",
         sources=HARNESS, parameters={"RAM_BANKS": 16, "ROM_SYNC_READ": 1}, seed=207,
         timeout_s=600),
    # Requests driven on dbg_if inside the top in exact clocks.
    dict(name="core_control_banks2", toplevel="tb_overseer_seq", test_module="test_core_control",
         sources=HARNESS, parameters={"RAM_BANKS": 2}, seed=205, timeout_s=600),
    dict(name="core_irq_banks1", toplevel="tb_overseer_seq", test_module="test_core_irq",
         sources=HARNESS, parameters={"RAM_BANKS": 1}, seed=204, timeout_s=600),
]
