# =============================================================================
# pnr.mk: synthesis and layout of the builds at two corners
# =============================================================================

include pnr/builds.mk

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
BUILD_DIR      ?= build
PYTHON         ?= python3
PNR_DIR         = $(BUILD_DIR)/pnr
PNR_CONFIG      = pnr/config.mk
PNR_FLOW_HOME  ?= $(or $(FLOW_HOME),/opt/orfs/flow)
PNR_ROUTER     ?= $(shell command -v laypnr)
PNR_THREADS    ?= 3
PNR_PLATFORM    = ihp-sg13g2
PNR_CORNERS     = slow fast

# Synthesis settings come from synth.mk, which the Makefile includes first
PNR_SYNTH_SDC   = syn/zmb.sdc

# -----------------------------------------------------------------------------
# Synthesis and layout of one build
# -----------------------------------------------------------------------------
# Synthesis keeps its inner stages for the equivalence check and writes the
# netlist that the flow takes in place of its own synthesis. The netlist and
# its constraints are put where the flow keeps its synthesis results, and make
# is told with -o that they are up to date, because the flow would otherwise
# rebuild them from its own synthesis and redo every stage. The flow folder is
# cleared first, so a new netlist always runs every stage.
#
# $(1) build name
define PNR_BUILD_RULES
.PHONY: pnr-synth-$(1) pnr-layout-$(1) pnr-flow-$(1)

pnr-synth-$(1):
	@out='$$(PNR_DIR)/$(1)/synth'; files='$$(PNR_FILES_$(1))'; top='$$(PNR_TOP_$(1))'; \
	test -f "$$$$files" || { echo "pnr: file list $$$$files of the $(1) build is missing" >&2; exit 1; }; \
	rm -rf "$$$$out"; mkdir -p "$$$$out"; \
	echo "pnr: synthesis of the $(1) build, top $$$$top $$(PNR_PARAMETERS_$(1))"; \
	status=0; \
	gatesyn tools/synth.tcl top="$$$$top" files="$$$$files" sdc='$$(PNR_SYNTH_SDC)' \
	  parameters='$$(PNR_PARAMETERS_$(1))' stages="$$$$out/stages" netlist="$$$$out/netlist.v" \
	  liberty='$$(SYNTH_LIBERTY)' tech_lef='$$(SYNTH_TECH_LEF)' cell_lef='$$(SYNTH_CELL_LEF)' \
	  dont_use='$$(SYNTH_DONT_USE)' tie_high='$$(SYNTH_TIE_HIGH)' tie_low='$$(SYNTH_TIE_LOW)' \
	  reset=i_rst_n threads='$$(PNR_THREADS)' out="$$$$out" \
	  > "$$$$out/synth.log" 2>&1 || status=$$$$?; \
	if [ $$$$status -ne 0 ]; then \
	  tail -n 30 "$$$$out/synth.log" >&2; \
	  echo "pnr: synthesis of the $(1) build failed (exit $$$$status), log in $$$$out/synth.log" >&2; exit 1; \
	fi; \
	if grep -E '\[SDC-[0-9]+\]' "$$$$out/synth.log" >&2; then \
	  echo "pnr: constraint lines of $$(PNR_SYNTH_SDC) failed for the $(1) build" >&2; exit 1; \
	fi; \
	test -s "$$$$out/netlist.v" && test -d "$$$$out/stages" || \
	  { echo "pnr: synthesis of the $(1) build left no netlist or stages" >&2; exit 1; }; \
	grep -E '\[FLOW-04[0-9]\]' "$$$$out/synth.log" | head -n 3 || true

pnr-flow-$(1):
	@root="$$$$(pwd)"; build="$$$$root/$$(PNR_DIR)/$(1)"; work="$$$$build/flow"; \
	results="$$$$work/results/$$(PNR_PLATFORM)/$(1)/base"; \
	test -s "$$$$build/synth/netlist.v" || \
	  { echo "pnr: no netlist of the $(1) build, run make pnr-synth-$(1)" >&2; exit 1; }; \
	test -x '$$(PNR_ROUTER)' || { echo "pnr: the router is not on this machine" >&2; exit 1; }; \
	test -f '$$(PNR_FLOW_HOME)/Makefile' || \
	  { echo "pnr: no flow in $$(PNR_FLOW_HOME)" >&2; exit 1; }; \
	rm -rf "$$$$work" "$$$$build/final.v"; mkdir -p "$$$$results"; \
	cp "$$$$build/synth/netlist.v" "$$$$results/1_2_yosys.v"; \
	cp '$$(PNR_SYNTH_SDC)' "$$$$results/1_2_yosys.sdc"; \
	echo "pnr: layout of the $(1) build, log in $$(PNR_DIR)/$(1)/flow.log"; \
	status=0; \
	( cd "$$$$work" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
	  make -f '$$(PNR_FLOW_HOME)/Makefile' FLOW_HOME='$$(PNR_FLOW_HOME)' \
	    DESIGN_CONFIG="$$$$root/$$(PNR_CONFIG)" WORK_HOME="$$$$work" \
	    DESIGN_NAME='$$(PNR_TOP_$(1))' DESIGN_NICKNAME=$(1) \
	    SYNTH_NETLIST_FILES="$$$$build/synth/netlist.v" \
	    OPENROAD_EXE='$$(PNR_ROUTER)' NUM_CORES='$$(PNR_THREADS)' \
	    -o "$$$$results/1_2_yosys.v" -o "$$$$results/1_2_yosys.sdc" finish \
	) > "$$$$build/flow.log" 2>&1 || status=$$$$?; \
	if [ $$$$status -ne 0 ]; then \
	  tail -n 30 "$$$$build/flow.log" >&2; \
	  echo "pnr: layout of the $(1) build failed (exit $$$$status), log in $$(PNR_DIR)/$(1)/flow.log" >&2; exit 1; \
	fi; \
	status=0; \
	WIRING_ODB="$$$$results/6_final.odb" \
	  WIRING_REPORT="$$$$work/reports/$$(PNR_PLATFORM)/$(1)/base/6_wiring.rpt" \
	  '$$(PNR_ROUTER)' -exit -threads '$$(PNR_THREADS)' tools/pnr_wiring.tcl \
	  > "$$$$build/wiring.log" 2>&1 || status=$$$$?; \
	if [ $$$$status -ne 0 ]; then \
	  tail -n 30 "$$$$build/wiring.log" >&2; \
	  echo "pnr: wiring check of the $(1) build failed (exit $$$$status)" >&2; exit 1; \
	fi; \
	cp "$$$$results/6_final.v" "$$$$build/final.v"; \
	echo "pnr: routed netlist in $$(PNR_DIR)/$(1)/final.v"

pnr-layout-$(1): pnr-synth-$(1)
	@$$(MAKE) --no-print-directory pnr-flow-$(1)
endef

$(foreach build,$(PNR_BUILDS),$(eval $(call PNR_BUILD_RULES,$(build))))

# -----------------------------------------------------------------------------
# All builds, report and sign-off
# -----------------------------------------------------------------------------
.PHONY: pnr pnr-layout pnr-report

pnr-layout: $(addprefix pnr-layout-,$(PNR_BUILDS))

pnr-report:
	$(PYTHON) pnr/summary.py --root $(PNR_DIR) --platform $(PNR_PLATFORM) \
	  --corners '$(PNR_CORNERS)' --clock-mhz $(PNR_CLOCK_MHZ) $(PNR_BUILDS)

# The equivalence check (pnr-equiv) and the gate-level test (pnr-gate) come
# from an include of their own. A pattern rule gives way to any explicit rule,
# so this stand-in runs only where that include is absent, and fails.
pnr-%:
	@echo "make $@: not set up in this checkout, its include is missing" >&2; exit 1

# Layout first, then its report and the checks of the netlists it leaves
pnr: pnr-layout
	@$(MAKE) --no-print-directory pnr-report pnr-equiv pnr-gate

# One build at a time, so that the layout keeps to its threads
.NOTPARALLEL: pnr-layout pnr
