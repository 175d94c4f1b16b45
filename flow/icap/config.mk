# OpenROAD flow settings for overseer_icap on sky130hd (make pnr BLOCK=icap).
export DESIGN_NAME = overseer_icap
export DESIGN_NICKNAME = icap
export OVERSEER_RTL_LIST = rtl/icap/icap.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
