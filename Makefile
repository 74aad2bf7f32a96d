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
PROOFS        := $(basename $(notdir $(wildcard dv/formal/*.sby)))
PROOF_TARGETS := $(addprefix formal-,$(PROOFS))
SOURCES       := $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))
CLASS_BODIES  := $(filter dv/tests/tests_%.svh,$(SOURCES))

.PHONY: all lint format test elab formal $(PROOF_TARGETS) model unit top coverage synth $(SYNTH_TARGETS) pnr \
        unit-timing unit-netlist top-timing netlist-sim mutants clean synth-dh_top

all: lint test elab

# =============================================================================
# Lint
# =============================================================================
lint:
	verilator --lint-only -Wall --top-module dh_top -f $(TOP_F) -f $(CHK_F)
	slang --top dh_top -f $(TOP_F) -f $(CHK_F) -Werror --color-diagnostics=false -q
	@scripts/format.sh check $(filter-out $(CLASS_BODIES),$(SOURCES)) --class-body $(CLASS_BODIES)
	python3 scripts/check_regs.py

# Verible layout with the committed flags. The test bodies are included inside
# a class, so each is formatted within a class of its own.
format:
	@scripts/format.sh fix $(filter-out $(CLASS_BODIES),$(SOURCES)) --class-body $(CLASS_BODIES)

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
# Formal proofs
# =============================================================================
# Proofs run one at a time unless make -j is given. Any result but PASS fails,
# except a counterexample to a proof listed as formal:<name> in the known
# failures.
formal: $(PROOF_TARGETS)
	@echo "formal: $(words $(PROOFS)) proofs run"

$(PROOF_TARGETS): formal-%:
	@mkdir -p $(BUILD)/formal
	@start=$$SECONDS; \
	if (cd dv/formal && TMPDIR=/tmp sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby) \
	    >$(BUILD)/formal/$*.log 2>&1; then \
	  echo "formal: $* passed ($$((SECONDS - start)) s)"; \
	else \
	  grep -h "summary: \|DONE" $(BUILD)/formal/$*.log; \
	  if grep -q "DONE (FAIL" $(BUILD)/formal/$*.log && \
	     grep -qx "formal:$*" <(sed 's/[[:space:]]*#.*//' dv/tests/known_fail.txt); then \
	    echo "formal: $* failed, listed as a known failure"; \
	  else \
	    echo "formal: $* did not pass, see $(BUILD)/formal/$*.log"; exit 1; \
	  fi; \
	fi

# =============================================================================
# Protocol models (outside CI)
# =============================================================================
model:
	MODEL_BUILD=$(abspath $(BUILD))/model dv/model/run.sh

# =============================================================================
# Synthesis and layout (outside CI)
# =============================================================================
# every unit at full size on its own, e.g. make -j2 synth, or SYNTH_UNITS=dh_top;
# DH_SYNTH_PARAMS takes the overrides of a testbench build for dh_top
synth: $(SYNTH_TARGETS)
	set -o pipefail; python3 syn/synth_summary.py $(BUILD)/synth $(SYNTH_UNITS) | tee $(BUILD)/synth/summary.txt

$(filter-out synth-dh_top,$(SYNTH_TARGETS)): synth-%:
	mkdir -p $(BUILD)/synth/$*
	DH_SYNTH_TOP=$* BUILD=$(BUILD) TMPDIR=/tmp \
	  yosys -q -l $(BUILD)/synth/$*/yosys.log -s syn/synth.ys

# the whole design in one yosys process per kept unit instance, SYNTH_JOBS at once;
# SYNTH_FROM=map or join takes up a stopped run
SYNTH_JOBS ?= 3
synth-dh_top:
	DH_SYNTH_PARAMS="$(DH_SYNTH_PARAMS)" BUILD=$(BUILD) SYNTH_JOBS=$(SYNTH_JOBS) SYNTH_FROM=$(SYNTH_FROM) \
	  syn/synth_top.sh

# one unit through the OpenROAD flow, e.g. UNIT=dh_mshr PARAMS="NumTrackers 32";
# NETLIST=1 hands the flow the netlist of make synth-<unit> (default size only), and
# NETLIST=top the unit's first instance in the whole-design synthesis
UNIT_NETLIST = $(abspath $(BUILD))/synth/$(if $(filter top,$(NETLIST)),dh_top/units/$(UNIT).v,$(UNIT)/netlist.v)
UNIT_SOURCE  = $(if $(filter top,$(NETLIST)),unit-netlist,$(if $(NETLIST),synth-$(UNIT)))
UNIT_FLOW = TMPDIR=/tmp $(MAKE) -C $(BUILD)/$(1)/$(UNIT) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/unit.mk DH_UNIT=$(UNIT) DH_PARAMS="$(PARAMS)" \
	  NUM_CORES=$(JOBS) $(if $(NETLIST),SYNTH_NETLIST_FILES=$(UNIT_NETLIST))

unit-netlist:
	test -n "$(UNIT)"
	mkdir -p $(BUILD)/synth/dh_top/units
	python3 syn/unit_netlist.py $(BUILD)/synth/dh_top $(UNIT) $(UNIT_NETLIST)

unit-timing: $(UNIT_SOURCE)
	test -n "$(UNIT)"
	mkdir -p $(BUILD)/timing/$(UNIT)
	$(call UNIT_FLOW,timing) floorplan
	set -o pipefail; $(call UNIT_FLOW,timing) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl | tee $(BUILD)/timing/$(UNIT)/report.txt

# every unit boundary of the whole-design netlist of make synth SYNTH_UNITS=dh_top,
# or of TOP_NETLIST, before placement
TOP_NETLIST ?= $(BUILD)/synth/dh_top/netlist.v
STA         ?= $(firstword $(wildcard $(FLOW_HOME)/../tools/install/OpenROAD/bin/sta) \
                 $(shell command -v sta))

top-timing:
	@test -n "$(STA)" || { echo "missing tool: sta"; exit 1; }
	mkdir -p $(BUILD)/top_timing
	set -o pipefail; DH_NETLIST=$(abspath $(TOP_NETLIST)) JOBS=$(JOBS) \
	  $(STA) -no_init -no_splash -exit syn/top_timing.tcl 2>&1 | tee $(BUILD)/top_timing/report.txt

# the same netlist from X in Icarus with the ASAP7 cell models (reset, an APB and an
# AXI read), and smoke_rdshared of tb_top on it in Verilator; DH_SYNTH_PARAMS must be
# those of its synthesis, e.g. the reduced build of dv/tests/params.txt
netlist-sim:
	DH_SYNTH_PARAMS="$(DH_SYNTH_PARAMS)" NETLIST=$(abspath $(TOP_NETLIST)) BUILD=$(BUILD) JOBS=$(JOBS) \
	  scripts/netlist_sim.sh

# through detailed route and the flow's final report, ending on the summary
pnr: $(UNIT_SOURCE)
	test -n "$(UNIT)"
	mkdir -p $(BUILD)/pnr/$(UNIT)
	$(call UNIT_FLOW,pnr) finish
	set -o pipefail; $(call UNIT_FLOW,pnr) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl DH_STAGE=6_final \
	  > $(BUILD)/pnr/$(UNIT)/report.txt
	set -o pipefail; python3 syn/pnr_summary.py $(BUILD)/pnr/$(UNIT) | tee $(BUILD)/pnr/$(UNIT)/summary.txt

mutants:
	scripts/mutants.sh run

clean:
	rm -rf $(BUILD)
