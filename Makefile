# -----------------------------------------------------------------------------
# Makefile : lint, test, elab and sign-off targets
# -----------------------------------------------------------------------------
SHELL      := /bin/bash
BUILD      ?= build
TOP_F      := rtl/dh_top.f
CHK_F      := rtl/dh_chk.f
JOBS       ?= $(shell nproc)
UNITS      := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))
SYNTH_UNITS   ?= dh_port dh_arb dh_tag dh_data dh_mshr dh_d2hreq dh_h2drx dh_snp \
                 dh_evict dh_csr
SYNTH_TARGETS := $(addprefix synth-,$(SYNTH_UNITS))

.PHONY: all lint test elab model unit top coverage synth $(SYNTH_TARGETS) pnr unit-timing mutants clean

all: lint test elab

# =============================================================================
# Lint
# =============================================================================
lint:
	verilator --lint-only -Wall --top-module dh_top -f $(TOP_F) -f $(CHK_F)
	slang --top dh_top -f $(TOP_F) -f $(CHK_F) -Werror --color-diagnostics=false -q

# =============================================================================
# Tests
# =============================================================================
unit:
	scripts/run_tests.sh unit $(UNIT)

top:
	scripts/run_tests.sh top $(TEST)

test:
	scripts/run_tests.sh all

# line and branch coverage of the design, and the testbench covergroups
coverage:
	scripts/coverage.sh

# =============================================================================
# Elaboration check
# =============================================================================
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# =============================================================================
# Protocol models (outside CI)
# =============================================================================
model:
	MODEL_BUILD=$(abspath $(BUILD))/model dv/model/run.sh

# =============================================================================
# Synthesis and layout (outside CI)
# =============================================================================
# every unit at full size on its own, e.g. make -j2 synth, or SYNTH_UNITS=dh_top
synth: $(SYNTH_TARGETS)
	set -o pipefail; python3 syn/synth_summary.py $(BUILD)/synth $(SYNTH_UNITS) | tee $(BUILD)/synth/summary.txt

$(SYNTH_TARGETS): synth-%:
	mkdir -p $(BUILD)/synth/$*
	DH_SYNTH_TOP=$* BUILD=$(BUILD) TMPDIR=/tmp \
	  yosys -q -l $(BUILD)/synth/$*/yosys.log -s syn/synth.ys

pnr:
	mkdir -p $(BUILD)/pnr
	$(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(JOBS)

# one unit to floorplan with timing repair, e.g. UNIT=dh_mshr PARAMS="NumTrackers 32";
# NETLIST=1 hands the flow the netlist of make synth-<unit> (default size only)
UNIT_FLOW = TMPDIR=/tmp $(MAKE) -C $(BUILD)/timing/$(UNIT) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/unit.mk DH_UNIT=$(UNIT) DH_PARAMS="$(PARAMS)" \
	  NUM_CORES=$(JOBS) $(if $(NETLIST),SYNTH_NETLIST_FILES=$(abspath $(BUILD))/synth/$(UNIT)/netlist.v)

unit-timing: $(if $(NETLIST),synth-$(UNIT))
	mkdir -p $(BUILD)/timing/$(UNIT)
	$(UNIT_FLOW) floorplan
	$(UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl | tee $(BUILD)/timing/$(UNIT)/report.txt

mutants:
	scripts/mutants.sh run

clean:
	rm -rf $(BUILD)
