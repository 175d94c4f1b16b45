# OpenROAD flow settings for mmio_bridge on sky130hd (make pnr BLOCK=mmio_bridge).
export DESIGN_NAME = mmio_bridge
export DESIGN_NICKNAME = mmio_bridge
export OVERSEER_RTL_LIST = rtl/mmio_bridge/mmio_bridge.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
# make pnr-report checks the register port's one-period read budget: the
# bridge is the master, from its flops to these outputs and from tgt_rdata
# into its flops (companion blocks' chapter, "Register port", "Protocol").
export OVERSEER_REGPORT = master {tgt_addr* tgt_wdata* tgt_write* tgt_read*} {tgt_rdata*}
