# rtl/lib checker of async_pulse_catch and its bind file, for blocks that use it
# (rtl/lib/check.f binds cdc_handshake, which such a block may not contain)
rtl/lib/check/async_pulse_catch_checker.sv
rtl/lib/check/async_pulse_catch_binds.sv
