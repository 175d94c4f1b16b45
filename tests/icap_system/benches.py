"""System bench: the sequencer, mmio_bridge and overseer_icap (CHANNELS = 4) with the
block's irq outputs on the sequencer's irq pins, each with its checkers bound."""

SYSTEM_LISTS = ["rtl/overseer_seq.f", "rtl/overseer_seq_check.f",
                "rtl/mmio_bridge/mmio_bridge.f", "rtl/mmio_bridge/check.f",
                "rtl/icap/icap.f", "rtl/icap/check.f"]

BENCHES = [
    dict(name="icap_system", toplevel="tb_icap_system", test_module="test_icap_system",
         file_lists=SYSTEM_LISTS, sources=["tests/tb/tb_overseer_seq.sv",
                                      "tests/icap_system/tb_icap_system.sv"],
         parameters={"RAM_BANKS": 2, "BAUD_DIV": 20, "CHANNELS": 4}, seed=6504,
         timeout_s=600),
]
