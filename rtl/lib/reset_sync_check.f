# rtl/lib checker of reset_sync, for every block; each block's bind file attaches it
# to the block's own instances; and check_start, the start of the checkers that wait
# for the first edge in reset
rtl/lib/check/check_start.sv
rtl/lib/check/edge_only_checker.sv
rtl/lib/check/reset_sync_checker.sv
