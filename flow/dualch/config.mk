# OpenROAD flow settings for overseer_dualch on sky130hd (make pnr BLOCK=dualch).
export DESIGN_NAME = overseer_dualch
export DESIGN_NICKNAME = dualch
export OVERSEER_RTL_LIST = rtl/dualch/dualch.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
