# OpenROAD flow settings for overseer_wdt on sky130hd (make pnr BLOCK=wdt).
export DESIGN_NAME = overseer_wdt
export DESIGN_NICKNAME = wdt
export OVERSEER_RTL_LIST = rtl/wdt/wdt.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
# make pnr-report checks the register port's read budget: the block is a slave,
# from addr and read to rdata (companion blocks' chapter, "Register port",
# "Protocol").
export OVERSEER_REGPORT = slave {reg_addr* reg_read} {reg_rdata*}
