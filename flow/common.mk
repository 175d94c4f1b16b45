# OpenROAD flow settings shared by every block of make pnr (sky130hd, both corners).
# A block's flow/<block>/config.mk sets DESIGN_NAME, DESIGN_NICKNAME and
# OVERSEER_RTL_LIST, then includes this file; make pnr passes OVERSEER_REPO
# (the repository) and OVERSEER_FLOW_DIR (the block's flow folder).
export PLATFORM = sky130hd

export VERILOG_FILES := $(shell cd $(OVERSEER_REPO) && scripts/filelist.sh $(OVERSEER_RTL_LIST) | sed 's|^|$(OVERSEER_REPO)/|')
export SDC_FILE = $(OVERSEER_FLOW_DIR)/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
# Without -noabc adders on sky130hd become slow ripple chains.
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

export CORNERS = slow fast
export SLOW_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ff_n40C_1v95.lib

export PLACE_DENSITY ?= 0.55
export HOLD_SLACK_MARGIN = 0.15
export TNS_END_PERCENT = 100
# Each post-route antenna iteration re-runs detailed route; diodes are
# inserted after global route first, so two post-route passes suffice.
export MAX_REPAIR_ANTENNAS_ITER_DRT = 2
# One site of padding around each cell eases met1 pin access (detailed route
# otherwise kept a few met1 shorts at dense ALU and register-file spots).
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
# The pins sit on the die edge; with the default 1 um core margin their met3
# wires met the power rails' via stacks at the core edge (met3 spacing).
export CORE_MARGIN = 10
