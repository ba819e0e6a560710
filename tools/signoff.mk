# =============================================================================
# signoff.mk: equivalence and gate-level runs of the layout netlists
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
# The builds (PNR_BUILDS, PNR_TOP_*, PNR_FILES_*, PNR_PARAMETERS_*) and the
# testbenches (GATE_*) come from dv/gate/gate.mk, included before this file.
BUILD_DIR        ?= build
PYTHON           ?= python3
PNR_DIR          ?= $(BUILD_DIR)/pnr
SIGNOFF_DIR       = $(BUILD_DIR)/signoff

SIGNOFF_PDK      ?= $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2
SIGNOFF_CELLS     = $(SIGNOFF_PDK)/libs.ref/sg13g2_stdcell
SIGNOFF_LIBERTY   = $(SIGNOFF_CELLS)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SIGNOFF_MODELS    = $(SIGNOFF_CELLS)/verilog/sg13g2_udp.v $(SIGNOFF_CELLS)/verilog/sg13g2_stdcell.v

EQUIV_THREADS    ?= 2
EQUIV_WALL_S     ?= 1800
GATE_JOBS        ?= 2
GATE_TIMEOUT     ?= 600

# The synthesized netlist and the routed netlist of each build
SIGNOFF_NETLISTS := synth routed
signoff_netlist   = $(PNR_DIR)/$(1)/$(if $(filter synth,$(2)),synth/netlist.v,final.v)

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
# The synthesis stage folder guides the search for both netlists of a build.
# $(1) build, $(2) netlist
define EQUIV_CHECK
.PHONY: pnr-equiv-$(1)-$(2)
pnr-equiv-$(1)-$(2):
	@echo "pnr-equiv: $(1) build, $(2) netlist"
	@EQUIV_WALL_S=$(EQUIV_WALL_S) tools/equiv.sh $(SIGNOFF_DIR)/equiv/$(1)-$(2) \
	  '$(PNR_TOP_$(1))' '$(PNR_FILES_$(1))' '$(call signoff_netlist,$(1),$(2))' \
	  '$(PNR_DIR)/$(1)/synth/stages' '$(SIGNOFF_LIBERTY)' $(EQUIV_THREADS) $(PNR_PARAMETERS_$(1))
endef

EQUIV_TARGETS := $(foreach build,$(PNR_BUILDS),$(foreach netlist,$(SIGNOFF_NETLISTS),pnr-equiv-$(build)-$(netlist)))

$(foreach build,$(PNR_BUILDS),$(foreach netlist,$(SIGNOFF_NETLISTS),$(eval $(call EQUIV_CHECK,$(build),$(netlist)))))

# Every check runs, and any one that fails fails the target
.PHONY: pnr-equiv
pnr-equiv:
	@if [ -z '$(PNR_BUILDS)' ]; then echo "pnr-equiv: no builds listed" >&2; exit 1; fi
	@$(MAKE) --no-print-directory -k $(EQUIV_TARGETS)

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
# The kit's cell models run without timing and from unknown state, with no
# random start values. The runner fills in the placeholders as for make test.
GATE_SIM_RUN := poppy sim --timescale 1ns/1ps -nospecify --threads 1 --build-threads 1 \
  -f {files} --top {top} --seed {seed} {plusargs}

GATE_DIR  = $(SIGNOFF_DIR)/gate
GATE_LIST = $(GATE_DIR)/tests.list

# One file list and one test line a test for each netlist that exists.
# $(1) build, $(2) netlist
define GATE_TESTS
	@netlist='$(call signoff_netlist,$(1),$(2))'; \
	if [ -f "$$netlist" ]; then \
	  printf '%s\n' $(foreach parameter,$(PNR_PARAMETERS_$(1)),'-G $(parameter)') $(SIGNOFF_MODELS) "$$netlist" \
	    -f $(GATE_FILES_$(1)) > $(GATE_DIR)/$(1)-$(2).f; \
	  for test in $(GATE_TESTS_$(1)); do \
	    echo "gate_$(1)_$(2)_$$test $(GATE_DIR)/$(1)-$(2).f $(GATE_BENCH_$(1)) 1 +TEST=$$test" >> $(GATE_LIST); \
	  done; \
	else \
	  echo "pnr-gate: $$netlist is missing" >> $(GATE_DIR)/missing.txt; \
	fi

endef

.PHONY: pnr-gate
pnr-gate:
	@if [ -z '$(PNR_BUILDS)' ]; then echo "pnr-gate: no builds listed" >&2; exit 1; fi
	@rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)
	@: > $(GATE_LIST)
	$(foreach build,$(PNR_BUILDS),$(foreach netlist,$(SIGNOFF_NETLISTS),$(call GATE_TESTS,$(build),$(netlist))))
	@status=0; \
	if [ -s $(GATE_LIST) ]; then \
	  $(PYTHON) dv/scripts/run_tests.py --lists $(GATE_LIST) --sim '$(GATE_SIM_RUN)' \
	    --jobs $(GATE_JOBS) --timeout $(GATE_TIMEOUT) --log-dir $(GATE_DIR)/log || status=$$?; \
	fi; \
	if [ -f $(GATE_DIR)/missing.txt ]; then \
	  cat $(GATE_DIR)/missing.txt >&2; \
	  echo "pnr-gate: netlists are missing, run make pnr-layout first" >&2; status=1; \
	fi; \
	exit $$status
