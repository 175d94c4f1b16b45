"""Unit bench of the library's word crossing cdc_handshake (WIDTH 8) in tb_cdc_handshake,
each side reset through its own reset_sync from one pin: the clock-ratio sweep with random
loads, reset pulses and stopped clocks, the reset pin falling at points across the clock of
the take and the clock of dst_valid, and src_valid in source clocks in reset and around the
release, checked against the specification."""

CDC_LISTS = ["rtl/lib/check.f"]
SOURCES = ["rtl/lib/sync_2ff.sv", "rtl/lib/reset_sync.sv", "rtl/lib/cdc_handshake.sv",
           "tests/cdc/tb_cdc_handshake.sv", "tests/cdc/tb_cdc_handshake_binds.sv"]

BENCHES = [
    dict(name="cdc_handshake", toplevel="tb_cdc_handshake", test_module="test_cdc_handshake",
         file_lists=CDC_LISTS, sources=SOURCES, parameters={"WIDTH": 8}, seed=7301,
         timeout_s=120),
]
