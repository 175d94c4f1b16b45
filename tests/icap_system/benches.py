"""System benches: the sequencer and mmio_bridge (tb_seq_bridge) with overseer_icap
(CHANNELS = 4, EVENT_DEPTH 16), each with its checkers bound: the block's irq outputs on
the sequencer's irq pins (captures served per channel), and event_irq on irq pin 3 (the
event FIFO drained)."""

SYSTEM_LISTS = ["rtl/overseer_seq.f", "rtl/overseer_seq_check.f",
                "rtl/mmio_bridge/mmio_bridge.f", "rtl/mmio_bridge/check.f",
                "rtl/icap/icap.f", "rtl/icap/check.f"]

SOURCES = ["tests/tb/tb_overseer_seq.sv", "tests/system/tb_seq_bridge.sv",
           "tests/icap_system/tb_icap_system.sv"]
PARAMETERS = {"RAM_BANKS": 2, "BAUD_DIV": 20, "CHANNELS": 4}

# Both benches share one build; the second has event_irq on irq pin 3.
BENCHES = [
    dict(name="icap_system", toplevel="tb_icap_system", test_module="test_icap_system",
         file_lists=SYSTEM_LISTS, sources=SOURCES, parameters=PARAMETERS, seed=6504,
         tests=["captures_through_the_sequencer"], timeout_s=600),
    dict(name="icap_system_fifo", toplevel="tb_icap_system", test_module="test_icap_system",
         file_lists=SYSTEM_LISTS, sources=SOURCES, parameters=PARAMETERS, seed=6515,
         tests=["fifo_drained_by_the_sequencer"], timeout_s=600),
]
