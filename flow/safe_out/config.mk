# OpenROAD flow settings for overseer_safe_out on sky130hd (make pnr BLOCK=safe_out).
export DESIGN_NAME = overseer_safe_out
export DESIGN_NICKNAME = safe_out
export OVERSEER_RTL_LIST = rtl/safe_out/safe_out.f
include $(OVERSEER_REPO)/flow/common.mk

export CORE_UTILIZATION = 30
# make pnr-report prints the delay of the asynchronous safe path per corner.
export OVERSEER_PASSTHROUGH = safe_path {safe_req_n} {out_drive[*]}
# make pnr-report checks the register port's read budget: the block is a slave,
# from addr and read to rdata (companion blocks' chapter, "Register port",
# "Protocol").
export OVERSEER_REGPORT = slave {reg_addr* reg_read} {reg_rdata*}
