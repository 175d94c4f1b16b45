# overseer-seq: lint, test and elaboration checks.
PYTHON ?= python3
TOP := overseer_seq_top
RTL_LIST := rtl/overseer_seq.f
CHECK_LIST := rtl/overseer_seq_check.f
# Companion blocks: top, design list, checker list.
WDT_TOP := overseer_wdt
WDT_LIST := rtl/wdt/wdt.f
WDT_CHECK_LIST := rtl/wdt/check.f
SAFE_TOP := overseer_safe_out
SAFE_LIST := rtl/safe_out/safe_out.f
SAFE_CHECK_LIST := rtl/safe_out/check.f
SAFE_SMALL := -GOUTPUTS=3 "-GSAFE_VALUE=3'b101" -GFAULT_INPUTS=8
SAFE_ONE := -GOUTPUTS=1 "-GSAFE_VALUE=1'b1" -GFAULT_INPUTS=1
BRIDGE_TOP := mmio_bridge
BRIDGE_LIST := rtl/mmio_bridge/mmio_bridge.f
BRIDGE_CHECK_LIST := rtl/mmio_bridge/check.f
BRIDGE_SMALL := -GTARGETS=1 -GRETRY_LIMIT=0
ICAP_TOP := overseer_icap
ICAP_LIST := rtl/icap/icap.f
ICAP_CHECK_LIST := rtl/icap/check.f
LOCKSTEP_TOP := lockstep_cmp
LOCKSTEP_LIST := rtl/lockstep/lockstep.f
LOCKSTEP_CHECK_LIST := rtl/lockstep/check.f
LOCKSTEP_SMALL := -GGROUPS=1 -GDELAY=1 -GGROUP_WIDTHS=1
PAIR_TOP := overseer_seq_lockstep
PAIR_LIST := rtl/lockstep/seq_lockstep.f
PAIR_CHECK_LIST := rtl/lockstep/seq_check.f
PAIR_WAIVERS := rtl/lint/verilator.vlt rtl/lockstep/lockstep.vlt
ROM_SCRUB_TOP := overseer_rom_scrub
ROM_SCRUB_LIST := rtl/rom_scrub/rom_scrub.f
ROM_SCRUB_CHECK_LIST := rtl/rom_scrub/check.f
DUALCH_TOP := overseer_dualch
DUALCH_LIST := rtl/dualch/dualch.f
DUALCH_CHECK_LIST := rtl/dualch/check.f
SV_FILES := $(shell find rtl tests formal -name '*.sv' | sort)
JOBS ?= $(shell nproc)

export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang lint-format format test elab pnr clean
.PHONY: pnr-report gls mutants

all: lint test elab

lint: lint-verilator lint-slang lint-format

# Every waiver in rtl/lint/verilator.vlt carries its reason.
lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(RTL_LIST) -f $(CHECK_LIST)
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(RTL_LIST) -GRAM_BANKS=16
	verilator --lint-only -Wall --top-module $(WDT_TOP) -f $(WDT_LIST) -f $(WDT_CHECK_LIST)
	verilator --lint-only -Wall --top-module $(WDT_TOP) -f $(WDT_LIST)
	verilator --lint-only -Wall --top-module $(SAFE_TOP) -f $(SAFE_LIST) -f $(SAFE_CHECK_LIST)
	verilator --lint-only -Wall --top-module $(SAFE_TOP) -f $(SAFE_LIST)
	verilator --lint-only -Wall --top-module $(SAFE_TOP) -f $(SAFE_LIST) -f $(SAFE_CHECK_LIST) $(SAFE_SMALL)
	verilator --lint-only -Wall --top-module $(SAFE_TOP) -f $(SAFE_LIST) $(SAFE_ONE)
	verilator --lint-only -Wall --top-module $(SAFE_TOP) -f $(SAFE_LIST) -f $(SAFE_CHECK_LIST) $(SAFE_ONE)
	verilator --lint-only -Wall --top-module $(BRIDGE_TOP) -f $(BRIDGE_LIST) -f $(BRIDGE_CHECK_LIST)
	verilator --lint-only -Wall --top-module $(BRIDGE_TOP) -f $(BRIDGE_LIST) $(BRIDGE_SMALL)
	verilator --lint-only -Wall --top-module $(ICAP_TOP) -f $(ICAP_LIST) -f $(ICAP_CHECK_LIST)
	verilator --lint-only -Wall --top-module $(ICAP_TOP) -f $(ICAP_LIST) -f $(ICAP_CHECK_LIST) -GCHANNELS=1
	verilator --lint-only -Wall --top-module $(ICAP_TOP) -f $(ICAP_LIST) -GCHANNELS=8
	verilator --lint-only -Wall --top-module $(ICAP_TOP) -f $(ICAP_LIST) -f $(ICAP_CHECK_LIST) -GCHANNELS=8 -GEVENT_DEPTH=2
	verilator --lint-only -Wall --top-module $(ICAP_TOP) -f $(ICAP_LIST) -GEVENT_DEPTH=64
	verilator --lint-only -Wall --top-module $(LOCKSTEP_TOP) -f $(LOCKSTEP_LIST) -f $(LOCKSTEP_CHECK_LIST)
	verilator --lint-only -Wall --top-module $(LOCKSTEP_TOP) -f $(LOCKSTEP_LIST) -f $(LOCKSTEP_CHECK_LIST) $(LOCKSTEP_SMALL)
	verilator --lint-only -Wall --top-module $(LOCKSTEP_TOP) -f $(LOCKSTEP_LIST)
	verilator --lint-only -Wall --top-module $(PAIR_TOP) $(PAIR_WAIVERS) -f $(PAIR_LIST) -f $(PAIR_CHECK_LIST)
	verilator --lint-only -Wall --top-module $(PAIR_TOP) $(PAIR_WAIVERS) -f $(PAIR_LIST) -f $(PAIR_CHECK_LIST) -GDELAY=3
	verilator --lint-only -Wall --top-module $(PAIR_TOP) $(PAIR_WAIVERS) -f $(PAIR_LIST)
	verilator --lint-only -Wall --top-module $(ROM_SCRUB_TOP) -f $(ROM_SCRUB_LIST) -f $(ROM_SCRUB_CHECK_LIST)
	verilator --lint-only -Wall --top-module $(ROM_SCRUB_TOP) -f $(ROM_SCRUB_LIST)
	verilator --lint-only -Wall --top-module $(DUALCH_TOP) -f $(DUALCH_LIST) -f $(DUALCH_CHECK_LIST)
	verilator --lint-only -Wall --top-module $(DUALCH_TOP) -f $(DUALCH_LIST)
	verilator --lint-only -Wall --top-module $(DUALCH_TOP) -f $(DUALCH_LIST) -f $(DUALCH_CHECK_LIST) -GPAIRS=1
	verilator --lint-only -Wall --top-module $(DUALCH_TOP) -f $(DUALCH_LIST) -f $(DUALCH_CHECK_LIST) -GPAIRS=4

lint-slang:
	slang --top $(TOP) -Werror -f $(RTL_LIST) -f $(CHECK_LIST)
	slang --top $(TOP) -Werror -f $(RTL_LIST) -GRAM_BANKS=1
	slang --top $(WDT_TOP) -Werror -f $(WDT_LIST) -f $(WDT_CHECK_LIST)
	slang --top $(WDT_TOP) -Werror -f $(WDT_LIST)
	slang --top $(SAFE_TOP) -Werror -f $(SAFE_LIST) -f $(SAFE_CHECK_LIST)
	slang --top $(SAFE_TOP) -Werror -f $(SAFE_LIST)
	slang --top $(SAFE_TOP) -Werror -f $(SAFE_LIST) -f $(SAFE_CHECK_LIST) $(SAFE_SMALL)
	slang --top $(SAFE_TOP) -Werror -f $(SAFE_LIST) $(SAFE_ONE)
	slang --top $(SAFE_TOP) -Werror -f $(SAFE_LIST) -f $(SAFE_CHECK_LIST) $(SAFE_ONE)
	slang --top $(BRIDGE_TOP) -Werror -f $(BRIDGE_LIST) -f $(BRIDGE_CHECK_LIST)
	slang --top $(BRIDGE_TOP) -Werror -f $(BRIDGE_LIST) $(BRIDGE_SMALL)
	slang --top $(ICAP_TOP) -Werror -f $(ICAP_LIST) -f $(ICAP_CHECK_LIST)
	slang --top $(ICAP_TOP) -Werror -f $(ICAP_LIST) -f $(ICAP_CHECK_LIST) -GCHANNELS=1
	slang --top $(ICAP_TOP) -Werror -f $(ICAP_LIST) -GCHANNELS=8
	slang --top $(ICAP_TOP) -Werror -f $(ICAP_LIST) -f $(ICAP_CHECK_LIST) -GCHANNELS=8 -GEVENT_DEPTH=2
	slang --top $(ICAP_TOP) -Werror -f $(ICAP_LIST) -GEVENT_DEPTH=64
	slang --top $(LOCKSTEP_TOP) -Werror -f $(LOCKSTEP_LIST) -f $(LOCKSTEP_CHECK_LIST)
	slang --top $(LOCKSTEP_TOP) -Werror -f $(LOCKSTEP_LIST) -f $(LOCKSTEP_CHECK_LIST) $(LOCKSTEP_SMALL)
	slang --top $(LOCKSTEP_TOP) -Werror -f $(LOCKSTEP_LIST)
	slang --top $(PAIR_TOP) -Werror -f $(PAIR_LIST) -f $(PAIR_CHECK_LIST)
	slang --top $(PAIR_TOP) -Werror -f $(PAIR_LIST) -f $(PAIR_CHECK_LIST) -GDELAY=3
	slang --top $(PAIR_TOP) -Werror -f $(PAIR_LIST)
	slang --top $(ROM_SCRUB_TOP) -Werror -f $(ROM_SCRUB_LIST) -f $(ROM_SCRUB_CHECK_LIST)
	slang --top $(ROM_SCRUB_TOP) -Werror -f $(ROM_SCRUB_LIST)
	slang --top $(DUALCH_TOP) -Werror -f $(DUALCH_LIST) -f $(DUALCH_CHECK_LIST)
	slang --top $(DUALCH_TOP) -Werror -f $(DUALCH_LIST)
	slang --top $(DUALCH_TOP) -Werror -f $(DUALCH_LIST) -f $(DUALCH_CHECK_LIST) -GPAIRS=1
	slang --top $(DUALCH_TOP) -Werror -f $(DUALCH_LIST) -f $(DUALCH_CHECK_LIST) -GPAIRS=4

lint-format:
	@status=0; for file in $(SV_FILES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "format: $$file"; status=1; }; \
	done; exit $$status

format:
	verible-verilog-format --inplace $(SV_FILES)

test:
	$(PYTHON) tests/run.py --jobs $(JOBS)

# Line and branch coverage of the design and the test plan's cover points, from the data
# make test leaves (its benches are built with coverage); fails when it is missing.
.PHONY: coverage
coverage:
	$(PYTHON) scripts/coverage.py

elab:
	mkdir -p build
	yosys -q -l build/elab.log -c scripts/elab.tcl

# SymbiYosys proofs: every formal/**/*.sby, each task to PASS (k-induction or PDR).
.PHONY: formal
formal:
	scripts/formal.sh

# Layout with the stock OpenROAD flow (outside the per-landing CI), one block a run:
# flow/<BLOCK>/config.mk and constraint.sdc; make pnr-all runs every block in turn.
BLOCK ?= seq
PNR_BLOCKS := seq mmio_bridge lockstep seq_lockstep wdt safe_out icap rom_scrub dualch
PNR_CONFIG = $(CURDIR)/flow/$(BLOCK)/config.mk
PNR_NICKNAME = $(shell sed -n 's/^export DESIGN_NICKNAME = //p' flow/$(BLOCK)/config.mk 2>/dev/null)
PNR_LIST = $(shell sed -n 's/^export OVERSEER_RTL_LIST = //p' flow/$(BLOCK)/config.mk 2>/dev/null)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(CURDIR)/build/pnr OVERSEER_REPO=$(CURDIR) OVERSEER_FLOW_DIR=$(CURDIR)/flow/$(BLOCK)
PNR_REPORTS = build/pnr/reports/sky130hd/$(PNR_NICKNAME)/base

.PHONY: pnr-check pnr-all
pnr-check:
	@test -f flow/$(BLOCK)/config.mk || { echo "pnr: no flow/$(BLOCK)/config.mk"; exit 1; }
	@test -n "$(PNR_LIST)" && test -f "$(PNR_LIST)" || { echo "pnr: $(BLOCK): no file list $(PNR_LIST)"; exit 1; }

pnr: pnr-check
	mkdir -p build/pnr
	$(PNR_FLOW)
	$(MAKE) pnr-report BLOCK=$(BLOCK)

pnr-all:
	@status=0; for block in $(PNR_BLOCKS); do \
	  $(MAKE) pnr BLOCK=$$block || { echo "pnr-all: $$block failed"; status=1; }; \
	done; exit $$status

# Slack per corner and routed nets from the finished layout, then every target checked.
pnr-report: pnr-check
	rm -f $(PNR_REPORTS)/6_corners.rpt
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/scripts/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners
	$(PYTHON) scripts/pnr_report.py build/pnr flow/$(BLOCK)/config.mk

# One top-level test of the block's synthesized netlist in Icarus with the kit's cell
# models (outside CI); GLS_NETLIST=.../6_final.v runs the routed netlist instead.
GLS_NETLIST ?= build/pnr/results/sky130hd/$(PNR_NICKNAME)/base/1_2_yosys.v

gls: pnr-check
	$(PYTHON) tests/gls/gls.py $(BLOCK) $(GLS_NETLIST)

# Deliberate one-line RTL faults, each in a copy of the tree under build/mutants/.
MUTANT_JOBS ?= $(shell nproc)

mutants:
	$(PYTHON) scripts/mutants.py --jobs $(MUTANT_JOBS)
	$(PYTHON) scripts/mutants.py --companions --jobs $(MUTANT_JOBS)

clean:
	rm -rf build
