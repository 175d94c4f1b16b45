# rtl/lib checkers and their bind files, for blocks that use cdc_handshake
-f rtl/lib/reset_sync_check.f
rtl/lib/check/cdc_handshake_checker.sv
rtl/lib/check/cdc_handshake_binds.sv
