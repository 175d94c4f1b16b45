# Timing constraints of overseer_wdt: the register port's clk and the watchdog's
# wdt_clk, each at 36.864 MHz (27.127 ns), the highest wdt_clk frequency the
# specification's watchdog chapter states (equal to clk's).
current_design overseer_wdt

set clk_period 27.127
set wdt_clk_period 27.127
set io_fraction 0.25

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name wdt_clk -period $wdt_clk_period [get_ports wdt_clk]

# The two clocks come from independent sources: no phase relation exists.
# -allow_paths keeps the crossings in the analysis, so that the max-delay
# bounds below are checked; a plain asynchronous group would drop them.
set_clock_groups -asynchronous -allow_paths -group [get_clocks clk] -group [get_clocks wdt_clk]

# Every synchronous port gets a quarter of its domain's period outside the
# block: the register port and trip on clk; wdt_trip, wdt_reset_req and
# wdt_warn on wdt_clk.
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk \
  [get_ports {reg_addr[*] reg_wdata[*] reg_write reg_read}]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [get_ports {reg_rdata[*] trip}]
set_output_delay [expr {$wdt_clk_period * $io_fraction}] -clock wdt_clk \
  [get_ports {wdt_trip wdt_reset_req wdt_warn}]

# rst_n, wdt_rst_n (alone and through the crossings' reset, rst_n AND
# wdt_rst_n), enable_strap and core_halted are asynchronous: each enters
# only through a reset_sync or a sync_2ff first stage, so no timing relation
# to either clock exists to check there. The input delay is given only so
# that every port has one; the false path makes it unused.
set_input_delay 0.0 -clock wdt_clk [get_ports {wdt_rst_n enable_strap core_halted}]
set_input_delay 0.0 -clock clk [get_ports rst_n]
set_false_path -from [get_ports {rst_n wdt_rst_n enable_strap core_halted}]

# Crossings. Every path between the domains ends at a lib wrapper: the
# start/service cdc_handshake (request, held data word) and the bad-key
# sync_2ff from clk to wdt_clk; the status-snapshot cdc_handshake (request,
# held data word) and the clock monitor's synchronized toggle from wdt_clk to
# clk; each handshake's acknowledge back. A clock edge relation between them
# means nothing, so each is bounded by a maximum delay instead, without clock
# latency: one period of the destination clock. With every crossing under one
# destination period, a request or toggle is caught at the first or second
# destination edge after its launch, which is the synchronizer's own
# uncertainty (the chapter's latencies already count it); and a handshake's
# data word, launched with its request and held until the acknowledge, has
# settled before the synchronized request can act on it (two destination
# edges after the request is caught).
set_max_delay -ignore_clock_latency $wdt_clk_period -from [get_clocks clk] -to [get_clocks wdt_clk]
set_max_delay -ignore_clock_latency $clk_period -from [get_clocks wdt_clk] -to [get_clocks clk]
# Hold has no meaning across unrelated clocks: the first synchronizer stage
# may sample a changing input by design, and a handshake's data is held.
set_false_path -hold -from [get_clocks clk] -to [get_clocks wdt_clk]
set_false_path -hold -from [get_clocks wdt_clk] -to [get_clocks clk]
