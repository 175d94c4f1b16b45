# OpenROAD flow settings for lockstep_cmp on sky130hd (make pnr BLOCK=lockstep).
export DESIGN_NAME = lockstep_cmp
export DESIGN_NICKNAME = lockstep
export OVERSEER_RTL_LIST = rtl/lockstep/lockstep.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
# make pnr-report checks the register port's read budget: the block is a slave,
# from addr and read to rdata (companion blocks' chapter, "Register port",
# "Protocol").
export OVERSEER_REGPORT = slave {reg_addr* reg_read} {reg_rdata*}
