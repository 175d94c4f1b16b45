# OpenROAD flow settings for overseer_seq_lockstep on sky130hd (make pnr BLOCK=seq_lockstep).
export DESIGN_NAME = overseer_seq_lockstep
export DESIGN_NICKNAME = seq_lockstep
export OVERSEER_RTL_LIST = rtl/lockstep/seq_lockstep.f
include $(OVERSEER_REPO)/flow/common.mk

# Hierarchical synthesis (common.mk) keeps u_master and u_shadow apart, so the
# layout holds two copies of the sequencer; make pnr-report counts both.
export CORE_UTILIZATION = 30
# The two copies whose cells make pnr-report counts in the layout.
export OVERSEER_COPIES = u_master u_shadow
# make pnr-report checks the register port's read budget: the block is a slave,
# from addr and read to rdata (companion blocks' chapter, "Register port",
# "Protocol").
export OVERSEER_REGPORT = slave {reg_addr* reg_read} {reg_rdata*}
# The flow's default of five post-route antenna passes, not common.mk's two:
# with two, one met3 net into the comparator's delay line kept its violation.
export MAX_REPAIR_ANTENNAS_ITER_DRT = 5
