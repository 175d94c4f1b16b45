# OpenROAD flow settings for overseer_seq_top on sky130hd (make pnr, BLOCK=seq).
export DESIGN_NAME = overseer_seq_top
export DESIGN_NICKNAME = overseer_seq
export OVERSEER_RTL_LIST = rtl/overseer_seq.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
