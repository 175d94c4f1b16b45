# OpenROAD flow settings for overseer_dualch on sky130hd (make pnr BLOCK=dualch).
export DESIGN_NAME = overseer_dualch
export DESIGN_NICKNAME = dualch
export OVERSEER_RTL_LIST = rtl/dualch/dualch.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
# make pnr-report checks the register port's read budget: the block is a slave,
# from addr and read to rdata (companion blocks' chapter, "Register port",
# "Protocol").
export OVERSEER_REGPORT = slave {reg_addr* reg_read} {reg_rdata*}
