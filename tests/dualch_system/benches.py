"""System bench: the sequencer and mmio_bridge (tb_seq_bridge) with overseer_dualch
(PAIRS = 2) on target 0 and overseer_safe_out (FAULT_INPUTS = 2) on target 1 in
tb_dualch_system, each block with its checkers bound: a program reads the pair states
through the bridge, and a pair's fault forces the driver's outputs safe through its fault
input."""

SYSTEM_LISTS = ["rtl/overseer_seq.f", "rtl/overseer_seq_check.f",
                "rtl/mmio_bridge/mmio_bridge.f", "rtl/mmio_bridge/check.f",
                "rtl/dualch/dualch.f", "rtl/dualch/check.f",
                "rtl/safe_out/safe_out.f", "rtl/safe_out/check.f"]
SOURCES = ["tests/tb/tb_overseer_seq.sv", "tests/system/tb_seq_bridge.sv",
           "tests/dualch_system/tb_dualch_system.sv"]

BENCHES = [
    dict(name="dualch_system", toplevel="tb_dualch_system", test_module="test_dualch_system",
         file_lists=SYSTEM_LISTS, sources=SOURCES, parameters={"PAIRS": 2}, seed=7105,
         timeout_s=600),
]
