# OpenROAD flow settings for mmio_bridge on sky130hd (make pnr BLOCK=mmio_bridge).
export DESIGN_NAME = mmio_bridge
export DESIGN_NICKNAME = mmio_bridge
export OVERSEER_RTL_LIST = rtl/mmio_bridge/mmio_bridge.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
