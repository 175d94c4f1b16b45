# rtl/lib checkers and their bind files, for blocks that use cdc_handshake
rtl/lib/check/edge_only_checker.sv
rtl/lib/check/cdc_handshake_checker.sv
rtl/lib/check/cdc_handshake_binds.sv
