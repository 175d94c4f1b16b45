# OpenROAD flow settings for lockstep_cmp on sky130hd (make pnr BLOCK=lockstep).
export DESIGN_NAME = lockstep_cmp
export DESIGN_NICKNAME = lockstep
export OVERSEER_RTL_LIST = rtl/lockstep/lockstep.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
