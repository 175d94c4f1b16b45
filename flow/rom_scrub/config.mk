# OpenROAD flow settings for overseer_rom_scrub on sky130hd (make pnr BLOCK=rom_scrub).
export DESIGN_NAME = overseer_rom_scrub
export DESIGN_NICKNAME = rom_scrub
export OVERSEER_RTL_LIST = rtl/rom_scrub/rom_scrub.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
# make pnr-report prints the pass-through delays per corner, each against the
# shim's 0.125-period budget (constraint.sdc).
export OVERSEER_PASSTHROUGH = to_memory {rom_addr* rom_re rom_we rom_wdata* core_running} {mem_addr* mem_re mem_we mem_wdata*} to_sequencer {mem_data*} {rom_data*}
# make pnr-report checks the register port's read budget: the block is a slave,
# from addr and read to rdata (companion blocks' chapter, "Register port",
# "Protocol").
export OVERSEER_REGPORT = slave {reg_addr* reg_read} {reg_rdata*}
